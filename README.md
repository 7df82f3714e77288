# Yatton-L2

Yatton-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by the eight
RISC-V cores of a cluster and one I/O agent. It keeps a MESI directory over the
private L1 caches (owner and eight-bit sharer vector per line, so every snoop is
filtered), has 32 miss entries per bank and one 256-bit AXI4 master per bank,
and is written in Verilog-2005 under the prefix `yl2_`.

```
 core 0..7 (request, snoop, snoop response, grant, grant acknowledge)
      |
  yl2_cport x8            I/O AXI4 slave (DECERR for now)    APB (PSLVERR for now)
      |                         |
  yl2_xbar: 9x4 request side, 4x9 response side, one credited lane per class
      |            |            |            |
   bank 0       bank 1       bank 2       bank 3          (yl2_bank)
   yl2_tagpipe, yl2_dir, yl2_repl, yl2_mshr, yl2_snoop, yl2_data, yl2_mem
      |            |            |            |
    AXI4         AXI4         AXI4         AXI4
```

The specification of the ports and the protocol is `doc/interface.rst`, the
microarchitecture `doc/architecture.rst`, the protocol models
`doc/protocol_model.rst` and the design review `doc/design_review.rst`.

## Features

- Four banks of 512 sets by 16 ways of 64-byte lines, selected by address
  bits [7:6], with the set count as a parameter (`SETS`).
- The core protocol of the specification: ReadShared, ReadUnique, Upgrade,
  EvictClean, EvictDirty, ReadUncached, WriteUncached and Atomic requests,
  SnoopInvalidate and SnoopDowngrade, snoop responses with dirty data, grants
  and grant acknowledgements, with a poison bit on every data beat.
- Inclusive directory with snoop filtering, back-invalidation of L1-held
  victims, SRRIP replacement and way masks by requester class.
- Five-stage lookup pipeline per bank with bypassed state writes, a completion
  write queue, parking with wake events and replay.
- 32 miss entries and a maintenance entry per bank, merging of up to four
  requests, AXI reads with one ID per entry, and a 16-line writeback buffer
  with read-after-write forwarding.
- SECDED on tags, directory state and data (one code per 32-bit word), with
  correction write-back and poison.
- RISC-V A-extension atomics at the L2.
- Build options `PREF_EN`, `PART_EN`, `AMO_EN` and `IOP_EN`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and with all four options left out |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or multiply driven net |
| `make test` | unit testbenches (`dv/unit/*/run.sh`) and the top-level suite (`dv/tb/run.sh`, list in `dv/tests/list.txt`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their unit tests |
| `make model` | the Murphi models with rumur (not in CI) |

The test command is `make lint test elab mutants MUTANT_JOBS=4`, which
`.ci/run` runs. It
needs Verilator 5.052, slang, Yosys with `read_slang`, Icarus Verilog and a C
compiler.

## Measured results

| figure | target | measured | make target and test |
|---|---|---|---|
| hit bandwidth, eight cores, random read hits, 20,000 cycles | 108.8 bytes per cycle (85%) | 117.5 bytes per cycle | `make test`, `perf_hit_bandwidth` |
| unloaded read hit, request accepted to first grant beat | 14 cycles | 10 cycles | `make test`, `perf_hit_latency` |
| streaming misses, 60-cycle memory, R channel busy per bank | 85% | 70.3% (entries in use 27.4 average, 32 peak) | `make test`, `perf_stream` |

## Known issues

The list below names every test that fails, every target not yet met, every
feature not yet built and every weakness found and not yet fixed.
`dv/tests/known_issues.txt` holds the failing top-level tests, which do not
fail `make test`.

Failing top-level tests (listed in `dv/tests/known_issues.txt`):

- `perf_stream`: the streaming target is missed, 70.3% R busy against 85%
  with the miss entries nearly always full. The test's prefill also left no
  victim dirty, so the half-dirty condition is not yet exercised.
- `err_data_double`: an uncorrectable data error is logged without the tag and
  bank bits of its address, because `yl2_data` knows only the set, way and
  beat.
- `random_small` seed 2: a ReadUncached is flagged by a window of the
  reference model that cannot hold the value seen between an Atomic and a
  WriteUncached looked up around it. The bank's lookup order shows the data to
  be right.
- `reset_mid_traffic` seed 1: a ReadUncached after the reset is flagged as
  outside its window. It is not yet traced, and may be the same model limit.
- `random` and `random_small` seed 3: the AXI memory model's reset check fires
  at the first clock edge, because a reset that is already low before any edge
  gives the block's synchronized reset no falling edge in simulation. The core
  port checker was corrected for this, the memory model not yet.

Not built yet:

- `yl2_iop`: the I/O port answers every transaction with DECERR.
- `yl2_pref`: no prefetcher.
- `yl2_csr`: the APB port answers every access with PSLVERR, so there are no
  registers, no maintenance by address or by set and way, no flush-all, no
  patrol scrub, no error log or counters and no interrupt (`irq` is low). The
  way masks by requester class are tied to zero (all ways allowed).
- The register header for software, `make synth`, `make pnr`, the coverage
  target and the SymbiYosys proofs.

Weaknesses found and not yet fixed:

- A line whose directory state is lost to an uncorrectable error is written
  back without poison.
- A completion write can wait in the write queue for as long as a stream of
  hits writes the state array every cycle and the queue is not full, so the
  retirement bound of the architecture is not guaranteed under such a stream.
- Error events of the tag pipeline, data array and memory port that meet in
  one cycle are held one deep per unit, so a second one can be lost, and a beat
  read again before its corrected write-back is reported twice.
- `yl2_data` holds four fill lines with no flow control towards the miss
  entries. A long run of fills waiting for victim reads in one sub-bank can
  overflow it, which an assertion reports.
- The read-valid, select and bypass flops inside the RAM wrappers are not
  reset.
- At (21,15), the directory state code, about 2.4% of double errors decode as
  the poison pattern. Both are treated as uncorrectable, so the outcome is the
  same.
- The ASAP7 platform's `fakeregfile_128x64.v` model does not match its LEF and
  Liberty, so the project's own model follows the Liberty pins.
- The Murphi models are cut down to run within five minutes: the message
  model has two cores, and the pipeline model one set and a depth of 30 steps
  (`doc/protocol_model.rst`).
- Three mutants survive their unit tests (`dv/mutants/open.txt`: m02, m06,
  m16) and two are waived as equivalent (`dv/mutants/waivers.txt`). The data
  path, fabric and top level have no rows yet, because the table was drawn
  before they were committed.
- A top-level build of the testbench takes several minutes, mostly one long
  compile of the test code, and `.ci/run` took 41 minutes on eight cores, far
  from the ten minutes it aims at.
