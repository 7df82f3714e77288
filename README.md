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
  flush-all, error log, interrupt status and enable, 48-bit event counters.
- Build options `PREF_EN`, `PART_EN`, `AMO_EN` and `IOP_EN`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and with all four options left out |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or multiply driven net |
| `make test` | unit testbenches (`dv/unit/*/run.sh`) and the top-level suite (`dv/tb/run.sh`, list in `dv/tests/list.txt`), side by side |
| `make coverage` | `make test` with line, branch and cover-point coverage, then the report of `dv/cov/report.py` (`doc/verification.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal` (`doc/verification.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` whose test is a unit testbench |
| `make mutants-top` | the rows whose test is a top-level run, one whole-block build each (not in CI) |
| `make soak` | long random runs of `dv/tests/soak.txt` (not in CI) |
| `make model` | the Murphi models with rumur (not in CI) |
| `make synth` | synthesis of the full design for ASAP7 and timing at 2,353 ps, or of one bank alone with `BANK_SETS=128` (not in CI, `syn/README.rst`) |
| `make pnr` | place and route of one bank at 128 sets for ASAP7, unit by unit (`UNIT=yl2_snoop` for one), and the report of each unit (not in CI, `syn/README.rst`) |
| `make netlist-test`, `make netlist-reset` | the synthesized `yl2_snoop` netlist in the miss unit testbench, and out of reset from X in Icarus Verilog (not in CI, `syn/README.rst`) |

`.ci/run` installs the packages it needs and runs `make lint` first. It then
runs `make coverage`, which is `make test` with coverage on, beside
`make elab` and `make formal` at a lower priority, and `make mutants` last.
It needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Icarus Verilog, ccache and a C compiler.
Every Verilator C++ compile goes through ccache, whose cache is kept in
`build/ccache`. A mutant row stops at its first failing case (`FAIL_FAST=1`
for the unit scripts), and a unit testbench that passed in `make coverage`
or `make test` on the same commit is not run again as the baseline. The
top-level suite builds four configurations (the default build and the build
with all four options left out, each at 512 and at 32 sets) once each. The
128-set runs are in `dv/tests/soak.txt`.
The code that runs every cycle is compiled at `-O1` and the code that runs
once at `-O0`. The tests and the L1 model are static class methods, so
Verilator compiles each of them once instead of inlining it at every call.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.7 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 11 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle read and write response, half the victims dirty, R channel busy per bank | 85% | 56.4% to 57.2% R busy per bank, writebacks 54.6% of reads | `make test`, `perf_stream` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,595 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| flush-all of a full cache under traffic on one hot set | the per-set bound of the interface specification, asserted inside each bank | 18,228 cycles (35.6 per set), the longest set 301 to 363 cycles | `make test`, `flush_hot_set` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.9 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| demand misses of 256 loads at a stride of two lines from one core | fewer with the prefetcher on | 256 off, 24 on | `make test`, `pref_stride` |
| line coverage of `rtl/` (macro models excluded) | 90% | 99.1% (3,222 of 3,252 line points), top-level list alone | `make coverage` |
| branch coverage of `rtl/` | 90% | 98.5% (1,475 of 1,498 branch arms), top-level list alone | `make coverage` |
| cover points of the test plan (`dv/cov`) | every point | 760 of 872 points and bins (87.2%), top-level list alone | `make coverage` |
| formal proofs | every proof complete or bounded with its depth | five proofs pass in 177 s on a loaded machine, four complete and one bounded at 10 cycles (`doc/verification.rst`) | `make formal` |
| `.ci/run` on a fresh clone, eight cores | 30 minutes | not yet measured on this version (19 minutes 28 seconds on the previous one, without coverage and formal) | `.ci/run` |
| Murphi models on an idle eight-core machine | 5 minutes each | message model 53 s (1,322,305 states), pipeline model 81 s (33,586,731 states), not rerun since | `make model` |
| worst negative slack at 2,353 ps, slow corner, buffered, no placement, RTL of an earlier landing | 0 | -1,736 ps (37,860 failing reg2reg endpoints, see below) | `make synth` |
| cells and area of the full design, buffered, RTL of an earlier landing | none stated | 2,521,137 cells, 844 macros, 1,365,332 square micrometres | `make synth` |

Layout of a bank at 128 sets, unit by unit (`make pnr`, RTL of the previous
landing, 2,353 ps with 235 ps of setup uncertainty, `syn/README.rst`):

| unit | cells | nets routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|---|---|---|
| `yl2_repl` | 960 | 1,072 of 1,072 | 0 | -438.0 | 301.4 | 185.8 | 255.8 |
| `yl2_snoop` | 11,082 | 11,428 of 11,428 | 0 | -44.7 | 20.3 | 352.8 | 20.4 |
| `yl2_dir` | 27,418 after synthesis | not laid out | | | | | |
| `yl2_mem` | 31,306 after synthesis | not laid out | | | | | |
| `yl2_tagpipe` | 71,817 after synthesis | too large to route here | | | | | |
| `yl2_data` | 134,169 after synthesis | too large to route here | | | | | |
| `yl2_mshr` | synthesis stopped after 2 hours in `fsm_extract` | | | | | | |

The synthesized `yl2_snoop` netlist at 32 sets passes the 18 runs of the miss
unit testbench (`make netlist-test`, in Verilator, because the testbench needs
constructs that Icarus Verilog does not compile), and started from X in Icarus
Verilog it leaves reset with every control output known (`make netlist-reset`).
At 128 sets, `random`, `random_small`, `flush_idle` and `flush_traffic` passed
once each (seed 1, `LIST=dv/tests/soak.txt`); they are in the soak list to keep
CI within its time on two cores.

In `perf_stream` a miss lives 71 to 73 cycles from allocation to retirement.
The 32 writeback lines are full for much of the run, because 7.4 to 8.0
complete lines per bank wait to be issued while 9.5 of the 16 write slots are
in use: the single write issue engine and its two-place W queue are now the
limit. About 1,000 to 1,200 misses per bank in the 8,000-cycle window park
for a writeback line.

## Known issues

The list below names every test that fails, every target not yet met, every
feature not yet complete and every weakness found and not yet fixed.
`dv/tests/known_issues.txt` holds the failing top-level runs (test,
configuration and seed), which do not fail `make test`.

Failing top-level runs (listed in `dv/tests/known_issues.txt`, 1 of 99):

- `perf_stream`: the streaming target is missed after the third design
  attempt (32 writeback lines behind 16 write slots), at 56.4% to 57.2% R busy per bank, writebacks 54.6% of reads. Retiring a
  miss entry when its completion enters the write queue was built, cut the
  lifetime from 71 to about 67 cycles and passed the unit testbenches, the
  pipeline model and its checkers, but `io_random` then returned torn and
  stale data, so it was withdrawn with its cause not found. The next steps are
  a write issue path that keeps all 16 slots busy and early retirement.

Targets and features not yet met:

- Timing at 425 MHz is not closed, and the lookup pipeline has not been
  restaged for it. `make synth` completed once, on the RTL of an earlier
  landing. Timed at the slow corner at 2,353 ps with ideal clocks and no
  placement, the worst negative slack is -1,736 ps.

  | path group | worst slack (ps) | failing endpoints |
  |---|---|---|
  | reg2reg | -1,736 | 37,860 |
  | reg2ram | -943 | 2,176 |
  | in2out | -392 | 8 |
  | reg2out | -133 | 1 |
  | in2reg, in2ram, ram2reg, ram2ram | 35 or more | 0 |

  The worst paths run in one cycle from the write queue read pointer of
  `yl2_tagpipe` through the state bypass, the replacement choice and the
  miss entry match of T2 into `t3_cam_mergeable` and the merge counters of
  `yl2_mshr`, about 4,100 ps. The worst reg2ram path runs from `yl2_mshr`
  through `yl2_snoop` and the input queue pick to the directory tag RAM
  address. A synthesis of the RTL of the previous landing was started and
  had not finished Yosys after three hours, so it has no figures.
- `make synth` used to take about three hours (Yosys 2.5 hours, because slang
  made one module per instance and each bank was mapped on its own, OpenROAD
  buffering 36 minutes at an 11 GB peak, OpenSTA 10 minutes at 7.5 GB). It now
  synthesizes one bank and the rest of the design in two Yosys runs side by
  side, buffers each alone and times the joined netlist, in which the bank
  netlist stands for all four banks (`syn/README.rst`). Banks 1 to 3 are
  therefore timed with the two bank bits of bank 0 in the flush, scrub and
  maintenance line addresses. A full run of the new flow has not finished yet,
  so the figures above are still those of the earlier flow.
  `make synth BANK_SETS=128` takes one bank alone. Nothing is placed, so the
  buffer trees of high-fanout nets have zero wire length, and hold is not
  checked at the fast corner.
- `make pnr`: two of the seven bank units are routed, with every net routed
  and no DRC violation, and both fail setup at the slow corner on paths from
  an input to an output (`yl2_repl` -438 ps from `tp_rp_class_mask` to
  `rp_victim_way`, `yl2_snoop` -44.7 ps from `ms_fill_beat` to
  `sn_block_src`). `yl2_dir` and `yl2_mem` were synthesized and not laid out
  for lack of time. `yl2_tagpipe` and `yl2_data` are too large to route on
  these machines and must be split in the RTL. Synthesis of `yl2_mshr` did
  not finish.
- Coverage: 112 of the 872 cover points and bins of `dv/cov` were not hit by
  the top-level list (the report of `make coverage` names each). Among them
  are flush-all under full traffic and reset under full traffic as the cover
  point defines full traffic (six or more cores requesting for 64 cycles),
  the three I/O read rows of the grant table (the cover point does not yet
  classify a ReadUncached of source 8 into them, so they cannot be hit),
  replays after each ECC error kind, write-response errors in the error log,
  full per-core grant buffers, three register fields and the APB errors for
  read-only and busy registers, and the opcode bins with all eight cores as
  sharers. About 40 cross bins that cannot occur are counted, because
  Verilator ignores `binsof`. The figures in the table come from a run of the
  top-level list on the merged tree before its last two testbench fixes; the
  unit testbenches with coverage were not merged into it.
- Formal: the retirement bound of the miss entries is not proved (a bounded
  run reached 9 of the 34 steps it needs) and is checked in simulation only.
  The proof that no two miss entries hold one line is bounded at 10 cycles
  from reset, for a chosen pair of entries with the tag pipeline's allocation
  rules as assumptions. Crossbar credits are proved for core 0, and the I/O
  port's request credits are covered by no proof. The I/O port's same-ID read
  order has no proof.
- Mutants: the rows of the top level and `yl2_csr` (m37, m38, m43, m44) name
  top-level tests and run only under `make mutants-top`, which was not run
  this time. m37 now names `random_small` with all four options left out,
  where the memory read check killed it. m06, m02 and m36 are killed by new
  cases of the miss, lookup and fabric testbenches. m16 is the one open
  survivor (`dv/mutants/open.txt`): eqy proved every partition it reached and
  timed out on one. No rows have been drawn yet for the RTL changed since the
  last draw (the writeback slots, the flush and scrub rules, the eviction lane
  and the I/O transaction table).
- `.ci/run` has not been timed on two cores since coverage and formal joined
  it (59 minutes 18 seconds before, against the 120-minute limit).

Weaknesses found and not yet fixed:

- The lookup unit testbench fails 24 of its 36 runs when it is built with
  `--coverage-line` and passes all of them without it. The cause, most likely
  a race between the testbench and the design under the other evaluation
  order, is not found, so `make coverage` runs that testbench without
  coverage and its data is not in the report.
- The proofs of `make formal` have a wall-clock limit of 600 s each (900 s for
  `iop_order`). Run beside the test step on a loaded machine, `mshr_unique`
  hit its limit and `iop_order` took 582 s against 86 s alone, so `.ci/run`
  now runs them after the test step.

- Design review, open rows (`doc/design_review.rst`): no directed case puts a
  B response between the two beats of a read forwarded from a writeback line;
  back-to-back maintenance operations take the service lookups first, so the
  scrub rate is not kept at the minimum interval then (stated in the interface
  specification, no test); the bank monitor does not print the cycles in
  which the completion write queue holds T0.
- The completion write bound of 25 cycles and the retirement bound are hand
  counts, asserted in simulation but not proved. A fill can wait for a fill
  buffer credit, so the retirement bound excludes that wait.
- The eviction checker bounds the time from an eviction holding its bank's
  credit to the crossbar (21 cycles). No end-to-end bound from acceptance to
  grant is stated or asserted.
- An error that finds its bank's hold register full sets only the overflow
  bit, with no address.
- The I/O port's wait for the next run's slot link cannot be reached, so no
  test reaches it; the `link_in_time` assertion checks that in every run.
- In `pref_throttle` the throttle is checked through the prefetch issued and
  dropped counts, because a prefetch that passes the throttle can still park
  and be issued later, and no port shows the occupancy it saw.
- The memory read check allows, with the prefetcher on, every line within the
  stride reach of the Prefetch section, without modelling the prefetcher's
  table or `PREF_CTRL`, so it allows more lines than the prefetcher can issue.
- The reference model places up to three writes in flight ahead of an Atomic
  when no order fits otherwise. In a standalone check of the model on random
  legal histories, about 1 in 400 histories of eight overlapping operations
  was failed falsely.
- `wb_b_error` relies on the memory model storing the data of a write answered
  with SLVERR, which the specification does not require.
- `flush_hot_set` checks that the flush completes and prints its time; the
  per-set bound counts cycles that the ports do not show and is asserted
  inside the banks.
- The lookup testbench models 16 writeback entries with four-bit indices.
- At (21,15), the directory state code, about 2.4% of double errors decode as
  the poison pattern. Both are treated as uncorrectable, so the outcome is the
  same.
- In the synthesis flow, Yosys reports ten bits of `yl2_mshr` as used but
  undriven after its memory pass. They are the entry fields `ent_src`,
  `ent_opc` and `ent_gst` read for the snoop grant header (`snp_gnt_hdr_q`).
  In the netlist these bits are not driven by the entry fields, so their
  paths are missing from the timing report. Whether slang
  or Yosys is at fault is not found.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down to run within five minutes: the message
  model has two cores, and the pipeline model one set and a depth of 30 steps
  (`doc/protocol_model.rst`).
- Two mutants are waived as equivalent (`dv/mutants/waivers.txt`).
