Yatton-L2 microarchitecture
===========================

The cache is built as four address-interleaved banks behind a pair of
crossbars. A bank owns its lines completely. It keeps their tags, directory
state and data, runs its own misses against its own AXI4 master and serializes
every request to a line, so coherence and ordering are decided per bank and per
line.

::

   core 0..7 (five channels each)     I/O master (AXI4)       APB
        |                                  |                    |
    yl2_cport x8 (+ yl2_pref x8)       yl2_iop              yl2_csr --- irq
        |                                  |
        +-------- yl2_xbar: 9x4 request side, 4x9 response side
                     |         |         |         |
                  bank 0    bank 1    bank 2    bank 3     (yl2_bank)
     tagpipe, dir, repl, mshr, snoop, data, mem in every bank
                     |         |         |         |
                   AXI4      AXI4      AXI4      AXI4

Clock and reset
---------------

There is one clock and one active-low asynchronous reset. ``yl2_rst_sync``
releases the internal reset two cycles after ``rst_n`` rises. Every control
flop is reset. Arrays are not, and after reset each bank's ``yl2_dir`` walks
all sets, writing invalid tag and state rows with correct check bits, one set
per cycle. The bank's ``bk_init_done`` output rises when the walk ends. The
ports accept nothing before it, because ``yl2_cport`` and ``yl2_iop`` hold
their ready outputs low until every bank is done and the banks release no
credits before then.

Geometry
--------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - line
     - 64 bytes, two 256-bit beats
   * - bank select
     - address bits [7:6]
   * - set index
     - address bits [8+log2(SETS)-1:8]
   * - tag
     - address bits [47:8+log2(SETS)], 40 - log2(SETS) bits
   * - requesters
     - sources 0 to 7 are cores, source 8 is the I/O port

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - per
     - role
   * - ``yl2_top``
     - block
     - ports, parameters, reset synchronizer, request and eviction buffers per core, wiring
   * - ``yl2_cport``
     - core
     - core handshakes, per-bank credits, grant and snoop merge, acknowledge window
   * - ``yl2_xbar``
     - block
     - request side and response side lanes, round robin at every output
   * - ``yl2_bank``
     - bank
     - wiring of one bank's units
   * - ``yl2_tagpipe``
     - bank
     - input queues, lookup pipeline T0 to T4, hit actions, parking and replay,
       grant credits, completion write queue
   * - ``yl2_dir``
     - bank
     - tag and state arrays with SECDED, initialization walk
   * - ``yl2_repl``
     - bank
     - RRIP ranking and victim choice under the class way mask
   * - ``yl2_mshr``
     - bank
     - 32 miss entries and one maintenance entry, CAM, merging, memory reads,
       fills, miss grants, completion writes
   * - ``yl2_snoop``
     - bank
     - multicast snoops, snoop credits, response collection, dirty data routing,
       grant and snoop ordering
   * - ``yl2_data``
     - bank
     - four single-port data sub-banks, SECDED, access scheduling, atomic ALU,
       the bank's grant-with-data lane
   * - ``yl2_mem``
     - bank
     - AXI4 master, writeback buffer with read-after-write forwarding

Common pieces are ``yl2_fifo``, ``yl2_rr_arb``, ``yl2_credit``,
``yl2_secded_enc``, ``yl2_secded_dec``, ``yl2_rst_sync`` and the RAM wrappers
``yl2_ram_sp`` and ``yl2_ram_1r1w``. Arrays over 4,096 bits use ASAP7 macros
when ``YL2_SYNTH`` is defined (fakeram7_2048x39 for data, fakeregfile_128x64
for tag and state) and a behavioural model otherwise. Smaller arrays are
flops.

Crossbar lanes
--------------

Every lane is its own physical path and carries one beat per cycle. Credits
are counted in messages, except the grant-with-data buffers, which are counted
in lines.

.. list-table::
   :header-rows: 1

   * - lane
     - direction
     - sink
     - credits held by
     - depth
   * - request
     - source to bank
     - per-source slots of the bank input queue
     - cport, iop
     - 4 per source and bank
   * - eviction
     - core to bank
     - per-core eviction buffers
     - cport
     - 2 per core and bank
   * - snoop response
     - core to bank
     - ``yl2_snoop``, always accepted
     - none
     - none
   * - snoop
     - bank to cores (vector)
     - per-bank snoop buffer at the cport
     - bank (``yl2_snoop``)
     - 2 per bank and core
   * - grant with data
     - bank to destination
     - per-bank grant buffer at the cport or iop
     - bank (``yl2_tagpipe``)
     - 2 lines per bank and core (Budgets), 4 lines per bank for the iop
   * - grant without data
     - bank to destination
     - per-bank grant buffer at the cport or iop
     - bank (``yl2_tagpipe``)
     - 4 per bank and destination

On the request side the crossbar arbitrates round robin among the sources
addressing a bank, per lane, and keeps the choice for the second beat of a
two-beat message. The bank never refuses a beat. Every source has one output
per lane, so a source blocked for one bank waits for that bank.

On the response side every bank drives its own lanes to every destination's
per-bank buffers through one register stage. A destination merges its four
per-bank buffers round robin into its single grant channel and single snoop
channel. Message headers follow the layouts in ``yl2_defs.vh``
(``YL2_REQ_*``, ``YL2_RSP_*``, ``YL2_SNP_*``, ``YL2_GNT_*``).

Request lane
~~~~~~~~~~~~

A core's request channel is split by opcode at ``yl2_top`` into a request
buffer of two beats and an eviction buffer of two beats, so a dirty eviction
fits whole. ``core_req_ready`` is the AND of both buffers' not-full flops,
because it may not depend on the opcode. The cport drives the request lane
from the request buffer and the eviction lane from the eviction buffer, each
with its own credits per bank and its own first-beat flag. An eviction
therefore never waits for a request credit, and a request that waits for its
bank (all four slots held by parked requests, for example) stops only later
requests. Within each buffer the order is kept, so one core's requests reach
every bank in issue order, and so do its evictions. An eviction can overtake
an earlier request of the same core. That request is always to another line
(rule 1 of the L1 rules), so the overtaking changes no outcome.

An eviction with its credit in hand is taken by the crossbar within 21 cycles,
because the eviction lane of a bank serves every other core at most once (two
beats and a gap cycle) before it. The bank reserves two eviction slots per
core and returns a credit when the lookup frees the slot, so evictions sink
whatever the request slots hold. The checker of the cport asserts the bound.

Grant and snoop order
~~~~~~~~~~~~~~~~~~~~~

A snoop must never reach a core ahead of a grant that the bank issued to that
core earlier. Grants can leave a bank out of issue order (a data read waits
for its sub-bank while a later dataless grant goes at once), so ``yl2_snoop``
counts, per core, the grants issued (at T4 and by miss entries) and not yet
departed (last beat on the grant-with-data lane, or the beat on the
grant-without-data lane). A snoop is sent only when none of its targets has a
grant of the bank in flight. While it waits, ``sn_block_src`` stops T0 from
choosing requests and evictions of those targets, so the wait ends once the
grants already issued have left. Both response lanes
have the same latency to the cport. The cport holds a snoop at the head of its bank's snoop buffer while its line
matches a grant of S or E still waiting in the same bank's grant buffers, or
an entry of the acknowledge window. The window has one entry per grant of S or
E delivered to the core and not yet acknowledged, so one line can occupy two
entries (a core may evict and request a line again before it acknowledges the
first grant), and an acknowledgement removes one entry of its line. The window
holds eight entries per core, and no grant of S or E is delivered to the core
while it is full.

Bank pipeline
-------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - T0
     - source choice, grant credit take, set index to the tag and state arrays
   * - T1
     - array read
   * - T2
     - tag compare, syndrome check, MSHR CAM, bypass of older row writes and allocations
   * - T3
     - decision: hit action, merge, park, MSHR allocation, victim choice,
       writeback entry reservation, credit return
   * - T4
     - tag and state write, data request to ``yl2_data``, dataless grant
       issue, grant issue count to ``yl2_snoop``

Lookup sources in priority order are replays of parked requests, evictions,
new requests (round robin over sources, prefetches among them), and the
service lookups of maintenance, flush and scrub. A service lookup is issued
when the input queue offers nothing. A maintenance lookup that has waited 15
cycles takes T0 ahead of the queue. A flush or scrub lookup does so after one
cycle, and so does a maintenance lookup that holds the writeback claim
(Maintenance, flush and scrub). Maintenance therefore gets a lookup at least
once in every 16 cycles in which T0 may issue and the walks once in every two.

T0 takes the grant credits a request may need: one grant-with-data credit for
ReadShared, ReadUnique, ReadUncached and Atomic, one grant-without-data credit
for evictions and WriteUncached, and one of each for Upgrade. A request whose
credit is not available is not chosen. T3 returns what the outcome does not
use: both credits of a parked request, the unused one of an Upgrade, and the
credits of an allocating miss other than a WriteUncached. A non-allocating
read miss, a hit transaction and a WriteUncached that allocates hand their
credit to the miss entry (Held entries).

While a miss entry waits for a grant-with-data credit of a destination
(``ms_gntd_wait``), T0 takes none of that destination's credits. An entry waits
from the cycle in which its grant is ready (fill complete) until it holds a
credit, so every credit the destination frees in that time goes to the entries.
Otherwise the fill stage could spend the cycle's one credit take on another
destination in exactly the cycles in which the waiting destination frees a
credit, and T0 would take it for a new hit in the next cycle. The rule for the
entries that follows is stated under Miss entries.

Grants without data from T4 have the lane ahead of the miss entries. When an
entry's grant without data has been held off the lane for two cycles, T0
issues no lookup in the next cycle (``gntn_bubble``), and the empty slot
reaches T4 four cycles later. An entry's grant without data is therefore held
off for at most six cycles in a row.

MSHR completions take no lookup slot. They enter a write queue of four
entries, which writes one way's tag and state in a cycle in which T4 does not
write. T0 issues no lookup while the queue is full. A completion write is
bypassed into every lookup in T1 to T4 whose set it touches, so a T4 row write
never restores a way's old state. A T4 write that changes nothing is dropped.
When the head of the queue has waited four cycles behind T4 writes, T0 issues
nothing until the queue is empty. The bubbles reach T4 four cycles later, so
a completion write is in the array at most 25 cycles after it entered the
queue.

A lookup sees the MSHR allocations of older lookups (the one in T3 by a line
compare inside the tagpipe, older ones through the CAM) and every row write
that is not yet readable from the array. A lookup to a line that an older
lookup in T3 or T4 is acting on, its new line or its victim line, is treated as
if that lookup's MSHR existed. Victim choice in T3 also excludes the way that
the lookup in T4 reserved in the same set, because the CAM shows it only from
the next cycle.

``yl2_tagpipe`` contains only the instances of its sub-units, which are sized
for the layout flow. The input queue (``yl2_tagpipe_inq``) holds the request
and eviction slots and their choice at T0, ``yl2_tagpipe_svc`` the
maintenance, flush and scrub lookups and ``yl2_tagpipe_dec`` the decision of
T3. ``yl2_tagpipe_stage`` holds the grant credits, the choice between the
queue and a service lookup, the stage registers of T1 to T4 with the check and
the bypass of row writes, and the completion write queue. The signals between
the sub-units are not registered, so the split adds no stage.

Outcomes of T3
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - outcome
     - when
     - action
   * - hit
     - the line is present, no MSHR holds it, and no snoop is needed
     - state written at T4, grant issued at T4 (data read queued in
       ``yl2_data`` when the grant carries data), input slot freed
   * - hit transaction
     - the line is present and snoops are needed (grant table of the
       interface specification)
     - miss entry of kind transaction allocated, holding the request's
       grant credit. Read requests are granted by the entry when the
       responses are in. WriteUncached and Atomic park on the entry, which is
       held for their replay (Held entries).
   * - allocating miss
     - ReadShared, ReadUnique, Upgrade, WriteUncached, Atomic or prefetch
       misses
     - miss entry allocated with its victim. Read requests are granted by the
       entry. WriteUncached and Atomic park on the entry, which is held for
       their replay (Held entries).
   * - non-allocating miss
     - ReadUncached misses
     - miss entry allocated, memory read, grant forwarded from the fill
   * - requester's replay
     - the replay of a request parked on its own held entry finds the line
       present and the entry held (Held entries)
     - served as a hit with the grant credit the entry holds, entry released
       at T3
   * - requester's replay, line lost
     - as above, but the line is absent or its state word is uncorrectable
     - entry released and its credit returned, request parked on the entry
       until it retires and then looked up again
   * - adoption
     - a ReadShared, ReadUnique or Upgrade finds the line held by the entry of
       a prefetch that has no requester yet and has received no fill beat
     - the entry takes the request as its requester and grants it E with data
       from the fill. The request leaves its input slot and both its credits
       are returned, as for an allocating miss
   * - merge
     - the line's entry is an allocating miss waiting for memory, with fewer
       than four merged requests
     - the request parks on the entry and is recorded in it
   * - park
     - the line is held by an entry (a held one included, for every request
       but its requester's replay), no entry is free, every allowed way of
       the set is reserved, or no writeback entry is free for a dirty victim
       or a service lookup has claimed the next one freed
     - the request keeps its input slot and records its wake event: one
       entry, any entry, an entry of its set, or a writeback entry
   * - ECC replay
     - a correctable tag or state error in the set
     - corrected row written at T4, request looked up again once

A prefetch whose line is present or held by an entry (or by the lookup in T4)
is dropped without a snoop. Otherwise it is an allocating miss that sends no
grant, and its fill leaves the line with no sharer. Like a request it parks
when no entry, way or writeback entry is free. The first read that meets the
prefetch's entry before its fill is adopted, so a demand stream that runs
into its own prefetches does not hold its input slots for a whole memory
round trip. Later reads of the line merge as usual, which keeps the order of
arrival.

Parked and merged requests are replayed in the order of their arrival at the
bank, except that the requesters of held entries go first (Held entries). A
request whose wake event (the retirement of its entry, of any entry or of an
entry of its set, or a freed writeback entry) happened while it was between T2
and T3 is replayed at once, so no wake event is lost.

Victims
~~~~~~~

Victim choice takes, among the in-service ways allowed to the requester class
and not reserved by an entry of the set, an invalid way first, then the RRIP
choice among lines no L1 holds, then the RRIP choice among lines an L1 holds.
When no way of the class mask is in service, all in-service ways are allowed.
RRIP is SRRIP with a 2-bit RRPV, insertion at 2, promotion to 0 on a hit and
aging of the whole set by the distance of its oldest line to 3, written by
the T4 of the miss.

A victim that is dirty in the L2, or that may be dirty in an L1 (owner valid),
needs a writeback entry, reserved at T3. A dirty victim's array read into the
entry is queued in ``yl2_data`` at T4. A victim held by L1s is
back-invalidated through ``yl2_snoop``, and its snoop data goes to the
writeback entry, where it takes precedence over the array data whichever
arrives first. The entry is not written to memory until the back-invalidation
is complete. The memory read of the new line is issued when the
back-invalidation is complete, or at once when there is none. The new tag and
state are written by the completion, and the CAM protects both the new line
and the victim line until then. The victim line leaves the CAM when the
completion write is in the array, and a later miss on it is served from the
writeback buffer while its write is open.

Maintenance, flush and scrub
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``yl2_tagpipe_svc`` holds the three services. Each has its own state (ready,
in the pipeline, parked on a wake event, or draining), and T0 takes
maintenance first, then flush, then scrub. A service lookup carries a line
address whose tag is zero unless the operation names a line. Only an address
operation uses the CAM result. The other lookups work from the row and from
the ways that entries reserve (``ms_set_ways_t2`` and the allocation in T4).
Tag and state errors in a service lookup are handled as in a request, and the
lookup is then repeated.

An operation by set and way first looks up its set. If the way is valid and
in service, the operation continues on that way's line by address, otherwise
it ends. An address operation on a line held by an entry parks on the entry.
On a present line, snoops are needed when an L1 owns the line (clean) or
when any L1 holds it (invalidate, clean and invalidate). The action is
listed below.

.. list-table::
   :header-rows: 1

   * - operation
     - without snoops
     - with snoops, through the maintenance entry
   * - clean
     - a dirty line is read into a writeback entry and its dirty bit is
       cleared at T4
     - SnoopDowngrade to the owner, whose data is written to the array. The
       completion keeps the tag and writes the state with the owner cleared
       (dirty when data returned). The maintenance entry is held, and the
       operation is looked up again, ends without snoops and releases it.
   * - invalidate
     - the way is invalidated at T4
     - SnoopInvalidate to every holder. Snoop data goes to the array copy
       that is dropped, and the completion invalidates the way.
   * - clean and invalidate
     - a dirty line is read into a writeback entry, and the way is
       invalidated at T4
     - SnoopInvalidate to every holder. A writeback entry waits for the
       snoops and takes the array copy (if dirty) and the snoop data, and the
       completion invalidates the way.

An operation that needs the maintenance entry or a writeback entry that is
not free parks until one is freed. A clean's second lookup that finds no free
writeback entry parks on the writeback wake event and keeps the maintenance
entry held. ``bk_mnt_done`` is pulsed once the operation's lookup has ended,
the maintenance entry it took has retired and the writeback entry it took is
free again (``mm_wb_freed_idx``).

The flush walk looks up sets 0 to ``SETS`` - 1 in order and handles one way
per lookup, the lowest valid in-service way of the set not yet handled. A
way that no L1 holds is invalidated at T4, after a read into a writeback
entry when it is dirty. A way that an L1 holds is handled as clean and
invalidate with snoops. Ways reserved by entries are waited for (the walk
parks until an entry of the set retires). The lookup that handles the last
way left also ends the set, and a lookup that finds no way left ends it too.
Walk lookups issue back to back, and one that reaches T3 after its set has
been finished is ignored, so an idle flush is limited by the writeback
entries and the write channel. After the last set the walk waits until every
writeback entry in use at that time has been freed, which covers the victims
of earlier requests too, and then pulses ``bk_flush_done``.

Two rules keep traffic from holding the walk back. While the walk is on a
set (``flush_set``, from the cycle after the previous set ended), a request
lookup in that set whose outcome would allocate a miss entry parks with the
set wake event instead, so the ways of the set are released by the entries
already there and no new one is reserved. The walk pulses
``svc_set_left_valid`` with the set in the cycle after it leaves it, which
wakes those requests like a retirement in the set. While the walk is parked
on a writeback entry (``flush_wb_claim``), a request lookup that needs one
parks on the writeback wake event, so the next freed entry is taken by the
walk unless a maintenance operation has claimed it. The claim ends with the
walk's next lookup outcome that is neither a park on a writeback entry nor a
repeat of the lookup, or when the walk leaves the set. A lookup is repeated
after a tag or state error, and when a wake event during the lookup turns its
park into a replay. A repeat keeps the claim, because the requests woken by
the same freed entry would otherwise take it first. The end of the claim
(``flush_wb_release``) wakes the requests parked on the writeback event like
a freed entry, because the walk may end the claim without taking an entry and
no further entry may be freed.

A maintenance operation claims writeback entries in the same way, ahead of
the walk. When a maintenance lookup parks on the writeback wake event,
``mnt_wb_claim`` is set, and so it is when the lookup decided to park on it
but an entry freed during the lookup turned the park into a replay. Without
the second case the requests woken by that free could take it, and under a
steady stream of frees the maintenance lookup could meet every free this way. While it is set, a request lookup whose victim needs
a writeback entry parks on the writeback wake event, and so does a walk
lookup that needs one. The woken maintenance lookup takes T0 after one cycle,
so misses with dirty victims wait for only a few cycles per freed entry. The
claim ends as the walk's does, with the operation's next lookup outcome that
is neither a park on a writeback entry nor a repeat. Its end
(``mnt_wb_release``) wakes the requests and the walk parked on the writeback
event, for the same reason as the walk's. While the claim is set, a
writeback entry can be reserved only by the maintenance lookup or by the
action on an uncorrectable state word, which also needs the maintenance entry
to be free. The walk gives way because the operation needs one entry, whereas
the walk could take one for every dirty line it passes before it reaches the
operation's set. One claim is enough, because a bank runs one maintenance
operation at a time.

Flush and scrub both want T0 for long stretches. When both want it, the one
that did not take the last service lookup goes first, so each gets at least
one lookup in every four cycles in which T0 may issue.

Each scrub tick adds a set to the count of sets due (``scrub_due``, up to
15). A set scrub starts when the count is nonzero and no set is being
scrubbed, and the next one starts in the cycle after a set ends. Each scrub
lookup checks and corrects the row like any lookup, then sends the lowest
valid in-service way not yet scrubbed to ``yl2_data`` as a scrub request
(``tp_dreq_op_t4`` = 4). Ways reserved by entries are skipped. The lookup
that sends the last way, or that finds no way left, ends the set.

Re-staged pipeline
~~~~~~~~~~~~~~~~~~

The RTL has the five-stage pipeline described above. This subsection gives
the plan of a re-staged pipeline, which keeps the five stages and their names
but moves work between them so that every stage fits the 2,353 ps clock at
the ASAP7 slow corner. T0 only chooses, and the array address is
driven from the T1 registers. T1 also runs the miss entry match. T2 checks
the row, compares the tags and chooses the victim. T3 decides from
registered inputs only, and T4 writes. The lookup in T3 does not feed
the match or the victim choice of the lookup behind it, because set spacing
at T0 keeps every pair of lookups of one set at least three stages apart.

Every stage must fit 2,118 ps, the period less the 10% setup uncertainty of
the layout constraints, and flop clock-to-output and setup take about 90 ps
of that. The estimates below are from logic depth, scaled by the 1.1 ns of a
32-bit add stage at the slow corner. The tag and state macros
(fakeregfile_128x64) give their data 218 ps after the clock and need their
address and enable 50 ps before it.

.. list-table::
   :header-rows: 1
   :widths: 7 33 38 22

   * - stage
     - reads
     - computes
     - estimate
   * - T0
     - registers only: the eligibility vectors of the request and eviction
       slots, the age matrix, the round-robin pointers, the service
       requests and the T0 hold flop
     - oldest replay (requesters of held entries first), eviction and new
       request round robin, prefetch, service choice, the slot header into
       T1. From the choice, the slot phases and
       the eligibility vectors of the next cycle.
     - 1,000 ps to the T1 registers, 1,400 ps to the eligibility vectors
   * - T1
     - T1 registers, the registered miss entries, the grant credit counters,
       ``ms_gntd_take`` of the cycle, the set in T2
     - array address and read enable straight from the T1 registers. Line
       and victim line compare against the 33 entries, reserved ways of the
       set, merge and adoption flags. Grant credit take, and the bubble
       check of the pick against the credit and the set in T2.
     - 200 ps to the macro pins, 1,100 ps for the match, 900 ps for the
       credit take
   * - T2
     - array rows with the write of the cycle merged by ``yl2_dir``, T2
       registers, the reserved ways from T1, the head of the completion
       write queue
     - SECDED check and correction of the 16 tag and 16 state words, tag
       compare and hit way, victim choice (``yl2_repl``) beside it, error
       way and syndrome. The queue head is merged into the row on its way
       to T3.
     - 1,550 ps through the victim choice, 1,350 ps through the hit
   * - T3
     - registers only: the row and header, the hit way, the victim way, the
       match and the wake events recorded since T1, ``ms_free_count``,
       ``ms_maint_free``, the lowest free miss and writeback entries,
       ``mm_wb_avail``, the flush state
     - outcome, allocation and merge, writeback reservation, slot outcome
       and credit returns, the row write and the choice of the write of the
       next cycle
     - 1,550 ps, with the allocation enables in ``yl2_mshr``
   * - T4
     - T4 registers and the write port registers
     - array write, data request to ``yl2_data``, dataless grant onto the
       lane, grant issue count to ``yl2_snoop``
     - 400 ps

T2 is the deepest stage that holds a RAM read. The victim choice ends in its
one-hot way, and T3 selects the victim's tag and directory word with it. No
stage holds the victim choice and a compare or decode of its result, and no
stage holds a match followed by a priority pick and a RAM address. The
worst path of the pipeline of the RTL runs from the T3 header through the
decision, the victim choice and the entry match into the next T3 (about
3,700 ps in the synthesis run of commit 3bd4737). The plan breaks that loop at
three places: the victim is chosen in T2, the match does not depend on the
merge of the cycle, and the lowest free miss entry is a register.

Set spacing
^^^^^^^^^^^

A lookup holds its set in T1, T2 and T3. T0 picks no slot whose set is held.
A request without a hold is also not picked while a completion of its set is
in the write queue, because the lookup would find the entry and park on it,
while the entry retires within the queue bound anyway. Service lookups and
requests that hold a resource skip only the held sets, because completions of
one set can follow each other for as long as its misses keep filling. The
requester of a held entry counts as such a request. Its release bound
(Held entries) is stated for the pipeline of the RTL, and in this plan each
pick of a requester whose set is held costs up to three more counted cycles,
and each bubble at T1 one. The
merges below cover a completion that lands during their lookup, as they do
for a completion that enters the queue after the lookup was picked. The eligibility vectors of a
cycle are computed in the cycle before. They leave out every slot whose set
is that of the lookup then in T1 (in T3 by the time the new pick reaches T1)
and, for requests without a hold, of a queued completion or of the completion
offered to the queue in that cycle. They cannot include the pick made in that
cycle, so T1 compares its set with the lookup in T2 and turns itself into a
bubble when they match.

The consequences are these. A lookup in T1 sees the lookup of its set ahead
of it in T4 at the nearest. That lookup's allocation and merge entered the
miss entries at the end of its T3, so the match in T1 finds them without a
bypass, and allocations of lookups in other sets cannot match the line or
reserve a way of the set. Its row write is in the array or in the write port
of the same cycle. The line compare with the lookup in T3, the reservation of
the way of the lookup in T4, the T4 write bypass into T1 to T3, the
cancellation of a hit by a tag written in T2 or T3, the quiet replay behind
an older repair and the same-cycle merge term of the merge limit are not
needed.

Row writes
^^^^^^^^^^

The write port of the tag and state arrays is driven from registers. The
write of a cycle is chosen in the cycle before: the row write of the lookup
then in T3, or else the head of the completion write queue. A lookup's row
write therefore reaches the array in its T4, as in the RTL, and a completion
leaves the queue when it is chosen. ``tp_cmp_done_valid`` pulses in the
cycle in which the write reaches the array.

Only completion writes can reach a row that a lookup in flight has already
read, because older lookups of the set write no later than the younger one's
T1. Each cycle of the lookup in which such a write can land is covered:

.. list-table::
   :header-rows: 1

   * - write lands in the lookup's
     - covered by
   * - T1 (address cycle)
     - the write-first bypass of ``yl2_ram_1r1w``
   * - T2 (data cycle)
     - ``yl2_dir``, which merges the write of the cycle into the row it
       reads out, comparing the registered write set with the registered read
       set
   * - T3
     - the merge of the queue head into the row registered for T3 when its
       set matches, whether or not the head is chosen for the next cycle
   * - T4
     - nothing needed. A completion can land only when the lookup does not
       write.

The merge into T3 may hold a write that reaches the array a few cycles later.
That is safe because a completion writes only the way that its entry
reserves, and the lookup saw that entry at T1. The lookup never hits,
chooses or ages that way, and the merged content is what the array will
hold. The check results of every merged way are dropped, as in the RTL, so a
repair of that way is written only when the completion lands after it. A
lookup's own write covers only the ways it changes, so a completion that lands
after it is kept.

A completion reaches the array in the cycle after it leaves the queue, one
cycle later than in the RTL. T0 stops four cycles ahead of the T4 writes, as
in the RTL, because the T0 hold flop is loaded from the next-state values of
the queue count and of the urgent flag, so the wait in the queue keeps its
bound and only that cycle is added. A completion is in the array at most 26
cycles after it entered the queue (25 in the RTL), an unloaded miss writes its
completion five cycles after the last R beat (four in the RTL), and the read
ID reuse figure of the interface specification becomes 35 cycles (34 in the
RTL), with the bound of the mshr checker.

T0 from registered state
^^^^^^^^^^^^^^^^^^^^^^^^

T0's choice uses no miss entry, snoop or grant counter state computed in the
same cycle. Each input is registered a cycle ahead, and the pick it allows
is made safe as follows.

.. list-table::
   :header-rows: 1

   * - input
     - registered from
     - when the pick turns out not to be allowed
   * - grant credits
     - the counter values of the next cycle, less one credit for a pick of
       the same destination in this cycle
     - T1 takes the credits. When ``yl2_mshr`` takes the last grant-with-data
       credit of the destination in that cycle, it keeps its priority and
       T1 becomes a bubble.
   * - set held
     - the set in T1 and the completion write queue
     - the set check of T1 against T2 (bubble)
   * - snoop block
     - ``yl2_snoop`` registers ``sn_block_src`` from the snoop that is at
       the head in the next cycle and the grant counts after this cycle
     - nothing. A request picked in the first cycle of a snoop wait issues
       its grant, which is counted as usual, and the wait ends once the
       grants in flight have left. The grant may leave before or after the
       snoop. It is for another line, because the snoop's line is held by
       its entry.
   * - wake events
     - the slot phases of the next cycle
     - nothing. A request woken in a cycle is eligible in the next, as in the
       RTL.
   * - T0 hold (``dt_hold``, write queue full or urgent, initialization)
     - the next-state values of the write queue count and urgent flag, and
       ``dt_hold`` of the cycle
     - nothing. T0 stops for the write queue in the same cycle, as in the
       RTL. ``dt_hold`` takes effect a cycle later, so up to five lookups
       (four in the RTL) reach ``yl2_data`` after a sub-bank queue has fewer
       than eight free places, which the eight places cover.

A bubble at T1 returns its slot to the phase it had (queued or woken), with
its age unchanged, and takes no credit. A service lookup that becomes a bubble
is offered again. A request that arrives on a lane is given its eligibility
from its own header in its arrival cycle, so T0 can pick it in the next cycle
as in the RTL.

Miss entries and wake events
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The match in T1 is combinational over the registered entries, as in T2 of the
RTL, and its result is registered into T2 and T3. ``yl2_mshr`` gives the lowest
free miss entry and ``yl2_mem`` the lowest free writeback entry as registers,
computed a cycle ahead, and T3 uses them with the
registered free counts. The merge limit and the adoption test read only
registered entry state, because two lookups of one line are never in T1 to
T3 together.

The match result is two cycles old at T3 (one in the RTL). The adoption test
therefore also excludes an entry whose fill beat ``yl2_mem`` offers in that
cycle, so no fill beat passes the fill stage between the match and the
adoption. A retirement or a freed writeback entry in the T1, T2 or T3 cycle
of a lookup is recorded with it, and a lookup that parks at T3 on an event
of that kind is replayed at once, so no wake event is lost.

Signals that change
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - pipeline of the RTL
     - re-staged pipeline
   * - ``tp_cam_line_t2``, ``tp_cam_set_t2``
     - line and set in T2
     - ``tp_cam_line_t1``, ``tp_cam_set_t1``, from the T1 registers
   * - ``ms_cam_hit_t2``, ``ms_cam_idx_t2``, ``ms_cam_victim_t2``,
       ``ms_cam_mergeable_t2``, ``ms_cam_adopt_t2``, ``ms_set_ways_t2``
     - match of the T2 line
     - the same fields with the suffix ``_t1``, registered into T2 and T3.
       The merge flag has no term for the merge of the cycle, and the
       adoption flag excludes an entry with a fill beat offered in the cycle.
   * - ``ms_alloc_idx``
     - lowest free entry of the cycle
     - register, the lowest free entry after the allocation and retirements
       of the cycle before (32 for maintenance, as in the RTL)
   * - ``mm_wb_avail``, ``mm_wb_free_idx``
     - from the valid flags of the cycle
     - registers, from the valid flags after the reservation and frees of the
       cycle before
   * - ``sn_block_src``
     - from the grant counts after the cycle
     - register, from the snoop at the head in the next cycle and the grant
       counts after this cycle
   * - ``tp_dir_wen`` and the write address, masks and data
     - T4 row write or the queue head, selected in the cycle
     - write port registers, loaded in the cycle before
   * - ``tp_cmp_done_valid``, ``tp_cmp_done_idx``
     - pulse when the head leaves the queue, which is the cycle of its write
     - pulse in the cycle in which the write reaches the array, one after it
       leaves the queue

Latency and bandwidth
^^^^^^^^^^^^^^^^^^^^^

The unloaded read hit keeps the 13 cycles of the budget table: request
buffer 1, cport 1, crossbar 1, input queue 1, T0 to T4 5, data read 1,
correction 1, crossbar 1 and cport 1. With the request queue per bank in
the core port (below) it takes 14, the budget.

Random hits of eight cores fall on 4 banks of 512 sets. A bank must sustain
0.85 lookups per cycle for 108.8 bytes per cycle, half of them hits and half
L1 evictions. Set spacing costs a lookup only in two cases. A pick whose set
matches the pick of the cycle before becomes a bubble, which happens for 1 in
512 random picks, or 0.0017 lookups per cycle at 0.85. T0 idles for a held
set only when every eligible slot is in the one set held in T1, which is 1 in
512 with one eligible slot and (1/512)^k with k slots in random sets. T0 therefore takes at least 0.996 lookups per cycle, above the 0.85
needed, and the grant lane (one beat per cycle) remains the limit, so random
hit bandwidth stays at or above 108.8 bytes per cycle. Line streams of a core
or of the I/O port move to a new set with every line of a bank and are not
spaced. Two requests of one line are looked up three cycles apart rather than
back to back.

Services
^^^^^^^^

Flush and scrub lookups obey the spacing too, so the lookups of one set are
three cycles apart instead of back to back. Alone, a walk or a scrub
therefore needs up to 52 counted cycles for a set of 16 ways (16 lookups at
one per three cycles, and 4). With both running on different sets each gets
one lookup in four, and the flush bound of 68 cycles holds. When the
walk and the scrub are on the same set, they share its one lookup in three
cycles, so each gets one in six and needs up to 100 counted cycles (16 lookups
at one per six cycles, and 4). For the re-staged pipeline the interface
specification and the checkers must state these bounds: 52 for a scrub (36 in
the RTL) and for its rate condition, 68 for the walk and for a scrub during a
flush-all except on the set that the walk is on, and 100 there.

A maintenance lookup that has waited 15 cycles stops the input queue, as in
the RTL. It does not wait for queued completions of its set, so when its set
is held it waits at most 3 cycles for the lookup of the set to leave T3. The
maintenance bound of the interface specification becomes 19 cycles (16 in the
RTL).

Input queue changes
^^^^^^^^^^^^^^^^^^^

A plan for the input queue is kept beside this one, and it is not in the RTL
either. It gives held wakes for parks on miss and writeback entries, in which
a freed entry is held for a request parked on it, chooses prefetches last at
T0 and places a request queue per bank in the core port. Its held-wake rule
applies to the re-staged pipeline unchanged. The wake test reads registers
only (the counts, the holds and the slot phases), so the re-staged pipeline
needs no flag of its own and no decode of the victim choice for it. With the
input queue plan, the re-staged pipeline adds the following.

* The comparison of the free count with the holds and waiters, which decides
  whether a request without a hold finds a resource free at T3, is computed a
  cycle ahead and reaches T3 as a register.
* A holder waits at T0 for its set as well as for its grant credits. It skips
  only the held sets, never a queued completion, so the wait ends within three
  cycles, once the lookup of the set ahead of it has left T3. That lookup is
  already in the pipeline, so no cycle of waits can form. A bubble at T1 keeps
  the hold, which ends at the holder's next T3.
* The prefetch level is a fifth priority in the T0 choice over the same
  registered eligibility vectors, and "nothing else eligible" is judged on
  those vectors.
* The request queue per bank adds one cycle ahead of the bank and nothing
  inside it. The arrival eligibility from the lane header is unchanged.
* While the walk's or the maintenance operation's writeback claim is set, a
  freed writeback entry gives no held wake to a request, because the claimant
  is its holder. The end of a claim gives held wakes only for entries still
  free then, and the maintenance and walk lookups compare the free count less
  the holds of requests.

Without the input queue plan, the wake rule of the re-staged pipeline is
open.

Ordering
^^^^^^^^

The interface specification allows two orders that the one-cycle-old view at
T0 produces. The requests that wait in one miss entry are served in any
order, each from the state that the one before left, because a waiter whose
requester has no free grant buffer place is passed by a later one. A grant
whose request is chosen in the first cycle of a snoop wait can reach the core
before or after the snoop (Where requests meet). The pipeline of the RTL
meets both rules.

Miss entries
------------

Each bank has 32 entries for misses and hit transactions and one maintenance
entry. No two entries hold one line, counting victim lines. Memory reads use
the entry index as the AXI ID. A miss without a back-invalidation loads its
read into the request register from the allocation itself, and ``yl2_mem``
passes a read through its empty read queue, so the AR handshake can come two
cycles after T3. Fill beats are written to the data array (for
allocating misses) and forwarded to the grant lane in the same cycle when the
entry holds a grant credit. An allocating miss tries to take the credit when
its first fill beat arrives, unless another entry already waits for a credit
of the same destination, which is then served first. Without one, the grant
is read from the array once a credit is free. An entry retires when its grant
has been issued and its completion write has reached the array (a held entry
only after its release, Held entries), and it then wakes the requests parked
on it.

The completion of an allocating miss is chosen in the cycle in which its last
fill beat goes to ``yl2_data`` and is offered to the write queue in the next,
because the completion word does not depend on the data. In an unloaded bank
the completion write is in the array four cycles after the last R beat, and
the entry retires in the cycle after that.

Retirement bound: once the memory has returned the last beat of a fill at the
unit's port, an entry retires within 6 counted cycles. Each counted cycle
moves the entry on by one of these steps, and no more than six are left after
the last beat:

- the closing beat leaves the fill stage;
- the completion is loaded into the completion register;
- a grant credit is taken;
- the grant is loaded into the array read or dataless grant register;
- the grant is accepted by ``yl2_data`` or the dataless grant lane;
- the writeback entry is released.

A cycle is not counted when the entry waits for a grant credit, the data
array or the dataless grant lane, space in the completion write queue, or its
completion in the queue. Nor is it counted when another entry is served ahead
of it, which happens in these cases:

- the completion, credit take, array read, dataless grant, release or
  retirement arbiter chooses another entry while this one requests;
- the fill stage takes the cycle's grant credit for another entry while this
  one wants a credit.

The six arbiters are round robin over the 33 entries, so while an entry keeps
requesting, each of them chooses another entry at most 32 times before it.
The release and retirement arbiters move on in every cycle in which they
choose, because neither waits for a handshake. The fill stage takes a credit
only with the first beat of a line, and a first beat needs one of the four fill
buffer credits of ``yl2_mem``, which its line holds until the second beat has
passed. In any five consecutive cycles at most four carry a first beat, so the
fill stage holds the credit take for at most four cycles in a row.

The waits themselves have these limits:

.. list-table::
   :header-rows: 1

   * - wait
     - limit
   * - grant-with-data credit, entry ready
     - the destination frees at most 35 credits before one is held for the
       entry. T0 takes none of them, and each is taken by one of the other 31
       entries or by one of at most 3 entries allocated by lookups already
       past T0 when the wait began, each once. From a free credit, at most
       32 takes for other entries
   * - dataless grant lane
     - 6 cycles in a row (Bank pipeline)
   * - completion write queue
     - 25 cycles from acceptance to the array, asserted by the mshr checker
   * - data array
     - none stated

The bound and the limit of the six arbiters are proved for the shipped 33
entries, as described under Retirement bound in the verification document,
and ``yl2_rr_arb_sva`` asserts the limit for every round-robin arbiter in
simulation. The reuse of a read ID that follows from the bound is stated
under Memory masters in the interface specification.

A hit transaction is bounded from the cycle in which its last snoop response
reaches the unit (``sn_done_valid``). It retires within 6 counted cycles after
that cycle, with the same waits and passes left out, because its credit is
held from the allocation and the steps left are the grant load and acceptance
and the completion. The miss entry testbench checks that figure for every hit
transaction (its tests reach 2). The maintenance entry sends no grant and
retires within the same 6 counted cycles after its last snoop response, the
steps left being its completion and, when it holds a writeback entry, the
release. The testbench's maintenance case checks that (it reaches 2), and no
proof covers either kind.

The bound holds for entries that retire. A non-allocating read whose grant
was not forwarded at its first beat, and a grant without data that has no
credit, have no way out. The tag pipeline must hand such entries the
requester's credit (``tp_alloc_credit_t3``), which ``yl2_tagpipe_sva``
asserts in every run. The liveness proof that assumes it (``mshr_retire:live``)
shows that every allocated entry then retires within 9,355 cycles, under the
environment bounds given in Progress of the miss entries in the verification
document.

No arbitration could keep the count at 6 once passes are counted. Completions
that pile up while the write queue refuses them leave one at a time when it
accepts again, and the last of up to 32 waits one counted cycle for each
completion ahead of it.

Held entries
~~~~~~~~~~~~

Some requesters are performed by their own replay after the entry has put
the line in the array: a WriteUncached or Atomic that allocated a miss or a
hit transaction (the I/O port's line writes included), and a clean whose
line had an L1 owner, on the maintenance entry. Such an entry is allocated
with ``tp_alloc_hold_t3`` and is held once its completion write is in the
array, its writeback entry, if any, is released and it holds the grant
credit of its requester's replay. A held entry keeps its line in the CAM and
its way reserved, so no lookup chooses the filled line as a victim and every
other request of the line keeps waiting on the entry. The entry becomes held
where it would otherwise retire, through the retirement arbiter, and pulses
``ms_held_valid`` with its index instead of ``ms_retire_valid``. The pulse
wakes the requests and service lookups parked on the entry, including one
between T2 and T3, as a retirement would. It is not a wake event for a wait
on any entry or on an entry of the set, because no entry or way is freed.
Other requests that replay find the line held again and park on the entry
once more.

A WriteUncached keeps the dataless credit its request took at T0, which T3
hands to the entry at allocation (``tp_alloc_credit_t3``). An Atomic is
allocated with ``tp_alloc_gnt_data_t3`` set, and its entry takes a data
credit of the requester through the credit take of the entries before it
becomes held, waiting for it like an entry with a grant ready
(``ms_gntd_wait``). The clean needs no credit. The input slot that parks on
its own allocation is marked as the entry's requester. Its replay needs no
credit at T0 and takes none, so once woken it waits only for T0's choice.
There the woken requesters of held entries go ahead of every other woken
request, and among themselves in the order in which their requests arrived
(``yl2_tagpipe_age``). Both orders are kept in flops (the slot's mark and the
arrival order), so the choice costs no logic after the eligible inputs.

The requester's replay is recognized by its slot's mark or, for the clean, by
the maintenance lookup meeting the maintenance entry, and the CAM must show
the entry held at T2 (``ms_cam_held_t2``, from the cycle after the pulse).
Every other request of the line, one of the same source included, parks on
the entry until it retires, and a prefetch of the line is dropped. The replay
is served on the line as a hit, its grant using the entry's credit, and at T3
releases the entry (``tp_release_valid_t3``), which clears the mark. The
entry then retires as usual and wakes the requests still parked on it. A
replay that is cancelled at T3 (an ECC replay, for example) releases nothing,
keeps its mark and is looked up again, and one that parks for a writeback
entry keeps the entry held. A replay whose outcome would be a park on its own
entry releases the entry, returns the entry's credit at T3 and waits for the
retirement instead, because the entry waits for the replay. This covers a
WriteUncached or Atomic whose line is absent, because its way was taken out
of use while the entry was held, or whose way has an uncorrectable state
word, which is then looked up again as a new request. It also covers a clean
that needs the maintenance entry for an uncorrectable state word in its set,
or whose own way has one, which is looked up again once the entry has
retired. A clean whose line is absent releases the entry and ends.

An uncorrectable state word of a way that an entry reserves is left to the
entry, as for a way written since the read. No lookup takes the maintenance
entry or the way out of use for it, and the error is not counted. The
entry's completion writes the word again, or the requester's replay of a
held entry finds it and starts over as above.

A held clean that finds no free writeback entry parks on the writeback wake
event with the maintenance entry held and sets the maintenance claim on
writeback entries (``mnt_wb_claim``, Maintenance, flush and scrub). No request
or walk lookup can then take a freed entry, and the action on an uncorrectable
state word cannot either, because the clean holds the maintenance entry. The
clean's second lookup therefore takes the first writeback entry freed after
it parked, and releases the maintenance entry in the same lookup, unless it
meets an uncorrectable state word and starts over as above.

An entry becomes held within the retirement bound, counted as for its
retirement, with the credit take of an Atomic's entry as the step of its
grant. It retires within the bound counted from its release, whose steps are
only the retirement itself. The release comes within these bounds:

* The requester's slot wakes in the cycle after the held pulse. A cycle is
  counted when T0 offers its lookup to the input queue (``pick_enable_t0``
  of ``yl2_tagpipe_slot``) and the requester's source is not blocked by a
  snoop (``block_t0``). In every counted cycle T0 chooses either the slot or
  an older woken requester of a held entry. An older slot is chosen that way
  at most once, because a served replay frees its slot and a new request
  takes a slot younger than every occupied one. It is chosen again only after
  its lookup is repeated after a tag or state error, or after its replay
  released its entry unserved and its request allocated a held entry again.
  At most 35 request slots are older, so the replay is chosen within 36
  counted cycles, plus one for each of those events meanwhile.
* The chosen replay releases the entry at T3, three cycles later, unless its
  own lookup is repeated after a tag or state error. Such a lookup is woken
  again at once, except after an uncorrectable tag or state word in another
  way of the set while the maintenance entry is busy or no writeback entry is
  free. It then parks on the maintenance entry or for a writeback entry with
  its entry still held, and waits for that entry's retirement or the next
  freed writeback entry.
* A held clean is released by the second lookup of its operation. T0 takes
  it ahead of the queue once it has waited 15 cycles, or one cycle while it
  holds the writeback claim, and a clean that needs a writeback entry takes
  the first one freed after it parked.

T0 offers its lookup to the input queue in every cycle in which the lookup
pipeline can take one, except those in which a flush, scrub or maintenance
lookup takes it after waiting, and those come at most every other cycle. A
snoop blocks every source among its targets while any of them has grants in
flight, which ends when the L1s take their grants. The proof ``release_pick``
shows the counted bound of the first item on the input queue, and
``release_decide`` that a replay of the requester of a held entry releases
it unless repeated after a tag or state error, and that a held clean's
second lookup does so unless it parks for a writeback entry
(Progress of the miss entries in the verification document). The liveness
proof of the miss entries takes a release within 128 cycles of the held
pulse, which these bounds give when the cycles that are not counted are
few enough (environment bounds in the same section). The read ID reuse
figure of the interface specification holds for entries that are not held.

``yl2_mshr`` contains only the instances of its sub-units, which are sized
for the layout flow. ``yl2_mshr_ctl`` holds the progress of every entry, its
kind, the fill stage, the arbiters and the retirement choice, and gives every
other sub-unit the entry index of each read. ``yl2_mshr_gnt`` holds the
requester, opcode, grant state, directory word and snoop fields, and
``yl2_mshr_cam`` the set and way with the CAM result. The line and victim line
are split by address bits over two instances of ``yl2_mshr_line``, each of
which compares its half for the CAM. Each output register sits in the
sub-unit that holds its field, and the signals between the sub-units are not
registered.

The maintenance entry is allocated with ``tp_alloc_gnt_state_t3`` S for a
clean, which keeps the tag and applies the snoop responses to the directory
word it was given, or I for every other use, whose completion invalidates the
way.

A line whose state is uncorrectable while its tag is intact takes the
maintenance entry at the lookup that finds it. Every core is sent
SnoopInvalidate, the writeback entry is reserved with ``tp_wb_poison_t3`` so
that the line reaches memory poisoned, and the way is taken out of use. A way
with an uncorrectable state word and no valid line is taken out of use at
once. The last in-service way of a set is never taken out.

Memory port
-----------

``yl2_mem`` drives the bank's AXI4 master. Reads carry the miss entry index as
their ID, so at most 32 are outstanding, and R beats are always accepted. A
beat is poisoned when its response is SLVERR or DECERR or ``ruser`` is set.

The writeback buffer holds victim lines in 32 line entries and issues them
through 16 AXI write slots. A line entry is reserved at T3 and receives the
array copy of the line from ``yl2_data`` and, for an L1-held victim, the copy
from the back-invalidation, which replaces the array copy whichever arrives
first. An entry is ready to write when it holds its data and, for an entry that
waits for a release, after ``ms_wb_release_valid``. A ready entry takes the
lowest free write slot, whose index is the AWID. An AW can be issued in every
cycle in which a slot is free, and entries wait for a slot in round-robin
order. The index of every issued entry joins the W order queue (16 places,
one per slot), from which the W beats are read out of the line RAMs in AW
order, one beat per cycle, into a W queue of four places. Space in the W queue
is reserved before the read, so the W channel can take a beat in every cycle.
When the order queue is empty, the first beat is read in the cycle of the AW.
A read forwarded from the buffer takes the RAM read port before the W beats.
A forward reads its two beats in consecutive cycles, except that it waits in a
cycle whose fill output is taken by an R beat or a stored second beat, and the
next forward can start only in the cycle after the second beat has been read.
The port is left to the W beats in at least one cycle of every three, and a W
beat with a free place in the W queue waits at most two cycles for it, however
many forwards are queued.
A slot is freed when its B response arrives, so at most 16 writes are
outstanding.
The line entry is freed with it, except while a read is being forwarded from
the entry. Such an entry is freed, and ``mm_wb_freed`` pulses, once the
forward has read its second beat, because a victim reserved in the entry at
once would overwrite the beat still to be forwarded. An entry that receives
no data is freed at its release without a write and takes no slot. A B error frees the entry like
any other B and is reported on ``mm_err_*``. At most one entry is freed per
cycle, and ``mm_wb_freed_idx`` names it, so the bank can tell when the B
response of a given writeback has arrived.

The line data is kept in two RAMs of 64 beats behind ``yl2_ram_1r1w``, one for
the array copies and one for the snoop copies, which map to fakeregfile_128x64
tiles under ``YL2_SYNTH``. The line addresses and entry flags are flops.

A read of a line held in the buffer is served from the youngest entry of that
line whose B has not returned, once that entry's data is complete, and never
goes to memory. This holds while the entry waits for a slot, while its W beats
are sent and after its last W beat until its B. A read of a line whose B
arrives in the same cycle goes to memory, after the write has completed. A
second write of a line waits for the B of the first.

Fill beats go to the miss entries only while ``yl2_data`` has a fill line
buffer for them. ``yl2_mem`` holds one credit for each of the
``YL2_FILL_LINES`` (4) buffers. A line takes a credit with its first beat and
keeps it until its last beat has been passed on, and ``dt_fill_free`` returns
credits as buffers are freed. Every R beat is also written into a fill store
of 64 beats, one place per read ID and beat, so a beat that finds no credit,
or a cycle already used by another beat, waits there while ``rready`` stays
high. The output carries one beat per cycle, chosen in this order: an R beat of
a line that holds a credit, or the first beat of a new line when no stored line
waits, then the second beat of a stored line, then a beat forwarded from the
writeback buffer, then the first beat of a stored line that waits for a credit
(round robin over the IDs). The first beat of a line always leaves before its
second, and a forwarded line also takes a credit.

A forward does not start while a stored first beat waits for a credit, and an
R beat that begins a line does not pass it either, so a freed credit goes to
the stored lines first. While stored first beats wait, the only lines that can
hold the output are those that held credits when the wait began, for two
cycles if a forward is under way and for one cycle, its second beat, if not.
Since at most three of them remain once a credit is free, one of the waiting
first beats leaves within four cycles with a free credit, and the waiting
lines are served in round-robin order.

I/O port
--------

``yl2_iop`` turns AXI4 bursts into line requests of source 8 and the grants
of those requests back into R beats and B responses. Reads and writes have
their own transaction tables and walkers, and meet only at the request lane
and in the table of lines in flight. No part of the port handles one
transaction at a time: every walker moves one AXI beat per cycle, and up to
32 line requests are in flight.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``yl2_iop_table``
     - transaction entries, their age matrix and the illegal burst check at
       the address handshake, one for reads and one for writes
   * - ``yl2_iop_rd``
     - splitter, reorder storage, R walker
   * - ``yl2_iop_wr``
     - W walker and line gathering, B
   * - ``yl2_iop_issue``
     - lines in flight, same-line hold, request credits, request lane
   * - ``yl2_iop_gnt``
     - per-bank grant buffers and their merge
   * - ``yl2_iop_beat``
     - next beat address and byte lanes of INCR, WRAP and FIXED bursts
   * - ``yl2_iop_check``
     - illegal burst check

A read burst is walked twice with the same ``yl2_iop_beat`` logic, once to send
its line requests and once to return its beats, so the two walks agree on where
each run of beats in one line begins. A write burst is walked once, as its data
arrives. Only address bits [11:0] are walked, because no legal burst crosses a
4 KiB boundary. An illegal burst is marked at its address handshake and sends
no line request.

Reads
~~~~~

The read table holds eight transactions. The lowest free entry is taken at the
AR handshake and is given back once its ``rlast`` has been taken, in any order,
so beats waiting in the R output queue still count against the eight open
reads. Beside the entries, ``yl2_iop_table`` keeps an age matrix in which row
``t`` has bit ``u`` set when entry ``u`` was taken before entry ``t``. The
oldest of a set of entries is the one with no older entry in the set
(``iop_oldest`` in ``yl2_iop_func.vh``). The same function picks the
transaction for the splitter, the R walker, the W walker and B.

The splitter works on the oldest transaction not yet split. It is held in a
register, which is loaded when the splitter finishes a transaction or is idle,
so bursts are split in AR order. The splitter walks the burst a beat a cycle.
At the first beat of every run in one line it takes the lowest free of 16
reorder slots and pushes the line and slot into a two-entry queue towards
``yl2_iop_issue``. It stalls when no slot is free. The slot of a transaction's
first run is kept per table entry, and every later slot is linked from the slot
of the run before it.

The R walker returns one transaction at a time. A transaction can be chosen
once the splitter has begun it, the line beat holding its first transfer is
in, and no older transaction of its ID waits. The transaction on the walker
does not count as waiting, because it is walked to its end before any other.
The oldest eligible transaction is registered a cycle ahead, so the next one,
even of the same ID, follows the last beat of the current one without a gap. A
transaction that the splitter has not finished is chosen only when no older
transaction waits. Its later runs then find their slots among those freed by
its own earlier runs, which no other transaction holds. The walker follows the
links from run to run and ends a run only once the next run has its slot.

No test reaches that wait, and the assertion ``link_in_time`` checks in every
run that it never holds the walker. While the walker is on a transaction that
is still being split, every slot in use and every entry of the request queue
belong to that transaction's runs, so when the walker is at the end of a run
whose grant is in, the splitter has room to push the next run. The splitter
never stalls inside a run and began the run at least two cycles before its
grant came back, so it reaches the next run first.

The reorder storage is a ``yl2_ram_1r1w`` of 32 rows of 256 bits, row {slot,
beat}. Grant beats are written as they arrive, and a ready flag and a poison
flag per row and an error flag per slot are kept in flops. A slot is freed by
the R walker at the last beat of its run, which waits for both beats of the
grant even when the run needs one, so no late beat lands in a freed slot. The R walker issues a beat when its row is ready and the R output
queue has room for it and for the beat read in the previous cycle. The queue
has three places, so a beat can be read every cycle while another waits on the
channel and a stalled R channel loses nothing. The beat read from the array is
masked to the lanes of the transfer in the cycle after the read and written to
the output queue, whose flops drive the R channel.

Writes
~~~~~~

The write table holds eight transactions. An entry is taken at the AW handshake
and given back once its B has been taken, in any order. The W walker works on
the oldest transaction not yet walked, held in a register like the splitter's.
``wready`` is high while the W walker has a transaction and, on the
last beat of a run that writes any byte, while the two-entry queue towards
``yl2_iop_issue`` has room. Each beat's strobes, limited to the lanes of the
transfer, are merged into a 64-byte gathering register with its byte mask,
later beats overwriting earlier ones (as FIXED bursts need). The last beat of a run pushes the merged
line and mask, unless the mask is empty, and increments the transaction's
count of lines not yet granted. A grant decrements it. A transaction can be
answered once the walk has passed it, its count is zero and no older
unanswered transaction has its ID. The oldest such transaction is loaded into the B
output flops, which hold it until ``bready``.

Request lane
~~~~~~~~~~~~

``yl2_iop_issue`` keeps the lines in flight: 16 read entries indexed by slot and
16 write entries with their transaction number. A request at the head of either
queue waits while its line matches any entry, so source 8 never has two
requests to one line in flight and requests to one line are sent in walk
order. Reads and writes alternate when both are eligible. The chosen request
enters the send stage, taking its entry at the same time, and the send stage
drives the request lane. A read is one ReadUncached beat. A write is a
WriteUncached of two beats when its mask has bytes in both halves of the line,
otherwise one beat at the half that has them (address bit 5). The first beat
needs a request credit of its bank (four per bank, returned by
``bk_req_credit`` through the crossbar).

Grants
~~~~~~

``yl2_iop_gnt`` holds the reserved grant buffers of destination 8 (eight
beats and four messages per bank, as at a cport), merges the four
grant-with-data buffers round robin keeping both beats of a message together,
and the four grant-without-data buffers round robin, one message a cycle each.
Credits are returned on the pop of a message's last beat. Both merged streams
are registered and then matched against the lines in flight: a data beat is
written to its slot, and a grant without data completes a write line. A grant
of a ReadUncached without data (not issued by the banks) marks its slot
failed, so the read returns SLVERR with zero data rather than hang.

.. list-table:: Signals inside ``yl2_iop``
   :header-rows: 1

   * - signal
     - from, to
     - width
     - meaning
   * - ``rq_valid``, ``rq_ready``, ``rq_line``, ``rq_slot``
     - rd, issue
     - 1, 1, 42, 4
     - read line request and its reorder slot
   * - ``wq_valid``, ``wq_ready``, ``wq_line``, ``wq_data``, ``wq_mask``, ``wq_txn``
     - wr, issue
     - 1, 1, 42, 512, 64, 3
     - gathered write line, byte mask and write transaction
   * - ``gd_valid``, ``gd_line``, ``gd_data``, ``gd_poison``, ``gd_error``, ``gd_beat``, ``gd_last``
     - gnt, issue
     - 1, 42, 256, 1, 1, 1, 1
     - merged grant-with-data beat
   * - ``gn_valid``, ``gn_line``, ``gn_error``
     - gnt, issue
     - 1, 42, 1
     - merged grant without data
   * - ``fill_valid``, ``fill_slot``, ``fill_beat``, ``fill_data``, ``fill_poison``, ``fill_error``
     - issue, rd
     - 1, 4, 1, 256, 1, 1
     - grant beat for a reorder row
   * - ``fail_valid``, ``fail_slot``
     - issue, rd
     - 1, 4
     - read line granted without data
   * - ``done_valid``, ``done_txn``, ``done_error``
     - issue, wr
     - 1, 3, 1
     - write line granted

Registers
---------

``yl2_csr`` holds the register map of the interface specification. It drives
the class map and way masks of every bank, the maintenance, flush and scrub
inputs of the banks and the prefetch control of the eight prefetchers, and
collects the banks' error events and event counts. The error log is
``yl2_csr_errlog`` and the counters are ``yl2_csr_count``. The unit runs on the
synchronized reset, and its ``init_done`` input is the registered AND of every
bank's ``bk_init_done``.

The APB response is registered. In every cycle in which ``apb_psel`` is high
and no transfer completes, the offset is decoded and the read data, the error
and ``apb_pready`` of the next cycle are stored. An access therefore completes
in its first access cycle, and the read multiplexer, counters included, has a
whole cycle from ``apb_paddr`` to a flop. Before ``init_done`` the stored ready
stays low and the access waits in its access phase. A write takes effect at
the end of its completing cycle, so the next access reads the new value. A
command write is refused when maintenance or flush-all was busy in the cycle
before its access cycle, and that one stored decision both raises
``apb_pslverr`` and suppresses the start.

.. list-table::
   :header-rows: 1

   * - function
     - operation
   * - maintenance
     - A write to ``MNT_CMD`` with a nonzero operation copies the line address,
       set, way and operation into a command register, so register writes made
       later do not disturb an operation in flight. ``cs_mnt_valid`` is raised
       for the bank given by address bits [7:6], or by the bank field in the
       set and way form, and held with stable fields until ``bk_mnt_ready``.
       The unit stays busy until that bank's ``bk_mnt_done``, which sets
       ``IRQ_STATUS`` bit 5.
   * - flush-all
     - ``cs_flush_start`` is a one-cycle pulse to all four banks. The
       ``bk_flush_done`` pulses are collected per bank, and the flush is busy
       until all four have arrived, which sets ``IRQ_STATUS`` bit 6.
   * - patrol scrub
     - A 24-bit down counter is loaded with ``SCRUB_INTERVAL`` (64 when the
       register holds less) while scrub is disabled and whenever it reaches 1,
       which pulses ``cs_scrub_tick`` to every bank. The first tick comes one
       interval after the enable, and a new interval takes effect at the next
       reload.
   * - interrupt
     - ``irq`` is a flop of the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``. A
       status event in the cycle of a write-one-to-clear of its bit leaves the
       bit set.

The error log registers the four banks' ``bk_err_*`` fields in a first stage
and drops the corrected kinds. In the second stage the lowest-numbered bank
with an event is logged when the log is empty, and every other event of that
cycle, or any event while the log is full, sets the overflow bit. A
``bk_err_lost`` flag is registered beside its bank's event and also sets the
overflow bit, whether that event is logged or not. The
``IRQ_STATUS`` bits of the four kinds and of the overflow are set from the
same stage. Writing one to ``ERR_LOG`` bit 0 clears every field. When an error
arrives in the cycle of the clear, the clear is applied first and that error is
logged. ``ERR_SET`` is taken from the logged address.

The 60 counters (15 events in each of four banks) are updated by a three-stage
pipeline.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - C1
     - ``bk_event`` of every bank, ``pf_drop_valid`` and ``pf_drop_bank`` registered
   * - C2
     - 4-bit increment of every counter. Event 8 adds the throttle drops of
       its bank, so it can grow by up to 15 in a cycle.
   * - C3
     - 48-bit add, the only carry chain of the stage

``COUNTER_CLEAR`` zeroes the counters and the C2 increments. Events that a bank
reports in the access cycle of the clearing write and later are counted, and
earlier ones are not. A read of ``CNT_LO`` samples the whole counter in the
cycle that stores the read data, and its completion copies the sampled bits
[47:32] into a 16-bit shadow of that counter, which ``CNT_HI`` returns.

With ``PART_EN`` = 0 the class map and way mask registers are never written,
so the banks see zeros. With ``PREF_EN`` = 0 the prefetch control reads zero
and ``cfg_pref_en`` is low. ``cfg_pref_degree`` is limited to 8 before it
leaves the unit.

Prefetcher
----------

Each core has a ``yl2_pref`` beside its cport, built only when ``PREF_EN`` is
1 (otherwise the cport's prefetch inputs are tied low). The cport reports every
ReadShared and ReadUnique it accepts on ``cp_train_*``, and sends the lines the
prefetcher chooses to the banks as ``YL2_OPC_PREFETCH`` requests. The training,
candidate, queue and throttle rules are those of the interface specification.
The region table is held in flops.

A training passes through six stages, one per cycle, and a new training can
enter every cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P0
     - training address registered, with the degree in force (values above 8 act as 8)
   * - P1
     - region compared with the eight entries and with the training in P2
   * - P2
     - entry chosen (the hit, else an unused entry, else the least recently
       used one), delta, stride, confidence and LRU order written
   * - P3
     - stride times 1 to 8 (shifts, and one add for 3, 5, 6 and 7)
   * - P4
     - candidate offsets, kept when inside the region and within the degree
   * - P5
     - candidates beyond the last line prefetched, new last line written,
       remaining lines handed over as one job

The match in P1 is taken before the update of the training ahead reaches the
table. P2 therefore drops an entry that the training ahead has just replaced,
and adds the entry of the training ahead when both have the same region, so no
region is ever held twice. The last line prefetched is read and written only in
P5. A training that allocated its entry or changed its stride carries a flag
that makes P5 treat the record as empty. Both loops close within one cycle.

A training with delta 0 leaves its entry unchanged but still forms candidates
when the confidence is 1 or more. They are all skipped unless the degree has
been raised since the entry last prefetched.

Jobs wait in a buffer of two. The oldest job moves its lines into the queue in
increasing ``k``, one per cycle, whether or not the queue has room, and a line
that meets a full queue (not emptied in the same cycle) is discarded. A job
that finds both places taken is discarded whole, uncounted like a line at a
full queue. With the cport always ready and trainings that yield lines at
least eight cycles apart, nothing is discarded. A line reaches
``pf_req_valid`` seven cycles after its training request was accepted.

The queue head is compared every cycle with ``bk_mshr_busy`` of its bank. At
or above ``cfg_pref_threshold`` it leaves the queue at once with a
``pf_drop_valid`` pulse. Below it, the head is offered on ``pf_req_valid``,
which can therefore fall without a transfer when the bank fills up. While
``cfg_pref_en`` is low or the degree is 0, no training enters P0, and the job
buffer and the queue are emptied. Trainings already past P0 still update the
table, so its state stays consistent.

The cport offers the head prefetch on the request lane, with zero data, mask
and poison, in every cycle in which it holds a request credit of the line's
bank, no demand request is valid on the request lane and no two-beat message
is half sent. It takes the prefetch (``cp_pf_ready``) and the credit only in
the cycle in which the crossbar accepts it. A prefetch that is not accepted
is withdrawn when a demand request arrives, so a demand request never waits
behind a prefetch. The crossbar holds every other lane request to the rule
that valid stays high until the transfer. The bank returns the credit on
``bk_req_credit`` when the lookup frees the input slot. A prefetch is never
granted. The grant merge and the acknowledge window of the cport act only on
grants that arrive, so they expect nothing for a prefetch.

Unit signals inside a bank
--------------------------

Signals are named after the unit that drives them: ``tp_`` tagpipe, ``ms_``
mshr, ``sn_`` snoop, ``dt_`` data, ``mm_`` mem, ``bk_`` bank outputs, ``xb_``
crossbar inputs of the bank. ``SW`` is log2(SETS). Pulses are one cycle.
Inputs marked "always accepted" have no ready.

Bank ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``xb_req_valid``, ``xb_req_hdr``, ``xb_req_data``, ``xb_req_mask``, ``xb_req_poison``, ``xb_req_last``
     - in
     - 1, 62, 256, 32, 1, 1
     - request lane beat, always accepted
   * - ``xb_evict_valid``, ``xb_evict_hdr``, ``xb_evict_data``, ``xb_evict_poison``, ``xb_evict_last``
     - in
     - 1, 62, 256, 1, 1
     - eviction lane beat (request header layout), always accepted
   * - ``xb_srsp_valid``, ``xb_srsp_hdr``, ``xb_srsp_data``, ``xb_srsp_poison``, ``xb_srsp_last``
     - in
     - 1, 47, 256, 1, 1
     - snoop response lane beat, always accepted
   * - ``xb_snp_credit``
     - in
     - 8
     - pulse per core: one snoop buffer place freed
   * - ``xb_gntd_credit``, ``xb_gntn_credit``
     - in
     - 9, 9
     - pulse per destination: one grant buffer place freed
   * - ``bk_req_credit``
     - out
     - 9
     - pulse per source: one input slot freed
   * - ``bk_evict_credit``
     - out
     - 8
     - pulse per core: one eviction buffer freed
   * - ``bk_snp_valid``, ``bk_snp_targets``, ``bk_snp_hdr``
     - out
     - 1, 8, 43
     - snoop lane
   * - ``bk_gntd_valid``, ``bk_gntd_hdr``, ``bk_gntd_data``, ``bk_gntd_poison``, ``bk_gntd_last``
     - out
     - 1, 53, 256, 1, 1
     - grant-with-data lane
   * - ``bk_gntn_valid``, ``bk_gntn_hdr``
     - out
     - 1, 53
     - grant-without-data lane
   * - ``bk_init_done``
     - out
     - 1
     - initialization walk finished
   * - ``bk_mshr_busy``
     - out
     - 6
     - miss entries in use (registered)
   * - ``cfg_class_of_src``, ``cfg_way_mask``
     - in
     - 18, 64
     - two-bit class per source, 16-bit allocation mask per class (zero allows all)
   * - ``bk_err_valid``, ``bk_err_kind``, ``bk_err_addr``, ``bk_err_way``, ``bk_err_syndrome``
     - out
     - 1, 4, 48, 4, 8
     - error event pulse for the log and counters
   * - ``bk_err_lost``
     - out
     - 1
     - pulse beside ``bk_err_valid``: a later error of the bank was dropped
   * - ``m_axi_*``
     - 
     - 
     - the bank's AXI4 master

``bk_err_kind`` is 0 corrected data, 1 uncorrectable data, 2 corrected tag or
state, 3 uncorrectable tag or state (fatal), 4 write response error, 5 read
response error.

The bank's register side is listed below. ``EVT`` is ``YL2_EVT_N`` and every
event field is ``YL2_EVT_INC_W`` bits wide, so a bank can report several events
of one kind in a cycle and none is lost.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``cs_mnt_valid``, ``bk_mnt_ready``
     - in, out
     - 1, 1
     - maintenance operation handshake, one operation per bank at a time
   * - ``cs_mnt_op``, ``cs_mnt_by_way``, ``cs_mnt_addr``, ``cs_mnt_set``, ``cs_mnt_way``
     - in
     - 3, 1, 48, SW, 4
     - ``YL2_MOP_*`` code, set and way form (else address form), line address, set, way
   * - ``bk_mnt_done``
     - out
     - 1
     - pulse: the accepted operation has finished, and every write to memory
       it caused has its B response
   * - ``cs_flush_start``, ``bk_flush_done``
     - in, out
     - 1, 1
     - pulse: start the bank's flush walk; pulse: the walk has finished and
       every write it caused has its B response
   * - ``cs_scrub_tick``
     - in
     - 1
     - pulse: one more set is due for scrubbing (up to 15 are carried)
   * - ``bk_event``
     - out
     - EVT x ``YL2_EVT_INC_W``
     - event counts of this cycle, field ``e`` at ``[e*YL2_EVT_INC_W +: YL2_EVT_INC_W]``
   * - ``bk_err_beat``
     - out
     - 1
     - beat of a data error, beside the other ``bk_err_*`` fields

Only uncorrectable data errors, fatal tag or state errors and memory response
errors are sent on ``bk_err_*`` (at most one a cycle). Corrected errors are only
counted through ``bk_event``.

The tagpipe sends fatal errors at once. A data or memory error waits in one
holding register per unit while the tagpipe sends, and the data register is
sent ahead of the memory register. An error that arrives while its unit's
register is full is not logged. Its register can only be full while an older
error of the bank is being sent, so the bank raises ``bk_err_lost`` in the
same cycle as that ``bk_err_valid`` rather than queueing the loss behind the
registers. ``bk_event`` is registered. The
tagpipe reports events 0 to 2 and 5 to 12 from T3 of the lookup (``tp_event``,
one bit per event), and the bank adds the AW handshakes of its master (3), the
targets of every snoop on the snoop lane (4) and the beats of ``dt_evt_corr``
and ``dt_evt_uncorr`` (13, 14). A snoop to eight cores counts seven and
carries one into the next cycle. The bank parameter ``BANK`` gives the bank
bits of the line addresses that flush, scrub and set and way operations form.

The prefetcher of core ``c`` sits beside its cport.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``cp_train_valid``, ``cp_train_addr``
     - cport to pref
     - 1, 48
     - a ReadShared or ReadUnique of the core accepted by the cport
   * - ``pf_req_valid``, ``pf_req_addr``, ``cp_pf_ready``
     - pref to cport, back
     - 1, 48, 1
     - prefetch of one line, taken by the cport when it holds a request credit
       of the line's bank and no demand request is waiting; sent as
       ``YL2_OPC_PREFETCH`` with the core as source
   * - ``bk_mshr_busy``
     - banks to pref
     - 4 x 6
     - miss entries in use per bank
   * - ``cfg_pref_en``, ``cfg_pref_degree``, ``cfg_pref_threshold``
     - csr to pref
     - 1, 4, 6
     - register fields of the prefetch control register
   * - ``pf_drop_valid``, ``pf_drop_bank``
     - pref to csr
     - 1, 2
     - pulse: a prefetch was dropped by the occupancy throttle

Tagpipe and mshr
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``tp_cam_line_t2``, ``tp_cam_set_t2``
     - tp to ms
     - 42, SW
     - line and set looked up in T2
   * - ``ms_cam_hit_t2``, ``ms_cam_idx_t2``
     - ms to tp
     - 1, 6
     - an active entry holds the line (new line or victim line); combinational
       over registered entries, which include every allocation up to the previous cycle
   * - ``ms_cam_victim_t2``
     - ms to tp
     - 1
     - the match is an entry's victim line
   * - ``ms_cam_mergeable_t2``
     - ms to tp
     - 1
     - the matching entry is an allocating miss waiting for memory with fewer
       than four merged requests
   * - ``ms_cam_adopt_t2``
     - ms to tp
     - 1
     - the matching entry is mergeable, belongs to a prefetch with no
       requester and has no fill beat past the fill stage
   * - ``ms_set_ways_t2``
     - ms to tp
     - 16
     - ways of ``tp_cam_set_t2`` reserved by active entries
   * - ``ms_free_count``
     - ms to tp
     - 6
     - free miss entries, registered, so the allocation of the lookup in T4 is already counted
   * - ``ms_maint_free``
     - ms to tp
     - 1
     - the maintenance entry is free
   * - ``tp_alloc_valid_t3``
     - tp to ms
     - 1
     - allocate an entry this cycle
   * - ``tp_alloc_kind_t3``
     - tp to ms
     - 2
     - 0 allocating miss, 1 non-allocating miss, 2 hit transaction, 3 maintenance
   * - ``tp_alloc_line_t3``, ``tp_alloc_set_t3``, ``tp_alloc_way_t3``
     - tp to ms
     - 42, SW, 4
     - the line and the way it occupies or will occupy
   * - ``tp_alloc_src_t3``, ``tp_alloc_opcode_t3``
     - tp to ms
     - 4, 4
     - requester and request opcode
   * - ``tp_alloc_gnt_state_t3``, ``tp_alloc_gnt_data_t3``, ``tp_alloc_gnt_t3``
     - tp to ms
     - 2, 1, 1
     - the grant the entry sends, whether it carries data, and whether the
       entry sends a grant at all (clear for WriteUncached, Atomic, prefetch
       and maintenance, whose requesters replay or need none). For a held
       Atomic the data flag is set, and the entry takes a data credit for
       its requester's replay
   * - ``tp_alloc_credit_t3``
     - tp to ms
     - 1
     - the entry receives the request's grant credit (a held WriteUncached
       keeps it for its replay)
   * - ``tp_alloc_dir_t3``
     - tp to ms
     - 15
     - directory word of the line (hit transaction and maintenance)
   * - ``tp_alloc_snp_targets_t3``, ``tp_alloc_snp_opcode_t3``
     - tp to ms
     - 8, 1
     - snoops of a hit transaction or maintenance operation
   * - ``tp_alloc_victim_t3``, ``tp_alloc_victim_line_t3``, ``tp_alloc_victim_dir_t3``
     - tp to ms
     - 1, 42, 15
     - the way holds a valid victim, its line and directory word
   * - ``tp_alloc_wb_t3``, ``tp_alloc_wb_idx_t3``
     - tp to ms
     - 1, 5
     - a writeback entry was reserved for the victim
   * - ``ms_alloc_idx``
     - ms to tp
     - 6
     - entry taken by the allocation (lowest free miss entry, or 32 for
       maintenance), valid in the cycle of ``tp_alloc_valid_t3``
   * - ``tp_merge_valid_t3``, ``tp_merge_idx_t3``
     - tp to ms
     - 1, 6
     - a request merged into the entry
   * - ``tp_merge_adopt_t3``
     - tp to ms
     - 1
     - the merge is an adoption: the entry takes ``tp_alloc_src_t3`` and
       ``tp_alloc_opcode_t3`` as its requester
   * - ``tp_alloc_hold_t3``
     - tp to ms
     - 1
     - the entry is held for its requester's replay (Held entries)
   * - ``ms_cam_held_t2``
     - ms to tp
     - 1
     - the line matches a held entry
   * - ``ms_held_valid``, ``ms_held_idx``
     - ms to tp
     - 1, 6
     - an entry became held (pulse, never with ``ms_retire_valid``); wakes the
       requests parked on it
   * - ``tp_release_valid_t3``, ``tp_release_idx_t3``
     - tp to ms
     - 1, 6
     - the owner's replay of a held entry was served, or found the line
       absent or needed the maintenance entry; the held flag clears and the
       entry retires
   * - ``ms_retire_valid``, ``ms_retire_idx``, ``ms_retire_set``
     - ms to tp
     - 1, 6, SW
     - an entry retired (pulse); the CAM drops it from the next cycle
   * - ``ms_cmp_valid``, ``tp_cmp_ready``
     - handshake
     - 1, 1
     - completion write into the write queue
   * - ``ms_cmp_idx``, ``ms_cmp_set``, ``ms_cmp_way``
     - ms to tp
     - 6, SW, 4
     - entry and location
   * - ``ms_cmp_tag_we``, ``ms_cmp_tag_valid``, ``ms_cmp_line``
     - ms to tp
     - 1, 1, 42
     - write the tag word (valid bit and the tag of the line)
   * - ``ms_cmp_dir``
     - ms to tp
     - 15
     - the way's new directory word
   * - ``tp_cmp_done_valid``, ``tp_cmp_done_idx``
     - tp to ms
     - 1, 6
     - the completion write of that entry is in the array (pulse)
   * - ``tp_gntd_avail``, ``tp_gntn_avail``
     - tp to ms
     - 9, 9
     - a grant credit is free for the destination
   * - ``ms_gntd_take``, ``ms_gntd_dest``
     - ms to tp
     - 1, 4
     - the mshr takes a grant-with-data credit; always honoured when the
       matching avail bit is high, because the mshr has priority over T0
   * - ``ms_gntn_valid``, ``tp_gntn_ready``, ``ms_gntn_hdr``
     - handshake
     - 1, 1, 53
     - a dataless grant from an entry, muxed by the tagpipe onto the lane
       after the T4 grants
   * - ``tp_gnt_issue_valid_t4``, ``tp_gnt_issue_dest_t4``
     - tp to sn
     - 1, 4
     - a grant (either lane) was issued at T4
   * - ``sn_block_src``
     - sn to tp
     - 8
     - a snoop to these cores waits for their grants in flight, so T0 must
       not choose their requests or evictions

Tagpipe, data and mem
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``tp_dreq_valid_t4``
     - tp to dt
     - 1
     - data request, always accepted
   * - ``tp_dreq_op_t4``
     - tp to dt
     - 3
     - 0 read for a grant, 1 read into a writeback entry, 2 write, 3 atomic, 4
       scrub (read both beats, write corrected words back, store uncorrectable
       words poisoned, send nothing)
   * - ``tp_dreq_line_t4``, ``ms_dreq_line``
     - tp, ms to dt
     - 42, 42
     - line address of the access, for the error log
   * - ``tp_dreq_set_t4``, ``tp_dreq_way_t4``
     - tp to dt
     - SW, 4
     - location
   * - ``tp_dreq_data_t4``, ``tp_dreq_mask_t4``, ``tp_dreq_poison_t4``
     - tp to dt
     - 512, 64, 2
     - write data and byte mask of the line, poison per beat (atomic operand in
       its byte lanes)
   * - ``tp_dreq_gnt_hdr_t4``
     - tp to dt
     - 53
     - grant header for a read or atomic
   * - ``tp_dreq_wb_idx_t4``
     - tp to dt
     - 5
     - writeback entry of a victim read
   * - ``tp_dreq_amo_op_t4``, ``tp_dreq_amo_size_t4``, ``tp_dreq_amo_offset_t4``
     - tp to dt
     - 4, 1, 6
     - atomic operation, size and byte offset in the line
   * - ``dt_err_valid``, ``dt_err_uncorrectable``, ``dt_err_line``, ``dt_err_way``, ``dt_err_beat``, ``dt_err_syndrome``
     - dt to bank
     - 1, 1, 42, 4, 1, 7
     - first data error of the cycle, with the line address of its access
   * - ``dt_evt_corr``, ``dt_evt_uncorr``
     - dt to bank
     - 3, 3
     - beats read this cycle with a corrected word, with an uncorrectable word
   * - ``dt_hold``
     - dt to tp
     - 1
     - fewer than eight free places in some sub-bank queue, so T0 issues no
       lookup
   * - ``mm_wb_avail``, ``mm_wb_free_idx``
     - mm to tp
     - 1, 5
     - a writeback line entry is free, and the lowest free one
   * - ``tp_wb_alloc_t3``, ``tp_wb_line_t3``
     - tp to mm
     - 1, 42
     - reserve ``mm_wb_free_idx`` for a victim line
   * - ``tp_wb_array_t3``, ``tp_wb_wait_t3``
     - tp to mm
     - 1, 1
     - the entry will receive the array copy (dirty in the L2), and it must
       wait for a release because an L1 may hold newer data
   * - ``mm_wb_freed``, ``mm_wb_freed_idx``
     - mm to tp
     - 1, 5
     - a writeback line entry became free (pulse, wake event), and which

Mshr, snoop, data and mem
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``ms_rd_valid``, ``mm_rd_ready``, ``ms_rd_id``, ``ms_rd_line``
     - ms to mm
     - 1, 1, 5, 42
     - memory read for entry ``ms_rd_id``
   * - ``mm_fill_valid``, ``mm_fill_id``, ``mm_fill_beat``, ``mm_fill_data``, ``mm_fill_poison``
     - mm to ms
     - 1, 5, 1, 256, 1
     - fill beat from R or from the writeback buffer, always accepted; poison
       covers error responses and ``ruser``
   * - ``ms_wb_release_valid``, ``ms_wb_release_idx``
     - ms to mm
     - 1, 5
     - back-invalidation done for an entry reserved with
       ``tp_wb_wait_t3``: write it to memory if it holds data from the array
       or a snoop, otherwise free it. Other entries are never released,
       because they are written as soon as their array copy is in.
   * - ``ms_fill_valid``, ``ms_fill_set``, ``ms_fill_way``, ``ms_fill_beat``, ``ms_fill_data``, ``ms_fill_poison``
     - ms to dt
     - 1, SW, 4, 1, 256, 1
     - fill beat, always accepted
   * - ``ms_fill_write``, ``ms_fill_forward``, ``ms_fill_gnt_hdr``
     - ms to dt
     - 1, 1, 53
     - write it to the array, forward it on the grant lane with this header
   * - ``ms_dreq_valid``, ``dt_ms_ready``, ``ms_dreq_set``, ``ms_dreq_way``, ``ms_dreq_gnt_hdr``
     - ms to dt
     - 1, 1, SW, 4, 53
     - read a line for a grant from an entry
   * - ``sn_sdata_valid``, ``sn_sdata_set``, ``sn_sdata_way``, ``sn_sdata_beat``, ``sn_sdata_data``, ``sn_sdata_poison``
     - sn to dt
     - 1, SW, 4, 1, 256, 1
     - dirty snoop data, always accepted
   * - ``sn_sdata_forward``, ``sn_sdata_gnt_hdr``
     - sn to dt
     - 1, 53
     - also forward it on the grant lane
   * - ``dt_sdata_free``
     - dt to sn
     - 1
     - one of the four snoop data line buffers was freed; ``yl2_snoop`` holds
       the matching credit and sends a snoop that can return data only with one
   * - ``dt_wb_valid``, ``dt_wb_idx``, ``dt_wb_beat``, ``dt_wb_data``, ``dt_wb_poison``
     - dt to mm
     - 1, 5, 1, 256, 1
     - array copy of a victim beat
   * - ``sn_wb_valid``, ``sn_wb_idx``, ``sn_wb_beat``, ``sn_wb_data``, ``sn_wb_poison``
     - sn to mm
     - 1, 5, 1, 256, 1
     - L1 copy of a victim beat from a back-invalidation; it replaces the array
       copy
   * - ``dt_gntd_valid``, ``dt_gntd_hdr``, ``dt_gntd_data``, ``dt_gntd_poison``, ``dt_gntd_last``
     - dt to bk
     - 1, 53, 256, 1, 1
     - the grant-with-data lane; a grant has left the bank when its last beat is
       sent
   * - ``dt_err_valid``, ``dt_err_uncorrectable``, ``dt_err_set``, ``dt_err_way``, ``dt_err_beat``, ``dt_err_syndrome``
     - dt to bk
     - 1, 1, SW, 4, 1, 7
     - data ECC event

Data array
----------

The data array has four single-port sub-banks selected by set bits [1:0]. A
sub-bank row is one beat, 8 words of 39 bits, at address
{set[SW-1:2], way, beat}. Each sub-bank takes one beat access per cycle.
Accesses to one location (set, way, beat) are performed in the order in which
they reached ``yl2_data``. Fill and snoop data writes are never refused, so
they have priority over reads and request writes except where location order
requires otherwise. Read data is corrected in one stage after the array. A
corrected word is written back unless a newer write to the same beat is queued
or arriving. Poisoned beats are stored with every word's check bits inverted.

Fill beats are collected in four fill line buffers and snoop data in four snoop
line buffers, one line each, until both beats are written and, when the line
is forwarded, both are sent on the grant lane. A fill can wait in its buffer
for a victim read of the same location that is still queued, so a run of such
fills in one sub-bank could otherwise use up the buffers. Both kinds are
credited, so an arriving beat always finds its buffer. ``yl2_snoop`` holds the
snoop credits (``dt_sdata_free``) and ``yl2_mem`` the fill credits
(``dt_fill_free``, see Memory port). At most one buffer of each kind is freed
per cycle. A fill that neither writes nor forwards takes no buffer and hands
its credit back with its second beat.

A scrub (``tp_dreq_op_t4`` 4) is queued like any request. It reads both beats
of the way and writes back a beat in which a word was corrected or found
uncorrectable, with the corrected data and, for an uncorrectable word, the
poison pattern on the whole beat. It sends nothing on the grant lane or to the
writeback buffer. Every read of a request, scrub included, reports its first
error of the beat with the line address given with the request
(``tp_dreq_line_t4`` or ``ms_dreq_line``) and counts the beat on
``dt_evt_corr`` or ``dt_evt_uncorr``. A beat that holds both kinds is counted
on both. A stored poison pattern is neither reported nor counted, and the
re-read of a correction write-back is not counted again.

Response time
-------------

In an idle block a request waits for no other work, so its time from
acceptance to grant is one cycle for each stage on its path plus the
environment's times for its memory read and snoops. The figures of the
interface specification (Response time) are counted that way, with the stage
counts of the hit latency budget (Budgets) and these stages for the other
paths:

.. list-table::
   :header-rows: 1

   * - segment
     - stages
     - cycles
   * - acceptance to T0
     - request buffer, cport, crossbar, input queue (one more for a second beat)
     - 4
   * - T0 to T4
     - T0, T1, T2, T3, T4
     - 5
   * - T4 to a grant with data offered
     - data read, correction, crossbar, cport
     - 4
   * - T4 to a grant without data offered
     - crossbar, cport
     - 2
   * - T3 to the AR handshake of a miss
     - the read is issued two cycles after T3 (Miss entries)
     - 2 + A
   * - last R beat to the forwarded grant offered
     - miss entries, line buffer, grant lane, crossbar, cport
     - 5
   * - T3 of a hit transaction to its snoop offered
     - entry snoop register, ``yl2_snoop``, crossbar, cport
     - 4
   * - last snoop response beat to the entry
     - cport, crossbar, ``yl2_snoop``, entry
     - 4
   * - entry to a grant with data offered
     - grant register, data read, correction, crossbar, cport
     - 5
   * - last R beat or snoop response at the entry to the retirement
     - completion register, write queue, array write, retirement (the
       unloaded count of Miss entries)
     - 4
   * - retirement to T0 of the parked request's replay
     - wake
     - 1

The rows add up as follows. A hit without snoops is 4 + 5 + 4 = 13 with data
and 4 + 5 + 2 = 11 without. A read miss is 4 + 4 (T0 to T3) + 2 + A + R + 5
= 15 + A + R. A hit transaction with a grant by its entry is 4 + 4 + 4 + S +
4 + 5 = 21 + S, which also covers an Upgrade's grant without data. A
WriteUncached or Atomic hit with snoops is parked on its entry and replayed,
4 + 4 + 4 + S + 4 + 4 + 1 + 5, and then 2 or 4 for its grant, so 28 + S and
30 + S. A WriteUncached or Atomic miss is 4 + 4 + 2 + A + R + 1 + 4 + 1 + 5,
and then 2 or 4, so 23 + A + R and 25 + A + R.

The counts were checked against the RTL at the block's ports in ``smoke``,
``grant_table``, ``evict_snoop``, ``grant_snoop``, ``upgrade_lost`` and
``merged_miss`` (default configuration, seed 1). The samples were all requests
accepted in an idle block and not followed by another one before their grant,
less their memory and snoop times. No sample exceeded its count. The largest
fixed parts were 11 and 9 for hits with and without data, 14 for read misses,
21 for hit transactions, 27 and 28 for WriteUncached and Atomic hits with
snoops and 21 and 22 for those misses, so the front and the fill path are
counted with some slack. Some kinds were seen
rarely (the Upgrade hit with snoops once, the WriteUncached miss twice and the
Atomic miss once).

Under load the waits of the units add up only where each has a limit. These
have one:

.. list-table::
   :header-rows: 1

   * - wait
     - limit
   * - an entry's grant without data behind T4 grants
     - 6 cycles in a row
   * - an entry's grant-with-data credit
     - 35 credits freed by its destination, then 32 takes for other entries
   * - an entry's completion in the write queue
     - 25 cycles
   * - a miss from its last fill beat, or a hit transaction or the
       maintenance entry from its last snoop response, to retirement
     - 6 counted cycles (Miss entries)
   * - an eviction holding its credit, to the crossbar
     - 21 cycles
   * - a maintenance lookup at T0
     - one in every 16 cycles in which T0 may issue

These have none, so no end-to-end figure under load is stated:

- ``yl2_tagpipe_dec`` allocates an entry, a way or a writeback entry whenever
  one is free, whatever waits for it. A request parked on any entry, on its
  set or on a writeback entry is replayed after the wake event, and a lookup
  issued before the event (a younger replay or a new request) can reach T3
  first and take the resource, again at every later event.
- In ``yl2_data`` fill and snoop data writes go ahead of the reads of their
  sub-bank, and forwarded lines close the grant lane to array reads
  (``fwd_any``). A stream of forwarded fills, one line in two cycles, holds
  every array grant.
- The rest inherit these waits. A core port sends its requests in order, a
  request needs one of its bank's slots, which parked requests hold, replays
  take T0 ahead of evictions and new requests, and ``sn_block_src`` holds a
  core's requests while a snoop to it waits for its grants to leave.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
     - how it is met
   * - hit bandwidth
     - 85% of 128 bytes per cycle
     - each bank sends one beat per cycle on its grant lane. With evictions,
       0.85 lookups per cycle are needed per bank
   * - streaming misses
     - R busy 85% of cycles per bank
     - see the resource table below
   * - hit latency
     - 14 cycles
     - request buffer 1, cport 1, crossbar 1, input queue 1, T0 to T4 5,
       data read 1, correction 1, crossbar 1, cport 1, for 13 cycles
   * - grant data buffer slots per bank and core (``YL2_GNTD_SLOTS``)
     - the hit bandwidth above, and one core reading from all four banks at
       one beat per cycle
     - slots needed = credit round trip x grants per cycle from one bank to
       one core. The round trip is 11 cycles: T0 to T4 4, data read 1,
       correction 1, crossbar 1, grant buffer 1, second beat 1, and 2 for the
       credit's return through the crossbar register into the T0 counter. The
       hit bandwidth needs 0.425 lines per cycle from a bank, 0.053 to each
       core, so 0.6 slots. One core at one beat per cycle needs 0.125 lines
       per cycle from each bank, so 1.4 slots. Two slots are needed, and
       they carry 0.18 lines per cycle per bank when the core takes its
       grants at once
   * - clock
     - 2,353 ps
     - no stage holds more than one add-sized operation after a RAM read

At the streaming target a bank fills 0.425 lines per cycle, and about half of
the victims are dirty, so it writes back about 0.21 lines per cycle. In the
streaming test every fill also brings an L1 eviction, because the L1 models
hold 48 lines. The table gives the demand of every shared resource of a bank
at that rate and its capacity. The measured column was taken in
``perf_stream`` (8,000 cycles, bank 0 to bank 3) at 0.28 fills per cycle
(56.6% to 57.3% R busy), with 32 writeback line entries, 16 write slots and
the W order queue. Where a figure differs between the clean and the dirty
passes of the stream (see below), both are given.

.. list-table::
   :header-rows: 1

   * - resource
     - demand at 0.425 fills per cycle
     - capacity
     - measured in ``perf_stream``
   * - T0 lookups
     - 0.425 misses, 0.425 L1 evictions and a few prefetches, 0.88 per
       cycle before replays. The remaining 0.12 must hold the replays of
       parked requests and the cycles in which the completion write queue
       holds T0 (full, or drained after its head waited four cycles), which
       the bank performance monitor counts (Streaming limit in the
       verification document)
     - 1 per cycle
     - 0.79 to 0.86 per cycle
   * - tag and state array writes (one port, T4 first)
     - 0.425 completions and 0.425 eviction writes of the sharer vector. A
       miss writes its row at T4 only when it ages the set, which a stream
       does at most once in 16 misses of a set (0.03 per cycle), because a
       write that changes nothing is dropped. Total 0.88 per cycle
     - 1 per cycle
     - 2.0 per fill (0.57 to 0.58 per cycle), no aging write in the window
   * - completion write queue
     - 0.425 completions per cycle, written in cycles without a T4 write
       (0.55 per cycle free)
     - 4 places, one write per free cycle
     - full in 145 to 231 of 8,000 cycles
   * - data sub-bank beats
     - fill writes 0.85, dirty victim reads 0.42, no hit reads (fills are
       forwarded), 1.27 beats per cycle over four sub-banks
     - 4 beats per cycle, one per sub-bank
     -
   * - grant-with-data lane
     - 0.85 beats per cycle (every fill forwarded)
     - 1 beat per cycle
     -
   * - AR and W channels
     - AR 0.425 per cycle, W 0.42 beats per cycle
     - 1 per cycle each
     - AR 0.28 per cycle, W 0.31 beats per cycle (0.50 in dirty passes)
   * - miss entries
     - allocation to retirement 71 cycles as measured (AR handshake 2 after
       allocation, first R beat 62 after the AR handshake, second beat 1,
       retirement 6 after it), 30 in use on average, which leaves no margin
     - 32
     - 20.5 to 20.9 on average (about 23 in clean passes and 19 in dirty
       passes), 32 peak, 72.3 to 73.5 cycles from allocation to retirement
   * - writeback line entries
     - reservation to B about 70 cycles, 15 in use on average
     - 32
     - 17.7 to 18.3 on average, 32 peak, of which 6.8 to 7.3 hold complete
       data and wait for a write slot, and 726 to 872 misses per bank parked
       for one. Both occur in dirty passes only
   * - AXI write slots
     - AW to B about 62 cycles, 13 in use on average. A line that finds no
       slot waits in its line entry, so the miss does not park
     - 16
     - 9.7 to 9.9 on average, 16 peak, 15.6 to 15.8 in dirty passes
   * - fill line buffers of ``yl2_data``
     - about three cycles per line, 1.3 in use on average
     - 4
     -
   * - request slots and core lanes
     - a parked request keeps its slot, and a core whose head request is for
       a bank without a free slot holds its lane for every bank. Parks must be
       rare, so that a lane is held in under 2% of core cycles
     - 4 request slots per source and bank
     - a core lane held in 2.8% to 25.1% of core cycles

The stream of ``perf_stream`` visits the sets of a bank in order, and every
set gives up its prefill ways in way order, so a pass over the 512 sets
evicts the same way in every set. The odd ways were filled by stores, so
passes with only clean victims and passes with only dirty victims alternate,
each about 512 misses long. The writebacks are half of the reads only on
average over several passes.

In a dirty pass every fill needs a write, and a write holds its slot for
about 62 cycles from AW to B at the 60-cycle write latency. The 16 slots carry
at most 0.26 writes per cycle, so a dirty pass fills at most 0.26 lines per
cycle (52% R busy). Both kinds of pass hold the same number of misses, so the
fill rate over the window is the harmonic mean of the two. Even with clean
passes at the full R channel (0.5 lines per cycle), it is at most 0.34 lines
per cycle (68% R busy). The 85% target cannot be reached by this stream
within 16 outstanding writes. In the measured window the dirty passes ran at
0.25 writes per cycle with 15.6 to 15.8 slots in use and 52% to 53% R busy,
which is the slot bound. The clean passes ran at 62% to 65% R busy with about
23 miss entries in use, so they are not limited by the miss entries or the
write path, and their limit is not known. The figures of each kind of pass
are averages over 250-cycle intervals of a ``perf_stream`` run, taken with a
monitor that is not in the repository.

The bank performance monitor (``yl2_bank_perf``) prints each of these figures
at the end of ``perf_stream``.
