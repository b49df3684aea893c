=============
Design review
=============

The plan of Mealworm-FTL was reviewed before any design work by reviewers who
had no part in it and read only the requirements and the plan. They worked
concrete cases through it (operations that meet on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets. Every fault that
they could show is listed below with the fix that the plan adopted. The rules
that result are stated in the Mealworm-FTL interface document.

Tests are named as in ``dv/tests/top_tests.txt`` and the unit testbenches as
``dv/unit/<unit>``. A test marked "failing" exists and is listed in
``dv/tests/known_failing.txt`` with its reason.

First round
===========

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - FLUSH and the erase gate trusted a single journal program. Journal unit k
       waits behind a program on one die while unit k+1, which holds the
       FLUSH's records, finishes on an idle die. FLUSH completes, power is cut
       before unit k lands, and a write that the FLUSH covered is lost.
     - critical
     - The journal keeps a durable pointer over a contiguous run of programmed
       journal units. FLUSH, the erase gate and the checkpoint wait on that
       pointer. Mount replays up to the first gap, and the mount epoch in the
       metadata OOB voids units stranded beyond it at later mounts.
     - ``flush_r1_delayed_journal`` holds journal unit k at the die model,
       checks that a FLUSH whose records are in unit k+1 does not complete,
       then cuts power and mounts. The
       checkpoint's wait on the pointer is checked by ``dv/unit/jrnl``.
   * - R2
     - A checkpoint item could hold an update whose journal record was never
       durable. A map segment labelled J is written back after a later write,
       the cut comes before that write's record lands, and the mounted counts
       disagree with the map, so a superblock with live data reaches zero and is
       erased. The live DRAM copy also changed under the metadata row's parity.
     - critical
     - Every item is copied to scratch first, and the program and its parity
       read use the copy. No item is programmed before the durable pointer has
       passed the sequence at the end of its copy. Superblock table segments
       and the partition state are copied exactly at J with the update pipeline
       held, and a table segment also holds superblock events, which append
       their records before their table writes.
     - ``ckpt_cut_r2`` overwrites flushed units while every journal program
       is held at the die model and the checkpoint runs, cuts power, mounts
       and requires the flushed data and matching counts. The checkpoint is built:
       ``dv/unit/jrnl`` checks that every copy equals its source and is sent
       only after the durable pointer has passed the head at the end of its
       copy and that a table segment shows exactly the superblock events
       below its label, and ``ckpt_log_wrap`` runs it at the top level. Every top-level
       test also compares each programmed superblock table segment with the
       counts that the journal gives below its label. A second check compares
       every superblock table segment with the state, erase count, count,
       capacity, owner and close sequence that the journal units on flash
       give below its label, and every partition state copy with the SEQ_APPEND
       write pointers of the HOST records below it, and fails the test on a
       mismatch. ``ckpt_table_exact`` runs it while GC erases and the
       checkpoint copies the table. ``retiring_victim_cut`` cuts
       while a copy shows a RETIRING victim with units left and requires the
       mount to collect it before READY.
   * - R3
     - A single TRIM range record could not be replayed into valid counts,
       because it held no old PPAs and checkpoint items are taken at different
       J. A 65,536-unit TRIM also blocked the power-fail bound.
     - critical
     - TRIM writes one record per mapped unit with its old PPA. On a power
       fail the expansion stops at a unit boundary and the TRIM stays
       uncompleted.
     - ``trim_r3_records`` (one record per mapped unit) and ``pf_r3_trim``
       (power fail in the middle of a 65,536-unit TRIM, measured against the
       64,000-cycle bound, the TRIM left uncompleted). Replay of TRIM records
       is covered by the random cuts of ``recovery_cut_1`` to
       ``recovery_cut_3``.
   * - R4
     - Four parity accumulators were shared by thirteen streams. Three host rows
       held the data accumulators, GC could not start a row, pacing held the
       host units, the host rows never filled, and only a row pad broke the
       loop, far past 2,000 cycles.
     - critical
     - Two partitions. Every stream owns an accumulator (seven) and an eighth is
       the turnover spare. Rows are never padded, only die programs that stay
       partly assembled for PAD_TIMEOUT cycles.
     - ``streams_r4_wait`` (failing: at two partitions of 60 small
       superblocks the victims after the fill held every unit, so no space
       came back and writes ended NO_SPACE)
   * - R5
     - A relocation could match a reused PPA. A GC copy of unit i waits in an
       assembling program, the host overwrites i, the victim reaches zero, is
       erased and reopened, and i is written to the same PPA again. The late
       relocation then matches and installs stale data.
     - critical
     - The erase gate also waits until every relocation issued from the victim
       has committed or failed its compare-and-swap (a count per victim).
     - ``gc_r5_aba`` and ``model_erase_waits_relocation``: the GC copies wait
       in a partly assembled GC program while the host trims and rewrites
       every live unit, the erase must follow the answer of that program, no
       RELOC may commit, and the host then writes the units into the reused
       victim. The erase gate's relocation count is checked alone by
       ``dv/unit/gc``.
   * - R6
     - Strict read priority starved programs and erases. A playback READ stream
       keeps every die's read queue full, so no program or erase reaches a die.
     - critical
     - The die scheduler sends at most one read and one program or erase per
       die to the controller, which executes them in arrival order. A program
       waits behind at most one read.
     - ``read_starve_r6``
   * - R7
     - The read latency target assumed an idle die, and a READ header could wait
       behind another operation's unit beats on the die port.
     - critical
     - Separate request and unit channels on the die port, READ headers first at
       the channel arbiter, and a read slot per die at the controller. The
       target is measured on a map hit with the die's read slot free, whatever
       the die is doing.
     - ``read_latency_r7``
   * - R8
     - The pacing debt used live counts. Late in a victim each copy admitted ten
       host units, the free pool fell to the reserve, and host units then waited
       millions of cycles.
     - critical
     - V and I are latched at victim selection, and the debt limit grows with
       the free count above GC_RESERVE.
     - ``pacing_r8_wait`` (failing: STAT_WAIT_MAX 65,535 cycles at 60
       superblocks and the 18% OP that the space bound accepts there) and
       ``pacing_r8_wait_long`` at 512 superblocks and 7% (in ``make
       regress``, not run yet). The pacing hold is checked by
       ``dv/unit/gc`` and ``dv/unit/alloc``.
   * - R9
     - The power-fail flush waited for the update pipeline to drain, which
       needed journal ring space that only the flush could free.
     - critical
     - The update pipeline stops at the next unit boundary and drops updates not
       yet appended (none of them acknowledged). The whole ring then goes out
       through the power-fail slots.
     - ``pf_r9_full_ring`` (small geometry) and ``pf_r9_full_ring_wide`` (32
       dies) measure the bound with three journal units off flash and the update
       pipeline waiting for space. The journal space credit of Recovery rule 8
       is checked in ``dv/unit/upd`` and ``dv/unit/jrnl``.
       ``ml3_pf_lost_die_1`` warns as a journal unit goes into the
       last usable metadata superblock and again right after the mount that
       follows, at the smallest metadata range that FORMAT accepts with one
       die lost in every metadata superblock, and checks the bound, the
       superblock of each flush and the journal restart at the head of each
       warning. ``pf_reserve_flush`` forces the flush into the reserve, and
       ``pf_reserve_mount`` warns as the stream writes its last usable
       superblock after a mount (both in ``make regress``).
   * - R10
     - A SEQ_APPEND write pointer did not survive a reset. Mount came back with
       the pointer at its reset value, so flushed data read as zeros and could be
       overwritten.
     - critical
     - Write pointers are part of the partition-state item, exact at J, and a
       replayed host record moves the pointer past its map index.
     - ``seqappend_r10_mount`` cuts power with appends in flight and checks
       PART_WPTR, the flushed data and the next append after the mount. The
       write pointers are in the
       partition-state item, which ``dv/unit/jrnl`` checks.
   * - R11
     - A 4 KiB write holds its tag for a whole program time, so 64 tags keep only
       8 of 32 dies busy with single-unit writes.
     - minor
     - Accepted and stated: full program bandwidth needs writes of 8 units or
       more on average. Under GC at 7% OP the host needs about 14% of the
       bandwidth, which 64 tags cover.
     - ``throughput_r11``, 32-unit writes at full geometry reported beside the
       4 KiB figure
   * - R12
     - Mount time at full geometry is not bounded. Replay of one checkpoint
       round can take tens of seconds at a low CKPT_RATE.
     - minor
     - No target binds it. The specification states the checkpoint round and
       the journal span that mount must replay as functions of CKPT_RATE and
       capacity.
     - ``mount_r12_time`` reports the mount time of the small geometry after a
       flushed fill

The reviewers checked and found sound: relocation by compare-and-swap against
host overwrites and TRIM through per-line order in the map cache, the WRITE and
TRIM overlap rule, the read-tag snapshot in the erase gate, the 16-MSHR budget
(about 7 busy), the 164-cycle program rate, ``m_axi_par`` at about 80% of its
read bandwidth, the 512-cycle cost-benefit scan, and the PPA and bitmap sizing.

Second round
============

The fixes of the first round were reviewed again in the same way. Six cases
changed the rules.

.. list-table::
   :header-rows: 1
   :widths: 5 35 40 20

   * - #
     - Failing case
     - Rule adopted
     - Covered by
   * - 1
     - An erase with programs into the superblock still in flight. The victim's
       count reaches zero while a program into it (a late pad or a requeued
       unit) has not returned, and the erase tears it.
     - A superblock becomes a victim only when no program into it is
       outstanding.
     - ``dv/unit/gc`` checks each erase-gate condition alone, the allocator
       sets a superblock CLOSED only after its last update (``dv/unit/alloc``),
       and the GC tests check at every ERASE on the die ports that the count is
       zero and no program into the superblock is outstanding, and at every GC
       read that no program into its superblock is outstanding.
       ``model_victim_no_open_program`` holds back the answer of the last
       program of a superblock while GC runs.
   * - 2
     - A checkpoint label taken after CLEAN. A record below J has not finished
       its map or bitmap operation when the segment is cleaned, so the copy
       misses it and replay from J skips it.
     - The label J is latched before CLEAN, at a point where every record up to
       J has finished its map and bitmap operations.
     - Built in the checkpoint, which latches J with the update pipeline held
       and drained. ``dv/unit/jrnl`` checks that segment reads stay inside the
       range cleaned after the hold and that table lookups run only while the
       pipeline is held and idle. ``model_map_label_before_clean`` cuts power
       as soon as a copy of the segment reaches flash while the unit is
       trimmed and rewritten.
   * - 3
     - A partly programmed superblock is reopened after a cut. Its SB_OPEN record
       was never durable, so mount treats it as FREE and erases data that later
       durable records point to.
     - A data superblock's first program waits until the durable pointer has
       passed its SB_OPEN record.
     - Built in the allocator, which holds every unit of a new data superblock
       until the durable pointer has passed the record. ``dv/unit/alloc``
       fails if a program reaches a superblock earlier, and
       ``model_open_record_durable`` checks it at the top level with the
       journal held. ``reopen_case3_mount`` cuts power in a part-written
       superblock and refills after the mount, so that a reused page fails at
       the die model (both failing).
   * - 4
     - A checkpoint holds a map change whose record is lost. An update issued its
       map operation before the end of the copy, but its record was still
       outside the durable run when the item was programmed.
     - A checkpoint item is programmed only after the records of every update
       that had issued its map operation by the end of the copy are durable.
     - Built in the checkpoint. ``dv/unit/jrnl`` fails if a segment is sent
       before the durable pointer has reached the journal head at the last beat
       of its copy. ``model_map_item_waits_pipeline`` cuts power as soon as a
       copy of the segment reaches flash after a TRIM of the unit. The stall of the record append between map
       operation and journal cannot be forced from the ports, so the test
       relies on the timing of the traffic.
   * - 5
     - Unrebuildable GC source units block GC. A second uncorrectable unit in a
       parity group leaves a valid unit that can be neither copied nor dropped,
       so the victim never reaches zero.
     - The unit is committed as LOST: the map entry gets its lost bit by
       compare-and-swap, with the count, bitmap and journal updates of a
       relocation. Reads of it return MEDIA_ERROR until it is overwritten or
       trimmed.
     - The read side is built: ``dv/unit/cmd`` checks that a READ of an entry
       with the lost bit completes with MEDIA_ERROR. ``dv/unit/gc``
       commits LOST marks (14 in its run) and ``dv/unit/upd`` checks the entry,
       counts and record. At the top level ``gc_src_rebuild`` checks that an
       uncorrectable GC source is rebuilt from parity and relocated, and
       ``gc_src_lost`` that one whose member was marked bad after its row was
       written becomes LOST, reads MEDIA_ERROR and is cleared by a WRITE or a
       TRIM. ``gc_lost_case5`` fails the data of one page of a victim on two
       members of its row, so parity cannot rebuild it while the OOB alone
       still reads, and checks that every live unit of the page is committed
       LOST, reads MEDIA_ERROR until it is written or trimmed, and is counted
       in STAT_LOST.
   * - 6
     - Flushed data in an unfinished row has no parity. A FLUSH covers units in a
       row whose parity page was never written, and one of them is
       uncorrectable after the cut.
     - An unfinished row's valid units are relocated during mount before host
       commands are accepted. While a row is open, a reconstruction in it uses
       the row's accumulator.
     - Reconstruction of closed rows is built (``recon_read``, ``recon_double``,
       ``recon_traffic``, ``dv/unit/par``). Reconstruction in an open row is
       built and checked by ``dv/unit/par`` (clean rebuilds, a second failure,
       an unprogrammed member, an unmerged unit and sources that merge during
       the rebuild) and at the top level by ``recon_open_row``.
       ``unfinished_row_case6`` flushes six units into an unfinished row, cuts
       power, checks that the mount relocates them before READY and then reads
       one of them from an uncorrectable page.

Corner cases of the requirements
================================

The requirements name six corner cases. Each is covered at the top level as
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Corner case
     - Covered by
   * - A host overwrite between the GC read and the GC program
     - ``gc_host_overwrite``
   * - A TRIM across units under relocation
     - ``gc_trim_reloc``
   * - A program failure mid-stripe
     - ``prog_fail_stripe``: every acknowledged write reads back, the
       superblock retires, GC collects it first and its erase leaves the
       failed block out. ``prog_fail_queued`` fails a program with
       further programs of its superblock queued on the die. ``prog_fail``
       and ``meta_fail`` inject random data and metadata program
       failures. ``meta_prog_fail_stay`` fails a metadata program and checks
       that the stream stays in its superblock and journals the retirement.
       ``prog_fail_held_rows`` fails a program while a later row of its
       superblock is held for that die. ``meta_fail_queued`` holds a metadata
       program failure while later programs of its block queue on the die,
       fails two data programs of that die next, then cuts power and mounts,
       and ``meta_fail_queued_recut`` cuts again after that mount.
       ``cut_meta_fail_<n>`` fails a random metadata program and then cuts two
       or three times.
   * - Power cut during a checkpoint or an erase
     - ``cut_ckpt``, ``cut_erase`` and ``ckpt_cut_r2``.
       ``cut_meta_prog_<n>`` cuts inside a program of a metadata page and
       ``cut_meta_erase_<n>`` inside an erase of a metadata superblock, by the
       log or by the mount. The ``cut_sweep_<n>`` seeds cut only once GC, the
       checkpoint and an erase have all been seen on the die ports within the
       last 15,000 cycles.
       ``ml3_cuts_<n>`` cuts two to six times in a row at seeded cycles of
       traffic at the smallest metadata range that FORMAT accepts, and every
       command after each mount must complete. ``ml3_cuts_lost_die_1``
       does the same with one die lost in every metadata superblock.
       ``pf_erase_queued`` and ``pf_erase_dropped`` warn while victim erases
       wait in the die queues and check that none starts after the warning.
   * - An uncorrectable page in a GC source
     - ``gc_src_rebuild`` (rebuilt from parity) and ``gc_src_lost`` (LOST)
   * - An erase failure on the last free superblock
     - ``erase_fail_last_free``: every GC erase fails, the superblocks leave
       the pool as BAD, writes end in NO_SPACE, reads carry on and every
       acknowledged write reads back. ``meta_fail`` fails a metadata erase.

GC space rules
==============

GC as first built could lose ground: an idle, nearly full partition collected
for ever, and the free-space wait was tried only where the open superblocks and
the reserve took the whole 7% spare. The rules that make every collection gain
space (minimum gain, room for the copies, GC-stream padding, the last free
superblock, the space bound and set-aside victims) were reviewed in the same
way, and the plan took every finding below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A minimum gain applied to the greedy bucket head stops GC. An erase
       failure leaves a superblock with 6 of 8 members, it closes nearly full
       and heads the lowest bucket below the minimum, every selection finds
       nothing, the host takes the free count to the reserve and then waits
       for ever, because NO_SPACE needed a free count of zero.
     - critical
     - Greedy takes the head only when it meets MIN_GAIN, and otherwise the
       superblock of lowest count that meets it. Write units complete with
       NO_SPACE whenever host streams are held at the reserve with no victim
       eligible and none in collection. A loss of capacity below the space
       bound is reported in PART_SPACE and the SPACE_LOW interrupt.
     - ``gc_shrunken_head`` (a shrunken superblock at the head of the lowest
       bucket, GC still selects) and ``gc_no_victim_nospace`` (NO_SPACE, no
       hang). ``nospace_below_bound`` checks that writes on a partition with
       half of its superblocks BAD end NO_SPACE within 100,000 cycles.
       ``dv/unit/gc`` checks the fallback under both policies.
   * - G2
     - The GC stream could spend the last free superblock. At one free
       superblock GC opens it, a program in it fails and the failed program's
       units find no superblock, or a cut at zero free superblocks leaves the
       mount unable to collect its RETIRING superblocks.
     - critical
     - The GC stream opens a superblock only down to one free superblock, and
       the last one is kept for a failed program's units and the mount's
       collection. A victim is chosen only when its copies fit in the room
       above that last superblock. Host streams leave two free superblocks
       where GC starts at two, so the GC stream can always open one.
     - ``gc_prog_fail_last_free``, ``gc_cut_last_free`` and
       ``gc_reserve_one`` (GC_RESERVE 1 beside GC_START 2).
       ``nospace_within_cap`` writes within the capacity while the last fit
       holds the free count at zero, where host units must wait for the
       victims' erases instead of ending NO_SPACE.
   * - G3
     - Wear-nominated victims are mostly valid. With a spread of 300 and 100
       full cold superblocks each nominated victim latches I = 0, the debt
       never pays off and the host is held for a whole superblock of copies,
       one nomination after another.
     - critical
     - Nominated copies are paced outside the debt at half of the program
       bandwidth, and nominations alternate with policy victims.
     - ``wear_level_random`` (failing: the free-space wait passes its bound
       before the first nomination) and ``dv/unit/gc`` (share and
       alternation).
   * - G4
     - Scaling die times to reach the array's bandwidth at four dies also
       shortens a GC read waiting behind a program, and a pacing limit fixed
       in units gives small superblocks more slack than large ones, so the
       test could pass where the full array fails.
     - critical
     - The pacing limit is proportional to the victim's capacity. A second
       run at 32 dies with unscaled die times shows whether GC keeps the array
       programming at one unit per 164 cycles.
     - ``pacing_r8_wait_long`` (512 superblocks, scaled die times, not run
       yet) and ``gc_copy_rate_32`` (32 dies, unscaled, not completed), both
       in ``make regress``. ``dv/unit/gc`` checks the limit at two
       capacities.
