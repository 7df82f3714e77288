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
  read-after-write forwarding from every line until its B.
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

`.ci/run` installs the packages it needs and runs `make lint` first. It then
runs `make coverage`, which is `make test` with coverage on, then `make formal`
with as many proofs at once as there are cores, and `make mutants` last, with
`make elab` beside it.
It needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Icarus Verilog, ccache and a C compiler.
Every Verilator C++ compile goes through ccache, whose cache is kept in
`build/ccache`. A mutant row stops at its first failing case (`FAIL_FAST=1`
for the unit scripts) and builds only the bench its row names. It is built
with the flags of `make coverage`, so only the files its fault changed are
compiled again, and a unit testbench or top-level entry that passed in
`make coverage` on the same commit is not run again as the baseline. The
fabric and lookup unit testbenches are compiled at `-O0`. The
top-level suite builds four configurations (the default build and the build
with all four options left out, each at 512 and at 32 sets) once each. The
128-set runs are in `dv/tests/soak.txt`.
The code that runs every cycle is compiled at `-O1` and the code that runs
once at `-O0`. The pieces of Verilator's symbol table are compiled as one
file. The tests and the L1 model are static class methods, so
Verilator compiles each of them once instead of inlining it at every call.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.3 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 11 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle read and write response, half the victims dirty, R channel busy per bank | 85% | 56.6% to 57.3% R busy per bank, writebacks 54.6% of reads | `make test`, `perf_stream` |
| streaming misses as above, clean and dirty victims alternating set to set, prefetcher at its reset setting and off | 85% | 60.6% to 60.8% and 59.2% to 59.8% R busy per bank, writebacks 49.9% of reads | `make test`, `perf_stream_mixed`, `perf_stream_mixed_nopref` |
| one core reading 4,096 lines that hit in all four banks | none stated | 21.3 bytes per cycle, limited by the grant channel, which also carries the grant of the eviction each read makes, and 32.0 with `+lines_held=4096` (no eviction) | `make test`, `perf_read_one_core` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,595 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| flush-all of a full cache under traffic on one hot set | the per-set bound of the interface specification, asserted inside each bank | 18,228 cycles (35.6 per set), the longest set 301 to 363 cycles | `make test`, `flush_hot_set` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.9 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| demand misses of 256 loads at a stride of two lines from one core | fewer with the prefetcher on | 256 off, 24 on | `make test`, `pref_stride` |
| line coverage of `rtl/` (macro models excluded) | 90% | 99.1% (3,318 of 3,347 lines), top-level list and unit testbenches | `make coverage` |
| branch coverage of `rtl/` | 90% | 98.7% (1,544 of 1,565 branch arms), top-level list and unit testbenches | `make coverage` |
| cover points of the test plan (`dv/cov`) | every point | 821 of 823 points and bins (99.8%), 52 more excluded as impossible (see Known issues) | `make coverage` |
| formal proofs | every proof complete or bounded with its depth | 24 proofs pass, all complete; `mshr_retire:live` times out at 600 s (known issue); 602 s with eight at once in `.ci/run` | `make formal` |
| `.ci/run` on a fresh clone, eight cores | 30 minutes | 32 minutes 13 seconds (lint 42 s, coverage 747 s, formal 602 s, mutants 542 s with elab beside it), 9,532 CPU-seconds in all, so about 80 minutes on two cores before any wait (not run there) | `.ci/run` |
| Murphi models on an idle eight-core machine | 5 minutes each | message model 53 s (1,322,305 states), pipeline model 81 s (33,586,731 states), not rerun since; re-staged pipeline model 910 s (38,059,197 states, 801 CPU seconds) and pipeline model 795 s under a load of about 24 | `make model` |
| worst negative slack at 2,353 ps, slow corner, buffered, no placement, RTL of commit 3bd4737 | 0 | -1,345 ps (44,476 failing reg2reg endpoints, `syn/README.rst`) | `make synth` |
| cells and area of the full design, buffered, RTL of commit 3bd4737 | none stated | 2,397,413 cells, 844 macros, 1,367,792 square micrometres | `make synth` |

## Known issues

Every failing test, missed target, unfinished feature and known weakness is
listed here, one line each with its reason. Failing top-level runs and proofs
are listed in `dv/tests/known_issues.txt` and do not fail `make test` or
`make formal`.

Failing runs and proofs:

- `perf_stream`: 56.6% to 57.3% R busy per bank against 85%. Its dirty
  victims come in whole passes over the sets, and in such a pass the 16 write
  slots at the 60-cycle write latency allow at most 52% R busy, so the window
  cannot pass 68% (Budgets in the microarchitecture document).
- `perf_stream_mixed`, `perf_stream_mixed_nopref`: 60.6% to 60.8% and 59.2% to
  59.8% R busy against 85%, with clean and dirty victims alternating set to
  set. About 23 of the 32 miss entries are in use, core lanes are held without
  a request credit in up to 29.7% of core cycles, and an entry lives 74 to 76
  cycles, so even 32 entries kept full would give at most 84% to 87%.
- `cover_error_lost`: memory errors alone cannot make an error of bank 0 lost,
  because the memory error hold empties whenever no tag, state or data error
  waits; the test is kept as written.
- `cover_write_order_forward`: 20 of the 32 dirty lines are still present 300
  cycles (the test's own figure) after flush-all starts with the memory
  closed, so the forwards it looks for never start.
- `random` at 128 sets, seed 41 (soak list): `a_scrub_set_bound` fired in
  bank 3 while a clean by set and way ran. The interface lifts the scrub bound
  while maintenance waits for its lookups, and the checker now leaves those
  cycles out; the entry has not been run since.
- `random_small` at 32 sets, seed 31 (`+reach`), in the coverage build only:
  a ReadShared returns without poison a beat that the reference model holds
  poisoned since the test's error injection 1,700 cycles earlier. Not traced,
  so a poison bit lost in the RTL is not ruled out.
- `mshr_retire:live` (`make formal`): the bounded-response proof of the miss
  entries does not finish its induction within 600 s (nor within 900 s with
  yices or abc pdr).

Targets and features not met:

- Timing at 425 MHz: the last `make synth` (RTL of commit 3bd4737) has a worst
  slack of -1,345 ps at the slow corner. The re-staged lookup pipeline that
  is to close it is planned under Bank pipeline in the microarchitecture
  document and checked with its pipeline model, and the RTL does not have it
  yet (`syn/README.rst`).
- The streaming target (the three entries above).
- `make pnr`: six bank units are routed with every net routed and no DRC
  violation, and none meets every timing check; the others have not
  finished, most for lack of memory (`syn/README.rst`).
- The units outside the banks are not laid out. The grant data buffers of
  the core ports hold two lines per bank, sized from their credit round trip,
  which takes a core port from 68,977 to 41,306 cells in its unit synthesis
  (`syn/README.rst`). No full `make synth` has been run since.
- No end-to-end bound holds under load (Response time in the interface
  specification). The age check (`tb_age_check`) holds only requests that
  find the block idle to their figures, and the 21-cycle eviction bound.
  Under load, new requests wait at T0 behind replays and evictions and array
  reads wait behind fills: in `gnt_credit_steal` read hits of core 0 waited up
  to 21,765 cycles for their bank while other cores' misses were served.
- `.ci/run` has not been timed pinned to two cores.
- Coverage: the full points of the W order queue of `yl2_mem` and of a core's
  grant data buffer were not hit. `cover_grant_buffers_full` fills a buffer by
  the beat count it reads from the core port checker, and the two have not
  been reconciled. Impossible bins are excluded by name with their reasons in
  `dv/cov/exclusions.txt`.

Weaknesses found and not yet fixed:

- A change for the streaming target was built and reviewed and is not in
  this release: parked requests woken with the freed miss or writeback entry
  held for them, prefetches chosen last at T0, and a request queue per bank
  in each core port. With it `perf_stream_mixed` reached 66.2% to 66.9% R busy
  (71% to 72% before the review's fixes), and `amo_contention` seed 1 failed
  the reference model (a ReadUnique of core 0 granted after three Atomics
  that were granted in one cycle returned the value before the last of them),
  which was not traced before the landing. The review also left two open
  findings: a prefetch chosen last keeps a request slot of its core, and a
  woken request whose core holds its grant ready low keeps its entry unused.
- `gnt_credit_steal` did not show the credit steal on the RTL before its fix;
  the steal was reached only in a formal cover trace. `gntn_starve` failed
  before its fix and passes after it.
- No test reads the address of the first lost error (`ERR_LOST_LO`,
  `ERR_LOST_HI`) after an error is lost; the registers are checked by two
  bound checkers and their reset values by `csr_regs`.
- The inclusion check in both directions (`+incl_check`) runs on the entries
  of the test list that carry it, not on the error injection tests, which
  change the arrays by back door.
- The random tests inject memory R and B errors only at idle points, and avoid
  a WriteUncached over a poisoned beat, whose outcome the interface does not
  give.
- The reference model sees a lookup only through the window from a request's
  issue to its grant, so it accepts S or E for a ReadShared whose window
  overlaps another core's request or eviction of the line, and it cannot tie a
  snoop to the request that caused it.
- The reference model places up to three writes in flight ahead of an Atomic
  when no order fits otherwise. A grant showing two writes in flight in
  opposite orders in different words is not detected, and about 1 in 400
  random legal histories of eight overlapping operations is failed falsely.
- T0 keeps a grant credit from new requests while a miss entry waits for one
  of that destination (`ms_gntd_wait`), and that vector is computed in the
  same cycle from the entries' state, so it lengthens the T0 pick path that
  already fails timing; the re-staged pipeline plan does not include it yet.
- The completion write bound of 25 cycles is asserted in simulation and not
  proved.
- The input queue's arrival order keeps one bit per pair of slots, exact only
  while slots are taken under credit.
- The I/O port's wait for the next run's slot link cannot be reached; the
  `link_in_time` assertion checks it in every run.
- `pref_throttle` checks the throttle through the issued and dropped counts,
  and the memory read check allows every line in the prefetcher's stride
  reach without modelling its table.
- `flush_hot_set` checks completion; the per-set flush bound is asserted
  inside the banks only.
- The lookup testbench models 16 writeback entries with four-bit indices.
- In the (21,15) directory state code about 2.4% of double errors decode as
  the poison pattern, with the same outcome.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down (two cores in the message model, one set and
  30 steps in the pipeline models), and under load the two pipeline models
  ran past five minutes (`doc/protocol_model.rst`).
- Mutants: 57 rows in `make mutants` of the fresh-clone run, 53 killed, m53 proved
  equivalent, m10 and m21 waived (`dv/mutants/waivers.txt`).
- Mutant m58 survives and is listed in `dv/mutants/open.txt`: no test loses
  an error of bank 1, 2 or 3, so the bank field of `ERR_LOST_HI` is never
  checked with a lost error in it.
