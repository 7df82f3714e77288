Yatton-L2 verification
======================

Coverage
--------

Code coverage is Verilator's line coverage of the RTL, collected while the
top-level regression list (``dv/tests/list.txt``) runs in all four
configurations. The unit testbenches take the same switch and can add their
data to the report. The test plan's cover points are covergroups and
``cover property`` statements in checker modules under ``dv/cov``, bound to
``yl2_top``, ``yl2_bank``, ``yl2_tagpipe``, ``yl2_fifo`` and ``yl2_credit``.
They observe and never check.

Running
~~~~~~~

``make coverage`` builds every configuration of the list once with
``--coverage-line --coverage-user`` and the files of ``dv/cov``, runs the
list and writes one data file per run to ``build/cov/cov``. It then calls
``dv/cov/report.py``, which merges the data files with
``verilator_coverage --write`` into ``build/cov/coverage.dat`` and prints the
report to the terminal and to ``build/cov/report.txt``. ``COVERAGE_JOBS``
sets the compile and test jobs (default ``nproc``).

.. list-table::
   :header-rows: 1

   * - command
     - effect
   * - ``COVERAGE=1 dv/tb/run.sh [folder]``
     - top-level list with coverage, data in ``folder/cov/NAME_CONFIG_SEED.dat``
       and the expected files listed in ``folder/cov/runs.txt``
   * - ``COVERAGE=1 dv/unit/NAME/run.sh [folder]``
     - unit testbench with line coverage, data in ``folder/cov``
   * - ``dv/cov/report.py [--expect LIST] FILES_OR_FOLDERS``
     - merge and report

Without ``COVERAGE`` every run script behaves as before. A coverage build is
kept apart from a normal one by the digest of its inputs, so both can share a
build folder, although the Makefile keeps them in separate ones.

Figures
~~~~~~~

A line point is one Verilator ``line`` point: a block of statements, or one
arm of an ``if`` or ``case``. A branch point is one arm of an ``if``, ``else``,
``case`` item or conditional operator (Verilator types ``line`` with the
comments ``if``, ``elsif``, ``else`` and ``case``, and type ``branch``). Continuous assignments carry no line point, so only their conditional
operators are measured, as branches. Points
are merged over instances and configurations, so a line of ``yl2_cport`` is hit
when any of the eight core ports hits it in any configuration. The target is
90% of each over ``rtl``, with the exclusions below.

The report fails, and ``make coverage`` with it, when a check cannot run: a
run listed in ``runs.txt`` left no data file, ``verilator_coverage`` fails, a
line of the merged file cannot be parsed, the exclusion file is missing or
malformed, or the data holds no RTL point or no point of ``dv/cov``. Figures
under the target are printed, marked as missed, and do not fail the target.
The report names every file under the target in lines or branches, the largest
areas of consecutive unhit source lines, every unhit line and branch point,
and every unhit cover point and covergroup bin. Tests that fail while
coverage is collected are reported by the run script and left to
``make test``.

Cost
~~~~

A coverage build of the default configuration took 631 CPU-seconds, against
554 CPU-seconds for the same build without coverage with ccache disabled, so
coverage costs about 1.14 builds. The other coverage builds took 658 (512 sets,
no option) and 751 CPU-seconds (32 sets, every option). The 60 default
entries of the list simulated in 765 CPU-seconds with coverage, against 639
CPU-seconds measured for them without coverage at an earlier commit, which
suggests about 20% more run time. Both builds were made while the machine ran
other builds, so the wall times (656 s to 1,801 s) say little. Because one
coverage build costs less than two builds, the top-level suite is best run
once per configuration with coverage on, and ``make coverage`` fails on a
failing run as ``make test`` does, so it can take the place of the top-level
half of ``make test``.

Measured
~~~~~~~~

The figures below come from one run of the list in three of the four
configurations (86 of 88 entries) and the lib, mem, miss, lookup, pref and
data unit testbenches. The two entries of the build with 32 sets and no option,
and the fabric unit testbench, were not run with coverage. The three
``csr_regs`` entries ran from a copy of the tree without ``sw/`` and failed on
the missing register header, so they add only their first cycles.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - lines of ``rtl``
     - 3,192 of 3,223, 99.0%
     - 90%
   * - branch arms of ``rtl``
     - 1,443 of 1,466, 98.4%
     - 90%
   * - cover points and bins of ``dv/cov``
     - 756 of 872, 86.7%
     - none stated
   * - file under 90%
     - ``yl2_ram_sp`` lines 76.9% (10 of 13)
     - 90%

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cov/exclusions.txt``: a file pattern, a
line or line range (``*`` for the whole file, ``function:NAME`` for the lines
of one function, found in the source at report time) and the reason. The simulation
models of the ASAP7 macros under ``rtl/macro`` are excluded, because synthesis
replaces them with the macros. The functions that compute the SECDED check
matrices are excluded, because they are called only to set localparams, so
Verilator evaluates them while elaborating and their counters never run.

Cover points
~~~~~~~~~~~~

Cover points are taken at unit ports and at the bank signals of the
microarchitecture document wherever that is enough. The tag pipeline points
read the ports of ``yl2_tagpipe_dec`` and ``yl2_tagpipe_inq`` through the
bind. Grant table rows and directory states are recomputed in the checker from
the looked-up row and the request, following the Grants table of the
interface specification, rather than read from the decision.

.. list-table::
   :header-rows: 1

   * - group
     - file
     - observed at
   * - opcode by directory state and sharer count (``tagpipe_lookup_cg``)
     - ``yl2_tagpipe_cov.sv``
     - every request lookup in T3: eleven opcodes (the core opcodes, prefetch,
       I/O read and I/O write) by seven states (miss, present without copies,
       shared by 1, 2, 3 to 7 or 8 cores, owned)
   * - grant table rows (``tagpipe_grant_row_cg``)
     - ``yl2_tagpipe_cov.sv``
     - the lookup that serves a request (grant, transaction, miss or merge).
       WriteUncached and Atomic are split into with and without sharers, I/O
       requests have their own rows, and the refused Atomic of a build without
       the ALU is a row of its own.
   * - lookup outcomes, park causes, wake events, wake events between T2 and
       T3, tag and state ECC, victim kinds
     - ``yl2_tagpipe_cov.sv``
     - decision unit ports, and the input queue's park and pick ports with the
       miss entry retirements and freed writeback entries
   * - completion write queue full, grant credits exhausted, data queue hold
     - ``yl2_tagpipe_cov.sv``
     - tag pipeline ports
   * - corner cases: inclusion victim with an Upgrade pending from a sharer,
       I/O partial write to a line Modified in an L1, a load and a store merged
       into one miss entry whose line then reads a corrected data error
     - ``yl2_bank_cov.sv``
     - request, snoop response and grant lanes of the bank, the allocation,
       merge and retirement signals and the data error signals
   * - error kinds on the tag, state and data arrays and at the memory port,
       error log kinds and lost errors, snoops by kind and target count,
       maintenance operations by form, flush, scrub, pools of the bank (miss
       entries, writeback entries, request and eviction slots) empty and full
     - ``yl2_bank_cov.sv``
     - bank ports and bank signals
   * - corner cases: a snoop crossing an L1's dirty eviction of the same line,
       flush-all under full traffic (six or more cores requesting for 64
       cycles), reset under full traffic, reset during flush-all
     - ``yl2_top_cov.sv``
     - core ports and the flush start and done signals of the banks
   * - request opcodes per core, grant forms, snoop kinds, snoop responses, I/O
       burst type by size and by length, I/O responses, register fields,
       event counter halves, APB error kinds
     - ``yl2_top_cov.sv``
     - top-level ports
   * - full, refused push and empty again of every ``yl2_fifo``, empty and
       refilled of every ``yl2_credit``
     - ``yl2_lib_cov.sv``
     - the library modules' ports, one point per instance path, with generate
       loop indices merged

The cases of the design review are observed by these points.

.. list-table::
   :header-rows: 1

   * - design review case
     - cover points
   * - two lookups of one line one to three cycles apart
     - ``review_same_line_behind_allocation``, ``review_same_line_behind_merge``
   * - T4 write and completion write in one cycle
     - ``completion_queue_full``, ``review_completion_meets_lookup_of_set``
   * - snoop overtaking a grant through the crossbar
     - ``review_snoop_waits_for_grant``, ``review_snoop_after_acknowledge``
   * - fill overwriting a victim that is not yet out
     - victim bins ``dirty``, ``shared`` and ``owned``, park bin
       ``writeback_entry``, ``review_dirty_victim_parks_for_writeback``
   * - request parked for a grant credit on a bank that only hits
     - grant credit pool points, park and wake bins
   * - uncorrectable or stuck tag or state error, service right after reset
     - ``tagpipe_ecc_cg``, ``review_first_access_after_reset``
   * - poison lost through an L1 or an Atomic
     - grant ``x_opcode_poison`` bins
   * - 33-bit tag at 128 sets
     - none, no configuration of the list has 128 sets
   * - miss rate budget
     - miss entry pool full, ``perf_stream`` figures
   * - victim array read after the L1's snoop data
     - ``review_victim_array_after_snoop_data``,
       ``review_victim_snoop_data_after_array``
   * - RRPV aging restoring an old directory word
     - ``review_completion_meets_lookup_of_set``
   * - snoop overtaking a grant of a miss entry
     - ``review_entry_grant_while_snoop_waits``
   * - stuck correctable tag bit seen again on the replay
     - ``tagpipe_ecc_cg`` cross bin ``tag_corrected`` by replayed
   * - way taken out of use leaving a class without ways
     - ``last_way_in_service``

A register field is covered by a write of a nonzero value to it (read-write,
write-only and write-one-to-clear fields) or by a read that returns it nonzero
(read-only fields and the read-back of read-write fields).

Verilator 5.052 names a covergroup bin by group, coverpoint and bin without the
instance, so the bins of all instances of a checker are merged, and it ignores
``binsof``, so every cross bin is counted, possible or not. A ``cover
property`` inside a generate loop is one point for all iterations.
