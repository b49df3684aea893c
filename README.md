# Mealworm-FTL

Mealworm-FTL is a page-mapped flash translation layer in SystemVerilog for a 32-die, 4 TiB NAND
array. It runs on one 64 MHz clock, keeps its map in DRAM behind a 64 KiB map cache, and drives
one die-operation port per channel. Host data never passes through the block: the channel
controllers move every 4 KiB unit between DRAM and flash at the addresses that the block puts
into each die operation.

```
             AXI4-Lite                 m_axi (128-bit)                         m_axi_par (256-bit)
                 |                          |                                         |
             +-------+              +---------------+                                 |
  irq_o <----|mw_csr |--cfg-------->|  mw_axi_mux   |<------------+                   |
             +-------+              +---------------+             |                   |
                 | doorbells          ^      ^      ^             |                   |
                 v                    |      |      |             |                   |
             +-------+  lookups  +-------+   |   +-------+   +--------+          +--------+
  SQ/CQ <--->|mw_cmd |---------->|mw_mapc|<--+---|mw_upd |<--|mw_jrnl | journal, | mw_par | parity,
  (DRAM)     +-------+           +-------+       +-------+   +--------+ ckpt,    +--------+ rebuild
              |   |   \ TRIM        ^   ^          ^  |  \ records ^     log, pf      ^   |
        reads |   |    +------------+---+----------+  |   +-------+                  |   | member
              |   | write units         | bitmap,    | counts       metadata units    |   | reads
              |   v                     | map check  v                                |   |
              | +---------+  open/close   +--------+ victims +-------+    masks  +---------+
              | |mw_alloc |-------------->| mw_blk |-------->| mw_gc |---------->| mw_wear |
              | +---------+  <--GC units--+--------+         +-------+  bad blk  +---------+
              |   | programs, slot reads    pacing, relocations |  GC reads, erases
              v   v                                             v
            +--------------------------------------------------------+
            |                         mw_die                         |====> 8 die-operation ports
            +--------------------------------------------------------+      (request, unit,
                                                                             response, read-unit)
```

## Features

| feature | state |
|---|---|
| 64-entry submission and completion rings in DRAM, 32-byte descriptors, doorbells | built |
| WRITE, READ, TRIM, FLUSH with every status code of the specification | built |
| 64-tag table, WRITE/TRIM overlap hazard checked against the dispatched WRITEs and TRIMs, eight range table entries a cycle | built |
| Map cache: 512 sets x 4 ways, 16 MSHRs, merging, hit under miss, write-back buffer, CAS and bit operations | built |
| Map-update pipeline with per-unit journal records, valid counts, valid bitmaps and a journal-space credit per record | built |
| Superblock table in four banks, bucket lists, free lists, four-entries-a-cycle scan port | built |
| Seven stream contexts, striping channel first, multi-plane programs, 16-byte OOB, PAD_TIMEOUT, close after the last update | built |
| Row parity in eight accumulators on the 256-bit master | built |
| Reconstruction of an uncorrectable unit from the rest of its row, or from the row's accumulator while the row is open | built |
| GC: greedy and cost-benefit victims, RETIRING first, relocation by CAS, LOST commits, erase gate, erase-failure retirement, pacing with a limit proportional to the victim's capacity | built |
| GC space rules: a minimum gain per policy victim (greedy falls back past a short bucket head), room for the copies above the last free superblock, no GC-stream padding while copies are on their way, NO_SPACE when GC has no victim or is stalled, the last free superblock for GC to finish its victims, SET_ASIDE for victims that cannot reach zero, at most four OPEN superblocks per partition | built; the free-space-wait target is missed (known issues) |
| Space bound: ENABLE refused when GC_START is below 2 or OP_PCT cannot hold four open superblocks, GC_START free superblocks and the minimum gain, later losses in PART_SPACE and the SPACE_LOW interrupt | built |
| Static wear leveling through GC's victim selection when the erase-count spread from the coldest CLOSED superblock passes WL_THRESHOLD, nominations alternating with policy victims and paced outside the debt | built |
| Program-failure retirement: failed blocks marked in the bad-block table, SB_BAD records, superblock RETIRING, the failed program's units rewritten, programs queued for the failed block cancelled and placed again, the metadata stream going on in its superblock without the failed block | built |
| DRAM journal ring, durable pointer over out-of-order journal units, format | built |
| One metadata erase engine for the format, the metadata log and the mount, with four superblocks in flight and failed members marked bad | built |
| Round-robin checkpoint of every metadata item, superblock table copies exact at their labels, and the metadata range as a circular log that goes short before a round could not fit | built; the log counts the superblock that the stream has entered as erased until its first unit returns or the stream enters the next one (known issues) |
| Power-fail flush of the journal ring through one power-fail program, two erased metadata superblocks kept in reserve whenever the journal takes records in every metadata range that FORMAT accepts, no erase after the warning | built; no reserve once failures beyond the FORMAT rule leave four or fewer usable metadata superblocks |
| FORMAT refused when the metadata range cannot hold a checkpoint round beside the power-fail reserve and the restart room | built |
| Per-die read and program/erase queues, read payloads in one SRAM per channel, program and erase payloads in one SRAM for all channels, read merging, read retry, READ-first channel arbitration, GC reads behind host reads with a bounded hold-off | built |
| Bad-block table and member masks | built |
| Registers, interrupts, superblock information window, factory bad-block load window | built |
| m_axi outputs driven from registers (a two-entry slice on every channel, two cycles more per DRAM round trip) | built |
| Statistics counters with clear-on-read and saturating totals, limit interrupt | built |
| Mount: OOB scan of the metadata range into a recovery directory in DRAM, newest intact copy of every item, item loads, erase of unused metadata superblocks, journal restart in a new 16-bit mount epoch, for the whole 2^30-unit map and any journal the metadata range holds | built; FORMAT refuses a metadata range of 2^23 units or more |
| Mount replay: journal walk by first sequence through the directory, per-item label filter of the map, bitmap, count and superblock effects, SEQ_APPEND write pointers, close of open superblocks and GC collection of their unfinished rows, and of RETIRING superblocks left by an earlier mount, before READY | built; power-cut tests that fail are listed (known issues) |

The specification is [doc/interface.rst](doc/interface.rst). The plan review and the project's
tests for each finding are in [doc/design_review.rst](doc/design_review.rst), and the protocol
models in [doc/protocol_models.rst](doc/protocol_models.rst). Firmware includes
[sw/mw_regs.h](sw/mw_regs.h).

## Building and testing

You need Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, eqy, GNU make, g++ and
Python 3. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and a Verible format check of the RTL (waivers with reasons in `rtl/lint/verilator.vlt` and inline) |
| `make test` | every unit testbench in `dv/unit/` and the top-level tests of `dv/tests/top_tests.txt` that are not listed as known failing, fixed seeds, random initial state, assertions on |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | the planted one-line faults of `dv/mutants/table.tsv` for the units listed in `dv/mutants/ci_units.txt` |
| `make ci` | lint, elab, the top-level tests, the unit tests and each unit's mutants after its test, on one job server, with the wall and CPU time of each stage |
| `make test-unit`, `make test-top` | the unit tests or the top-level tests of `make test` alone |
| `make regress` | the top-level tests that CI leaves out (outside CI), with a summary in `build/regress/summary.txt` |
| `make unit U=<unit>` | one unit testbench |
| `make measure` | the top-level tests that measure targets, including runs of `dv/tests/regress.txt` (outside CI) |
| `make model` | the Murphi protocol models, about 5 minutes (outside CI, needs `apt-get install rumur`) |
| `make synth [UNIT=<module>]` | OpenROAD flow synthesis of mw_top or one module, each module mapped on its own, timed at the slow corner (outside CI, needs `$FLOW_HOME` and `$PDK_ROOT`) |
| `make pnr [UNIT=<module> [PARAMS="Name=value ..."]]` | the layouts of `syn/layouts.txt`, or one module's, each timed at the slow and fast corners after routing and followed by the two gate-level checks on its routed netlist (outside CI, Layouts) |
| `make gate_reset UNIT=<module> [NETLIST=<file>]` | the reset check from X in Icarus on the netlist of `make synth UNIT=<module>` (outside CI, needs Icarus Verilog 13) |
| `make gate_top [UNIT="<module> ..."] [NETLIST=<file>]` | the smoke test of the top testbench on the netlist of mw_top, or on the RTL top with the named units' netlists (outside CI) |

Every test starts the RTL from random initial state: the unit and top-level testbenches are
built with `--x-assign unique --x-initial unique` and run with `+verilator+rand+reset+2` on the
test's own seed. The two-port RAM model returns unknown data on a read of the word written in
the same cycle, as the SG13G2 two-port macros do not define that case.

### CI stages

`make ci` runs every CI job under one `make -j` of `JOBS` slots (`nproc` unless you set
`JOBS`): lint, elab, the top-level build and tests, the unit testbenches and the mutants. The
C++ compiles inside a testbench build and the partitions of an eqy proof take their slots from
the same job server, so the jobs share the cores at normal priority without oversubscribing
them. The mutants of a unit start as soon as its own test has ended. When a unit test fails,
CI fails on it and reports the unit's mutants as `NOT RUN`.

Jobs start longest first, by the CPU times in `dv/tests/top_times.txt`,
`dv/tests/unit_times.txt` and `dv/mutants/times.txt`, and a job without a time starts ahead of
the rest. Each job adds its stage, start, end, CPU time and exit status to
`build/ci_jobs.txt`. At the end `make ci` prints the summaries of the top-level tests, the unit
tests and the mutants, followed by the wall time (first start to last end) and the summed CPU
time of each stage, which it also writes to `build/ci_times.txt`. For a shorter run of your own
you can name the units and top-level tests, as in `make ci UNITS="upd wear"
TOP_TESTS=cmd_status`, and the unit and mutant summaries will then fail on the missing results.

Unit testbenches are built at `-O0`, except cmd, gc, mapc and par (`UNITS_O1` in the Makefile),
whose tests run long enough to repay `-O1`. Built and run side by side on a loaded machine, cmd,
gc and par took 20 to 52% less CPU time at `-O1` than at `-O0`, mapc 4% more, and jrnl and
jrnl_mount 41% and 98% more. A mutant is built like its unit. Every testbench build compiles the
Verilator runtime at `-O1`, and after the first build ccache serves it from `build/ccache`
(`.ci/run` installs ccache), together with the files of a mutant's testbench that its planted
line leaves unchanged. Building takes about 90% of the unit tests' CPU time in `make ci`.
Verilator inlines every task and function at each of its calls and unrolls constant loops of up
to 64 passes, so tb_jrnl_mount mounts every case from one task (`run_case`), and the unit
testbenches write long fixed loops as single loops. tb_jrnl_mount verilates to 7 MB of C++,
tb_jrnl to 4.9 MB and tb_alloc to 4.2 MB. Every unit testbench stops at its first failed check,
so a killed mutant costs its build and the cases up to the kill.

The top-level testbench is compiled at `-O1` in Verilator's default file split, except its slow
files, which hold the code that runs once at start-up and are compiled at `-O0`. Compiled side
by side with `make -j1`, the default split took 264 s of CPU time against 342 s for files of
4,000 statements, and the runs took the same time within 5%. The slow files at `-O0` save about
9 s. Built with the design's code at `-O2` and the rest at `-O1`, cmd_status, ecc and overlap
took 7 to 11% more CPU time, cmd_status took 24% more at `-Os`, and overlap took 18% more with
every module inlined (`--inline-mult 0`), each run beside its reference build on the same loaded
machine. `--no-sched-zero-delay` saved 4% on overlap, but it changed the order of events and
with it the run (536,028 cycles became 537,622), so it is not used.

A profile of overlap (perf) shows where a top-level test spends its CPU time:

| part | CPU time |
|---|---|
| die scheduler (`mw_die`), of which the 32 read queues (`mw_die_rdq`) take 12.3% | 33.7% |
| journal (`mw_jrnl`), of which the mount takes 10.6% and its two need tables 6.4% | 14.0% |
| rest of the design | 30.8% |
| sampling for the assertions | 6.6% |
| scheduler, test threads, DPI calls, reference model and the rest | 10.9% |
| testbench models and monitors | 3.9% |

Verilator evaluates every module at every clock edge, whether it has work or not, so the six
channels that a test at two channels leaves idle cost as much as the busy ones, and the mount
costs its 10.6% in overlap, which never mounts. Sampling copies about 3,750 signals that the
assertions read at each time step: both clock edges and, in the cycles in which a thread holds
the register port, the register driver's recovery step 1 ps after the falling edge. Only the
rising edge needs them. The recovery step used to run in every cycle. Run only while a thread
holds the port, it left the cycles and logs of 29 top-level tests unchanged and took 2 to 4%
off their total CPU time, less than the spread of single runs (up to 20%) beside other work on
the machine. The other top-level tests that kill register traffic ran with the change in the
check run below and passed. The channel model's functions used to be inlined into its
clocked block, whose locals Verilator clears at every edge. They are class methods now, which took 9 to 11% off overlap, cut_sweep_3
and meta_prog_fail_cut with the same cycles and logs.

The last check run (`.ci/run` on a clean clone of commit 29061db, empty HOME, nothing else
running on the 8-core machine) passed in 2,051 s of `make ci` with `JOBS=8` (16,288 s of CPU
time): 144 top-level tests passed and 7 were skipped as known failing, and the 15 unit tests,
lint, elab and every mutant row passed as listed under Mutation tests.

| stage | jobs | CPU time | wall time |
|---|---|---|---|
| unit tests | 15 | 630 s | 99 s |
| lint | 1 | 21 s | 24 s |
| elab | 1 | 28 s | 26 s |
| mutants | 51 | 1,634 s | 575 s |
| top-level build | 1 | 409 s | 309 s |
| top-level tests | 144 | 13,564 s | 1,740 s |
| `make ci` | 213 | 16,288 s | 2,051 s |

Over 2 cores the same CPU time comes to about 8,140 s (136 minutes), beyond the 120-minute limit
of CI and far beyond the 20-minute aim.

`scripts/run_top_tests.sh` starts the longest top-level tests first, by the CPU times in
`dv/tests/top_times.txt`, and the tests without a time ahead of them. You can run single tests
with `scripts/run_top_tests.sh build dv/tests/top_tests.txt <test> ...`, which runs a
known-failing test as well. The results go to `build/top/results.txt` with the wall time, the
CPU time and the cycles of each test.

### Test lists

| list | run by | contents |
|---|---|---|
| `dv/tests/top_tests.txt` | `make ci`, `make test` | every test named in the plan review or for a corner case of the requirements, every directed test of a feature, the power-cut sweeps `cut_sweep_1` to `cut_sweep_5`, and the first seed of every other power-cut family |
| `dv/tests/regress.txt` | `make regress` | the further seeds of the power-cut families and the long runs |
| `dv/tests/known_failing.txt` | | the failing tests, one line and a reason each |

Each line of a test list gives the test, its seed and its plusargs.

A test of `dv/tests/top_tests.txt` that is listed in `dv/tests/known_failing.txt` is skipped by
CI, which prints it as `SKIP`, and runs in `make regress` instead. It moves back into CI as
soon as its line leaves the known-failing list. CI fails on any failure of a test that is not
listed, and it asks you to remove a listed test from the list once it passes. `make regress`
runs `dv/tests/regress.txt` and the known-failing tests of `dv/tests/top_tests.txt`, and its
summary gives the date, the commit, the verdict, CPU time and cycles of every test, and the
known and new failures.

`make regress` starts its shortest tests first (`ORDER=shortest` of
`scripts/run_top_tests.sh`), so that a run stopped early has finished as many tests as it could.

The last `make regress` ran on a copy of commit 7373e53 (2027-01-04), whose RTL is that of
commit 6d6a7be, with one job at low priority beside synthesis and layout runs, and was stopped
after 5 h 10 min with 102 of its 259 runs finished, shortest first: 101 passed and ml2_run1_1
failed, a listed known failure. The stop cut off cut_sweep_18 and cut_sweep_8, which the log
reports as failed without a figure. The long runs were not reached.

The run before it ran on a copy of commit ada962e (2026-12-24), with two jobs at low
priority beside the development work, and was stopped after 1 h 47 min with 129 of its 247 runs
finished, shortest first: 126 passed and 3 failed. cut_meta_fail_17 and cut_meta_fail_36 failed
on the units that a metadata block retired by a failed program keeps after the log reclaimed the
rest of its superblock: one mount took the journal's start from such a unit and restarted the
journal below the labels of the copies, the other chose the oldest superblock in use by them and
erased the live log. Both are mended on this tree and run in CI. hold_early_cut_3 stopped with 16
commands in flight, the stream in metadata superblock 7 and only 8 and 0 erased ahead (not
traced on that tree). The long runs, among them epoch_row, many_mounts and the cut_full seeds,
were not reached. The run before it, on commit 4849559, finished 224 of 225 runs and passed
epoch_row (25,552,135 cycles), ckpt_table_exact_long, nospace_within_cap_long, recovery_cut_long,
wear_level_long, cut_full_2 to 5, pf_reserve_flush and pf_reserve_mount. gc_random_long ran out
of its 60,000,000 cycles and ml2_pf_task_1 out of its 2,700,000 there, neither traced. Of the
regression list, hold_early_cut_1, 2, 3 and 5, hold_cut_run_1, hold2_pair_fail_2, lostdie_log_3,
ml3_cuts_3, many_mounts_short, pf_reserve_flush and pf_reserve_mount passed on this tree, run
alone. The rest of `make regress` was not run on it.

A new test goes into `dv/tests/top_tests.txt` when it is the first of its kind, and into
`dv/tests/regress.txt` when it repeats a covered test on further seeds or runs for more than
about 300 CPU seconds. By that rule cut_repeat_2, recovery_cut_2 and recovery_cut_3, which run the
code and checks of cut_repeat_1 and recovery_cut_1 on further seeds, are in `dv/tests/regress.txt`.

### Watchdogs

The top-level testbench fails a run at the cycle given by `+TIMEOUT` (1,500,000 when it is not
given), when commands stay outstanding with no completion for the cycles given by `+STALL`
(2,000,000 when it is not given), when a register access goes unanswered for 200 cycles, and
when a format, a mount or commands in flight show no transfer on any port for 16,384 cycles
beyond the test's die times and PAD_TIMEOUT. `scripts/run_top_tests.sh` also kills a run that
takes more than 600 s of wall time plus one second per 1,000 cycles of its time-out, which
catches a loop that stops simulated time.

Each log ends with a `watchdog:` line that gives the test's longest wait for a completion and
its longest quiet spell. The limits of every test line are set from its own passing run:

| plusarg | value |
|---|---|
| `+TIMEOUT` | twice the cycles of the passing run, rounded up to the next 100,000 |
| `+STALL` | four times the longest wait for a completion in the passing run, rounded up to the next 50,000, and at least 100,000 |

A test that has not passed yet, or has not been run, keeps the limits it was written with.

The power-cut sweep (`cut_sweep_<n>`) cuts only once GC, a checkpoint program and an erase have
all been seen on the die ports within the last 15,000 cycles. GC runs only while PART_FREE is at
or below GC_START, and the sweep's nearly empty victims raise the free count by up to four
superblocks at a time. With the ring full, the host writes place 3 to 4.5 units per 1,000
cycles, so they use up a superblock in about 20,000 cycles at 96 units and about 140,000 cycles
at 448 units, and GC can stay idle for more than 100,000 cycles. Extra writes do not shorten
this. The sweep therefore waits up to 800,000 cycles after its first GC operation and stops
waiting 300,000 cycles before `+TIMEOUT`, which leaves room for the cut, the mount and the
read-back (at most 200,380 cycles in cut_sweep_1 to 13). A sweep that still fails its
precondition prints PART_FREE and GC_START of each partition.

### Layouts

`make pnr` lays out every line of `syn/layouts.txt` with the stock OpenROAD flow, from one config
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`). Each layout starts afresh from synthesis
and runs floorplan, placement, clock tree, global and detailed routing and the final stage. The
routed design is then timed with its extracted parasitics at the slow and fast corners
(`syn/signoff.tcl`), and its netlist goes through the two gate-level checks below. The verdict
(`syn/verdict.sh`) fails on a router DRC violation, an unrouted net, negative setup or hold slack
at either corner, a control output at X after reset, a failed smoke test or a missing figure.
Plain `make pnr` fails unless every layout passed, and writes the verdicts to
`build/syn/layouts.summary`. `LAYOUT_JOBS=n` runs n layouts side by side and divides the cores
among them. `make pnr UNIT=<module> [PARAMS="Name=value ..."]` lays out one module.

A unit of up to 40,000 cells in synthesis (with the module hierarchy kept) is laid out whole:
mw_wear, mw_csr, mw_upd, mw_blk, mw_par, mw_mapc, mw_jrnl_replay, mw_die_erase, mw_axi_mux and
mw_axi_slice. mw_cmd, mw_alloc, mw_gc, mw_die and mw_jrnl are larger and are laid out as their
parts. mw_die is taken as one of its eight identical channel schedulers (mw_die_chan), and the
mount's need table at 9 of its 33 slots (`mw_jrnl_mount_need Slots=9`, 23,296 cells in a flat
synthesis against 139,218 at full size in mw_top), the only layout at reduced size. A line with parameters also carries a
value that the design sets (`mw_jrnl_append FifoDepth=32`). The smoke test needs the full-size
ports of the top, so a line with parameters skips it and the verdict prints it as `SKIP`.

The own logic of the units that are laid out as parts is in no layout, and only `make synth`
times it. In the synthesis of mw_top these are:

| module | cells | also left out |
|---|---|---|
| mw_die | 10,691 | five round-robin arbiters (310 cells) and the program queue RAM (2 macros) |
| mw_gc | 5,582 | the two port arbiters (`mw_gc_share`, 255 cells) |
| mw_jrnl_mount | 4,750 | |
| mw_alloc | 2,929 | |
| mw_cmd | 879 | the context RAM (4 macros) |
| mw_jrnl | 433 | the mount's read FIFO (1,093 cells) |
| mw_top | 550 | the metadata write slice (`u_meta_slice`, 2,355 cells) and the power-fail synchronizer |

A whole run of `make pnr` takes many hours. About 30,000 cells route in an hour on 8 cores, and a
unit with SRAM macros spends much of its detailed routing on the macros' pins (mw_wear, 1,664
cells and two macros, took 32 minutes on 2 cores).

### Gate-level checks

Two checks run on a gate-level netlist with the SG13G2 cell models and the SRAM macro models of
the PDK (`FUNCTIONAL`). `make pnr` runs both on the routed netlist of its unit (`6_final.v`) and
fails when either did not run, so a missing netlist, a failed build or a run without a figure
fails the verdict (`syn/verdict.sh`).

The reset check (`syn/tb_gate_reset.sv`) runs in Icarus Verilog with `-gno-specify`. Every flop
and SRAM output starts at X, every input other than the clock and reset is held at zero, and
`rst_ni` is held low for 8 cycles with the clock running. The testbench then samples every output
at each of the next 16 falling clock edges and counts the control output bits that were X or Z in
any sample. That count is the `gate_reset` figure, and the check passes at 0. It takes the port
list from the netlist, so you can run it on any unit with `make gate_reset UNIT=<module>` after
`make synth UNIT=<module>`, or on another netlist with `NETLIST=<file>`.

Payload outputs are not counted, because the specification gives them no meaning while their
valid is low. The payload bits at X are printed as `gate_reset_data` for information. The check
sorts the outputs by name, and by type where the RTL declares an AXI bundle:

| output | class |
|---|---|
| a name ending in `_valid_o` or `_ready_o` | control |
| a name that contains `axi`, or an output of an AXI, AXI4-Lite or parity bundle type in the RTL | control in its valid and ready fields, payload in the rest |
| a name ending in `_data_o` | payload |
| a name whose prefix has an output `<prefix>_valid_o` (`mask_rsp_o`, `info_req_sb_o`, `mapc_req_o`) | payload |
| a name whose prefix is a one-bit output `<prefix>_o` (`tag_free_tag_o` of `tag_free_o`) | payload |
| an output listed in `syn/gate_payload.txt` with what qualifies it | payload |
| every other output (`cfg_o`, `idle_o`, `irq_o`, counts and status) | control |

The smoke test on a netlist (`make gate_top`) builds the top testbench with Verilator and a
netlist in place of the RTL, and runs `smoke`. Without UNIT it takes the flat netlist of mw_top
from `make synth`. With `UNIT="mw_csr mw_upd"` it puts those units' netlists from
`make synth UNIT=...` into the RTL top, and `make pnr` puts in the routed netlist of its unit.
The build uses a copy of `sg13g2_stdcell.v` in `build/syn/gate_top/` with two changes for
Verilator. It ignores specify blocks, where the timing checks drive the delayed pin copies that
the flops and latches read, so the copy reads the pins. It also updates a sequential UDP at once,
so that the next flop of a netlist takes the new value on the same clock edge, so the copy delays
the state of every flop and latch by 0.1 ns. The flat netlist of mw_top does not use the cell
models. Yosys first flattens it into the functions that the typical-corner liberty file gives its
cells (`build/syn/gate_top/mw_top/mw_top_flat.v`), with the SRAM macros kept as instances, because
Verilator counts the instances of a cell module once for every instance when it decides what to
inline. At a million cells that step alone would take about a day. The run of a netlist is much
slower than the RTL, so the wall-clock limit of the smoke run is 4 hours (`WALL_LIMIT`).

The build defines `MW_NETLIST`, which leaves out what the testbench reads inside mw_top, because a
flat netlist does not keep those nets. None of them lets a fault of the design pass, because the
first two rows can only add failures and the last two are not part of `smoke`:

| left out | effect on the run |
|---|---|
| the durable journal pointer (`u_dut.jrnl_durable`) | `tb_jrnl_durable` stays at 0. The checkpoint map check then accepts only the value before the segment's label, and the check that an emptied superblock is erased only after its record is durable fails on every such erase |
| the map-cache request monitor (`u_dut.mapc_req*`) | the model counts no map-cache requests, so a test that compares that statistic fails |
| the checkpoint pace monitor (`u_dut.u_jrnl.u_meta.u_ckpt`) | no pace report |
| the program log of meta_fail_queued and meta_fail_queued_data (`u_dut.prog*`) | both tests fail at once |

## Mutation tests

`dv/mutants/table.tsv` holds deliberate one-line test bugs, drawn with `shuf` from a seeded
stream across the units, half in control logic, each with its old and new text and the unit
test that must catch it. `make mutants` plants each one in its own copy of the sources under
`build/mutants/` (never in the product) and runs that test. A build error or a wall-clock
time-out counts as a failure of the step, never as a kill. `scripts/mutants.py draw` adds rows
and never rewrites them, and a row whose line moved to another file of its unit in a split is
planted there.

The first draw gave 30 rows (M01 to M30). M17 left the table because its line in the mask port
arbiter of mw_wear is gone. A second draw added five rows for the GC unit, the reconstruction
and the checkpoint (M31 to M35), and later draws five for the mount units (M36 to M40). M36 left
the table when its line went away in the split of the journal replay, and M33 and M39 when the
parity master sharing moved into mw_par_axi and the mount's erase engine became the shared
mw_jrnl_erase. M41 and M42 were drawn for the same units in their place. M07 left the table
when the read stage of mw_cmd was reworked for the read latency and its line went away. M43 to
M45 were written by hand for the GC space rules (the free superblock kept back in the room, the
fit check and the minimum gain), and unit_gc gained a room case over two free superblocks and a
case of a gain of exactly the minimum to kill them. Rows whose lines moved in this release's
restructures (M05, M09 to M12, M19) were planted again by hand and are still killed.

M46 to M56 cover the rest of the RTL that this release added or restructured, one row for each
area. Each was drawn alone for the area's unit, on the first seed from 20261224 up whose line
fell in the area's file and, in a file shared with other work, on a line written by the area's
change. The seeds are in the table. A draw of one row takes a control line, so all eleven are
control rows, and the table now holds 34 control and 17 data rows.

| row | area | file |
|---|---|---|
| M46 | space bound (PART_SPACE write decode) | `rtl/mw_csr_regs.sv` |
| M48 | power-fail flush into the reserve's spare superblock | `rtl/mw_jrnl_pf.sv` |
| M49 | FORMAT check of the metadata range | `rtl/mw_csr_regs.sv` |
| M50 | metadata stream's shrink | `rtl/mw_alloc_stream.sv` |
| M51 | recovery directory lookups of the replay | `rtl/mw_jrnl_replay_dir.sv` |
| M52 | journal's shared beat buffer | `rtl/mw_jrnl_wbuf.sv` |
| M53 | die scheduler's program queue RAM stage | `rtl/mw_die_chan.sv` |
| M54 | mw_cmd's overlap lanes | `rtl/mw_cmd_write.sv` |
| M55 | allocator's requeue from the program slot | `rtl/mw_alloc_requeue.sv` |
| M56 | map cache's write-back RAMs | `rtl/mw_mapc_wb.sv` |
| M57 | die scheduler's power-fail beat index, drawn when M47's line left `rtl/mw_die_peq.sv` | `rtl/mw_die_beats.sv` |

Ten of them were killed by their unit's test as it stood. M50 survived. It differs from the
product only when a metadata failure reaches the stream while a metadata unit waits at the
intake and host stream 0 sits in the superblock that its abandon register names (superblock 0
after a reset), and unit_alloc had no such case. unit_alloc now checks, at every change of
metadata superblock, that the stream leaves a superblock before its last row only when fewer
than max(MIN_MEMBERS, 2) good members are left. It also fails two metadata programs right after
the first host unit, with metadata units sent behind each failure, and that case kills M50.

The last check run (`.ci/run`, Building and testing) ran every row after its unit's own test
had passed and read 47 killed, 2 equivalent and 2 waived. eqy proves a listed row's module as
one group (`[collect *] group *`), in one Yosys run instead of one for each matched net.

| result | rows |
|---|---|
| killed by the unit's own test, in the runs made for this landing | every row not listed below |
| proved equivalent by eqy in every run (`dv/mutants/equivalent.txt`) | M04, M22 |
| waived with a reason (`dv/mutants/waived.txt`) | M20, M32 |

## Measured results

Figures come from the fixed-seed runs of the named make target on this repository. A target
that needs a unit which is not built yet, or whose test did not finish, is listed as not
measured.

| figure | target | measured | make target (test) |
|---|---|---|---|
| host read, descriptor to first READ header on a map hit, die read slot free | 10 cycles | met: idle die 8 cycles, under program traffic on the same channel 8 to 9 cycles (8 in the run with the overlap scan in the context RAM, 10 and 10 to 11 before the decode moved onto the descriptor's R beat) | `make test` (read_latency_r7) |
| update pipeline at a 90% map-cache hit rate, with the journal-space credit | 1 unit per 16 cycles | 4.36 cycles per unit (10% of answers 40 to 100 cycles late) | `make test` (unit_upd) |
| update pipeline seen at the top level | 1 unit per 16 cycles | completion spacing bounded by program time, so only an upper bound | `make measure` (update_rate) |
| map-cache hit latency | 3 cycles (plan budget) | 3 cycles | `make test` (unit_mapc) |
| map-cache miss rate with 16 MSHRs | 1 miss per 6 cycles (plan budget) | 1 miss per 6.08 cycles from an empty cache, 5.95 with dirty victims | `make test` (unit_mapc) |
| writes in one partition beside a saturating read stream in the other | complete (plan review R6) | 3,883 cycles per write under reads, 6,916 alone (3,839 and 6,955 with the overlap scan in the context RAM) | `make measure` (read_starve_r6) |
| TRIM records | one per mapped unit (plan review R3) | 16 records for 16 mapped units of a 32-unit range | `make measure` (trim_r3_records) |
| last journal page after `pwr_fail_i` with a full ring, 2 channels x 2 dies | 64,000 cycles | 21 cycles | `make test` (pf_r9_full_ring) |
| the same at 32 dies | 64,000 cycles | 15 cycles with the ring full (768 records off flash, five metadata superblocks, CKPT_RATE 0) | `make test` (pf_r9_full_ring_wide) |
| power fail in the middle of a 65,536-unit TRIM | 64,000 cycles | 940 cycles, TRIM cut after 561 records and left uncompleted | `make measure` (pf_r3_trim) |
| power fail with only the format's table copies in the metadata range | 64,000 cycles | 528 cycles | `make test` (pf_fresh_meta) |
| free-space wait at 7% OP, uniform random 4 KiB writes | 2,000 cycles | not shown at 7%. At the lowest OP_PCT that the space bound accepts, STAT_WAIT_MAX reads 65,535 cycles, the counter's limit (60 superblocks of 16 pages, 18% OP, fast die times; 28,811 on an earlier tree). The run at 7% (344 superblocks of 25 pages over two single-die channels, die times scaled by 2/32 so that the two dies program one unit per 164 cycles) was started without its write-overs and stopped in the fill at an assertion of the metadata log (known issues) | `make test` (pacing_r8_wait), `make regress` (pacing_r8_wait_long) |
| array program rate while GC copies, 32 dies, full die times | one unit per 164 cycles | one unit per 514.1 cycles with victims at 64.4% valid, die utilization 52.8% (known issues) | `make regress` (gc_copy_rate_32) |
| every flushed write restored after a cut | all | met in cut_sweep_1 to 5 (random cut cycle, geometry and traffic, with GC, a checkpoint program and an erase seen on the die ports within 15,000 cycles before the cut), cut_repeat_1 (three rounds, cuts inside the mount), the cuts placed in a metadata program, a metadata erase, the power-fail program and the mount's first program, cut_full_1 (84% of the partition live, 3,024 units read back), cut_seq_1 (SEQ_APPEND), cut_trim_1 (a TRIM in flight), ml3_cuts_1 (two cuts in a row at seeded cycles, at the smallest metadata range that FORMAT accepts), gc_cut_last_free, pf_erase_queued, recovery_cut_1, reset_mount, cut_ckpt, cut_erase, cut_mount, ckpt_cut_r2, flush_r1_delayed_journal, unfinished_row_case6, seqappend_r10_mount, meta_prog_fail_stay (a failed metadata program before the cut), cut_meta_fail_15 and 16 (a failed metadata program, then two or three cuts, some inside the mount; seeds 1 to 42 in `make regress`), mount_full_map (map segments up to 1,048,575), pf_meta_last_free (four rounds near a full metadata log, at least 3 erased metadata superblocks left ahead of the stream in traffic, the reserve and the room among them), meta_hold_cuts (three cuts in a row into mounts that hold in the last erased metadata superblock of a range that failures have left without a reserve, the last as the hold's round became whole), fmtcut_first_round and mount_no_round (cuts before the first whole checkpoint round), lostdie_log_1 and 2 (four rounds of a cut in traffic and up to three mounts in a row cut within 1,500 cycles of their first metadata program, with the die of channel 0 lost in every metadata superblock), hold2_pair_fail_1 (three cuts in a row, each early in the hold of the mount before it) and cut_meta_fail_17 and 36 (a metadata block retired by a failed program keeping units of an earlier use of its superblock): 0 wrong units read back, counts matched | `make test` (the tests named), `make regress` (further seeds, not run on this release) |
| mount time (plan review R12) | reported | 1,184,678 cycles at the small test geometry after a flushed fill of both partitions (5 metadata superblocks, CKPT_RATE 8, with the checkpoint running from the restart); 724,004 cycles with map segments 0 and 1,048,531 to 1,048,575 in use (1,017,806 and 853,849 before the mount and replay queues moved into RAMs); 82,196 to 165,151 cycles in the power-cut tests at 8 and 16 pages a block, measured before that change (cut_sweep_1, cut_repeat_1 and recovery_cut_1 read 85,408 to 110,726 cycles after it) | `make test` (mount_r12_time, mount_full_map, cut_sweep_<n>, meta_prog_fail_cut) |
| cost-benefit scan pass at 2,048 superblocks | 512 cycles (plan budget) | 524 cycles from the scan request to the victim's lookup | `make test` (unit_gc) |

Other figures:

| figure | measured | make target |
|---|---|---|
| write throughput at 32 dies, 32-unit writes | 280,449 units/s, die utilization 77.5% mean (280,494 before the free tag bitmap, 280,504 with the overlap scan in the context RAM) | `make test` (throughput_r11) |
| write throughput at 32 dies, 4 KiB writes | 88,907 units/s (88,929 before the free tag bitmap, 88,417 with the overlap scan in the context RAM) | `make test` (throughput_r11) |
| reconstruction of two uncorrectable plane pages | 8 units rebuilt with the right data, 56 member reads | `make test` (recon_read) |
| reconstruction sequencing | 60 rebuilds of closed rows (29 rebuilt, 31 media errors) and 48 rebuilds from accumulators (24 rebuilt, 24 media errors) | `make test` (unit_par) |
| wear leveling on an idle partition after a cold fill and hot overwrites, WL_THRESHOLD 1 | 0 superblock erases in the 200,171 idle cycles after the host stopped, against a bound of 16 from the Space bound section (on commit 7abe72c, before the wear spread change, 16 erases in 206,171 idle cycles against a bound of 15) | `make test` (wear_idle_stop) |
| GC of an idle partition after the writes stop | 2 victims against the bound of 25 (I0 634, MIN_GAIN 32), then no further program | `make test` (gc_idle_quiet) |
| writes within the capacity on the smallest partition that the space bound accepts (61 units on eight superblocks of 48, GC_START 2, GC_RESERVE 1 and 2, the submission ring full) | 6 rounds of a fill and 80 overwrites, 0 NO_SPACE. PART_FREE fell to 0 in 2 of the rounds, while the GC stream held two OPEN superblocks and four victims were in collection. 24 rounds at another seed, 0 NO_SPACE | `make test` (nospace_within_cap), `make regress` (nospace_within_cap_long) |
| writes on the same partition with four of its eight superblocks BAD | 228 WRITEs, 213 ended NO_SPACE, the slowest after 24,423 cycles against the test's bound of 100,000 | `make test` (nospace_below_bound) |
| erases queued at the power-fail warning | 2 of 4 erases of a victim queued, 0 erase headers offered after the warning | `make test` (pf_erase_queued) |
| programs of a failed block queued on its die | 0 programs offered to the failed block after its failure | `make test` (prog_fail_queued) |
| metadata program failure held at the die for 20,000 cycles | 1 later program of the failed block queued behind it, 0 programs offered to failed blocks after their failure, 512 units read back after the cut, 0 wrong, measured on an earlier tree (the test passes in `make test` on this one) | `make test` (meta_fail_queued) |
| held metadata program failure, then two data programs of the same die fail | 3 program failures, 0 programs offered to failed blocks after their failure, 512 units read back after the cut, 0 wrong | `make test` (meta_fail_queued_data) |
| GC race with host overwrites | 3 of 3 overwrites landed between the GC read and the GC program | `make test` (gc_host_overwrite) |
| journal replay walk, directory answers 40 to 100 cycles late | 5.66 cycles per record (7.13 before the answer queue took 64 lookups) | `make test` (unit_jrnl_replay) |
| static wear leveling, WL_THRESHOLD 2 | cold superblocks moved over 20 hot passes, 27 victims predicted by the model and equal to STAT_GC_VICTIM | `make test` (wear_level) |
| GC unit | 52 victims matched an independent prediction under both policies; in the random phase 1,980 victims, 61,802 relocations, 2,165 failed compares, 16 LOST commits | `make test` (unit_gc) |
| checkpoint and metadata log | 21 of 21 items, 150 checkpoint units, 6 log erases | `make test` (unit_jrnl) |
| journal m_axi writes outstanding with write responses 300 to 600 cycles late and checkpoint copies running | at most 16, the client limit, reached 95 times with copy bursts open | `make test` (unit_jrnl) |
| metadata log at the top level | 4 metadata superblock erases, 141 map segments (13,765 entries) checked against the journal | `make test` (ckpt_log_wrap) |
| checkpoint pace at the top level, 150 superblocks of 3 pages, a round of 156 items (mostly six-beat bitmap segments), CKPT_RATE 15, the smallest metadata range that FORMAT accepts (31 superblocks) | one item on flash per 3,578 cycles, 1.0 items per journal unit against the credit of 15. An item spends about 260 cycles in the sequencer (205 of them in the copy), which then waits 3,315 cycles an item for a free copy. Each copy waits 6,830 cycles for JRNL_DURABLE and 7,102 for its program, most of both in metadata die programs that are padded after PAD_TIMEOUT (4,096). 1,061 journal, 2,144 checkpoint and 1,107 pad units were programmed, and the log erased 152 metadata superblocks | `scripts/run_top_tests.sh` with `dv/tests/regress.txt` (ckpt_long_round, with the testbench's checkpoint monitor) |
| checkpoint pace with 4 KiB map segments, ckpt_log_wrap (CKPT_RATE 15, five metadata superblocks of two members) | one item on flash per 4,318 cycles. The copy takes 1,912 cycles an item behind its write window of two bursts and the CLEAN 214, and the sequencer waits 2,099 cycles an item for a free copy buffer. Each copy waits 5,009 cycles for JRNL_DURABLE and 5,572 for its program. 172 journal, 1,483 checkpoint and 569 pad units were programmed | `make test` (ckpt_log_wrap, with the testbench's checkpoint monitor) |
| statistics against the model | every counter the block moves equals the model's count | `make test` (unit_csr) |
| decode to first die operation inside mw_cmd, map hit | 4 cycles, and 4 cycles from the descriptor's last R beat (6 before the decode moved onto that beat) | `make test` (unit_cmd) |
| WRITE dispatch, descriptor to first unit | 7 cycles with no WRITE or TRIM in flight, 15 with 63 in flight (a full overlap pass of 8 steps) | `make test` (unit_cmd) |
| mw_die, read request to READ header, read slot free | 3 cycles | `make test` (unit_die) |
| Murphi protocol model, safe, bounded at 30 steps | 4,652,004 states, 80 s | `make model` |
| Murphi pipeline model, safe, bounded at 8 cycles | 856,615 states, 17 s | `make model` |
| Murphi unsafe variants | 15 of 15 find their counterexample | `make model` |

Synthesis runs the OpenROAD flow on IHP SG13G2 (`syn/config.mk`, `syn/constraint.sdc`) with a
clock period of 15.625 ns, every port with a maximum delay of 30% of the period and a minimum of
0, and times the netlist at the slow corner (1.08 V, 125 °C) before placement, after the
resizer's design repair on an unplaced floorplan (`syn/sta.tcl`). Every RAM wrapper above 4,096
bits maps to SG13G2 SRAM macros. The flow keeps the module hierarchy through technology mapping
(`SYNTH_HIERARCHICAL = 1`), so ABC maps each module on its own, and the timing links the whole
netlist and times every path across module boundaries. The figures below are from commit 7373e53,
whose RTL is that of commit 6d6a7be. `make synth` of mw_top on commit 0bd3e4f, where the slot
count of the mount's need table became a parameter, gave the same figures, and so did its reset
check from X (with the payload rules of commit 5b176e7).

| design | cells | macros | area | worst setup slack | worst path | make target |
|---|---|---|---|---|---|---|
| mw_top | 862,316 | 111 | 30.96 mm² | +3.354 ns, none failing | register to register, a map cache data macro through the word stage to the set stage's forward set (16 levels) | `make synth` |
| mw_jrnl | 379,514 | 12 | 5.71 mm² | +1.303 ns, none failing | `mount_axi_rsp_i` to need table A's stage 1 hits (61 levels), register to register +4.560 ns | `make synth UNIT=mw_jrnl` |
| mw_die | 126,552 | 18 | 4.35 mm² | +3.501 ns, none failing | `pwr_fail_i` to `slot_rd_o` (13 levels), register to register +8.253 ns | `make synth UNIT=mw_die` |
| mw_gc | 86,286 | 4 | 1.52 mm² | +4.609 ns, none failing | `gc_room_i` to the room register (39 levels), register to register +7.444 ns | `make synth UNIT=mw_gc` |
| mw_cmd | 54,832 | 4 | 1.22 mm² | +3.797 ns, none failing | `axi_rsp_i` to `lookup_valid_o` (13 levels), register to register +5.725 ns | `make synth UNIT=mw_cmd` |
| mw_alloc | 51,230 | 7 | 2.08 mm² | +0.054 ns, none failing | `cfg_i` to the stream's empty push flags (64 levels), register to register +4.535 ns | `make synth UNIT=mw_alloc` |
| mw_mapc | 37,769 | 9 | 3.64 mm² | +3.006 ns, none failing | state macro to `stat_o` (8 levels), register to register +3.636 ns | `make synth UNIT=mw_mapc` |
| mw_jrnl_replay | 36,581 | 12 | 1.15 mm² | +5.253 ns, none failing | `cfg_i` to the apply stage's write pointer (31 levels), register to register +8.418 ns | `make synth UNIT=mw_jrnl_replay` |
| mw_par | 31,071 | 23 | 5.74 mm² | +3.566 ns, none failing | `cfg_i` to `axi_req_o` (14 levels), register to register +5.887 ns | `make synth UNIT=mw_par` |
| mw_csr | 20,809 | 0 | 0.29 mm² | +6.144 ns, none failing | `bbt_ready_i` to `bbt_wr_valid_o` (1 level), register to register +7.626 ns | `make synth UNIT=mw_csr` |
| mw_upd | 17,258 | 0 | 0.42 mm² | +5.643 ns, none failing | `stop_i` to `req_ready_o` (5 levels), register to register +10.226 ns | `make synth UNIT=mw_upd` |
| mw_blk | 15,639 | 20 | 3.77 mm² | +3.804 ns, none failing | register to register, list macro to list macro enable (24 levels) | `make synth UNIT=mw_blk` |
| mw_axi_slice | 2,282 | 0 | 0.07 mm² | +9.583 ns, none failing | `in_req_i` to the W slice (7 levels), register to register +13.548 ns | `make synth UNIT=mw_axi_slice` |
| mw_wear | 1,664 | 2 | 1.01 mm² | +3.857 ns, none failing | `mask_req_valid_i` to `mask_req_ready_o` (14 levels), register to register +4.409 ns | `make synth UNIT=mw_wear` |
| mw_axi_mux | 1,106 | 0 | 0.02 mm² | +4.660 ns, none failing | `client_req_i` to `axi_req_o` (9 levels), register to register +13.004 ns | `make synth UNIT=mw_axi_mux` |

Mapped flat, as the flow does by default, the same RTL (commit c10f462) gives 1,302,146 cells and
33.63 mm², and fails at -26.607 ns with 16,229 failing endpoints and a total negative slack of
-167,274 ns. ABC sizes and buffers each netlist that it maps for the wire-load model that the
liberty selects by the netlist's area, and a flat mw_top takes the largest model of the library, so it holds 711,630
buffers against 233,060 when the same modules are mapped one by one. Its worst path runs from the count
of the metadata write slice (`u_meta_slice`) through the allocator's intake to the close counts
of its open list (`u_alloc.u_open.closing_q`), 26 levels. Two of its nets, of fanout 318 and 125,
keep slews of 20.0 ns and 6.0 ns and take 24.4 ns of its 42.0 ns arrival, although the design
repair before timing reports every fanout, slew and capacitance violation repaired. Why the
repair leaves those nets was not found. Earlier trees were all mapped flat, and their figures are
in the history of this file.

The largest modules of mw_top are the mount's two need tables (`mw_jrnl_mount_need`, 139,218
and 138,732 cells), which hold item counts and journal sequence bounds in flops for each of the 33 superblocks of
the largest metadata range, then mw_gc_select
(34,790), mw_jrnl_replay_close (19,555), mw_cmd_write (16,842) and the metadata log
(`mw_jrnl_log`, 16,732). The eight channel schedulers of mw_die take 14,500 cells each.

The reset check and the smoke test ran on the netlist of mw_top from `make synth` of commit 7373e53
(mapped module by module). Earlier, the gate-level checks ran on commit fdbe97e's netlists of mw_wear, mw_csr
and mw_upd from `make synth UNIT=...`, on the routed netlist of mw_wear from `make pnr` and on the
flat netlist of mw_top from `make synth` of commit fdbe97e. The checks of that mw_top
ran in a worktree of commit fdbe97e, so that the testbench matches the netlist, with this tree's
`syn/synth.sh`, `syn/tb_gate_reset.sv`, `syn/verdict.sh` and `scripts/run_top_tests.sh` and the
testbench's `MW_NETLIST` guards copied in. Copies of three netlists in `build/` with the reset of
one or two flops taken out show that the reset check fails. The wall times were taken on the shared
8-core machine beside other builds.

| netlist | control bits at X or Z | payload bits at X or Z | wall time |
|---|---|---|---|
| mw_wear, synthesized | 0 | 0 | 1 s |
| mw_wear, routed | 0 | 0 | 6 s |
| mw_csr, synthesized | 0 | 0 | 9 s |
| mw_upd, synthesized | 0 | 107 (`cnt_o` 12, `jrec_o` 95) | 7 s |
| mw_top, synthesized module by module (commit 7373e53) | 0 | 2,611 (`m_axi_req_o` 259, `m_axi_par_req_o` 304, `die_req_o` 680, `die_unit_o` 1,368) | 275 s |
| mw_top, synthesized flat (commit fdbe97e) | 0 | 2,605 (`m_axi_req_o` 253, `m_axi_par_req_o` 304, `die_req_o` 680, `die_unit_o` 1,368) | 326 s |
| mw_wear, synthesized, `sweep_q` without reset | 2 (`ready_o`, `retire_ready_o`) | 0 | 6 s |
| mw_csr, synthesized, the register port's `b_valid_q` without reset | 1 (the `b_valid` field of `s_axil_rsp_o`) | 0 | 40 s |
| mw_top, synthesized flat, the register port's `b_valid_q` and channel 0's `die_req_valid_o` flop without reset | 2 (the `b_valid` field of `s_axil_rsp_o`, `die_req_valid_o[0]`) | 2,605 | 247 s |

The reset check of mw_top took 326 s of wall time (about 3.5 minutes for the Icarus compile and 2
for the run), 299 s of CPU time and 8.5 GB of memory.

`make gate_top` on the netlist of mw_top from `make synth` of commit 7373e53 (mapped module by
module) passed smoke in 150,270 cycles. Its testbench build took 3,442 s of wall time with two
compile jobs, Verilator peaked at 19.3 GB, and the run took 518 s. Earlier, on the flat netlist
of commit fdbe97e, smoke passed in 150,385 cycles, with no RTL in the build beside the package,
the netlist and the SRAM macro models:

| step | wall time | CPU time | peak memory |
|---|---|---|---|
| Yosys flattening into cell functions | 544 s | 476 s | 9.7 GB |
| Verilator | 1,695 s | 1,565 s | 16.6 GB |
| C++ compile, two jobs | about 2,700 s | | |
| smoke run | 311 s | 310 s (about 480 cycles a second) | |
| whole `make gate_top` | 5,306 s | 6,107 s | 17.0 GB |

A copy of the flattened netlist in `build/` with bit 0 of the register port's read data inverted
fails smoke with 548 testbench errors and 2 model errors, the first at cycle 2,288 (STATUS read
after the enable), so the smoke test on the netlist can fail.

A first build with the cell models was stopped after 15 minutes of CPU time in Verilator's inline
decision, which walked its lists at about 2.4 million steps a second against 1.86 × 10¹¹ steps for
this netlist (about 21 hours).

`make gate_top UNIT="mw_csr mw_upd mw_wear"` put the three synthesized netlists into the RTL top,
and smoke passed in 150,299 cycles (1,811 s of CPU time, about 80 cycles a second, against 11 s
for the RTL). The testbench build took 4,895 s of wall time with three compile jobs.

Each layout below is one run of `make pnr UNIT=<module>` (Layouts) on this tree, with two to four
of them side by side on 2 cores each beside other work. Every run below used the module hierarchy
kept through synthesis, except where marked flat. The flow hooks changed twice during these
runs: commit 79eca7d upsized the reset buffers before the clock tree, and commit f7343f0 calls
hold repair again while hold slack stays below its margin. A run on a commit before f7343f0 was
not repeated after those changes. Commit 232220f, the last change to the flow, builds the smoke
test without the parameter values that the RTL passes to the replaced module, after the first
run of mw_axi_mux failed to build there. The runs of commit 05b45e6 were not repeated after it,
and none of their modules gets parameter values in the RTL.

| layout | commit | cells | macros | slow setup / hold | fast setup / hold | DRC | reset check | smoke | verdict |
|---|---|---|---|---|---|---|---|---|---|
| mw_wear | f7343f0 | 1,664 | 2 | +0.685 / +0.475 ns | +4.759 / +0.193 ns | 0 | 0 | passed | passed |
| mw_die_erase | f7343f0 | 74 | 0 | +3.117 / +0.534 ns | +4.989 / +0.222 ns | 0 | 0 | passed | passed |
| mw_axi_slice | f7343f0 | 2,282 | 0 | +6.832 / +0.486 ns | +9.325 / +0.198 ns | 0 | 0 | passed | passed |
| mw_axi_mux | 232220f | 1,106 | 0 | +1.245 / +0.444 ns | +4.232 / +0.188 ns | 0 | 0 | passed | passed |
| mw_cmd_cq | 05b45e6 | 1,096 | 0 | +3.174 / +0.468 ns | +5.019 / +0.193 ns | 0 | 0 | passed | passed |
| mw_cmd_flush | 05b45e6 | 4,514 | 0 | +6.931 / +0.466 ns | +9.331 / +0.192 ns | 0 | 0 | passed | passed |
| mw_alloc_stripe (no clock port) | 05b45e6 | 1,132 | 0 | +0.452 / +0.509 ns | +3.965 / +0.204 ns | 0 | 0 | passed | passed |
| mw_gc_erase | 05b45e6 | 2,385 | 0 | +6.489 / +0.481 ns | +9.219 / +0.197 ns | 0 | 0 | passed | passed |
| mw_jrnl_fmt | 05b45e6 | 3,316 | 0 | +3.226 / +0.486 ns | +5.058 / +0.201 ns | 0 | 0 | passed | passed |
| mw_jrnl_mount_cfg | 05b45e6 | 4,898 | 0 | +1.955 / +0.473 ns | +7.350 / +0.189 ns | 0 | 0 | passed | passed |

The layouts that had not passed on this tree when it was last measured:

| layout | commit | what happened |
|---|---|---|
| mw_upd | 53b68d8 | routed with +3.267 / +0.461 ns at the slow corner and +5.043 / +0.190 ns at the fast corner, reset check 0 and smoke passed, but a stopped second route overwrote its route log, so the verdict failed on the missing DRC figure. Its DRC report was empty |
| mw_par | 79eca7d | global routing did not converge (Known issues) |
| mw_csr | f7343f0 | stopped in detailed routing after its first pass, at 24,251 violations |
| mw_jrnl_replay | 05ec8e3 | still in its first pass of detailed routing (39,070 violations at 80%) when it was stopped after 3 h 40 min |
| mw_cmd_read, mw_jrnl_mount_dir | 05b45e6 | stopped in routing and at the clock tree |
| mw_alloc_intake | c10f462, flat | stopped in detailed routing, which started at 3,649 violations on a die too small for its 863 pins |

Of the 39 lines of `syn/layouts.txt`, the rest were not laid out on this tree. Before synthesis
kept the module hierarchy (commit c10f462, flat), mw_mapc_word, mw_jrnl_fmt, mw_gc_erase and
mw_jrnl_replay_dir (with `AnsDepth=64`, no longer a line) passed, and mw_cmd_cq, mw_cmd_flush and
mw_mapc_front routed with no negative slack and no DRC violation but failed the reset check on
strobe-qualified payload outputs that the rules of commit 5b176e7 now take as payload.

## Known issues

Features not built yet:

- The formal and coverage stages, and a layout of mw_top as one design (`make pnr` takes it unit by unit, Layouts).
- The journal slots of the recovery directory take up to 2^W_max × 8 bytes of scratch DRAM (16 GiB at full geometry with the 13 to 16 metadata superblocks that a format accepts there). The block has no register for the size of the scratch region, so nothing checks that it holds them.

Targets missed or not shown:

- `make pnr` does not pass. Of the 39 layouts of `syn/layouts.txt`, 10 passed on this tree (Measured results), mw_par fails in global routing, and the rest did not finish or were not run in the time of this release, among them mw_csr, mw_blk, mw_mapc, mw_jrnl_replay, mw_jrnl_meta, mw_jrnl_mount_need, mw_gc_seq, mw_alloc_slots, mw_cmd_write and mw_die_chan. mw_upd routed with every figure met, but its verdict failed on a route log overwritten by a stopped rerun. A whole run takes many hours.
- mw_par does not route. Global routing of its 4.1 mm die did not converge, and its overflow grew from 40,349 to 46,148 between the fifth and tenth extra iteration, mostly horizontal around the column of eight two-port macros at its left edge and the row of 2048 x 64 macros at its bottom, which the flow places 40 µm apart. Wider macro halos or channels were not tried.
- Seven parts have more pins than the edge of the die that 35% utilization gives them and need a die of a given side, as mw_axi_mux and mw_die_erase have: mw_alloc_intake (863 pins, which started detailed routing with 3,649 violations on a 197 µm die), mw_cmd_decode (1,380), mw_cmd_fetch (1,301), mw_gc_lost (1,350), mw_jrnl_append (2,546), mw_jrnl_mount_axi (1,546) and mw_jrnl_mount_clear (1,221). None has a die side yet, and none but mw_alloc_intake was laid out.
- A line of `syn/layouts.txt` with parameters skips the smoke test, also where the parameters are the design's own (`mw_jrnl_append FifoDepth=32`).
- The own logic of mw_cmd, mw_alloc, mw_gc, mw_die, mw_jrnl, mw_jrnl_mount and mw_top is in no layout (Layouts), and the mount's need table is laid out at 9 of its 33 slots.
- Standard cells (400,000 for the whole mw_top). `make synth` of commit 7373e53 reads 862,316 cells and 111 macros (30.96 mm²), and 1,302,146 when the same RTL is mapped flat. The mount's two need tables take 277,950 of them, mw_gc_select 34,790 and the eight channel schedulers of mw_die about 116,000 (Synthesis). The largest remaining parts are set by the plan (the cost-benefit scan's four multiply lanes for four entries a cycle, mw_cmd's range table for eight overlap entries a cycle) or by mw_cmd's per-tag unit counters, which five event sources can count down in one cycle. What stays in flops is mostly below the 4,096-bit macro threshold of the RAM wrappers or read several entries a cycle (compare keys, per-tag counters, OOB-wide channel FIFOs, the cost-benefit scan's four lanes).
- Timing at 64 MHz mapped flat. `make synth` of commit 7373e53 meets 64 MHz at the slow corner in mw_top (+3.354 ns, no failing endpoint) and in every unit, the tightest being mw_alloc (+0.054 ns, from `cfg_i` to the stream's empty push flags), with the module hierarchy kept through mapping (Synthesis). The plan's timing budget names the flat mw_top. Mapped flat, the same RTL reads -26.607 ns with 16,229 failing endpoints, on nets of fanout up to 318 that the repair before timing leaves with slews of up to 20 ns, and why it leaves them was not found. Hold slack before placement is -0.705 ns at an SRAM macro, and only `make pnr` times hold. No placement of mw_top as one design was run.
- CI time (20 minutes on 8 cores): the last check run took 2,051 s (34 min) on 8 idle cores with 16,288 s of CPU time, so the aim is missed by about 14 minutes. On 2 cores it would take about 136 minutes, beyond CI's 120-minute limit, so a two-core machine would not finish it. The check run of commit 49a7676 took 1,881 s and 14,382 s with the same test lists, and the cause of the rise was not measured. The run before it, on commit 93209d6 with 140 top-level tests, took 1,600 s and 11,116 s. Part of the rise is this machine's speed on the day: run side by side today, gc_greedy_order took 267 s of CPU on a build of commit ada962e and 281 s on this tree, against 211 s when its time was recorded, and mount_full_map 270 s on both, against 197 s. The tests added to CI (lostdie_log_1 and 2, jcost_flush_1, hold2_pair_fail_1, cut_meta_fail_17 and 36) add about 750 s. The channel model's functions as class methods (9 to 14% off each top-level test measured) and the top-level build options (273 s of CPU against 401 s) paid for the seven tests that this release added to CI, and the register recovery step that now runs only while the port is held saved 2 to 4% more in runs beside other work. The top-level tests take about 85% of the CPU time of CI, and a profile of overlap puts a third of it in mw_die (its 32 read queues alone 12%) and 14% in mw_jrnl, most of which Verilator evaluates every cycle whether or not the unit is busy. cut_sweep_3 took the same CPU time (94 s) with the testbench built at `-O2` as at `-O1`, 5% more with the model verilated at `-O3`, and a build for profile-guided optimization stops GCC 12 with an internal compiler error in Vtb_top.cpp.
- The free-space wait at 7% OP (2,000 cycles). The space bound refuses 7% at the requirements' small geometry, so the short runs use the lowest OP_PCT it accepts: pacing_r8_wait reads STAT_WAIT_MAX 65,535 cycles, the counter's limit, at 60 superblocks of 16 pages and 18% (28,811 on an earlier tree, and 65,535 on commit 4d72109 before the pacing hold was registered), streams_r4_wait 55,140 and 61,157. The run at the stated condition, pacing_r8_wait_long (344 superblocks of 25 pages over two single-die channels at 7%, die times scaled by 2/32), fills at about 179 cycles a unit because the parity master reads every data unit, so the fill alone is about 17 M cycles and the two write-overs add well over 100 M. Its run without write-overs stopped in the fill at the metadata log's a_seal_room assertion, which this release fixed (jrnl_log unit test). It was not run again.
- The array program rate while GC copies (one unit per 164 cycles). gc_copy_rate_32 reads one unit per 514.1 cycles at 32 dies with full die times (victims at 64.4% valid, PAD_TIMEOUT 16,384), with the dies busy 52.8% of the time, because its 4 KiB host writes on 64 tags arrive only about one per 1,340 cycles.

Failing tests, listed with their reasons in `dv/tests/known_failing.txt`. CI skips them and `make regress` runs them:

- Free-space wait and GC: pacing_r8_wait, streams_r4_wait, wear_level_random, pacing_r8_wait_long and gc_copy_rate_32 (the targets above).
- Metadata log power fail: ml2_pf_run1_1. The test raises the warning as the metadata stream opens a superblock with only the two held-back superblocks erased ahead, a point that the specification allows but never forces. At seed 9601 the log was that short at five opens in 7,905,386 cycles, and only one of them (cycle 413,050) fell inside a watch, with every journal record on flash. The run therefore ends at its time-out, and with a time-out of 9,000,000 cycles it reports that none of its four attempts found the open. A merge with the reworked room of the metadata log (a range of 11) kept three or more superblocks erased at every open before the first cut and ended at the same time-out. No fault of the block was seen. The traffic of the test has to drive the log short for it to reach its case.
- Metadata log short before a cut: ml2_run1_1 cuts only once the log is short in its traffic, and now that the checkpoint pads a journal unit only for a copy that needs its records the log kept three to five erased metadata superblocks at every open until its time-out, so it never cut. No fault of the block was seen.
- Metadata log with a die lost in every metadata superblock: hold_early_cut_4 needs a mount that holds after a cut while the log is short, and now that the checkpoint pads a journal unit only for a copy that needs its records, the log keeps room after such cuts, so no mount held in four tries of its fourth row (no stop, every read-back matched). jcost_flush_2 (seed 4502) sees a journal unit closed by PAD_TIMEOUT while the ports show the log short, inside the lag of the log's count described below. hold2_small_fail_1 (small test geometry, five metadata superblocks) waits a whole checkpoint round of about 278,000 cycles without a completion when the stream leaves its first metadata superblock, which is longer than the test allows (see the R = 5 item below). holdcut and holdcut_2 no longer reach their case (above).

Weaknesses found by review, probes or runs:

- GC's last fit lets the GC stream take the last free superblock while its victims' remaining units exceed its room by at most SB_UNITS, but it counts that superblock at full size. A free superblock that lost members can be taken and still not hold them, and the partition then sits at F = 0 with a stalled victim, where writes end NO_SPACE until a TRIM or an overwrite lowers the count. A free count of zero alone does not end a host unit, so host units wait there until a pass of the victim ends without progress while the GC stream holds no superblock. In these failure cases held host units can therefore wait about one pass and the 4,096-cycle retry before NO_SPACE, beyond the 2,000-cycle target. The stalled path to NO_SPACE is exercised by unit_alloc only; in gc_fail_last_free_stall the last fit resolves the case.
- A partition holds at most four OPEN superblocks outside failed programs, so a stream can wait at a superblock boundary while its full superblock waits for its updates. throughput_r11 did not change (280,451 units/s), but the free-space wait of pacing_r8_wait and streams_r4_wait was not measured under the limit.
- A format now ends only once its table copies are on flash. A power-fail warning during those copies stops them, and the format then does not end until a reset. A mount before the first whole checkpoint round writes 4 KiB of zeros for every map and bitmap segment without a copy, up to 4 GiB at the full geometry.
- Runs of cuts early in mount holds: hold2_pair_fail_1 (CI) and the other hold2_pair seeds of `make regress` cut each mount early in the hold of the mount before it, 3 to 8 times in a row, at the two-die, four-page shape with its smallest metadata range of nine superblocks, with and without the die of channel 0 lost in every metadata superblock. Every run reached READY after its last cut and read back every flushed write, the full-log case (the mount erases Sn and holds there again) included. hold_cut_run_1 and hold_cut_run_short_1 do the same at four pages over nine superblocks. At the small test geometry one run of three such cuts with every die good passed, and with the lost die the run does not reach its cuts (hold2_small_fail_1). The rule of the interface specification that any number of cuts in a row leaves the array mountable needs a hold in Sn alone to write the copies that So waits for, and a format does not check that they fit (Restart in the last erased superblock). holdcut and holdcut_2 no longer reach their case, a cut early in a hold of two small superblocks, at the five metadata superblocks that FORMAT requires.
- The checkpoint table check (`dv/tb/ckpt_table_check.svh`) reads every journal unit, superblock table segment and partition state copy as the die ports take them. It compares each copy with what the journal records below its label decide: state, count, erase count, and capacity, partition, owner and close sequence from the superblock's SB_OPEN and SB_CLOSE on, and the floor that HOST records put under PART_WPTR of a SEQ_APPEND partition. A CLOSED or RETIRING superblock may show VICTIM or SET_ASIDE, which GC sets without a record, and a VICTIM must carry the RETIRING mark exactly when the records give RETIRING. The erase count and close sequence of a BAD superblock are not compared. The check runs in every top-level test, and a mismatch fails the test.
- cut_meta_fail checks that the block whose program failed is retired only when its SB_BAD records were durable at the first cut, judged by an upper bound on the records' sequence, so a retirement that was in fact durable can go unchecked. In 9 of its first 24 seeds the cut came earlier, and the log later erased the failed block, which the testbench reports as a warning only.
- unit_alloc passes on seeds 1 to 20, 45, 57 and 69. Within one page of a metadata program failure its check accepts the row's parity page on either the old or the new last good die.
- The register driver of the testbench finishes the handshake of a thread that was killed during a register access. A traffic thread killed while it waits for the port to ring the SQ_TAIL doorbell still leaves a command counted as in flight without a doorbell until the next submission. Every test that kills traffic resets or cuts right after, so no test reaches that case.

- The metadata log takes the superblock that the stream has entered off its count of erased superblocks only when the first unit there comes back from its die program, or when the stream enters the next superblock before that, so until then its short state and room check count that superblock as erased. In traced runs of pf_reserve_flush (seed 8405) and ml3_pf_lost_die (seed 9972), with four pages and one die lost in every metadata superblock, the stream had issued one to four of that superblock's four die programs by then, and the log was at times not short where an exact count would have made it short. ml3_pf_lost_die_1 (seed 9971) and pf_reserve_flush (seeds 8405 and 8406) pass on this tree, so the stop that they showed on an earlier merge was not reproduced. Counting the superblock from its first unit, when it stops being the stream's spare, was tried. With it alone, pf_reserve_mount (seed 8408) stopped after its mount at cycle 333,559 with 24 commands waiting and the stream in its last usable superblock, because journal units and a lone copy went out between the end of the mount's hold and READY, each in a die program of its own, while the checkpoint was stopped. The checkpoint and the short state now run from the restart of a mount (mount_window_ckpt), and with both changes pf_reserve_mount passes seeds 8408 to 8411 and 8413. The count itself was not taken over, because with both changes ml3_pf_lost_die_1 (seed 9971) and pf_reserve_flush (seed 8406) fail their own precondition. Within their watches of 1,500,000 cycles the stream reached its last usable superblock 8 and 5 times, but no journal unit went there, and both tests raise the warning only at such a unit, which the specification allows but never forces. With a time-out of 4,000,000 cycles ml3_pf_lost_die_1 found the case and passed in 2,166,189 cycles (181 s of CPU time, against 59 s in CI now). The tests need another trigger before the count can change. The lag is never more than that one superblock, whatever order its units and those of the next superblocks come back in. Inside it the log is not short although the ports show at most one erased superblock for the stream, so a journal unit can close after PAD_TIMEOUT there (jcost_flush_2, listed as failing).
- The mask port of the metadata log now stays with the checkpoint or the mount from a lookup to its answer. Before, a checkpoint item that started in the first 192 cycles of a mount, while the mount decides whether to hold, could lose its bad-block table lookup to the mount when the decision ended, and its copy never finished, so the metadata program was never padded and GC waited for JRNL_DURABLE. The same run at seed 2901 stopped that way after its first mount (cycle 188,448), but no test in the lists reaches the case. A test written with the same stimulus mounted 539 cycles faster and passed with and without the change, and the assertion a_mask_answer_owed checks the hand-over in every run.
- FORMAT refuses every metadata range whose stream cannot hold a checkpoint round beside the power-fail reserve and the restart room (R - 2 >= K, so at least five superblocks), and in every range that it accepts the log holds the reserve and the room whenever the journal takes records, the superblocks that a mount erases included. The assertion a_reserve_held checks it. The reserve is lost only when failures beyond those that the rule counts (a second failed die in a metadata superblock, or factory-bad blocks in the range, which the check does not read) leave four or fewer usable metadata superblocks. The log then keeps only the restart superblock, without a spare of the stream the flush sends nothing, and a dropped erase of the superblock it would use leaves it nothing too. meta_gap_restart runs such a range (five superblocks, one without a good member). pf_reserve_flush and pf_reserve_mount (`make regress`) force the flush into the reserve only with the metadata superblocks short of a die, because with every die the stream never runs short at the smallest range. pf_reserve_mount cuts while the log is short, mounts, and warns the first time the stream writes a journal unit into its last usable superblock: seeds 8408 to 8411 and 8413 passed, seed 8410 with one log erase since the mount, inside the window where the log held no reserve before, the others after seven to nine. The whole ring goes in one program on one die. In the full-ring tests every record is already in DRAM, so the 17-cycle figures are the trivial case.
- No test reaches a mount that restarts in the last erased metadata superblock while the log holds a reserve. meta_hold_cuts (seed 7102) with five usable metadata superblocks, one of them with a single data member (at 60, 61, 62 or 63, or at 61 and 63), saw no such mount in six rounds, so it runs in a range of five in which one superblock has no good member. With the single-member superblock at 63 the run stopped after its first mount and read-back, with 127 commands in flight and no transfer on any port for 17,548 cycles from cycle 515,851 (not traced). That range keeps one die per channel, which the FORMAT rule does not cover once the factory marks are counted.
- The checkpoint does not keep pace with its credit. The FORMAT check and the metadata log no longer rely on it, because the log goes short (update pipeline held, items without credit, metadata programs kept open while copies are on their way, journal units closed early only for copies, so a FLUSH waits for the next batch, and copies offered only in batches that settle at four while items start without credit) whenever a group of sealed superblocks could not reach its count at two die programs for each batch of four copies. In ckpt_long_round (seed 81, 150 data superblocks) it put 1.0 items on flash per journal unit against a CKPT_RATE of 15, and 26% of the metadata units were pad units (`make regress`). That figure was measured before the room check and was not run again. Sixteen copies in flight with a hold of the update pipeline while the checkpoint owes more than 31 items, and a FORMAT check that counts the copies in flight and the journal units of that hold, were tried and backed out. The copies and the hold alone (commit cf32999) gave one item per 637 cycles and 11.8 items per journal unit in the same run. With them mount_r12_time stopped with 13 commands in flight and no completion for 100,000 cycles, probably because the hold waits for 4 KiB map segment copies, which took 1,604 cycles each in ckpt_log_wrap behind the copy's write window of two bursts (not traced), and pf_meta_last_free (seed 7101) mounted after its second cut with counts that disagree with the map (`make test` on that commit). That run used the read-back of the time, which compared counts while GC still relocated (the GC item below), and was not repeated with the fixed read-back.
- At the smallest metadata range that FORMAT accepts (R = 5 at the small test geometry) the stream may use three superblocks, so whenever it leaves one only one erased superblock is left ahead of the reserve and the room. The log is then short, holds the update pipeline and completes no WRITE, TRIM or FLUSH until a whole checkpoint round started after the seal of the superblock left behind is on flash. The specification allows this wait and gives it no bound. In hold2_small_fail_1 (die of channel 0 lost in every metadata superblock) it lasted about 278,000 cycles, at about 1,940 cycles an item, where a batch of four copies takes one die program and waits PAD_TIMEOUT after its fourth copy. Going short there only through the group check while the log holds a reserve would remove the wait but changes a rule of the specification, and was not made.
- The FORMAT check of the metadata range covers one failed die in each metadata superblock but does not see factory bad blocks. It counts the round in die programs of the short state, two for each batch of four copies and two more, for N + 8 items, which gives K = 11 and R = 13 at full geometry for every CKPT_RATE, K = 3 and R = 5 at the small test geometry, and R = 9 for the two-die, four-page shape of the ml2 tests. The log's room check counts the superblocks of older groups by ring position, so a superblock in use that a failure made unusable still counts as room for the groups after it. Arrays whose superblocks have two members (one die of two planes) can no longer be formatted, because a metadata superblock must keep max(MIN_MEMBERS, 2) good members after losing a die.
- The room that GC counts for its copies takes every free superblock at full capacity, so it overstates the space by the missing members of superblocks that lost members in an erase failure. The space bound checked after ENABLE counts a superblock that lost members as whole.
- A superblock whose erase was cut, or whose erase was dropped at a power-fail warning, comes back CLOSED with a count of zero and GC erases it again. A mount waits without a time-out if a partition has no free superblock and no such superblock.
- Mount: every mount holds for 192 cycles after its restart and then goes on holding READY low while the log has no room: no usable erased superblock ahead of the stream besides the reserve and the room (fewer than two without a reserve, the one before the oldest in use among them), the reserve or the room not held, or a group of the superblocks in use short of room. A cut in the log's erase of a metadata superblock of several members can tear some members and leave others intact. A walk that ends below the oldest label, where the start unit that the scan found holds older records than the label (a stale unit on a member retired by a failed program, or on a torn member), ends at that label, so the journal never restarts below it. The scan takes the start unit as the unit with the highest first sequence up to 255 below the oldest label, so a stale unit of an older epoch inside the span of the real start unit would hide it. No test builds that case. The scan reads every page of every metadata block, so mount time grows with the metadata range. At most 16 open superblocks are closed at mount and at most 32 OPEN or RETIRING superblocks are collected before READY, and the mount collects the whole RETIRING superblock, not only its unfinished row. Disabling the block during a mount stops it until a reset. The mount's hold and its end count usable erased metadata superblocks, but the superblock that the log keeps erased for the next restart is chosen by ring position, so when it is unusable no usable restart superblock is kept and a cut there can leave the mount one superblock or none for its hold (found by reading, not tested). The hold ends only on a check of every group that began after the last change of the erased or held superblocks, which the jrnl_log unit testbench drives through a mount whose stream takes the reserve. With five metadata superblocks of which four are usable (meta_gap_restart), commands wait up to 104,026 cycles for a completion.
- At 2 TLC pages with the die of channel 0 factory bad in every metadata superblock, hold_early_small_1 (seed 2901) runs all its cuts and mounts to the end. At 4 pages with the same lost die, hold_early_cut_5 (seed 2956, `make regress`) runs its cuts to the end. With 4 pages and the same lost die, the cuts around a hold pass in hold_early_cut_1 to 4 (early in a hold whose copies take two metadata superblocks), hold_cut_run_1 and hold_cut_run_short_1 (three to five cuts in a row, each in the hold of the mount before it) and hold_ready_cut_1 (a cut between the end of a hold and READY). At the geometry of ml3_cuts, which keeps every die, no mount held after eight cuts while the log was short, so no test cuts a hold there.
- The 16-bit mount epoch tells a stranded unit apart only while fewer than 32,768 mounts separate it, that is 32,767 cuts in a row, each before the first checkpoint round after its mount is on flash. many_mounts (`make regress`) passes its 130 mounts in a row in 22.5 M cycles (3,081 s of CPU time beside other runs): every mount reached READY, each of its 154 read-backs (24 of them repeated because the journal head moved) read all 512 units at their flushed generation, and every metadata unit carried the epoch of its mount, up to 130. epoch_row_short (`make test`) keeps a journal unit stranded behind a gap on flash through 12 mounts, each cut at the first metadata program of its epoch, 6 of them holding, and reads the window back unchanged. epoch_row (`make regress`) runs the same row for 300 mounts, past epoch 256, in 23.8 M cycles (3,095 s of CPU time): the stranded unit stayed on flash through all 300 mounts, 294 of them holding, no mount ended with an error, every metadata unit carried the 16 bits of its epoch (1,247 units) and the window read back unchanged after the last one.
- model_map_label_before_clean and model_map_item_waits_pipeline cannot force their interleaving from the ports, so they depend on traffic timing. After a mount the GC victim prediction is off and erases before the read-back are not checked against counts. An empty victim has no reads, so the model places it in the order of selection by the rules alone. The first reads of victims in collection reach the die ports in the order of the die queues, and the journal records of the counts that a selection saw can reach the DRAM ring after the victim's first read. The model therefore accepts a victim that the records seen at its first GC operation do not explain when it becomes a possible choice at a later record, up to the first record of its own relocation, LOST commit or erase, where the victims that GC touched after it may have been chosen first. A victim whose records a cut took away is reported with a warning and not judged. In wear_level the policy finds only empty victims while nominations run, so a wrong alternation of nominations and policy victims goes unnoticed there.
- The power-cut sweeps at high fill, in SEQ_APPEND partitions and with a TRIM in flight run one seed each in CI (cut_full_1, cut_seq_1, cut_trim_1). Their further seeds and the other power-cut sweeps past cut_sweep_5 are in `make regress`. The last `make regress` ran most of the cut_sweep seeds (see Building and testing). cut_full_2 to 5 ran alone on an earlier tree of this release and passed.
- GC can start again long after a mount while the host is idle (in cut_full_3 about 96,000 cycles after READY, with 479 relocations during the read-back), because a partition at GC_START retries its selection. The read-back after a mount therefore compares the superblock counts only when the journal head stood still from its first read to its last count, and reads back again otherwise. Why the selection waited that long was not traced. After a cut in a SEQ_APPEND partition the write pointer may come back past the last flushed append, which the specification allows.
- After a failed metadata program the parity pages of its row, and of later rows sent before the allocator took the failure, cover units that never reached flash, because a failure returns one program time after the program was sent and the parity page goes with the row's last program. No metadata unit is rebuilt from parity, so nothing reads these pages, but a row's parity does not match what reached flash. The die program that the metadata stream was filling for the failed die when it took the failure, and the rest of a row in which only failed members are left ahead of the stream, still go to the die scheduler and are cancelled there. While the SB_BAD record of a metadata block waits for journal space, the open sequencer still opens no data superblock and journals no close, because their records could only follow it through the same journal port (Program failures, Metadata program failures, in the interface specification).
- nospace_within_cap meets the case it was written for, a host stream out of its superblock while the GC stream's last fit holds the free count at zero and the victims wait for their erase, only in some rounds. On the tree before host units waited at a free count of zero, a WRITE ended NO_SPACE in the first round at seed 4001 and in the tenth round of nospace_within_cap_long at seed 4003, and in 2 of 32 rounds at seeds 4002 and 4003 with 100 overwrites a round. With at most 16 commands in flight and 220 overwrites a round, none of 27 rounds did. A change of timing can therefore let a regression pass both seeds. nospace_within_cap and nospace_below_bound came after the last check run and add about 80 s of CPU time to CI.
- GC units go ahead of a requeued host unit whose stream has no superblock, but units of a failed GC program that sit in the requeue behind such a host program still wait for it. A failed GC program then keeps its victim from being erased until the host stream gets a superblock. No test forces that case.
- STAT_JRNL_PROG and STAT_CKPT_PROG count units handed to the metadata stream, so a unit rewritten after a failed program counts twice. Wear leveling has no counter of its own.
- In unit_jrnl, a phase of write responses 300 to 600 cycles late placed right after the first traffic phase left the metadata log short and the log-wrap phase after it stopped at 3 of 6 log erases. The phase runs near the end of the test instead. Not traced.
- The map cache sustains one miss per 6.08 cycles from an empty cache against the plan's budget of 6 with 16 MSHRs. A host read lookup waits a cycle at the map cache's intake behind a map update in its first stage.
- Write throughput with 32-unit writes is 72% of the program bandwidth: the first data program waits one program time for its superblock's open record to become durable, and the last partial row leaves most dies idle.
- The largest modules (mw_gc_copy, mw_alloc, mw_gc, mw_par) have 609 to 654 non-blank, non-comment lines with their port lists and assertions, at the house limit of about 600 lines of logic.
- The protocol models are checked to a bounded depth only (30 steps and 8 cycles), and their progress property is not checked. The GC space rules, the power-fail reserve and the program cancellation have no protocol model.
