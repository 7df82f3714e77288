Yatton-L2 verification
======================

Formal
------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, two at a time,
through ``dv/formal/run.sh``. A proof passes only when SymbiYosys reports
PASS, so a counterexample, an induction that does not close, an error or a
time-out (600 s of wall time per proof, 900 s for ``iop_order``) fails the
target. Every harness drives the RTL of the units it names unchanged, at the
sizes of the shipped configuration, because the crossbar, the core port, the
I/O port and the miss entries take their sizes from ``yl2_defs.vh``. Widths are kept small where a
unit has a parameter (``SETS`` is 32 in the snoop and miss entry harnesses).
Data buses are tied off, since no property depends on them.

The times in the table are wall times of one ``make formal`` run on a shared
eight-core machine with a load average of about 20. That run took 612 s of
wall time and 434 CPU-seconds, against an aim of five minutes on two cores.
The I/O order proof set the run's length, and took 364 s and 391 s in two
earlier runs of the same harness.

A property is written in the harness as an immediate assertion over the
harness's own history registers, as ``read_slang`` requires. The same property
is written as concurrent SVA in a bound checker under ``dv/sva``, which runs in
the unit testbenches named below and in every top-level test.

.. list-table:: Proofs
   :header-rows: 1

   * - proof
     - property
     - units
     - engine
     - result
     - time (s)
   * - ``xbar_credit:request``
     - request and eviction credits of core 0 are neither lost nor duplicated
     - ``yl2_xbar``, ``yl2_xbar_lane``, ``yl2_cport``, ``yl2_credit``
     - abc pdr
     - complete
     - 122
   * - ``xbar_credit:response``
     - snoop, grant-with-data and grant credits of core 0 are neither lost nor
       duplicated
     - ``yl2_xbar``, ``yl2_cport``, ``yl2_credit``, ``yl2_fifo``
     - smtbmc yices, k-induction of depth 3
     - complete
     - 79
   * - ``snoop_order``
     - a snoop reaches a core after every grant that the bank issued to that
       core before the snoop left
     - ``yl2_snoop``, ``yl2_xbar``
     - smtbmc yices, k-induction of depth 4
     - complete
     - 13
   * - ``iop_order``
     - a B response answers the oldest open write of its ID, and only once all
       its lines are granted
     - ``yl2_iop_wr``, ``yl2_iop_table``, ``yl2_fifo``
     - smtbmc yices, k-induction of depth 3
     - complete
     - 612
   * - ``mshr_unique``
     - no two miss entries hold one line, victim lines counted until their
       completion
     - ``yl2_mshr``
     - smtbmc boolector
     - bounded, 10 cycles from reset
     - 277

Credits
~~~~~~~

The crossbar harness connects ``yl2_cport`` as source and destination 0 to
``yl2_xbar``. Sources 1 to 8 drive the request and eviction lanes freely, each
naming itself in the header, so they compete for every bank and can hold a
lane locked in the middle of a message. Each bank is a model that takes the
messages of core 0 into slots and frees a slot, returning its credit, in any
cycle. On the response side each bank model holds the snoop, grant-with-data
and grant credits of core 0 in a ``yl2_credit`` each and sends, in any cycle
in which it holds a credit, a snoop, a two-beat grant with data or a grant
without data. Grants and snoops to other destinations are sent as well. Every
line names its bank in its low bits, so the harness can tell which bank a
message taken by the core came from.

For every lane and bank, the credits held, the first beats on the crossbar,
the messages in the sink's slots or buffers and the credits on their way back
add up to the sink's depth in every cycle: 4 for requests, 2 for evictions, 2
for snoops, 4 lines for grants with data and 4 for grants without data. A
message is counted in the core port's buffers from its arrival until the core
takes it (its last beat for a grant with data), independently of the port's
own credit return.

The core follows the protocol: a request is held until taken, both beats of a
message carry one address and opcode, and ``last`` marks the second beat of a
two-beat message. Prefetch requests, snoop and grant ready, and grant
acknowledgements are free. On the response side the high line bits take two
values and acknowledgement lines eight, which is enough for a snoop to meet a
grant or window entry of its own line or of another. The induction of the
response side is closed by helper assertions that tie the buffer counts,
pointers and stored lines to the harness's counts, and the core port's merge
state to one chosen queue.

Only core 0 is proved. The other cores use the same RTL with another ``SRC``,
and source 8 (``yl2_iop_issue``) is covered by neither the proof nor its
checker.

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
free. A shadow of the write table takes the k-th AW into entry k modulo 8 and
counts W beats in AW order. Whenever B is valid, the transaction in the B
output flops is open, carries the B's ID, has had all its beats walked and all
its lines granted, and no older open transaction has the same ID. An AW is
never taken into an entry that is still open.

The read side (R bursts of one ID in AR order) has no harness yet and is not
proved.

Miss entry lines
~~~~~~~~~~~~~~~~

The harness stands in for the tag pipeline and states its allocation
decisions as assumptions at the unit boundary:

- a lookup allocates in T3 only when its own CAM lookup in T2 missed;
- it does not allocate when the lookup one stage ahead allocated its line or
  the victim line of that allocation in the cycle before;
- a miss entry is allocated only while ``ms_free_count`` is not zero, and the
  maintenance entry only while ``ms_maint_free`` is set;
- a victim line differs from the allocated line, from the line and victim of
  the allocation ahead, and from every line and victim line held by an entry
  as seen at the unit's ports (allocation, retirement and completion).

The proof is made for two entries chosen freely and fixed for the trace, so
the last assumption is stated for those two only. Every trace of the real tag
pipeline meets it for every pair, so the result holds for every pair.

Completions, snoop results and fill beats answer only what the unit sent, and
merges are left out, because they change no line. The proof is bounded to the
first 10 cycles after reset, which allows up to eight allocations. Induction
of depth 2 and 3 (yices and boolector) and abc pdr did not close within 600 s
on this harness, and a deeper bound does not fit the time of ``make formal``. Lines are drawn from 64
values, which is enough to fill all 33 entries. The two entries never hold one
line or victim line while both are active, and neither holds its own victim
line. The record of the ports, the free count and the T2 to T3 lookup are
checked against the unit's state as well.

Retirement bound
~~~~~~~~~~~~~~~~

The retirement bound of the miss entries (24 cycles after the last fill beat,
not counting the stated waits) is not proved formally. A bounded check from
reset needs at least 34 steps to see one fill and the 24 cycles after it, and
a trial run of the miss entry harness with credits, the data array and the
completion write queue always ready reached only step 9 in 74 s, so it is not
part of ``make formal``. The bound is checked in simulation by
``yl2_mshr_formal_sva`` and by the miss entry testbench.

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
     - credits of the request and eviction lanes of every core and bank, and
       of the snoop and grant lanes to every core, counted at the crossbar and
       core port boundaries
     - fabric testbench, top-level tests
   * - ``yl2_snoop_formal_sva``
     - ``yl2_snoop``
     - a snoop leaves only when no grant issued to its targets is still in the
       bank (``yl2_xbar_sva`` checks that both lanes pass one register)
     - miss entry testbench, top-level tests
   * - ``yl2_iop_formal_sva``
     - ``yl2_iop_wr``
     - B in AW order per ID, after all lines of its transaction are granted
     - I/O port testbench, top-level tests
   * - ``yl2_mshr_formal_sva``
     - ``yl2_mshr``
     - one entry per line, and the retirement bound
     - miss entry testbench, top-level tests
