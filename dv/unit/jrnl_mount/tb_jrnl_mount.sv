// Mount sequencer testbench

module tb_jrnl_mount;
  import mw_pkg::*;

  localparam logic [AddrWidth-1:0] ScratchBase = 40'h01_0000_0000;
  localparam logic [AddrWidth-1:0] MapBase = 40'h02_0000_0000;
  localparam logic [AddrWidth-1:0] BitmapBase = 40'h03_0000_0000;
  localparam int Channels = 2;
  localparam int Dies = 2;
  localparam int Planes = 2;
  localparam int Pages = 8;
  localparam int Blocks = 64;
  localparam int MetaFirst = 60;
  localparam int MetaLast = 63;
  localparam int MetaCount = MetaLast - MetaFirst + 1;
  localparam int Members = Channels * Dies * Planes;
  localparam int Timeout = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic start;
  logic ready_in;
  logic tables_ready;
  logic busy;
  logic done;
  logic error;
  logic invalidate;
  logic restart;
  logic [JrnlSeqWidth-1:0] restart_seq;
  logic [MountEpochWidth-1:0] restart_epoch;
  logic [WriteSeqWidth-1:0] restart_write_seq;
  logic [SbWidth-1:0] restart_meta_sb;
  logic hold;
  logic log_room;
  logic [23:0] restart_resume;
  logic group_valid;
  logic [SbWidth-1:0] group_end;
  logic [23:0] group_count;
  logic [SbWidth-1:0] restart_tail_sb;
  rd_req_t rd_req;
  logic rd_valid;
  logic rd_ready;
  rd_done_t rd_done;
  logic rd_done_valid;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  sb_set_t set;
  logic set_valid;
  logic set_ready;
  bbt_wr_t bbt_wr;
  logic bbt_wr_valid;
  logic bbt_ready;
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
  bbt_wr_t mount_bbt;
  logic mount_bbt_valid;
  bbt_wr_t engine_bbt;
  logic engine_bbt_valid;
  logic mount_mask_valid;
  logic [SbWidth-1:0] mount_mask_sb;
  logic mount_mask_ready;
  logic mount_mask_rsp_valid;
  logic [SbWidth-1:0] mount_erase_sb;
  logic mount_erase_valid;
  logic engine_ready;
  logic engine_done_valid;
  logic [SbWidth-1:0] engine_done_sb;
  logic [1:0] engine_done_ctx;
  logic [MemberWidth:0] engine_done_members;
  logic engine_done_failed;
  logic engine_idle;
  logic [SbWidth-1:0] mask_sb_taken;
  logic wptr_valid;
  logic wptr_part;
  logic [LbaWidth:0] wptr;
  logic replay_start;
  mount_ctx_t replay_ctx;
  logic replay_end_valid;
  mount_end_t replay_end;
  logic replay_live;
  logic replay_done;
  logic replay_error;
  dir_req_t dir_req;
  logic dir_req_valid;
  logic dir_req_ready;
  dir_rsp_t dir_rsp;
  logic dir_rsp_valid;
  rd_req_t replay_rd;
  logic replay_rd_valid;
  logic replay_rd_ready;
  axi_ax_t replay_ar;
  logic replay_ar_valid;
  logic replay_ar_ready;
  axi_r_t replay_r;
  logic replay_r_valid;
  logic replay_r_ready;
  logic replay_set_ready;
  logic replay_bbt_ready;
  logic replay_mask_req_ready;
  logic replay_mask_rsp_valid;

  mw_jrnl_mount dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cfg_i                  (cfg),
      .start_i                (start),
      .ready_i                (ready_in),
      .tables_ready_i         (tables_ready),
      .busy_o                 (busy),
      .done_o                 (done),
      .error_o                (error),
      .mapc_invalidate_o      (invalidate),
      .restart_o              (restart),
      .restart_seq_o          (restart_seq),
      .restart_epoch_o        (restart_epoch),
      .restart_write_seq_o    (restart_write_seq),
      .restart_meta_sb_o      (restart_meta_sb),
      .restart_tail_sb_o      (restart_tail_sb),
      .restart_resume_o       (restart_resume),
      .group_valid_o          (group_valid),
      .group_end_o            (group_end),
      .group_count_o          (group_count),
      .round_items_i          (24'(items.size())),
      .hold_o                 (hold),
      .log_room_i             (log_room),
      .rd_req_o               (rd_req),
      .rd_valid_o             (rd_valid),
      .rd_ready_i             (rd_ready),
      .rd_done_i              (rd_done),
      .rd_done_valid_i        (rd_done_valid),
      .axi_req_o              (axi_req),
      .axi_rsp_i              (axi_rsp),
      .set_o                  (set),
      .set_valid_o            (set_valid),
      .set_ready_i            (set_ready),
      .bbt_wr_o               (mount_bbt),
      .bbt_wr_valid_o         (mount_bbt_valid),
      .bbt_ready_i            (bbt_ready && !engine_bbt_valid),
      .mask_req_valid_o       (mount_mask_valid),
      .mask_req_sb_o          (mount_mask_sb),
      .mask_req_ready_i       (mount_mask_ready),
      .mask_rsp_valid_i       (mount_mask_rsp_valid),
      .erase_sb_o             (mount_erase_sb),
      .erase_valid_o          (mount_erase_valid),
      .erase_ready_i          (engine_ready),
      .erase_done_i           (engine_done_valid),
      .wptr_valid_o           (wptr_valid),
      .wptr_part_o            (wptr_part),
      .wptr_o                 (wptr),
      .replay_start_o         (replay_start),
      .replay_ctx_o           (replay_ctx),
      .replay_end_valid_i     (replay_end_valid),
      .replay_end_i           (replay_end),
      .replay_live_o          (replay_live),
      .replay_done_i          (replay_done),
      .replay_error_i         (replay_error),
      .dir_req_i              (dir_req),
      .dir_req_valid_i        (dir_req_valid),
      .dir_req_ready_o        (dir_req_ready),
      .dir_rsp_o              (dir_rsp),
      .dir_rsp_valid_o        (dir_rsp_valid),
      .replay_rd_i            (replay_rd),
      .replay_rd_valid_i      (replay_rd_valid),
      .replay_rd_ready_o      (replay_rd_ready),
      .replay_ar_i            (replay_ar),
      .replay_ar_valid_i      (replay_ar_valid),
      .replay_ar_ready_o      (replay_ar_ready),
      .replay_r_o             (replay_r),
      .replay_r_valid_o       (replay_r_valid),
      .replay_r_ready_i       (replay_r_ready),
      .replay_set_i           ('0),
      .replay_set_valid_i     (1'b0),
      .replay_set_ready_o     (replay_set_ready),
      .replay_bbt_i           ('0),
      .replay_bbt_valid_i     (1'b0),
      .replay_bbt_ready_o     (replay_bbt_ready),
      .replay_mask_req_valid_i(1'b0),
      .replay_mask_req_sb_i   ('0),
      .replay_mask_req_ready_o(replay_mask_req_ready),
      .replay_mask_rsp_valid_o(replay_mask_rsp_valid),
      .replay_wptr_valid_i    (1'b0),
      .replay_wptr_part_i     (1'b0),
      .replay_wptr_i          ('0)
  );

  // Stop at the first error, as the other unit testbenches do
  function automatic void fail(string what);
    $fatal(1, "ERROR %0t: %s", $time, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Flash: the metadata units and the content of each copy
  // ---------------------------------------------------------------------------

  typedef struct {
    oob_t oob;
    bit   torn;
    int   sig;
  } unit_t;

  unit_t flash[int];  // key: PPA value
  logic [127:0] table_beats[int];  // beats of superblock table, partition and bad-block copies, key sig * 256 + beat
  bit is_table[int];

  function automatic logic [127:0] table_beat(int sig, int beat);
    return table_beats[sig * 256 + beat];
  endfunction

  function automatic int ppa_key(int sb, int page, int ch, int die, int plane, int unit);
    ppa_t p;
    p = '{block: SbWidth'(sb), page: PageWidth'(page), ch: ChWidth'(ch), die: DieWidth'(die),
          plane: PlaneWidth'(plane), unit: UnitWidth'(unit)};
    return int'(p);
  endfunction

  function automatic int block_of(int key);
    return key >> (PpaWidth - SbWidth);
  endfunction

  function automatic int page_of(int key);
    return (key >> 8) & ((1 << PageWidth) - 1);
  endfunction

  function automatic logic [127:0] data_beat(int sig, int beat);
    logic [127:0] v;
    v = {32'(sig), 32'(beat), 32'(sig * 31 + beat), 32'hA5A5_0000 ^ 32'(beat)};
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM with garbage where nothing was written
  // ---------------------------------------------------------------------------

  logic [127:0] dram[longint];

  function automatic logic [127:0] dram_read(longint addr);
    longint k = addr >> 4;
    if (dram.exists(k)) return dram[k];
    return {32'(k * 2654435761), 32'(k ^ 32'h5bd1e995), 32'(k * 40503), 32'hDEAD_0000 ^ 32'(k)};
  endfunction

  function automatic void dram_write(longint addr, logic [127:0] data, logic [15:0] strb);
    logic [127:0] v = dram_read(addr);
    for (int b = 0; b < 16; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    dram[addr >> 4] = v;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slave: in-order reads and writes with random latency
  // ---------------------------------------------------------------------------

  typedef struct {
    axi_ax_t ax;
    int      due;
  } ax_entry_t;

  ax_entry_t ar_q[$];
  ax_entry_t aw_q[$];
  int r_beat;
  int w_beat;
  logic [AxiIdWidth-1:0] b_pending[$];
  int b_due[$];
  int cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Random readies change away from the sampling edge
  bit ar_rdy, aw_rdy, w_rdy, rd_rdy, set_rdy, bbt_rdy, mask_rdy, erase_rdy;

  always @(negedge clk) begin
    ar_rdy = ($urandom % 4) != 0;
    aw_rdy = ($urandom % 4) != 0;
    w_rdy = (aw_q.size() != 0) && (($urandom % 4) != 0);
    rd_rdy = (($urandom % 3) != 0) && (reads.size() < 48);
    set_rdy = ($urandom % 3) == 0;
    bbt_rdy = ($urandom % 2) == 0;
    mask_rdy = ($urandom % 2) == 0;
    erase_rdy = ($urandom % 2) == 0;
  end

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_rdy;
    axi_rsp.aw_ready = aw_rdy;
    axi_rsp.w_ready = w_rdy;
    if (ar_q.size() != 0 && ar_q[0].due <= cycle) begin
      axi_rsp.r_valid = 1'b1;
      axi_rsp.r.id = ar_q[0].ax.id;
      axi_rsp.r.data = dram_read(longint'(ar_q[0].ax.addr) + 16 * r_beat);
      axi_rsp.r.last = (r_beat == int'(ar_q[0].ax.len));
    end
    if (b_pending.size() != 0 && b_due[0] <= cycle) begin
      axi_rsp.b_valid = 1'b1;
      axi_rsp.b.id = b_pending[0];
    end
  end

  // Hold the random readies of one cycle for the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (axi_req.ar.addr[3:0] != 0) fail("unaligned AR");
        if ((axi_req.ar.addr[11:0] + 16 * (axi_req.ar.len + 1)) > 4096) fail("AR crosses 4 KiB");
        ar_q.push_back('{ax: axi_req.ar, due: cycle + 4 + $urandom % 30});
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r.last) begin
          void'(ar_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_q.push_back('{ax: axi_req.aw, due: 0});
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        dram_write(longint'(aw_q[0].ax.addr) + 16 * w_beat, axi_req.w.data, axi_req.w.strb);
        if (axi_req.w.last != (w_beat == int'(aw_q[0].ax.len))) fail("W last misplaced");
        if (axi_req.w.last) begin
          b_pending.push_back(aw_q[0].ax.id);
          b_due.push_back(cycle + 2 + $urandom % 20);
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_pending.pop_front());
        void'(b_due.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die reads: out of order, one completion a cycle
  // ---------------------------------------------------------------------------

  typedef struct {
    rd_req_t req;
    int      due;
  } read_t;

  read_t reads[$];
  int unsigned scan_reads;

  assign rd_ready = rst_n && rd_rdy;

  always @(posedge clk) begin
    rd_done_valid <= 1'b0;
    if (rst_n) begin
      if (rd_valid && rd_ready) begin
        reads.push_back('{req: rd_req, due: cycle + 3 + $urandom % 60});
        if (rd_req.oob_only) scan_reads++;
      end
      // Complete one ready read, not always the oldest
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].due <= cycle && (($urandom % 2) == 0 || i == reads.size() - 1)) begin
          rd_done_t d;
          int key;
          key = int'(reads[i].req.ppa);
          d = '0;
          d.src = reads[i].req.src;
          d.tag = reads[i].req.tag;
          d.ppa = reads[i].req.ppa;
          d.addr = reads[i].req.addr;
          if (flash.exists(key)) begin
            d.err = flash[key].torn;
            d.oob = flash[key].torn ? oob_t'({$urandom, $urandom, $urandom, $urandom}) : flash[key].oob;
          end
          if (!reads[i].req.oob_only && !d.err) begin
            for (int b = 0; b < 256; b++) begin
              logic [127:0] v;
              if (!flash.exists(key)) v = '1;
              else if (is_table.exists(flash[key].sig)) v = table_beat(flash[key].sig, b);
              else v = data_beat(flash[key].sig, b);
              dram_write(longint'(reads[i].req.addr) + 16 * b, v, '1);
            end
          end
          rd_done <= d;
          rd_done_valid <= 1'b1;
          reads.delete(i);
          break;
        end
      end
    end
  end

  // Shared erase engine between the mount and the table and die models, wired
  // as in the journal
  mw_jrnl_erase u_erase (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .req_sb_i            (mount_erase_sb),
      .req_mark_i          (1'b1),
      .req_ctx_i           (2'b01),
      .req_valid_i         (mount_erase_valid),
      .req_ready_o         (engine_ready),
      .done_sb_o           (engine_done_sb),
      .done_ctx_o          (engine_done_ctx),
      .done_members_o      (engine_done_members),
      .done_failed_o       (engine_done_failed),
      .done_valid_o        (engine_done_valid),
      .done_ready_i        (1'b1),
      .idle_o              (engine_idle),
      .ext_mask_req_valid_i(mount_mask_valid),
      .ext_mask_req_sb_i   (mount_mask_sb),
      .ext_mask_req_ready_o(mount_mask_ready),
      .ext_mask_rsp_valid_o(mount_mask_rsp_valid),
      .mask_req_valid_o    (mask_req_valid),
      .mask_req_sb_o       (mask_req_sb),
      .mask_req_ready_i    (mask_req_ready),
      .mask_rsp_valid_i    (mask_rsp_valid),
      .mask_rsp_i          (mask_rsp),
      .erase_o             (erase),
      .erase_valid_o       (erase_valid),
      .erase_ready_i       (erase_ready),
      .erase_done_i        (erase_done),
      .erase_done_valid_i  (erase_done_valid),
      .bbt_wr_o            (engine_bbt),
      .bbt_wr_valid_o      (engine_bbt_valid),
      .bbt_ready_i         (bbt_ready)
  );

  assign bbt_wr = engine_bbt_valid ? engine_bbt : mount_bbt;
  assign bbt_wr_valid = engine_bbt_valid || mount_bbt_valid;

  // ---------------------------------------------------------------------------
  // Superblock table, bad-block table, masks, erases and write pointers
  // ---------------------------------------------------------------------------

  sb_set_t sets[int];
  int set_count;
  bit bad_written[int];  // block * 64 + member
  logic [LbaWidth:0] wptr_seen[2];
  int wptr_count;
  logic [MaxMembers-1:0] good_mask[int];
  int erased[$];  // block * 64 + member of each erased member
  int mask_wait;
  int fail_member;
  int fail_block;

  assign set_ready = set_rdy;
  assign bbt_ready = bbt_rdy;
  assign mask_req_ready = (mask_wait < 0) && mask_rdy;
  assign erase_ready = erase_rdy;

  typedef struct {
    erase_req_t req;
    int due;
  } erase_t;

  erase_t erases[$];

  always @(posedge clk) begin
    mask_rsp_valid <= 1'b0;
    erase_done_valid <= 1'b0;
    if (!rst_n) begin
      mask_wait <= -1;
    end else begin
      if (set_valid && set_ready) begin
        if (sets.exists(int'(set.sb))) fail($sformatf("superblock %0d loaded twice", set.sb));
        sets[int'(set.sb)] = set;
        set_count++;
      end
      if (bbt_wr_valid && bbt_ready) begin
        bad_written[int'(bbt_wr.block) * 64 + int'(bbt_wr.member)] = 1;
        if (good_mask.exists(int'(bbt_wr.block)))
          good_mask[int'(bbt_wr.block)][bbt_wr.member] = 1'b0;
      end
      if (wptr_valid) begin
        wptr_seen[wptr_part] = wptr;
        wptr_count++;
      end
      if (mask_req_valid && mask_req_ready) begin
        mask_wait <= 2;
        mask_sb_taken <= mask_req_sb;
      end
      else if (mask_wait > 0) mask_wait <= mask_wait - 1;
      else if (mask_wait == 0) begin
        mask_rsp_valid <= 1'b1;
        mask_rsp <= good_mask.exists(int'(mask_sb_taken)) ? good_mask[int'(mask_sb_taken)] : '0;
        mask_wait <= -1;
      end
      if (erase_valid && erase_ready) erases.push_back('{req: erase, due: cycle + 5 + $urandom % 40});
      if (erases.size() != 0 && erases[0].due <= cycle) begin
        erase_done_t d;
        erase_req_t e;
        e = erases[0].req;
        d = '0;
        d.tag = e.tag;
        for (int p = 0; p < Planes; p++) begin
          if (e.plane_mask[p]) begin
            int member;
            member = int'(e.ch) * 8 + int'(e.die) * 2 + p;
            erased.push_back(int'(e.block) * 64 + member);
            if (member == fail_member && int'(e.block) == fail_block) begin
              d.status = DieEraseFail;
              d.fail_mask[p] = 1'b1;
            end
          end
        end
        erase_done <= d;
        erase_done_valid <= 1'b1;
        void'(erases.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The metadata log a test starts from
  // ---------------------------------------------------------------------------

  typedef struct {
    int kind;
    int index;
  } item_t;

  item_t items[$];
  int part_map_base[2] = '{0, 4500};
  int part_capacity[2] = '{5000, 3000};
  int journal_start;
  int journal_mark;
  int next_sig;
  longint write_seq;
  int journal_head;
  int epoch;
  bit journal_from_zero;  // the log starts with an intact journal unit at sequence 0

  // Items of the configuration in round order
  function automatic void build_items();
    items.delete();
    for (int p = 0; p < 2; p++)
      for (int s = part_map_base[p] / 1024; s <= (part_map_base[p] + part_capacity[p] - 1) / 1024; s++)
        items.push_back('{int'(OobCkptMap), s});
    for (int sb = 0; sb < 60; sb++) items.push_back('{int'(OobCkptBitmap), 16 * sb});
    items.push_back('{int'(OobCkptSbt), 0});
    items.push_back('{int'(OobCkptPart), 0});
    items.push_back('{int'(OobCkptBbt), 0});
  endfunction

  // Slot positions of one superblock that carry data, in stripe order
  int positions[$];

  // Walk the slots in one loop, unit fastest and page slowest. Verilator
  // unrolls short nested loops at every call, which multiplies the model.
  function automatic void fill_positions(int sb);
    positions.delete();
    for (int slot = 0; slot < Pages * Dies * Channels * Planes * 4; slot++) begin
      int unit = slot % 4;
      int plane = (slot / 4) % Planes;
      int ch = (slot / (4 * Planes)) % Channels;
      int die = (slot / (4 * Planes * Channels)) % Dies;
      int page = slot / (4 * Planes * Channels * Dies);

      // The last member in stripe order holds parity
      if (ch == Channels - 1 && die == Dies - 1 && plane == Planes - 1) continue;
      positions.push_back(ppa_key(sb, page, ch, die, plane, unit));
    end
  endfunction

  function automatic void place(int key, oob_t oob, bit torn);
    unit_t u;
    u.oob = oob;
    u.torn = torn;
    u.sig = next_sig++;
    flash[key] = u;
  endfunction

  function automatic void fill_table_image(int sig, int kind);
    for (int b = 0; b < 256; b++) begin
      logic [127:0] v = {$urandom, $urandom, $urandom, $urandom};
      if (kind == OobCkptSbt) begin
        sb_entry_t e;
        e = sb_entry_t'(v[$bits(sb_entry_t)-1:0]);
        e.state = sb_state_e'($urandom % 6);

        // Make every fourth entry a victim, half of them taken from RETIRING
        if (b % 4 == 3) begin
          e.state = SbVictim;
          e.was_retiring = (b % 8 == 7);
        end
        v[$bits(sb_entry_t)-1:0] = e;
      end else if (kind == OobCkptBbt) begin
        // Mostly good blocks, a few members bad
        for (int h = 0; h < 2; h++) begin
          v[64*h+:64] = '1;
          if ($urandom % 4 == 0) v[64*h+$urandom%64] = 1'b0;
        end
      end
      table_beats[sig * 256 + b] = v;
      is_table[sig] = 1;
    end
  endfunction

  // Write units in ring order from the oldest superblock, rounds of items with
  // journal units between them, some torn and some sent twice
  int oldest_sb;
  int used_sbs;
  int fill_end;

  // Copy each item once, so that the oldest superblock holds newest copies
  bit copies_once;

  function automatic void build_log(int missing_item, bit pf_page);
    bit wrapped = 0;
    int pos;
    int sb_index;
    int item_index;
    flash.delete();
    table_beats.delete();
    is_table.delete();
    next_sig = 1;
    write_seq = 1000 + $urandom % 1000;
    journal_head = journal_from_zero ? 0 : journal_start + $urandom % 200;
    // Epochs up to the top of the 16-bit range, so that its high byte in oob.aux is used
    epoch = ($urandom % 2) ? 65535 - int'($urandom % 4) : int'($urandom % 65536);
    item_index = 0;

    // A torn erase left one unused superblock unreadable
    for (int sb = MetaFirst; sb <= MetaLast; sb++) begin
      int d = (sb - oldest_sb + MetaCount) % MetaCount;
      if (d >= used_sbs && ($urandom % 2) == 0) begin
        fill_positions(sb);
        foreach (positions[p]) if (p % 3 == 0) place(positions[p], '0, 1'b1);
      end
    end

    for (sb_index = 0; sb_index < used_sbs; sb_index++) begin
      int sb = MetaFirst + (oldest_sb - MetaFirst + sb_index) % MetaCount;
      int limit;
      fill_positions(sb);
      limit = (sb_index == used_sbs - 1) ? fill_end : positions.size();
      for (pos = 0; pos < limit; pos++) begin
        oob_t oob;
        int pick = $urandom % 10;
        bit first = journal_from_zero && (sb_index == 0) && (pos == 0);
        if (first || (copies_once && wrapped && pick >= 5)) pick = 0;
        oob = '0;
        oob.seq = WriteSeqWidth'(write_seq++);
        oob.epoch = 8'(epoch);
        oob.aux[15:8] = 8'(epoch >> 8);
        if (pick < 3) begin
          // Journal unit of a random number of records, sometimes written twice
          oob.kind = OobJournal;
          oob.word = 32'(journal_head);
          place(positions[pos], oob, (($urandom % 20) == 0) && (journal_head != journal_mark) && !first);
          if (($urandom % 8) == 0 && pos + 1 < limit) begin
            pos++;
            oob.seq = WriteSeqWidth'(write_seq++);
            place(positions[pos], oob, 1'b0);
          end
          // Land one unit on the mark, the highest key before a wrap of the key
          if (int'(32'(journal_mark) - 32'(journal_head)) > 0 &&
              int'(32'(journal_mark) - 32'(journal_head)) <= 256)
            journal_head = journal_mark;
          else journal_head += 1 + $urandom % 256;
        end else if (pick == 3) begin
          oob.kind = OobPad;
          place(positions[pos], oob, 1'b0);
        end else if (pick == 4) begin
          // An item of another configuration
          oob.kind = ($urandom % 2) ? OobCkptMap : OobCkptBitmap;
          oob.index = ($urandom % 2) ? 20'd200 : 20'(16 * 61);
          oob.word = 32'(journal_head);
          place(positions[pos], oob, 1'b0);
        end else begin
          item_t it = items[item_index];
          bit torn = ($urandom % 12) == 0;
          oob.kind = oob_kind_e'(it.kind);
          oob.index = 20'(it.index);
          oob.word = 32'(journal_head);
          if (item_index == missing_item) torn = 1'b1;
          place(positions[pos], oob, torn);
          if (it.kind inside {OobCkptSbt, OobCkptPart, OobCkptBbt})
            fill_table_image(flash[positions[pos]].sig, it.kind);
          // A torn copy is sent again with the same label
          if (!torn || item_index == missing_item) item_index = (item_index + 1) % items.size();
          if (item_index == 0) wrapped = 1;
        end
      end
    end

    // A power-fail program on page 0 of the next superblock
    if (pf_page) begin
      int sb = MetaFirst + (oldest_sb - MetaFirst + used_sbs) % MetaCount;
      oob_t oob = '0;
      oob.kind = OobJournal;
      oob.seq = WriteSeqWidth'(write_seq++);
      oob.epoch = 8'(epoch);
      oob.aux[15:8] = 8'(epoch >> 8);
      oob.word = 32'(journal_head);
      fill_positions(sb);
      foreach (positions[p]) if (page_of(positions[p]) == 0) flash.delete(positions[p]);
      place(positions[0], oob, 1'b0);
      journal_head += 5;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results from the log
  // ---------------------------------------------------------------------------

  function automatic bit later(int a, int b);
    return (a != b) && (int'(a - b) > 0);
  endfunction

  function automatic string item_name(int kind, int index);
    return $sformatf("item %0d/%0d", kind, index);
  endfunction

  int best_key[string];
  bit all_found;
  bit segment_missing;
  int oldest_label;
  longint newest_seq;
  int newest_epoch;
  int newest_sb;
  int min_sb;
  int unsigned start_first;
  bit start_found;
  int start_keys[$];

  function automatic void expect_log();
    longint sb_newest[int];
    best_key.delete();
    all_found = 1;
    newest_seq = -1;
    foreach (flash[k]) begin
      unit_t u = flash[k];
      if (u.torn || !(u.oob.kind inside {OobJournal, OobCkptMap, OobCkptBitmap, OobCkptSbt,
                                         OobCkptPart, OobCkptBbt})) continue;
      if (newest_seq < 0 || longint'(u.oob.seq) > newest_seq) begin
        newest_seq = longint'(u.oob.seq);
        newest_epoch = int'(oob_epoch(u.oob));
        newest_sb = block_of(k);
      end
      if (!sb_newest.exists(block_of(k)) || longint'(u.oob.seq) > sb_newest[block_of(k)])
        sb_newest[block_of(k)] = longint'(u.oob.seq);
      if (u.oob.kind != OobJournal) begin
        string n = item_name(int'(u.oob.kind), int'(u.oob.index));
        if (!best_key.exists(n)) best_key[n] = k;
        else begin
          oob_t b = flash[best_key[n]].oob;
          if (later(int'(u.oob.word), int'(b.word)) ||
              (u.oob.word == b.word && u.oob.seq > b.seq)) best_key[n] = k;
        end
      end
    end

    // Take the first superblock with a unit after the newest, in ring order
    for (int d = 1; d <= MetaCount; d++) begin
      int b = MetaFirst + (newest_sb - MetaFirst + d) % MetaCount;
      if (sb_newest.exists(b)) begin
        min_sb = b;
        break;
      end
    end

    oldest_label = 0;
    segment_missing = 0;
    foreach (items[i]) begin
      string n = item_name(items[i].kind, items[i].index);
      if (!best_key.exists(n)) begin
        all_found = 0;
        if (items[i].kind inside {OobCkptMap, OobCkptBitmap}) segment_missing = 1;
      end else begin
        int j = int'(flash[best_key[n]].oob.word);
        if (i == 0 || later(oldest_label, j)) oldest_label = j;
      end
    end

    // A map or bitmap segment without a copy is zeroed and stands at label 0
    if (segment_missing) oldest_label = 0;

    // Journal unit with the highest first sequence from the oldest label minus 255
    start_found = 0;
    start_keys.delete();
    foreach (flash[k]) begin
      unit_t u = flash[k];
      int unsigned top = oldest_label;
      int unsigned low = (top >= 255) ? top - 255 : 0;
      int unsigned f = u.oob.word;
      if (u.torn || u.oob.kind != OobJournal || f < low || f > top) continue;
      if (!start_found || f > start_first) begin
        start_found = 1;
        start_first = f;
        start_keys.delete();
      end
      if (f == start_first) start_keys.push_back(k);
    end
    need_expect();
  endfunction

  // Restart superblock: the one after the newest, or the newest when it is reused
  bit reuse_newest;
  bit free_front;
  int lead_zero;

  function automatic int restart_expected();
    if (reuse_newest) return newest_sb;
    return (newest_sb == MetaLast) ? MetaFirst : newest_sb + 1;
  endfunction

  function automatic int ring_ahead(int sb);
    return (sb - min_sb + MetaCount) % MetaCount;
  endfunction

  // Oldest superblock kept: the first from the oldest one in use that holds the
  // newest copy of an item or the start unit of the replay
  function automatic int kept_expected();
    int kept = newest_sb;
    bit whole = all_found;
    if (segment_missing || !all_found || !start_found) return min_sb;
    if (((newest_sb == MetaLast) ? MetaFirst : newest_sb + 1) == min_sb) return min_sb;

    // Take the oldest superblock when every item comes from a newest epoch without journal units
    foreach (items[i]) begin
      unit_t u = flash[best_key[item_name(items[i].kind, items[i].index)]];
      if (int'(oob_epoch(u.oob)) != newest_epoch) whole = 0;
    end
    foreach (flash[k]) begin
      if (!flash[k].torn && flash[k].oob.kind == OobJournal && int'(oob_epoch(flash[k].oob)) == newest_epoch)
        whole = 0;
    end
    if (whole) return min_sb;

    foreach (items[i]) begin
      int sb = block_of(best_key[item_name(items[i].kind, items[i].index)]);
      if (ring_ahead(sb) < ring_ahead(kept)) kept = sb;
    end
    foreach (start_keys[i]) if (ring_ahead(block_of(start_keys[i])) < ring_ahead(kept)) kept = block_of(start_keys[i]);
    return kept;
  endfunction

  function automatic int tail_expected();
    if (reuse_newest) return min_sb;
    if (free_front) return MetaFirst + (min_sb - MetaFirst + lead_zero) % MetaCount;
    return kept_expected();
  endfunction

  // ---------------------------------------------------------------------------
  // Items each superblock in use waits for, from the rule of the specification
  // ---------------------------------------------------------------------------

  int need_count[int];
  int need_resume;
  bit [31:0] high_first[int];
  bit [31:0] low_first[int];
  bit [31:0] end_bound[int];

  // Count for every ring position from the oldest superblock, with the copies
  // in the newest superblock taken as missing when drop is set
  function automatic void need_table(bit drop);
    int n = items.size();
    longint best = -1;
    int newest_item = -1;
    bit newest_jrnl = 0;
    int value[int];
    int run = 0;
    foreach (flash[k])
      if (!flash[k].torn && flash[k].oob.kind == OobJournal && int'(oob_epoch(flash[k].oob)) == newest_epoch)
        newest_jrnl = 1;
    foreach (items[i]) begin
      string nm = item_name(items[i].kind, items[i].index);
      if (!best_key.exists(nm) || (drop && block_of(best_key[nm]) == newest_sb)) continue;
      if (longint'(flash[best_key[nm]].oob.seq) > best) begin
        best = longint'(flash[best_key[nm]].oob.seq);
        newest_item = i;
      end
    end
    need_resume = (newest_item < 0) ? 0 : (newest_item - 3 + n) % n;
    for (int d = 0; d < MetaCount; d++) value[d] = 0;

    // Highest and lowest first sequence of the journal units at each ring position
    high_first.delete();
    low_first.delete();
    foreach (flash[k]) begin
      unit_t u = flash[k];
      int d = ring_ahead(block_of(k));
      if (u.torn || u.oob.kind != OobJournal) continue;
      if (!high_first.exists(d) || int'(32'(u.oob.word) - 32'(high_first[d])) > 0) high_first[d] = u.oob.word;
      if (!low_first.exists(d) || int'(32'(low_first[d]) - 32'(u.oob.word)) > 0) low_first[d] = u.oob.word;
    end

    // Records at a position end before the lowest first sequence above them at a later position
    end_bound.delete();
    foreach (high_first[d]) begin
      foreach (low_first[t]) begin
        if (t <= d || int'(32'(low_first[t]) - 32'(high_first[d])) <= 0) continue;
        if (!end_bound.exists(d) || int'(32'(end_bound[d]) - 32'(low_first[t])) > 0) end_bound[d] = low_first[t];
      end
    end

    foreach (items[i]) begin
      string nm = item_name(items[i].kind, items[i].index);
      int p = (i - need_resume + n) % n;
      int first = 0;
      if (best_key.exists(nm) && !(drop && block_of(best_key[nm]) == newest_sb)) begin
        unit_t c = flash[best_key[nm]];
        first = ring_ahead(block_of(best_key[nm]));
        if (!(int'(oob_epoch(c.oob)) == newest_epoch && !newest_jrnl)) begin
          foreach (high_first[d]) begin
            if (int'(32'(high_first[d]) + 32'd255 - 32'(c.oob.word)) < 0) continue;
            if (end_bound.exists(d) && int'(32'(end_bound[d]) - 32'(c.oob.word)) <= 0) continue;
            if (d < first) first = d;
          end
        end
      end
      if (p + 1 > value[first]) value[first] = p + 1;
    end
    need_count.delete();
    for (int d = 0; d < MetaCount; d++) begin
      if (value[d] > run) run = value[d];
      need_count[d] = run;
    end
  endfunction

  // Decide the restart of a full log from table A, then keep the table in use
  function automatic void need_expect();
    bit full = (((newest_sb == MetaLast) ? MetaFirst : newest_sb + 1) == min_sb);
    need_table(0);
    lead_zero = 0;
    while (lead_zero < MetaCount && need_count[lead_zero] == 0) lead_zero++;
    reuse_newest = full && (need_count[0] != 0);
    free_front = full && (need_count[0] == 0);
    if (reuse_newest) need_table(1);
  endfunction

  // Groups the mount hands to the log after the restart
  int groups_seen[$];
  int groups_end[$];

  always @(posedge clk) begin
    if (rst_n && group_valid) begin
      groups_end.push_back(int'(group_end));
      groups_seen.push_back(int'(group_count));
    end
  end

  function automatic void check_groups();
    int from = ring_ahead(tail_expected());
    int last = ring_ahead(reuse_newest ? ((newest_sb == MetaFirst) ? MetaLast : newest_sb - 1) : newest_sb);
    int want_end[$];
    int want_count[$];
    for (int d = from; d <= last; d++) begin
      if (d == last || need_count[d+1] != need_count[d]) begin
        want_end.push_back(MetaFirst + (min_sb - MetaFirst + d + 1) % MetaCount);
        want_count.push_back(need_count[d]);
      end
    end
    if (int'(restart_resume) != need_resume)
      fail($sformatf("round resumes at item %0d, expected %0d", restart_resume, need_resume));
    if (groups_seen.size() != want_count.size())
      fail($sformatf("%0d groups handed to the log, expected %0d", groups_seen.size(), want_count.size()));
    else
      foreach (want_count[g])
        if (groups_seen[g] != want_count[g] || groups_end[g] != want_end[g])
          fail($sformatf("group %0d ends at %0d and waits for %0d items, expected %0d and %0d", g,
                         groups_end[g], groups_seen[g], want_end[g], want_count[g]));
    $display("%0d groups, round resumes at item %0d of %0d", groups_seen.size(), restart_resume, items.size());
  endfunction

  // ---------------------------------------------------------------------------
  // Log stand-in: erases the oldest superblock in use every 60 cycles of a hold
  // once the mount's decision is past, and reports room once two erased
  // superblocks lie between the restart superblock and the oldest in use
  // ---------------------------------------------------------------------------

  // Cycles of the hold in which every mount decides whether it holds
  localparam int DecideCycles = 192;

  int log_erases;
  int hold_cycles;
  int log_gap;

  int room_tail;
  int room_restart;

  always_comb begin
    log_room = ((room_tail + log_erases - room_restart + 2 * MetaCount) % MetaCount) >= 3;
  end

  // Log erases a hold needs before the stream has room
  function automatic int hold_erases();
    int ahead = (tail_expected() - restart_expected() + MetaCount) % MetaCount;
    return (ahead >= 1 && ahead <= 2) ? 3 - ahead : 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      log_gap <= 0;
    end else if (hold) begin
      hold_cycles++;
      if (hold_cycles <= DecideCycles + 1) begin
        log_gap <= 0;
      end else if (log_gap == 60) begin
        log_erases++;
        log_gap <= 0;
      end else begin
        log_gap <= log_gap + 1;
      end
    end
  end

  // Count mount erases sent while another one is still open, which a mount that
  // erases superblocks holding journal units must never do
  int mount_erases_open;
  int unpaced_erases;

  always @(posedge clk) begin
    if (!rst_n) begin
      mount_erases_open = 0;
    end else begin
      if (mount_erase_valid && engine_ready) begin
        if (mount_erases_open != 0) unpaced_erases++;
        mount_erases_open++;
      end
      if (engine_done_valid) mount_erases_open--;
    end
  end

  // The replay must not go live while the mount holds
  always @(posedge clk) begin
    if (rst_n && hold && replay_live) fail("replay live during the hold");
  end

  // ---------------------------------------------------------------------------
  // Replay stand-in: checks the context and the lookups, then ends the walk
  // ---------------------------------------------------------------------------

  int end_seq;
  longint end_write_seq;
  dir_req_t lookups[$];
  dir_rsp_t answers[$];
  bit replay_seen;
  bit restart_seen;

  assign replay_rd = '0;
  assign replay_rd_valid = 1'b0;
  assign replay_ar_valid = 1'b0;
  assign replay_ar = '0;
  assign replay_r_ready = 1'b1;

  // The replay's read and DRAM ports take nothing while no mount runs
  always @(posedge clk) begin
    if (rst_n && !busy && (replay_ar_ready || replay_rd_ready)) fail("replay port ready while no mount runs");
  end

  function automatic dir_rsp_t expected_answer(dir_req_t q);
    dir_rsp_t a = '0;
    string n;
    int seg;
    if (q.kind == OobJournal) begin
      foreach (flash[k]) begin
        unit_t u = flash[k];
        if (!u.torn && u.oob.kind == OobJournal && u.oob.word == q.key) begin
          a.found = 1'b1;
          a.label = q.key;
          a.ppa = ppa_t'(k);
          a.epoch = oob_epoch(u.oob);
        end
      end
      return a;
    end
    unique case (q.kind)
      OobCkptMap: begin
        seg = int'(q.key) >> 10;
        for (int p = 0; p < 2; p++)
          if (int'(q.key) >= part_map_base[p] && int'(q.key) < part_map_base[p] + part_capacity[p])
            n = item_name(int'(OobCkptMap), seg);
      end
      OobCkptBitmap: n = item_name(int'(OobCkptBitmap), 16 * block_of(int'(q.key)));
      OobCkptSbt: n = item_name(int'(OobCkptSbt), int'(q.key) >> 8);
      OobCkptPart: n = item_name(int'(OobCkptPart), 0);
      default: n = item_name(int'(OobCkptBbt), int'(q.key) >> 9);
    endcase
    if (n.len() != 0 && best_key.exists(n)) begin
      a.found = 1'b1;
      a.label = flash[best_key[n]].oob.word;
      a.ppa = ppa_t'(best_key[n]);
      a.epoch = oob_epoch(flash[best_key[n]].oob);
    end else if (n.len() != 0 && q.kind inside {OobCkptMap, OobCkptBitmap} && is_item(n)) begin
      a.found = 1'b1;
    end
    return a;
  endfunction

  function automatic bit is_item(string n);
    foreach (items[i]) if (item_name(items[i].kind, items[i].index) == n) return 1;
    return 0;
  endfunction

  task automatic run_replay();
    int sent;
    int got;
    replay_seen = 1;

    // Context of the walk
    if (replay_ctx.oldest_label != 32'(oldest_label))
      fail($sformatf("oldest label %0d, expected %0d", replay_ctx.oldest_label, oldest_label));
    if (replay_ctx.start_found != start_found) fail("start unit found flag");
    if (start_found) begin
      bit ok = 0;
      foreach (start_keys[i]) if (int'(replay_ctx.start_ppa) == start_keys[i]) ok = 1;
      if (!ok || replay_ctx.start_seq != 32'(start_first)) fail("start unit");
      if (replay_ctx.start_epoch != oob_epoch(flash[start_keys[0]].oob)) fail("start unit epoch");
    end
    if (replay_ctx.newest_epoch != MountEpochWidth'(newest_epoch)) fail("newest epoch");
    if (replay_ctx.write_seq != WriteSeqWidth'(newest_seq + 1)) fail("write sequence after the metadata range");

    // Lookups of every kind, answered in order
    lookups.delete();
    for (int i = 0; i < 40; i++) begin
      dir_req_t q;
      ppa_t p;
      int sel;
      q = '0;
      sel = $urandom % 6;
      case (sel)
        0: begin
          int p = $urandom % 2;
          longint key = longint'(part_map_base[p]) + longint'($urandom % (part_capacity[p] + 1000)) - 500;
          if (key < 0 || key >= (longint'(1) << 30)) key = part_map_base[p];
          q.kind = OobCkptMap;
          q.key = ($urandom % 3 == 0) ? 32'(9000 + $urandom % 100) : 32'(key);
        end
        1: begin
          q.kind = OobCkptBitmap;
          p = '0;
          p.block = SbWidth'($urandom % 60);
          p.page = PageWidth'($urandom % Pages);
          q.key = 32'(p);
        end
        2: begin
          q.kind = OobCkptSbt;
          q.key = 32'($urandom % Blocks);
        end
        3: q.kind = OobCkptPart;
        4: begin
          q.kind = OobCkptBbt;
          q.key = 32'($urandom % Blocks);
        end
        default: begin
          q.kind = OobJournal;
          q.key = 32'(oldest_label - 300 + $urandom % 600);
        end
      endcase
      lookups.push_back(q);
    end
    // The highest key and the units just past the wrap of the key
    for (int i = 0; i < 8; i++) begin
      dir_req_t q;
      q = '0;
      q.kind = OobJournal;
      q.key = 32'(journal_mark) + 32'(i == 0 ? 0 : $urandom % 600);
      lookups.push_back(q);
    end
    sent = 0;
    got = 0;
    while (got < lookups.size()) begin
      // Hold a request until it is taken, and pause between requests now and then
      if (!dir_req_valid || dir_req_ready) begin
        dir_req_valid <= (sent < lookups.size()) && ($urandom % 2 == 0);
        dir_req <= (sent < lookups.size()) ? lookups[sent] : '0;
      end
      @(posedge clk);
      if (dir_req_valid && dir_req_ready) begin
        sent++;
        dir_req_valid <= 1'b0;
      end
      if (dir_rsp_valid) begin
        dir_rsp_t e = expected_answer(lookups[got]);
        if (dir_rsp.found != e.found ||
            (e.found && (dir_rsp.label != e.label || dir_rsp.epoch != e.epoch ||
                         (lookups[got].kind != OobJournal && dir_rsp.ppa != e.ppa))))
          fail($sformatf("lookup kind %0d key %0d: found %0d label %0d, expected %0d %0d",
                         lookups[got].kind, lookups[got].key, dir_rsp.found, dir_rsp.label,
                         e.found, e.label));
        got++;
      end
    end
    dir_req_valid <= 1'b0;

    // End of the walk
    end_seq = oldest_label + $urandom % 1000;
    end_write_seq = ($urandom % 2) ? newest_seq + 500 : newest_seq - 5;
    replay_end <= '{end_seq: 32'(end_seq), write_seq: WriteSeqWidth'(end_write_seq)};
    replay_end_valid <= 1'b1;
    @(posedge clk);
    replay_end_valid <= 1'b0;
    wait (restart_seen);
    repeat (5) @(posedge clk);
    while (hold) @(posedge clk);
    @(posedge clk);
    if (!replay_live) fail("replay not live after the restart");
    replay_done <= 1'b1;
    @(posedge clk);
    replay_done <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && restart) begin
      int next_sb;
      longint ws;
      next_sb = restart_expected();
      ws = ((end_write_seq > newest_seq + 1) ? end_write_seq : newest_seq + 1) + 1024;
      restart_seen = 1;
      if (restart_seq != 32'(end_seq)) fail("restart sequence");
      if (restart_epoch != MountEpochWidth'(newest_epoch + 1)) fail("restart epoch");
      if (restart_write_seq != WriteSeqWidth'(ws)) fail("restart write sequence");
      if (int'(restart_meta_sb) != next_sb) fail("metadata stream restart superblock");
      if (int'(restart_tail_sb) != tail_expected()) fail("oldest superblock in use");
    end
  end

  // ---------------------------------------------------------------------------
  // Checks after a mount
  // ---------------------------------------------------------------------------

  function automatic bit member_exists(int m);
    return ((m >> 3) < Channels) && (((m >> 1) & 3) < Dies) && ((m & 1) < Planes);
  endfunction

  function automatic void check_loads();
    // Map and bitmap copies in their DRAM places
    foreach (items[i]) begin
      string n = item_name(items[i].kind, items[i].index);
      longint dest;
      int sig;
      if (!(items[i].kind inside {OobCkptMap, OobCkptBitmap})) continue;
      dest = (items[i].kind == OobCkptMap) ? longint'(MapBase) + 4096 * items[i].index :
             longint'(BitmapBase) + 65536 * (items[i].index / 16) + 4096 * (items[i].index % 16);
      if (!best_key.exists(n)) begin
        for (int b = 0; b < 256; b++)
          if (dram_read(dest + 16 * b) != '0) begin
            fail($sformatf("%s without a copy: DRAM beat %0d is not zero", n, b));
            break;
          end
        continue;
      end
      sig = flash[best_key[n]].sig;
      for (int b = 0; b < 256; b += 37)
        if (dram_read(dest + 16 * b) != data_beat(sig, b)) begin
          fail($sformatf("%s: DRAM beat %0d is not the newest copy", n, b));
          break;
        end
    end

    // Superblock table entries
    begin
      int sig = flash[best_key[item_name(int'(OobCkptSbt), 0)]].sig;
      int retiring_victims = 0;
      if (set_count != Blocks) fail($sformatf("%0d superblock entries loaded", set_count));
      for (int sb = 0; sb < Blocks; sb++) begin
        sb_entry_t e = sb_entry_t'(table_beat(sig, sb)[$bits(sb_entry_t)-1:0]);
        sb_state_e st = e.state;

        // Expect a victim back in the state GC took it from
        if (e.state == SbVictim) st = e.was_retiring ? SbRetiring : SbClosed;
        if (!sets.exists(sb)) continue;
        if (e.state == SbVictim && e.was_retiring) retiring_victims++;
        if (!sets[sb].load || sets[sb].state != st || sets[sb].count != e.count ||
            sets[sb].capacity != e.capacity || sets[sb].erase_count != e.erase_count ||
            sets[sb].owner != e.owner || sets[sb].close_seq != e.close_seq)
          fail($sformatf("superblock %0d loaded with the wrong entry", sb));
      end
      if (retiring_victims == 0) fail("no victim taken from RETIRING among the loaded entries");
    end

    // Write pointers
    begin
      int sig = flash[best_key[item_name(int'(OobCkptPart), 0)]].sig;
      logic [127:0] v = table_beat(sig, 0);
      if (wptr_count != 2 || wptr_seen[0] != v[30:0] || wptr_seen[1] != v[61:31])
        fail("partition write pointers");
    end

    // Bad members: exactly the existing members with a clear bit
    begin
      int sig = flash[best_key[item_name(int'(OobCkptBbt), 0)]].sig;
      int expected = 0;
      for (int entry = 0; entry < Blocks * MaxMembers; entry++) begin
        int blk = entry / MaxMembers;
        int m = entry % MaxMembers;
        logic [63:0] mask = table_beat(sig, blk / 2)[64*(blk%2)+:64];
        bit bad = member_exists(m) && !mask[m];
        if (bad) expected++;
        if (bad != bad_written.exists(blk * 64 + m) && !(blk >= MetaFirst && bad_written.exists(blk * 64 + m)))
          fail($sformatf("bad-block entry of block %0d member %0d", blk, m));
      end
    end
  endfunction

  // Every unused metadata superblock erased on the good members of the loaded table
  function automatic void check_erases();
    int sb = restart_expected();
    int bbt_sig = flash[best_key[item_name(int'(OobCkptBbt), 0)]].sig;
    bit want[int];
    if (tail_expected() != min_sb)
      $display("oldest superblock %0d holds nothing needed, kept from %0d", min_sb, tail_expected());
    while (sb != tail_expected()) begin
      logic [63:0] mask = table_beat(bbt_sig, sb / 2)[64*(sb%2)+:64];
      for (int m = 0; m < MaxMembers; m++) if (member_exists(m) && mask[m]) want[sb * 64 + m] = 1;
      sb = (sb == MetaLast) ? MetaFirst : sb + 1;
    end
    foreach (erased[i]) begin
      if (!want.exists(erased[i])) fail($sformatf("erase of block %0d member %0d", erased[i] / 64, erased[i] % 64));
      else want.delete(erased[i]);
    end
    if (want.size() != 0) fail($sformatf("%0d members not erased", want.size()));
  endfunction

  // ---------------------------------------------------------------------------
  // Test flow
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    rst_n <= 1'b0;
    start <= 1'b0;
    replay_end_valid <= 1'b0;
    replay_done <= 1'b0;
    replay_error <= 1'b0;
    dir_req_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void set_config();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'(Channels);
    cfg.dies_per_ch = 3'(Dies);
    cfg.planes = 2'(Planes);
    cfg.blocks = 12'(Blocks);
    cfg.pages_tlc = 12'(Pages);
    cfg.pages = 12'(Pages);
    cfg.map_base = MapBase;
    cfg.bitmap_base = BitmapBase;
    cfg.scratch_base = ScratchBase;
    cfg.meta_sb_first = SbWidth'(MetaFirst);
    cfg.meta_sb_last = SbWidth'(MetaLast);
    cfg.part[0].enable = 1'b1;
    cfg.part[0].sb_first = 0;
    cfg.part[0].sb_last = 29;
    cfg.part[0].map_base = MapIdxWidth'(part_map_base[0]);
    cfg.part[0].capacity = (LbaWidth + 1)'(part_capacity[0]);
    cfg.part[1].enable = 1'b1;
    cfg.part[1].sb_first = 30;
    cfg.part[1].sb_last = 59;
    cfg.part[1].map_base = MapIdxWidth'(part_map_base[1]);
    cfg.part[1].capacity = (LbaWidth + 1)'(part_capacity[1]);
  endfunction

  task automatic mount(output bit ok, output bit ended);
    int waited = 0;
    ended = 0;
    ok = 0;
    need_expect();
    room_tail = tail_expected();
    room_restart = restart_expected();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (waited < Timeout) begin
      @(posedge clk);
      waited++;
      if (replay_start) fork run_replay(); join_none
      if (done) begin
        ended = 1;
        ok = !error;
        break;
      end
    end
  endtask

  function automatic void clear_results();
    sets.delete();
    set_count = 0;
    bad_written.delete();
    wptr_count = 0;
    erased.delete();
    scan_reads = 0;
    replay_seen = 0;
    restart_seen = 0;
    reuse_newest = 0;
    free_front = 0;
    groups_seen.delete();
    groups_end.delete();
    unpaced_erases = 0;
    log_erases = 0;
    hold_cycles = 0;
    good_mask.delete();
    for (int entry = 0; entry < Blocks * MaxMembers; entry++) begin
      int b = entry / MaxMembers;
      int m = entry % MaxMembers;
      if (m == 0) good_mask[b] = '0;
      good_mask[b][m] = member_exists(m);
    end
    fail_member = ($urandom % Channels) * 8 + ($urandom % Dies) * 2 + ($urandom % Planes);
    fail_block = -1;
  endfunction

  // Every case builds its log in a setup function, is mounted by run_case and
  // checked in a check function. Verilator inlines a task at each call, so the
  // mount is called from one place only to keep the model small.

  typedef enum {
    OutError,
    OutTrim,
    OutReuse,
    OutAdvance,
    OutSkip
  } reuse_outcome_e;

  typedef enum {
    CaseMount,
    CaseMissing,
    CaseRefused,
    CaseLogFull,
    CaseLogFullTrim,
    CaseLeftover,
    CaseSkipped,
    CaseTight,
    CaseReuse,
    CaseLimits
  } case_kind_e;

  // Copies of a reuse case: a count, or one of these
  localparam int CopiesPartial = -1;
  localparam int CopiesRound = -2;

  typedef struct {
    case_kind_e     kind;
    string          title;
    bit             pf_page;
    bit             segment;
    bit             from_zero;
    bit             in_newest;
    int             erased_left;
    int             copies;
    bit             with_journal;
    reuse_outcome_e outcome;
    int unsigned    mark;
  } case_t;

  case_t cases[$];

  // Checks shared by the cases, run once from run_case
  typedef struct packed {
    bit loads;
    bit erases;
    bit groups;
  } common_t;

  function automatic case_t new_case(case_kind_e kind, string title);
    case_t tc;
    tc = '{kind: kind, title: title, outcome: OutError, default: 0};
    return tc;
  endfunction

  // A clean mount, with and without a power-fail page
  function automatic void setup_mount(bit pf_page);
    oldest_sb = MetaFirst + $urandom % MetaCount;
    used_sbs = 1 + $urandom % (MetaCount - 2);
    fill_end = 100 + $urandom % 100;
    build_items();
    build_log(-1, pf_page);
    expect_log();
    if (!all_found) begin
      $display("log %0d superblocks from %0d holds no full round, rebuilt with more", used_sbs, oldest_sb);
      used_sbs = MetaCount - 2;
      build_log(-1, pf_page);
      expect_log();
    end
    clear_results();
    fail_block = (newest_sb == MetaLast) ? MetaFirst : newest_sb + 1;
    $display("mount: %0d superblocks in use from %0d, oldest label %0d, power-fail page %0d",
             used_sbs, oldest_sb, oldest_label, pf_page);
  endfunction

  function automatic common_t check_mount(bit ok, bit ended);
    if (!ended) fail("mount did not end");
    else if (!ok) fail("mount ended with an error");
    if (!replay_seen) fail("replay never started");
    if (scan_reads != MetaCount * Pages * Members * 4)
      fail($sformatf("%0d OOB reads, expected %0d", scan_reads, MetaCount * Pages * Members * 4));
    return '{loads: 1, erases: 1, groups: 1};
  endfunction

  function automatic void check_failed_erase();
    if (fail_block != min_sb && !bad_written.exists(fail_block * 64 + fail_member))
      fail("failed metadata erase not marked bad");
  endfunction

  // Units of an earlier use on a retired member, older than every unit of the
  // log, in a superblock in use. They must not make that superblock the oldest.
  // Bitmap copy of an earlier use of a superblock, older than every unit of the log
  function automatic oob_t old_copy_oob(int page, int unit);
    oob_t oob = '0;
    oob.kind = OobCkptBitmap;
    oob.index = 20'(16 * (page * 4 + unit));
    oob.seq = WriteSeqWidth'(100 + page * 4 + unit);
    oob.epoch = 8'(epoch);
    oob.aux[15:8] = 8'(epoch >> 8);
    oob.word = 32'(page * 4 + unit);
    return oob;
  endfunction

  function automatic void setup_leftover(bit in_newest);
    int left_sb;
    int tries = 0;
    do begin
      oldest_sb = MetaFirst + $urandom % MetaCount;
      used_sbs = MetaCount - 1;
      fill_end = 100 + $urandom % 100;
      build_items();
      copies_once = 1;
      build_log(-1, 0);
      copies_once = 0;
      left_sb = MetaFirst + (oldest_sb - MetaFirst + (in_newest ? used_sbs - 1 : 1)) % MetaCount;

      // Replace member ch0 die0 plane0 of that superblock with old copies
      for (int page = 0; page < Pages; page++)
        for (int unit = 0; unit < 4; unit++) begin
          int key = ppa_key(left_sb, page, 0, 0, 0, unit);
          flash.delete(key);
          if (page >= Pages / 2) continue;
          place(key, old_copy_oob(page, unit), 1'b0);
        end
      expect_log();
      tries++;
    end while ((!all_found || !start_found) && tries < 8);
    if (!all_found || !start_found) fail("no log with a whole round around the old units");
    if (min_sb == left_sb) fail("old units built as the oldest superblock in use");
    if (tail_expected() != min_sb) fail("log built without a needed unit in its oldest superblock");
    clear_results();
    $display("old units in superblock %0d, %0d superblocks in use from %0d, newest %0d", left_sb, used_sbs,
             oldest_sb, newest_sb);
  endfunction

  function automatic common_t check_leftover(bit ok, bit ended);
    if (!ended) fail("mount with old units did not end");
    else if (!ok) fail("mount with old units ended with an error");
    if (!replay_seen) fail("replay never started");
    return '{loads: 1, erases: 1, groups: 1};
  endfunction

  // Units of an earlier use on a retired member, in a superblock that the
  // stream skipped between the log and its power-fail program. They are older
  // than every unit of the log but must not make that superblock the oldest.
  function automatic void setup_skipped();
    int left_sb;
    int pf_sb;
    oob_t pf_oob;
    int tries = 0;
    do begin
      oldest_sb = MetaFirst + $urandom % MetaCount;
      used_sbs = MetaCount - 3;
      fill_end = Pages * (Members - 1) * 4;
      build_items();
      copies_once = 1;
      build_log(-1, 0);
      copies_once = 0;
      left_sb = MetaFirst + (oldest_sb - MetaFirst + used_sbs) % MetaCount;
      pf_sb = MetaFirst + (oldest_sb - MetaFirst + used_sbs + 1) % MetaCount;

      // Clear both superblocks, then put old copies on member ch0 die0 plane0
      fill_positions(left_sb);
      foreach (positions[p]) flash.delete(positions[p]);
      fill_positions(pf_sb);
      foreach (positions[p]) flash.delete(positions[p]);
      for (int page = 0; page < Pages / 2; page++)
        for (int unit = 0; unit < 4; unit++) place(ppa_key(left_sb, page, 0, 0, 0, unit), old_copy_oob(page, unit), 1'b0);

      // Place the power-fail program past the skipped superblock
      pf_oob = '0;
      pf_oob.kind = OobJournal;
      pf_oob.seq = WriteSeqWidth'(write_seq++);
      pf_oob.epoch = 8'(epoch);
      pf_oob.aux[15:8] = 8'(epoch >> 8);
      pf_oob.word = 32'(journal_head);
      place(ppa_key(pf_sb, 0, 0, 0, 0, 0), pf_oob, 1'b0);
      journal_head += 5;
      expect_log();
      tries++;
    end while ((!all_found || !start_found) && tries < 8);
    if (!all_found || !start_found) fail("no log with a whole round before the skipped superblock");
    if (newest_sb != pf_sb) fail("power-fail program built below the newest unit");
    if (min_sb != oldest_sb) fail("skipped superblock built as the oldest in use");
    clear_results();
    $display("old units in skipped superblock %0d, log in %0d from %0d, power-fail program in %0d", left_sb,
             used_sbs, oldest_sb, pf_sb);
  endfunction

  // A table item without an intact copy ends the mount before the replay, and
  // so does a segment without one when some label is past 0 and the journal
  // does not start at sequence 0. With that journal the segment is zeroed and
  // the replay starts at its first unit.
  function automatic void setup_missing(bit segment, bit from_zero);
    int missing;
    oldest_sb = MetaFirst;
    used_sbs = 2;
    fill_end = 150;
    journal_from_zero = from_zero;
    build_items();
    // A segment shared by the partitions is two items with the same copies, so
    // only an item without a twin can go missing
    do begin
      int twins = 0;
      missing = $urandom % items.size();
      foreach (items[i]) if (items[i] == items[missing]) twins++;
      if (twins == 1 && ((items[missing].kind inside {OobCkptMap, OobCkptBitmap}) == segment)) break;
    end while (1);
    build_log(missing, 0);
    expect_log();
    clear_results();
    $display("missing item %0d: %s, journal from sequence 0 %0d", missing,
             item_name(items[missing].kind, items[missing].index), from_zero);
  endfunction

  function automatic common_t check_missing(bit segment, bit from_zero, bit ok, bit ended);
    journal_from_zero = 0;
    if (segment && from_zero) begin
      if (!ended || !ok) fail("mount with a zeroed segment and the journal from 0 did not succeed");
      if (!replay_seen) fail("replay never started");
      if (!start_found || start_first != 0) fail("log built without a journal unit at sequence 0");
      return '{loads: 1, erases: 0, groups: 1};
    end
    if (!ended || ok) fail("mount with a missing item did not end with an error");
    if (replay_seen) fail("replay started after a missing item");
    return '0;
  endfunction

  // A mount while ready is refused at once
  int reads_before;

  function automatic void check_refused(bit ok, bit ended);
    ready_in = 1'b0;
    if (!ended || ok) fail("mount while ready was not refused");
    if (scan_reads != reads_before) fail("refused mount read flash");
  endfunction

  // A full log not left by a hold cannot restart while its oldest superblock
  // holds the only copy of an item
  function automatic void setup_log_full();
    oldest_sb = MetaFirst + 1;
    used_sbs = MetaCount;
    fill_end = 40;
    build_items();
    copies_once = 1;
    build_log(-1, 0);
    copies_once = 0;
    expect_log();
    if (!reuse_newest) fail("full log built without a needed unit in its oldest superblock");
    clear_results();
  endfunction

  // A full log whose oldest superblock holds nothing that the mount reads, as
  // one left with units of an earlier use on a retired member, restarts there
  function automatic void setup_log_full_trim();
    oldest_sb = MetaFirst + 1;
    used_sbs = MetaCount;
    fill_end = 40;
    build_items();
    build_log(-1, 0);
    expect_log();
    if (!free_front) fail("full log built with a needed unit in its oldest superblock");
    clear_results();
    $display("full log from %0d, %0d superblocks erased at its front", min_sb, lead_zero);
  endfunction

  function automatic common_t check_log_full_trim(bit ok, bit ended);
    if (!ended) fail("mount of a trimmed full log did not end");
    else if (!ok) fail("mount of a trimmed full log ended with an error");
    if (!restart_seen) fail("mount of a trimmed full log never restarted");
    return '{loads: 1, erases: 1, groups: 1};
  endfunction

  // One or two erased superblocks left: the restart holds until the log has
  // erased the other superblocks, and the replay goes live only then
  function automatic void setup_tight(int erased_left);
    oldest_sb = MetaFirst + $urandom % MetaCount;
    used_sbs = MetaCount - erased_left;
    fill_end = 100 + $urandom % 100;
    build_items();
    copies_once = 1;
    build_log(-1, 0);
    expect_log();
    if (!all_found) begin
      $display("tight log %0d superblocks from %0d holds no full round, rebuilt", used_sbs, oldest_sb);
      build_log(-1, 0);
      expect_log();
    end
    copies_once = 0;
    clear_results();
    $display("tight restart: %0d superblocks in use from %0d, %0d items found", used_sbs, oldest_sb, best_key.size());
  endfunction

  function automatic common_t check_tight(bit ok, bit ended);
    if (!ended) fail("tight mount did not end");
    else if (!ok) fail("tight mount ended with an error");
    if (!restart_seen) fail("tight mount never restarted");
    if (log_erases != hold_erases())
      fail($sformatf("tight mount held for %0d log erases, expected %0d", log_erases, hold_erases()));
    return '{loads: 1, erases: 1, groups: 1};
  endfunction

  // Units of a newer epoch in the last erased superblock, written during such
  // a hold. The mount reuses that superblock when it holds checkpoint copies
  // alone and no whole round, and restarts after it when the round is whole.
  // With an erased superblock left after a whole round, as after a cut in the
  // log's erases at the end of the hold, the mount restarts there as usual but
  // replays nothing.
  function automatic void setup_reuse(int copies_wanted, bit with_journal, reuse_outcome_e outcome);
    int copies;
    int sb;

    // Copies of the case, drawn ahead of the log
    case (copies_wanted)
      CopiesPartial: copies = 1 + $urandom % (items.size() - 1);
      CopiesRound: copies = items.size();
      default: copies = copies_wanted;
    endcase

    oldest_sb = MetaFirst + $urandom % MetaCount;
    used_sbs = (outcome == OutSkip) ? MetaCount - 2 : MetaCount - 1;
    fill_end = 100 + $urandom % 100;
    build_items();
    copies_once = (outcome == OutError);
    build_log(-1, 0);
    copies_once = 0;
    sb = MetaFirst + (oldest_sb - MetaFirst + used_sbs) % MetaCount;
    fill_positions(sb);
    foreach (positions[p]) flash.delete(positions[p]);
    epoch = (epoch + 1) % 65536;
    for (int pos = 0; pos < copies + int'(with_journal); pos++) begin
      oob_t oob = '0;
      oob.seq = WriteSeqWidth'(write_seq++);
      oob.epoch = 8'(epoch);
      oob.aux[15:8] = 8'(epoch >> 8);
      oob.word = 32'(journal_head);
      if (pos == copies) begin
        oob.kind = OobJournal;
      end else begin
        item_t it = items[pos % items.size()];
        oob.kind = oob_kind_e'(it.kind);
        oob.index = 20'(it.index);
      end
      place(positions[pos], oob, 1'b0);
      if (pos < copies && items[pos % items.size()].kind inside {OobCkptSbt, OobCkptPart, OobCkptBbt})
        fill_table_image(flash[positions[pos]].sig, items[pos % items.size()].kind);
    end
    expect_log();
    if (outcome == OutError && free_front) fail("refused log built without a needed unit in its oldest superblock");
    if (outcome == OutTrim && !free_front) fail("trimmed log built with a needed unit in its oldest superblock");
    clear_results();

    // Nothing is replayed after a whole round of the hold
    if (outcome inside {OutAdvance, OutSkip}) start_found = 0;
    $display("newest superblock %0d with %0d copies of epoch %0d, journal unit %0d", sb, copies, epoch,
             with_journal);
  endfunction

  function automatic common_t check_reuse(reuse_outcome_e outcome, bit ok, bit ended);
    bit expect_ok = (outcome != OutError);
    if (!ended) fail("mount did not end");
    else if (ok != expect_ok) fail($sformatf("mount ended with ok %0d, expected %0d", ok, expect_ok));
    if (!expect_ok) return '0;
    if (log_erases != hold_erases())
      fail($sformatf("mount held for %0d log erases, expected %0d", log_erases, hold_erases()));
    if (outcome == OutAdvance && (log_erases != 0 || hold_cycles > DecideCycles + 1))
      fail($sformatf("mount after a whole round held for %0d cycles", hold_cycles));
    if (outcome == OutAdvance && unpaced_erases != 0)
      fail($sformatf("%0d erases sent before the one ahead had finished", unpaced_erases));
    $display("restart in %0d, oldest in use %0d, %0s", restart_expected(), tail_expected(),
             reuse_newest ? "newest superblock reused" : (free_front ? "oldest superblocks erased" : "after the newest"));
    return '{loads: 1, erases: 1, groups: 1};
  endfunction

  // Erased members in ring order from the restart superblock
  function automatic void check_erase_order();
    int last_distance = 0;
    foreach (erased[i]) begin
      int distance = (erased[i] / 64 - restart_expected() + MetaCount) % MetaCount;
      if (distance < last_distance) fail($sformatf("block %0d erased out of ring order", erased[i] / 64));
      last_distance = distance;
    end
  endfunction

  // Width of the journal key that the span of the intact units needs
  function automatic int expected_key();
    int unsigned low;
    int unsigned high;
    bit any = 0;
    int key = JrnlKeyMin;
    foreach (flash[k]) begin
      unit_t u = flash[k];
      if (u.torn || u.oob.kind != OobJournal) continue;
      if (!any) begin
        low = u.oob.word;
        high = u.oob.word;
        any = 1;
      end
      if (later(int'(low), int'(u.oob.word))) low = u.oob.word;
      if (later(int'(u.oob.word), int'(high))) high = u.oob.word;
    end
    for (int b = JrnlKeyMin; b < 32; b++) if (((high - low) >> b) != 0) key = b + 1;
    return key;
  endfunction

  // The directory at its limits: the last map segment of the 2^30-unit map, and a
  // journal unit on the highest key, with units past the wrap of the key
  int limits_key;

  function automatic void setup_limits(int unsigned mark);
    bit seen = 0;
    part_map_base = '{0, (1 << 30) - 3000};
    part_capacity = '{5000, 3000};
    set_config();
    journal_mark = int'(mark);
    journal_start = int'(mark - 2000);
    oldest_sb = MetaFirst;
    used_sbs = MetaCount - 2;
    fill_end = 150;
    build_items();
    build_log(-1, 0);
    expect_log();
    clear_results();
    limits_key = expected_key();
    foreach (flash[k]) if (!flash[k].torn && flash[k].oob.kind == OobJournal && flash[k].oob.word == mark) seen = 1;
    $display("limits: last map segment %0d, mark %0d, key width %0d, mark unit intact %0d",
             (part_map_base[1] + part_capacity[1] - 1) / 1024, mark, limits_key, seen);
    if (!seen) fail("the log holds no intact unit on the mark");
  endfunction

  function automatic void check_limits(int unsigned mark);
    int key = limits_key;
    longint slot_addr;
    logic [127:0] beat;
    dir_jrnl_t slot;

    // Slot of the mark, the top slot of the journal region
    slot_addr = longint'(ScratchBase) + longint'(DirJournalOffset) +
                8 * longint'(mark & ((longint'(1) << key) - 1));
    if ((mark & ((longint'(1) << key) - 1)) != (longint'(1) << key) - 1) fail("the mark is not on the highest key");
    beat = dram_read(slot_addr);
    slot = dir_jrnl_t'(slot_addr[3] ? beat[127:64] : beat[63:0]);
    if (!slot.valid || slot.seq_high != mark[31:JrnlKeyMin]) fail("journal slot of the highest key");
    if (journal_write_top > longint'(DirJournalOffset) + 8 * (longint'(1) << key))
      fail($sformatf("journal slots written up to offset %0h, past the top slot", journal_write_top));
    part_map_base = '{0, 4500};
    part_capacity = '{5000, 3000};
    journal_mark = 0;
    journal_start = 300;
    set_config();
  endfunction

  // Highest end of a write into the journal slots
  longint journal_write_top;

  always @(posedge clk) begin
    if (!rst_n) journal_write_top = 0;
    else if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      longint a;
      longint e;
      a = longint'(axi_req.aw.addr) - longint'(ScratchBase);
      e = a + 16 * (longint'(axi_req.aw.len) + 1);
      if (a >= longint'(DirJournalOffset) && e > journal_write_top) journal_write_top = e;
    end
  end

  task automatic run_case(case_t tc);
    bit ok, ended;
    common_t common;

    // Build the log
    case (tc.kind)
      CaseMount: setup_mount(tc.pf_page);
      CaseMissing: setup_missing(tc.segment, tc.from_zero);
      CaseRefused: clear_results();
      CaseLogFull: setup_log_full();
      CaseLogFullTrim: setup_log_full_trim();
      CaseLeftover: setup_leftover(tc.in_newest);
      CaseSkipped: setup_skipped();
      CaseTight: setup_tight(tc.erased_left);
      CaseReuse: setup_reuse(tc.copies, tc.with_journal, tc.outcome);
      CaseLimits: setup_limits(tc.mark);
      default: fail("unknown case");
    endcase

    // Mount, with ready already set for the refused case
    reset_dut();
    if (tc.kind == CaseRefused) begin
      ready_in = 1'b1;
      reads_before = scan_reads;
    end
    mount(ok, ended);

    // Check the outcome of the case
    common = '0;
    case (tc.kind)
      CaseMount: common = check_mount(ok, ended);
      CaseMissing: common = check_missing(tc.segment, tc.from_zero, ok, ended);
      CaseRefused: check_refused(ok, ended);
      CaseLogFull: if (!ended || ok) fail("mount of a full log did not end with an error");
      CaseLogFullTrim: common = check_log_full_trim(ok, ended);
      CaseLeftover, CaseSkipped: common = check_leftover(ok, ended);
      CaseTight: common = check_tight(ok, ended);
      CaseReuse: common = check_reuse(tc.outcome, ok, ended);
      CaseLimits: begin
        if (!ended || !ok) fail("mount at the limits did not end cleanly");
        common.loads = 1;
      end
      default: fail("unknown case");
    endcase

    // Check the loads, erases and groups that the case asks for
    if (common.loads) check_loads();
    if (common.erases) check_erases();
    if (common.groups) check_groups();

    // Finish the checks of the case
    case (tc.kind)
      CaseMount: check_failed_erase();
      CaseTight: $display("tight restart held for %0d cycles and %0d log erases", hold_cycles, log_erases);
      CaseReuse: if (tc.outcome == OutAdvance) check_erase_order();
      CaseLimits: check_limits(tc.mark);
      default: ;
    endcase
  endtask

  // List the cases in run order
  function automatic void add_cases();
    case_t tc;
    for (int t = 0; t < 4; t++) begin
      tc = new_case(CaseMount, $sformatf("mount %0d", t));
      tc.pf_page = t % 2;
      cases.push_back(tc);
    end
    tc = new_case(CaseMissing, "missing item");
    cases.push_back(tc);
    tc = new_case(CaseMissing, "missing segment, journal not from sequence 0");
    tc.segment = 1;
    cases.push_back(tc);
    tc = new_case(CaseMissing, "missing segment, journal from sequence 0");
    tc.segment = 1;
    tc.from_zero = 1;
    cases.push_back(tc);
    cases.push_back(new_case(CaseRefused, "refused mount"));
    cases.push_back(new_case(CaseLogFull, "full log"));
    cases.push_back(new_case(CaseLogFullTrim, "full log, front erased"));
    tc = new_case(CaseLeftover, "old units on a retired member, middle of the log");
    cases.push_back(tc);
    tc = new_case(CaseLeftover, "old units on a retired member, newest superblock");
    tc.in_newest = 1;
    cases.push_back(tc);
    cases.push_back(new_case(CaseSkipped, "old units on a retired member, skipped superblock before a power-fail program"));
    tc = new_case(CaseTight, "tight restart");
    tc.erased_left = 1;
    cases.push_back(tc);
    tc = new_case(CaseTight, "restart with two erased superblocks");
    tc.erased_left = 2;
    cases.push_back(tc);
    tc = new_case(CaseReuse, "reuse of a partial round");
    tc.copies = CopiesPartial;
    tc.outcome = OutReuse;
    cases.push_back(tc);
    tc = new_case(CaseReuse, "reuse refused, journal unit");
    tc.copies = 2;
    tc.with_journal = 1;
    tc.outcome = OutError;
    cases.push_back(tc);
    tc = new_case(CaseReuse, "restart after a whole round of the hold");
    tc.copies = CopiesRound;
    tc.outcome = OutAdvance;
    cases.push_back(tc);
    tc = new_case(CaseReuse, "restart after a whole round, journal unit, front erased");
    tc.copies = CopiesRound;
    tc.with_journal = 1;
    tc.outcome = OutTrim;
    cases.push_back(tc);
    tc = new_case(CaseReuse, "whole round with an erased superblock after it");
    tc.copies = CopiesRound;
    tc.outcome = OutSkip;
    cases.push_back(tc);
    tc = new_case(CaseLimits, "limits, key wrap at 2^17");
    tc.mark = 32'h0001_FFFF;
    cases.push_back(tc);
    tc = new_case(CaseLimits, "limits, key wrap at 2^32");
    tc.mark = 32'hFFFF_FFFF;
    cases.push_back(tc);
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    journal_start = 300;
    journal_mark = 0;
    set_config();
    ready_in = 1'b0;
    tables_ready = 1'b1;
    replay_end = '0;
    dir_req = '0;
    rd_done = '0;
    erase_done = '0;
    mask_rsp = '0;

    add_cases();
    foreach (cases[c]) begin
      $display("test %s", cases[c].title);
      run_case(cases[c]);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
