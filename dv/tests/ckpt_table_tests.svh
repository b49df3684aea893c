// Superblock table copies under GC

// Metadata in superblocks 0 to 6 and partition 0 in eight superblocks of 48
// units from first on, on two single-die channels of four TLC pages. The
// disabled partition sits on the superblock after them, outside both ranges.
function automatic tb_cfg_t table_cfg(int first);
  tb_cfg_t c = small_cfg();
  c.dies = 1;
  c.pages = 4;
  c.blocks = first + 9;
  c.meta_first = 0;
  c.meta_last = 6;
  c.part_enable = '{1, 0};
  c.part_first = '{first, first + 8};
  c.part_last = '{first + 7, first + 8};
  c.part_op = '{0, 0};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  return c;
endfunction

// Rounds of a fresh format, a fill of the capacity and random overwrites of 1
// to 4 units with reads among them. Four kinds of round take turns: plain,
// slow journal programs with failed host programs, failed host programs alone
// and slow journal programs alone. The checkpoint table check judges every
// superblock table copy against the journal, strictly here.
task automatic test_ckpt_table_exact();
  tb_cfg_t c;
  int rounds = 2;
  int commands = 350;
  int unsigned copies_before;
  int unsigned near_before;
  int unsigned erases_before;
  int unsigned mismatches_before;
  longint unsigned fails_before;
  longint unsigned erases_seen = 0;
  bit stop;
  bit slow_journal;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("COMMANDS=%d", commands));
  strict_rule["ckpt_table"] = 1;
  gc_fast_flash();

  for (int round = 0; round < rounds; round++) begin
    int capacity;

    // Stop the completion poller before the next round clears DRAM
    if (round != 0) begin
      hst.running = 0;
      wait_cycles(1);
    end

    // Place the partition at the end of the first table segment in every other
    // round, so that the copy's 256 lookups reach its superblocks last
    c = table_cfg(round % 2 == 1 ? 247 : 7);
    bring_up(c);
    capacity = int'(hst.part_capacity[0]);
    copies_before = table_sbt_checked;
    near_before = table_near_events;
    erases_before = table_erase_records;
    mismatches_before = table_mismatches;
    fails_before = stat_prog_fails;

    // Fail about one host program in 300 in rounds 1 and 2 of every four
    slow_journal = round % 4 == 1 || round % 4 == 3;
    prog_fail_permille = round % 4 == 1 || round % 4 == 2 ? 3 : 0;
    prog_fail_kind = OobHost;
    prog_fail_one_die = 1;
    tb_note($sformatf("%s round %0d: superblocks %0d to %0d, capacity %0d units, OP_PCT %0d, program failures %0d per mille, journal programs held %0d",
                      test_name, round, cfg.part_first[0], cfg.part_last[0], capacity, cfg.part_op[0],
                      prog_fail_permille, slow_journal));

    // Fill, then overwrite and read at random
    fill_range(0, 0, capacity);
    stop = 0;
    fork
      if (slow_journal) table_slow_journal(stop);
      begin
        for (int done = 0; done < commands; done += 50) begin
          random_traffic(50, capacity, 4, 65, 25, 0, 5);
          if (errors != 0) break;
        end
        stop = 1;
      end
    join
    hst.flush();
    gc_drain();
    prog_fail_permille = 0;

    // Compare the window only once GC has stopped moving units
    wait_gc_idle();
    check_superblocks();
    erases_seen += table_erase_records - erases_before;
    tb_note($sformatf("%s round %0d: %0d table copies judged, %0d with a superblock record near the label, %0d SB_ERASE records, %0d program failures, %0d mismatches",
                      test_name, round, table_sbt_checked - copies_before, table_near_events - near_before,
                      table_erase_records - erases_before, stat_prog_fails - fails_before, table_mismatches - mismatches_before));
    if (errors != 0) break;
  end

  // A passing run must have judged copies while GC erased
  if (errors == 0 && table_sbt_checked < 10 * rounds)
    tb_error($sformatf("only %0d superblock table copies judged in %0d rounds", table_sbt_checked, rounds));
  if (errors == 0 && erases_seen < 20 * rounds)
    tb_error($sformatf("only %0d SB_ERASE records in %0d rounds", erases_seen, rounds));
  if (errors == 0 && table_pending.size() != 0)
    tb_error($sformatf("%0d table copies still wait for their records at the end", table_pending.size()));
  $display("MEASURE %s: %0d rounds, %0d table copies judged (%0d entries), %0d with a superblock record near the label, %0d SB_ERASE records, %0d mismatches",
           test_name, rounds, table_sbt_checked, table_entries_checked, table_near_events, erases_seen, table_mismatches);
endtask

// Hold every journal program at its die for a while, again and again, so
// that the ring fills and superblock records wait for journal space
task automatic table_slow_journal(ref bit stop);
  while (!stop) begin
    wait_cycles(8_000 + $urandom % 8_000);
    if (stop) break;
    hold_release = 0;
    hold_count = -1;
    hold_kind = OobJournal;
    wait_cycles(2_000 + $urandom % 4_000);
    hold_release = 1;
    hold_kind = 0;
    hold_count = 0;
  end
endtask

task automatic run_ckpt_table_test(string name, output bit found);
  found = 1;
  case (name)
    "ckpt_table_exact": test_ckpt_table_exact();
    "ckpt_table_exact_long": test_ckpt_table_exact();
    default: found = 0;
  endcase
endtask
