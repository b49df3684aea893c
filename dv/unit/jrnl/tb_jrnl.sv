// Journal and format testbench

module tb_jrnl;
  import mw_pkg::*;

  localparam int RecordsPerUnit = 256;
  localparam int RingUnits = 4;
  localparam int MaxOffFlash = 3 * RecordsPerUnit;
  localparam int FlushDeadline = 2500;
  localparam int PadAtOnceDeadline = 4000;
  localparam int ClientWrites = 16;
  localparam int EraseHoldCycles = 2000;
  localparam int EraseWindow = 4;
  localparam logic [AddrWidth-1:0] ScratchBase = 40'h02_0000_0000;
  localparam logic [AddrWidth-1:0] RingBase = ScratchBase + ScratchJournalOffset;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t cfg;
  logic pwr_fail;
  logic format_start;
  logic mount_start;
  logic format_done;
  logic mount_done;
  logic mount_error;
  logic state_ready;
  jrec_t [NumJrnlSources-1:0] jrec;
  logic [NumJrnlSources-1:0] jrec_valid;
  logic [NumJrnlSources-1:0] jrec_ready;
  logic [NumJrnlSources-1:0] event_owed;
  logic [JrnlSeqWidth-1:0] head;
  logic [JrnlSeqWidth-1:0] durable;
  logic flush;
  meta_wr_t meta_wr;
  logic meta_wr_valid;
  logic meta_wr_ready;
  meta_done_t meta_done;
  logic meta_done_valid;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic mapc_invalidate;
  mapc_req_t mapc_req;
  logic mapc_valid;
  sb_set_t set;
  logic set_valid;
  logic set_ready;
  logic mask_req_valid;
  logic [SbWidth-1:0] mask_req_sb;
  logic mask_req_ready;
  logic mask_rsp_valid;
  logic [MaxMembers-1:0] mask_rsp;
  erase_req_t erase;
  logic erase_valid;
  logic erase_ready;
  erase_done_t erase_done;
  logic erase_done_valid;
  bbt_wr_t bbt_wr;
  logic bbt_wr_valid;
  logic bbt_ready;
  logic space_grant;
  logic pf_active;
  die_req_t pf_req;
  logic [ChWidth-1:0] pf_req_ch;
  logic pf_req_valid;
  logic pf_spare_valid;
  logic [ProgUnitIdxWidth-1:0] pf_index;
  die_unit_t pf_unit;
  localparam logic [WriteSeqWidth-1:0] PfWriteSeq = 48'h0000_1234_5678;
  localparam logic [SbWidth-1:0] PfSpareSb = 11'd1;
  logic upd_hold;
  logic upd_idle;
  logic info_req_valid;
  logic [SbWidth-1:0] info_req_sb;
  logic info_req_ready;
  logic info_rsp_valid;
  sb_entry_t info_rsp;
  logic [1:0][LbaWidth:0] part_wptr;
  logic meta_block_valid;
  logic meta_pad_hold;
  logic [SbWidth-1:0] meta_block;
  logic mapc_ready;
  mapc_rsp_t mapc_rsp;
  logic mapc_rsp_valid;

  mw_jrnl dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .pwr_fail_i         (pwr_fail),
    .format_start_i     (format_start),
    .mount_start_i      (mount_start),
    .format_done_o      (format_done),
    .mount_done_o       (mount_done),
    .mount_error_o      (mount_error),
    .state_ready_o      (state_ready),
    .jrec_i             (jrec),
    .jrec_valid_i       (jrec_valid),
    .jrec_ready_o       (jrec_ready),
    .head_o             (head),
    .durable_o          (durable),
    .flush_i            (flush),
    .upd_hold_o         (upd_hold),
    .upd_idle_i         (upd_idle),
    .event_owed_i       (event_owed),
    .info_req_valid_o   (info_req_valid),
    .info_req_sb_o      (info_req_sb),
    .info_req_ready_i   (info_req_ready),
    .info_rsp_valid_i   (info_rsp_valid),
    .info_rsp_i         (info_rsp),
    .part_wptr_i        (part_wptr),
    .meta_block_valid_o (meta_block_valid),
    .meta_block_o       (meta_block),
    .meta_pad_hold_o    (meta_pad_hold),
    .meta_wr_o          (meta_wr),
    .meta_wr_valid_o    (meta_wr_valid),
    .meta_wr_ready_i    (meta_wr_ready),
    .meta_done_i        (meta_done),
    .meta_done_valid_i  (meta_done_valid),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .mapc_invalidate_o  (mapc_invalidate),
    .mapc_req_o         (mapc_req),
    .mapc_valid_o       (mapc_valid),
    .mapc_ready_i       (mapc_ready),
    .mapc_rsp_i         (mapc_rsp),
    .mapc_rsp_valid_i   (mapc_rsp_valid),
    .set_o              (set),
    .set_valid_o        (set_valid),
    .set_ready_i        (set_ready),
    .mask_req_valid_o   (mask_req_valid),
    .mask_req_sb_o      (mask_req_sb),
    .mask_req_ready_i   (mask_req_ready),
    .mask_rsp_valid_i   (mask_rsp_valid),
    .mask_rsp_i         (mask_rsp),
    .erase_o            (erase),
    .erase_valid_o      (erase_valid),
    .erase_ready_i      (erase_ready),
    .erase_done_i       (erase_done),
    .erase_done_valid_i (erase_done_valid),
    .bbt_wr_o           (bbt_wr),
    .bbt_wr_valid_o     (bbt_wr_valid),
    .bbt_ready_i        (bbt_ready),
    .space_grant_o      (space_grant),
    // From the power fail on, the model offers only its fixed spare
    .spare_valid_i      (pf_spare_valid || (meta_fresh && !pwr_fail)),
    .spare_sb_i         ((meta_fresh && !pwr_fail) ? SbWidth'(place_block) : PfSpareSb),
    .meta_ahead_valid_i (pf_spare_valid),
    .meta_ahead_sb_i    (PfSpareSb),
    .spare_mask_i       ('1),
    .write_seq_i        (PfWriteSeq),
    .pf_active_o        (pf_active),
    .pf_req_o           (pf_req),
    .pf_req_ch_o        (pf_req_ch),
    .pf_req_valid_o     (pf_req_valid),
    .pf_req_ready_i     (1'b1),
    .pf_unit_index_i    (pf_index),
    .pf_unit_o          (pf_unit),
    // The mount has a testbench of its own and is not started here
    .tables_ready_i     (1'b1),
    .mount_rd_o         (),
    .mount_rd_valid_o   (),
    .mount_rd_ready_i   (1'b0),
    .rd_done_i          ('0),
    .rd_done_valid_i    (1'b0),
    .mount_axi_req_o    (),
    .mount_axi_rsp_i    ('0),
    .wptr_valid_o       (),
    .wptr_part_o        (),
    .wptr_o             (),
    .seq_load_valid_o   (),
    .seq_load_o         (),
    .meta_restart_valid_o(),
    .meta_restart_sb_o  (),
    .replay_start_o     (),
    .replay_ctx_o       (),
    .replay_end_valid_i (1'b0),
    .replay_end_i       ('0),
    .replay_live_o      (),
    .replay_done_i      (1'b0),
    .replay_error_i     (1'b0),
    .dir_req_i          ('0),
    .dir_req_valid_i    (1'b0),
    .dir_req_ready_o    (),
    .dir_rsp_o          (),
    .dir_rsp_valid_o    (),
    .replay_rd_i        ('0),
    .replay_rd_valid_i  (1'b0),
    .replay_rd_ready_o  (),
    .replay_ar_i        ('0),
    .replay_ar_valid_i  (1'b0),
    .replay_ar_ready_o  (),
    .replay_r_o         (),
    .replay_r_valid_o   (),
    .replay_r_ready_i   (1'b1),
    .replay_set_i       ('0),
    .replay_set_valid_i (1'b0),
    .replay_set_ready_o (),
    .replay_bbt_i       ('0),
    .replay_bbt_valid_i (1'b0),
    .replay_bbt_ready_o (),
    .replay_mask_req_valid_i(1'b0),
    .replay_mask_req_sb_i('0),
    .replay_mask_req_ready_o(),
    .replay_mask_rsp_valid_o(),
    .replay_wptr_valid_i(1'b0),
    .replay_wptr_part_i (1'b0),
    .replay_wptr_i      ('0)
  );

  // ---------------------------------------------------------------------------
  // DRAM model: byte strobes, random ready, B after a random delay
  // ---------------------------------------------------------------------------

  class Burst;
    axi_ax_t aw;
    int beats;
  endclass

  class Pending;
    int due;
    axi_b_t b;
    logic [AddrWidth-1:0] addr;
  endclass

  logic [127:0] memory [logic [AddrWidth-5:0]];
  Burst aw_q[$];
  Pending b_q[$];
  int writes_open[logic [AddrWidth-13:0]];
  int client_writes;
  int client_writes_max;
  int client_full_shared;
  bit b_slow;

  function automatic logic [127:0] background(input logic [AddrWidth-5:0] beat);
    return {4{32'h8080_8080 | (32'hdead_0000 ^ 32'(beat))}};
  endfunction

  function automatic logic [127:0] read_beat(input logic [AddrWidth-1:0] addr);
    logic [AddrWidth-5:0] beat;
    beat = addr[AddrWidth-1:4];
    return memory.exists(beat) ? memory[beat] : background(beat);
  endfunction

  function automatic logic [7:0] read_byte(input logic [AddrWidth-1:0] addr);
    logic [127:0] data;
    data = read_beat(addr);
    return data[8*addr[3:0]+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  class MetaOp;
    meta_wr_t wr;
    int due;
    int block;
    int order;
    int last_record;
  endclass

  class EraseOp;
    erase_req_t req;
    int due;
  endclass

  int cycle = 0;
  bit gen_records;
  int record_pct;
  bit meta_stall;
  int meta_fail_pct;
  jrec_t records[int];
  int model_head;
  bit covered[int];
  int covered_prefix;
  int last_durable;
  int flush_target[$];
  int flush_due[$];
  MetaOp meta_q[$];
  EraseOp erase_q[$];
  int mask_rsp_due[$];
  logic [SbWidth-1:0] mask_rsp_sb[$];
  int units_ok;
  int units_failed;
  int units_padded;
  int flushes;
  int ready_low_cycles;
  int max_off_flash;
  int invalidates;
  int formats_done;
  int append_cycle[int];
  bit pad_at_once;
  int reset_cycles;
  bit released;
  bit checked_release;
  int meta_hold_first = -1;
  bit erase_hold;
  int erase_hold_end;
  bit held_sbs[int];
  jrec_t directed_rec[$];

  // Update pipeline credits: it offers a record only while it holds one
  localparam int ReservedWaitLimit = 2000;
  int upd_credits;
  int upd_reserved;
  int upd_wait;
  int upd_wait_max;
  // checkpoint and log models
  class ReadBurst;
    logic [AddrWidth-1:0] addr;
    logic [AxiIdWidth-1:0] id;
    int beats;
    int sent;
    int due;
  endclass

  class Placed;
    bit ckpt;
    string key;
    int order;
    int last_record;
  endclass

  // Units placed in each metadata superblock. The stream may use three of the
  // four superblocks of the range, which must hold a round beside the journal.
  localparam int UnitsPerMetaSb = 64;
  ReadBurst rd_q[$];
  int clean_due[$];
  mapc_req_t clean_req[$];
  logic [AddrWidth-1:0] clean_lo;
  logic [AddrWidth-1:0] clean_hi;
  int info_due[$];
  logic [SbWidth-1:0] info_sb[$];
  int upd_busy;
  bit formatting;
  int place_block;
  int place_fill;
  bit meta_fresh;
  int place_order;
  Placed placed_in[int][$];
  int newest_order[string];
  int newest_label[string];
  int ckpt_units;
  int ckpt_items_seen[string];
  int log_erases;
  int last_log_block;
  int head_after_read[logic [AddrWidth-13:0]];

  // Checkpoint credit model
  localparam int CreditMax = 15;
  localparam int CkptCopies = 4;
  localparam int CkptIdleLimit = 100;
  int ckpt_credit;
  int ckpt_credit_slack;
  int ckpt_started_seen;
  int ckpt_next_copy;
  bit ckpt_copy_busy[CkptCopies];
  int ckpt_idle_cycles;
  int ckpt_idle_max;
  int ckpt_starts_checked;
  int ckpt_prompt_starts;

  // Superblock event sources
  typedef enum int {
    EvIdle,
    EvOffered,
    EvOwed
  } ev_state_e;
  bit event_case;
  ev_state_e ev_state[NumJrnlSources];
  int ev_sb[NumJrnlSources];
  sb_entry_t ev_entry[NumJrnlSources];
  int ev_wait[NumJrnlSources];
  int ev_seq[NumJrnlSources];
  int events_done;
  int event_case_head;
  int event_copies;
  int owed_at_label;
  int format_copies;
  int journal_units_sent;
  int journal_pads_sent;
  int journal_sent_end;
  bit meta_range_usable;
  bit log_left_first;

  function automatic sb_entry_t sbt_entry(input int sb);
    sb_entry_t e;
    e = '0;
    e.count = ValidCountWidth'(sb * 37 + 5);
    e.capacity = ValidCountWidth'(1000 + sb);
    e.erase_count = EraseCountWidth'(sb * 3);
    e.state = sb_state_e'(sb % 5);
    e.part = 1'(sb);
    e.owner = StreamWidth'(sb % 7);
    e.close_seq = WriteSeqWidth'(sb * 1001);
    return e;
  endfunction

  // Superblock events of the event case: each changes one table entry after
  // its record was appended, so the table at a label holds the events below it
  sb_entry_t sbt_live[int];
  int sbt_event_seq[int][$];
  sb_entry_t sbt_event_entry[int][$];

  function automatic sb_entry_t sbt_now(input int sb);
    return sbt_live.exists(sb) ? sbt_live[sb] : sbt_entry(sb);
  endfunction

  function automatic sb_entry_t sbt_at(input int sb, input int label);
    sb_entry_t e;
    e = sbt_entry(sb);
    if (sbt_event_seq.exists(sb)) begin
      foreach (sbt_event_seq[sb][i]) if (sbt_event_seq[sb][i] < label) e = sbt_event_entry[sb][i];
    end
    return e;
  endfunction

  function automatic int ring_next_meta(input int sb);
    return (sb == int'(cfg.meta_sb_last)) ? int'(cfg.meta_sb_first) : sb + 1;
  endfunction

  // The metadata stream skips a superblock with fewer good members than it
  // needs, and waits at the log's oldest superblock, skipped or not
  function automatic bit meta_usable(input int sb);
    int need;
    need = (int'(cfg.min_members) > 2) ? int'(cfg.min_members) : 2;
    return $countones(good_mask(sb)) >= need;
  endfunction

  function automatic int next_place(input int sb);
    int next;
    next = ring_next_meta(sb);
    for (int i = 0; i < 64 && !meta_usable(next); i++) next = ring_next_meta(next);
    return next;
  endfunction

  function automatic bit place_blocked(input int sb);
    int next;
    next = ring_next_meta(sb);
    for (int i = 0; i < 64; i++) begin
      if (meta_block_valid && int'(meta_block) == next) return 1'b1;
      if (meta_usable(next)) return 1'b0;
      next = ring_next_meta(next);
    end
    return 1'b0;
  endfunction

  // Every checkpoint item of the configuration, named kind.index
  function automatic void all_items(ref bit items[string]);
    items.delete();
    for (int p = 0; p < 2; p++) begin
      if (!cfg.part[p].enable || cfg.part[p].capacity == 0) continue;
      for (int seg = int'(cfg.part[p].map_base) / 1024;
           seg <= (int'(cfg.part[p].map_base) + int'(cfg.part[p].capacity) - 1) / 1024; seg++)
        items[$sformatf("%0d.%0d", OobCkptMap, seg)] = 1;
    end
    for (int p = 0; p < 2; p++) begin
      if (!cfg.part[p].enable) continue;
      for (int sb = int'(cfg.part[p].sb_first); sb <= int'(cfg.part[p].sb_last); sb++)
        for (int sub = 0; sub < (int'(cfg.pages) + 127) / 128; sub++)
          items[$sformatf("%0d.%0d", OobCkptBitmap, sb * 16 + sub)] = 1;
    end
    for (int seg = 0; seg <= (int'(cfg.blocks) - 1) / 256; seg++) items[$sformatf("%0d.%0d", OobCkptSbt, seg)] = 1;
    items[$sformatf("%0d.0", OobCkptPart)] = 1;
    for (int seg = 0; seg <= (int'(cfg.blocks) - 1) / 512; seg++) items[$sformatf("%0d.%0d", OobCkptBbt, seg)] = 1;
  endfunction

  // A checkpoint copy holds its source as it stood when it was taken
  task automatic check_ckpt_unit(input meta_wr_t wr);
    int slot;
    int beats;
    int index;
    logic [AddrWidth-1:0] src;
    slot = int'((wr.addr - ScratchBase - ScratchCkptOffset) >> 12);
    index = int'(wr.oob.index);
    if (wr.addr < ScratchBase + ScratchCkptOffset || slot >= 4 || wr.addr[11:0] != 0) $fatal(1, "checkpoint address %h", wr.addr);
    if (int'(wr.tag) != 4 + slot) $fatal(1, "checkpoint tag %0d for copy %0d", wr.tag, slot);
    if (int'(wr.oob.word) > model_head) $fatal(1, "checkpoint label %0d above the head %0d", wr.oob.word, model_head);
    if (int'(durable) < int'(wr.oob.word)) $fatal(1, "checkpoint with label %0d sent before durable %0d", wr.oob.word, durable);
    if (writes_open.exists(wr.addr[AddrWidth-1:12]) && writes_open[wr.addr[AddrWidth-1:12]] != 0)
      $fatal(1, "checkpoint copy %0d sent before its writes were answered", slot);
    // Every update issued before the copy ended is durable (Recovery rule 4)
    if (wr.oob.kind inside {OobCkptMap, OobCkptBitmap}) begin
      src = (wr.oob.kind == OobCkptMap) ? cfg.map_base + 40'(index) * 4096 :
            cfg.bitmap_base + 40'(index / 16) * 65536 + 40'(index % 16) * 4096;
      if (!head_after_read.exists(src[AddrWidth-1:12])) $fatal(1, "checkpoint of %h sent without a copy read", src);
      if (int'(durable) < head_after_read[src[AddrWidth-1:12]])
        $fatal(1, "segment %h sent with durable %0d below the head %0d at the end of its copy", src, durable,
               head_after_read[src[AddrWidth-1:12]]);
    end
    case (wr.oob.kind)
      OobCkptMap: begin
        src = cfg.map_base + 40'(index) * 4096;
        for (int b = 0; b < 256; b++)
          if (read_beat(wr.addr + 40'(16 * b)) != read_beat(src + 40'(16 * b))) $fatal(1, "map segment %0d copy differs at beat %0d", index, b);
      end
      OobCkptBitmap: begin
        src = cfg.bitmap_base + 40'(index / 16) * 65536 + 40'(index % 16) * 4096;
        beats = 2 * int'(cfg.pages) - 256 * (index % 16);
        if (beats > 256) beats = 256;
        for (int b = 0; b < beats; b++)
          if (read_beat(wr.addr + 40'(16 * b)) != read_beat(src + 40'(16 * b))) $fatal(1, "bitmap segment %0d copy differs at beat %0d", index, b);
      end
      OobCkptSbt: begin
        for (int e = 0; e < 256 && index * 256 + e < int'(cfg.blocks); e++)
          if (read_beat(wr.addr + 40'(16 * e)) != 128'(sbt_at(index * 256 + e, int'(wr.oob.word))))
            $fatal(1, "table segment %0d entry %0d differs from the table at label %0d", index, e, wr.oob.word);
        if (event_case && int'(wr.oob.word) > event_case_head) event_copies++;
      end
      OobCkptPart: begin
        if (read_beat(wr.addr) != 128'({part_wptr[1], part_wptr[0]})) $fatal(1, "partition state copy differs");
      end
      OobCkptBbt: begin
        for (int blk = index * 512; blk < index * 512 + 512 && blk < int'(cfg.blocks); blk++) begin
          logic [127:0] beat;
          beat = read_beat(wr.addr + 40'(16 * ((blk - index * 512) / 2)));
          // A member marked bad after the copy read its mask may still show good
          if ((beat[64 * (blk % 2)+:64] & ~wear_mask(blk)) != '0 || (good_mask(blk) & ~beat[64 * (blk % 2)+:64]) != '0)
            $fatal(1, "bad-block segment %0d block %0d differs", index, blk);
        end
      end
      default: $fatal(1, "checkpoint kind %0d", wr.oob.kind);
    endcase
    ckpt_units++;
  endtask

  // The log erases a superblock only when each unit in it is superseded
  task automatic check_log_erase(input int sb);
    bit items[string];
    int oldest_label;
    if (sb < int'(cfg.meta_sb_first) || sb > int'(cfg.meta_sb_last)) $fatal(1, "log erase of superblock %0d", sb);
    if (sb == place_block) $fatal(1, "log erase of the superblock being written");
    all_items(items);
    oldest_label = model_head;
    foreach (items[key]) begin
      if (!newest_label.exists(key)) $fatal(1, "superblock %0d erased before item %s was ever on flash", sb, key);
      if (newest_label[key] < oldest_label) oldest_label = newest_label[key];
    end
    if (placed_in.exists(sb)) begin
      foreach (placed_in[sb][i]) begin
        Placed u;
        u = placed_in[sb][i];
        if (u.ckpt && newest_order[u.key] <= u.order) $fatal(1, "superblock %0d erased with the newest copy of %s", sb, u.key);
        if (!u.ckpt && u.last_record >= oldest_label)
          $fatal(1, "superblock %0d erased with record %0d, replay starts at %0d", sb, u.last_record, oldest_label);
      end
      placed_in.delete(sb);
    end
  endtask

  // format expectations
  int erases_seen[string];
  bit sb_erase_fail[int];
  bit erase_fail_off = 1'b0;
  int sets_seen[int];
  sb_state_e set_state[int];
  bit bbt_expect[string];
  int bbt_writes;
  bit marked_bad[int];  // block * 64 + member
  logic [MaxMembers-1:0] format_mask[64];

  function automatic logic [MaxMembers-1:0] wear_mask(input int sb);
    logic [MaxMembers-1:0] mask;
    mask = '0;
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      for (int die = 0; die < int'(cfg.dies_per_ch); die++) begin
        for (int plane = 0; plane < int'(cfg.planes); plane++) begin
          int member;
          member = ch * 8 + die * 2 + plane;
          // Superblock 5 keeps few good members, the rest lose one now and then
          if (sb == 5) begin
            mask[member] = (member < 2);
          end else begin
            mask[member] = ((sb * 7 + member * 3) % 11) != 0;
          end
        end
      end
    end
    return mask;
  endfunction

  // Members of the table model: the fixed pattern less the marks written
  function automatic logic [MaxMembers-1:0] good_mask(input int sb);
    logic [MaxMembers-1:0] mask;
    mask = wear_mask(sb);
    for (int m = 0; m < MaxMembers; m++) if (marked_bad.exists(sb * 64 + m)) mask[m] = 1'b0;
    return mask;
  endfunction

  task automatic clear_models();
    aw_q.delete();
    b_q.delete();
    writes_open.delete();
    client_writes = 0;
    records.delete();
    append_cycle.delete();
    covered.delete();
    flush_target.delete();
    flush_due.delete();
    meta_q.delete();
    erase_q.delete();
    mask_rsp_due.delete();
    mask_rsp_sb.delete();
    erases_seen.delete();
    sb_erase_fail.delete();
    sets_seen.delete();
    set_state.delete();
    model_head = 0;
    covered_prefix = 0;
    rd_q.delete();
    clean_due.delete();
    clean_req.delete();
    info_due.delete();
    info_sb.delete();
    placed_in.delete();
    newest_order.delete();
    newest_label.delete();
    place_block = -1;
    place_fill = 0;
    meta_fresh = 1'b0;
    last_log_block = -1;
    last_durable = 0;
    sbt_live.delete();
    sbt_event_seq.delete();
    sbt_event_entry.delete();
  endtask

  // Check one ring unit at the metadata write: records in sequence, then pads
  task automatic check_unit(input meta_wr_t wr);
    int unit;
    int first;
    int count;
    unit = int'((wr.addr - RingBase) >> 12);
    if (wr.addr < RingBase || unit >= RingUnits || wr.addr[11:0] != 0) $fatal(1, "meta_wr address %h", wr.addr);
    if (wr.oob.kind != OobJournal || int'(wr.oob.index) != unit) $fatal(1, "meta_wr OOB kind or index");
    if (int'(wr.tag[1:0]) != unit) $fatal(1, "meta_wr tag");
    if (writes_open.exists(wr.addr[AddrWidth-1:12]) && writes_open[wr.addr[AddrWidth-1:12]] != 0) begin
      $fatal(1, "meta_wr for unit %0d before its ring writes were answered", unit);
    end
    first = int'(wr.oob.word);
    count = 0;
    for (int r = 0; r < RecordsPerUnit; r++) begin
      jrec_t rec;
      rec = jrec_t'(read_beat(wr.addr + 40'(16 * r)));
      if (rec == '0) begin
        for (int p = r; p < RecordsPerUnit; p++) begin
          if (read_beat(wr.addr + 40'(16 * p)) != '0) $fatal(1, "unit %0d: record after a pad", unit);
        end
        break;
      end
      if (int'(rec.seq) != first + r) $fatal(1, "unit %0d record %0d: seq %0d, expected %0d", unit, r, rec.seq, first + r);
      if (!records.exists(first + r) || records[first + r] != rec) $fatal(1, "unit %0d record %0d differs from the append", unit, r);
      count++;
    end
    if (count == 0) $fatal(1, "unit %0d has no record", unit);
  endtask

  // Record that a unit is on flash
  task automatic unit_on_flash(input meta_wr_t wr);
    int first;
    first = int'(wr.oob.word);
    for (int r = 0; r < RecordsPerUnit; r++) begin
      jrec_t rec;
      rec = jrec_t'(read_beat(wr.addr + 40'(16 * r)));
      if (rec == '0) begin
        units_padded++;
        break;
      end
      covered[first + r] = 1'b1;
    end
    while (covered.exists(covered_prefix)) covered_prefix++;
  endtask

  function automatic jrec_t random_record();
    jrec_t rec;
    rec = jrec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    rec.typ = jr_type_e'($urandom_range(1, 9));
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      jrec_valid <= '0;
      event_owed <= '0;
      foreach (ev_state[s]) ev_state[s] = EvIdle;
      upd_credits = 0;
      upd_reserved = 0;
      upd_wait = 0;
      meta_done_valid <= 1'b0;
      erase_done_valid <= 1'b0;
      mask_rsp_valid <= 1'b0;
      axi_rsp <= '0;
      flush <= 1'b0;
    end else begin
      // Invariants of the ports
      if (state_ready !== 1'b1 && jrec_ready != '0) $fatal(1, "append accepted while not ready");
      if (int'(durable) < last_durable) $fatal(1, "durable pointer moved back");
      if (int'(durable) > model_head || int'(head) != model_head) $fatal(1, "head %0d or durable %0d wrong (model head %0d)", head, durable, model_head);
      if (int'(durable) > covered_prefix) $fatal(1, "durable %0d passes a unit not on flash (prefix %0d)", durable, covered_prefix);
      last_durable = int'(durable);
      if (model_head - int'(durable) > max_off_flash) max_off_flash = model_head - int'(durable);
      if (model_head - int'(durable) > MaxOffFlash + 1) $fatal(1, "ring holds more than three units");

      // With PAD_TIMEOUT 0 every record is padded out and durable without a flush
      if (pad_at_once && int'(durable) < model_head && append_cycle.exists(int'(durable)) &&
          cycle - append_cycle[int'(durable)] > PadAtOnceDeadline) begin
        $fatal(1, "PAD_TIMEOUT 0: record %0d not durable %0d cycles after its append", durable, PadAtOnceDeadline);
      end
      if (mapc_invalidate) invalidates++;

      // Flush covers the records below the head of its cycle
      while (flush_target.size() != 0 && int'(durable) >= flush_target[0]) begin
        void'(flush_target.pop_front());
        void'(flush_due.pop_front());
      end
      if (flush_due.size() != 0 && cycle > flush_due[0]) $fatal(1, "flush to %0d not durable in time", flush_target[0]);
      if (flush) begin
        flush_target.push_back(model_head);
        flush_due.push_back(cycle + FlushDeadline);
        flushes++;
      end

      // Reserved records never exceed the ring, and a reserved record is never held long
      if (space_grant) begin
        upd_credits++;
        upd_reserved++;
      end
      if (jrec_valid[JrnlSrcUpd] && jrec_ready[JrnlSrcUpd]) upd_reserved--;
      if (upd_reserved < 0) $fatal(1, "update record appended without a credit");
      if (upd_reserved + (model_head - int'(durable)) > MaxOffFlash) begin
        $fatal(1, "%0d records reserved with %0d off flash, more than the ring holds", upd_reserved,
               model_head - int'(durable));
      end
      if (jrec_valid[JrnlSrcUpd] && !jrec_ready[JrnlSrcUpd] && state_ready && !pf_active) begin
        upd_wait++;
        if (upd_wait > upd_wait_max) upd_wait_max = upd_wait;
        if (upd_wait > ReservedWaitLimit) $fatal(1, "a reserved update record waited %0d cycles", upd_wait);
      end else begin
        upd_wait = 0;
      end

      // Appends
      for (int s = 0; s < NumJrnlSources; s++) begin
        if (jrec_valid[s] && jrec_ready[s]) begin
          jrec_t rec;
          rec = jrec[s];
          rec.seq = JrnlSeqWidth'(model_head);
          records[model_head] = rec;
          append_cycle[model_head] = cycle;
          if (s != JrnlSrcUpd && ev_state[s] == EvOffered) begin
            ev_state[s] = EvOwed;
            ev_seq[s] = model_head;
          end
          model_head++;
        end
      end
      if (state_ready && jrec_valid != '0 && jrec_ready == '0) ready_low_cycles++;

      // DRAM
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        Burst burst;
        axi_ax_t aw;
        aw = axi_req.aw;
        if (aw.size != 3'd4 || aw.burst != AxiBurstIncr) $fatal(1, "AW size or burst type");
        if (int'(aw.addr[11:4]) + int'(aw.len) > 255) $fatal(1, "burst crosses 4 KiB at %h", aw.addr);
        if (aw.addr[3:0] != 0) $fatal(1, "unaligned AW");
        burst = new();
        burst.aw = aw;
        burst.beats = 0;
        aw_q.push_back(burst);
        if (!writes_open.exists(aw.addr[AddrWidth-1:12])) writes_open[aw.addr[AddrWidth-1:12]] = 0;
        writes_open[aw.addr[AddrWidth-1:12]]++;
        client_writes++;
        if (client_writes > client_writes_max) client_writes_max = client_writes;
        if (client_writes == ClientWrites && dut.u_meta.u_ckpt.u_copy.bursts_open_q != '0) client_full_shared++;
        if (client_writes > ClientWrites) $fatal(1, "%0d journal writes outstanding, above the client limit", client_writes);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        Burst burst;
        logic [AddrWidth-1:0] addr;
        logic [127:0] data;
        if (aw_q.size() == 0) $fatal(1, "W beat before AW");
        burst = aw_q[0];
        addr = burst.aw.addr + 40'(16 * burst.beats);
        data = read_beat(addr);
        for (int b = 0; b < 16; b++) begin
          if (axi_req.w.strb[b]) data[8*b+:8] = axi_req.w.data[8*b+:8];
        end
        memory[addr[AddrWidth-1:4]] = data;
        if (axi_req.w.last != (burst.beats == int'(burst.aw.len))) $fatal(1, "W last flag");
        burst.beats++;
        if (axi_req.w.last) begin
          Pending p;
          p = new();
          p.due = cycle + (b_slow ? $urandom_range(300, 600) : $urandom_range(4, 60));
          p.b.id = burst.aw.id;
          p.b.resp = AxiRespOkay;
          p.addr = burst.aw.addr;
          b_q.push_back(p);
          void'(aw_q.pop_front());
        end
      end
      if (axi_rsp.b_valid) begin
        Pending p;
        p = b_q.pop_front();
        writes_open[p.addr[AddrWidth-1:12]]--;
        client_writes--;
      end
      axi_rsp.aw_ready <= ($urandom_range(0, 3) != 0);
      axi_rsp.w_ready <= ($urandom_range(0, 4) != 0);
      // Reads: only checkpoint copies of cleaned lines
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ReadBurst rb;
        if (axi_req.ar.addr < clean_lo || axi_req.ar.addr + 40'(16 * (int'(axi_req.ar.len) + 1)) > clean_hi)
          $fatal(1, "read of %h outside the last cleaned range %h..%h", axi_req.ar.addr, clean_lo, clean_hi);
        if (int'(axi_req.ar.addr[11:4]) + int'(axi_req.ar.len) > 255) $fatal(1, "read burst crosses 4 KiB");
        rb = new();
        rb.addr = axi_req.ar.addr;
        rb.id = axi_req.ar.id;
        rb.beats = int'(axi_req.ar.len) + 1;
        rb.sent = 0;
        rb.due = cycle + $urandom_range(20, 90);
        rd_q.push_back(rb);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        head_after_read[rd_q[0].addr[AddrWidth-1:12]] = model_head;
        rd_q[0].sent++;
        if (rd_q[0].sent == rd_q[0].beats) void'(rd_q.pop_front());
      end
      axi_rsp.ar_ready <= ($urandom_range(0, 2) != 0);
      if (axi_rsp.r_valid && !axi_req.r_ready) begin
        // hold the beat
      end else if (rd_q.size() != 0 && rd_q[0].due <= cycle && $urandom_range(0, 3) != 0) begin
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= rd_q[0].id;
        axi_rsp.r.data <= read_beat(rd_q[0].addr + 40'(16 * rd_q[0].sent));
        axi_rsp.r.resp <= AxiRespOkay;
        axi_rsp.r.last <= (rd_q[0].sent == rd_q[0].beats - 1);
      end else begin
        axi_rsp.r_valid <= 1'b0;
      end

      // Map cache: CLEAN only, answered after a delay
      if (mapc_valid && mapc_ready) begin
        if (mapc_req.op != MapcClean) $fatal(1, "map cache operation %0d", mapc_req.op);
        clean_req.push_back(mapc_req);
        clean_due.push_back(cycle + $urandom_range(3, 60));
      end
      mapc_ready <= ($urandom_range(0, 2) != 0);
      mapc_rsp_valid <= 1'b0;
      if (clean_due.size() != 0 && clean_due[0] <= cycle) begin
        mapc_rsp_valid <= 1'b1;
        mapc_rsp.id <= clean_req[0].id;
        mapc_rsp.rdata <= '0;
        mapc_rsp.ok <= 1'b1;
        clean_lo = clean_req[0].addr;
        clean_hi = clean_req[0].addr + 40'(32 * int'(clean_req[0].wdata));
        void'(clean_due.pop_front());
        void'(clean_req.pop_front());
      end

      // Superblock table lookups only while the update pipeline is held and idle
      if (info_req_valid && info_req_ready) begin
        if (!upd_hold || !upd_idle) $fatal(1, "table read while the update pipeline runs");
        info_due.push_back(cycle + $urandom_range(2, 5));
        info_sb.push_back(info_req_sb);
      end
      info_req_ready <= ($urandom_range(0, 1) != 0);
      info_rsp_valid <= 1'b0;
      if (info_due.size() != 0 && info_due[0] <= cycle) begin
        info_rsp_valid <= 1'b1;
        info_rsp <= sbt_now(int'(info_sb[0]));
        void'(info_due.pop_front());
        void'(info_sb.pop_front());
      end

      // Update pipeline: busy spells, and it drains within a few cycles of a hold
      if (upd_hold) begin
        if (upd_busy > 0) upd_busy--;
      end else if (upd_busy == 0 && $urandom_range(0, 19) == 0) begin
        upd_busy = $urandom_range(1, 30);
      end else if (upd_busy > 0) begin
        upd_busy--;
      end
      upd_idle <= (upd_busy == 0);
      if (b_q.size() != 0 && b_q[0].due <= cycle && !axi_rsp.b_valid) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b <= b_q[0].b;
      end else begin
        axi_rsp.b_valid <= 1'b0;
      end

      // Metadata stream: accept, then complete out of order
      if (meta_wr_valid && meta_wr_ready) begin
        MetaOp op;
        if (meta_wr.tag < 4) check_unit(meta_wr);
        else check_ckpt_unit(meta_wr);
        op = new();
        op.wr = meta_wr;
        op.due = cycle + $urandom_range(10, 400);
        // Place units in issue order, a few to a superblock
        if (place_block < 0 || place_fill == UnitsPerMetaSb) $fatal(1, "metadata unit accepted with no superblock entered");
        meta_fresh = 1'b0;
        place_fill++;
        op.block = place_block;
        op.order = place_order++;
        op.last_record = int'(meta_wr.oob.word) - 1;
        if (meta_wr.tag < 4) begin
          for (int r = 0; r < RecordsPerUnit; r++) begin
            if (read_beat(meta_wr.addr + 40'(16 * r)) == '0) break;
            op.last_record = int'(meta_wr.oob.word) + r;
          end
        end
        meta_q.push_back(op);
      end

      // Enter the next superblock ahead of its first unit, and wait at the
      // log's oldest. The allocator shows the superblock as its spare until
      // that unit is written.
      if (meta_wr_valid && !meta_wr_ready && place_block < 0) begin
        place_block = meta_usable(int'(cfg.meta_sb_first)) ? int'(cfg.meta_sb_first) :
                      next_place(int'(cfg.meta_sb_first));
        place_fill = 0;
        meta_fresh = 1'b1;
      end else if (meta_wr_valid && !meta_wr_ready && place_fill == UnitsPerMetaSb &&
                   !place_blocked(place_block)) begin
        place_block = next_place(place_block);
        place_fill = 0;
        meta_fresh = 1'b1;
        if (meta_block_valid && int'(meta_block) == place_block) $fatal(1, "metadata unit placed in unreclaimed superblock %0d", place_block);
      end
      meta_wr_ready <= ($urandom_range(0, 2) != 0) && (place_block >= 0) && (place_fill < UnitsPerMetaSb);
      meta_done_valid <= 1'b0;
      if (!meta_stall) begin
        foreach (meta_q[i]) begin
          if (meta_q[i].due <= cycle && !(meta_q[i].wr.oob.kind == OobJournal && int'(meta_q[i].wr.oob.word) == meta_hold_first)) begin
            bit ok;
            ok = ($urandom_range(0, 99) >= meta_fail_pct);
            meta_done_valid <= 1'b1;
            meta_done.tag <= meta_q[i].wr.tag;
            meta_done.ppa <= '{block: BlockWidth'(meta_q[i].block), default: '0};
            meta_done.ok <= ok;
            if (ok) begin
              Placed u;
              u = new();
              u.ckpt = (meta_q[i].wr.tag >= 4);
              u.key = $sformatf("%0d.%0d", meta_q[i].wr.oob.kind, meta_q[i].wr.oob.index);
              u.order = meta_q[i].order;
              u.last_record = meta_q[i].last_record;
              placed_in[meta_q[i].block].push_back(u);
              if (u.ckpt) begin
                if (!newest_order.exists(u.key) || newest_order[u.key] < u.order) begin
                  newest_order[u.key] = u.order;
                  newest_label[u.key] = int'(meta_q[i].wr.oob.word);
                end
                ckpt_items_seen[u.key] = 1;
              end else begin
                unit_on_flash(meta_q[i].wr);
              end
              units_ok++;
            end else begin
              units_failed++;
            end
            meta_q.delete(i);
            break;
          end
        end
      end

      // Wear masks, in order a few cycles later
      if (mask_req_valid && mask_req_ready) begin
        int due;
        due = cycle + $urandom_range(1, 4);
        if (mask_rsp_due.size() != 0 && due <= mask_rsp_due[$]) due = mask_rsp_due[$] + 1;
        mask_rsp_due.push_back(due);
        mask_rsp_sb.push_back(mask_req_sb);
      end
      mask_req_ready <= ($urandom_range(0, 1) != 0);
      mask_rsp_valid <= 1'b0;
      if (mask_rsp_due.size() != 0 && mask_rsp_due[0] <= cycle) begin
        mask_rsp_valid <= 1'b1;
        mask_rsp <= good_mask(int'(mask_rsp_sb[0]));
        void'(mask_rsp_due.pop_front());
        void'(mask_rsp_sb.pop_front());
      end

      // Erases: one per die with good members, answered out of order
      if (erase_valid && erase_ready) begin
        EraseOp op;
        string key;
        logic [MaxMembers-1:0] mask;
        logic [1:0] planes;
        key = $sformatf("%0d.%0d.%0d", erase.block, erase.ch, erase.die);
        if (!formatting) begin
          if (int'(erase.block) != last_log_block) begin
            check_log_erase(int'(erase.block));
            last_log_block = int'(erase.block);
            log_erases++;
          end
        end else begin
          if (erases_seen.exists(key)) $fatal(1, "second erase of %s", key);
          erases_seen[key] = 1;
        end
        mask = good_mask(int'(erase.block));
        planes = mask[int'(erase.ch) * 8 + int'(erase.die) * 2 +: 2];
        if (erase.plane_mask != planes || planes == 0) $fatal(1, "erase %s plane mask %b, expected %b", key, erase.plane_mask, planes);
        op = new();
        op.req = erase;
        op.due = cycle + $urandom_range(5, 80);
        erase_q.push_back(op);
        if (erase_hold && erase_hold_end == 0) erase_hold_end = cycle + EraseHoldCycles;
        if (erase_hold && cycle < erase_hold_end) held_sbs[int'(erase.block)] = 1'b1;
      end
      erase_ready <= ($urandom_range(0, 3) != 0);
      erase_done_valid <= 1'b0;
      foreach (erase_q[i]) begin
        if (erase_hold && (erase_hold_end == 0 || cycle < erase_hold_end)) break;
        if (erase_q[i].due <= cycle) begin
          bit fail;
          fail = ($urandom_range(0, 39) == 0) && !erase_fail_off;
          erase_done_valid <= 1'b1;
          erase_done.tag <= erase_q[i].req.tag;
          erase_done.status <= fail ? DieEraseFail : DieOk;
          erase_done.fail_mask <= fail ? erase_q[i].req.plane_mask : '0;
          if (fail) sb_erase_fail[int'(erase_q[i].req.block)] = 1'b1;
          // Expect a bad mark for every failed plane of a metadata superblock
          if (fail && sb_in_part(int'(erase_q[i].req.block)) < 0) begin
            for (int plane = 0; plane < MaxPlanes; plane++) begin
              if (erase_q[i].req.plane_mask[plane]) begin
                bbt_expect[$sformatf("%0d.%0d", erase_q[i].req.block,
                                     {erase_q[i].req.ch, erase_q[i].req.die, 1'(plane)})] = 1'b1;
              end
            end
          end
          erase_q.delete(i);
          break;
        end
      end

      // Superblock sets
      if (set_valid && set_ready) begin
        int sb;
        sb = int'(set.sb);
        if (sets_seen.exists(sb)) $fatal(1, "second set of superblock %0d", sb);
        sets_seen[sb] = 1;
        set_state[sb] = set.state;
        if (!set.bump_erase) $fatal(1, "set without erase count");
        if (sb_in_part(sb) != int'(set.part)) $fatal(1, "set of superblock %0d with partition %0d", sb, set.part);
      end
      set_ready <= ($urandom_range(0, 2) != 0);

      // Bad-block table writes
      if (bbt_wr_valid && bbt_ready) begin
        string key;
        key = $sformatf("%0d.%0d", bbt_wr.block, bbt_wr.member);
        if (!bbt_wr.bad) $fatal(1, "bad-block write %s clears a block", key);
        if (!bbt_expect.exists(key)) $fatal(1, "bad-block write %s without a failed metadata erase", key);
        bbt_expect.delete(key);
        bbt_writes++;
        marked_bad[int'(bbt_wr.block) * 64 + int'(bbt_wr.member)] = 1'b1;
      end
      bbt_ready <= ($urandom_range(0, 1) != 0);

      // No superblock event record while the checkpoint holds events
      if (dut.event_hold && ((jrec_valid & jrec_ready & ~(NumJrnlSources'(1) << JrnlSrcUpd)) != '0))
        $fatal(1, "event record taken during the event hold");
      if (dut.event_hold && event_owed != '0 && dut.u_meta.u_ckpt.step_q == dut.u_meta.u_ckpt.StQuiet) owed_at_label++;

      // Event sources: record, then the table write a few cycles later, owed in between
      for (int s = 0; s < NumJrnlSources; s++) begin
        if (s == JrnlSrcUpd) continue;
        if (ev_state[s] == EvOwed && !event_owed[s]) begin
          event_owed[s] <= 1'b1;
          jrec_valid[s] <= 1'b0;
        end else if (ev_state[s] == EvOwed && ev_wait[s] == 0) begin
          sbt_live[ev_sb[s]] = ev_entry[s];
          sbt_event_seq[ev_sb[s]].push_back(ev_seq[s]);
          sbt_event_entry[ev_sb[s]].push_back(ev_entry[s]);
          event_owed[s] <= 1'b0;
          ev_state[s] = EvIdle;
          events_done++;
        end else if (ev_state[s] == EvOwed) begin
          ev_wait[s]--;
        end else if (event_case && ev_state[s] == EvIdle && !(jrec_valid[s] && !jrec_ready[s]) &&
                     $urandom_range(0, 99) >= 8) begin
          jrec_valid[s] <= 1'b0;
        end else if (event_case && ev_state[s] == EvIdle && !(jrec_valid[s] && !jrec_ready[s])) begin
          jrec_t rec;
          // Alloc takes the even superblocks and GC the odd ones, so the events
          // of one superblock come from one source in record order
          ev_sb[s] = 2 * $urandom_range(0, int'(cfg.blocks) / 2 - 1) + int'(s == JrnlSrcGc);
          ev_entry[s] = sb_entry_t'({$urandom(), $urandom(), $urandom(), $urandom()});
          // Some table writes are slow, so that a label waits for them while
          // the copy would read the entry before they land
          ev_wait[s] = ($urandom_range(0, 3) == 0) ? $urandom_range(100, 400) : $urandom_range(0, 6);
          rec = '0;
          rec.typ = JrSbErase;
          rec.map_idx = MapIdxWidth'(ev_sb[s]);
          rec.new_loc.ppa = PpaWidth'(ev_entry[s].erase_count);
          jrec[s] <= rec;
          jrec_valid[s] <= 1'b1;
          ev_state[s] = EvOffered;
        end
      end

      // Sources
      for (int s = 0; s < NumJrnlSources; s++) begin
        if (s != JrnlSrcUpd && (event_case || ev_state[s] != EvIdle)) continue;
        if (!(jrec_valid[s] && !jrec_ready[s])) begin
          if (s == JrnlSrcUpd && upd_credits == 0) begin
            jrec_valid[s] <= 1'b0;
          end else if (s == JrnlSrcUpd && directed_rec.size() != 0) begin
            jrec[s] <= directed_rec.pop_front();
            jrec_valid[s] <= 1'b1;
            upd_credits--;
          end else if (gen_records && !(s == 0 && upd_hold) && $urandom_range(0, 99) < record_pct && (!pad_at_once || $urandom_range(0, 19) == 0)) begin
            jrec[s] <= random_record();
            jrec_valid[s] <= 1'b1;
            if (s == JrnlSrcUpd) upd_credits--;
          end else begin
            jrec_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  function automatic int sb_in_part(input int sb);
    for (int p = 0; p < 2; p++) begin
      if (cfg.part[p].enable && sb >= int'(cfg.part[p].sb_first) && sb <= int'(cfg.part[p].sb_last)) return p;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checkpoint credit: CKPT_RATE per journal unit handed to the metadata
  // stream, at most 15, one per item started
  // ---------------------------------------------------------------------------

  task automatic clear_credit_model();
    ckpt_credit = 0;
    ckpt_credit_slack = 0;
    ckpt_next_copy = 0;
    ckpt_idle_cycles = 0;
    for (int c = 0; c < CkptCopies; c++) ckpt_copy_busy[c] = 1'b0;
  endtask

  // Table items of a round: superblock table segments, partition state and
  // bad-block table segments, which the format copies before it is done
  function automatic int table_items();
    return (int'(cfg.blocks) + 255) / 256 + 1 + (int'(cfg.blocks) + 511) / 512;
  endfunction

  // The log has space while it writes the first superblock after a format
  // and more are erased ahead of it than the eager limit (half the range, at
  // least the hold limit)
  function automatic bit log_has_space();
    int range;
    int hold_limit;
    int eager_limit;
    range = int'(cfg.meta_sb_last) - int'(cfg.meta_sb_first) + 1;
    hold_limit = (range > 2) ? 1 : 0;
    eager_limit = (range / 2 > hold_limit) ? range / 2 : hold_limit;
    return meta_range_usable && !log_left_first && (range - 1 > eager_limit);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_credit_model();
      ckpt_started_seen = 0;
      meta_range_usable = 1'b0;
    end else begin
      int started;
      int new_items;
      bit enabled;

      if (place_block >= 0 && place_block != int'(cfg.meta_sb_first)) log_left_first = 1'b1;

      // The block credits a journal unit when it loads its output register, one
      // unit ahead of the handshake seen here. Allow for that unit, and for any
      // CKPT_RATE change while it waited, with a slack of the largest rate used.
      if (int'(cfg.ckpt_rate) > ckpt_credit_slack) ckpt_credit_slack = int'(cfg.ckpt_rate);

      // Earn credit per journal unit
      if (meta_wr_valid && meta_wr_ready && meta_wr.tag < 4) begin
        int count;
        count = 0;
        while (count < RecordsPerUnit && read_beat(meta_wr.addr + 40'(16 * count)) != '0) count++;
        if (count < RecordsPerUnit) journal_pads_sent++;
        journal_sent_end = int'(meta_wr.oob.word) + count;
        journal_units_sent++;
        ckpt_credit += int'(cfg.ckpt_rate);
        if (ckpt_credit > CreditMax) ckpt_credit = CreditMax;
      end

      // Free a copy when its program completes
      if (meta_done_valid && meta_done.ok && meta_done.tag >= 4) ckpt_copy_busy[int'(meta_done.tag) - 4] = 1'b0;

      // Take a credit and the next copy per item started
      started = int'(dut.u_meta.u_ckpt.items_started_o);
      new_items = (started >= ckpt_started_seen) ? started - ckpt_started_seen : 0;
      ckpt_started_seen = started;
      for (int i = 0; i < new_items; i++) begin
        if (ckpt_copy_busy[ckpt_next_copy]) $fatal(1, "checkpoint item started while copy %0d was in use", ckpt_next_copy);
        ckpt_copy_busy[ckpt_next_copy] = 1'b1;
        ckpt_next_copy = (ckpt_next_copy + 1) % CkptCopies;
        if (formatting) begin
          format_copies++;
          if (format_copies > table_items()) $fatal(1, "format started %0d checkpoint items, the tables are %0d",
                                                    format_copies, table_items());
        end else if (log_has_space()) begin
          ckpt_credit--;
          ckpt_starts_checked++;
          if (ckpt_credit < -ckpt_credit_slack) $fatal(1, "checkpoint item started without credit (model credit %0d)", ckpt_credit + 1);
        end else if (ckpt_credit > 0) begin
          ckpt_credit--;
        end
        if (ckpt_idle_cycles > 0) ckpt_prompt_starts++;
      end

      // An idle checkpoint with credit and a free copy starts its next item soon
      enabled = state_ready && !formatting && !pwr_fail && !pf_active;
      if (enabled && new_items == 0 && ckpt_credit > ckpt_credit_slack && !ckpt_copy_busy[ckpt_next_copy] &&
          dut.u_meta.u_ckpt.quiet_o) begin
        ckpt_idle_cycles++;
        if (ckpt_idle_cycles > ckpt_idle_max) ckpt_idle_max = ckpt_idle_cycles;
        if (ckpt_idle_cycles > CkptIdleLimit) $fatal(1, "checkpoint idle for %0d cycles with model credit %0d and copy %0d free",
                                                     ckpt_idle_cycles, ckpt_credit, ckpt_next_copy);
      end else begin
        ckpt_idle_cycles = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset: every ready and valid output low, ready outputs up one edge after release
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      if (axi_req.b_ready || axi_req.r_ready || axi_req.aw_valid || axi_req.w_valid || axi_req.ar_valid) begin
        $fatal(1, "DRAM ready or valid high in reset");
      end
      if (jrec_ready != '0 || meta_wr_valid || mask_req_valid || erase_valid || set_valid || mapc_valid) begin
        $fatal(1, "ready or valid high in reset");
      end
      reset_cycles++;
      released = 1'b0;
      checked_release = 1'b0;
    end else if (released && !checked_release) begin
      checked_release = 1'b1;
      if (!axi_req.b_ready || !axi_req.r_ready) $fatal(1, "DRAM ready low after reset");
    end
  end

  always @(posedge clk) begin
    released = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Format checks
  // ---------------------------------------------------------------------------

  // Walk the region and the 16 bytes on either side in one loop. Verilator
  // unrolls a fixed 16-pass loop, with both region searches, at every call.
  task automatic check_zero(input logic [AddrWidth-1:0] start, input int bytes, input string name);
    for (int b = -16; b < bytes + 16; b++) begin
      logic [AddrWidth-1:0] addr;
      addr = start + 40'(b);
      if (b >= 0 && b < bytes) begin
        if (read_byte(addr) != 8'h00) $fatal(1, "%s: byte %0d not zero", name, b);
      end else if (!in_any_region(addr) && read_byte(addr) == 8'h00) begin
        // Bytes just outside the region keep their contents
        $fatal(1, "%s: byte %s the region cleared", name, (b < 0) ? "before" : "after");
      end
    end
  endtask

  function automatic bit in_any_region(input logic [AddrWidth-1:0] addr);
    for (int p = 0; p < 2; p++) begin
      logic [AddrWidth-1:0] start;
      if (!cfg.part[p].enable) continue;
      start = cfg.map_base + 40'(4 * cfg.part[p].map_base);
      if (addr >= start && addr < start + 40'(4 * cfg.part[p].capacity)) return 1'b1;
      for (int sb = int'(cfg.part[p].sb_first); sb <= int'(cfg.part[p].sb_last); sb++) begin
        logic [AddrWidth-1:0] bstart;
        bstart = cfg.bitmap_base + 40'(sb * 65536);
        if (addr >= bstart && addr < bstart + 40'(32 * cfg.pages)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic run_format();
    int waited;
    int invalidates_start;
    invalidates_start = invalidates;
    erases_seen.delete();
    sb_erase_fail.delete();
    sets_seen.delete();
    set_state.delete();
    bbt_expect.delete();
    bbt_writes = 0;
    for (int sb = 0; sb < 64; sb++) format_mask[sb] = good_mask(sb);

    // Start the metadata placement and the copies over, because format erases
    // the range and restarts the checkpoint before it copies the tables
    placed_in.delete();
    newest_order.delete();
    newest_label.delete();
    place_block = -1;
    place_fill = 0;
    meta_fresh = 1'b0;
    last_log_block = -1;
    clear_credit_model();
    format_copies = 0;
    formatting = 1'b1;
    @(posedge clk);
    #1 format_start = 1'b1;
    @(posedge clk);
    #1 format_start = 1'b0;
    waited = 0;
    while (!format_done) begin
      @(negedge clk);
      waited++;
      if (waited % 1000 == 0) $display("[%0d] format running: %0d erases, %0d sets", cycle, erases_seen.size(), sets_seen.size());
      if (waited > 200000) $fatal(1, "format did not finish");
      if (state_ready && !format_done) $fatal(1, "ready during format");
    end
    @(negedge clk);
    formatting = 1'b0;
    if (!state_ready) $fatal(1, "not ready after format");
    if (invalidates != invalidates_start + 1) $fatal(1, "map cache invalidated %0d times", invalidates - invalidates_start);
    if (head != 0 || durable != 0) $fatal(1, "sequences not reset by format");
    formats_done++;

    // Every table item copied at label 0 and on flash
    if (format_copies != table_items()) $fatal(1, "format copied %0d items, the tables are %0d", format_copies,
                                               table_items());
    for (int c = 0; c < CkptCopies; c++) if (ckpt_copy_busy[c]) $fatal(1, "copy %0d still in flight after format", c);
    if (newest_label.size() != table_items())
      $fatal(1, "%0d items on flash after format, the tables are %0d", newest_label.size(), table_items());
    foreach (newest_label[key]) if (newest_label[key] != 0) $fatal(1, "format copy %s labelled %0d", key, newest_label[key]);

    // Zeroed regions
    for (int p = 0; p < 2; p++) begin
      if (!cfg.part[p].enable) continue;
      check_zero(cfg.map_base + 40'(4 * cfg.part[p].map_base), 4 * int'(cfg.part[p].capacity),
                 $sformatf("map of partition %0d", p));
      for (int sb = int'(cfg.part[p].sb_first); sb <= int'(cfg.part[p].sb_last); sb++) begin
        check_zero(cfg.bitmap_base + 40'(sb * 65536), 32 * int'(cfg.pages), $sformatf("bitmap of superblock %0d", sb));
      end
    end

    // One erase per good die of every superblock, one set per data superblock
    for (int sb = 0; sb < 64; sb++) begin
      bit data;
      bit meta;
      logic [MaxMembers-1:0] mask;
      int good;
      data = sb_in_part(sb) >= 0;
      meta = sb >= int'(cfg.meta_sb_first) && sb <= int'(cfg.meta_sb_last);
      mask = format_mask[sb];
      good = $countones(mask);
      for (int ch = 0; ch < MaxChannels; ch++) begin
        for (int die = 0; die < MaxDiesPerCh; die++) begin
          bit expect_erase;
          string key;
          key = $sformatf("%0d.%0d.%0d", sb, ch, die);
          expect_erase = (data || meta) && (mask[ch * 8 + die * 2 +: 2] != 0);
          if (expect_erase != erases_seen.exists(key)) $fatal(1, "erase %s: expected %0d", key, expect_erase);
        end
      end
      if (data) begin
        sb_state_e expect_state;
        expect_state = (sb_erase_fail.exists(sb) || good < int'(cfg.min_members)) ? SbBad : SbFree;
        if (!sets_seen.exists(sb)) $fatal(1, "superblock %0d never set", sb);
        if (set_state[sb] != expect_state) $fatal(1, "superblock %0d set to %0d, expected %0d", sb, set_state[sb], expect_state);
      end else if (sets_seen.exists(sb)) begin
        $fatal(1, "superblock %0d outside the partitions was set", sb);
      end
    end
    // Every failed metadata plane marked bad
    foreach (bbt_expect[key]) $fatal(1, "failed metadata erase %s not marked bad", key);

    // Give the map and bitmap regions contents for the checkpoint copies
    fill_tables();

    // Start the credit over, as format does, and note whether the log
    // begins with every metadata superblock erased and usable
    ckpt_credit = 0;
    ckpt_credit_slack = 0;
    ckpt_idle_cycles = 0;
    log_left_first = 1'b0;
    meta_range_usable = 1'b1;
    for (int sb = int'(cfg.meta_sb_first); sb <= int'(cfg.meta_sb_last); sb++) begin
      if (!meta_usable(sb)) meta_range_usable = 1'b0;
    end
    $display("[%0d] format done in %0d cycles: %0d erases, %0d sets, %0d bad, %0d bad-block writes", cycle, waited,
             erases_seen.size(), sets_seen.size(), count_bad(), bbt_writes);
  endtask

  function automatic int count_bad();
    int n;
    n = 0;
    foreach (set_state[sb]) n += int'(set_state[sb] == SbBad);
    return n;
  endfunction

  // Random map entries and bitmap words, written behind the block's back
  // Keep every byte nonzero, so that a later format's zeroing shows at the region edges
  task automatic fill_tables();
    for (int p = 0; p < 2; p++) begin
      logic [AddrWidth-1:0] start;
      start = cfg.map_base + 40'(4096 * (int'(cfg.part[p].map_base) / 1024));
      for (int b = 0; b < 256 * ((int'(cfg.part[p].map_base) % 1024 + int'(cfg.part[p].capacity)) / 1024 + 1); b++)
        memory[36'((start + 40'(16 * b)) >> 4)] = {4{$urandom() | 32'h0101_0101}};
      for (int sb = int'(cfg.part[p].sb_first); sb <= int'(cfg.part[p].sb_last); sb++)
        for (int b = 0; b < 2 * int'(cfg.pages); b++)
          memory[36'((cfg.bitmap_base + 40'(sb * 65536 + 16 * b)) >> 4)] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
  endtask

  // Fill DRAM with a pattern so that zeroing shows
  task automatic dirty_regions();
    for (int p = 0; p < 2; p++) begin
      logic [AddrWidth-1:0] start;
      start = cfg.map_base + 40'(4 * cfg.part[p].map_base);
      for (int b = -32; b < 4 * int'(cfg.part[p].capacity) + 32; b += 16) begin
        memory[36'((start + 40'(b)) >> 4)] = {4{$urandom() | 32'h0101_0101}};
      end
    end
  endtask

  task automatic do_reset();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_models();
    #1 rst_n = 1'b1;
  endtask

  task automatic flush_and_wait(input string name);
    int waited;
    @(posedge clk);
    #1 flush = 1'b1;
    @(posedge clk);
    #1 flush = 1'b0;
    waited = 0;
    while (flush_target.size() != 0) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] %s: flush durable after %0d cycles, head %0d", cycle, name, waited, head);
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    #1 flush = 1'b1;
    @(posedge clk);
    #1 flush = 1'b0;
  endtask

  task automatic append_directed(input int count);
    int target;
    target = model_head + count;
    for (int k = 0; k < count; k++) directed_rec.push_back(random_record());
    while (model_head < target) @(posedge clk);
  endtask

  // Unit k finishes after unit k+1, and the durable pointer must wait for k
  task automatic case_unit_out_of_order();
    int first_k;
    int first_next;
    int fail_pct;
    int waited;
    fail_pct = meta_fail_pct;
    meta_fail_pct = 0;
    gen_records = 1'b0;
    // Let a source that already holds a record finish its handshake first
    while (jrec_valid != '0) @(posedge clk);
    flush_and_wait("before the directed case");
    waited = 0;
    while (durable != head || meta_q.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > FlushDeadline) $fatal(1, "ring never went idle before the directed case");
    end

    // Unit k with a few records, closed by a flush and held at the die
    first_k = model_head;
    meta_hold_first = first_k;
    append_directed(3);
    pulse_flush();

    // Unit k+1 behind it, closed by a second flush
    first_next = model_head;
    append_directed(2);
    pulse_flush();
    waited = 0;
    while (!covered.exists(first_next)) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "unit k+1 never reached flash");
      if (int'(durable) > first_k) $fatal(1, "durable %0d passed record %0d of the held unit", durable, first_k);
    end
    if (covered.exists(first_k)) $fatal(1, "unit k was not held");
    $display("[%0d] directed: unit k+1 (records %0d..) on flash, unit k (records %0d..) held, durable %0d",
             cycle, first_next, first_k, durable);

    // Hold on with unit k+1 done
    repeat (600) begin
      @(posedge clk);
      if (int'(durable) > first_k) $fatal(1, "durable %0d passed record %0d of the held unit", durable, first_k);
    end

    // Release unit k, then every record below the head is durable
    meta_hold_first = -1;
    waited = 0;
    while (int'(durable) != model_head) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "durable stuck at %0d after unit k finished", durable);
    end
    $display("[%0d] directed: unit k finished after unit k+1, durable reached %0d %0d cycles later",
             cycle, durable, waited);
    meta_fail_pct = fail_pct;
    gen_records = 1'b1;
  endtask

  // Four copies wait for a sealed unit whose program is held, and a record
  // then enters the next unit. No copy needs that record, so the unit must
  // stay open instead of costing one more journal program.
  task automatic case_ckpt_pad_next_unit();
    int waited;
    int pads_start;
    int fail_pct;
    int lone_record;
    $display("[%0d] checkpoint pad: start", cycle);
    fail_pct = meta_fail_pct;
    meta_fail_pct = 0;
    gen_records = 1'b0;
    cfg.ckpt_rate = 4'd0;
    while (jrec_valid != '0) @(posedge clk);

    // Drain the checkpoint and the ring
    waited = 0;
    while (dut.u_meta.u_ckpt.credit_q != '0 || !dut.u_meta.u_ckpt.quiet_o) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) $fatal(1, "checkpoint never paused before the pad case");
    end
    flush_and_wait("before the checkpoint pad case");
    waited = 0;
    while (durable != head || meta_q.size() != 0 || ckpt_copy_busy.or() != 1'b0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) $fatal(1, "ring or copies never went idle before the pad case");
    end
    if (dut.u_meta.u_log.short_o) $fatal(1, "metadata log short at the pad case");

    // Close a unit of two records by a short timeout and hold its program. Its
    // credit starts four items, whose copies wait for it.
    pads_start = journal_pads_sent;
    meta_hold_first = model_head;
    cfg.pad_timeout = 16'd64;
    cfg.ckpt_rate = 4'd6;
    append_directed(2);
    waited = 0;
    while (journal_pads_sent == pads_start) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) $fatal(1, "pad timeout never closed the held unit");
    end
    cfg.pad_timeout = 16'd3000;
    if (journal_sent_end != model_head) $fatal(1, "held unit ends at %0d, head %0d", journal_sent_end, model_head);
    waited = 0;
    while (ckpt_copy_busy.and() != 1'b1 || !dut.u_meta.u_ckpt.quiet_o) begin
      @(posedge clk);
      waited++;
      if (waited > 40000) $fatal(1, "four copies never waited for the held unit");
    end

    // A record for the next unit, which no copy needs
    lone_record = model_head;
    append_directed(1);
    repeat (1500) begin
      @(posedge clk);
      if (journal_pads_sent != pads_start + 1)
        $fatal(1, "unit with record %0d padded while every copy waits for a sealed unit", lone_record);
    end
    $display("[%0d] checkpoint pad: record %0d stays in the open unit while four copies wait", cycle,
             lone_record);

    meta_hold_first = -1;
    meta_fail_pct = fail_pct;
    cfg.ckpt_rate = 4'd2;
    gen_records = 1'b1;
  endtask

  // Power fail with the ring full: appends stop, the open unit is padded and every unit
  // not yet on flash goes out in one power-fail program once the spare superblock is known
  bit pf_on;
  bit meta_valid_before;

  always @(posedge clk) begin
    if (rst_n && pf_on) begin
      if (jrec_ready != '0) $fatal(1, "append accepted after the power fail");
      if (meta_wr_valid && !meta_valid_before) $fatal(1, "metadata write offered after the power fail");
    end
    meta_valid_before = meta_wr_valid;
  end

  task automatic case_power_fail();
    int waited;
    int pf_cycle;
    int journal_units;
    int covered_to;
    bit pads;
    record_pct = 90;
    gen_records = 1'b1;
    meta_stall = 1'b1;
    pf_spare_valid = 1'b0;
    repeat (4000) @(posedge clk);
    #1 pwr_fail = 1'b1;
    pf_cycle = cycle;
    @(posedge clk);
    #1 pf_on = 1'b1;
    gen_records = 1'b0;

    // No program while the spare superblock is unknown
    repeat (600) begin
      @(posedge clk);
      if (pf_req_valid) $fatal(1, "power-fail program without a spare superblock");
    end
    pf_spare_valid = 1'b1;
    waited = 0;
    while (!pf_req_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "no power-fail program after the spare superblock came");
    end
    if (b_q.size() != 0 || aw_q.size() != 0) $fatal(1, "power-fail program before the ring writes finished");
    if (pf_req.op != DieProgram || !pf_req.pf || pf_req.block != PfSpareSb || pf_req.page != 0 ||
        pf_req.die != 0 || pf_req_ch != 0 || pf_req.plane_mask != 2'b11 || pf_req.count != 8) begin
      $fatal(1, "power-fail header %p on channel %0d", pf_req, pf_req_ch);
    end

    // Journal units in sequence order from the oldest record not on flash, then pads
    journal_units = 0;
    covered_to = covered_prefix;
    pads = 1'b0;
    for (int i = 0; i < 8; i++) begin
      jrec_t rec;
      pf_index = ProgUnitIdxWidth'(i);
      #1;
      if (i == 0 && pf_unit != pf_req.first) $fatal(1, "first unit differs from the header");
      if (pf_unit.plane != 1'(i / 4) || pf_unit.unit != 2'(i % 4)) $fatal(1, "unit %0d placed at %0d.%0d", i, pf_unit.plane, pf_unit.unit);
      if (pf_unit.oob.seq != PfWriteSeq + 48'(i)) $fatal(1, "unit %0d write sequence %0d", i, pf_unit.oob.seq);
      if (pf_unit.oob.kind == OobJournal) begin
        if (pads) $fatal(1, "journal unit after a pad");
        rec = jrec_t'(read_beat(pf_unit.addr));
        if (int'(pf_unit.oob.word) != covered_to && !(journal_units == 0 && int'(pf_unit.oob.word) < covered_to)) begin
          $fatal(1, "journal unit %0d starts at record %0d, expected %0d", i, pf_unit.oob.word, covered_to);
        end
        if (rec.seq != pf_unit.oob.word || rec != records[int'(rec.seq)]) $fatal(1, "unit %0d first record differs", i);
        for (int r = 0; r < RecordsPerUnit; r++) begin
          rec = jrec_t'(read_beat(pf_unit.addr + 40'(16 * r)));
          if (rec == '0) break;
          if (rec != records[int'(pf_unit.oob.word) + r]) $fatal(1, "unit %0d record %0d differs in the ring", i, r);
          covered_to = int'(pf_unit.oob.word) + r + 1;
        end
        journal_units++;
      end else if (pf_unit.oob.kind == OobPad) begin
        pads = 1'b1;
      end else begin
        $fatal(1, "unit %0d of kind %0d", i, pf_unit.oob.kind);
      end
    end
    if (covered_to != model_head) $fatal(1, "power-fail units cover records up to %0d, head %0d", covered_to, model_head);
    @(posedge clk);
    if (pf_req_valid) $fatal(1, "power-fail program offered twice");
    $display("[%0d] power fail: %0d journal units up to record %0d in one program, %0d cycles after the warning",
             cycle, journal_units, covered_to, cycle - pf_cycle);
    meta_stall = 1'b0;
    pf_on = 1'b0;
    #1 pwr_fail = 1'b0;
    do_reset();
  endtask

  task automatic report(input string name);
    $display("[%0d] %s: head %0d durable %0d, units ok %0d failed %0d padded %0d, flushes %0d, full cycles %0d, most off flash %0d, longest reserved wait %0d",
             cycle, name, head, durable, units_ok, units_failed, units_padded, flushes, ready_low_cycles, max_off_flash,
             upd_wait_max);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'd2;
    cfg.dies_per_ch = 3'd2;
    cfg.planes = 2'd2;
    cfg.blocks = 12'd64;
    cfg.pages_tlc = 12'd64;
    cfg.pages_pslc = 12'd21;
    cfg.pages = 12'd64;
    cfg.map_base = 40'h01_0000_0000;
    cfg.bitmap_base = 40'h01_8000_0000;
    cfg.scratch_base = ScratchBase;
    cfg.part[0].enable = 1'b1;
    cfg.part[0].sb_first = 11'd2;
    cfg.part[0].sb_last = 11'd9;
    cfg.part[0].map_base = 30'd3;
    cfg.part[0].capacity = 31'd1001;
    cfg.part[1].enable = 1'b1;
    cfg.part[1].sb_first = 11'd10;
    cfg.part[1].sb_last = 11'd15;
    cfg.part[1].map_base = 30'd2000;
    cfg.part[1].capacity = 31'd1517;
    cfg.meta_sb_first = 11'd16;
    cfg.meta_sb_last = 11'd19;
    cfg.min_members = 7'd4;
    cfg.pad_timeout = 16'd3000;
    pwr_fail = 1'b0;
    pf_on = 1'b0;
    pf_spare_valid = 1'b1;
    pf_index = '0;
    format_start = 1'b0;
    mount_start = 1'b0;
    flush = 1'b0;
    jrec_valid = '0;
    event_owed = '0;
    event_case = 1'b0;
    meta_done_valid = 1'b0;
    erase_done_valid = 1'b0;
    mask_rsp_valid = 1'b0;
    meta_wr_ready = 1'b0;
    set_ready = 1'b0;
    mask_req_ready = 1'b0;
    erase_ready = 1'b0;
    bbt_ready = 1'b0;
    axi_rsp = '0;
    gen_records = 1'b0;
    record_pct = 30;
    meta_stall = 1'b0;
    b_slow = 1'b0;
    client_writes_max = 0;
    client_full_shared = 0;
    pad_at_once = 1'b0;
    reset_cycles = 0;
    released = 1'b0;
    meta_fail_pct = 15;
    cfg.ckpt_rate = 4'd2;
    part_wptr[0] = 31'd12345;
    part_wptr[1] = 31'd777;
    upd_idle = 1'b1;
    upd_busy = 0;
    info_req_ready = 1'b0;
    info_rsp_valid = 1'b0;
    mapc_ready = 1'b0;
    mapc_rsp_valid = 1'b0;
    mapc_rsp = '0;
    info_rsp = '0;
    clean_lo = '0;
    clean_hi = '0;
    formatting = 1'b0;
    place_order = 0;
    ckpt_units = 0;
    log_erases = 0;
    clear_models();

    do_reset();
    repeat (5) @(posedge clk);
    if (state_ready) $fatal(1, "ready after reset without format");

    // Wait five cycles before the format. The ring-fill check below is reached
    // with the traffic that this seed gives from that start.
    @(posedge clk);
    @(negedge clk);
    repeat (3) @(posedge clk);

    // Format
    dirty_regions();
    run_format();


    // Journal traffic with random flushes
    gen_records = 1'b1;
    for (int i = 0; i < 12; i++) begin
      repeat ($urandom_range(200, 1500)) @(posedge clk);
      if (i % 3 == 0) flush_and_wait("traffic");
    end
    report("traffic");

    // Journal units finishing out of order
    case_unit_out_of_order();

    // Start the ring-fill case from a fresh format, so that the metadata log
    // has erased superblocks ahead whatever traffic came before
    gen_records = 1'b0;
    do_reset();
    run_format();
    gen_records = 1'b1;

    // Hold every journal program so the ring fills and appends stop. Wait
    // until the metadata log has more than one erased superblock ahead,
    // because a log short of space holds the updates. The checkpoint is then
    // paused, because its copies would pad the open unit.
    begin
      int waited;
      waited = 0;
      while (dut.u_meta.u_log.short_o) begin
        @(posedge clk);
        waited++;
        if (waited > 400000) $fatal(1, "metadata log never had space");
      end
      $display("[%0d] metadata log has space after %0d cycles", cycle, waited);
    end
    cfg.ckpt_rate = 4'd0;
    begin
      int waited;
      waited = 0;
      while (dut.u_meta.u_ckpt.credit_q != '0 || !dut.u_meta.u_ckpt.quiet_o) begin
        @(posedge clk);
        waited++;
        if (waited > 100000) $fatal(1, "checkpoint never paused");
      end
    end
    record_pct = 90;
    meta_stall = 1'b1;
    repeat (4000) @(posedge clk);
    if (ready_low_cycles == 0 || max_off_flash < MaxOffFlash - 16) $fatal(1, "ring never filled (most off flash %0d)", max_off_flash);
    meta_stall = 1'b0;
    cfg.ckpt_rate = 4'd2;
    report("ring full");

    // Sparse appends so the pad timeout closes units
    begin
      int padded_start;
      padded_start = units_padded;
      record_pct = 1;
      repeat (12000) @(posedge clk);
      record_pct = 30;
      report("sparse");
      if (units_padded == padded_start) $fatal(1, "pad timeout never closed a unit");
    end

    // PAD_TIMEOUT 0 pads a unit as soon as it holds a record
    begin
      int padded_start;
      padded_start = units_padded;
      cfg.pad_timeout = 16'd0;
      pad_at_once = 1'b1;
      record_pct = 1;
      repeat (12000) @(posedge clk);
      gen_records = 1'b0;
      repeat (PadAtOnceDeadline + 100) @(posedge clk);
      if (durable != head) $fatal(1, "PAD_TIMEOUT 0: durable %0d short of head %0d", durable, head);
      if (units_padded - padded_start < 4) $fatal(1, "PAD_TIMEOUT 0 padded only %0d units", units_padded - padded_start);
      report("pad at once");
      pad_at_once = 1'b0;
      cfg.pad_timeout = 16'd3000;
      record_pct = 30;
      gen_records = 1'b1;
    end

    // Superblock events around the table copies: a copy labelled J must hold
    // every event below J and none at or above it
    begin
      int waited;
      $display("[%0d] superblock events: start", cycle);
      event_case_head = model_head;
      event_copies = 0;
      events_done = 0;
      owed_at_label = 0;
      cfg.ckpt_rate = 4'd6;
      event_case = 1'b1;
      waited = 0;
      while (event_copies < 8) begin
        @(posedge clk);
        waited++;
        if (waited % 20000 == 0) $display("[%0d] superblock events: %0d events, %0d table copies checked", cycle, events_done, event_copies);
        if (waited > 400000) $fatal(1, "only %0d table copies in the event case", event_copies);
      end
      event_case = 1'b0;
      while (ev_state[JrnlSrcAlloc] != EvIdle || ev_state[JrnlSrcGc] != EvIdle) @(posedge clk);
      cfg.ckpt_rate = 4'd2;
      $display("[%0d] superblock events: %0d events, %0d table copies checked, %0d cycles of a label waiting for a table write",
               cycle, events_done, event_copies, owed_at_label);
      if (owed_at_label == 0) $fatal(1, "no table segment label waited for an owed table write");
      report("superblock events");
    end

    // Keep the checkpoint going until the log has wrapped the metadata range
    begin
      int waited;
      cfg.ckpt_rate = 4'd6;
      waited = 0;
      while (log_erases < 6) begin
        @(posedge clk);
        waited++;
        if (waited % 20000 == 0) $display("[%0d] log wrap: %0d checkpoint units, %0d log erases", cycle, ckpt_units, log_erases);
        if (waited > 400000) $fatal(1, "metadata log erased only %0d superblocks", log_erases);
      end
      cfg.ckpt_rate = 4'd2;
      report("log wrap");
    end

    // Reset in traffic, then format again and carry on
    do_reset();
    if (state_ready) $fatal(1, "ready right after reset");
    $display("[%0d] reset under traffic done", cycle);
    gen_records = 1'b0;
    dirty_regions();

    // Hold erase completions so that the erase window of the format fills. Keep
    // every metadata superblock usable, because the CKPT_RATE 0 phase below needs
    // a log with space.
    held_sbs.delete();
    erase_hold = 1'b1;
    erase_hold_end = 0;
    erase_fail_off = 1'b1;
    run_format();
    erase_fail_off = 1'b0;
    erase_hold = 1'b0;
    if (held_sbs.size() != EraseWindow) begin
      $fatal(1, "%0d superblocks erased while completions were held, expected %0d", held_sbs.size(), EraseWindow);
    end
    $display("[%0d] format with held erases: %0d superblocks in the window", cycle, held_sbs.size());

    // Run with CKPT_RATE 0 while the log has space, so no item may start
    begin
      int units_before;
      int items_before;
      cfg.ckpt_rate = 4'd0;
      units_before = journal_units_sent;
      items_before = int'(dut.u_meta.u_ckpt.items_started_o);
      gen_records = 1'b1;
      repeat (3000) begin
        @(posedge clk);
        if (int'(dut.u_meta.u_ckpt.items_started_o) != items_before) $fatal(1, "checkpoint item started with CKPT_RATE 0 and log space left");
      end
      if (journal_units_sent - units_before < 3 || !log_has_space()) $fatal(1, "CKPT_RATE 0 phase did not run as intended");
      $display("[%0d] CKPT_RATE 0: %0d journal units sent and no checkpoint item started", cycle,
               journal_units_sent - units_before);
      cfg.ckpt_rate = 4'd2;
    end

    // A checkpoint pad for the copies closes only the unit they wait for
    case_ckpt_pad_next_unit();

    // Answer writes late while records and checkpoint copies flow, so the ring
    // and the copy engine together reach the client limit
    begin
      int copies_before;
      copies_before = ckpt_units;
      b_slow = 1'b1;
      record_pct = 90;
      cfg.ckpt_rate = 4'd6;
      client_writes_max = 0;
      client_full_shared = 0;
      repeat (8000) @(posedge clk);
      b_slow = 1'b0;
      record_pct = 30;
      cfg.ckpt_rate = 4'd2;
      flush_and_wait("slow write responses");
      $display("[%0d] slow write responses: at most %0d journal writes outstanding, %0d times full with copies open, %0d checkpoint units",
               cycle, client_writes_max, client_full_shared, ckpt_units - copies_before);
      if (client_writes_max != ClientWrites || client_full_shared == 0) $fatal(1, "the client limit was not reached with copies open");
    end

    repeat (6000) @(posedge clk);
    gen_records = 1'b0;
    // A record held at this point is above the flushed head, so let it in first
    while (jrec_valid != '0) @(posedge clk);
    flush_and_wait("final");
    begin
      int waited;
      waited = 0;
      while (durable != head) begin
        @(posedge clk);
        waited++;
        if (waited > FlushDeadline) $fatal(1, "durable never reached head");
      end
    end
    for (int s = 0; s < model_head; s++) begin
      if (!covered.exists(s)) $fatal(1, "record %0d never reached flash", s);
    end
    report("end");
    begin
      bit items[string];
      all_items(items);
      $display("[%0d] checkpoint: %0d units, %0d of %0d items seen, %0d log erases", cycle, ckpt_units,
               ckpt_items_seen.size(), items.size(), log_erases);
      foreach (items[key]) if (!ckpt_items_seen.exists(key)) $fatal(1, "item %s never checkpointed", key);
      foreach (ckpt_items_seen[key]) if (!items.exists(key)) $fatal(1, "unexpected item %s", key);
      if (ckpt_units < 2 * items.size() || log_erases < 6) $fatal(1, "checkpoint rounds or log erases too few");
      $display("[%0d] checkpoint credit: %0d starts checked while the log had space, %0d started promptly, longest idle with credit %0d cycles",
               cycle, ckpt_starts_checked, ckpt_prompt_starts, ckpt_idle_max);
      if (ckpt_starts_checked < CkptCopies || ckpt_prompt_starts < CkptCopies) $fatal(1, "checkpoint credit checks reached too rarely");
    end
    // A mount on a ready block is refused and leaves it ready
    #1 mount_start = 1'b1;
    @(posedge clk);
    #1 mount_start = 1'b0;
    begin
      bit answered = 1'b0;
      repeat (4) begin
        @(negedge clk);
        if (mount_done) begin
          answered = 1'b1;
          if (!mount_error) $fatal(1, "mount on a ready block not refused");
        end
      end
      if (!answered) $fatal(1, "mount on a ready block not answered");
    end
    if (!state_ready) $fatal(1, "refused mount dropped ready");
    $display("[%0d] mount on a ready block refused", cycle);
    case_power_fail();
    if (units_failed == 0 || units_padded == 0 || formats_done != 3 || reset_cycles < 4) $fatal(1, "a case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
