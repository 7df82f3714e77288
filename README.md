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
  each kind in flight, responses in order.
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
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their unit tests |
| `make soak` | long random runs of `dv/tests/soak.txt` (not in CI) |
| `make model` | the Murphi models with rumur (not in CI) |
| `make synth` | full-design synthesis for ASAP7 and timing at 2,353 ps (not in CI, see below) |

The test command is `make lint test elab mutants MUTANT_JOBS=4`, which
`.ci/run` runs. It needs Verilator 5.052, slang, Yosys with `read_slang`,
Icarus Verilog and a C compiler. The top-level suite builds four
configurations (the default build and the build with all four options left
out, each at 512 and at 32 sets) once each.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.9 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 10 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle memory, R channel busy per bank | 85% | 58.5% to 59.7% (entries in use 22.4 to 23.2 average, 32 peak), with no dirty victims | `make test`, `perf_stream` |
| idle flush-all of a full cache, 16,352 of 32,768 lines dirty | none stated | 12,598 cycles (2.6 lines per cycle) | `make test`, `flush_idle` |
| I/O bursts of 4 KiB hitting in the L2 | none stated | 31.9 bytes per cycle read, 31.9 write | `make test`, `io_bandwidth` |
| `.ci/run` on a fresh clone, eight cores | 10 minutes | 53 minutes, of which 7 went to a `scrub_rate` run since limited to 200,000 cycles | `.ci/run` |

## Known issues

The list below names every test that fails, every target not yet met, every
feature not yet complete and every weakness found and not yet fixed.
`dv/tests/known_issues.txt` holds the failing top-level runs (test,
configuration and seed), which do not fail `make test`.

Failing top-level runs (listed in `dv/tests/known_issues.txt`, 16 of 77):

- `flush_traffic` (seed 1 at 512 sets, seed 2 at 32 sets) and `flush_reset`
  (both seeds): flush-all under traffic loses stores or returns stale data,
  and once grants E while another core holds the line. Flush-all is correct
  when idle (`flush_idle`), but not yet under traffic.
- `io_random` (seeds 1 and 2), `io_random_small` (seeds 1 and 2) and
  `io_reset_mid_burst`: core reads return data that is not the latest write
  while the I/O port writes the same lines. Not yet traced to the port, the
  bank or the reference model.
- `csr_err_log`: a word with two flipped bits is not returned poisoned on its
  beat and the error log stays empty. Not yet traced.
- `scrub_errors` (both seeds): a line scrubbed with two flipped bits is not
  read back poisoned.
- `scrub_rate`: stops at its 200,000-cycle watchdog before the first interval
  round ends. The round waits for idle ports while its own random traffic may
  still run, so the fault may be in the test. Not yet traced.
- `part_retire` (default and options-off builds): once every tag word of a
  set is broken, a miss to the set takes no line, although the last
  in-service way must stay in use.
- `perf_stream`: the streaming target is missed (below).

The previously listed `random_small` seed 2 and `reset_mid_traffic` seed 1
pass with the reference model that places a read at one point of its line's
order. Their earlier failures were not traced further.

Targets and features not yet met:

- Streaming misses: R busy is 58.5% to 59.7% per bank against 85%, lower than
  the 70.3% measured before the fill credits, the completion write bound and
  the prefetcher went in. The test's prefill still leaves no victim dirty, so
  the half-dirty condition is not exercised, and the test does not yet check
  that writebacks are 45% to 55% of the reads.
- `make synth` has not completed. The one run was stopped after 70 minutes in
  Yosys on a machine out of memory, so there is no cell count, area or slack,
  and the timing script has never run. `make pnr` does not exist yet.
- The prefetcher has its own testbench (`dv/unit/pref`) but no top-level test
  yet: no strided-stream miss count with the prefetcher on and off, no
  throttle check under streaming misses, no random run that checks values with
  prefetching on.
- The mutant table has no rows for `yl2_data`, `yl2_xbar`, `yl2_cport`, the
  top level, `yl2_iop`, `yl2_pref` or `yl2_csr`. The tag pipeline rows now run
  against the lookup bench, which took over the cases of the deleted tag
  pipeline smoke bench. m02 survives it and is listed in
  `dv/mutants/open.txt` with m06 and m16. The line of m27 is gone from
  `yl2_mshr.v`, and the row is still in the table.
- The Murphi counterexamples are not yet directed tests at the top level, and
  the coverage, formal and `make pnr` targets do not exist.
- The message model with full-line I/O writes took 376 s under load, over its
  five-minute limit, and was not timed on an idle machine.
- `dv/unit/mshr_smoke` is kept beside `dv/unit/miss`, because its
  maintenance-entry case has not been moved into the miss bench.

Weaknesses found and not yet fixed:

- A flush walk gets a lookup only when the pipeline has a free slot, or once in
  16 cycles under full traffic, so under heavy traffic a walk can take over
  130,000 cycles per bank. It also waits on a way held by a miss entry, which
  steady allocation in that set could hold back.
- The completion write bound of 25 cycles and the retirement bound are hand
  counts, asserted in simulation but not proved. A fill can now wait for a fill
  buffer credit, so the retirement bound does not hold strictly when all four
  buffers wait on victim reads.
- Each bank holds one error event per unit for the log: a newer error of a
  unit whose hold register is full is counted, but it is not logged and may
  not set the overflow bit.
- The I/O port returns R and B in acceptance order for all IDs, so a slow read
  holds back later reads of other IDs. An all-zero write strobe still sends a
  WriteUncached with an empty mask.
- A demand request can wait behind one prefetch transfer that the crossbar has
  not yet taken, because a presented request cannot be withdrawn.
- The reference model stores a granted Atomic as a plain write of its result,
  so it accepts an order that the Atomic's returned value rules out, and it
  keeps only the last 16 writes of a line for placing a read.
- At (21,15), the directory state code, about 2.4% of double errors decode as
  the poison pattern. Both are treated as uncorrectable, so the outcome is the
  same.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down to run within five minutes: the message
  model has two cores, and the pipeline model one set and a depth of 30 steps
  (`doc/protocol_model.rst`).
- Two mutants are waived as equivalent (`dv/mutants/waivers.txt`).
- A top-level configuration takes 17 to 23 minutes to build with two compile
  jobs each, so `.ci/run` is far above its ten-minute aim, and its time on two
  cores was not measured.
