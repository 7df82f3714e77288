# Yatton-L2

Yatton-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by the eight
RISC-V cores of a cluster and one I/O agent. It keeps a MESI directory over the
private L1 caches (owner and eight-bit sharer vector per line, so every snoop is
filtered), has 32 miss entries per bank and one 256-bit AXI4 master per bank,
and is written in Verilog-2005 under the prefix `yl2_`.

```
 core 0..7 (request, snoop, snoop response, grant, grant acknowledge)
      |
  yl2_cport x8 + yl2_pref x8     yl2_iop (AXI4 slave)     yl2_csr (APB) --- irq
      |                              |                       |
  yl2_xbar: 9x4 request side, 4x9 response side, one credited lane per class
      |            |            |            |       maintenance, flush, scrub,
   bank 0       bank 1       bank 2       bank 3     events and errors per bank
   yl2_tagpipe, yl2_dir, yl2_repl, yl2_mshr, yl2_snoop, yl2_data, yl2_mem
      |            |            |            |
    AXI4         AXI4         AXI4         AXI4
```

The specification of the ports, the protocol and the registers is
`doc/interface.rst`, the microarchitecture `doc/architecture.rst`, the
protocol models `doc/protocol_model.rst` and the design review
`doc/design_review.rst`. Software reaches the registers through the C header
`sw/yl2_regs.h`.

## Features

- Four banks of 512 sets by 16 ways of 64-byte lines, selected by address
  bits [7:6], with the set count as a parameter (`SETS`).
- The core protocol of the specification: ReadShared, ReadUnique, Upgrade,
  EvictClean, EvictDirty, ReadUncached, WriteUncached and Atomic requests,
  SnoopInvalidate and SnoopDowngrade, snoop responses with dirty data, grants
  and grant acknowledgements, with a poison bit on every data beat.
- Inclusive directory with snoop filtering, back-invalidation of L1-held
  victims, SRRIP replacement and way masks by requester class.
- Five-stage lookup pipeline per bank with bypassed state writes, a bounded
  completion write queue, parking with wake events and replay.
- 32 miss entries and a maintenance entry per bank, merging of up to four
  requests, AXI reads with one ID per entry, fill buffers under credit, and a
  writeback buffer of 32 lines behind 16 AXI write slots, with
  read-after-write forwarding from every line until its B. The entry of a
  WriteUncached, an Atomic or a clean of an L1-owned line keeps its line and
  way until its requester's replay has been served.
- Evictions enter each core port through their own buffer and crossbar lane,
  so they never wait behind a request to a full bank.
- Flush-all and patrol scrub with progress bounds under full traffic: the
  walks take a share of the lookups, allocation in the set being flushed
  waits for the walk, and scrub ticks are carried.
- SECDED on tags, directory state and data (one code per 32-bit word), with
  correction write-back, poison and patrol scrub.
- RISC-V A-extension atomics at the L2.
- I/O-coherent AXI4 slave (`yl2_iop`): INCR, WRAP and FIXED bursts, narrow and
  unaligned transfers, 8 read and 8 write transactions and 16 line requests of
  each kind in flight, transaction entries freed in any order, same-ID
  responses in order, reads and writes of different IDs answered in any
  order.
- Per-core stride and stream prefetcher (`yl2_pref`) issuing into the L2 at the
  lowest priority, throttled by each bank's miss-entry occupancy.
- APB registers (`yl2_csr`): identification, class map and way masks,
  prefetch control, scrub rate, maintenance by address and by set and way,
  flush-all, error log with the address of the first lost error, interrupt
  status and enable, 48-bit event counters.
- Build options `PREF_EN`, `PART_EN`, `AMO_EN` and `IOP_EN`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and with all four options left out |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or multiply driven net |
| `make test` | unit testbenches (`dv/unit/*/run.sh`) and the top-level suite (`dv/tb/run.sh`, list in `dv/tests/list.txt`), side by side |
| `make coverage` | `make test` with line, branch and cover-point coverage, then the report of `dv/cov/report.py` (`doc/verification.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal` (`doc/verification.rst`) |
| `make mutants` | every deliberate test bug of `dv/mutants/table.tsv`, each against its unit testbench or, for m38, one top-level entry |
| `make soak` | long random runs of `dv/tests/soak.txt` (not in CI) |
| `make model` | the Murphi models with rumur (not in CI) |
| `make synth` | synthesis of the full design for ASAP7 and timing at 2,353 ps, or of one bank alone with `BANK_SETS=128` (not in CI, `syn/README.rst`) |
| `make pnr` | place and route of one bank at 128 sets for ASAP7, unit by unit (`UNIT=yl2_snoop` for one), and the report of each unit (not in CI, `syn/README.rst`) |
| `make netlist-test`, `make netlist-reset` | synthesized unit netlists in the top-level testbench at 128 sets and `yl2_snoop` in the miss unit testbench, and `yl2_snoop` out of reset from X in Icarus Verilog (not in CI, `syn/README.rst`) |

`.ci/run` installs the packages it needs and runs `make lint`, `make coverage`
(which is `make test` with coverage on), `make formal`, and `make mutants` with
`make elab` beside it. Its steps and their cost are described under
Continuous integration in the verification document.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.3 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 11 cycles | `make test`, `perf_hit_latency` |
| streaming misses, eight cores, each streaming lines of all four banks in turn, 60-cycle read and write response, half the victims dirty, R channel busy per bank | 85% | 58.1% to 58.4% R busy per bank | `make test`, `perf_stream` |
| streaming misses as above, clean and dirty victims alternating set to set, prefetcher at its reset setting and off | 85% | 59.6% to 60.1% and 60.0% to 60.5% R busy per bank (Streaming limit in the verification document) | `make test`, `perf_stream_mixed`, `perf_stream_mixed_nopref` |
| one core reading 4,096 lines that hit in all four banks | none stated | 21.3 bytes per cycle, limited by the grant channel, which also carries the grant of the eviction each read makes, and 32.0 with `+lines_held=4096` (no eviction) | `make test`, `perf_read_one_core` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,595 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| flush-all of a full cache under traffic on one hot set | the per-set bound of the interface specification, asserted inside each bank | 18,228 cycles (35.6 per set), the longest set 301 to 363 cycles | `make test`, `flush_hot_set` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.9 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| demand misses of 256 loads at a stride of two lines from one core | fewer with the prefetcher on | 256 off, 24 on | `make test`, `pref_stride` |
| the routed configuration (128 sets): the nine 128-set entries of the soak list, `random`, `random_small`, `flush_idle`, `flush_traffic`, `io_random` and `io_random_small` | pass | 9 of 9 pass, at commit c0c675d | `make soak` (its `SETS=128` lines) |
| line coverage of `rtl/` (macro models excluded) | 90% | 99.0% (3,374 of 3,407 lines), top-level list and unit testbenches | `make coverage` |
| branch coverage of `rtl/` | 90% | 98.6% (1,565 of 1,588 branch arms), top-level list and unit testbenches | `make coverage` |
| cover points of the test plan (`dv/cov`) | every point | 822 of 824 points and bins (99.8%), 51 more excluded as impossible (see Known issues) | `make coverage` |
| formal proofs | every proof complete or bounded with its depth | 29 proofs pass, all complete; 515 s in the two-core `.ci/run`, of which `release_pick:bound` 298 s and `mshr_retire:live` 142 s | `make formal` |
| `.ci/run` on a fresh clone | 30 minutes, and 100 minutes on two cores | pinned to two cores (`taskset -c 0,1`) 81 minutes 32 seconds at commit b47237a (lint 39 s, coverage 2,704 s, formal 515 s, mutants 1,633 s with elab 373 s beside them), 9,582 CPU-seconds; not timed on more cores at this commit | `.ci/run` |
| Murphi models on an idle eight-core machine | 5 minutes each | message model 109 s to 127 s (1,812,389 states) under a load of 10 to 17, pipeline model 81 s (33,586,731 states); re-staged pipeline model 910 s (38,059,197 states, 801 CPU seconds) and pipeline model 795 s under a load of about 24 | `make model` |
| cells and area of the full design, buffered, RTL of commit 3bd4737 | none stated | 2,397,413 cells, 844 macros, 1,367,792 square micrometres | `make synth` |
| layout of one bank at 128 sets, unit by unit, at 2,353 ps, slow (WC) and fast (BC) corner | every net routed, no DRC violation, no negative setup or hold slack at either corner | see Layout below | `make pnr` |

### Layout

Twelve units of a bank were laid out one at a time from the commits named
(`syn/README.rst`, Results). Every net is routed with no DRC violation, and
hold is met at both corners. Slack is in ps.

| unit | commit | WC setup | BC setup | WC hold | BC hold | checks |
|---|---|---|---|---|---|---|
| `yl2_pref` | 99fc136 | 261.4 | 504.6 | 63.6 | 17.7 | pass |
| `yl2_mshr_cam` | 99fc136 | 31.5 | 391.6 | 57.1 | 22.5 | pass |
| `yl2_data_lbuf` | 99fc136 | 204.8 | 418.7 | 64.4 | 18.1 | pass |
| `yl2_mshr_gnt` | 99fc136 | 28.3 | 394.2 | 70.4 | 14.5 | pass |
| `yl2_mshr_line` | 99fc136 | 44.6 | 366.8 | 70.8 | 17.5 | pass |
| `yl2_tagpipe_age` | 27b73e3 | 12.3 | 351.6 | 59.6 | 21.1 | pass |
| `yl2_repl` | 99fc136 | -441.5 | 181.5 | 86.4 | 41.1 | setup fails, input to output |
| `yl2_tagpipe_svc` | 99fc136 | -259.7 | 243.6 | 52.3 | 30.5 | setup fails, input to output |
| `yl2_tagpipe_dec` | 99fc136 | -1,557.5 | -378.6 | 84.2 | 38.9 | setup fails, input to output |
| `yl2_snoop` | 16c490d | -46.5 | 354.6 | 66.1 | 17.0 | setup fails, input to output |
| `yl2_mshr_ctl` | 16c490d | -124.1 | 326.1 | 60.0 | 18.2 | setup fails, input to output |
| `yl2_tagpipe_slot` | 27b73e3 | -306.2 | 215.2 | 78.6 | 11.7 | setup fails, input to output |

## Known issues

Each line gives an issue and its reason. Failing top-level runs and proofs are
listed in `dv/tests/known_issues.txt` and do not fail `make test` or
`make formal`.

Failing runs and proofs:

- `perf_stream`: 58.1% to 58.4% R busy per bank against 85%. Its dirty victims
  come in whole passes over the sets, and in such a pass the 16 write slots at
  the 60-cycle write latency allow at most 52% R busy.
- `perf_stream_mixed`, `perf_stream_mixed_nopref`: 59.6% to 60.1% and 60.0% to
  60.5% R busy against 85%. A miss entry is held 74 to 76 cycles, so even 32
  entries kept busy would give at most 84% to 87%, and T0 issues a lookup or
  waits for the completion write queue in 88% to 99% of cycles (Streaming
  limit in the verification document).
- `cover_error_lost`: memory errors alone cannot make an error of bank 0 lost;
  the test is kept as written, and `error_lost_banks` reaches the case.
- `cover_write_order_forward`: 20 of the 32 dirty lines are still present 300
  cycles after flush-all starts with the memory closed, so the forwards it
  looks for never start.

Targets and features not met:

- 425 MHz: six laid-out units fail setup at the slow corner on paths from
  an input to an output (Layout above). The re-staged lookup pipeline that is
  to remove the longest of them is planned in the microarchitecture document
  and not in the RTL.
- The streaming target (above).
- `make pnr`: `yl2_tagpipe_stage` stops in clock tree synthesis, where hold
  repair reaches its limit of buffers. `yl2_dir`, `yl2_ram_sp`,
  `yl2_data_sub` and `yl2_mem` have not finished within the memory cap, and
  `yl2_tagpipe_pay` and `yl2_data_ctl` are not laid out (`syn/README.rst`).
- The setup checks of the unit layouts do not meet at the unit boundaries. An
  output may reach its port 1,712 ps after the clock edge while the
  neighbouring unit assumes 1,006 ps at its input, so a path that crosses units
  is not timed in full by `make pnr` (Constraints in `syn/README.rst`).
  Outputs are loaded with 2 fF, which leaves out the wire between units.
- Of the units outside the banks only `yl2_pref` is laid out (it meets every
  check). The grant data buffers of
  the core ports hold two lines per bank, sized from their credit round trip,
  which gives a core port 41,306 cells in its unit synthesis
  (`syn/README.rst`). The figures of the full `make synth` (RTL of commit
  3bd4737) do not include this sizing.
- No end-to-end bound holds under load: new requests wait at T0 behind replays
  and evictions (read hits of core 0 wait up to 21,765 cycles in
  `gnt_credit_steal`). The age check holds requests that find the block idle.
- The liveness proof of the miss entries takes a release of a held entry
  within 128 cycles of its held pulse. The release bound is proved and
  asserted in cycles in which T0 offers its lookup to the input queue and the
  requester is not blocked by a snoop (`release_pick`, `release_decide`), so
  the 128 cycles also assume that the other cycles are few enough.
- Coverage: two of 824 cover points and bins are not hit by `make coverage`.
  No test builds a ReadShared that finds all eight cores as sharers
  (`read_shared_x_shared_8`) on purpose, and the random traffic of the list
  does not reach it at commit b47237a. The full point of the I/O port's grant data buffers is
  counted apart from the core ports' since those have two slots, and holding
  the I/O master's R channel low does not fill it, because the port's reorder
  slots take the grant beats without backpressure (6 of 8 beats at most in
  48 rounds).
- Parked requests are replayed on any freed entry without holding it for them,
  and a core's request to a bank without a credit holds its requests to the
  other banks.

Weaknesses:

- `gnt_credit_steal` passes on the RTL without the credit mask
  (`ms_gntd_wait`), so it does not show the credit steal, which only a formal
  cover trace reaches.
- `error_lost_banks` loses errors of one bank at a time. Losses of two banks
  in one round are not tested, because the address kept then depends on which
  loss reaches the log first.
- `clean_lost_state` places its state error while the clean's snoop waits to
  be accepted, because the L1 model answers a snoop as soon as it takes it,
  and it runs a clean by address only.
- The reference model does not report a line write that a grant shows lost in
  a word while another write covering that word is still in flight.
- The memory check after flush-all accepts a word that its history holds from
  the flush start on, even where a later grant shows that the order which
  produced the value did not happen.
- The netlist check of the miss unit testbench runs six of its nine tests, and
  leaves out `yl2_mshr_formal_sva` as well as the checkers bound inside
  `yl2_snoop`.
- The inclusion check in both directions (`+incl_check`) runs on the list
  entries that carry it, not on the error injection tests, which change the
  arrays by back door.
- The back-door single-bit flips of `single_flips` and `scrub_window` do not
  wait for a queued array write of the location, which can overwrite a flip
  and lower the corrected count (`double_flip` waits for it). A queued array
  write can wait about 27 cycles behind patrol scrub reads, and no bound is
  stated for that wait.
- The coverage report keys cover points by name, and Verilator names a point
  of a cover module by the instances it covers, so a point whose instances
  differ between configurations is counted once per name.
- The random tests inject memory errors only at idle points and avoid a
  WriteUncached over a poisoned beat, whose outcome the interface leaves open.
- The reference model accepts S or E for a ReadShared whose window overlaps
  another core's request or eviction of the line, and cannot tie a snoop to
  the request that caused it.
- The reference model places up to three writes in flight ahead of an Atomic
  when no order fits otherwise, so two writes seen in opposite orders in
  different words are not detected, and about 1 in 400 random legal histories
  of eight overlapping operations fails falsely.
- T0 keeps a grant credit from new requests while a miss entry waits for one
  (`ms_gntd_wait`), a vector computed in the same cycle, which lengthens the
  failing T0 pick path.
- The completion write bound of 25 cycles is asserted in simulation only.
- The input queue's arrival order keeps one bit per pair of slots, exact only
  while slots are taken under credit.
- The I/O port's wait for the next run's slot link cannot be reached
  (`link_in_time` checks it in every run).
- `pref_throttle` checks the throttle by the issued and dropped counts, and the
  memory read check allows every line within the prefetcher's stride reach.
- `flush_hot_set` checks completion; the per-set flush bound is asserted
  inside the banks only.
- The lookup testbench models 16 writeback entries with four-bit indices.
- In the (21,15) directory state code about 2.4% of double errors decode as
  the poison pattern, with the same outcome.
- The ASAP7 `fakeregfile_128x64.v` model does not match its LEF and Liberty,
  so the project's own model follows the Liberty pins.
- The Murphi models are cut down (two cores in the message model, one set and
  30 steps in the pipeline models), and two ran past five minutes under load
  (`doc/protocol_model.rst`).
- Mutants: 57 rows, 54 killed in the fresh-clone run, m53 proved equivalent,
  m10 and m21 waived (`dv/mutants/waivers.txt`).
