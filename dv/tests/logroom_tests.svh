// Metadata log room around the end of a mount

localparam int unsigned LogroomColdUnits = 150;

// A mount that collects a large RETIRING superblock appends many records
// between the end of its hold and READY. The checkpoint runs in that window,
// so items labelled above the restart sequence G reach flash before READY.
task automatic test_mount_window_ckpt();
  int unsigned window = 1024;
  longint restart_seq = -1;
  longint unsigned first_journal = 0;
  int journals = 0;
  int copies = 0;
  int late = 0;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();

  // Fill most of a cold superblock and leave its last row unfinished
  for (int unsigned lba = 0; lba < LogroomColdUnits; lba += 10) hst.write(0, lba, 10, HintCold);
  hst.flush();
  hst.drain();
  power_cut(-1, "cold superblock with an unfinished row");

  // Record the metadata units from the start of the mount
  metadata_oob.delete();
  metadata_cycle.delete();
  metadata_watch = 1;
  mount_block(ok);
  metadata_watch = 0;
  if (!ok) return;

  // Find G as the first record of the earliest journal unit of the new epoch
  foreach (metadata_oob[i]) begin
    if (metadata_cycle[i] >= mount_ready_cycle || metadata_oob[i].kind != OobJournal) continue;
    journals++;
    if (restart_seq < 0 || longint'(metadata_oob[i].word) < restart_seq) restart_seq = longint'(metadata_oob[i].word);
    if (first_journal == 0) first_journal = metadata_cycle[i];
  end
  if (restart_seq < 0) begin
    tb_error("no journal unit reached the die ports between the restart and READY");
    return;
  end

  // Count the copies before READY, and those of items started after the hold
  foreach (metadata_oob[i]) begin
    if (metadata_cycle[i] >= mount_ready_cycle || metadata_oob[i].kind == OobJournal) continue;
    copies++;
    if (longint'(metadata_oob[i].word) > restart_seq) late++;
  end
  tb_note($sformatf("between the restart and READY: %0d journal units from G = %0d, %0d checkpoint units, %0d labelled above G, %0d cycles from the first journal unit to READY",
                    journals, restart_seq, copies, late, mount_ready_cycle - first_journal));
  if (late == 0)
    tb_error($sformatf("no checkpoint unit labelled above G = %0d reached the die ports before READY, with %0d journal units written after the hold",
                       restart_seq, journals));

  // Read the window back and restore the models
  read_back(window, "mount_window_ckpt");
  check_replay_prefix("mount_window_ckpt");
  restore_models("mount_window_ckpt");
  $display("MEASURE mount_window_ckpt: %0d journal units and %0d checkpoint units before READY, %0d of them labelled above G",
           journals, copies, late);
endtask

task automatic run_logroom_test(string name, output bit found);
  found = 1;
  case (name)
    "mount_window_ckpt": test_mount_window_ckpt();
    default: found = 0;
  endcase
endtask
