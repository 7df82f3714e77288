Yatton-L2 verification
======================

Formal
------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, two at a time,
through ``dv/formal/run.sh``. A proof passes only when SymbiYosys reports
PASS, so a counterexample, an induction that does not close, an error or a
time-out (600 s of wall time per proof, 900 s for ``iop_order`` and 1,500 s
for ``release_pick``) fails the target. Every harness drives the RTL of the units it names unchanged, at the
sizes of the shipped configuration, because the crossbar, the core port, the
I/O port and the miss entries take their sizes from ``yl2_defs.vh``. Widths are kept small where a
unit has a parameter (``SETS`` is 32 in the snoop and miss entry harnesses).
Data buses are tied off, since no property depends on them. The miss entry,
I/O read order and I/O grant harnesses read the design through the file list
``rtl/yl2.f``, so a unit split into sub-units needs no change to their
scripts.

The times in the table are wall times of one run of every proof with
``JOBS=2 make formal`` on a shared eight-core machine at a load average of
4 to 9, except those of ``release_pick`` and ``release_decide``, which were
run with ``JOBS=2`` at a load of 8 to 10. The time of the formal step of
``.ci/run`` is given under Continuous integration below.
The I/O write order proof uses bitwuzla because yices does not finish its
induction step within 900 s.

A property is written in the harness as an immediate assertion over the
harness's own history registers, as ``read_slang`` requires. The same property
is written as concurrent SVA in a bound checker under ``dv/sva``, which runs in
the unit testbenches named below and in every top-level test. The proofs that
close by induction of depth 1 state their properties and helper assertions in
combinational blocks, so an assertion holds in the step it describes. Every
helper assertion is a fact of the design and is also asserted in the bound
checker, except where it only ties the harness's own records to the unit.

.. list-table:: Proofs
   :header-rows: 1

   * - proof
     - property
     - units
     - engine
     - result
     - time (s)
   * - ``xbar_credit:request_core0`` to ``request_core7``
     - request and eviction credits of each core are neither lost nor
       duplicated, one task per core
     - ``yl2_xbar``, ``yl2_xbar_lane``, ``yl2_cport``, ``yl2_credit``
     - abc pdr
     - complete
     - 13 to 22 each
   * - ``xbar_credit:request_io``
     - request credits of the I/O port are neither lost nor duplicated
     - ``yl2_xbar``, ``yl2_xbar_lane``, ``yl2_iop_issue``, ``yl2_credit``
     - abc pdr
     - complete
     - 20
   * - ``xbar_credit:response_core0`` to ``response_core7``
     - snoop, grant-with-data and grant credits of each core are neither lost
       nor duplicated, one task per core
     - ``yl2_xbar``, ``yl2_cport``, ``yl2_credit``, ``yl2_fifo``
     - smtbmc yices, k-induction of depth 3
     - complete
     - 5 to 8 each
   * - ``snoop_order``
     - a snoop reaches a core after every grant that the bank issued to that
       core before the snoop left
     - ``yl2_snoop``, ``yl2_xbar``
     - smtbmc yices, k-induction of depth 4
     - complete
     - 4
   * - ``iop_order``
     - a B response answers the oldest open write of its ID, and only once all
       its lines are granted
     - ``yl2_iop_wr``, ``yl2_iop_table``, ``yl2_fifo``
     - smtbmc bitwuzla, k-induction of depth 3
     - complete
     - 17
   * - ``iop_read_order``
     - R beats answer the oldest open read of their ID
     - ``yl2_iop_rd``, ``yl2_iop_table``, ``yl2_fifo``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 25
   * - ``mshr_unique``
     - no two miss entries hold one line, victim lines counted until their
       completion and held entries included, and a held entry keeps its line
       in the CAM and its way
     - ``yl2_mshr``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 33
   * - ``mshr_retire:bound``
     - a miss entry retires or becomes held within 6 counted cycles of its
       last fill beat, a held entry is held only after its completion write,
       and it retires within 6 counted cycles of its release (Retirement bound
       below)
     - ``yl2_mshr``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 20
   * - ``mshr_retire:live``
     - an allocated miss entry or maintenance entry retires within 9,355
       cycles under the environment bounds of Progress of the miss entries
       below
     - ``yl2_mshr``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 121
   * - ``mshr_retire:limits``
     - the completion, credit take, array read, dataless grant, release and
       retirement arbiters each choose another entry at most 32 times while
       one entry requests
     - ``yl2_mshr``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 16
   * - ``release_pick:order``, ``release_pick:lowest``
     - facts of the input queue that the bound needs: only occupied request
       slots carry the requester mark, the three lookups in flight name
       different slots, no three request slots arrived in a circle, and a
       woken requester of a held entry in a counted cycle is chosen or an
       older woken requester is
     - ``yl2_tagpipe_slot``, ``yl2_tagpipe_age``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 130, 89
   * - ``release_pick:bound``
     - a woken requester of a held entry is chosen at T0 within 36 counted
       cycles, plus one for every T3 outcome that keeps the mark of a marked
       slot or sets it on an older slot (Release of held entries below)
     - ``yl2_tagpipe_slot``, ``yl2_tagpipe_age``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 288
   * - ``release_decide``
     - the requester's replay of a held entry releases it at T3 unless its
       lookup is repeated after a tag or state error, and a held clean's
       second lookup releases the maintenance entry unless it also parks for
       a writeback entry
     - ``yl2_tagpipe_dec``
     - smtbmc bitwuzla, depth 1 (combinational)
     - complete
     - 3
   * - ``iop_gnt``
     - grant buffer places and credits of the I/O port are neither lost nor
       duplicated, each bank's beats leave in order, and the two beats of a
       message leave together
     - ``yl2_iop_gnt``, ``yl2_fifo``, ``yl2_rr_arb``
     - smtbmc bitwuzla, k-induction of depth 1
     - complete
     - 8

Credits
~~~~~~~

The crossbar harness connects one source, the source checked, to
``yl2_xbar``: ``yl2_cport`` with ``SRC`` set to the core's number for cores 0
to 7, or ``yl2_iop_issue`` for source 8. The proof is repeated for every
source, one task each (``request_core0`` to ``request_core7``,
``request_io``, ``response_core0`` to ``response_core7``). The other sources
drive the request and eviction lanes freely, each naming itself in the
header and ignoring its credits, so they compete for every bank and can hold
a lane locked in the middle of a message. Each bank is a model that takes the
messages of the source checked into slots and frees a slot, returning its
credit, in any cycle. On the response side each bank model holds the snoop,
grant-with-data and grant credits of the core checked in a ``yl2_credit``
each and sends, in any cycle in which it holds a credit, a snoop, a two-beat
grant with data or a grant without data. Grants and snoops to other
destinations are sent as well. Every line names its bank in its low bits, so
the harness can tell which bank a message taken by the core came from.

For every lane and bank, the credits held, the first beats on the crossbar,
the messages in the sink's slots or buffers and the credits on their way back
add up to the sink's depth in every cycle: 4 for requests, 2 for evictions, 2
for snoops, 2 lines for grants with data and 4 for grants without data. A
message is counted in the core port's buffers from its arrival until the core
takes it (its last beat for a grant with data), independently of the port's
own credit return. The I/O port has no eviction lane and is the destination
of no snoop, and its grant buffers are proved on their own (I/O grant
buffers below), so ``request_io`` checks the request lane only.

In simulation the same sum is checked in two parts for the I/O port, because
the build without the port has no issue stage to read the counters from.
``yl2_xbar_formal_sva`` counts the credits source 8 has not got back at the
crossbar input and checks them against the first beats on the crossbar, the
messages in the bank's slots and the credits on their way back.
``yl2_iop_issue_formal_sva`` checks the issue stage's counters against the
same count at its own ports.

The core follows the protocol on its request and eviction channels: a message
is held until taken, both beats carry one address and opcode, and ``last``
marks the second beat of a two-beat message. Prefetch requests, snoop and
grant ready, and grant acknowledgements are free. The inputs of
``yl2_iop_issue`` (line requests, writes and the grants that free its
entries) are free. On the response side the high line bits take two values
and acknowledgement lines eight, which is enough for a snoop to meet a grant
or window entry of its own line or of another. The induction of the response
side is closed by helper assertions that tie the buffer counts, pointers and
stored lines to the harness's counts, and the core port's merge state to one
chosen queue.

Snoop order
~~~~~~~~~~~

``yl2_snoop`` is connected to bank 0 of ``yl2_xbar``. Grants are issued to any
core by the five events the bank has (T4, a forwarded fill, an array grant of
a miss entry, a grant without data of a miss entry and forwarded snoop data),
and leave on the bank's two grant lanes in any order, in the cycle of their
issue or later, with at most eight per core in the bank at once (its grant
credits). Snoop
requests are held until taken, snoop responses and data buffer frees are free.
When a snoop arrives at a core's snoop buffer, every grant issued to that core
up to the cycle in which the snoop left ``yl2_snoop`` has already arrived in
that core's grant buffers.

I/O write order
~~~~~~~~~~~~~~~

The harness stands in for ``yl2_iop_issue``: it takes line requests in any
cycle while it holds fewer than 16 write lines and grants them in any order.
The AXI master holds AW until taken. Bursts, IDs, strobes and B ready are
free. A shadow of the write table follows the entry that ``yl2_iop_table``
assigns at AW (``aw_index``) and keeps an AW order of its own, which records
for each open transaction the open transactions taken before it. W beats are
counted against the oldest open transaction that has not been walked. Whenever
B is valid, the transaction in the B output flops is open, carries the B's
ID, has had all its beats walked and all its lines granted, and no older open
transaction has the same ID. An AW is never taken into an entry that is still
open.

I/O read order
~~~~~~~~~~~~~~

``yl2_iop_rd`` is driven alone. The harness stands in for ``yl2_iop_issue``
and answers every line request once, with two fill beats in either order or
one failure, in any later cycle and in any order among lines. The AXI master
holds AR until taken, and R ready is free. Bursts start in the low 256 bytes
and are at most four beats long, so one burst can still cross lines and take
several reorder slots, every size and burst type is allowed, and IDs take two
values. The reorder storage is cut out of the model (its read data is free),
because no property depends on data.

A shadow of the read table follows the entry that ``yl2_iop_table`` assigns
at AR (``ar_index``) and records for each open read the open reads taken
before it. A read is open from AR until its last R beat is taken. Whenever R
is valid, the read named in the R output queue (``out_txn``) is open, carries
the R's ID, and no older open read has the same ID. An AR is never taken into
an entry that is still open.

The proof is an induction of depth 1. The R path is seen as a row of places,
oldest first: the three places of the R queue (``u_r_out``, ranked from its
read pointer), the beat read last (``pend_q``) and the read on the walker
(``r_mid_q``), which has no beat yet. The helper assertions are:

- the shadow equals the table: open reads, age matrix and IDs;
- the open reads are in one order (the age matrix is irreflexive,
  antisymmetric and transitive over open reads);
- the R queue's pointers, count and flags agree, and the queue and the pend
  beat together hold at most three beats;
- every beat in a place belongs to an open read with its ID, to a read that
  has been walked or is on the walker, and no beat of a read follows its last
  beat;
- a walked read that is still open has its last beat in a place;
- for every beat in a place, for the read on the walker and for the read
  chosen to start next (``next_txn_q``), every older open read of the same ID
  has its last beat in an earlier place.

The cover ``order_exercised`` (the last beat of a read leaves while a younger
read of its ID is open) is reached at step 7 with smtbmc in cover mode, which
is not part of ``make formal``. Removing the same-ID condition from the
walker's choice of the next read makes the proof fail.

Miss entry lines
~~~~~~~~~~~~~~~~

The harness stands in for the tag pipeline and states its allocation
decisions as assumptions at the unit boundary:

- a lookup allocates in T3 only when its own CAM lookup in T2 missed;
- it does not allocate when the lookup one stage ahead allocated its line or
  the victim line of that allocation in the cycle before;
- a miss entry is allocated only while ``ms_free_count`` is not zero, and the
  maintenance entry only while ``ms_maint_free`` is set;
- an entry is allocated with a hold only without a grant, never as a read
  without allocation, and as the maintenance entry only without grant data;
- a release names an entry that became held (``ms_held_valid``) in an earlier
  cycle and has not been released since;
- a victim line differs from the allocated line, from the line and victim of
  the allocation ahead, and from every line and victim line held by an entry
  as seen at the unit's ports (allocation, retirement and completion).

The proof is made for two entries chosen freely and fixed for the trace, so
the last assumption is stated for those two only. Every trace of the real tag
pipeline meets it for every pair, so the result holds for every pair. The
assumptions on holds and releases are shared with the retirement harness and
are asserted in simulation by ``yl2_mshr_sva`` (``hold_without_grant``,
``release_names_held``) and ``yl2_mshr_formal_sva``
(``held_clean_no_credit``).

Completions, snoop results, fill beats and every ready are free, so entries
retire whenever the unit lets them and a victim line is released at any
completion. Holds and releases are free within the assumptions above, so an
entry can stay held for any time. Merges are left out, because they change
no line. Lines are drawn from 64 values, which is enough to fill all 33
entries.

The proof is an induction of depth 1 with these assertions:

- the two entries never hold one line or victim line while both are active,
  and neither holds its own victim line (``one_entry_per_line``). A held entry
  stays active until its release, so held entries are included;
- the record of the pair's lines and ways taken at the ports equals the
  entries (``entries_as_allocated``, ``way_as_allocated``);
- an entry of the pair that is held is active, its way is reported in use for
  its set (``ms_set_ways_t2``), and a lookup of its line hits and finds it held
  (``held_stays_in_cam``);
- ``ms_free_count`` equals the number of inactive miss entries;
- a line that missed the CAM in T2 is held in T3 only by the entry allocated
  one cycle ahead;
- the entries seen held at the ports are those of ``held_q``, every held
  entry has its hold, and an entry with a hold is active and was allocated
  with a completion and without a grant (``held_as_seen``,
  ``hold_consistent``), and the maintenance entry, when active, is of the
  maintenance kind (``maintenance_kind``).

Every assertion except the records taken at the ports
(``entries_as_allocated``, ``way_as_allocated``, ``held_as_seen``) is asserted
in simulation as well, for every entry. Without the assumption that a victim
line is held by neither entry, a bounded run finds a counterexample at step
5. With held entries left out of the CAM's line match, a bounded run (depth
14) fails ``held_stays_in_cam`` at step 5.

I/O grant buffers
~~~~~~~~~~~~~~~~~

``yl2_iop_gnt`` is driven by four bank models. Each holds four credits for
grants with data and four for grants without data, sends the first beat of a
message with data only while it holds a credit, sends the second beat in any
later cycle, and gets a credit back when the unit returns it. Every beat is
tagged with its bank in line bits [1:0] and its place in the bank's stream:
the message number in line bits [4:2] and in the error bit, the beat number in
data bit 0, in the poison bit and in ``last``. The properties are:

- a beat on the merged stream is the next beat of its bank, with every field
  as sent, and a grant without data is the next message of its bank;
- the second beat of a message follows its first on the merged stream with no
  other beat between them;
- for every bank and kind, the credits held and the messages not yet out of
  the merged stream add up to four, counting a message as out from the cycle
  in which its last beat leaves the buffer;
- each buffer holds exactly the beats sent and not yet taken out, and never
  refuses a beat.

The induction of depth 1 is closed by helper assertions on the buffers'
pointers, counts and flags, on the tags stored in each place, and on the
merge lock, which is set on exactly one bank while that bank is between the
two beats of a message. Returning a credit on every beat, or dropping the
lock, makes the proof fail.

Retirement bound
~~~~~~~~~~~~~~~~

The retirement bound of the miss entries (Retirement bound in the
microarchitecture document) is proved by the ``bound`` and ``limits`` tasks
of ``dv/formal/mshr_retire.sby``, and the ``live`` task of the same file
proves progress (next section). The harness shares its setup and the instance
of ``yl2_mshr`` with the miss entry line harness through the include
``yl2_mshr_formal_inst.svh``. It follows one miss entry, chosen freely and
fixed for the trace, and counts the cycles after its last fill beat at the
unit's port as ``yl2_mshr_formal_sva`` does. Completions, snoop results and
fill beats answer only what the unit sent, each fill with two beats.
Credits, readies and allocations into free entries are free, and sources are
the numbers 0 to 8. Holds and releases follow the assumptions of the miss
entry line harness. Lines are tied to zero, since no line decides when an
entry retires. Merges are left out, because from the last fill beat on a
merge only counts one more requester and an adoption is refused. The
maintenance entry has no fill, so it is followed only from its release.

The ``bound`` task proves that a retiring entry has counted at most 6
cycles. The induction of depth 1 closes on helper assertions of three kinds.
The first tie the chosen entry's read, fill beats, snoop and completion to
the harness's records of what was sent and answered. The second state design
facts: the free count, that the maintenance entry never reads, that an entry
reads only after its snoop, that its fill beats come in order, and that an
entry whose grant is loaded holds the grant register and has its fill. The
last is the ranking that gives the bound. After the last beat, every counted
cycle moves the entry one step on (the closing beat leaves the fill stage,
the completion is loaded, a credit is taken, the grant is loaded, the grant
is accepted, the writeback is released, or the entry becomes held), so the
count plus the steps left never exceeds 6, which gives the bound at
retirement. An entry whose grant cannot leave (a read without allocation
that did not forward at its first beat, or a grant without data and without
a credit) never retires and is excused from the ranking. The ``live`` task
rules both out. Every helper assertion that is a fact of the design is
asserted for every entry in ``yl2_mshr_formal_sva``, the ranking included.
The miss entry testbench checks the same 6 cycles on its own records. It
counts from the cycle after the last fill beat to the cycle before
retirement and leaves out the same waits, seen at the unit's ports, and the
same passes, read from the arbiters' request and grant signals. A
completion counts as waiting from the cycle in which its register is loaded
to the cycle in which the unit sees its done pulse, as in the proof. Its
tests reach at most 2 counted cycles (``credit_wait`` and ``snoop_heavy``),
so the figure of 6 rests on the proof.
With the figure lowered to 1 the testbench fails ``snoop_heavy``, and with
the figure lowered to 5 the induction of the ``bound`` task does not close
(``steps_bound_count``). A bounded run by hand with the figure at 5 (smtbmc
bitwuzla, depth 24, 828 s) found no retirement after 6 counted cycles, so
whether the bound is reached is not known.

The testbench applies the same count to hit transactions and, in its
maintenance case, to the maintenance entry, from the cycle in which the last
snoop response reaches the unit, and both reach at most 2 counted cycles. It also checks that an entry whose fill is complete holds a
data credit of its destination before that destination has freed 40 credits
(35 takes by other entries and the 4 buffers), and its T0
model takes no credit that ``ms_gntd_wait`` names. The ``credit_steal`` case
sends T4 hits to core 0 in most cycles while fills arrive close together.

An entry allocated with a hold has no grant of its own
(``hold_grant_idle``). When its requester's grant carries data (an Atomic),
the entry takes a data credit for the replay through the credit take
arbiter and keeps it until its release, and its waits for that credit are
not counted, as for a grant. It then becomes held where it would retire,
through the retirement arbiter. The credit take and this choice are two more
counted steps, and without grant steps the entry still meets the ranking and
becomes held within 6 counted cycles (``held_within_bound``). Its cycles
while held are not counted, because only the requester's replay ends them.
Once held, the chosen entry and the maintenance entry wait for nothing but
their release (``held_when_done``). When the pulse is sent, the
completion write of the entry has been reported at the ports since its
allocation and its writeback entry is released (``held_after_completion``).
The harness also follows the chosen entry and the maintenance entry from
their release, whatever their kind, and counts the cycles in which the
retirement arbiter does not pass them over. Each retires within 6 of these
cycles (``released_within_bound``). The count in fact stays at 0, because a
held entry waits for nothing but its release, so it requests retirement from
the cycle after the release until it is chosen (``released_entry``), and the
``limits`` task bounds the passes by 32. With the pulse allowed before the
completion write, a bounded run (depth 14) fails ``held_after_completion``
at step 2, and with a release that leaves the hold set, so that the entry
becomes held again, it fails ``released_entry`` at step 7.

The ``limits`` task proves, for the chosen entry and each of the six
round-robin arbiters that the ranking names (completion, credit take, array
read, dataless grant, release and retirement), that the arbiter chooses other
entries at most 32 times while the entry keeps requesting. The harness module
``yl2_rr_limit_formal`` holds the pass count of one arbiter, and its
induction of depth 1 uses two helper assertions. The priority mask holds
exactly the bits at and above the pointer, and the passes so far plus the
number of entries from the pointer to the chosen one never exceed 32.
Changing the arbiter to keep its last winner first makes the task fail. The
release and retirement choices need no handshake, so their arbiters move on
every grant. The retirement arbiter also chooses the entries that become
held, so another entry chosen to become held passes the chosen one too.

The cover run ``dv/formal/trial/mshr_retire_cover.sby`` (smtbmc bitwuzla,
depth 14) reaches a retirement of the chosen entry at step 6, one after two
counted cycles at step 9 and one after three at step 10. It reaches a miss
entry becoming held after its fill at step 8, and the retirement of the
chosen entry and of the maintenance entry after their release at step 7, so
the assumptions leave retirement and the held path reachable. It took 688 s
of wall time (679 CPU-seconds, most of it writing the traces) and is not
part of ``make formal``. With the passes counted, abc bmc3 reaches a
retirement after 25 counted cycles at step 32. In that trace an entry is
allocated in every cycle and wants its completion at once, and the
completion arbiter serves each new entry ahead of the one whose fill has
ended.

Progress of the miss entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``live`` task chooses any of the 33 entries, the maintenance entry
included, follows it from its allocation and asserts
that it retires within 9,355 cycles (``retires_in_time``). The entry's life
is split into the steps of the table below. The harness counts, per step, the
cycles in which the step is pending, and the entry is in at least one pending
step in every cycle until it retires (``entry_progresses``), so its age never
exceeds the sum of the counts. Steps run side by side, so the sum is loose.
Each count other than that of the credit take is bounded by the module
``yl2_live_wait_formal``, which asserts its own ranking:

- a step that waits at an arbiter counts at most (S + 1) cycles per pass of
  the arbiter plus the current refusal run of the register behind it, where S
  is the refusal bound of that register, and the arbiter passes it at most 32
  times (``yl2_rr_limit_formal``), which gives 33 (S + 1) cycles;
- a step that waits in an output register counts at most S + 1 cycles;
- a step that waits for an answer counts at most the answer bound plus one;
- a step that is over stays over until the entry is allocated again.

.. list-table:: Steps of a miss entry
   :header-rows: 1

   * - step
     - pending while
     - bound (cycles)
   * - snoop request, snoop register, snoop answer
     - ``want_snp``, the snoop register holds the entry, the snoop is out
     - 297, 9, 65
   * - read request, read register, fill
     - ``want_rd``, the read register holds the entry, the read is out
     - 297, 9, 65
   * - closing beat
     - the last beat is in the fill stage
     - 1
   * - completion request, completion register, completion write
     - ``want_cmp``, the register holds the entry, the write is queued
     - 858, 26, 26
   * - credit take
     - ``credit_wait`` (grant or hold of an Atomic ready, needs a data
       credit, holds none)
     - 6,930
   * - array read request, array read register
     - ``want_dreq``, the register holds the entry
     - 297, 9
   * - dataless grant request, dataless grant register
     - ``want_gntn``, the register holds the entry
     - 231, 7
   * - writeback release
     - ``want_rls``
     - 33
   * - becoming held, held, retirement
     - ``want_retire`` with the hold, ``held_q`` until the release,
       ``want_retire`` without the hold
     - 33, 129, 33

The sum is taken one step at a time. For each step k, in the order of the
table, the harness counts the cycles in which one of the steps up to k is
pending. Each of these counts exceeds the one before by at most the count of
step k (``covered_by_step``) and never exceeds the entry's age
(``covered_within_age``), and the age never exceeds the last of them
(``age_covered``). At most three counters take part in each of these
relations, so the induction step stays small.

Besides the assumptions of the ``bound`` task (Retirement bound above), the
environment is bound as follows. A refusal run counts the consecutive
cycles in which an output register is loaded and its ready is low. Bounds
that the design itself provides are asserted where the last column says, and
the others are assumptions about the memory, the snoop unit, the write queue,
the cores and the replay of a held entry's requester.

.. list-table:: Environment bounds of the live task
   :header-rows: 1

   * - bound
     - cycles
     - asserted by
   * - refusal run of the read register (``mm_rd_ready``)
     - 8
     - none
   * - both fill beats of the entry's read after its AR handshake
     - 64
     - none
   * - refusal run of the snoop register (``sn_snp_ready``)
     - 8
     - none
   * - snoop result of the entry after its handshake
     - 64
     - none
   * - refusal run of the completion register (``tp_cmp_ready``)
     - 25
     - none
   * - completion write of the entry after its handshake
     - 25
     - ``cmp_written_in_bound`` (``yl2_mshr_sva``)
   * - refusal run of the array read register (``dt_ms_ready``)
     - 8
     - none
   * - refusal run of the dataless grant register (``tp_gntn_ready``)
     - 6
     - ``gntn_lane_wait`` (``yl2_mshr_sva``)
   * - no free data credit of the requester while the entry waits for one
     - 32
     - none
   * - a free data credit of a destination in ``ms_gntd_wait`` stays until
       the unit takes one
     - not a count
     - ``a_wait_keeps_credit``, ``a_take_not_waited`` (``yl2_tagpipe_sva``)
   * - an allocation that needs a data credit, for its grant or for the
       replay of a held entry, names a destination that was not in
       ``ms_gntd_wait`` three cycles earlier, at its T0
     - 3
     - ``a_alloc_not_waited`` (``yl2_tagpipe_sva``), for allocations with a
       grant only
   * - first fill beats at the unit's port in consecutive cycles, because each
       holds one of the four fill buffer credits of ``yl2_mem``
     - 4
     - ``first_beats_in_five`` (``yl2_mshr_formal_sva``)
   * - a read without allocation is allocated with a grant with data and the
       requester's credit, and a grant without data with the credit
     - not a count
     - ``a_alloc_uncached_credit``, ``a_alloc_dataless_credit``
       (``yl2_tagpipe_sva``)
   * - release of the held entry after its ``ms_held_valid`` pulse
     - 128
     - in counted cycles by ``release_pick`` and ``release_decide``, and
       ``a_held_pick_bound`` and ``a_held_release_t3`` (``yl2_tagpipe_sva``)

The release bound is stated in plain cycles, while the tag pipeline gives
it in counted cycles (Release of held entries below): the requester's replay
is chosen within 36 cycles in which T0 offers its lookup to the input queue
and the requester is not blocked by a snoop, plus the events listed there,
and releases the entry at its T3. The 128 cycles therefore hold when the
cycles that are not counted (T0 held by the data array or the completion
writes, service lookups that have waited, snoop blocks) and those events are
few enough, which is an assumption about the rest of the bank like the other
rows of the table. A held clean also waits for a writeback entry to be
freed when it needs one. A held entry of an Atomic keeps a data credit of
its requester until its release, so the credit bound of 32 cycles also
assumes that such entries of the destination are released, and their grants
taken, soon enough.

The credit assumption is needed because neither of those grants can take a
credit after allocation. Without it, both never retire. The step counts and
the two helper assertions that follow from that assumption
(``dataless_grant_credit``, ``noalloc_grant_forwarded``) belong to the
harness and are not asserted in ``yl2_mshr_formal_sva``.

The credit take has its own ranking, because the arbiter's pass count is
cleared whenever the destination has no free credit, and the fill stage
takes the cycle's one credit ahead of the arbiter. While the entry waits, T0
takes none of its destination's credits and chooses no request that needs
one, so the destination's credits go to the other entries that already need
one (at most 31, entries with a hold included) and to at most 3 allocated by
lookups that were past T0 when the wait began (``credits_to_others``,
``late_allocations``). Each credit
taken by another entry starts an episode. In an episode the credit is free
after at most 32 cycles and then stays free (``episode_credit_kept``), and
every later cycle is a pass of the take arbiter or one of at most four cycles
in a row in which the fill stage takes a credit. An episode therefore lasts fewer
than 198 cycles (``episode_ranked``), and the wait at most 35 episodes
(``take_ranked``). The fill stage's runs are tied to
the first beats at the port through the harness's records of every read
(``gen_read``), so a second beat is never taken for a first.

The step bounds, the ranking of the credit take and the counts of the sum
are proved in the task together with ``retires_in_time``, so none of them is
assumed. A direct comparison of the age with the sum makes the induction
step slow. Split by hand into four tasks, each proving its own assertions
and assuming the others one cycle late, every part closes within about two
minutes except that comparison, which runs to 600 s, so the sum is taken
through the counts above. With the
credit take arbiter's pointer held still, the induction fails at the take
arbiter's pass limit, and with the writeback release requested only while a
snoop is outstanding, it fails at ``entry_progresses``. With a release of a
held entry that leaves its hold set, so that the entry becomes held again,
it fails at ``credits_to_others``.

The cover run ``dv/formal/trial/mshr_take_cover.sby`` (smtbmc yices, depth
16, 50 s) reaches a retirement of the chosen entry after the release of its
hold at step 7 (``retires_after_release``), so the release bound leaves that
path reachable. Its three covers of the fill stage taking a free credit that
the chosen entry waits for (``credit_taken_ahead`` and the two that ask for
it twice) are not reached within 16 steps, because a first beat leaves a
free credit to the entries already waiting for its destination
(``dest_waited``). The ranking of the credit take still
allows for such takes. It is not part of ``make formal``.

Release of held entries
~~~~~~~~~~~~~~~~~~~~~~~

``release_pick`` takes ``yl2_tagpipe_slot`` and ``yl2_tagpipe_age`` at 32
sets and chooses one request slot S as a free constant. A cycle is counted
when ``pick_enable_t0`` is set and ``block_t0`` of S's source is low. While S
carries the requester mark and is woken, a budget starts at 36, loses one in
every counted cycle and gains one for every T3 outcome that keeps the mark of
a marked slot (a lookup repeated or parked after a tag or state error) or sets
the mark on an older occupied slot, and S must be chosen by the counted cycle
in which the budget reaches one. The environment drives arrivals, wake
events, credits, ``pick_enable_t0``, ``block_t0`` and the T3 outcomes freely,
except that a T3 outcome names the slot chosen three cycles earlier, a marked
outcome is not a free and names a request slot (as in ``yl2_tagpipe_dec``),
and requests and evictions arrive only into free slots of their source. The
task ``order`` proves the facts the other two use, ``lowest`` that T0 chooses
S or an older woken requester in every counted cycle, and ``bound`` the
budget. With the age order of all woken requests (requesters not first)
``lowest`` fails, and with the budget raised only for repeats ``bound`` fails
on an older requester that parks with its mark. ``yl2_tagpipe_inq_sva``
checks the same bound for every request slot in every simulation, and the
cover run ``dv/formal/trial/release_pick_cover.sby`` reaches a mark set on an
older slot, an older requester parked with its mark and S chosen after two
counted cycles.

``release_decide`` takes ``yl2_tagpipe_dec`` with every input free. A replay
of the requester of a held entry (``t3_owner`` with the entry held in the
CAM) releases the entry at T3 unless the row shows a tag or state error that
repeats the lookup, with no further assumption. For the held clean it assumes
three facts of ``yl2_tagpipe_svc`` that one cycle cannot show (the
maintenance lookup is decided, and parks only on the maintenance entry or for
a writeback entry), which ``a_clean_decided``, ``a_clean_park_kind`` and
``a_clean_park_entry`` assert in simulation. With the release given only for
a free, the proof fails on a replay parked behind an allocation of the line
one stage ahead.

Round-robin arbiters
~~~~~~~~~~~~~~~~~~~~

``yl2_rr_arb_sva`` is bound to every instance of ``yl2_rr_arb``. Besides the
one-hot grant it asserts the pass limit. While a requester keeps its request,
the arbiter advances past other requesters at most N - 1 times before it
grants it, with the same two helper assertions as ``yl2_rr_limit_formal``
(the mask is a suffix, and the passes plus the distance from the pointer
never exceed N - 1). The library testbench fails it with the arbiter changed
to keep its last winner first. The limit counts advances, so it bounds a
requester's wait only where the advance is the cycle in which the winner is
served and the request is held until then. The uses were read against both
conditions:

.. list-table:: Uses of ``yl2_rr_arb``
   :header-rows: 1

   * - instance
     - advance
     - how the winner is served, and when a request drops
   * - ``yl2_cport`` ``u_gnt_arb``, ``u_snp_arb``
     - the merged channel is valid and no choice is held
     - the winner is presented and held until the core takes it. A head
       blocked by the acknowledge window drops its request
   * - ``yl2_xbar_lane`` ``u_arb``
     - a first beat is taken
     - the second beat follows under the lock, without an advance
   * - ``yl2_tagpipe_slot`` ``u_source_arb``, ``u_core_arb``
     - T0 picks a new request or an eviction
     - replays go first without an advance. A source whose requests lack a
       grant credit drops its request
   * - ``yl2_mem`` ``u_write_arb``, ``u_store_arb``
     - an AW is issued, a stored first beat is read
     - served in the cycle of the advance
   * - ``yl2_data_ctl`` ``u_lane_arb``, ``u_wb_arb``, ``u_err_arb``
     - the lane is open, a writeback read starts, every cycle
     - served in the cycle of the advance, the error grant pops its queue
   * - ``yl2_iop_gnt`` ``u_gntd_arb``, ``u_gntn_arb``
     - a first beat leaves, any head is valid
     - served in the cycle of the advance, the dataless grant pops its head
   * - ``yl2_mshr_ctl`` snoop, read, completion, array read, dataless grant,
       release and retirement
     - the output register is loaded, or on every grant
     - served in the cycle of the advance
   * - ``yl2_mshr_ctl`` ``u_take_arb``
     - ``take_fire``, a take that the fill stage did not claim
     - the fill stage's take goes first without an advance, and an entry
       whose destination has no free credit drops its request

Checkers in simulation
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - checker
     - bound to
     - properties
     - runs in
   * - ``yl2_xbar_formal_sva``
     - ``yl2_top``
     - credits of the request and eviction lanes of every core and bank, of
       the request lane of the I/O port, and of the snoop and grant lanes to
       every core, counted at the crossbar and core port boundaries
     - fabric testbench, top-level tests
   * - ``yl2_iop_issue_formal_sva``
     - ``yl2_iop_issue``
     - request credits held by the I/O port against its own traffic
     - top-level tests
   * - ``yl2_snoop_formal_sva``
     - ``yl2_snoop``
     - a snoop leaves only when no grant issued to its targets is still in the
       bank (``yl2_xbar_sva`` checks that both lanes pass one register)
     - miss entry testbench, top-level tests
   * - ``yl2_iop_formal_sva``
     - ``yl2_iop_wr``
     - B in AW order per ID, after all lines of its transaction are granted
     - I/O port testbench, top-level tests
   * - ``yl2_iop_rd_formal_sva``
     - ``yl2_iop_rd``
     - R in AR order per ID, and the helper assertions of ``iop_read_order``
       on the age matrix, the R queue and the places of the R path
     - top-level tests
   * - ``yl2_iop_gnt_formal_sva``
     - ``yl2_iop_gnt``
     - beats and grants without data in bank order and unchanged, both beats
       of a message together, the merge lock, no beat refused, at most four
       messages per bank and kind, and a credit for each message that leaves
     - top-level tests
   * - ``yl2_mshr_formal_sva``
     - ``yl2_mshr``
     - one entry per line, the free count, a line that missed the CAM held in
       the next cycle only by the entry allocated meanwhile, the retirement
       bound with the helper assertions of its proof, and the held entries'
       completion, line, way and retirement after release
     - miss entry testbench, top-level tests
   * - ``yl2_rr_arb_sva``
     - ``yl2_rr_arb``
     - one-hot grant to a requester, and the pass limit of N - 1 with its
       helper assertions
     - library, fabric, lookup, memory and miss entry testbenches, top-level
       tests
   * - ``yl2_tagpipe_sva``
     - ``yl2_tagpipe``
     - among its other properties, the credits that the live task assumes:
       allocation credits of reads without allocation and grants without
       data, and the kept credit of a destination that an entry waits on
     - lookup testbench, top-level tests

Test plan
---------

Inclusion check
~~~~~~~~~~~~~~~

The inclusion check (``dv/tb/tb_incl_check.svh``) compares the directory,
read through the test back door, with the L1 states of the reference model in
both directions. Every line an L1 holds must be present in the L2 with that
core's sharer bit, and with the core as owner when it holds E or M. A sharer
bit may be set only for a core that holds the line, and the owner only for a
core that holds it in E or M. A valid owner must be the only sharer. The check
is enabled by ``+incl_check``. Tests that inject errors by writing the arrays
through the back door are not run with it.

A line is checked after every grant and every eviction that names it: the
last beat of a grant, an eviction accepted on the request channel, a snoop
sent to a core (back-invalidations of L2 victims included) and a writeback on
AW. The check is made once the line is quiet, because the back door is only
meaningful for an idle bank and a miss writes its directory word after the
grant it serves. A line is quiet when all of the following hold:

- No request of the line from any core waits for its grant, no snoop of it
  waits for its response and no grant of S or E of it waits for its
  acknowledgement.
- 64 cycles have passed since the last of these messages.
- No memory read of a line of the same set is outstanding, and 64 cycles have
  passed since the last R beat of one, because a victim keeps its directory
  word until the miss that replaces it completes.
- ``SETS`` + 64 cycles have passed since reset.

The windows that the interface specification allows (a grant in flight and
not yet acknowledged, an eviction sent and not yet granted, a snoop in flight)
therefore keep the line from being checked. The 64 cycles cover the
34-cycle retirement bound in the Memory masters section of the interface
specification with margin. Events that meet a line before it is quiet are
merged into one check.

Two stale sharer bits that the Directory section of the interface
specification allows are excused and counted. One is the bit of a core whose
eviction of the line is queued in its L1 model and not yet accepted. The
other is the bit of a core that answered a snoop of the line from its
eviction buffer, until that core is granted the line again.

Whenever every port has been quiet for 32 cycles, which includes the idle
points of the random tests and the end of every test, the whole cache is
checked: every line with a sharer or an owner in the arrays and every line an
L1 holds. Lines that are not yet quiet stay scheduled for their own check.
At the end of the run a line beginning with ``INCL`` gives the number of
events, line checks, idle checks and excused bits.

The check was shown to fail on a copy of the testbench outside the
repository, with one fault in its input at a time. With the sharer bit of
core 3 read as clear, ``random`` seed 1 failed at cycle 655 on a line that
core 3 held in E or M. ``grant_table`` seed 1 passed with this fault. With
the sharer bit of core 5 read as set in every present line, ``grant_table``
seed 2 failed at cycle 671 and ``random`` seed 2 at cycle 630, each on a
sharer bit set for a core that does not hold the line.

The performance entries carry ``+incl_check`` in the list, and the coherence,
random and flush entries of the default configuration and at 32 sets were
run with it once. No inclusion error was reported.

.. list-table::
   :header-rows: 1

   * - entries (seed 1 unless stated)
     - result
     - events
     - line checks
   * - ``smoke``, ``grant_table``, ``evict_snoop``, ``grant_snoop``,
       ``upgrade_lost``, ``merged_miss``, ``back_to_back``,
       ``grant_backpressure``, ``uncached_owner``, ``atomics``
     - pass
     - 17 to 754 each
     - 9 to 276 each
   * - ``random`` seeds 1, 2, 3 and 202
     - pass
     - 53,771 to 58,156 each
     - 9,114 to 9,234 each
   * - ``flush_idle``, ``flush_traffic``, ``flush_reset``,
       ``flush_io_traffic``, ``flush_hot_set``
     - pass
     - 17,140 to 186,063 each
     - 6,687 to 82,396 each
   * - ``perf_stream_mixed``, ``perf_stream_mixed_nopref``
     - fail on R busy only (known issues)
     - 139,219 and 139,674
     - 94,597 and 94,924
   * - ``perf_read_one_core``
     - pass
     - 21,004
     - 13,764
   * - at 32 sets: ``victim_upgrade`` seeds 1 and 2, ``back_to_back``,
       ``writeback_full``, ``random_small`` seeds 1 to 3, ``flush_idle``,
       ``flush_traffic`` and ``flush_reset`` seed 2
     - pass
     - 367 to 67,336 each
     - 143 to 16,916 each

The stale bits of queued evictions were excused 32,485 to 33,388 times in the
streaming tests and 3,988 times in ``perf_read_one_core``, where every fill
brings an L1 eviction. No snoop was answered from an eviction buffer in these
runs, so that excuse was never used. In ``victim_upgrade`` and
``random_small`` the hot sets are seldom quiet, so 67,336 events gave only
822 line checks in ``victim_upgrade`` seed 1. The builds without options are
not run with the check.

Performance tests
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - scenario and check
   * - ``perf_stream_mixed``
     - the stream of ``perf_stream`` after a prefill in which way w of set s
       is dirty when w + s + s/8 is odd, so clean and dirty victims alternate
       from set to set in every pass and half of every 64 misses of a bank
       write back. Reads and writes are answered after 60 cycles without
       backpressure, and the prefetcher keeps its reset setting. R busy of
       every bank is measured over 8,000 cycles after 2,000 cycles of stream.
       The test fails when a bank is below 85% or the writebacks are not 45%
       to 55% of the reads.
   * - ``perf_stream_mixed_nopref``
     - as ``perf_stream_mixed`` with ``PREF_CTRL`` written 0 before the
       prefill
   * - ``perf_read_one_core``
     - core 0 reads 4,096 contiguous lines (two ways of every set of every
       bank), all hits, and the bandwidth of its grant channel over 4,000
       cycles after 500 is printed. No figure is required, so the test checks
       the data through the reference model and that the window has memory
       reads for at most 1% of its grant beats.

At seed 1 ``perf_stream_mixed`` measured 59.7% to 60.8% R busy per bank and
``perf_stream_mixed_nopref`` 61.2% to 62.5%, with writebacks 50.0% of the
reads in both, so both fail and are listed as known issues.
``perf_read_one_core`` measured 21.3 bytes per cycle
(2,668 grant beats in 4,000 cycles, no memory read), with four and with two
grant data slots per bank and core. Its limit is the core's grant channel,
which was busy in every cycle of the window. The L1 model holds 32 lines, so
every read also evicts a line, and the EvictClean's grant without data takes
a cycle of the channel beside the two data beats of the read, which gives one
line in three cycles. The request lane, the request credits and the grant
buffers then wait for the channel. With ``+lines_held=4096`` nothing is
evicted, and the same run reaches 32.0 bytes per cycle (4,000 data beats in
4,000 cycles), one beat per cycle with two slots per bank. With one slot per
bank the same run gives 23.3 bytes per cycle, four lines per 11-cycle round
trip, and ``perf_hit_bandwidth`` gives 104.9 bytes per cycle, below its
target, where two slots give 117.3.

Streaming limit
^^^^^^^^^^^^^^^

The figures below were printed by ``perf_stream_mixed`` and
``perf_stream_mixed_nopref`` at seed 1 in the default configuration, run as
their entries of ``dv/tests/list.txt`` with ``TESTS=perf_stream
dv/tb/run.sh``. R busy, reads and writebacks come from the test, and the rest
from the bank performance monitor (``yl2_bank_perf``), whose ``PERF bank``
lines are printed at the end of the window. Each cell gives the figure of
``perf_stream_mixed`` and then that of ``perf_stream_mixed_nopref``, and
counts are taken over the 8,000 cycles of the window. They were measured
with four grant data slots per bank and core (``YL2_GNTD_SLOTS``), where the
design has two.

A replay is a lookup of a slot that a wake event or T3 made ready again, and
it is counted under that event. A park whose wake event came while it was
between T2 and T3 is replayed at once and counted as woken during its own
lookup. Every cycle in which T0 issues nothing is counted once, under the
first of these that holds: the stage holds T0 (write queue full, the drain
after its head waited four cycles behind T4 writes, data queues near full,
the grant lane bubble), a slot waits for a grant credit, a slot waits for a
snoop block of its core, or the queue offers nothing eligible.

.. list-table::
   :header-rows: 1

   * - figure
     - bank 0
     - bank 1
     - bank 2
     - bank 3
   * - R busy, % of cycles
     - 60.7 / 61.2
     - 59.7 / 61.9
     - 60.8 / 62.5
     - 60.5 / 61.8
   * - reads per cycle
     - 0.302 / 0.308
     - 0.300 / 0.310
     - 0.305 / 0.311
     - 0.301 / 0.310
   * - writebacks, % of reads
     - 50.1 / 49.9
     - 50.0 / 50.0
     - 50.0 / 50.1
     - 50.0 / 49.9
   * - miss entries in use, average (peak 32 in every bank)
     - 22.9 / 23.1
     - 22.5 / 23.4
     - 23.0 / 23.7
     - 22.4 / 23.5
   * - entry held from allocation to release, cycles
     - 75.5 / 75.2
     - 75.2 / 75.5
     - 75.5 / 75.8
     - 74.0 / 75.9
   * - lookups per cycle
     - 0.782 / 0.740
     - 0.739 / 0.785
     - 0.759 / 0.773
     - 0.723 / 0.794
   * - of them new requests
     - 0.300 / 0.308
     - 0.300 / 0.310
     - 0.306 / 0.310
     - 0.300 / 0.311
   * - of them prefetches
     - 0.019 / 0
     - 0.020 / 0
     - 0 / 0
     - 0.035 / 0
   * - of them L1 evictions
     - 0.302 / 0.311
     - 0.299 / 0.310
     - 0.305 / 0.310
     - 0.304 / 0.312
   * - of them replays
     - 0.161 / 0.121
     - 0.120 / 0.165
     - 0.148 / 0.153
     - 0.084 / 0.171
   * - replays woken by the release of any entry
     - 648 / 493
     - 484 / 629
     - 596 / 642
     - 306 / 663
   * - replays woken during their own lookup
     - 631 / 475
     - 472 / 692
     - 590 / 581
     - 364 / 702
   * - replays woken by the release of the entry holding their line
     - 6 / 0
     - 5 / 0
     - 0 / 0
     - 0 / 0
   * - replays that parked again
     - 646 / 431
     - 469 / 666
     - 585 / 574
     - 312 / 671
   * - parks for no free entry
     - 637 / 493
     - 493 / 629
     - 602 / 641
     - 306 / 663
   * - parks on the entry holding the line
     - 6 / 0
     - 5 / 0
     - 0 / 0
     - 0 / 0
   * - parks replayed at once for a wake during the lookup
     - 629 / 475
     - 472 / 692
     - 590 / 581
     - 364 / 702
   * - T0 idle cycles
     - 1,746 / 2,081
     - 2,083 / 1,720
     - 1,926 / 1,817
     - 2,220 / 1,651
   * - held while the completion write queue drains
     - 1,236 / 1,112
     - 1,153 / 1,221
     - 1,185 / 1,200
     - 989 / 1,200
   * - held while the completion write queue is full
     - 358 / 249
     - 322 / 337
     - 310 / 333
     - 236 / 359
   * - queue offers nothing eligible (of them, queue empty)
     - 152 (63) / 720 (372)
     - 608 (285) / 162 (70)
     - 431 (246) / 284 (78)
     - 995 (540) / 92 (5)
   * - T0 cycles with a lookup or held, % of cycles
     - 98.1 / 91.0
     - 92.4 / 98.0
     - 94.6 / 96.5
     - 87.6 / 98.9
   * - T0 cycles with a lookup or held, per read
     - 3.25 / 2.95
     - 3.08 / 3.16
     - 3.10 / 3.11
     - 2.91 / 3.19
   * - core lanes held for the bank, % of core cycles
     - 19.1 / 9.6
     - 14.5 / 19.4
     - 18.0 / 9.6
     - 7.8 / 19.1

No lookup parked on its set, on a writeback entry or as a merge, and no
service or ECC lookup was issued. T0 was never idle for a grant credit, a
snoop block, the data queues or the grant lane bubble. The writeback line
entries peaked at 18 to 20 of 32.

At 85% R busy a bank reads 0.425 lines per cycle. With entries held 74.0 to
75.9 cycles, that rate needs 31.4 to 32.3 entries in use on average, so all
32 would have to be busy in every cycle, and the entries alone bound R busy
at 84.3% to 86.5%. The runs used 22.4 to 23.7 of them, and the figures place
the limit at T0. T0 issued a lookup or was held by the completion write queue
in 87.6% to 98.9% of cycles, and the queue offered nothing
eligible in the rest. Each read took 2.9 to 3.2 of these cycles: a lookup for
the miss, one for the L1 eviction that its fill brings, 0.28 to 0.55 replays
and 0.51 to 0.66 held cycles. At that cost T0 carries at most 0.31 to 0.34
reads per cycle, which is 61% to 69% R busy. At 0.425 reads per cycle the
miss and eviction lookups alone take 0.85 of T0, which leaves 0.15 per cycle
for the replays, prefetches and held cycles that took 0.27 to 0.38 per cycle
in these runs. Of the replays, 45% to 50% parked again, and nearly all were
woken by the release of any entry or during their own lookup.
Bank 3 of ``perf_stream_mixed`` had nothing eligible in 12.4% of its cycles
and still read no faster than the other banks. Every core sends to all four
banks through one request lane, and a core whose head request waits for a
slot of one bank holds its lane for every bank.

In ``perf_stream`` at seed 1 (56.0% to 57.1% R busy, writebacks 54.6% of the
reads) T0 issued a lookup or was held in 88.9% to 99.1% of cycles, at 3.2 to
3.5 such cycles per read. Its replays took 0.21 to 0.31 lookups per cycle, and
850 to 1,141 of them per bank were woken by a freed writeback entry, of which
398 to 488 parked again.

Random tests
------------

``random``, ``random_small``, ``io_random`` and ``io_random_small`` run every
core from the random generator of its L1 model over a shared pool of lines,
with idle points every 8,000 cycles at which inclusion is checked. Each run
reads its knobs from plusargs. Without ``+reach`` every knob keeps the value
of the first column below, which is the stimulus of the list entries without
``+reach``. ``+reach`` sets the second column, and a plusarg of a
knob's own name replaces either value.

.. list-table::
   :header-rows: 1

   * - plusarg
     - default
     - with ``+reach``
     - effect
   * - ``load_pct``, ``store_pct``, ``evict_pct``, ``read_uncached_pct``,
       ``write_uncached_pct``, ``atomic_pct``
     - 40, 35, 5, 8, 6, 6
     - the same
     - weights of the request kinds on the pool
   * - ``hot_lines``, ``hot_sets``
     - 0, 1
     - 80 (0 for the small tests), 1
     - extra pool lines spread over ``hot_sets`` sets of every bank, more
       than a set holds, so victims are taken and back-invalidated under
       traffic at every set count
   * - ``stride_pct``
     - 0
     - 10
     - share of commands that continue a per-core stride stream (loads, a
       fifth of them stores) through a fresh 4 KiB region, with strides of
       -3 to 4 lines
   * - ``pref_ctrl``
     - 0
     - 1
     - ``PREF_CTRL`` written at the start and at every idle point, enabled,
       with a degree of 1 to 9 and a threshold of 4 to 40
   * - ``write_full_pct``
     - 0
     - 30
     - share of WriteUncached requests that write the whole line
   * - ``wide_tags``
     - 0
     - 1
     - pool tags drawn over every tag bit, so requests reach address bit 47
   * - ``error_pct``
     - 0
     - 5
     - share of commands sent to the lines holding injected errors
   * - ``mem_errors``
     - 0
     - 1
     - at every idle point, a line poisoned in memory (``ruser``), a fill
       answered with SLVERR or DECERR, and a writeback answered with SLVERR
   * - ``ecc``
     - 0
     - 1
     - at every idle point, single-bit data flips in six pool lines and a
       double-bit flip in one word of a dirty line that no L1 holds
   * - ``scrub_interval``
     - 0 (off)
     - 64
     - ``SCRUB_INTERVAL``, with ``SCRUB_CTRL`` enabled from the start
   * - ``maint_gap``
     - 0 (off)
     - 400
     - maintenance under traffic, one operation per gap of up to this many
       cycles
   * - ``io_issue_pct``, ``io_write_pct``, ``io_narrow_pct``, ``io_long_pct``,
       ``io_fixed_pct``, ``io_wrap_pct``, ``io_illegal_pct``,
       ``io_strobe_random_pct``, ``io_ids``
     - as the I/O test sets them
     - the same
     - knobs of the I/O master

Errors are injected so that the reference model's poison handling stays
exact. A ``ruser`` error poisons the beat in the memory model, so every read
of the line returns it. A read response error is answered to a ReadUnique of
a fresh line, with memory errors on for that bank alone while the ports are
idle, and the core stores to the line at once, so the poison reaches memory
through a dirty writeback. The SLVERR write response is given to the
writeback of a dedicated dirty line cleaned through ``MNT_CMD``, and a core
then writes the whole line, so the test does not depend on what memory keeps
after an error. A double-bit flip goes into a dirty line that no L1 holds. It
is made only once the data array holds the data of the line's EvictDirty,
because that write can still wait in its sub-bank queue behind patrol scrub
reads after the ports have gone quiet, and it would then overwrite the flipped
word. The model is told of every poisoned beat, and lines holding injected poison take
no WriteUncached, because the outcome of a write over a poisoned beat is not
stated. A line takes at most one flip, and no flip goes into a line holding
poison.

Maintenance picks clean or clean and invalidate of a pool line by address
(memory is then compared with the window of values since the operation
started, except in the I/O tests), clean or clean and invalidate of a random
way in the set of a pool line, or an invalidate of a dedicated line modified
by one core, after which memory must be unchanged. The patrol scrub is
measured at every idle point: one data bit is flipped in a way of every set
that holds a line without poison or earlier flip, and the data corrected
counters of the four banks (event 13) are read before and after 24 scrub
intervals with every port idle, when only the scrub reads the data array.

At its end a run with any knob on prints ``REACH`` lines with the counts
below and fails when a knob that is on reached nothing. Counts at the ports
are taken by the testbench, and the others are read from the event counters
of the four banks through APB.

.. list-table::
   :header-rows: 1

   * - reach point
     - count
     - required when
   * - L2 victims held by L1s
     - back-invalidations (event 5), writebacks (event 3) printed beside them
     - ``hot_lines`` above 0
   * - prefetches
     - stride accesses, and prefetches issued (event 7) with ``PREF_EN`` = 1
     - ``stride_pct`` above 0, and ``pref_ctrl`` for the prefetches
   * - WriteUncached
     - full-line and partial requests at the core ports
     - ``write_full_pct`` above 0 for full lines, ``write_uncached_pct`` for
       partial ones
   * - Atomic
     - requests per operation and size at the core ports, all 18 bins
     - ``atomic_pct`` above 0
   * - memory errors
     - R beats with ``rresp`` other than OKAY or ``ruser`` set, and B with
       ``bresp`` other than OKAY
     - ``mem_errors``
   * - data ECC
     - single and double flips made, with the corrected and poisoned beat
       counts (events 13 and 14) printed beside them
     - ``ecc``
   * - patrol scrub
     - corrected beats in the idle windows
     - ``scrub_interval`` above 0
   * - maintenance
     - operations by address and by set and way
     - ``maint_gap`` above 0
   * - address range
     - line address bits seen both 0 and 1 in requests, 42 required
     - ``wide_tags``

The entries with ``+reach`` in ``dv/tests/list.txt`` run 20,000 cycles each
in the default configuration, at 32 sets and with every option left out, and
``dv/tests/soak.txt`` repeats them with more seeds at 40,000 cycles. Every one
of the ten list entries passed in one run of ``dv/tb/run.sh``, with the counts
below. Every entry reached all 18 Atomic bins, all 42 address bits, three
double flips and three B errors. With every option left out the Atomics are
granted with ``error`` set, and no prefetch can be issued.

.. list-table::
   :header-rows: 1

   * - entry
     - back-invalidations
     - prefetches issued
     - full-line writes
     - R error beats
     - scrub corrections
     - maintenance by address, by set and way
   * - ``random``, seed 31
     - 755
     - 2,134
     - 527
     - 12
     - 355
     - 28, 31
   * - ``random``, seed 32
     - 793
     - 2,357
     - 518
     - 10
     - 283
     - 22, 37
   * - ``random`` ``SETS=32``, seed 31
     - 950
     - 1,099
     - 417
     - 10
     - 299
     - 13, 37
   * - ``random`` ``SETS=32``, seed 32
     - 892
     - 1,261
     - 389
     - 9
     - 308
     - 21, 32
   * - ``random_small`` ``SETS=32``, seed 31
     - 551
     - 1,557
     - 403
     - 24
     - 295
     - 19, 39
   * - ``random``, no option, seed 31
     - 892
     - none built
     - 543
     - 8
     - 298
     - 23, 36
   * - ``random``, no option, seed 32
     - 937
     - none built
     - 575
     - 12
     - 240
     - 23, 34
   * - ``io_random``, seed 31
     - 252
     - 805
     - 572
     - 9
     - 333
     - 17, 37
   * - ``io_random``, seed 32
     - 171
     - 1,991
     - 560
     - 11
     - 339
     - 24, 40
   * - ``io_random_small`` ``SETS=32``, seed 31
     - 20
     - 452
     - 378
     - 8
     - 292
     - 21, 35

The entries without ``+reach`` (``random`` seeds 1, 2, 3 and 202,
``random_small`` at 32 sets, the two entries without options, ``io_random``
seeds 1 and 2 and ``io_random_small`` seeds 1 and 2) passed in the same run.

The Patrol scrub section of the interface specification lifts the scrub
bound while a maintenance operation waits for its lookups, and the scrub
bound assertion of the lookup pipeline checker leaves out the cycles in which
a maintenance operation wants a service lookup. The fourteen soak entries
with ``+reach`` (40,000 cycles) were run once, and all but ``random`` at 128
sets, seed 41, passed. In that entry, and in ``random_small`` at 32 sets,
seed 31, in another run, the scrub bound runs out in a bank while a
maintenance operation of that bank is in progress, which the exception
allows. With the exception in the checker, ``random`` at 128 sets, seed 41,
passes in 57,052 cycles, 40,000 of them random traffic, in 63 seconds (43
CPU-seconds). No result of ``random_small`` at 32 sets, seed 31, is recorded
with it.

Coverage
--------

Code coverage is Verilator's line coverage of the RTL, collected while the
top-level regression list (``dv/tests/list.txt``) runs in all four
configurations. The unit testbenches take the same switch and can add their
data to the report. The test plan's cover points are covergroups and
``cover property`` statements in checker modules under ``dv/cov``, bound to
``yl2_top``, ``yl2_bank``, ``yl2_tagpipe``, ``yl2_fifo`` and ``yl2_credit``.
They observe and never check.

Running
~~~~~~~

``make coverage`` builds every configuration of the list once with
``--coverage-line --coverage-user`` and the files of ``dv/cov``, runs the
list and writes one data file per run to ``build/cov/cov``. It then calls
``dv/cov/report.py``, which merges the data files with
``verilator_coverage --write`` into ``build/cov/coverage.dat`` and prints the
report to the terminal and to ``build/cov/report.txt``. ``COVERAGE_JOBS``
sets the compile and test jobs (default ``nproc``).

.. list-table::
   :header-rows: 1

   * - command
     - effect
   * - ``COVERAGE=1 dv/tb/run.sh [folder]``
     - top-level list with coverage, data in ``folder/cov/NAME_CONFIG_SEED.dat``
       and the expected files listed in ``folder/cov/runs.txt``
   * - ``COVERAGE=1 dv/unit/NAME/run.sh [folder]``
     - unit testbench with line coverage, data in ``folder/cov``
   * - ``dv/cov/report.py [--expect LIST] FILES_OR_FOLDERS``
     - merge and report

Without ``COVERAGE`` every run script builds and runs without coverage. A
coverage build is kept apart from a normal one by the digest of its inputs,
so both can share a build folder, although the Makefile keeps them in
separate ones.

Figures
~~~~~~~

A line point is one Verilator ``line`` point: a block of statements, or one
arm of an ``if`` or ``case``. A branch point is one arm of an ``if``, ``else``,
``case`` item or conditional operator (Verilator types ``line`` with the
comments ``if``, ``elsif``, ``else`` and ``case``, and type ``branch``). Continuous assignments carry no line point, so only their conditional
operators are measured, as branches. Points
are merged over instances and configurations, so a line of ``yl2_cport`` is hit
when any of the eight core ports hits it in any configuration. The target is
90% of each over ``rtl``, with the exclusions below.

The report fails, and ``make coverage`` with it, when a check cannot run: a
run listed in ``runs.txt`` left no data file, ``verilator_coverage`` fails, a
line of the merged file cannot be parsed, the exclusion file is missing or
malformed, or the data holds no RTL point or no point of ``dv/cov``. Figures
under the target are printed, marked as missed, and do not fail the target.
The report names every file under the target in lines or branches, the largest
areas of consecutive unhit source lines, every unhit line and branch point,
and every unhit cover point and covergroup bin. Tests that fail while
coverage is collected are reported by the run script and left to
``make test``.

Cost
~~~~

A coverage build of the default configuration took 631 CPU-seconds, against
554 CPU-seconds for the same build without coverage with ccache disabled, so
coverage costs about 1.14 builds. The other coverage builds took 658 (512 sets,
no option) and 751 CPU-seconds (32 sets, every option). The 60 default
entries of the list simulated in 765 CPU-seconds with coverage, against 639
CPU-seconds measured for them without coverage at another commit, which
suggests about 20% more run time. Both builds were made while the machine ran
other builds, so the wall times (656 s to 1,801 s) say little. Because one
coverage build costs less than two builds, the top-level suite is best run
once per configuration with coverage on, and ``make coverage`` fails on a
failing run as ``make test`` does, so it can take the place of the top-level
half of ``make test``.

Measured
~~~~~~~~

The figures below come from the ``make coverage`` step of one ``.ci/run`` on a
fresh clone: the whole top-level list in its four configurations (110 entries
passed, and ``perf_stream`` and ``cover_error_lost`` failed as listed known
issues) and every unit testbench.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - lines of ``rtl``
     - 3,294 of 3,322, 99.2%
     - 90%
   * - branch arms of ``rtl``
     - 1,530 of 1,549, 98.8%
     - 90%
   * - cover points and bins of ``dv/cov``
     - 820 of 823, 99.6% (52 excluded)
     - every point
   * - file under 90%
     - ``yl2_ram_sp`` lines 76.9% (10 of 13)
     - 90%

The report names the three unhit points: a lost error, and the full points of
the W order queue of ``yl2_mem`` and of a core's grant data buffer. The two
full points are reached by ``cover_write_order_flush`` and
``cover_grant_buffer_depth`` in coverage builds of the default configuration
and of the one without options running those tests alone (Cover points
below).

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cov/exclusions.txt``: a file pattern, a
line or line range (``*`` for the whole file, ``function:NAME`` for the lines
of one function, found in the source at report time) and the reason. The simulation
models of the ASAP7 macros under ``rtl/macro`` are excluded, because synthesis
replaces them with the macros. The functions that compute the SECDED check
matrices are excluded, because they are called only to set localparams, so
Verilator evaluates them while elaborating and their counters never run.

Cover bins that the specification rules out are excluded by name with
``bin:NAME`` in place of the line range, where ``*`` matches any text. They
are needed because Verilator 5.052 ignores ``binsof``, so a cross counts every
combination. The report leaves them out of the figure, gives their number, and
lists any excluded bin that was hit, which would mean a wrong reason or a
design that breaks the rule.

.. list-table::
   :header-rows: 1

   * - bins
     - count
     - reason
   * - grant forms (``top_grant_cg.x_form``) outside the grant table
     - 37
     - every opcode has one or two forms of state and data, for example
       ReadShared is granted S or E with data
   * - poison on the grants of EvictClean, EvictDirty and WriteUncached
     - 3
     - these grants have no data beat to carry poison
   * - ReadUnique, EvictDirty, ReadUncached, WriteUncached and Atomic with
       all eight cores as sharers
     - 5
     - the requester's own sharer bit is clear for these requests (rules 1
       and 6 of the L1, and an owner that answers from its eviction buffer
       answers I), so at most seven bits are set
   * - SnoopDowngrade to two or more cores
     - 3
     - a SnoopDowngrade goes only to the owner
   * - push refused by a grant-with-data buffer (``u_gntd_buf``)
     - 1
     - the bank sends a grant beat only against a credit for a place in that
       buffer, and ``gntd_buffer_bound`` of ``yl2_cport_sva`` asserts it

Cover points
~~~~~~~~~~~~

Cover points are taken at unit ports and at the bank signals of the
microarchitecture document wherever that is enough. The tag pipeline points
read the ports of ``yl2_tagpipe_dec`` and ``yl2_tagpipe_inq`` through the
bind. Grant table rows and directory states are recomputed in the checker from
the looked-up row and the request, following the Grants table of the
interface specification, rather than read from the decision.

.. list-table::
   :header-rows: 1

   * - group
     - file
     - observed at
   * - opcode by directory state and sharer count (``tagpipe_lookup_cg``)
     - ``yl2_tagpipe_cov.sv``
     - every request lookup in T3: eleven opcodes (the core opcodes, prefetch,
       I/O read and I/O write) by seven states (miss, present without copies,
       shared by 1, 2, 3 to 7 or 8 cores, owned)
   * - grant table rows (``tagpipe_grant_row_cg``)
     - ``yl2_tagpipe_cov.sv``
     - the lookup that serves a request (grant, transaction, miss or merge).
       WriteUncached and Atomic are split into with and without sharers, I/O
       requests have their own rows (a read is a ReadUncached of source 8), and
       the refused Atomic of a build without the ALU is a row of its own.
   * - lookup outcomes, park causes, wake events, wake events between T2 and
       T3, tag and state ECC, victim kinds
     - ``yl2_tagpipe_cov.sv``
     - decision unit ports, and the input queue's park and pick ports with the
       miss entry retirements and freed writeback entries
   * - completion write queue full, grant credits exhausted, data queue hold
     - ``yl2_tagpipe_cov.sv``
     - tag pipeline ports
   * - corner cases: inclusion victim with an Upgrade pending from a sharer,
       I/O partial write to a line Modified in an L1, a load and a store merged
       into one miss entry whose line then reads a corrected data error
     - ``yl2_bank_cov.sv``
     - request, snoop response and grant lanes of the bank, the allocation,
       merge and retirement signals and the data error signals
   * - error kinds on the tag, state and data arrays and at the memory port,
       error log kinds and lost errors, snoops by kind and target count,
       maintenance operations by form, flush, scrub, pools of the bank (miss
       entries, writeback entries, request and eviction slots) empty and full
     - ``yl2_bank_cov.sv``
     - bank ports and bank signals
   * - corner cases: a snoop crossing an L1's dirty eviction of the same line,
       flush-all under full traffic (six or more cores presenting a request
       in each of the last 64 cycles), reset under full traffic, reset during
       flush-all
     - ``yl2_top_cov.sv``
     - core ports and the flush start and done signals of the banks
   * - request opcodes per core, grant forms, snoop kinds, snoop responses, I/O
       burst type by size and by length, I/O responses, register fields,
       event counter halves, APB error kinds
     - ``yl2_top_cov.sv``
     - top-level ports
   * - full, refused push and empty again of every ``yl2_fifo``, empty and
       refilled of every ``yl2_credit``
     - ``yl2_lib_cov.sv``
     - the library modules' ports, one point per specialization of the
       checker (see the end of this section)

The cases of the design review are observed by these points.

.. list-table::
   :header-rows: 1

   * - design review case
     - cover points
   * - two lookups of one line one to three cycles apart
     - ``review_same_line_behind_allocation``, ``review_same_line_behind_merge``
   * - T4 write and completion write in one cycle
     - ``completion_queue_full``, ``review_completion_meets_lookup_of_set``
   * - snoop overtaking a grant through the crossbar
     - ``review_snoop_waits_for_grant``, ``review_snoop_after_acknowledge``
   * - fill overwriting a victim that is not yet out
     - victim bins ``dirty``, ``shared`` and ``owned``, park bin
       ``writeback_entry``, ``review_dirty_victim_parks_for_writeback``
   * - request parked for a grant credit on a bank that only hits
     - grant credit pool points, park and wake bins
   * - uncorrectable or stuck tag or state error, service right after reset
     - ``tagpipe_ecc_cg``, ``review_first_access_after_reset``
   * - poison lost through an L1 or an Atomic
     - grant ``x_opcode_poison`` bins
   * - 33-bit tag at 128 sets
     - none, no configuration of the list has 128 sets
   * - miss rate budget
     - miss entry pool full, ``perf_stream`` figures
   * - victim array read after the L1's snoop data
     - ``review_victim_array_after_snoop_data``,
       ``review_victim_snoop_data_after_array``
   * - RRPV aging restoring an old directory word
     - ``review_completion_meets_lookup_of_set``
   * - snoop overtaking a grant of a miss entry
     - ``review_entry_grant_while_snoop_waits``
   * - stuck correctable tag bit seen again on the replay
     - ``tagpipe_ecc_cg`` cross bin ``tag_corrected`` by replayed
   * - way taken out of use leaving a class without ways
     - ``last_way_in_service``

The tests of ``dv/tests/cover_tests.svh`` reach the points that the other
tests leave. They are checked like every other test, by the reference model
and the end-of-test sweep, and each checks the outcome of its own scenario.

.. list-table::
   :header-rows: 1

   * - test
     - scenario
     - checks of its own
   * - ``cover_flush_full_traffic``
     - every core sends 16 misses to bank 0, whose memory answers after 400
       cycles, and flush-all starts once six or more cores have presented a
       request for 80 cycles
     - full traffic when the flush starts, flush-all done, memory after the
       flush against the reference window, inclusion
   * - ``cover_reset_full_traffic``
     - as above, with a reset 16 cycles into the flush
     - full traffic and no interrupt at the reset, reset values of the
       registers, no interrupt afterwards
   * - ``cover_all_sharers``
     - Upgrade, EvictClean, I/O read, full-line I/O write and two prefetches
       against lines shared by all eight cores
     - directory after each, I/O read data, no L1 copy after the I/O write,
       prefetch dropped counts
   * - ``cover_ecc_replay``
     - one way of a set of bank 2 keeps a correctable tag (then state) error
       that is written again every cycle while three requests look up the
       set, and another way of the set holds an uncorrectable error
     - requests served, corrected and uncorrectable counts, directory
   * - ``cover_apb_busy``
     - a clean whose snoop the owner holds, with writes to ``MNT_CMD``,
       ``FLUSH_CMD``, ``IDENT`` and ``STATUS`` while it waits
     - ``STATUS`` busy, each write refused, ``IDENT`` unchanged, line clean and
       memory current after the clean
   * - ``cover_grant_backlog``
     - every core holds ``core_gnt_ready`` low for 600 cycles with 12 loads to
       bank 0 outstanding
     - every load served
   * - ``cover_io_sweep``
     - one read and one write of every burst type by every size, and by every
       length class, legal or not
     - I/O read data and responses through the reference model
   * - ``cover_poison_grants``
     - two sharers of a poisoned line store in the same cycle
     - one Upgrade granted E with beat 1 poisoned, the other core's snoop
       response poisoned, directory afterwards
   * - ``cover_read_decerr``
     - a memory read answered with DECERR
     - poisoned grant and the error log
   * - ``cover_ecc_replay_held``
     - a recurring correctable error in one way under data array pressure,
       and an uncorrectable error in a free way
     - corrected and uncorrectable counts, directory, a replay that reads the
       array again
   * - ``cover_grant_buffers_full``
     - core 0 holds ``core_gnt_ready`` low after initialization while every
       bank holds four of its loads, then cores 1 to 3 hold it low while every
       bank has four ReadUncached lines for each of them
     - every request served once, and at each of the four cores a grant data
       buffer that held two beats per slot (``YL2_GNTD_SLOTS``) by the count of
       the core port checker. That count equals the buffer's own, so the buffer
       is full then.
   * - ``cover_data_mixed_beat``
     - one correctable and one uncorrectable word in one beat
     - poisoned beat, both counters, the corrected word in the array
   * - ``cover_write_order_full``
     - the memory port closed while dirty victims keep arriving
     - reads of lines in the writeback buffer granted, flush-all and memory
       afterwards
   * - ``cover_write_order_forward``
     - flush-all moves 32 dirty lines of bank 0 into the writeback buffer
       while its memory is closed, and every core then reads four of them
       with ReadUncached. The memory opens once the forwards run, so the 16
       AWs meet the forwards at the buffer's read port.
     - every ReadUncached granted once, flush-all done, memory afterwards,
       the peak and full cycles of the W order queue printed (fails, listed:
       20 of the 32 lines are still present 300 cycles into the flush)
   * - ``cover_write_order_flush``
     - flush-all moves 32 dirty lines of bank 0 into the writeback buffer
       while its memory is closed, waiting as long as the walk's bound allows,
       and every core then reads them with ReadUncached, 16 reads each. The
       memory opens at the first grant and answers B one cycle after the
       data. The forwards leave the W beats one read cycle in three, and a
       slot freed by a written line takes a new AW before the next line leaves
       the W order queue, so the queue fills. With B after 20 cycles it peaks
       at 13 places.
     - every line moved within the bound, every read granted, at least one
       granted before the B of its line, the W order queue full at least once,
       flush-all done, memory afterwards
   * - ``cover_grant_buffer_depth``
     - core 0 holds ``core_gnt_ready`` low while bank 1 has
       ``YL2_GNTD_SLOTS`` + 2 of its loads to grant, in the default
       configuration and in the one without options
     - the buffer of bank 1 holds exactly ``2 * YL2_GNTD_SLOTS`` beats and is
       full, never more, and every load is served once the core takes its
       grants
   * - ``cover_error_lost``
     - R and B errors of 24 misses with dirty victims at once
     - the lost flag of the error log (fails, listed)
   * - ``cover_error_meet``
     - in bank 0, cores 0 to 3 read 16 lines with an uncorrectable word in
       each beat while the fills of 16 misses of cores 4 to 7 are answered
       with read errors, in rounds at memory latencies of 4 to 28 cycles until
       an error finds no place to wait, then one more round while the log is
       cleared again and again
     - the first data error kept in the log with its way, beat, set and
       syndrome and the overflow bit, ``IRQ_STATUS`` bits 0, 2 and 4, the
       read hit, miss and data error counts, poisoned grants, after every
       clear a logged error of the round and no overflow bit without one, and
       an error lost at least once

A register field is covered by a write of a nonzero value to it (read-write,
write-only and write-one-to-clear fields) or by a read that returns it nonzero
(read-only fields and the read-back of read-write fields).

Verilator 5.052 names a covergroup bin by group, coverpoint and bin without the
instance, and it ignores ``binsof``, so every cross bin is counted, possible or
not. Where one specialization of a module has several instances, it does not
record the bins of every instance. In a small case two instances gave the
counts of the first and one sample that neither made. ``yl2_bank_cov`` and ``yl2_tagpipe_cov`` therefore
take the bank number as the parameter ``BANK``, so each bank is its own
specialization and the data file sums the four. A ``cover property`` inside a
generate loop is one point for all iterations.

A ``cover property`` of a module with several instances is likewise written as
one point per specialization, named by the start and end that the paths of its
instances share. The name therefore depends on the configuration. The full
point of the grant data buffers is
``tb_top.u_top.gen_*].u_gntd_buf.u_fifo_cov.fifo_full`` in the builds with
the I/O port, whose own grant data buffers share the specialization, and
``tb_top.u_top.gen_cport[*].u_gntd_buf.u_fifo_cov.fifo_full`` in the builds
without it. The report keys points by name, so each name counts as a point
of its own and must be hit in a configuration that has it.
``cover_grant_buffer_depth`` is listed in the default configuration and in
the one without options for this reason, because ``cover_grant_buffers_full``
fills the buffers only in the default configuration.

Mutants
-------

The mutant table (``dv/mutants/table.tsv``) holds deliberate test bugs. Each
row is a one-line fault in the RTL, applied to a copy of the tree and run
against a test that reaches its line. A mutant is never built into the
product. The table shows whether the tests notice a plausible slip in the
logic they cover.

Rules
~~~~~

* The first 30 rows are faults on lines drawn with ``shuf`` across the units,
  half of them in control logic. ``dv/mutants/draw.py`` draws the lines and
  gives each one the first operator of a fixed list that applies to it.
* Later draws only add rows. Rows m45 to m53 are drawn from the lines
  changed after the draw before them, one control and one data line per unit.
* The table is committed before any of its rows is run. A row leaves it only
  when the mutant does not build or its line is gone.
* A failure of the test in simulation is a kill, and so is the testbench's
  cycle watchdog. A build error or a wall-clock time-out is no kill.
* A survivor gets a new test that kills it, or is proved equivalent with eqy
  or mcy. At most two rows can be waived. Two are (m10 and m21, reset values
  that are never read).
* A survivor that still waits for its test or proof is listed in
  ``dv/mutants/open.txt`` and in the known issues of the README.

Running
~~~~~~~

``make mutants`` runs every row in CI, ``MUTANT_JOBS`` at a time. A unit
testbench stops at its first failing case, and one that passed in
``make coverage`` on the same commit is not run again as the baseline. Rows
whose line no unit testbench reaches name one entry of the top-level list.
Such a row builds the configuration of its entry once, with
``MUTANT_BUILD_JOBS`` compile jobs, and runs only that entry. The baselines of
these entries share one unmodified copy, which builds each configuration once.
m38, m57, m58 and m59 are such rows. For m38 the reason is that the fabric
testbench, which builds ``yl2_top`` around bank models, leaves out the I/O
port whose request lane the row breaks. m37, m43 and m44 run on the fabric
testbench, which has a register map case and a second build without the
prefetcher.

Results
~~~~~~~

The table gives the results of m37, m43 to m53 and m58, each run with
``dv/mutants/run.sh`` and its id: m45 to m53 at commit a9e8654, m37, m43 and
m44 at commit 04156de and m58 at commit 9165e94. m48 is killed by the
``flush_idle`` case of the lookup testbench, run on a mutated copy.

===== ======= ======= ============================ ===============================
Row   Unit    Class   Test                         Result
===== ======= ======= ============================ ===============================
m37   top     control fabric, without prefetcher   killed (random, seed 4)
m43   csr     control fabric                       killed (csr, seed 1)
m44   csr     data    fabric                       killed (csr, seed 1)
m45   mem     control mem                          killed (seed 11)
m46   mem     data    mem                          killed (seed 11)
m47   tagpipe control lookup                       killed (scrub_rate, seed 1)
m48   tagpipe data    lookup                       killed (flush_idle, seed 1)
m49   cport   control fabric                       killed (random, seed 1)
m50   top     control fabric                       killed (random, seed 1)
m51   top     data    fabric                       killed (random, seed 1)
m52   iop     control fabric, I/O port bench       killed (directed, seed 1)
m53   iop     data    fabric, I/O port bench       survived, proved equivalent
m58   csr     control ``error_lost_banks``         killed (seed 1)
===== ======= ======= ============================ ===============================

m48 swaps the results of ``wb_alloc_bit`` in ``yl2_tagpipe_svc``, so the
flush drain loses the writeback entries it allocates and waits instead for the
entry that is free. The flushes of the lookup testbench under traffic do not
kill it, because the traffic soon takes and frees that entry. The
``flush_idle`` case flushes with no traffic, requires ``bk_flush_done``
within 60,000 cycles, and fails when a writeback entry of the memory model is
still busy at that pulse.

One ``make mutants`` run (``MUTANT_JOBS=2``, one build slot) at commit
2a26040 on the shared machine, at a load average of about 22, was stopped
unfinished after 40 minutes. Its eight baselines passed in about 20 minutes.
The top-level baseline build of the 32-set default configuration took 950 s of wall time and 616 CPU-seconds, and the
build of m38 took 994 s and 541 CPU-seconds with a peak of 1.0 GB, so ccache
saved little on the whole-block build. m38 was killed in 47 s of simulation,
when an I/O transaction stayed outstanding for 20,000 cycles. Rows m01 to m09,
m11, m12, m14 and m15 were killed and m10, which is waived, survived. The
other rows were not reached, so the run gave no total time and no result for
the target.

m53 sets the reset value of ``split_index_q`` in ``yl2_iop_rd`` to all ones.
It is believed equivalent, because the register is loaded again in every
cycle in which ``split_valid_q`` is low, and every read of it is gated by
``split_valid_q``. ``dv/mutants/eqy/run.sh m53`` proves it by k-induction at
depth 2 on a miter of the original and the mutated unit
(``dv/mutants/equivalent.txt``).

m58 sticks at zero the condition that picks the bank of the first lost error
in ``yl2_csr_errlog``, so the lost address of bank 0 is taken whichever bank
lost the error. ``csr_regs`` does not kill it, because it loses no error
outside bank 0. The top-level test ``error_lost_banks`` clears the log and
makes an error of one bank lost, for each bank in turn. In a round, 16 dirty
lines of the bank are planted with an uncorrectable word in each beat, and
cores 0 to 3 read them with ReadUncached while the fills of 16 misses of cores
4 to 7 are answered with read errors. Rounds at memory latencies of 4 to 28
cycles follow one another, each after a clear, until ``ERR_LOST_HI`` bit 31
reads one, and the test fails when ten rounds lose nothing. The held address
must be a line of the last round whose bits [7:6] give the bank, the log must
hold an error of that round from that bank with the overflow bit set, and the
bank must count 16 read hits, 32 misses and 32 uncorrectable beats in each
round. After the loss in bank 3, rounds in bank 0 run without a clear until
the error port of bank 0 shows a lost error, and the held address and the log
must stay as they were. At seed 1 every bank lost an error in its first round,
at a latency of 4 cycles. Losses of two banks in one round are not tested,
because the address kept then depends on which loss reaches the log first, and
the lowest bank wins only when both arrive in the same cycle.

With m58 the bound checker ``lost_address_taken`` of ``yl2_csr_errlog_sva``
stops the run in the round of bank 1, before the test reads the registers.
Built without that checker, the mutant fails the test's own check of
``ERR_LOST_LO`` and ``ERR_LOST_HI`` in the round of bank 1. The baseline and
the mutated copy each built the default configuration at ``-O0``, for 231 and
207 CPU-seconds.

Progress under traffic
----------------------

Age check
~~~~~~~~~

``tb_age_check`` runs in every top-level test. It follows each request from
the handshake of its first beat at a core port to the last beat of its grant,
and each I/O transaction from its AR or AW handshake to its last R beat or its
B, and prints the longest time of each kind at the end of the run. The
interface specification states a response time only for a request that finds
the block idle, so only such requests are checked. A request is checked when,
at its handshake, no other request is outstanding, no grant, snoop or snoop
response is offered, no I/O transaction is open, no memory read or write is
outstanding, no miss entry of any bank is in use (``bk_mshr_busy``), scrub is
off, no flush-all or maintenance operation runs, and no scrub tick, flush or
maintenance start has been seen for 4,096 cycles. The check drops the request
when another request or I/O transaction is accepted, when a memory read of
another line, a memory write or a snoop of another line appears, or when a
service starts before the grant is offered. Otherwise the run fails when the
cycles from the handshake to the first cycle in which the grant is offered
exceed the figure of the request's opcode and outcome plus A, R and S, which
the checker measures at the ports. Before the grant is offered, a request
that has shown neither a memory read nor a snoop is held to the largest
figure of its opcode, because it may still need either.

No figure is stated under general traffic or for I/O transactions, so those
ages are printed and not checked. The checker also fails the run when an
eviction offered to the crossbar with its bank's credit is not taken within
21 cycles, the bound that the core port checker asserts, read from the same
core port signals. ``+no_age_check`` exempts a run whose traffic breaks the
conditions in a way the ports do not show. Tests that hold a memory or an L1
closed on purpose need no exemption, because a held read or snoop response
is counted in A, R or S, a held grant is not counted once it is offered, and a
held B keeps a write outstanding, so the block is not idle.

Progress tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - scenario
     - checks of its own
   * - ``gnt_credit_steal``
     - Cores 1 to 7 keep up to 28 ReadShared misses in bank 0 and hold every
       line they read. Core 0 sends ReadUncached hits to 16 lines of the same
       bank and has one ReadShared miss there, while it takes its grants with
       ``core_gnt_ready`` random at 50%, 25% and 10%, then only in two-cycle
       windows opened 0 to 7 cycles after the first R beat of every third
       fill of another core.
     - the miss is granted within 4,000 cycles of its acceptance, and core 0
       takes at most 44 grants of bank 0 after the miss's last R beat (40
       credits freed before the entry holds one, and the 4 hits that hold
       credits)
   * - ``gntn_starve``
     - Cores 1 to 7 and the I/O port keep one-beat WriteUncached hits to 16
       lines each of bank 0 coming, lines that no L1 holds. Core 0 stores to a
       line it shares with core 1, 4 or 7, so its Upgrade needs a
       SnoopInvalidate.
     - the Upgrade is granted E without data at most 52 + S cycles after the
       snoop is offered: the idle figure of an Upgrade hit with snoops (21),
       the completion queue wait (25) and the dataless grant lane wait (6)
   * - ``wb_b_error``
     - writebacks of bank 1 answered with SLVERR, one of them after a read of
       the line from its writeback entry while the B was held
     - the error log entry, overflow and ``IRQ_STATUS``, a later writeback
       answered OKAY, and each errored line written whole by a core before it
       is read again
   * - ``clean_upgrade``
     - Core 0 holds a line of bank 0 in M and a clean of the line by address
       starts. From then on core 0 sends an Upgrade whenever it holds the line
       in S and stores whenever it holds it in E. A clean of a line that is
       absent and a flush-all follow while core 0 goes on.
     - exactly one SnoopDowngrade of the line and one memory write of it,
       which holds the data of the snoop response. The clean is done (``irq``
       for ``IRQ_STATUS`` bit 5, ``STATUS`` bit 1 clear) at most 62 + S + W
       cycles after the ``MNT_CMD`` write, where W runs from the writeback's
       AW valid to its B. The 62 cycles are two lookups within the 16-cycle
       maintenance share and the figure of an Atomic hit with snoops (30).
       Core 0 is granted exactly one Upgrade, after the snoop response, E
       without data. The later ``MNT_CMD`` and ``FLUSH_CMD`` writes complete
       without ``apb_pslverr`` and their operations end.
   * - ``clean_upgrade_setway``
     - as ``clean_upgrade``, with the clean by set and way of the way that
       holds the line
     - as ``clean_upgrade``
   * - ``clean_lost_state``
     - Core 0 holds line X of bank 0 set 14 in M and core 1 holds line Z of
       the same set in S. A clean of X by address starts, and core 0 leaves
       the SnoopDowngrade unaccepted for 24 cycles. In that time two bits of
       the sharer vector of Z's state word are flipped through the back door,
       with Z's tag intact, so the word is uncorrectable when the clean's
       second lookup reads the set. The L1 model queues its response as it
       takes a snoop and cannot hold it back, so the error is placed before
       the acceptance rather than between the acceptance and the response. Cores 2 and 6 then read X, cores 4 and 5
       load six new lines of the set and core 3 stores to X.
     - exactly one SnoopDowngrade of X and one memory write of it, which
       holds the data of the snoop response, and core 0 keeps X in S. The
       clean is done (``irq`` for ``IRQ_STATUS`` bit 5, ``STATUS`` bit 1
       clear) at most 108 + S + W + S2 + W2 cycles after the ``MNT_CMD``
       write, for three maintenance lookups and two snoops, with S and W as
       in ``clean_upgrade`` and S2 and W2 the same times for Z's
       SnoopInvalidate and writeback. Z is held by no L1, is written to
       memory once with both beats poisoned, the error log holds kind 3,
       bank 0, Z's way, address and set without overflow, ``IRQ_STATUS`` bit 1
       is set and drives ``irq``, and the bank counts an uncorrectable state
       row. The later requests are all granted within 3,000 cycles, and no new
       line is placed in Z's way. The test ends with flushes of the L1s and
       the reference model's count, without the end-of-test back door check.
   * - ``part_write_miss``
     - ``CLASS_MAP`` 0, ``WAY_MASK0`` 0x0001, memory reads and writes
       answered after one cycle. Cores 0 to 3 each send a full-line
       WriteUncached to each of four lines of bank 0 set 20, core ``c``
       starting at line ``c`` and going round.
     - all 16 requests accepted, and each granted at most 16 (59 + A + R)
       cycles after its acceptance, with A and R the largest seen at the
       bank's memory port. One way holds one of the lines at a time, so each
       request may need a miss of its own, at the figure of an Atomic miss
       (25 + A + R) and after the 34-cycle retirement bound of the miss before
       it. The lines are then read without allocation and are found in way 0
       only.
   * - ``part_atomic_miss``
     - as ``part_write_miss``, with 64-bit Atomic adds to word 0 of four lines
       of bank 2 set 24, every operand different
     - as ``part_write_miss``
   * - ``part_io_write_miss``
     - source 8 in class 1 and cores in class 0, both masks 0x0001, memory as
       above. Eight I/O writes with IDs 0 to 7 give each of four lines of bank
       1 set 28 a full-line write (two 32-byte beats) and a partial one (four
       8-byte beats from byte 8). Cores 0 to 2 each send a full-line
       WriteUncached to each of the lines as in ``part_write_miss``.
     - the B of every I/O write and the grant of every core request at most
       20 (59 + A + R) cycles after its AW handshake or acceptance, as in
       ``part_write_miss`` for its 20 line requests, then the lines read as
       above
   * - ``held_random``
     - Eight phases of 4,000 cycles on 80 lines, ten in each of two sets of
       every bank. The cores load, store, evict and send ReadUncached,
       WriteUncached (40% of them whole lines) and Atomics of every operation
       and size. The I/O port writes whole lines and parts of lines and reads
       them, with six IDs. Cleans and cleans and invalidates by address and by
       set and way run one at a time. Each phase draws new classes and masks
       from twelve ways (one, two, one or two, and four ways), new memory
       latency and ready, and new ready of the cores and the I/O master.
     - every core request granted, and every I/O transaction accepted and
       answered, within 65 (59 + A + R + S + W) cycles, and every operation
       done within 9 (59 + A + R + S + W) + 78 + S + W cycles, with A, R, S and
       W the largest seen so far at the ports. At every idle point no way
       outside the masks programmed so far holds a line, and after a clean by
       address with no I/O write of its line open, memory holds a value of the
       window. Every request kind above, a WriteUncached or Atomic miss and one
       with snoops, an I/O write miss and a clean of an L1-owned line must be
       reached.
   * - ``clean_dirty_stream``
     - 32 sets. Reads take 20 cycles and every B of bank 0 comes 200 cycles
       after its write. Core 0 holds a line in M, and once the 16 write slots
       of bank 0 are busy with the dirty victims of stores from cores 1 to 7
       to fresh lines of the bank, a clean by address of the line starts while
       the stream goes on for up to 12,000 cycles.
     - the clean done within 78 + S + W + 2 W cycles (three maintenance
       lookups, the Atomic hit figure with snoops, its own write and two
       rounds of the writeback entries through the write slots, W the longest
       AW to B seen), one SnoopDowngrade and one write of the line with the
       owner's data, core 0 left in S, every stream request granted
   * - ``held_replay_load``
     - cores 0 to 3 in a class with way 0 only send WriteUncached to two lines
       and Atomic adds to two more lines of one set, in two rounds, while cores
       4 to 7 in a class of ways 1 to 15 stream loads of held lines and stores
       to fresh lines of the bank and take grants in 30% of cycles
     - each of the 16 requests of a round granted within 16 (59 + A + R + 128)
       cycles, the lines then found in way 0 only
   * - ``held_flush_release``
     - Bank 0 with reads answered in 12 cycles (40 for line L) and writes
       taken at once, their B held. Sets 0 to 59 and 200 to 259 are filled
       with lines dirty in the L2 alone by full-line WriteUncached. Cores 1
       to 7 send 32 ReadShared misses to sets 200 to 231, whose dirty victims
       take every writeback entry, and 28 more to sets 232 to 259, which park
       on a writeback entry. Core 0 sends a full-line WriteUncached to line L
       of set 100, and flush-all starts while L is read. From then on memory
       answers one write every 12 cycles.
     - the WriteUncached granted at most 249 cycles after the last R beat of
       L: the 34-cycle retirement bound, the 36 counted cycles of the replay
       doubled for the walk's share, three cycles to its lookup's action, the
       12 cycles of a two-beat WriteUncached hit and 128 cycles for the
       pipeline's other stalls. At the grant the walk has dirty lines of sets
       0 to 59 left and some ReadShared still waits, and bank 0 counts at
       least 28 parks within 240 cycles of ``FLUSH_CMD``. The flush-all
       ends with ``IRQ_STATUS`` bit 6 alone, ``STATUS`` idle and every write
       answered, and memory holds a value of each line's window from
       ``FLUSH_CMD`` on.

The interface specification states no response time under traffic. The
bounds of the three partitioned tests are built from the idle figures so that
a request that is never granted (rule 2 of the core protocol) fails a finite
run, and every value read afterwards is checked by the reference model.

``gnt_credit_steal`` and ``gntn_starve`` were run at seed 1 in the default
configuration on the RTL with and without the credit mask (``ms_gntd_wait``)
and the dataless grant bubble. Without the two, ``gntn_starve`` fails. With
core 7 as the other sharer, the Upgrade of line ``0x2c0269300`` is accepted
at cycle 2394 and core 7 answers the snoop at cycle 2412, but no grant
reaches core 0 while 3,499 grants without data go to cores 1 to 7 in 4,000
cycles, and the grant comes at cycle 6472, after the stream stops. With the
two, the same Upgrade is granted 14 cycles after its snoop is offered.
``gnt_credit_steal`` does not show the steal without the two. The miss is
granted in every setting, at most 454 cycles after its last R beat and with
at most 8 hit grants of core 0 in between. With the two it is granted in all
11 settings, at most 1,382 cycles after its acceptance and 814 cycles after
its last R beat, again with at most 8 hit grants in between. In the first
setting core 0's hits wait up to 21,765 cycles for their bank's request slots
while the misses of the other cores are served, with and without the two,
which the specification allows under general traffic. The test therefore
times the miss from its own acceptance.

The age check fails ``err_tag_single``, ``err_tag_stuck``, ``part_retire``
and ``cover_ecc_replay``, in which a lookup meets a tag error on purpose. The
request is looked up again or the way is taken out of use, which takes one to
four cycles beyond the figures, whose conditions do not name array errors.
These entries carry ``+no_age_check`` in the list (``part_retire`` in both of
its configurations), because the specification states no condition or
figure for them, and they pass with it. In one run of the default
configuration's 91 entries with the age check, 1,564 requests that found the
block idle were checked in the entries that passed, with a least margin of 0
cycles, so the figures are met exactly by some requests. In one run of the
28 entries of the other three configurations the age check failed none.

The memory model stores a garbage line (every word ``0xE44E`` above a
sequence number) for a write answered with an error, because the memory value
of such a line is undefined. The reference model stops checking the line at
that B, and ``wb_b_error`` writes the line whole before it reads it again.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs and runs ``make lint`` first. It
then runs ``make coverage``, which is ``make test`` with coverage on, then
``make formal`` with as many proofs at once as there are cores, and
``make mutants`` last, with ``make elab`` beside it. It needs Verilator 5.052,
slang, Yosys with ``read_slang``, SymbiYosys with yices, bitwuzla and
boolector, Icarus Verilog, ccache and a C compiler.

Every Verilator C++ compile goes through ccache, whose cache is kept in
``build/ccache``. A mutant row stops at its first failing case (``FAIL_FAST=1``
for the unit scripts) and builds only the bench its row names. It is built
with the flags of ``make coverage``, so only the files its fault changed are
compiled again, and a unit testbench or top-level entry that passed in
``make coverage`` on the same commit is not run again as the baseline. The
fabric and lookup unit testbenches are compiled at ``-O0``. The top-level
suite builds four configurations (the default build and the build with all
four options left out, each at 512 and at 32 sets) once each. The 128-set runs
are in ``dv/tests/soak.txt``. The code that runs every cycle is compiled at
``-O1`` and the code that runs once at ``-O0``. The pieces of Verilator's
symbol table are compiled as one file. The tests and the L1 model are static
class methods, so Verilator compiles each of them once instead of inlining it
at every call.

Two runs of ``.ci/run`` on fresh clones were timed, each on an otherwise idle
machine with an empty ``HOME``, the two-core run on commit 113fa63 and the
eight-core run on one of the two commits before it, which differ from it only
in the README. The two-core run was pinned
with ``taskset -c 0,1``.

.. list-table::
   :header-rows: 1

   * - cores
     - wall time
     - lint
     - coverage
     - formal
     - mutants (elab beside)
     - CPU-seconds
   * - 8
     - 32 min 13 s
     - 42 s
     - 747 s
     - 602 s
     - 542 s
     - 9,532
   * - 2
     - 69 min 55 s
     - 25 s
     - 2,195 s
     - 636 s
     - 1,335 s (elab 303 s)
     - 7,336

Both runs gave the same results: every step passed, with the listed known
issues (``mshr_retire:live`` undecided at its time limit, and the full points of
``u_w_order`` and ``u_gntd_buf`` not hit).

Two more runs were made on commit 14b8c11 from two fresh clones with an
empty HOME at the same time, one pinned to two cores and one to the other six.
The two-core run passed in 62 min 31 s: lint 34 s, coverage 2,220 s (148
top-level entries passed and the 5 listed known issues failed), formal 213 s,
mutants 1,284 s with elab (267 s) beside them, 7,367 CPU-seconds. The
six-core run passed every step in 24 min 57 s (coverage 867 s, formal 111 s,
mutants 487 s) except elab, which the out-of-memory killer stopped while the
two runs shared the machine. Elab run again alone in the same clone passed in
146 s with a peak of 9.5 GB.

Commit 9935f6b, which adds the release proofs, the release assertions and
the input queue checker, was run pinned to two cores from a fresh clone in
96 min 46 s. Every step passed except elab, which found two always blocks of
``yl2_tagpipe_age`` driving one loop index. Its coverage step took 3,392 s.
Its input queue checker had one property per pair of request slots, 1,296
per bank, and the generated C++ of its default build was 157 MB, against
131 MB at commit 99fc136. With the loop index split and those properties
folded into one (138 MB), commit b47237a passed every step pinned to two cores in
81 min 32 s: lint 39 s, coverage 2,704 s (149 top-level entries passed and
the 5 listed known issues failed, lookup 54 of 54, miss 27 of 27), formal
515 s (29 proofs), mutants 1,633 s with elab (373 s) beside them, 9,582
CPU-seconds.
