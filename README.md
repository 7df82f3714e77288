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
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.7 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 11 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle read and write response, half the victims dirty, R channel busy per bank | 85% | 56.6% to 57.3% R busy per bank, writebacks 54.6% of reads | `make test`, `perf_stream` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,595 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| flush-all of a full cache under traffic on one hot set | the per-set bound of the interface specification, asserted inside each bank | 18,228 cycles (35.6 per set), the longest set 301 to 363 cycles | `make test`, `flush_hot_set` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.9 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| demand misses of 256 loads at a stride of two lines from one core | fewer with the prefetcher on | 256 off, 24 on | `make test`, `pref_stride` |
| line coverage of `rtl/` (macro models excluded) | 90% | 99.2% (3,294 of 3,322 lines), top-level list and unit testbenches | `make coverage` |
| branch coverage of `rtl/` | 90% | 98.8% (1,530 of 1,549 branch arms), top-level list and unit testbenches | `make coverage` |
| cover points of the test plan (`dv/cov`) | every point | 821 of 823 points and bins (99.8%), 52 more excluded as impossible (see Known issues) | `make coverage` |
| formal proofs | every proof complete or bounded with its depth | 24 proofs pass, all complete, in 129 s with eight at once in `.ci/run` (677 CPU-seconds), the retirement bound (`mshr_retire`) included (`doc/verification.rst`) | `make formal` |
| `.ci/run` on a fresh clone, eight cores | 30 minutes | 41 minutes 23 seconds while layouts held most of the memory (lint 52 s, coverage 1,513 s, formal 129 s, mutants 787 s with elab beside it), 12,357 CPU-seconds in all; 28 minutes 45 seconds and 10,297 CPU-seconds in the landing before | `.ci/run` |
| Murphi models on an idle eight-core machine | 5 minutes each | message model 53 s (1,322,305 states), pipeline model 81 s (33,586,731 states), not rerun since; re-staged pipeline model 910 s (38,059,197 states, 801 CPU seconds) and pipeline model 795 s under a load of about 24 | `make model` |
| worst negative slack at 2,353 ps, slow corner, buffered, no placement, RTL of commit 3bd4737 | 0 | -1,345 ps (44,476 failing reg2reg endpoints, see below) | `make synth` |
| cells and area of the full design, buffered, RTL of commit 3bd4737 | none stated | 2,397,413 cells, 844 macros, 1,367,792 square micrometres | `make synth` |

Layout of a bank at 128 sets, unit by unit (`make pnr`, 2,353 ps with 235 ps
of setup uncertainty, `syn/README.rst`). `yl2_repl` and `yl2_snoop` were laid
out on the RTL of an earlier landing, `yl2_tagpipe_svc` and `yl2_tagpipe_dec`
on RTL whose files are unchanged in this one, and `yl2_mshr_cam` and `yl2_mshr_line` on this RTL. The tag
pipeline, its input queue, the data array and the miss entries are laid out
as their sub-units:

| unit | cells | nets routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|---|---|---|
| `yl2_repl` | 960 | 1,072 of 1,072 | 0 | -438.0 | 301.4 | 185.8 | 255.8 |
| `yl2_snoop` | 11,082 | 11,428 of 11,428 | 0 | -44.7 | 20.3 | 352.8 | 20.4 |
| `yl2_tagpipe_svc` | 5,093 | 6,064 of 6,064 | 0 | -300.5 | 61.3 | 239.9 | -8.0 |
| `yl2_tagpipe_dec` (at 20% utilization) | 12,019 | 13,267 of 13,267 | 0 | -1,457.1 | 221.9 | -308.6 | 218.5 |
| `yl2_mshr_cam` | 5,785 | 6,121 of 6,121 | 0 | 62.3 | 80.6 | 401.6 | -15.1 |
| `yl2_mshr_line` | 15,336 | 15,369 of 15,369 | 0 | 48.0 | 80.7 | 359.9 | -22.5 |

Not routed (cells after the synthesis step):

- `yl2_dir` (27,418) and `yl2_mem` (31,306): layouts started, not finished.
- `yl2_data_sub` (20,639, one layout for its four instances).
- In `yl2_tagpipe_inq` (42,451 as one unit), `yl2_tagpipe_age` (8,864),
  `yl2_tagpipe_pay` (8,696) and `yl2_tagpipe_slot` (21,836).
- In `yl2_data`, `yl2_ram_sp` (1,018, the data array of a sub-bank),
  `yl2_data_ctl` (11,634) and `yl2_data_lbuf` (11,940, 64 bits of the line
  buffers). `yl2_ram_sp` and `yl2_data_lbuf` have four instances each.
- The other sub-units of `yl2_mshr` (61,505 as one unit):
  `yl2_mshr_ctl` (8,971) and `yl2_mshr_gnt` (14,203). `yl2_mshr` holds only
  the instances of its sub-units.
- `yl2_tagpipe_stage` (20,541), the logic of `yl2_tagpipe` outside its other
  sub-units. `yl2_tagpipe` holds only instances. Its 4,633 ports need a
  perimeter of 445 micrometres, so it is laid out at 25% utilization.

Layouts started on this RTL, on a machine shared with test runs, stood as
follows at this commit:

| unit | how far | what stopped it |
|---|---|---|
| `yl2_dir` (continued from global routing, same RTL) | detailed routing, 30% of the first pass with 1,319 violations after 61 minutes | out-of-memory killer at 8.9 GB; a third start was stopped to free memory for a CI run |
| `yl2_ram_sp` (continued from global routing, same RTL) | first pass of detailed routing done with 89 violations, after 99 minutes | out-of-memory killer at 10.3 GB |
| `yl2_tagpipe_slot` | detailed routing, 40% of the first pass with 1,685 violations | out-of-memory killer at 7.0 GB |
| `yl2_tagpipe_stage` | pin placement at 40% utilization; at 25%, the first pass of detailed routing done with 5,349 violations after 57 minutes | the flow's memory cap of 10 GB (the router stopped at 10.2 GB) |
| `yl2_data_sub` | detailed routing, 60% of the first pass with 3,292 violations after 76 minutes | out-of-memory killer at 8.1 GB |
| `yl2_tagpipe_slot` (second start, from global routing) | detailed routing, 10% of the first pass | stopped by hand to free memory for the smaller units |
| `yl2_mem` | global routing finished | not continued, for lack of memory |
| `yl2_mshr_line` | routed in 122 minutes | (in the table of routed units) |
| `yl2_mshr_cam` | routed in 72 minutes | (in the table of routed units) |

With the RTL at 128 sets, `random`, `random_small`, `flush_idle` and
`flush_traffic` passed once each (seed 1, `LIST=dv/tests/soak.txt`); they are
in the soak list to keep CI within its time on two cores.

Netlists of the layout flow's synthesis step are simulated by
`make netlist-test` and `make netlist-reset` (`syn/README.rst`). With the
`yl2_snoop` netlist made at 128 sets in all four banks, the top-level
testbench at 128 sets passed `random` and `flush_traffic` at seed 1, with the
reference model, the end-of-test checks and every bound checker except
`yl2_snoop_sva`, which reads signals the netlist no longer has. Its build took
662 s and at most 4.1 GB. The `yl2_snoop` netlist made at 32 sets passes the
18 runs of the miss unit testbench, and the 128-set netlist, started from X in
Icarus Verilog, leaves reset with every control output known. The same two
top-level runs also passed with the netlists of `yl2_repl` and of
`yl2_tagpipe_svc` (one per bank) added, without `yl2_repl_sva`
(`NETLIST_UNITS`, a build of 552 s and at most 4.5 GB).

The stream of `perf_stream` evicts one prefill way per pass over the sets,
so passes with only clean victims and passes with only dirty victims
alternate. In a dirty pass each of the 16 write slots is held about 62 cycles
from AW to B, which bounds the pass at 0.26 writes, and so 0.26 fills, per
cycle (52% R busy). With clean passes at the full R channel the window could
reach at most 68%. Measured, the dirty passes run at that bound (0.25 writes
per cycle, 15.6 to 15.8 slots in use, 52% to 53% R busy), and the 32
writeback lines fill up there only. The clean passes run at 62% to 65% R busy
with about 23 of the 32 miss entries in use, for a reason not yet found. The
write issue path issues an AW in any cycle with a free slot and sends one W
beat per cycle, so it is no longer a limit (Yatton-L2 microarchitecture,
Budgets).

## Known issues

The list below names every test that fails, every target not yet met, every
feature not yet complete and every weakness found and not yet fixed.
`dv/tests/known_issues.txt` holds the failing top-level runs (test,
configuration and seed), which do not fail `make test`.

Failing top-level runs (listed in `dv/tests/known_issues.txt`, 3 of 117):

- `perf_stream`: the streaming target is missed, at 56.6% to 57.3% R busy
  per bank with writebacks 54.6% of reads. The dirty victims of this stream
  come in whole passes over the sets, and 16 outstanding writes at the
  60-cycle write latency bound such a pass at 52% R busy, so the window cannot
  exceed 68% however fast the clean passes run. The clean passes reach only
  62% to 65% with miss entries to spare, and their limit is not found. The
  write issue path was rebuilt (AW in any cycle with a free slot, one W beat
  per cycle), which moved the figure by less than one point because the
  dirty passes were already at the slot bound. Retiring a miss entry when its
  completion enters the write queue was not tried again, because neither kind
  of pass uses all 32 entries. The earlier attempt at it made `io_random`
  return torn and stale data and was withdrawn with its cause not found.
- `cover_error_lost`: no error of bank 0 is lost although every R beat and B
  of 24 misses with dirty victims returns an error. By a reading of the bank,
  its memory error hold empties in every cycle in which no fatal tag or state
  error and no data error waits, so memory errors alone cannot lose an error,
  and the test does not reach the case. The test is kept as it is.
- `cover_write_order_forward`: 300 cycles after flush-all starts with the
  memory of bank 0 closed, 20 of its 32 dirty lines are still present, so the
  forwards that should hold the writeback buffer's read port never start. The
  300-cycle wait is the test's own figure, not the specification's.

The four soak runs that failed in the I/O read check (`io_random` at 128 sets
with seeds 201 and 204, `io_random_small` at 128 sets with seed 201 and at 32
sets with seed 301) pass. Seed 301 at 32 sets passes with the ordering fixes
of the previous landing. The three runs at 128 sets returned I/O reads that
lie between two writes of the line whose grants or B responses arrived in the
other order, and they pass since the model places an I/O read's line request
at one point of its window, as it places a ReadUncached.

Targets and features not yet met:

- Timing at 425 MHz is not closed, after two attempts in this
  microarchitecture (the data path fixes of the first synthesis, and a
  re-staging of the lookup that failed its tests and was not merged). The
  last `make synth` ran on the RTL of commit 3bd4737, before the miss
  entries, the input queue and the data array were split into sub-units with
  the same logic. Timed at the slow corner at 2,353 ps with ideal clocks and
  no placement, the worst negative slack is -1,345 ps (total -23,866,185 ps).
  That run set no setup uncertainty. `syn/constraint.sdc` now takes 10% of
  the period for setup, as the layout constraints do, so the next run will
  report 235 ps less slack on every path. The re-staged lookup pipeline that
  is to close this is planned under Bank pipeline in the microarchitecture
  document, and the RTL does not have it yet.

  | path group | worst slack (ps) | failing endpoints |
  |---|---|---|
  | reg2reg | -1,345 | 44,476 |
  | reg2ram | -460 | 2,176 |
  | in2out | 328 | 0 |
  | reg2out | 559 | 0 |
  | in2reg, in2ram, ram2reg, ram2ram | 169 or more | 0 |

  The worst path runs in one cycle from the T3 request header of
  `yl2_tagpipe` through the decode and the replacement choice, the miss entry
  match of `yl2_mshr` and back through the decode into `t3_cam_adopt`, about
  3,700 ps. The worst reg2ram path runs from the grant counters of
  `yl2_tagpipe` through `yl2_mshr` and the input queue pick to the read
  enable of the directory tag RAM.

  | part (Yosys cells before buffering) | cells | area (square micrometres) |
  |---|---|---|
  | one bank at 512 sets (`yl2_bank`, macros included) | 388,636 | 307,331 |
  | of it `yl2_mshr` | 61,201 | 7,530 |
  | of it `yl2_data` | 49,567 | 6,500 and the macros |
  | of it `yl2_tagpipe` with its sub-units | 20,026 | 3,040 |
  | of it `yl2_mem` | 29,354 | 3,990 |
  | the rest of the design, banks as black boxes (`yl2_top`) | 807,986 | 121,428 |
  | of it each core port (`yl2_cport`, mostly its four grant data buffers of 11,963 cells) | about 18,700 | about 2,720 |
  | whole design, buffered | 2,397,413 cells and 844 macros | 1,367,792 |

- `make synth` synthesizes one bank and the rest of the design in two Yosys
  runs side by side, buffers each alone and times the joined netlist, in
  which the bank netlist stands for all four banks (`syn/README.rst`). Banks
  1 to 3 are therefore timed with the two bank bits of bank 0 in the flush,
  scrub and maintenance line addresses. The run above took 57 minutes in
  Yosys (peak 0.95 GB), 22 minutes of buffering and 13 minutes of timing at
  about 8 GB. The first buffering and the first timing were stopped by the
  out-of-memory killer while other work shared the machine, and were run
  again with `SYNTH_RETIME=1` and `SYNTH_RETIME=sta`. In the timing report
  the units of the reg2out paths are not listed, because OpenSTA refuses the
  property query on one of their points, so those lines give the error in
  place of the units. `make synth BANK_SETS=128` takes one bank alone.
  Nothing is placed, so the buffer trees of high-fanout nets have zero wire
  length, and hold is not checked at the fast corner.
- `make pnr`: six of the bank units are routed, with every net routed and no
  DRC violation. `yl2_mshr_cam` and `yl2_mshr_line` meet setup at both
  corners and fail hold at the fast corner by up to 15.1 ps and 22.5 ps on
  paths from their registers to their outputs (for example `ent_way` to
  `ms_set_ways_t2`, and the output register `dreq_hdr_line`). The other four fail setup at the slow corner on paths from an
  input to an output (`yl2_repl` -438 ps from `tp_rp_class_mask` to
  `rp_victim_way`, `yl2_snoop` -44.7 ps from `ms_fill_beat` to
  `sn_block_src`, `yl2_tagpipe_svc` -300.5 ps from `t3_svc_kind` to
  `walk_progress_t3`, `yl2_tagpipe_dec` -1,457.1 ps from `t3_hdr` to
  `row_state_data_t3`, which also fails setup at the fast corner by
  308.6 ps). The decode is combinational, so its whole logic depth sits in
  the 706 ps that the boundary budget leaves an input-to-output path.
  `yl2_tagpipe_svc` also fails hold at the fast corner by up to 8.0 ps on
  paths from its registers to its outputs. The layouts of
  `yl2_dir` and `yl2_mem` stopped in clock tree synthesis, where the hold
  buffers on the data inputs of their macros could not all be placed, and were
  continued from placement with the port delays moved by a 300 ps clock
  tree insertion delay of the neighbouring units. The layout of `yl2_dir`
  reached detailed routing, where after 30 minutes the first iteration was 40%
  done with 1,319 violations and the router held 8.9 GB, and it was stopped
  to free memory for a CI run. That of `yl2_mem` had not finished. The first
  layout of `yl2_tagpipe_dec` stopped at pin placement (2,478 ports around a
  core of 197 micrometres perimeter) and the second, at 20% utilization, was
  routed. The layouts started on this RTL are in the table above.
  `yl2_tagpipe`, `yl2_tagpipe_inq`, `yl2_data` and `yl2_mshr` hold instances
  only, and none of their sub-units (the largest has 21,836 cells) apart from
  `yl2_tagpipe_svc` and `yl2_tagpipe_dec` has been laid out.
- Coverage: 2 of the 823 cover points and bins of `dv/cov` that are not
  excluded were not hit in the `make coverage` run of `.ci/run`: the full
  point of the W order queue of `yl2_mem` (`cover_write_order_full` passes
  with the queue at most 13 of 16 full, and `cover_write_order_forward` fails
  before its forwards start) and the full point of a core's grant data buffer.
  `cover_grant_buffers_full` passes and, by the beat count it reads from the
  core port checker, fills a buffer at cores 0 to 3, yet the FIFO's full point
  stayed unhit in that run, and the two have not been reconciled. The lost
  error point is hit by `cover_error_meet`. Bins that cannot occur are excluded by
  name in `dv/cov/exclusions.txt`, each with its reason. One excluded bin was
  hit in an earlier run, a ReadShared that finds the line shared by all eight
  cores, so the requester's own sharer bit was set. Its stated reason was
  wrong, and the exclusion was removed (52 remain). Which request hit it was
  not traced. `yl2_bank_cov` and `yl2_tagpipe_cov` take the bank number as
  a parameter, because Verilator 5.052 drops the covergroup samples of all but
  one instance of a module specialization.
- Formal: every proof of `make formal` is complete. `mshr_retire:bound`
  proves the retirement bound of the miss entries at 6 counted cycles after
  the last fill beat, and `yl2_mshr_formal_sva` and the miss entry testbench
  check the same figure (its tests reach 2). The bound now names as a wait
  the cycles in which another entry is served first, and `mshr_retire:limits`
  proves that each of the four round-robin arbiters passes a requesting entry
  at most 32 times. The proof is a safety property: an entry that never
  retires satisfies it, and two such entries are reachable in its harness.
  The release and retirement choices are now round-robin arbiters as well,
  and the fill stage's credit takes have a stated limit, but neither is in
  `mshr_retire:limits` yet. Mutant row m16 names a line of the old
  lowest-index release choice and now ends as line-gone, and its entry in
  `dv/mutants/equivalent.txt` refers to that removed line.
- Mutants: every row runs in `make mutants`. m37, m43 and m44 moved to the
  fabric testbench, whose build without the prefetcher and whose register map
  case kill them, so m38 is the one row that builds the whole block. Rows m45
  to m53 were drawn from the RTL changed since the previous draw. m48 survived
  until the lookup testbench gained a flush with no traffic. Row m54 brings
  back the fault of m27, which left the table when its line in `yl2_mshr` was
  rewritten, and the miss testbench's maintenance case kills it. The rows of
  `yl2_mshr`, `yl2_tagpipe`, `yl2_tagpipe_inq` and `yl2_data` whose lines moved
  into the new sub-units name the new files, with the same fault text. eqy proves m16
  equivalent in every partition (`dv/mutants/eqy/run.sh m16`), and a
  SymbiYosys miter proves m53 equivalent by k-induction, comparing every
  output in every cycle (`dv/mutants/eqy/run.sh m53`, 274 s). Both are listed
  in `dv/mutants/equivalent.txt` and run by hand, not in CI, and no survivor
  is open. The two waived rows m10 and m21 have miters
  (`dv/mutants/eqy/m10.miter`, `m21.miter`) that have not completed a proof.
- `.ci/run` is close to the limit on two cores. Its steps took 12,357
  CPU-seconds in the last fresh-clone run (coverage 7,594, mutants 3,627,
  formal 677, elab 360, lint 100), on eight cores shared with layouts, and
  10,297 in the landing before, so 86 to 103 minutes on two cores before any
  wait, within the 120-minute limit but not by much. It has not finished on
  two cores: a run pinned to two cores of the loaded machine (load average 15
  to 33) was stopped in its coverage step after 42 minutes. The symbol table
  of a top-level build is now compiled as one file instead of about 90, which
  saves about 69 CPU-seconds a build. Most of the remaining time is set by
  the generated code: a coverage build writes 117 MB of C++, of which the four
  bank and lookup classes are 32 MB because the bank number is a parameter,
  and every fabric and I/O port mutant row rebuilds its bench whole, because
  its fault changes the precompiled header that every file includes.

Weaknesses found and not yet fixed:

- The proofs of `make formal` have a wall-clock limit of 600 s each (900 s for
  `iop_order`). Run beside the test step on a loaded machine, `mshr_unique`
  hit its limit and `iop_order` took 582 s against 86 s alone, so `.ci/run`
  now runs them after the test step. With one crossbar task per source the
  target took 1,750 s at a load average of 23 to 28 and 125 s in `.ci/run`
  with six proofs at once. The miss entry line proof, which hit its limit
  there as a bounded run, is now an induction of about 50 CPU-seconds.

- The credit steal and dataless grant rows of the design review are fixed in
  the RTL (T0 takes no data credit a waiting miss entry needs, and T0 skips
  a lookup for an entry's grant without data held off for two cycles). The
  top-level test `gntn_starve` failed on the RTL before the fix (an Upgrade
  not granted while 3,499 grants without data went to other cores) and
  passes after it. `gnt_credit_steal` did not show the steal on the RTL
  before the fix either: the miss of core 0 was granted in every throttle
  setting, with at most 8 hit grants of core 0 after its last R beat.
  The `credit_steal` case of the miss entry testbench checks that a waiting
  entry gets a credit within 40 returned ones, but it does not show the
  steal: with its T0 model ignoring `ms_gntd_wait` it saw at most 6 credits
  returned during one wait, and 5 with the mask, because that model takes a
  credit only in the cycle it becomes free.
  The retirement proof still shows safety, not progress (see the formal
  item). Hit transactions and the maintenance entry are held to 6 counted
  cycles after their last snoop response by the miss entry testbench only.
- The bank monitor does not print the cycles in which the completion write
  queue holds T0.
- Gaps in what the random tests reach, found by reading the stimulus against
  the specification, not measured: `random` never evicts from the L2 at 512
  or 128 sets (its 128 lines spread over many sets), so victims and
  writebacks under traffic come only from `random_small`; the random tests
  never issue a prefetch, never send a full-line WriteUncached, inject no
  memory errors and use no scrub or maintenance; inclusion is checked in one direction and only at idle points (every
  8,000 cycles); no random test uses tag bits beyond about bit 17.
- The completion write bound of 25 cycles is a hand count, asserted in
  simulation but not proved. A fill can wait for a fill buffer credit before
  it reaches the miss entries, and the read ID reuse rule of the interface
  specification lists that wait beside the 6 counted cycles.
- The input queue's arrival order keeps one bit per pair of slots, which
  matches the full age matrix only while a slot is taken under credit.
- The age check (`tb_age_check`) holds only requests that find the block
  idle to the figures of Response time in the interface specification, and
  checks the 21-cycle bound of an eviction holding its credit. Requests under
  traffic and I/O transactions have no stated figure, so their ages are
  printed, not checked. In `gnt_credit_steal` read hits of core 0 waited
  21,765 cycles for their bank's request slots while other cores' misses
  were served, which no stated rule forbids.
- The address kept for the first lost error (`ERR_LOST_LO`, `ERR_LOST_HI`)
  is checked by `yl2_csr_errlog_sva` and `yl2_bank_err_sva` only. No test
  loses an error (`cover_error_lost` is a known issue), so the registers have
  not been read with an address in them.
- The I/O port's wait for the next run's slot link cannot be reached, so no
  test reaches it; the `link_in_time` assertion checks that in every run.
- In `pref_throttle` the throttle is checked through the prefetch issued and
  dropped counts, because a prefetch that passes the throttle can still park
  and be issued later, and no port shows the occupancy it saw.
- The memory read check allows, with the prefetcher on, every line within the
  stride reach of the Prefetch section, without modelling the prefetcher's
  table or `PREF_CTRL`, so it allows more lines than the prefetcher can issue.
- The reference model places up to three writes in flight ahead of an Atomic
  when no order fits otherwise, and places an Atomic ahead of a write granted
  before it only when that one write covers every byte the Atomic changed.
  A grant of S or E that shows two writes in flight in opposite orders in
  different words of the line, each order hiding the other write, is not
  detected. In a standalone check of the model on random
  legal histories, about 1 in 400 histories of eight overlapping operations
  was failed falsely.
- After a writeback answered with an error, the reference model does not
  check the line's words until a store or a whole-word write gives them a
  value again. `wb_b_error` therefore writes each such line whole before it
  reads it again, and the memory model stores garbage for a write answered
  with an error.
- The reference model sees a directory lookup only through the window from a
  request's issue to its grant, so it accepts S or E for a ReadShared whose
  window overlaps another core's request or eviction of the line, and it
  cannot tie a snoop to the request that caused it (`dv/tb/README.rst`).
- `flush_hot_set` checks that the flush completes and prints its time; the
  per-set bound counts cycles that the ports do not show and is asserted
  inside the banks.
- The lookup testbench models 16 writeback entries with four-bit indices.
- At (21,15), the directory state code, about 2.4% of double errors decode as
  the poison pattern. Both are treated as uncorrectable, so the outcome is the
  same.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down to run within five minutes: the message
  model has two cores, and the pipeline model one set and a depth of 30 steps
  (`doc/protocol_model.rst`).
- Two mutants are waived as equivalent (`dv/mutants/waivers.txt`).
