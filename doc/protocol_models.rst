Protocol models
===============

The ordering and replay rules of the map are checked with two Murphi models
before and beside the RTL. ``mw_protocol.m`` is the message-level protocol of
host writes, TRIM, reads, FLUSH, GC relocation, erase, the journal, the
checkpoint and mount. ``mw_pipeline.m`` is the map cache (mw_mapc) with the
update pipeline as its client, cycle by cycle. Both are in ``model/`` and run
with the Rumur model checker (Debian package ``rumur``).

Running the models
------------------

You run every model with ``make model`` from the top of the repository, or
``make`` in ``model/``. Install the checker first with
``apt-get install -y rumur``. Each run generates a C verifier, compiles it with
``gcc -O2 -mcx16`` and runs it. Generated files go to ``build/model/``.

Every model has a ``VARIANT`` constant. Variant 0 is the design and must finish
without an error. Every other variant drops one rule and must stop on a
counterexample. The make target fails if the design fails, if a variant finds no
counterexample, or if a run takes more than ``TIMEOUT`` seconds (300). Each run
prints one result line with its state count, run time and the error found. The
trace of a run is in ``build/model/<model>_<variant>.log``.

Message model
-------------

The message model holds flash pages, the journal, the two checkpoint items on
flash, the map (cache and DRAM copy during a checkpoint), the superblock table
and one of each actor:

* host: one WRITE or TRIM at a time, one READ, and FLUSH.
* GC: the scanner with victim selection and the erase gate, and one copy
  buffer that places, programs and relocates by CAS.
* journal: records appended to a ring of at most two units not on flash,
  units finishing in any order, and the durable pointer.
* checkpoint: a map segment and a superblock table segment in turn.
* power: a cut at any step, followed by mount.

A journal unit holds one record. Completions of die programs and erases reach
their owner as messages, and a message that the owner's state does not expect
is an error. The data of a logical unit is tracked by its age (older than,
equal to, or newer than the last acknowledged write) and by whether it is at
least as new as the data covered by the last completed FLUSH.

The model checks:

* a READ returns the last acknowledged data, data of an overlapping write, or
  zeros, and never a page that was erased under it.
* each superblock's valid count equals the map entries pointing into it,
  counting updates between map operation and journal append, and a FREE
  superblock has no valid unit.
* a relocation never installs data older than the current mapping.
* no page is programmed twice without an erase.
* after mount every logical unit returns data at least as new as the last
  completed FLUSH covered, and the replayed counts are in range.
* no deadlock.

.. list-table:: Size of the message model
   :header-rows: 1

   * - Parameter
     - Value
   * - logical units
     - 1
   * - superblocks
     - 3 of 1 unit each
   * - journal window
     - 3 records above the oldest item, ring of 2 units not on flash
   * - GC_RESERVE, GC_START
     - 1, 2 free superblocks
   * - power cuts
     - 1 per run
   * - start states
     - format, and one unit written in a closed, checkpointed superblock

Pipeline model
--------------

The pipeline model is one set of the map cache with 2 ways, 3 lines of one
word, 2 MSHRs with a merge queue of 2 requests each, and a write-back buffer of
one line. One rule is one clock cycle. In each cycle the environment may present
a request (CAS or a read-modify-write, on any line), return the fill of an
issued MSHR, and return the write-back response. A request is accepted in cycle
t, compares tags and MSHRs in t+1 (hit, merge behind the MSHR of its line, or
allocate an MSHR and evict), and reads, modifies and writes the word in t+2. A
filled MSHR replays its queue in order into t+2.

A reference memory applies each request in arrival order at acceptance. The
model checks that every operation sees the word the reference saw, so that
order per line, CAS results and lost updates are all covered, and that when
idle the line's value in the cache, the write-back buffer or DRAM equals the
reference. Rumur's deadlock check covers a stuck pipeline.

Results
-------

Measured with ``make model`` on the shared build machine under load (8 threads
shared with other builds, 4 used by the checker). Both design runs are bounded
in depth, because the full state spaces did not finish in five minutes.

.. list-table:: Design runs
   :header-rows: 1

   * - Model
     - Depth
     - States
     - Run time
     - Result
   * - ``mw_protocol.m``
     - 30 steps
     - 4,652,004
     - 80 s
     - no error
   * - ``mw_pipeline.m``
     - 8 cycles
     - 856,615
     - 17 s
     - no error

Rules for the specification
---------------------------

These rules were not stated in the plan, or were stated too loosely. The
models fail without them.

#. A superblock becomes a victim only when no program slot holds a unit for it,
   that is, when every unit programmed into it has had its update appended.
   A program that has finished but whose update has not been applied counts as
   outstanding.
#. A victim is erased only when all of these hold: its count is zero, every host
   read in flight when the count reached zero has finished, every relocation
   issued from it has committed or failed its CAS, and the durable pointer has
   passed the record that took the count to zero. A superblock whose count never
   rose above zero since its last erase needs no durable wait.
#. The erase record is appended after the erase has returned OK. A cut during
   the erase leaves the superblock as a victim with a count of zero, and it is
   erased again.
#. No program into a superblock is issued before the durable pointer has passed
   its open record.
#. mw_upd appends the records of one map index in the order of their map
   operations. Records of different indexes may be appended in any order.
#. mw_upd issues a map operation only when it holds a journal credit for the
   record that will follow. The checkpoint drain waits for those records, and
   only a checkpoint frees log space, so an append that waits for space after
   its map operation deadlocks.
#. A map segment is labelled with J, the journal head sampled before its CLEAN
   is issued.
#. At the end of the copy of a map segment, the checkpoint waits until every
   update that has issued its map operation has appended its record, and then
   samples the head as the segment's end sequence. The segment is programmed
   only after the durable pointer has passed that sequence. The head at the end
   of the copy alone is not enough.
#. A superblock table segment is copied while mw_upd holds at a unit boundary
   with no update between map operation and append, and is labelled with the
   head at that moment.
#. FLUSH completes when the durable pointer has passed the head sampled after
   every earlier WRITE and TRIM completed, never on its own journal unit.
#. Mount replays each item from its own J up to the first gap, and no record
   after the gap is used at that or any later mount.
#. In mw_mapc the tag compare sees every tag write made after the tag read was
   issued (allocation by the previous request and fills), either by forwarding
   or by a stall.
#. In mw_mapc the data stage forwards the word written by the previous
   operation to the next operation on the same way, and the victim's data
   captured for write-back includes that write.
#. In mw_mapc a way that has an operation in the data stage, including a replay
   issued in the same cycle, is never chosen as the victim.
#. In mw_mapc replays of a filled MSHR go to the data stage ahead of the request
   in the tag stage, which waits. A request that stalls in the tag stage on a
   full merge queue would otherwise block the replays that empty the queue.
#. In mw_mapc a line's MSHR stays allocated, and later requests to the line
   merge behind it, until its queue has drained.

Counterexamples
---------------

Each variant below drops one rule. Every one of them fails as expected in
``make model``, and each has a test case with its stimulus and expected outcome.

.. list-table:: Message model variants
   :header-rows: 1

   * - Variant
     - Rule dropped and failure found
     - States
     - Test case
   * - 1
     - Relocation count in the erase gate. A GC copy waits while the host trims
       and rewrites the unit, the victim is erased and reopened, the unit is
       written to the same PPA, and the late RELOC matches and installs stale
       data.
     - 3,306,279
     - ``model_erase_waits_relocation.txt``
   * - 2
     - Read snapshot in the erase gate. A READ looks up the unit, a TRIM takes the
       count to zero, the victim is erased, and the die read returns erased data.
     - 11,097
     - ``model_erase_waits_reads.txt``
   * - 3
     - Durable pointer in the erase gate. The TRIM that took the count to zero is
       not durable when the victim is erased, and after a cut mount maps the unit
       into the erased page.
     - 3,475
     - ``model_erase_waits_durable.txt``
   * - 4
     - J sampled after CLEAN. A TRIM and a WRITE land between the CLEAN and the
       label, the segment lacks them and replay skips their records, so the
       mounted count disagrees with the map.
     - 159,542
     - ``model_map_label_before_clean.txt``
   * - 5
     - Programming the map segment at the head of the copy's end. The segment
       holds a TRIM whose record was appended later and lost in the cut, so the
       mounted count disagrees with the map.
     - 3,828
     - ``model_map_item_waits_pipeline.txt``
   * - 6
     - FLUSH trusting its own journal unit. The unit holding the FLUSH-covered
       TRIM is still in flight, and mount returns the data that the TRIM
       replaced.
     - 19,283
     - ``model_flush_durable_pointer.txt``
   * - 7
     - Programming before the open record is durable. After a cut the
       superblock is FREE again and its first page is programmed twice.
     - 936
     - ``model_open_record_durable.txt``
   * - 8
     - Victim with an outstanding program. GC selects a superblock whose only
       unit is mapped but not yet counted and erases it, and a READ finds the
       erased page.
     - 7,338
     - ``model_victim_no_open_program.txt``
   * - 9
     - Append order per map index. A TRIM appends before the RELOC whose CAS it
       followed, and the count of the relocation target goes below zero.
     - 10,840
     - ``model_journal_order_per_index.txt``
   * - 10
     - Replay up to the first gap. Mount applies a record after a missing one,
       and a count leaves its range.
     - 2,774
     - ``model_replay_stops_at_gap.txt``
   * - 11
     - Journal credit before the map operation. A TRIM waits for log space
       after its map write while the checkpoint drain waits for the TRIM, so
       nothing moves.
     - 4,616
     - ``model_journal_credit.txt``

.. list-table:: Pipeline model variants
   :header-rows: 1

   * - Variant
     - Rule dropped and failure found
     - States
     - Test case
   * - 1
     - Tag forwarding. A CAS to the evicted line, accepted in the cycle of the
       eviction, hits the stale tag and its update is lost to the refill.
     - 28,155
     - ``model_mapc_tag_forward.txt``
   * - 2
     - Data forwarding. A CAS right behind a read-modify-write of the same
       word reads the word before that write.
     - 3,187
     - ``model_mapc_data_forward.txt``
   * - 3
     - Fill after write-back. The refill of an evicted dirty line reads DRAM
       before the write-back lands, and the CAS sees the old value.
     - 127,636
     - ``model_mapc_fill_after_writeback.txt``
   * - 4
     - Victim in use. A miss evicts the way whose replayed request is in the
       data stage, and that update is lost.
     - 96,380
     - ``model_mapc_victim_in_use.txt``

Two further faults were found while the models were written and are not kept
as variants. The replay path first entered the tag stage, where a request
stalled on a full merge queue blocked it forever (rule 15, test case
``model_mapc_replay_priority.txt``). Freeing an MSHR at its fill did not break
order in this micro-architecture, because replays already take the data stage
ahead of every new request. Rule 16 is kept so that the order does not depend on
that priority.

What the models leave out
-------------------------

The state spaces of the sizes first planned (2 logical units, superblocks of 2
units, and lookups as a third operation in the cache) did not finish within five
minutes on the shared machine, so both models were cut down:

* the message model has one logical unit and superblocks of one unit, so it
  does not show a victim with part of its units valid, nor records of two
  indexes interleaved.
* both design runs are bounded (30 steps and 8 cycles); a fault that needs a
  longer trace is not excluded, which is why the message model also starts
  from a written, checkpointed superblock.
* the progress property (from every state, every operation can complete) is
  in both files under ``CHECK_PROGRESS``, but it is switched off in the bounded
  runs, where it cannot be judged; only Rumur's deadlock check runs.
* FLUSH is issued only while no WRITE or TRIM is in flight, so its wait for
  earlier commands (an mw_cmd rule) is not modelled.
* superblock close records, the bitmap, bad blocks, program and erase failures,
  parity, the partition state item and SEQ_APPEND pointers are not modelled.
* a journal unit holds one record, and the mount epoch is modelled only by
  dropping every record after the first gap at mount.
* the pipeline model has one word per line, binary values, and a fixed
  replacement choice (lowest free way, else lowest way not in use), and its
  requests come from one port, so arbitration between clients and CLEAN are not
  modelled.
* mw_blk's count read-modify-write with forwarding is not modelled.

Counterexamples and their tests
-------------------------------

Every counterexample that the built units can express is replayed as a
directed case in the unit testbench of the unit that must prevent it, and is
checked there against the testbench's own reference model. You run them with
``make unit U=<unit>``, and each case prints one line starting with
``directed:`` when it passes. A case also fails when its stimulus did not reach
the collision it was written for, for example when the victim was not the
expected line or when no request met the replay.

The map cache blocks the next request for one cycle after every modifying
operation instead of forwarding the data stage write. Note that the map cache
cases therefore see their second request two cycles after the first. The tag
forwarding case also runs with a READ as the evicting miss, because a READ
leaves no bubble and the next lookup then reads its tags in the cycle of the
eviction.

The erase-gate and victim cases run at the top level against the die ports.
Every GC test also checks, at each ERASE header of a data superblock, that no
GC copy from it waits for its program, no host READ of it is unanswered and the
durable pointer has passed the record that emptied it, and at each GC read that
no program into the superblock is outstanding. The cases that need the
checkpoint, mount or replay wait for those units. A case marked "partly" has
its built part covered and its remaining part listed with the unit it needs.

.. list-table:: Counterexamples and the tests that cover them
   :header-rows: 1
   :widths: 26 34 40

   * - Case file
     - What it shows
     - Test
   * - ``model_mapc_tag_forward.txt``
     - A lookup right behind the miss that evicts its line must miss, and
       its fill must wait for the write-back.
     - ``tb_mapc``, ``case_tag_forward``.
   * - ``model_mapc_data_forward.txt``
     - A CAS right behind a modify of the same word sees the modified word.
     - ``tb_mapc``, ``case_data_forward``. The case also checks that each
       request behind a modify is accepted exactly two cycles later.
   * - ``model_mapc_fill_after_writeback.txt``
     - The refill of an evicted dirty line waits for its write response.
     - ``tb_mapc``, ``case_fill_after_writeback``. The write response of the
       line is held for 100 cycles, and a read burst of the line before it is
       an error.
   * - ``model_mapc_victim_in_use.txt``
     - A miss never evicts the way of a filled line whose replays are
       pending or in the data stage.
     - ``tb_mapc``, ``case_victim_in_use``, and a check on every cycle of the
       whole test that no evicted way has a replay entering or a data stage
       write.
   * - ``model_mapc_replay_priority.txt``
     - Replays of a filled line go ahead of a request held back by a full
       merge queue.
     - ``tb_mapc``, ``case_replay_priority``. All 32 merge entries are filled
       on one line, and the answers of the line are checked in arrival order.
   * - ``model_journal_order_per_index.txt``
     - The records of one map index follow the order of its map operations.
     - Partly. ``tb_upd``, ``case_order_per_index`` covers two updates of one
       index back to back with the first a slow miss, and a chain check of
       old and new locations per index. The mount after the cut needs mount
       and replay in mw_jrnl.
   * - ``model_journal_credit.txt``
     - A map operation must not wait for journal space after it has been
       performed.
     - Partly. ``tb_upd``, ``case_journal_hold`` holds the journal sink for
       600 cycles with updates in flight and checks that everything completes
       in order. The reservation of journal space freed by a checkpoint needs
       the checkpoint.
   * - ``model_flush_durable_pointer.txt``
     - The durable pointer waits for an earlier journal unit that finishes
       after a later one, and FLUSH waits for the durable pointer.
     - Partly. ``tb_jrnl``, ``case_unit_out_of_order`` covers the durable
       pointer. ``tb_cmd`` checks at every FLUSH completion that the durable
       pointer has reached the head of the FLUSH. The top-level test
       ``flush_r1_delayed_journal`` holds the earlier unit at the die model,
       then cuts power and mounts (failing until mount is built).
   * - ``model_open_record_durable.txt``
     - No program into a superblock is issued before its open record is
       durable.
     - Partly. ``tb_alloc`` checks every program request against the durable
       pointer of its journal stub, which lags each record by 30 to 400
       cycles ("program to superblock before its open record is durable").
       The top-level test ``model_open_record_durable`` holds every journal
       program, checks that no host program is issued, cuts power, mounts
       and refills (failing until mount is built).
   * - ``model_erase_waits_durable.txt``
     - The erase gate waits for the durable pointer past the zero record.
     - Partly. ``model_erase_waits_durable`` trims the last unit of a closed
       superblock while journal units close only after a PAD_TIMEOUT of 40,000
       cycles, so GC picks the empty victim before the TRIM record is durable.
       The test fails when the victim is not seen empty in the window before
       that record is durable, or when its ERASE header comes before the
       durable pointer has passed the record. The cut and mount need mount.
   * - ``model_erase_waits_reads.txt``
     - The erase gate waits for host reads in flight at zero.
     - ``model_erase_waits_reads``. The die model holds back the answer of the
       host READ of A while the die goes on with other work. A is trimmed and
       the TRIM made durable, and the host opens a superblock so that GC picks
       the empty victim. No ERASE of the victim may reach the die port while
       the READ is unanswered.
   * - ``model_erase_waits_relocation.txt``
     - The erase gate waits for relocations issued from the victim.
     - ``model_erase_waits_relocation`` (one unit) and ``gc_r5_aba`` (four).
       The GC copy waits in a partly assembled GC program while A is trimmed,
       written again and made durable, so the relocation is the only open
       condition of the gate. No ERASE of the victim may come before the
       program that holds the copy is answered, no RELOC may commit, and the
       host then writes A into the reused victim, at its old PPA when the
       reopened victim has not passed that place.
   * - ``model_victim_no_open_program.txt``
     - A superblock becomes a victim only with no program outstanding.
     - ``model_victim_no_open_program``. The die model holds back the answer of
       the last program of S, whose other units are all trimmed, while the
       host brings the free count to GC_START. S must read OPEN in the window
       and get no GC read or ERASE until that answer.
   * - ``model_map_label_before_clean.txt``
     - A map segment is labelled with the head sampled before its CLEAN.
     - Partly. The top-level test ``model_map_label_before_clean`` trims and
       rewrites the unit until a copy of its segment reaches flash, then cuts
       power and mounts (failing until mount is built). The ports cannot
       place the TRIM between the CLEAN and the copy, so that depends on the
       traffic.
   * - ``model_map_item_waits_pipeline.txt``
     - A map segment waits for the records of updates that performed their
       map operation during the copy.
     - Partly. The top-level test ``model_map_item_waits_pipeline`` ends each
       step with a TRIM of the unit and cuts power as soon as a copy of its
       segment reaches flash (failing until mount is built). The append
       cannot be stalled from the ports.
   * - ``model_replay_stops_at_gap.txt``
     - Mount replay stops at the first missing journal unit.
     - The top-level test ``model_replay_stops_at_gap`` holds the journal
       unit of the first rewrite at the die model, lets the next one finish,
       cuts power and requires the flushed data after the mount (failing
       until mount is built).
