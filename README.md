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
  SQ/CQ <--->|mw_cmd |---------->|mw_mapc|<--+---|mw_upd |   |mw_jrnl |          | mw_par |
  (DRAM)     +-------+           +-------+       +-------+   +--------+          +--------+
              |   |   \ TRIM          ^           ^  |  \ records ^ journal units    ^
        reads |   |    +--------------+-----------+  |   +-------+| (metadata)        | sources
              |   | write units                      | counts     |                   | row close
              |   v                                  v            v                   |
              | +---------+  open/close   +--------+ masks +---------+                |
              | |mw_alloc |-------------->| mw_blk |       | mw_wear |<---------------+
              | +---------+               +--------+       +---------+
              |   | programs, slot reads
              v   v
            +--------+
            | mw_die |====> 8 die-operation ports (request, unit, response, read-unit)
            +--------+
```

## Features

| feature | state |
|---|---|
| 64-entry submission and completion rings in DRAM, 32-byte descriptors, doorbells | built |
| WRITE, READ, TRIM, FLUSH with every status code of the specification | built |
| 64-tag table, WRITE/TRIM overlap hazard checked eight entries a cycle | built |
| Map cache: 512 sets x 4 ways, 16 MSHRs, merging, hit under miss, write-back buffer, CAS and bit operations | built |
| Map-update pipeline with per-unit journal records, valid counts and valid bitmaps | built |
| Superblock table in four banks, bucket lists, free lists, four-entries-a-cycle scan port | built |
| Seven stream contexts, striping channel first, multi-plane programs, 16-byte OOB, PAD_TIMEOUT | built |
| Row parity in eight accumulators on the 256-bit master | built |
| DRAM journal ring, durable pointer over out-of-order journal units, format | built |
| Per-die read and program/erase queues, read merging, read retry, READ-first channel arbitration | built |
| Bad-block table and member masks | built |
| Registers, interrupts, superblock information window, factory bad-block load window | built |
| GC (victim selection, relocation, erase gating), static wear leveling, failure policy | not built |
| Checkpoint, power-fail flush, mount, reconstruction from parity, statistics | not built |

The specification is [doc/interface.rst](doc/interface.rst). The plan review and the project's
tests for each finding are in [doc/design_review.rst](doc/design_review.rst), and the protocol
models in [doc/protocol_models.rst](doc/protocol_models.rst). Firmware includes
[sw/mw_regs.h](sw/mw_regs.h).

## Building and testing

You need Verilator 5.052, slang 11, Yosys 0.69 with read_slang, GNU make, g++ and Python 3.
The test command, which CI runs through `.ci/run`, is:

```
make ci
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (waivers with reasons in `rtl/lint/verilator.vlt` and inline) |
| `make test` | every unit testbench in `dv/unit/` and the top-level tests in `dv/tests/`, fixed seeds, assertions on |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | the planted one-line faults of `dv/mutants/table.tsv` for the units listed in `dv/mutants/ci_units.txt` |
| `make ci` | lint, test, elab and mutants (9 min 11 s on 8 cores from a clean clone) |
| `make unit U=<unit>` | one unit testbench |
| `make measure` | the top-level tests that measure targets, including `throughput_r11` from `dv/tests/long.txt` (outside CI) |
| `make model` | the Murphi protocol models, about 5 minutes (outside CI, needs `apt-get install rumur`) |
| `make synth [UNIT=<module>]` | OpenROAD flow synthesis timed at the slow corner (outside CI, needs `$FLOW_HOME` and `$PDK_ROOT`) |
| `make pnr UNIT=<module>` | place and route of one unit, timed at the slow and fast corners (outside CI) |

## Mutation tests

`dv/mutants/table.tsv` holds 30 deliberate one-line test bugs, drawn with `shuf` from a seeded
stream across the units, half in control logic, each with its old and new text and the unit
test that must catch it. `make mutants` plants each one in its own copy of the sources under
`build/mutants/` (never in the product) and runs that test. A build error or a wall-clock
time-out counts as a failure of the step, never as a kill. `scripts/mutants.py draw` adds rows
and never rewrites them.

| result | rows |
|---|---|
| killed by the unit's own test | 27 |
| proved equivalent by eqy in every run (`dv/mutants/equivalent.txt`) | M04, M22 |
| waived with a reason (`dv/mutants/waived.txt`) | M20 |

## Measured results

Figures come from the fixed-seed runs of the named make target on this repository. A target
that needs a unit which is not built yet is listed as not measured.

| figure | target | measured | make target (test) |
|---|---|---|---|
| host read, descriptor to first READ header on a map hit, die read slot free | 10 cycles | 8 cycles, idle die and under program traffic on the same channel | `make measure` (read_latency_r7) |
| update pipeline at a 90% map-cache hit rate | 1 unit per 16 cycles | 4.22 cycles per unit (10% of answers 40 to 100 cycles late) | `make test` (unit_upd) |
| update pipeline seen at the top level | 1 unit per 16 cycles | completion spacing median 5, mean 168.7 cycles, bounded by program time, so only an upper bound | `make measure` (update_rate) |
| map-cache hit latency | 3 cycles (plan budget) | 3 cycles | `make test` (unit_mapc) |
| map-cache miss rate with 16 MSHRs | 1 miss per 6 cycles (plan budget) | 1 miss per 6.20 cycles from an empty cache, 5.90 with dirty victims | `make test` (unit_mapc) |
| writes in one partition beside a saturating read stream in the other | complete (plan review R6) | 3,449 cycles per write under reads, 4,741 alone | `make measure` (read_starve_r6) |
| TRIM records | one per mapped unit (plan review R3) | 16 records for 16 mapped units of a 32-unit range | `make measure` (trim_r3_records) |
| free-space wait at 7% OP, uniform random 4 KiB writes | 2,000 cycles | not measured, GC is not built | |
| last journal page after pwr_fail_i with a full ring | 64,000 cycles | not measured, the power-fail flush is not built | |
| every flushed write restored after a cut | all | not measured, mount is not built | |

Other figures:

| figure | measured | make target |
|---|---|---|
| write throughput at 32 dies, 32-unit writes | 172,220 units/s (the test's floor is half of 390,000) | `make measure` (throughput_r11, outside CI) |
| write throughput at 32 dies, 4 KiB writes | 76,899 units/s | `make measure` (throughput_r11, outside CI) |
| decode to first die operation inside mw_cmd, map hit | 4 cycles | `make test` (unit_cmd) |
| mw_die, read request to READ header, read slot free | 2 cycles | `make test` (unit_die) |
| Murphi protocol model, safe, bounded at 30 steps | 4,652,004 states, 80 s | `make model` |
| Murphi pipeline model, safe, bounded at 8 cycles | 856,615 states, 17 s | `make model` |
| Murphi unsafe variants | 15 of 15 find their counterexample | `make model` |

Synthesis with the OpenROAD flow on IHP SG13G2 (`syn/config.mk`, `syn/constraint.sdc`), clock
period 15.625 ns, every port with a maximum delay of 30% of the period and a minimum of 0, slow
corner (1.08 V, 125 °C), after synthesis only. Every RAM wrapper above 4,096 bits maps to
SG13G2 SRAM macros, 82 in the whole design. These runs used the RTL of earlier in the day.

| unit | cells | macros | worst setup slack | worst path | make target |
|---|---|---|---|---|---|
| mw_upd | 13,565 | 0 | +5.64 ns | `stop_i` to `req_ready_o`, register to register +11.48 ns | `make synth UNIT=mw_upd` |
| mw_blk | 15,693 | 20 | +4.43 ns | SRAM read to bucket tail, 20 levels | `make synth UNIT=mw_blk` |
| mw_wear | 955 | 1 | +5.20 ns | request valid to ready, 7 levels | `make synth UNIT=mw_wear` |
| mw_alloc | 82,749 | 12 | -0.31 ns | `cfg_i` to `set_o`, combinational, register to register +5.18 ns | `make synth UNIT=mw_alloc` |
| mw_par | 91,174 | 32 | +3.64 ns after fanout buffering | `cfg_i` to the read address | `make synth UNIT=mw_par` |
| mw_jrnl | 16,784 | 0 | +4.75 ns | `jrec_valid_i` to `jrec_ready_o`, register to register +10.31 ns | `make synth UNIT=mw_jrnl` |

mw_cmd, mw_mapc, mw_csr, mw_die, mw_axi_mux, the whole mw_top and a routed `make pnr` result were
not measured in this release.

## Known issues

Features not built yet:

- mw_gc: victim selection (greedy buckets and the cost-benefit scan), valid-unit reads, relocation by CAS, the erase gate and pacing. The superblock table already serves the bucket, scan and zero-count ports, and the allocator keeps the GC stream contexts.
- mw_wear: static wear leveling and the program and erase failure policy. Only the bad-block table and member masks are built.
- mw_jrnl: checkpoint, power-fail flush and mount. CTRL.MOUNT completes at once with STATUS.MOUNT_ERROR, so a formatted array cannot be reopened after a reset, and a SEQ_APPEND write pointer has no restore path yet.
- mw_par: reconstruction of an uncorrectable unit from its row. A unit that stays uncorrectable after RETRY_MAX retries completes its READ with MEDIA_ERROR.
- Statistics registers.
- The formal and coverage stages, which start once every unit runs at the top level, and a routed `make pnr` result.

Targets not measured, because their units are not built: the free-space wait at 7% OP (2,000 cycles), the power-fail bound (64,000 cycles) and the recovery of every flushed write after a cut. The plan-review tests flush_r1_delayed_journal, ckpt_cut_r2, streams_r4_wait, gc_r5_aba, pacing_r8_wait, pf_r9_full_ring, seqappend_r10_mount and mount_r12_time, the second-review tests reopen_case3_mount and gc_lost_case5, and the model counterexamples that need GC, checkpoint or mount (doc/protocol_models.rst) do not exist yet.

Failing tests, listed in `dv/tests/known_failing.txt` so that they do not fail CI:

- prog_fail: four failed metadata programs use up the metadata range, which is not reclaimed before the checkpoint exists, so the journal stops.
- throughput_r11 (outside CI, in `dv/tests/long.txt`): 32-unit writes reach 172,220 units/s, below the test's floor of half the 390,000 units/s program bandwidth.

Weaknesses found by review, probes or the models:

- The top-level tests start the RTL and the testbench from Verilator's zero initial state. A probe run of the CI list with `--x-initial unique` and `+verilator+rand+reset+2` failed 9 of 20 tests, most with every command completing as INVALID_OP. It has not been found yet whether the RTL or the top-level testbench relies on an initial value. The unit tests do start from random initial state and pass.
- The metadata stream does not wrap. Metadata superblocks are reclaimed by the checkpoint, which is not built, so a long run (or one with failed metadata programs, as in prog_fail) uses up the metadata range and the journal stops.
- The update pipeline issues a map operation without holding journal space for its record (rule 8 of Recovery rules in the specification). It is needed once the checkpoint exists.
- Clearing CTRL.ENABLE while descriptor reads are outstanding does not discard the late descriptors.
- A superblock window lookup has no time-out, so the register write would hang if the table never answered.
- The map cache sustains one miss per 6.20 cycles from an empty cache against the plan's budget of 6 with 16 MSHRs.
- mw_alloc misses setup by 0.31 ns at the slow corner on a combinational path from `cfg_i` to `set_o`. The configuration only changes while the block is disabled, but neither a register on `set_o` nor a written timing exception exists yet. Units not listed under synthesis were not timed.
- The two-port SRAM macros do not define a read and a write of one address in the same cycle, where the behavioural model of `mw_ram_1r1w` returns the old word. No unit has been checked against this yet.
- The protocol models are checked to a bounded depth only (30 steps and 8 cycles), and their progress property is not checked.
- Verible formatting has not been applied uniformly.
