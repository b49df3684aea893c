// Mount of the whole map index range

localparam int unsigned MapSegments = 1 << 20;
localparam longint unsigned DirMapSlots = ScratchBase + 64'h100_0000;

// Partition 0 starts at map index 0 and partition 1 ends at 2^30 - 1, so the
// directory's map slots run from the first segment to the last. The testbench
// holds the map sparsely, so the capacity is what the small geometry gives.
function automatic tb_cfg_t full_map_cfg();
  tb_cfg_t c = small_cfg();
  tb_cfg_t fitted;
  c.ckpt_rate = 8;
  fitted = fit_space_bound(c);
  c.part_map_base[1] = (1 << 30) - int'(capacity_at(fitted, 1, fitted.part_op[1]));
  return c;
endfunction

// Write chunks at the start, middle and end of each partition
task automatic write_spread(int unsigned gen_chunks);
  for (int p = 0; p < 2; p++) begin
    int unsigned cap = hst.part_capacity[p];
    for (int unsigned i = 0; i < gen_chunks; i++) begin
      hst.write(p, 32 * i, 32);
      hst.write(p, cap / 2 + 32 * i, 32);
      hst.write(p, cap - 32 * (i + 1), 32);
    end
  end
  hst.flush();
  hst.drain();
endtask

task automatic check_map_slot(int segment, string what);
  bit [127:0] slot;
  tb_dram_rd128(DirMapSlots + 16 * longint'(segment), slot);
  if (!slot[31]) tb_error($sformatf("%s: map segment %0d has no copy in the directory", what, segment));
endtask

// Flush, cut and mount with the map at both ends of the index range, then
// read back every written unit
task automatic test_mount_full_map();
  tb_cfg_t c = full_map_cfg();
  int unsigned top_segment;
  bit ok;
  bring_up(c);
  top_segment = (cfg.part_map_base[1] + hst.part_capacity[1] - 1) / 1024;
  tb_note($sformatf("partition 1 holds map indexes %0d to %0d, segments %0d to %0d", cfg.part_map_base[1],
                    cfg.part_map_base[1] + hst.part_capacity[1] - 1, cfg.part_map_base[1] / 1024, top_segment));
  if (top_segment != MapSegments - 1) tb_error($sformatf("last segment %0d, not the top of the map", top_segment));

  tb_note("writing both ends and the middle of each partition");
  write_spread(4);
  complete_round(0);
  tb_note("rewriting the top chunk after the round");
  write_spread(1);
  power_cut(2000, "after a flushed write at both ends of the map");

  tb_note("mounting");
  mount_and_check(hst.part_capacity[1] > hst.part_capacity[0] ? hst.part_capacity[1] : hst.part_capacity[0],
                  "mount_full_map", ok, 1);
  if (!ok) return;
  check_map_slot(0, "mount_full_map");
  check_map_slot(top_segment, "mount_full_map");
  $display("MEASURE mount_full_map: mount took %0d cycles, map segments %0d and %0d to %0d, %0d units read back",
           mount_cycles, cfg.part_map_base[0] / 1024, cfg.part_map_base[1] / 1024, top_segment, back_gen.size());
endtask

task automatic run_mount_full_test(string name, output bit found);
  found = 1;
  case (name)
    "mount_full_map": test_mount_full_map();
    default: found = 0;
  endcase
endtask
