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
  16-line writeback buffer with read-after-write forwarding.
- SECDED on tags, directory state and data (one code per 32-bit word), with
  correction write-back, poison and patrol scrub.
- RISC-V A-extension atomics at the L2.
- I/O-coherent AXI4 slave (`yl2_iop`): INCR, WRAP and FIXED bursts, narrow and
  unaligned transfers, 8 read and 8 write transactions and 16 line requests of
  each kind in flight, same-ID responses in order, reads and writes of
  different IDs answered in any order.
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
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` whose test is a unit testbench |
| `make mutants-top` | the rows whose test is a top-level run, one whole-block build each (not in CI) |
| `make soak` | long random runs of `dv/tests/soak.txt` (not in CI) |
| `make model` | the Murphi models with rumur (not in CI) |
| `make synth` | full-design synthesis for ASAP7 and timing at 2,353 ps (not in CI, see below) |
| `make pnr` | place and route of one bank at 128 sets for ASAP7, unit by unit (`UNIT=yl2_snoop` for one), and the report of each unit (not in CI, `syn/README.rst`) |
| `make netlist-test`, `make netlist-reset` | the synthesized `yl2_snoop` netlist in the miss unit testbench, and out of reset from X in Icarus Verilog (not in CI, `syn/README.rst`) |

`.ci/run` installs the packages it needs and runs `make lint` first. It then
runs `make test-top` (the top-level half of `make test`) beside `make elab`
and beside `make test-unit` followed by `make mutants`, the last three at a
lower priority. It needs Verilator 5.052, slang, Yosys with `read_slang`,
Icarus Verilog, ccache and a C compiler. Every Verilator C++ compile goes
through ccache, whose cache is kept in `build/ccache`. A mutant row stops at
its first failing case (`FAIL_FAST=1` for the unit scripts), and a unit
testbench that passed in `make test` on the same commit is not run again as
the baseline. The top-level suite builds five configurations (the default
build and the build with all four options left out, each at 512 and at 32
sets, and the default build at 128 sets) once each, 611 to 662 CPU-seconds
per configuration in the last CI run before the 128-set build was added.
The code that runs every cycle is compiled at `-O1` and the code that runs
once at `-O0`. The tests and the L1 model are static class methods, so
Verilator compiles each of them once instead of inlining it at every call.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.8 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 11 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle read and write response, half the victims dirty, R channel busy per bank | 85% | 54.0% to 54.5%, writebacks 53% of reads | `make test`, `perf_stream` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,596 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.6 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| demand misses of 256 loads at a stride of two lines from one core | fewer with the prefetcher on | 256 off, 24 on | `make test`, `pref_stride` |
| `.ci/run` on a fresh clone, eight cores | 10 minutes | 19 minutes 28 seconds and 20 minutes 34 seconds in two runs, about 7,900 CPU-seconds (lint 105, top-level tests 3,666, unit tests 1,408, elab 420, mutants 2,352) | `.ci/run` |
| Murphi models on an idle eight-core machine | 5 minutes each | message model 53 s (1,322,305 states), pipeline model 81 s (33,586,731 states) | `make model` |
| `.ci/run` on a fresh clone, two cores | 45 minutes | 59 minutes 18 seconds (top-level tests 44 minutes, unit tests and mutants 59 minutes, elab 38 minutes, side by side) | `.ci/run` under `taskset -c 0,1` |
| worst negative slack at 2,353 ps, slow corner, buffered, no placement | 0 | -1,736 ps (37,860 failing reg2reg endpoints, see below) | `make synth` |
| cells and area of the full design, buffered | none stated | 2,521,137 cells, 844 macros, 1,365,332 square micrometres | `make synth` |

In `perf_stream` a miss lives 72 cycles from allocation to retirement (AR two
cycles after allocation, first R beat 62.6 cycles after AR, retirement 6.3
cycles after the last beat). The 16 writeback entries are the limit: each is
held about 70 cycles against a 60-cycle write response, and about 1,500
misses per bank in the 8,000-cycle window parked for a free writeback entry.

## Known issues

The list below names every test that fails, every target not yet met, every
feature not yet complete and every weakness found and not yet fixed.
`dv/tests/known_issues.txt` holds the failing top-level runs (test,
configuration and seed), which do not fail `make test`.

Failing top-level runs (listed in `dv/tests/known_issues.txt`, 1 of 88):

- `perf_stream`: the streaming target is missed after the second design
  attempt. The best figure is 54.0% to 54.5% R busy per bank with half the
  victims dirty (53.5% to 54.5% over the last runs). Misses with dirty
  victims park for a free writeback entry, and a parked miss holds its
  core's request slot, so the cores stall behind it. Separating the AXI
  write IDs from the writeback entries, or more entries, is the next step;
  neither is built.

Targets and features not yet met:

- Streaming misses: 54% against 85% (above).
- `make synth` completed once, on an earlier version of the RTL without the
  latest tag pipeline, miss entry, error log and I/O port changes, and
  without the request buffers below. Yosys took 2 hours 33 minutes at a
  4.9 GB peak. The netlist was then buffered and timed again. Timed at the
  slow corner at 2,353 ps with ideal clocks and no placement, the worst
  negative slack is -1,736 ps.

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
  address. Neither has been pipelined yet. The in2out and reg2out paths ended
  at `core_req_ready` after passing the crossbar's request arbitration. Each
  core's request channel now enters through a two-entry buffer in `yl2_top`,
  so `core_req_ready` comes from a flop, but no synthesis run has timed it
  yet. The snoop response channel's ready still depends on other cores'
  valids through the crossbar and met timing.
- `make pnr` lays out a bank at 128 sets unit by unit (`syn/README.rst`).
  Of the seven units, `yl2_repl` and `yl2_snoop` were routed with every net
  routed and no DRC violation, but both fail setup at the slow corner on
  input-to-output paths (-438 ps from `tp_rp_class_mask` to `rp_victim_way`,
  and -44.7 ps from `ms_fill_beat` to `sn_block_src`). `yl2_dir` (27,418
  cells) and `yl2_mem` (31,306 cells) were synthesized but not laid out.
  `yl2_data` (134,169 cells) and `yl2_tagpipe` (71,817 cells) are too large
  to route on these machines and must be split. Synthesis of `yl2_mshr` did
  not finish within 2 hours, stopped in Yosys `fsm_extract`.
- `make synth` takes about three hours: Yosys 2.5 hours (slang makes one
  module per instance, so each bank is mapped four times), OpenROAD buffering
  36 minutes at an 11 GB peak, OpenSTA 10 minutes at 7.5 GB.
  `SYNTH_RETIME=1` repeats only the buffering and timing on an existing run
  folder. The buffering step removes the abc buffers and runs OpenROAD's
  `repair_design -pre_placement` with a fanout limit of 16 and the library's
  slew and capacitance limits (the figures above were buffered without the
  removal). Nothing is placed, so it builds the buffer trees of high-fanout
  nets with zero wire length. It models no wire load, no distance between
  units and no gate sizing for setup, and hold is not checked at the fast
  corner.
- The mutant rows of the top level and `yl2_csr` (m37, m38, m43, m44) name
  top-level tests and run only under `make mutants-top`. In its one run, m43
  was killed, m37 and m38 survived, and the build of m44 failed because the
  disk had filled. Run again alone, m44 was killed. m38 cuts the I/O port off
  the crossbar while its test, `random_small`, sends no I/O traffic. It now
  names `io_random_small`, which kills it. m37's line is live only with
  `PREF_EN = 0`, and it also survived `random` with all four options left
  out, so it is listed as an open survivor. The `yl2_iop` rows m39 and m40
  now name the fabric unit testbench, run in `make mutants` and are killed
  there. m39's line had moved into `yl2_iop_table` and is back in
  `yl2_iop_wr`, where `s_axi_awready` is driven again. Open survivors are
  listed in `dv/mutants/open.txt` (m06, m16, m36, m37). The rows moved from the deleted
  smoke bench to the miss bench are all killed there. eqy found m06 not equivalent;
  for m16 it proved every partition it reached and timed out on one. m02 is
  killed by the lookup bench, whose miss entry model now reports a victim
  line's entry as mergeable, as the entry interface defines it.
- `.ci/run` misses both of its aims after the second attempt to shorten it:
  19 minutes 28 seconds at best on eight cores against ten, and 59 minutes 18
  seconds on two cores against 45, with about 7,900 CPU-seconds in all. The four top-level builds take
  about 2,550 CPU-seconds, the mutants about 2,350 and the unit testbenches
  about 1,400. The rest of the generated C++ is mostly RTL. The bank index is
  a parameter, so `yl2_bank` and `yl2_tagpipe` are generated once per bank,
  and the eight core ports and prefetchers are inlined into `yl2_top`.
- The coverage and formal targets do not exist.

Weaknesses found and not yet fixed:

- The completion write bound of 25 cycles and the retirement bound are hand
  counts, asserted in simulation but not proved. A fill can wait for a fill
  buffer credit, so the retirement bound excludes that wait.
- An error that finds its bank's hold register full sets only the overflow
  bit, with no address. An error still held in the bank when the log is
  cleared is logged after the clear.
- The I/O port frees its transaction table in order, so `arready` and
  `awready` can be low with fewer than eight transactions open. Two reads of
  one ID leave a one-cycle gap on R, and a read starts on R only once both
  beats of its first line are in. The read side's wait for the next run's
  slot link is never reached by any test.
- No test shows a prefetch being withdrawn for a demand request at the core
  port; the crossbar checker allows it only for prefetches.
- In `pref_throttle` the throttle is checked through the prefetch issued and
  dropped counts, because a prefetch that passes the throttle can still park
  and be issued later, and no port shows the occupancy it saw.
- The reference model stores a granted Atomic as a plain write of its result.
  It fails two Atomics that return the same old value for bytes they both
  change, places writes in flight ahead of an Atomic whose old value needs
  them, and lets writes granted inside an Atomic's window land on its result
  when its old value lacks their bytes. An I/O write that later writes
  overwrote may be accepted where a read in between showed it absent.
- At (21,15), the directory state code, about 2.4% of double errors decode as
  the poison pattern. Both are treated as uncorrectable, so the outcome is the
  same.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down to run within five minutes: the message
  model has two cores, and the pipeline model one set and a depth of 30 steps
  (`doc/protocol_model.rst`).
- Two mutants are waived as equivalent (`dv/mutants/waivers.txt`).
- At 128 sets only `random`, `random_small`, `flush_idle` and
  `flush_traffic` run (seed 1 each, all passed, 101 to 165 s each on a loaded
  machine, and 561 CPU-seconds for the build).
