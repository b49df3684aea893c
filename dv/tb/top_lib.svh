// Top testbench library: bring-up, checks and stimulus

typedef struct {
  int channels;
  int dies;
  int planes;
  int blocks;
  int pages;
  int meta_first;
  int meta_last;
  bit part_enable[2];
  bit part_seq[2];
  int part_first[2];
  int part_last[2];
  int part_op[2];
  int part_map_base[2];
  int gc_start;
  int gc_reserve;
  int pad_timeout;
  int retry_max;
  int min_members;
  int ckpt_rate;
  bit part_policy[2];
  int bucket_shift;
  int pace_limit;
  int wl_threshold;
  bit keep_op;
} tb_cfg_t;

tb_cfg_t cfg;
int unsigned formats;
bit stop_progress;

// Small geometry: 2 channels, 2 dies, 2 planes, 64 blocks of 64 pages
function automatic tb_cfg_t small_cfg();
  tb_cfg_t c;
  c.channels = 2;
  c.dies = 2;
  c.planes = 2;
  c.blocks = 64;
  c.pages = 64;
  c.meta_first = 59;
  c.meta_last = 63;
  c.part_enable = '{1, 1};
  c.part_seq = '{0, 0};
  c.part_first = '{0, 30};
  c.part_last = '{29, 58};
  c.part_op = '{7, 7};
  c.part_map_base = '{0, 32'h0010_0000};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 512;
  c.retry_max = 3;
  c.min_members = 2;
  c.ckpt_rate = 1;
  c.part_policy = '{0, 0};
  c.bucket_shift = 14;
  c.pace_limit = 4096;
  c.wl_threshold = 256;
  c.keep_op = 0;
  return c;
endfunction

// Full die count: 8 channels x 4 dies x 2 planes, few blocks and pages. A
// partition of six superblocks holds the space bound at no OP_PCT, so the
// metadata range takes a block of its own.
function automatic tb_cfg_t wide_cfg();
  tb_cfg_t c = small_cfg();
  c.channels = 8;
  c.dies = 4;
  c.blocks = 19;
  c.pages = 16;
  c.meta_first = 14;
  c.meta_last = 18;
  c.part_first = '{0, 7};
  c.part_last = '{6, 13};
  return c;
endfunction

// Capacity of a partition at a given OP_PCT, in the block's own rounding
function automatic longint unsigned capacity_at(tb_cfg_t c, int p, int op);
  longint unsigned members = c.channels * c.dies * c.planes;
  longint unsigned nominal = longint'(c.part_last[p] - c.part_first[p] + 1) * (members - 1) * c.pages * 4;
  return (nominal * (100 - op) * 41943) >> 22;
endfunction

// Superblocks the space bound keeps whole: the four open ones and GC_START free ones
function automatic int bound_whole_sbs(tb_cfg_t c);
  return 4 + c.gc_start;
endfunction

// Space bound: the spare holds the open superblocks, GC_START free ones and
// MIN_GAIN units on every other superblock. GC_START below 2 never holds it.
function automatic bit space_bound_holds(tb_cfg_t c, int p, int op);
  longint members = c.channels * c.dies * c.planes;
  longint sb_units = (members - 1) * c.pages * 4;
  longint min_gain = members * 4;
  longint spare_sbs = longint'(c.part_last[p] - c.part_first[p] + 1) - bound_whole_sbs(c);
  if (c.gc_start < 2 || spare_sbs <= 0) return 0;
  return spare_sbs * (sb_units - min_gain) >= longint'(capacity_at(c, p, op));
endfunction

// Smallest OP_PCT the bound accepts, or -1 when none up to 99 does
function automatic int space_op_min(tb_cfg_t c, int p);
  for (int op = 0; op <= 99; op++) if (space_bound_holds(c, p, op)) return op;
  return -1;
endfunction

// OP_PCT written for a partition: the test's own value unless the bound needs
// more. A test of the refusal sets keep_op to write its value as it stands.
function automatic int op_used(tb_cfg_t c, int p);
  int least;
  if (c.keep_op || !c.part_enable[p]) return c.part_op[p];
  least = space_op_min(c, p);
  return least > c.part_op[p] ? least : c.part_op[p];
endfunction

function automatic int unsigned capacity_of(tb_cfg_t c, int p);
  if (!c.part_enable[p]) return 0;
  return int'(capacity_at(c, p, c.part_op[p]));
endfunction

// Partitions whose OP_PCT, as written, the bound refuses
function automatic logic [1:0] space_refusals(tb_cfg_t c);
  logic [1:0] refused = '0;
  for (int p = 0; p < 2; p++) refused[p] = c.part_enable[p] && !space_bound_holds(c, p, c.part_op[p]);
  return refused;
endfunction

// Raise each partition to its space bound and log the OP_PCT used
function automatic tb_cfg_t fit_space_bound(tb_cfg_t c);
  tb_cfg_t fitted = c;
  for (int p = 0; p < 2; p++) begin
    int least;
    if (!c.part_enable[p]) continue;
    least = space_op_min(c, p);
    fitted.part_op[p] = op_used(c, p);
    if (least < 0 && !c.keep_op)
      tb_error($sformatf("partition %0d: %0d superblocks with GC_START %0d hold the space bound at no OP_PCT", p,
                         c.part_last[p] - c.part_first[p] + 1, c.gc_start));
    tb_note($sformatf("partition %0d: OP_PCT %0d used (test asked %0d, space bound needs %0d)%s", p,
                      fitted.part_op[p], c.part_op[p], least, c.keep_op ? string'(", kept as asked") : string'("")));
  end
  return fitted;
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(negedge clk);
endtask

// Reset the block, the DRAM slaves and the channel models together
task automatic reset_dut(int hold = 10);
  @(negedge clk);
  hif.rst_n = 1'b0;
  hif.axil_req = '0;
  regs.busy = 0;
  programs_in_flight.delete();
  gc_src_of_addr.delete();
  victim_logged.delete();
  repeat (hold) @(negedge clk);
  hif.rst_n = 1'b1;
endtask

task automatic poll_status(int bit_index, bit value, int limit, string what);
  logic [31:0] status;
  int n = 0;
  do begin
    regs.rd(RegStatus, status);
    if (status[bit_index] == value) return;
    wait_cycles(20);
    n += 20;
  end while (n < limit);
  tb_error($sformatf("%s: STATUS=%h after %0d cycles", what, status, n));
endtask

// Geometry, bases, policy and partitions, written while the block is disabled
task automatic write_config(tb_cfg_t c);
  regs.wr(RegGeometry, c.channels | (c.dies << 4) | (c.planes << 8));
  regs.wr(RegBlocks, c.blocks);
  regs.wr(RegPages, c.pages | (c.pages << 16));
  regs.wr(RegSqBaseLo, SqBase[31:0]);
  regs.wr(RegSqBaseHi, SqBase[39:32]);
  regs.wr(RegCqBaseLo, CqBase[31:0]);
  regs.wr(RegCqBaseHi, CqBase[39:32]);
  regs.wr(RegMapBaseLo, MapBase[31:0]);
  regs.wr(RegMapBaseHi, MapBase[39:32]);
  regs.wr(RegBitmapBaseLo, BitmapBase[31:0]);
  regs.wr(RegBitmapBaseHi, BitmapBase[39:32]);
  regs.wr(RegScratchBaseLo, ScratchBase[31:0]);
  regs.wr(RegScratchBaseHi, ScratchBase[39:32]);
  regs.wr(RegMetaSb, c.meta_first | (c.meta_last << 16));
  regs.wr(RegGcStart, c.gc_start);
  regs.wr(RegGcReserve, c.gc_reserve);
  regs.wr(RegPadTimeout, c.pad_timeout);
  regs.wr(RegRetryMax, c.retry_max);
  regs.wr(RegMinMembers, c.min_members);
  regs.wr(RegCkptRate, c.ckpt_rate);
  regs.wr(RegBucketShift, c.bucket_shift);
  regs.wr(RegPaceLimit, c.pace_limit);
  regs.wr(RegWlThreshold, c.wl_threshold);
  for (int p = 0; p < 2; p++) begin
    regs.wr(RegPartCfg + PartStride * p, part_cfg_word(c, p));
    regs.wr(RegPartSb + PartStride * p, c.part_first[p] | (c.part_last[p] << 16));
    regs.wr(RegPartMapBase + PartStride * p, c.part_map_base[p]);
  end
endtask

// Configure, enable and format; fresh starts a new flash and DRAM
task automatic bring_up(tb_cfg_t c, bit fresh = 1);
  logic [31:0] value;
  logic [1:0] resp;
  longint unsigned start;
  c = fit_space_bound(c);
  cfg = c;
  geo_channels = c.channels;
  geo_dies = c.dies;
  geo_planes = c.planes;
  geo_blocks = c.blocks;
  geo_pages = c.pages;
  for (int p = 0; p < 2; p++) begin
    part_sb_first[p] = c.part_first[p];
    part_sb_last[p] = c.part_last[p];
  end
  meta_sb_first = c.meta_first;
  meta_sb_last = c.meta_last;
  gc_watch = 0;
  foreach (desc_fetches[i]) desc_fetches[i].delete();
  host_prog_cycle.delete();
  if (fresh) begin
    tb_dram_reset(int'(seed));
    tb_nand_reset();
    flash_epoch++;
  end
  reset_dut();
  hst.running = 0;
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");

  // factory bad blocks: key = member * 2048 + block
  foreach (factory_bad[key])
    if (key % 2048 < c.blocks) regs.wr(RegBbtEntry, 32'h8000_0000 | ((key / 2048) << 16) | (key % 2048));

  write_config(c);

  // the completion ring must not hold stale phase bits
  tb_dram_fill64(CqBase, CqEntryBytes * RingEntries, 0);
  mdl_format();
  sbt_format(c);
  seq_seen.delete();
  jrnl_seq_of.delete();
  jrnl_ring_reset();
  grown_bad.delete();
  retired_block.delete();
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);

  // Check a refusal by the space bound and leave the block disabled
  if (space_refusals(c) != '0) begin
    check_space_refusal(c, resp);
    return;
  end

  if (resp != 2'b00 && !ml2_rule_holds(c))
    tb_error($sformatf("enable with format refused, and the metadata range %0d to %0d breaks the rules of FORMAT",
                       c.meta_first, c.meta_last));
  else if (resp != 2'b00) tb_error("enable with format refused");

  // End the test at a refused format, which leaves nothing to run
  if (resp != 2'b00) finish_test();
  regs.rd(RegStatus, value);
  if (!value[StatusEnabled]) tb_error($sformatf("STATUS=%h after enable", value));
  if (value[StatusSpaceError+:2] != 2'b00) tb_error($sformatf("STATUS=%h after enable, SPACE_ERROR set", value));
  start = cycle;
  poll_status(StatusReady, 1, 2_000_000, "format");
  formats++;
  mdl_sbt_formatting(0);
  tb_note($sformatf("format finished in %0d cycles", cycle - start));
  regs.rd(RegIrqStatus, value);
  if (!value[IrqFormatDone]) tb_error($sformatf("IRQ_STATUS=%h after format", value));
  regs.wr(RegIrqStatus, 32'hffff_ffff);

  hst.reset_state();
  hst.shadow.delete();
  hst.flushed_below = 0;
  stale_gc_programs.delete();
  model_stale = 0;
  ckpt_map_done.delete();
  ckpt_on_flash.delete();
  rec_gens.delete();
  for (int p = 0; p < 2; p++) begin
    hst.part_map_base[p] = c.part_map_base[p];
    hst.part_enabled[p] = c.part_enable[p];
    hst.part_seq[p] = c.part_seq[p];
    hst.part_wptr[p] = 0;
    regs.rd(RegPartCapacity + PartStride * p, value);
    hst.part_capacity[p] = value;
    if (value != capacity_of(c, p))
      tb_error($sformatf("PART_CAPACITY[%0d]=%0d, expected %0d", p, value, capacity_of(c, p)));
  end
  hst.running = 1;
  check_superblocks(1);
  gc_watch = 1;
endtask

// ENABLE refused with SLVERR, the partitions named in SPACE_ERROR and the
// capacities still computed
task automatic check_space_refusal(tb_cfg_t c, logic [1:0] resp);
  logic [31:0] value;
  logic [1:0] refused = space_refusals(c);
  regs.rd(RegStatus, value);
  if (resp != 2'b10 || value[StatusEnabled] || !value[StatusConfigError] || value[StatusSpaceError+:2] != refused)
    tb_error($sformatf("enable below the space bound: resp %0d STATUS=%h, expected SLVERR and SPACE_ERROR %b", resp,
                       value, refused));
  for (int p = 0; p < 2; p++) begin
    regs.rd(RegPartCapacity + PartStride * p, value);
    if (value != capacity_of(c, p))
      tb_error($sformatf("PART_CAPACITY[%0d]=%0d after the refusal, expected %0d", p, value, capacity_of(c, p)));
  end
  tb_note($sformatf("enable refused by the space bound, SPACE_ERROR %b", refused));
endtask

// Raise OP_PCT to the space bound here too, so a test that enables again with its
// own configuration writes the value that bring-up used
function automatic logic [31:0] part_cfg_word(tb_cfg_t c, int p);
  return c.part_enable[p] | (c.part_seq[p] << 1) | (c.part_policy[p] << 2) | (op_used(c, p) << 8);
endfunction

// Data units of a superblock: four per plane page of every good member but one
function automatic int sb_capacity(int sb);
  return cfg.pages * 4 * ($countones(expected_mask(sb, 0)) - 1);
endfunction

// Start the superblock model from the format's result
function automatic void sbt_format(tb_cfg_t c);
  mdl_sbt_format(c.bucket_shift, c.wl_threshold);
  mdl_sbt_rules(c.channels * c.dies * c.planes, c.pages, c.gc_reserve, int'(space_rules_strict));
  mdl_sbt_formatting(1);
  victim_log.delete();
  victim_cycle.delete();
  victim_logged.delete();
  gc_reads = 0;
  gc_read_units = 0;
  gc_programs = 0;
  gc_program_units = 0;
  gc_erases = 0;
  gc_uncorrectable_units = 0;
  for (int p = 0; p < 2; p++) begin
    mdl_sbt_part(p, int'(c.part_enable[p]), c.part_first[p], c.part_last[p], int'(c.part_policy[p]));
    if (!c.part_enable[p]) continue;
    for (int sb = c.part_first[p]; sb <= c.part_last[p]; sb++)
      mdl_sbt_init(sb, c.pages * 4 * ($countones(expected_mask(sb, 0)) - 1), int'(format_state(sb) == "BAD"));
  end
endfunction

// Mask of the members of a superblock that exist and are not factory bad,
// and with with_grown also without the members whose erase failed
function automatic logic [63:0] expected_mask(int sb, bit with_grown = 1);
  logic [63:0] mask = '0;
  for (int ch = 0; ch < cfg.channels; ch++)
    for (int d = 0; d < cfg.dies; d++)
      for (int p = 0; p < cfg.planes; p++)
        if (!factory_bad.exists(block_key(ch, d, p, sb)) &&
            !(with_grown && (grown_bad.exists(block_key(ch, d, p, sb)) || retired_block.exists(block_key(ch, d, p, sb)))))
          mask[ch * 8 + d * 2 + p] = 1'b1;
  return mask;
endfunction

// Superblock state after format: BAD below MIN_MEMBERS or after any failed erase
function automatic string format_state(int sb);
  int factory_good = $countones(expected_mask(sb, 0));
  int good = $countones(expected_mask(sb, 1));
  if (factory_good < cfg.min_members || good != factory_good) return "BAD";
  return "FREE";
endfunction

// Print the expected state of every superblock with a bad member
task automatic show_format_states();
  for (int p = 0; p < 2; p++) begin
    if (!cfg.part_enable[p]) continue;
    for (int sb = cfg.part_first[p]; sb <= cfg.part_last[p]; sb++) begin
      int factory_good = $countones(expected_mask(sb, 0));
      int good = $countones(expected_mask(sb, 1));
      int members = cfg.channels * cfg.dies * cfg.planes;
      if (factory_good != members || good != members)
        tb_note($sformatf("superblock %0d: %0d members, %0d factory bad, %0d erase failed, expected %s", sb, members,
                          members - factory_good, factory_good - good, format_state(sb)));
    end
  end
  for (int sb = cfg.meta_first; sb <= cfg.meta_last; sb++)
    for (int ch = 0; ch < cfg.channels; ch++)
      for (int d = 0; d < cfg.dies; d++)
        for (int p = 0; p < cfg.planes; p++)
          if (grown_bad.exists(block_key(ch, d, p, sb)))
            tb_note($sformatf("metadata superblock %0d: ch%0d die%0d plane %0d erase failed", sb, ch, d, p));
endtask

// Wait until the journal replay has taken every record below JRNL_HEAD. The
// block may keep the newest records on chip until their journal unit is
// padded, while the counts they changed are already visible in the window.
task automatic wait_journal_ring();
  logic [31:0] head;
  int waited = 0;
  int limit = 2 * cfg.pad_timeout + 50_000;
  if (model_stale) return;
  regs.rd(RegJrnlHead, head);
  while (int'(head - 32'(mdl_sbt_next_record())) > 0 && waited < limit) begin
    wait_cycles(100);
    waited += 100;
  end
  if (int'(head - 32'(mdl_sbt_next_record())) > 0)
    tb_error($sformatf("records from %0d up to JRNL_HEAD %0d did not reach the DRAM ring within %0d cycles",
                       mdl_sbt_next_record(), head, limit));
  else if (waited != 0)
    tb_note($sformatf("waited %0d cycles for the ring writes of the records below JRNL_HEAD %0d", waited, head));
endtask

// List the map indexes that point into a superblock in the model or in the
// journal replay but not in both, with the entry that DRAM holds
function automatic void show_journal_map_diff(int sb);
  int shown = 0;
  for (int slot = 0; slot < mdl_entry_count() && shown < 16; slot++) begin
    int map_idx;
    int model;
    int journal;
    if (!mdl_entry_at(slot, map_idx)) continue;
    model = mdl_map_entry(map_idx);
    journal = mdl_jmap(map_idx);
    if (model == journal) continue;
    if (!(model[31] && (model >> 19) % 2048 == sb) && !(journal[31] && (journal >> 19) % 2048 == sb)) continue;
    tb_note($sformatf("  map index %h: model entry %h, journal replay %h, DRAM %h", map_idx, model, journal,
                      tb_dram_rd32(MapBase + 4 * longint'(unsigned'(map_idx)))));
    shown++;
  end
endfunction

// Superblock window against the model: counts, states, masks, free counts
task automatic check_superblocks(bit after_format = 0, bit check_states = 0);
  int mismatches = 0;
  wait_journal_ring();
  if (mdl_sbt_pending_records() != 0)
    tb_error($sformatf("%0d journal records wait behind a gap at sequence %0d", mdl_sbt_pending_records(),
                       mdl_sbt_next_record()));
  window_check = 1'b1;
  window_worst = 0;
  for (int p = 0; p < 2; p++) begin
    int free = 0;
    logic [31:0] reported;
    if (!cfg.part_enable[p]) continue;
    for (int sb = cfg.part_first[p]; sb <= cfg.part_last[p]; sb++) begin
      logic [31:0] count, state, mask_lo, mask_hi;
      logic [63:0] mask;
      int good;
      regs.wr(RegSbInfoSel, sb);
      regs.rd(RegSbInfoCount, count);
      regs.rd(RegSbInfoState, state);
      regs.rd(RegSbInfoMaskLo, mask_lo);
      regs.rd(RegSbInfoMaskHi, mask_hi);
      mask = expected_mask(sb);
      good = $countones(mask);
      if (state[2:0] == SbFree) free++;

      // accept the mask with or without the members whose erase failed
      if ({mask_hi, mask_lo} != mask && {mask_hi, mask_lo} != expected_mask(sb, 0) && state[2:0] != SbBad)
        tb_error($sformatf("superblock %0d: mask %h, expected %h", sb, {mask_hi, mask_lo}, mask));
      if ($countones(expected_mask(sb, 0)) < cfg.min_members && state[2:0] != SbBad)
        tb_error($sformatf("superblock %0d: %0d good members but state %0d", sb, $countones(expected_mask(sb, 0)),
                           state[2:0]));
      if (after_format && format_state(sb) == "FREE" && state[2:0] != SbFree)
        tb_error($sformatf("superblock %0d: state %0d after format, expected FREE with %0d of %0d members good", sb,
                           state[2:0], good, cfg.channels * cfg.dies * cfg.planes));
      if (after_format && format_state(sb) == "BAD" && state[2:0] != SbBad)
        tb_error($sformatf("superblock %0d: state %0d after format, expected BAD", sb, state[2:0]));
      if (mdl_sb_known(sb) && count[19:0] != mdl_sb_count(sb)) begin
        mismatches++;
        tb_error($sformatf("superblock %0d: valid count %0d, model %0d", sb, count[19:0], mdl_sb_count(sb)));
      end
      begin
        logic [31:0] capacity, erase;
        regs.rd(RegSbInfoCapacity, capacity);
        regs.rd(RegSbInfoErase, erase);
        if (after_format || mdl_sbt_unsynced(sb))
          mdl_sbt_sync(sb, int'(state[2:0]), state[2:0] == SbBad ? 0 : sb_capacity_now(mask_hi, mask_lo),
                       int'(erase[15:0]));
        if (count[19:0] != mdl_sbt_count(sb)) begin
          tb_error($sformatf("superblock %0d: valid count %0d, journal replay gives %0d", sb, count[19:0],
                             mdl_sbt_count(sb)));
          show_journal_map_diff(sb);
        end
        if (state[2:0] inside {SbOpen, SbClosed, SbVictim} && capacity[19:0] != mdl_sbt_capacity(sb))
          tb_error($sformatf("superblock %0d: capacity %0d, model %0d", sb, capacity[19:0], mdl_sbt_capacity(sb)));
        if (erase[15:0] != mdl_sbt_erase_count(sb))
          tb_error($sformatf("superblock %0d: erase count %0d, model %0d", sb, erase[15:0], mdl_sbt_erase_count(sb)));
        if (state[2:0] == SbSetAside && mdl_sbt_state(sb) == int'(SbVictim)) begin
          mdl_sbt_set_aside(sb);
          victim_logged.delete(sb);
        end
        if (check_states && state[2:0] != mdl_sbt_state(sb))
          tb_error($sformatf("superblock %0d: state %0d, model %0d", sb, state[2:0], mdl_sbt_state(sb)));
      end
      // Skip superblocks whose count the model lost track of, as above. A WRITE
      // that ends NO_SPACE leaves the model unsure which of its units moved.
      if (mdl_sb_known(sb) && mdl_sb_count(sb) > 0 &&
          !(state[2:0] inside {SbOpen, SbClosed, SbVictim, SbRetiring, SbSetAside}))
        tb_error($sformatf("superblock %0d: holds %0d live units in state %0d", sb, mdl_sb_count(sb), state[2:0]));
      if (mdl_sb_known(sb) && mdl_sb_count(sb) > 0 && state[4] != p[0])
        tb_error($sformatf("superblock %0d: partition bit %0d", sb, state[4]));
    end
    regs.rd(RegPartFree + PartStride * p, reported);
    if (reported != free) tb_error($sformatf("PART_FREE[%0d]=%0d, window shows %0d FREE", p, reported, free));
  end
  window_check = 1'b0;
  tb_note($sformatf("superblock window checked, %0d count mismatches, longest lookup %0d cycles", mismatches,
                    window_worst));
endtask

// Capacity from a member mask read in the window
function automatic int sb_capacity_now(logic [31:0] mask_hi, logic [31:0] mask_lo);
  return cfg.pages * 4 * ($countones({mask_hi, mask_lo}) - 1);
endfunction

// Map entries in DRAM: each is zero, the model's entry or one the index held
// before (a line the map cache has not written back yet)
task automatic check_map_dram();
  int checked = 0;
  int stale = 0;
  for (int slot = 0; slot < mdl_entry_count(); slot++) begin
    int map_idx;
    int unsigned word;
    int verdict;
    if (!mdl_entry_at(slot, map_idx)) continue;
    word = tb_dram_rd32(MapBase + 4 * longint'(unsigned'(map_idx)));
    verdict = mdl_map_word_ok(map_idx, int'(word));
    checked++;
    if (verdict == 0)
      tb_error($sformatf("map index %h: DRAM entry %h is neither the model's %h nor an earlier location", map_idx, word,
                         mdl_map_entry(map_idx)));
    if (word != mdl_map_entry(map_idx)) stale++;
  end
  tb_note($sformatf("DRAM map checked: %0d entries, %0d differ from the model as lines not yet written back", checked,
                    stale));
endtask

// Random commands over a window of LBAs in the enabled partitions
task automatic random_traffic(int n, int window, int max_units, int pct_write, int pct_read, int pct_trim,
                              int pct_flush = 0);
  for (int i = 0; i < n; i++) begin
    int r = $urandom % 100;
    int p = cfg.part_enable[0] && cfg.part_enable[1] ? ($urandom % 2) : (cfg.part_enable[0] ? 0 : 1);
    int units = 1 + $urandom % max_units;
    int lba = $urandom % (window - units + 1);
    if (cfg.part_seq[p]) p = 1 - p;
    if (r < pct_write) hst.write(p, lba, units, $urandom % 3);
    else if (r < pct_write + pct_read) hst.read(p, lba, units);
    else if (r < pct_write + pct_read + pct_trim) hst.trim(p, lba, units);
    else if (r < pct_write + pct_read + pct_trim + pct_flush) hst.flush();
    else hst.read(p, lba, units);
  end
endtask

task automatic watchdog();
  wait (cycle > timeout_cycles);
  tb_error($sformatf("timeout after %0d cycles", timeout_cycles));
  finish_test();
endtask

task automatic progress();
  forever begin
    wait_cycles(50_000);
    if (!stop_progress)
      $display("[%0d] progress: %0d completions, %0d in flight, %0d programs, %0d reads, %0d erases, %0d errors",
               cycle, hst.completions, hst.in_flight, stat_programs, stat_reads, stat_erases,
               errors + mdl_errors() + mdl_sbt_errors());
    $fflush();
  end
endtask

function automatic void finish_test();
  int model_errors;
  void'(mdl_sbt_judge_end());
  model_errors = mdl_errors() + mdl_sbt_errors();
  $display("[%0d] DRAM m_axi: %0d AW waiting for data, %0d W beats early, %0d B and %0d R bursts pending", cycle,
           u_dram.aw_pending.size(), u_dram.w_fifo.size(), u_dram.b_pending.size(), u_dram.r_pending.size());
  $display("[%0d] DRAM m_axi_par: %0d AW waiting for data, %0d W beats early, %0d B and %0d R bursts pending", cycle,
           u_dram_par.aw_pending.size(), u_dram_par.w_fifo.size(), u_dram_par.b_pending.size(),
           u_dram_par.r_pending.size());
  $display("[%0d] m_axi_par now: r_valid %0d r_ready %0d w_valid %0d w_ready %0d aw_valid %0d ar_valid %0d", cycle,
           m_axi_par_rsp.r_valid, m_axi_par_req.r_ready, m_axi_par_req.w_valid, m_axi_par_rsp.w_ready,
           m_axi_par_req.aw_valid, m_axi_par_req.ar_valid);
  $display("[%0d] statistics: %0d completions, %0d programs (%0d host units), %0d reads, %0d erases, %0d journal records",
           cycle, hst.completions, stat_programs, stat_program_units_host, stat_reads, stat_erases, jrnl_records);
  foreach (hst.status_seen[s]) $display("[%0d]   status %02h: %0d", cycle, s, hst.status_seen[s]);
  foreach (rule_warnings[r]) $display("[%0d]   WARNING rule %s broken %0d times", cycle, r, rule_warnings[r]);
  if (errors == 0 && model_errors == 0) $display("PASS %s seed %0d cycles %0d", test_name, seed, cycle);
  else $display("FAIL %s seed %0d: %0d testbench errors, %0d model errors", test_name, seed, errors, model_errors);
  $finish;
endfunction
