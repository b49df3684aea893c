// Power-fail and recovery tests

// Metadata log under traffic. Three metadata superblocks with two good members
// each hold 256 units apiece, so the log must erase and reuse them. Small
// partitions keep a checkpoint round at 57 items.
task automatic test_ckpt_log_wrap();
  tb_cfg_t c = small_cfg();
  int erases_start;
  int meta_erases;
  c.meta_first = 61;
  c.meta_last = 63;
  c.part_first = '{0, 10};
  c.part_last = '{9, 19};
  c.ckpt_rate = 15;
  for (int sb = 61; sb <= 63; sb++)
    for (int ch = 0; ch < 2; ch++)
      for (int d = 0; d < 2; d++)
        for (int p = 0; p < 2; p++)
          if (ch != 0 || d != 0) factory_bad[block_key(ch, d, p, sb)] = 1;
  bring_up(c);
  erases_start = stat_erases;
  for (int batch = 0; batch < 120 && (stat_erases - erases_start) < 4; batch++) begin
    random_traffic(40, 1024, 8, 60, 30, 5, 5);
    hst.drain();
    tb_note($sformatf("batch %0d: %0d metadata erases, %0d journal records", batch, stat_erases - erases_start,
                      jrnl_records));
  end
  meta_erases = stat_erases - erases_start;
  for (int p = 0; p < 2; p++)
    for (int lba = 0; lba < 1024; lba += 64) hst.read(p, lba, 64);
  hst.drain();
  check_superblocks();
  tb_note($sformatf("%0d metadata superblock erases, %0d map segments with %0d entries checked", meta_erases,
                    ckpt_map_checked, ckpt_entries_checked));
  if (ckpt_map_checked == 0 || ckpt_entries_checked == 0) tb_error("no map segment checked");
  if (meta_erases < 4) tb_error($sformatf("metadata range reclaimed only %0d times", meta_erases));
endtask

task automatic run_recovery_test(string name, output bit found);
  found = 1;
  case (name)
    "ckpt_log_wrap": test_ckpt_log_wrap();
    default: found = 0;
  endcase
endtask
