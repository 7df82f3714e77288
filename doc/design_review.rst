Design review
=============

The table lists the faults of the microarchitecture, of its plans and of the
layout constraints that can be shown with a concrete case: operations that meet on one line or resource, full queues,
errors, resets and the budgets, including those of the 32-entry writeback
buffer behind 16 write slots, the flush and scrub progress rules and the
budget table of the streaming target. Each row gives the failing case, its
severity, what was changed or why nothing was, and what covers it. Every test
named passes on the configurations of the test list unless it is marked as a
known issue, which is listed with its reason among the known issues.

Rows whose case begins with one of the following names concern one part of
the design or one plan:

.. list-table::
   :header-rows: 1

   * - case begins with
     - subject
   * - Re-staging plan
     - a re-staging of the lookup pipeline for 425 MHz (set spacing at T0,
       victim choice in T2, the row write select and the snoop block
       registered a cycle early), which fails top-level tests and is not
       adopted. Its rows keep the faults for another attempt.
   * - Re-staged pipeline
     - the plan of Re-staged pipeline in the microarchitecture document,
       checked with its own pipeline model
   * - Re-staged pipeline review
     - the review of that plan
   * - Held entries, Held entries review
     - held entries (Held entries in the microarchitecture document), which
       prevent two livelocks seen at the ports
   * - Layout constraints review
     - the constraints of the unit layouts
   * - Writeback claim review
     - the maintenance writeback claim
   * - Held entry release
     - the release bound of held entries, a flush walk that starved a held
       entry's requester, and the review of the bound

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix, or reason for none
     - covering test or run
   * - Two lookups of one line one to three cycles apart act on the old row:
       both miss and allocate two entries, or the younger one writes back a
       row without the older one's new sharer.
     - high
     - Allocations in T3 and T4 and every row write not yet readable (T4 and
       the completion write queue) are bypassed into younger lookups. A younger
       lookup of a line that an older one is acting on merges or parks.
     - ``yl2_pipe`` model run, ``back_to_back``, ``same_set_same_cycle``
       and ``victim_line_behind``
   * - A T4 write and a completion write need the single state write port in
       the same cycle. Either a sharer bit is lost or the completion starves,
       and completions taking lookup slots would need 1.275 lookups per cycle.
     - high
     - Completions go through a bypassed write queue of four entries that
       drains in cycles without a T4 write. T0 holds lookups while it is full,
       an entry stays in the CAM until its write is in the array, and writes
       that change nothing are dropped.
     - ``yl2_pipe`` model run, ``completion_starvation``, ``perf_stream``
       (known issue, R busy below target)
   * - A snoop overtakes the grant it must follow through the shared crossbar
       output, so two cores can write one line. The shared output also caps the
       hit lane near 0.85 of a beat per cycle.
     - high
     - Each bank has its own path into its own buffers at every destination,
       which merges them afterwards. A snoop leaves the bank only after the
       grants issued earlier to its targets, and the cport holds a snoop to a
       line with a grant of S or E that is not yet acknowledged.
     - ``yl2_msg`` model run, ``grant_snoop``, ``ack_window_two_grants``,
       ``window_buffered_grants``, ``perf_hit_bandwidth``
   * - A fill overwrites its victim before the victim is out, when every
       writeback entry waits for B or when an L1 answers the back-invalidation
       late with dirty data.
     - high
     - A dirty victim reserves a writeback entry at T3 or the request parks.
       The victim read is ordered ahead of the fill by location in
       ``yl2_data``. L1 copies are back-invalidated before the memory read, and
       their data goes to the writeback entry. A non-allocating read takes its
       grant credit before the memory read.
     - ``yl2_msg`` model run, ``writeback_full``, ``victim_upgrade``,
       ``grant_backpressure``, ``fill_subbank_pressure``
   * - A request parked for a missing grant credit on a bank that only serves
       hits is never replayed.
     - high
     - Grant credits are taken at T0, so a request without one is not looked
       up. Every parked request records its wake event (one entry, any entry,
       an entry of its set, a writeback entry).
     - ``yl2_pipe`` model run, ``grant_backpressure``, ``lost_wake_sweep``
   * - An uncorrectable or stuck tag or state error replays a request forever,
       and a flush or scrub started right after reset reads rows the
       initialization walk has not written.
     - high
     - An ECC error replays a request once. An uncorrectable error is logged
       as fatal and takes the way out of use, and a line whose state alone is
       lost is invalidated in every L1 and written back poisoned. Maintenance,
       flush and scrub wait for the end of the walk.
     - ``err_tag_single``, ``err_tag_stuck``, ``reset_first_access``,
       ``scrub_fatal``
   * - Poison is lost when poisoned fill data is stored into and evicted from
       an L1, and an Atomic on a poisoned word writes good check bits over bad
       data.
     - high
     - Every data beat on every channel carries a poison bit, and an L1 keeps
       a beat poisoned until all of it is written. An Atomic on a poisoned beat
       writes nothing and returns the beat poisoned.
     - ``atomics``, ``err_axi_poison``, ``err_atomic_poison``
   * - At 128 sets the tag is 33 bits, so a fixed (39,32) tag code drops tag
       bits and aliases lines.
     - medium
     - The tag is 40 - log2(SETS) bits, and the check width and tile count
       follow from it ((41,34) and 11 tiles at 128 sets).
     - ``random_small`` (SETS=32) and the 128-set entries of
       ``dv/tests/soak.txt``
   * - With one of 32 entries kept for maintenance and about 7 cycles of bank
       overhead on a 60-cycle memory, a bank sustains 0.46 lines per cycle,
       short of one line every two cycles.
     - low
     - Maintenance has its own 33rd entry, the bank overhead budget is 13
       cycles, and the specification states the sustained rate.
     - ``perf_stream`` with entry occupancy reported (known issue, R busy
       58.5% to 59.7% against 85%)
   * - A victim array read that arrives after the L1's snoop data overwrites
       the newer data in the writeback entry.
     - high
     - Snoop data takes precedence in the writeback entry whichever arrives
       first, and the entry is written only after the back-invalidation is
       complete.
     - ``yl2_msg`` model run (both arrival orders), ``writeback_full``,
       ``err_victim_newer``
   * - RRPV aging by the T4 of a miss writes every way of the set and puts
       back the old directory word of a way whose completion was written after
       the lookup read the row.
     - high
     - A completion write is bypassed into every lookup in T1 to T4 of its
       set, so a T4 row write never restores an old state.
     - ``yl2_pipe`` model run (every T4 write of a way is checked against the
       array), ``back_to_back`` (SETS=32), ``rrpv_hazard`` of the lookup
       testbench
   * - A snoop overtakes a grant that a miss entry issued, because only T4
       grants were counted.
     - high
     - A snoop leaves only when none of its targets has a grant of the bank in
       flight, counting grants issued at T4 and by miss entries, and T0 stops
       choosing those targets' requests meanwhile.
     - ``yl2_msg`` model run, ``grant_snoop``, the miss testbench, the
       ``snoop_with_no_grant_in_flight`` assertion
   * - A stuck correctable tag bit is seen again on the replay, treated as
       uncorrectable, and a live line held by L1s is discarded.
     - high
     - A second correctable error in the same place is corrected again and
       the line is kept.
     - ``err_tag_stuck``
   * - A way taken out of use leaves a requester class whose mask has no way
       in service, so its misses park forever.
     - medium
     - When no way of the class mask is in service, every in-service way is
       allowed, and the last in-service way of a set is never taken out of use.
     - ``part_classes``, ``part_retire`` (known issue, a miss to a set
       with every tag word broken takes no line)
   * - A line entry is freed at its B while a read is being forwarded from
       it. The second beat waits behind a direct R beat, a dirty victim takes
       the freed entry in the next cycle, and the forward reads the new
       victim's data.
     - high
     - The slot is freed at B, and the line entry only once the forward has
       read its second beat.
     - the mem testbench forwards 436 reads between the last W beat and B;
       ``wb_forward_b_between`` releases the held B of a victim when the
       first beat of its forwarded read leaves, while the fills of other
       misses leave one free cycle in three
   * - A stream of reads forwarded from the writeback buffer, each taking the
       buffer read port before the W beats and the fill output before a stored
       first beat, keeps the buffered lines from being written and every later
       fill of the bank behind the stored first beat.
     - high
     - None needed in the RTL, which does not starve. A forward holds the read
       port for at most two cycles and the next one starts a cycle later, and
       no forward or new line takes a credit while a stored first beat waits.
       The microarchitecture states both rules with their bounds. Copies of
       the RTL with back-to-back forwards, or with forwards ahead of stored
       lines, fail the covering case.
     - the forward flood case of the mem testbench, ``w_read_port_bound`` and
       ``stored_first_credit_bound`` in every run
   * - Back-to-back maintenance operations take the service lookups first, so
       the scrub gets about one lookup in 16 to 20 cycles and loses ticks at
       the minimum interval, against its stated share.
     - medium
     - The interface states that the walk and scrub shares and bounds do not
       hold while a maintenance operation waits for its lookups.
     - ``scrub_rate_maint``: clean operations on bank 0 back to back for
       6,000 cycles in a full cache under traffic, with the scrub at 64
       cycles. Sets in order in every bank, the interval kept in banks 1 to
       3 throughout and in bank 0 once the maintenance has stopped
   * - The scrub bound leaves out lookups that wait, so a set with two
       uncorrectable state words needs 38 counted cycles against 36.
     - medium
     - The bound adds 8 cycles for every lookup that waits, as the checker
       counts.
     - ``a_scrub_set_bound`` in every run; no directed case with two
       uncorrectable state words in one set
   * - The T0 budget gives all of its 0.12 margin to replays, while the
       completion write queue also holds T0 when full or draining.
     - medium
     - The budget row names both, and the bank monitor prints the T0 hold
       cycles (Streaming limit in the verification document).
     - ``perf_stream`` (known issue, R busy below target)
   * - The scrub carry does not say whether the set in progress counts, or
       what happens to a tick in the cycle a set starts.
     - low
     - The interface states both.
     - ``scrub_rate``, ``scrub_rate_traffic``
   * - The flush and scrub bounds count internal cycles that no port shows.
     - low
     - The interface says so, and the bounds are asserted inside the bank.
     - ``a_flush_set_bound`` and ``a_scrub_set_bound`` in every run,
       ``flush_hot_set``
   * - The miss-entry budget's 71 cycles do not say from which handshake the
       read latency counts.
     - low
     - The row gives each interval and its start.
     - ``perf_stream``
   * - Releasing a miss entry when its completion enters the write queue
       leaves the retirement pulse with two sources in one cycle and does not
       say that a queued completion of a reused index is never adoptable.
     - low
     - Retirement stays after the completion write, because the early
       release gives stale reads in ``io_random``.
     - ``io_random``
   * - Re-staging plan: a row write held in flops is matched only against the
       lookups then in T2 and T3, so a lookup in T1 during the write (read
       before it) would miss it, and two cores would both be granted E.
     - high
     - Not adopted. In the pipeline of the RTL ``yl2_dir`` merges the write of
       the cycle into the row it reads out. The re-staged pipeline of the
       microarchitecture drives the write port from registers and covers
       every cycle in which a write can land on a row already read: the
       write-first bypass of the RAM wrapper in the address cycle, that
       merge in the data cycle, and the merge of the queue head into T3.
       Set spacing leaves completion writes as the only writes that can
       land on a lookup in flight.
     - ``same_set_back_to_back``, ``back_to_back``, ``yl2_pipe_restage``
       model run
   * - Re-staging plan: with set spacing, replays keep arrival order only
       among requests eligible in that cycle, and a grant chosen in the first
       cycle of a snoop wait may leave before or after the snoop.
     - low
     - Both rules are stated in the interface specification (Where requests
       meet), which the pipeline of the RTL also meets. The re-staged pipeline
       relies on them.
     - ``grant_snoop``, ``yl2_pipe_restage`` model run (replay order left
       free among woken requests)
   * - A read of a line whose writeback gets a B error after the line was
       forwarded, or after the B, returns the old memory value with OKAY. The
       specification gives only the error log entry.
     - medium
     - The interface states that the memory value of such a line is
       undefined after the B error (Data at the memory ports). The reference
       model must stop checking it.
     - ``wb_b_error``
   * - The streaming budget does not close on its own measurements: replays of
       parked dirty-victim misses push T0 demand past one lookup per cycle,
       and writeback entries live about 130 cycles, not 70.
     - medium
     - None yet. In ``perf_stream`` the 16 write slots bound the dirty
       passes (listed).
     - ``perf_stream`` (known issue)
   * - The retirement bound, then 24 counted cycles, does not count the
       cycles in which the round-robin completion arbiter grants other
       entries. With
       an entry allocated in every cycle, an entry whose last fill beat has
       arrived waits 25 counted cycles (bounded formal check, step 32).
     - medium
     - The bound names the cycles in which another entry is served ahead of
       the entry as a wait, and each round-robin arbiter passes a requesting
       entry at most 32 times. No arbitration could keep the count without
       that wait, because completions held back by a full write queue leave
       one per cycle. The release and retirement choices are round robin
       too, and the fill stage's credit takes have a stated limit (rows
       below).
     - ``mshr_retire:bound`` and ``mshr_retire:limits`` in ``make formal``,
       ``yl2_mshr_formal_sva``
   * - The retirement bound is stated as 24 counted cycles, but the proof's
       ranking shows that the count plus the steps left never exceeds 6, so a
       regression of up to 18 cycles would pass and the ID-reuse rule of the
       interface rests on a figure no derivation supports.
     - medium
     - The bound is the proved 6 counted cycles, one for each step after the
       last fill beat. The proof, the checker and the miss entry testbench
       check 6, and the interface's ID-reuse rule is derived from it.
     - ``mshr_retire:bound`` in ``make formal``, ``yl2_mshr_formal_sva``,
       miss entry testbench
   * - The retirement bound is a safety property. An entry that never retires
       satisfies it, and the ranking moves only on counted cycles. The
       harness leaves ``tp_alloc_credit_t3`` free, so two entries that never
       retire and are excused from the ranking are reachable in it: a
       non-allocating read that did not forward its grant, and a grant
       without data that has no credit.
     - medium
     - A bounded-response proof under stated environment bounds
       (``mshr_retire:live``), with ``tp_alloc_credit_t3`` assumed for those
       kinds in the harness and asserted in ``yl2_tagpipe_sva``
       (``a_alloc_uncached_credit``, ``a_alloc_dataless_credit``). Every
       allocated entry retires within 9,355 cycles, and the proof is
       complete.
     - ``mshr_retire:live`` in ``make formal`` and the assertions of
       ``yl2_tagpipe_sva`` in every run
   * - The fill stage takes one grant credit per cycle and can spend it on
       other destinations in exactly the cycles in which core 0's credit
       returns. T0 then takes that credit for a new hit, so an entry whose fill
       was written to the array waits for a core 0 credit for as long as core 0
       returns credits, and every one of those cycles is an excused credit
       wait.
     - medium
     - T0 takes no grant-with-data credit of a destination while a miss
       entry whose grant is ready waits for one (``ms_gntd_wait``), and the
       fill stage takes none for a newer entry then either. The destination
       then frees at most 35 credits before one is held for the entry, and
       the fill stage holds the credit take for at most four cycles in a row
       (Miss entries in the microarchitecture).
     - ``gnt_credit_steal``, ``credit_steal`` and the credit
       return check of the miss entry testbench, and the check of T0's
       credit takes in the lookup testbench
   * - The grant without data of an Upgrade hit transaction can wait forever
       behind T4 grants without data, since entry grants are muxed after them.
       One-beat WriteUncached hits from sources 1 to 8 on lines that no L1
       holds supply one in every cycle. Hit transactions and the maintenance
       entry have no stated bound.
     - medium
     - T0 issues no lookup in the cycle after an entry's grant without data
       has been held off the lane for two cycles, so it is held off for at
       most six cycles in a row. A hit transaction, and the maintenance entry,
       which has no grant, retire within 6 counted cycles after the last
       snoop response.
     - ``gntn_starve``, ``gntn_lane_wait`` in
       ``yl2_mshr_sva``, the lane check of the lookup testbench and the hit
       transaction check of the miss entry testbench
   * - The lowest-index release and retirement choices have no stated limit.
       Starving an entry forever needs an allocation in almost every cycle,
       each new entry being ready within about 29 cycles. That could not be
       shown to be sustainable in the bank, but it is in the harness.
     - low
     - Both choices are ``yl2_rr_arb`` instances over the 33 entries, which
       move on with every choice, so each passes a ready entry at most 32
       times.
     - miss entry testbench; ``mshr_retire:limits`` extended to both
       arbiters, and the pass limit of ``yl2_rr_arb_sva`` on every arbiter
   * - No end-to-end bound under load can be composed. A request parked on
       any entry, its set or a writeback entry can lose the freed resource to
       a lookup already in T1 to T3, again at every later wake, since the
       decision allocates whenever one is free.
     - medium
     - None yet. Entry and writeback parks need a wake that holds the freed
       resource for the oldest waiter, set and line parks a limit on parking
       again, and T0 an age override for a request that has waited long.
     - none
   * - Array reads of a sub-bank wait behind its fill and snoop data writes,
       and forwarded lines close the grant-with-data lane to array grants, so
       a stream of forwarded fills (one line in two cycles) holds every array
       grant, hits included.
     - medium
     - None yet.
     - none (in ``gnt_credit_steal`` hits of core 0 wait over 2,000 cycles
       beside other cores' misses, cause not traced)
   * - Re-staged pipeline: set spacing keeps the walk and scrub lookups of
       one set three cycles apart instead of back to back. A scrub alone then
       needs up to 52 counted cycles for a set of 16 ways, against the 36 of
       the interface specification.
     - medium
     - The scrub bound and its rate condition become 52 with the RTL, and
       the scrub checker with them. The flush bound of 68 is unchanged,
       because a walk that shares T0 with the scrub already gets one lookup
       in four on another set (the review rows give the shared set). A
       forced maintenance lookup can also find its set held, and its bound
       of 16 cycles becomes 19.
     - ``a_scrub_set_bound``, ``scrub_rate``, ``scrub_rate_maint`` (once the
       RTL moves)
   * - Re-staged pipeline: the entry match moves to T1, so its adoption flag
       is two cycles old at T3. A fill beat that reaches the fill stage in
       between leaves with the old requester, and the adopted read is never
       granted.
     - high
     - The adoption test also excludes an entry whose fill beat
       ``yl2_mem`` offers in the cycle of the match.
     - ``pref_stride`` and ``pref_random`` once the RTL moves. No directed
       test times a fill beat against an adoption, and the pipeline models
       have no prefetch.
   * - Re-staged pipeline: a held wake for a miss or writeback entry that
       counts the allocation of the lookup in T3 in the same cycle puts a
       pick over all parked slots behind the T3 decision.
     - medium
     - The held wake uses registered counts and holds and a flag registered
       at T2 that the lookup entering T3 may allocate. When it does not, the
       next waiter is woken a cycle later.
     - input queue tests of the held wakes (once both plans are built)
   * - Re-staged pipeline: with the write port driven from registers, a
       completion reaches the array one cycle after it leaves the queue, so
       the queue bound of 25 cycles and the read ID reuse figure of 34
       cycles in the interface specification do not hold for it.
     - medium
     - The plan states its figures, 26 and 35 cycles, for the RTL and the
       mshr checker. The wait in the queue keeps its bound, because T0 stops
       as early as in the RTL.
     - the queue bound assertion of the mshr checker in every run (once the
       RTL moves)
   * - Re-staged pipeline review: when the flush walk and a scrub are on the
       same set, they share its one lookup in three cycles. Each gets one in
       six, and a set of 16 ways takes the walk about 94 counted cycles and
       the scrub about 97, above the 68 and 52 of the plan.
     - medium
     - The plan states 100 counted cycles for the walk and the scrub while
       both are on one set, 68 for a scrub during a flush-all on any other
       set, and 52 for a scrub alone. The interface specification and the
       checkers take these figures with the RTL.
     - ``a_flush_set_bound``, ``a_scrub_set_bound``, ``flush_hot_set``,
       ``scrub_rate_traffic`` (once the RTL moves)
   * - Re-staged pipeline review: completions of one set offered every two
       cycles (16 misses of one set whose fills come back bunched) keep the
       set out of the eligibility for about 32 cycles, so a forced
       maintenance lookup waits about 47 cycles against the 24 of the plan,
       with the input queue stopped.
     - medium
     - Service lookups and requests that hold a resource skip only the sets
       held in T1 to T3, never a queued completion. The merges into T2 and
       T3 cover a completion that lands during their lookup. The maintenance
       bound becomes 19 cycles with the RTL.
     - ``yl2_pipe_restage`` with the queued-completion exclusion removed for
       every request (see the model document), ``scrub_rate_maint`` (once
       the RTL moves)
   * - Re-staged pipeline review: the flag registered at T2 that the lookup
       entering T3 may allocate, on which the plan based the held wake,
       needs for writeback entries the dirty and owner bits of the chosen
       victim, a decode of the victim choice in T2.
     - medium
     - The flag is dropped. The held-wake rule of the input queue change
       reads registers only (counts, holds and slot phases) and needs no
       view of the lookup in T3.
     - input queue tests of the held wakes (once both changes are built)
   * - Re-staged pipeline review: the held-wake rule agreed in the plan
       differed from the one written for the input queue change, and a
       holder waiting for a queued completion of its set kept an entry
       unused for up to 25 cycles.
     - medium
     - The plan states that the held-wake rule of the input queue change
       stands and lists only what the re-staged pipeline adds: the
       comparison for T3 as a register, a wait of at most three cycles for
       the holder's set, and the hold kept over a T1 bubble. It is open if
       that change is not adopted.
     - input queue tests of the held wakes (once both changes are built)
   * - Re-staged pipeline review: the new order rule for the waiters of one
       miss entry depended on whether a requester had a free grant buffer
       place, which no port shows, so the reference model could not check
       it.
     - medium
     - The interface specification states that the waiters of one entry are
       served in any order, each from the state the one before left, which
       a checker can follow from the grants. The pipeline of the RTL meets
       it.
     - ``random``, ``io_random`` with the reference model, which orders
       writes by their grants
   * - Re-staged pipeline review: the holder's wait for its set quoted the old
       completion bound of 25 cycles and was not bounded by one completion.
     - low
     - Holders do not wait for queued completions, so the wait is at most
       three cycles.
     - the case of the row above on queued completions
   * - Held entries: a clean of a line that an L1 owns retires the
       maintenance entry after its SnoopDowngrade. The owner's Upgrade is
       looked up before the clean's second lookup and granted E, so the
       second lookup finds an owner and snoops again, without end.
     - high
     - The maintenance entry of such a clean is held after its completion
       until the clean's second lookup releases it, so the Upgrade waits.
     - ``clean_upgrade``, ``clean_upgrade_setway``, the message model, miss
       testbench ``maintenance_clean``
   * - Held entries: WriteUncached or Atomic misses of four lines of a set
       whose class may allocate one way. Each entry retires at its
       completion, and a lookup already in the pipeline takes the filled line
       as its victim before the requester's replay, so no request is ever
       performed.
     - high
     - The entry is held after its completion, with its line in the CAM and
       its way reserved, until the requester's replay is served and releases
       it.
     - ``part_write_miss``, ``part_atomic_miss``, ``part_io_write_miss``,
       the message model, lookup testbench ``one_way_writes``
   * - Held entries review: a held clean's second lookup meets an
       uncorrectable state word on another way of its set, which needs the
       maintenance entry that the clean holds, so it parks on its own entry
       forever.
     - high
     - The requester's replay never parks on its own entry. It releases the
       entry and waits for the retirement instead.
     - ``clean_lost_state`` (the error is placed while the clean's snoop
       waits to be accepted)
   * - Held entries review: the requester's replay needs a grant credit at
       T0, which ``ms_gntd_wait`` keeps from it while a core streams misses,
       so the held entry blocks its line, the flush walk and other cores'
       evictions without bound.
     - high
     - A held WriteUncached entry keeps the dataless credit its request took,
       and a held Atomic entry takes a data credit before it becomes held.
       The replay takes no credit at T0, where the woken requesters of held
       entries go ahead of every other woken request, which bounds its wait
       (Held entries in the microarchitecture document).
     - ``part_atomic_miss``, ``a_owner_no_credit`` in every run
   * - Held entries review: the retirement bound, its proof, the liveness
       bound and the read ID reuse figure left out the wait for the release.
     - high
     - The proofs count becoming held and the release as steps, the liveness
       proof assumes a release within 128 cycles of the held pulse (9,355
       cycles in all), and the interface specification states the release
       bound in counted cycles, which ``release_pick`` and
       ``release_decide`` prove.
     - ``mshr_retire:bound``, ``mshr_retire:live``, ``release_pick``,
       ``release_decide``
   * - Held entries review: an uncorrectable state word on a held entry's
       way lets another lookup take the maintenance entry for the same line,
       so two entries hold it.
     - medium
     - The action on an uncorrectable state word leaves out ways reserved by
       entries. The requester's replay that finds its own way lost releases
       the entry and starts over.
     - lookup testbench ``hold_absent``, ``mshr_unique``
   * - Held entries review: a held clean whose second lookup finds no free
       writeback entry waits while replayed misses take every freed one.
     - medium
     - A maintenance lookup that parks on the writeback wake event claims the
       next freed entry (``mnt_wb_claim``). Request and flush walk lookups
       that need one park until the claim ends, and the maintenance lookup
       takes T0 one cycle after it is woken. Both claims are kept over a
       repeated lookup, because the misses woken by the freed entry would
       otherwise take it first.
     - ``clean_dirty_stream``, ``a_mnt_wb_claim`` and ``a_mnt_claim_share``
       in every run, lookup testbench ``flush_hot`` for the walk's claim
       over a repeated lookup
   * - Held entries review: recognizing the replay by its source lets a
       prefetch of the core, or the second request of one I/O line, release
       the entry.
     - medium
     - The slot that parked on its own allocation is marked as the
       requester, and the mark clears at the release. A prefetch of a held
       line is dropped.
     - ``a_owner_meets_entry`` and ``a_release_held`` in every run
   * - Held entries review: the outcome table had no row for the requester's
       replay.
     - low
     - Rows added for the replay and for the replay that finds its line lost.
     - none needed
   * - Writeback claim review: a writeback entry freed in the T3 cycle of the
       held clean's lookup turns its park into a replay, so no claim is set,
       the replay waits for the 15-cycle force and woken misses take the
       entry. Frees every 19 cycles meet every T3 of the clean.
     - high
     - A maintenance lookup whose decision was a park on a writeback entry
       sets the claim also when the free turns it into a replay.
     - ``clean_dirty_stream``, ``a_mnt_wb_claim`` in every run
   * - Writeback claim review: under the held wakes of the planned input
       queue change a freed entry would give its hold to a request that must
       park under the claim, or the claimant would take an entry that a hold
       names.
     - medium
     - The input queue changes of the re-staged pipeline state that a claim
       takes the freed entry ahead of held wakes, and that the claim's end
       gives held wakes only for entries still free.
     - none, the change is not in the RTL
   * - Writeback claim review: the held clean's release also waits for a
       writeback entry to be freed, which depends on the memory's write
       responses, while the liveness proof's release bound of 128 cycles was
       argued from the replay alone.
     - low
     - The microarchitecture states which freed writeback entry a held clean
       takes (Held entries), and the release bound of the proof also assumes
       that free, which depends on the memory's write responses.
     - ``mshr_retire:live``, ``release_decide``
   * - Layout constraints review: a unit's output check lets its data reach
       the port 1,712 ps after the clock edge, while the neighbour's input
       check assumes 1,006 ps. Routed ``yl2_mshr_gnt`` passes its path from
       ``take_gidx`` to ``ms_gntd_dest[0]`` with 90.1 ps from 1,006 ps, but
       ``yl2_mshr_ctl`` drives ``take_gidx`` at 1,162 ps plus its own tree
       after placement, so the path through both is short by about 200 ps
       before the receiving unit's own logic.
     - high
     - None yet. The setup checks of neighbouring units meet only if the
       output delay is the period less the uncertainty and the input delay,
       which leaves no time for paths that pass through a unit from an input
       to an output. Those need per-port budgets along the chain, or a timing
       run of the routed units joined with their parasitics and their own
       trees. Listed among the known issues.
     - none
   * - Layout constraints review: the minimum output delay asked for 202 ps
       after the clock edge, while every receiving unit's hold check assumes
       only 168 ps, so 35 ps of hold buffers per output were added for no
       check.
     - low
     - The minimum output delay is the hold uncertainty less the minimum
       input delay, so the two checks meet exactly at both corners whatever
       the trees.
     - ``make pnr`` of ``yl2_snoop`` and ``yl2_mshr_ctl``
   * - Layout constraints review: the table of optimism and pessimism per
       corner compared port delays with clock trees, but each unit's checks
       take its own tree, so the trees cancel across a boundary and the real
       gap is the one of the first row.
     - medium
     - The table compares what a receiving unit assumes with what the
       sending unit's own check gives.
     - none needed
   * - Layout constraints review: every output is loaded with 2 fF, which
       leaves out the wire to the neighbouring unit. With 20 fF (about
       100 um of wire) routed ``yl2_mshr_gnt`` fails setup at the slow corner
       by 28.9 ps at ``dest_waited[30]``.
     - medium
     - None yet. Listed among the known issues.
     - none
   * - Layout constraints review: a higher limit of hold buffers lets units
       finish whose padding, about twice as slow at the slow corner, falls
       within the unchecked setup gap of the first row.
     - medium
     - The report gives the number of hold buffers of every unit. The gap
       itself is open (first row).
     - ``make pnr-report``
   * - Held entry release: a flush walk takes every freed writeback entry
       over 30 dirty sets ahead of set 100, and each free wakes 28 ReadShared
       parked on a writeback entry, which are older than core 0's replay of a
       held WriteUncached of set 100. The oldest woken request goes first at
       T0, so the replay waits until the walk reaches set 100 (11,680 cycles
       after the last R beat of the line).
     - high
     - Woken requesters of held entries go ahead of every other woken request
       at T0, oldest first among them, which gives the release the bound of
       the retirement paragraph of the interface specification.
     - ``held_flush_release``, lookup case ``held_first``,
       ``a_owner_first``, ``a_owner_oldest`` and ``a_held_pick_bound``
       (``yl2_tagpipe_sva``), proofs ``release_pick`` and ``release_decide``
   * - Held entry release review: a snoop to the requester's core and to
       another core that holds its grants blocks the requester, so a bound
       that counts only cycles without a snoop to the requester's own grants
       is exceeded while the other core stalls.
     - medium
     - The bound counts only cycles in which no snoop whose targets include
       the requester waits for grants to any of its targets. Every target
       stays blocked, so the snoop itself cannot starve.
     - ``a_held_pick_bound`` counts with ``block_t0``
   * - Held entry release review: the microarchitecture claimed proofs of the
       release, and a bound in counted cycles cannot give the 128 cycles that
       the liveness proof of the miss entries takes.
     - medium
     - The proofs and assertions listed in the first row exist, and the
       128 cycles are stated as holding under the environment bounds of the
       liveness proof.
     - ``release_pick``, ``release_decide``, ``a_held_pick_bound``
   * - Held entry release review: the requester's replay meets an
       uncorrectable state word of another way of its set while the
       maintenance entry is busy or no writeback entry is free, and parks
       with its entry held for as long as those waits last.
     - medium
     - The bound names this wait, and the assertion stops counting while
       such a replay is parked.
     - lookup case ``held_lost_state``, ``a_held_park_uncorrectable``
   * - Held entry release review: an older requester whose way is taken out
       of use releases its entry unserved, allocates again and becomes an
       older requester of a held entry once more, which the bound did not
       count.
     - low
     - One counted cycle is added for each such start-over.
     - ``release_pick``
   * - Held entry release review: in the re-staged pipeline plan a requester
       of a held entry without a resource would wait for queued completions
       of its set, which can follow each other without end, and set spacing
       adds cycles the bound does not count.
     - medium
     - The plan takes such a requester as one that holds a resource, and
       the bound is stated for the pipeline of the RTL.
     - none (plan)
