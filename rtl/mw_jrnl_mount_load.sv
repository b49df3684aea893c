// Mount item loads

module mw_jrnl_mount_load
  import mw_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Geometry and partitions
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             cfg_i,
    input  mount_cfg_t                       mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             start_i,
    output logic                             busy_o,
    output logic                             done_o,
    output logic                             error_o,
    output logic       [   JrnlSeqWidth-1:0] oldest_label_o,
    // Some item was loaded from a copy older than the newest epoch, or had none
    input  logic       [MountEpochWidth-1:0] newest_epoch_i,
    output logic                             stale_o,
    // Some segment had no copy and was zeroed, and some copy has a label above 0
    output logic                             zeroed_o,
    output logic                             label_late_o,
    // First superblock from the oldest one in use that holds a loaded copy
    input  logic       [        SbWidth-1:0] oldest_sb_i,
    output logic                             copy_seen_o,
    output logic       [        SbWidth-1:0] copy_sb_o,
    // Directory slot of each item, in round order
    output logic                             item_valid_o,
    output dir_item_t                        item_o,

    // Unit reads through the die scheduler
    output rd_req_t  rd_req_o,
    output logic     rd_valid_o,
    input  logic     rd_ready_i,
    // A load needs only the error bit of its read, and its one ID no routing
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_done_t rd_done_i,
    input  logic     rd_done_valid_i,

    // Directory slots and load buffers on m_axi
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table loads
    output sb_set_t              set_o,
    output logic                 set_valid_o,
    input  logic                 set_ready_i,
    output bbt_wr_t              bbt_wr_o,
    output logic                 bbt_wr_valid_o,
    input  logic                 bbt_ready_i,
    output logic                 wptr_valid_o,
    output logic                 wptr_part_o,
    output logic    [LbaWidth:0] wptr_o
);

  `include "mw_assert.svh"

  localparam int unsigned Credits = 16;
  localparam int unsigned CreditWidth = $clog2(Credits + 1);
  localparam int unsigned OpenWidth = 6;
  localparam int unsigned BeatDepth = 8;
  localparam int unsigned BeatBurst = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned BeatIdxWidth = 9;

  typedef enum logic [3:0] {
    LdIdle,
    LdMap,
    LdBitmap,
    LdDrain,
    LdSlotRead,
    LdSlotWait,
    LdUnitRead,
    LdUnitWait,
    LdStream,
    LdFinish
  } load_step_e;

  typedef enum logic [1:0] {
    TableSbt,
    TablePart,
    TableBbt
  } table_e;

  load_step_e step_q;
  table_e table_q;
  ppa_t table_ppa_q;
  logic [AddrWidth-1:0] table_slot_addr;
  logic [2:0] table_index_q;
  logic error_q;

  // ---------------------------------------------------------------------------
  // Map and bitmap items, in round order
  // ---------------------------------------------------------------------------

  logic [MapSegWidth-1:0] map_seg_q;
  logic map_part_q;
  logic part_q;
  logic [SbWidth-1:0] bitmap_sb_q;
  logic [3:0] bitmap_k_q;
  logic [AddrWidth-1:0] item_slot_addr;
  logic [AddrWidth-1:0] item_dest;
  logic item_valid;
  logic item_take;
  logic last_map;
  logic last_k;
  logic last_sb;
  logic [CreditWidth-1:0] info_count;
  logic [CreditWidth-1:0] unit_count;
  logic credit_ok;
  logic slot_ar_valid;
  logic item_ar_wait_q;

  assign last_map = (map_seg_q == mcfg_i.seg_last[map_part_q]);
  assign last_k   = ({1'b0, bitmap_k_q} + 1'b1 >= mcfg_i.bitmap_segs);
  assign last_sb  = (bitmap_sb_q == cfg_i.part[part_q].sb_last);

  // Registered geometry for the table loads
  logic [BlockWidth:0] blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_q <= '0;
    end else begin
      blocks_q <= cfg_i.blocks;
    end
  end

  always_comb begin
    item_valid = 1'b0;
    item_slot_addr = '0;
    item_dest = '0;
    if (step_q == LdMap) begin
      item_valid = !error_q || item_ar_wait_q;
      item_slot_addr = mcfg_i.map_slot_base + (AddrWidth'(map_seg_q) << 4);
      item_dest = mcfg_i.map_base + (AddrWidth'(map_seg_q) << 12);
    end else if (step_q == LdBitmap) begin
      item_valid = !error_q || item_ar_wait_q;
      item_slot_addr = mcfg_i.bitmap_slot_base + (AddrWidth'({bitmap_sb_q, bitmap_k_q}) << 4);
      item_dest = mcfg_i.bitmap_base + (AddrWidth'(bitmap_sb_q) << 16) +
                  (AddrWidth'(bitmap_k_q) << 12);
    end
  end

  logic [CreditWidth-1:0] zero_count;
  logic [  CreditWidth:0] credit_used;
  logic [  AddrWidth-1:0] zero_addr;
  logic [            7:0] zero_len;
  logic                   zero_aw_valid;
  logic                   zero_w_valid;
  logic                   zero_w_last;

  assign credit_used = {1'b0, info_count} + {1'b0, unit_count} + {1'b0, zero_count};
  assign credit_ok = credit_used < (CreditWidth + 1)'(Credits - 1);
  assign slot_ar_valid = item_valid && (credit_ok || item_ar_wait_q);

  // Hold an offered slot read until it is taken
  // An error or a credit taken by a unit read can arrive while the address waits
  // for ar_ready, and dropping it then would break the AXI handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_ar_wait_q <= 1'b0;
    end else begin
      item_ar_wait_q <= slot_ar_valid && !axi_rsp_i.ar_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // m_axi reads: item slots in bulk, or one slot and the load buffer of a table item
  // ---------------------------------------------------------------------------

  logic ar_fire;
  logic r_fire;
  logic table_ar_valid;
  logic [AddrWidth-1:0] table_ar_addr;
  logic [7:0] table_ar_len;
  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign item_take = slot_ar_valid && axi_rsp_i.ar_ready;

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = AxiIdWidth'(MountIdSeq);
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.aw.id    = AxiIdWidth'(MountIdSeq);
    axi_req_o.aw.addr  = zero_addr;
    axi_req_o.aw.len   = zero_len;
    axi_req_o.aw.size  = 3'd4;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = zero_aw_valid;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = zero_w_last;
    axi_req_o.w_valid  = zero_w_valid;
    if (slot_ar_valid) begin
      axi_req_o.ar.addr  = item_slot_addr;
      axi_req_o.ar_valid = 1'b1;
    end else if (step_q == LdSlotRead) begin
      axi_req_o.ar.addr  = mcfg_i.small_base + (table_slot_addr << 4);
      axi_req_o.ar_valid = 1'b1;
    end else begin
      axi_req_o.ar.addr  = table_ar_addr;
      axi_req_o.ar.len   = table_ar_len;
      axi_req_o.ar_valid = table_ar_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot answers of the bulk items become unit reads
  // ---------------------------------------------------------------------------

  logic info_pop;
  logic zero_push;
  logic info_empty;
  logic info_full;
  logic unit_full;
  logic beat_full;
  logic [AddrWidth-1:0] info_dest;
  dir_item_t slot;
  logic bulk_r;
  logic unit_push;
  logic unit_empty;
  logic unit_pop;
  rd_req_t unit_head;
  rd_req_t unit_new;

  assign slot = dir_item_t'(axi_rsp_i.r.data);
  assign bulk_r = r_fire && !info_empty;
  assign info_pop = bulk_r;
  assign unit_push = bulk_r && slot.valid;
  assign zero_push = bulk_r && !slot.valid;

  always_comb begin
    unit_new          = '0;
    unit_new.src      = RdSrcMount;
    unit_new.ppa      = slot.ppa;
    unit_new.addr     = info_dest;
    unit_new.oob_only = 1'b0;
  end

  mw_fifo #(
      .Width(AddrWidth),
      .Depth(Credits)
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (item_take),
      .data_i (item_dest),
      .pop_i  (info_pop),
      .data_o (info_dest),
      .empty_o(info_empty),
      .full_o (info_full),
      .count_o(info_count)
  );

  // Size the unit queue to its SRAM macros
  // The credits still let no more than Credits units in, so the count fits CreditWidth.
  localparam int unsigned UnitDepth = 64;

  logic [$clog2(UnitDepth+1)-1:0] unit_fill;

  mw_fifo_ram #(
      .T    (rd_req_t),
      .Depth(UnitDepth)
  ) u_units (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (unit_push),
      .data_i (unit_new),
      .pop_i  (unit_pop),
      .data_o (unit_head),
      .empty_o(unit_empty),
      .full_o (unit_full),
      .count_o(unit_fill)
  );

  assign unit_count = CreditWidth'(unit_fill);

  // ---------------------------------------------------------------------------
  // Zero fill of a map or bitmap segment without a copy
  // ---------------------------------------------------------------------------

  // A segment with no copy has had none since the format, which left it zero.
  // Each one is written as one 4 KiB burst, which the region alignment keeps
  // inside a 4 KiB page.
  localparam int unsigned ZeroOpenMax = 4;

  logic [AddrWidth-1:0] zero_head;
  logic zero_empty;
  logic zero_full;
  logic zero_pop;
  logic zero_ready;
  logic zero_engine_idle;
  logic zero_idle;

  mw_fifo #(
      .Width(AddrWidth),
      .Depth(Credits)
  ) u_zero (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (zero_push),
      .data_i (info_dest),
      .pop_i  (zero_pop),
      .data_o (zero_head),
      .empty_o(zero_empty),
      .full_o (zero_full),
      .count_o(zero_count)
  );

  assign zero_pop  = !zero_empty && zero_ready;
  assign zero_idle = zero_empty && zero_engine_idle;

  // Count every B response of the port as one of these bursts. The mount starts
  // the load only once the scan's writes are answered, and all its writes share
  // one ID, so no other write can be outstanding (a_writes_answered).
  mw_jrnl_mount_zero #(
      .OpenMax(ZeroOpenMax)
  ) u_zero_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (zero_pop),
      .addr_i    (zero_head),
      .len_i     (8'd255),
      .ready_o   (zero_ready),
      .idle_o    (zero_engine_idle),
      .aw_addr_o (zero_addr),
      .aw_len_o  (zero_len),
      .aw_valid_o(zero_aw_valid),
      .aw_ready_i(axi_rsp_i.aw_ready),
      .w_valid_o (zero_w_valid),
      .w_last_o  (zero_w_last),
      .w_ready_i (axi_rsp_i.w_ready),
      .b_valid_i (axi_rsp_i.b_valid)
  );

  // ---------------------------------------------------------------------------
  // Unit reads: the bulk queue, or the one table item
  // ---------------------------------------------------------------------------

  logic [OpenWidth-1:0] open_q;
  logic rd_fire;
  rd_req_t table_rd;

  always_comb begin
    table_rd          = '0;
    table_rd.src      = RdSrcMount;
    table_rd.ppa      = table_ppa_q;
    table_rd.addr     = mcfg_i.load_base;
    table_rd.oob_only = 1'b0;
  end

  always_comb begin
    rd_req_o   = unit_head;
    rd_valid_o = !unit_empty;
    if (step_q == LdUnitRead) begin
      rd_req_o   = table_rd;
      rd_valid_o = 1'b1;
    end
  end

  assign rd_fire  = rd_valid_o && rd_ready_i;
  assign unit_pop = rd_fire && (step_q != LdUnitRead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OpenWidth'(rd_fire) - OpenWidth'(rd_done_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Load buffer stream of a table item
  // ---------------------------------------------------------------------------

  logic [BeatIdxWidth-1:0] beats_total;
  logic [BeatIdxWidth-1:0] beats_asked_q;
  logic [BeatIdxWidth-1:0] beats_used_q;
  logic [BeatCountWidth-1:0] beat_count;
  logic [4:0] beats_open_q;
  logic beat_push;
  logic beat_pop;
  logic beat_empty;
  logic beat_held_q;
  logic [AxiDataWidth-1:0] beat;

  assign beats_total = (table_q == TablePart) ? BeatIdxWidth'(1) : BeatIdxWidth'(256);
  assign table_ar_valid = (step_q == LdStream) && (beats_asked_q < beats_total) &&
                          ((5'(beat_count) + beats_open_q) <= 5'(BeatDepth - BeatBurst));
  assign table_ar_addr = mcfg_i.load_base + (AddrWidth'(beats_asked_q) << 4);
  assign table_ar_len = (table_q == TablePart) ? 8'd0 : 8'(BeatBurst - 1);
  assign beat_push = r_fire && info_empty && (step_q == LdStream);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_open_q <= '0;
    end else begin
      beats_open_q <= beats_open_q + ((table_ar_valid && ar_fire && !slot_ar_valid) ?
                                      5'(table_ar_len) + 5'd1 : 5'd0) - 5'(beat_push);
    end
  end

  // Keep a registered copy of the queue's fill for the valid outputs, because
  // its empty flag is a compare with a wide fanout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_held_q <= 1'b0;
    end else begin
      beat_held_q <= (beat_count + BeatCountWidth'(beat_push) - BeatCountWidth'(beat_pop)) != '0;
    end
  end

  mw_fifo #(
      .Width       (AxiDataWidth),
      .Depth       (BeatDepth),
      .HeadRegister(1'b1)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_push),
      .data_i (axi_rsp_i.r.data),
      .pop_i  (beat_pop),
      .data_o (beat),
      .empty_o(beat_empty),
      .full_o (beat_full),
      .count_o(beat_count)
  );

  // ---------------------------------------------------------------------------
  // Table entries from the head beat
  // ---------------------------------------------------------------------------

  logic [MaxMembers-1:0] exists;
  logic [MaxMembers-1:0] bad_q;
  logic half_q;
  logic entry_done;
  logic [SbWidth:0] entry_block;
  sb_entry_t sbt_entry;
  logic [MaxMembers-1:0] bbt_mask;
  logic [MemberWidth-1:0] bad_member;
  logic bad_loaded_q;

  // Members within the geometry
  assign exists = geometry_members(cfg_i);

  assign sbt_entry = sb_entry_t'(beat[$bits(sb_entry_t)-1:0]);
  assign bbt_mask = half_q ? beat[127:64] : beat[63:0];

  always_comb begin
    entry_block = '0;
    if (table_q == TableSbt) begin
      entry_block = {1'b0, table_index_q, beats_used_q[7:0]};
    end else begin
      entry_block = (SbWidth + 1)'({table_index_q[1:0], beats_used_q[7:0], half_q});
    end
  end

  always_comb begin
    bad_member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (bad_q[m]) begin
        bad_member = MemberWidth'(m);
      end
    end
  end

  // Load a victim as CLOSED, or as RETIRING when GC took it from RETIRING, so GC selects it again
  sb_state_e load_state;

  always_comb begin
    load_state = sbt_entry.state;
    if (sbt_entry.state == SbVictim) begin
      load_state = sbt_entry.was_retiring ? SbRetiring : SbClosed;
    end
  end

  always_comb begin
    set_o             = '0;
    set_o.sb          = entry_block[SbWidth-1:0];
    set_o.state       = load_state;
    set_o.part        = sbt_entry.part;
    set_o.owner       = sbt_entry.owner;
    set_o.capacity    = sbt_entry.capacity;
    set_o.close_seq   = sbt_entry.close_seq;
    set_o.load        = 1'b1;
    set_o.count       = sbt_entry.count;
    set_o.erase_count = sbt_entry.erase_count;
  end

  logic in_table;

  assign in_table = (entry_block < blocks_q);
  assign set_valid_o = (step_q == LdStream) && (table_q == TableSbt) && beat_held_q && in_table;

  assign bbt_wr_o = '{block: entry_block[SbWidth-1:0], member: bad_member, bad: 1'b1};
  assign bbt_wr_valid_o = (step_q == LdStream) && (table_q == TableBbt) && beat_held_q &&
                          bad_loaded_q && (bad_q != '0);

  assign wptr_valid_o = (step_q == LdStream) && (table_q == TablePart) && beat_held_q;
  assign wptr_part_o = half_q;
  assign wptr_o = half_q ? (LbaWidth + 1)'(beat[61:31]) : (LbaWidth + 1)'(beat[30:0]);

  // One entry per cycle at most: a superblock entry when the table takes it, a
  // write pointer each cycle, a bad-block entry when its last bad member went out
  always_comb begin
    entry_done = 1'b0;
    unique case (table_q)
      TableSbt:  entry_done = !beat_empty && (!in_table || set_ready_i);
      TablePart: entry_done = !beat_empty;
      default: begin
        entry_done = !beat_empty && bad_loaded_q &&
                     ((bad_q == '0) || ((bad_q & (bad_q - 1'b1)) == '0 && bbt_ready_i));
      end
    endcase
  end

  assign beat_pop = entry_done && ((table_q == TableSbt) || half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q        <= '0;
      bad_loaded_q <= 1'b0;
      half_q       <= 1'b0;
      beats_used_q <= '0;
    end else if (step_q != LdStream) begin
      bad_loaded_q <= 1'b0;
      half_q       <= 1'b0;
      beats_used_q <= '0;
    end else begin
      if (table_q == TableBbt) begin
        if (!bad_loaded_q && !beat_empty) begin
          bad_q        <= in_table ? (~bbt_mask & exists) : '0;
          bad_loaded_q <= 1'b1;
        end else if (entry_done) begin
          bad_loaded_q <= 1'b0;
        end else if (bbt_wr_valid_o && bbt_ready_i) begin
          bad_q[bad_member] <= 1'b0;
        end
      end
      if (entry_done && (table_q != TableSbt)) begin
        half_q <= !half_q;
      end
      if (beat_pop) begin
        beats_used_q <= beats_used_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequencer
  // ---------------------------------------------------------------------------

  logic table_last;
  logic bulk_idle;
  logic [JrnlSeqWidth-1:0] oldest_q;
  logic label_seen_q;

  assign table_last = (table_q == TableBbt) && ({1'b0, table_index_q} + 1'b1 >= {1'b0, mcfg_i.bbt_segs});
  assign bulk_idle = info_empty && unit_empty && (open_q == '0) && zero_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= LdIdle;
      table_q       <= TableSbt;
      table_index_q <= '0;
      map_seg_q     <= '0;
      map_part_q    <= 1'b0;
      part_q        <= 1'b0;
      bitmap_sb_q   <= '0;
      bitmap_k_q    <= '0;
      error_q       <= 1'b0;
      table_ppa_q   <= '0;
      beats_asked_q <= '0;
      done_o        <= 1'b0;
    end else begin
      done_o <= 1'b0;

      // A table item without a copy or an unreadable unit ends the loads once the
      // reads in flight are back
      if (start_i) begin
        error_q <= 1'b0;
      end else if (((step_q == LdSlotWait) && r_fire && !slot.valid) ||
                   (rd_done_valid_i && rd_done_i.err)) begin
        error_q <= 1'b1;
      end

      unique case (step_q)
        LdIdle: begin
          if (start_i) begin
            map_seg_q     <= mcfg_i.map_on[0] ? mcfg_i.seg_first[0] : mcfg_i.seg_first[1];
            map_part_q    <= !mcfg_i.map_on[0];
            part_q        <= !cfg_i.part[0].enable;
            bitmap_sb_q   <= cfg_i.part[0].enable ? cfg_i.part[0].sb_first : cfg_i.part[1].sb_first;
            bitmap_k_q    <= '0;
            table_q       <= TableSbt;
            table_index_q <= '0;
            if (mcfg_i.map_on != '0) begin
              step_q <= LdMap;
            end else if (cfg_i.part[0].enable || cfg_i.part[1].enable) begin
              step_q <= LdBitmap;
            end else begin
              step_q <= LdDrain;
            end
          end
        end
        LdMap: begin
          if (error_q && !item_ar_wait_q) begin
            step_q <= LdDrain;
          end else if (item_take) begin
            map_seg_q <= map_seg_q + 1'b1;
            if (last_map) begin
              if (!map_part_q && mcfg_i.map_on[1]) begin
                map_part_q <= 1'b1;
                map_seg_q  <= mcfg_i.seg_first[1];
              end else begin
                step_q <= (cfg_i.part[0].enable || cfg_i.part[1].enable) ? LdBitmap : LdDrain;
              end
            end
          end
        end
        LdBitmap: begin
          if (error_q && !item_ar_wait_q) begin
            step_q <= LdDrain;
          end else if (item_take) begin
            bitmap_k_q <= last_k ? '0 : bitmap_k_q + 1'b1;
            if (last_k) begin
              bitmap_sb_q <= bitmap_sb_q + 1'b1;
              if (last_sb) begin
                if (!part_q && cfg_i.part[1].enable) begin
                  part_q      <= 1'b1;
                  bitmap_sb_q <= cfg_i.part[1].sb_first;
                end else begin
                  step_q <= LdDrain;
                end
              end
            end
          end
        end
        LdDrain: begin
          if (bulk_idle) begin
            step_q <= error_q ? LdFinish : LdSlotRead;
          end
        end
        LdSlotRead: begin
          if (ar_fire) begin
            step_q <= LdSlotWait;
          end
        end
        LdSlotWait: begin
          if (r_fire) begin
            table_ppa_q <= slot.ppa;
            step_q      <= slot.valid ? LdUnitRead : LdFinish;
          end
        end
        LdUnitRead: begin
          if (rd_fire) begin
            step_q <= LdUnitWait;
          end
        end
        LdUnitWait: begin
          if (rd_done_valid_i) begin
            beats_asked_q <= '0;
            step_q        <= rd_done_i.err ? LdFinish : LdStream;
          end
        end
        LdStream: begin
          if (table_ar_valid && ar_fire) begin
            beats_asked_q <= beats_asked_q + BeatIdxWidth'(table_ar_len) + 1'b1;
          end
          if (beat_pop && (beats_used_q + 1'b1 == beats_total)) begin
            step_q <= LdSlotRead;
            unique case (table_q)
              TableSbt: begin
                table_index_q <= table_index_q + 1'b1;
                if ({1'b0, table_index_q} + 1'b1 >= mcfg_i.sbt_segs) begin
                  table_q       <= TablePart;
                  table_index_q <= '0;
                end
              end
              TablePart: begin
                table_q <= TableBbt;
              end
              default: begin
                table_index_q <= table_index_q + 1'b1;
                if (table_last) begin
                  step_q <= LdFinish;
                end
              end
            endcase
          end
        end
        default: begin
          step_q <= LdIdle;
          done_o <= 1'b1;
        end
      endcase
    end
  end

  // Slot of the table item
  always_comb begin
    unique case (table_q)
      TableSbt:  table_slot_addr = AddrWidth'(table_index_q);
      TablePart: table_slot_addr = AddrWidth'(DirSlotPart);
      default:   table_slot_addr = AddrWidth'(DirSlotBbt) + AddrWidth'(table_index_q);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Oldest label over every loaded item
  // ---------------------------------------------------------------------------

  // A zeroed segment counts as a copy labelled 0 of no epoch
  logic                    label_r;
  logic [JrnlSeqWidth-1:0] label;

  assign label_r = bulk_r || ((step_q == LdSlotWait) && r_fire && slot.valid);
  assign label = slot.valid ? slot.label : '0;
  assign item_valid_o = label_r;
  assign item_o = slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q     <= '0;
      label_seen_q <= 1'b0;
    end else if (start_i) begin
      label_seen_q <= 1'b0;
    end else if (label_r) begin
      label_seen_q <= 1'b1;
      if (!label_seen_q || !seq_reached(label, oldest_q)) begin
        oldest_q <= label;
      end
    end
  end

  assign oldest_label_o = oldest_q;

  // Flag a copy taken before the newest epoch, a zeroed segment and a copy past label 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_o      <= 1'b0;
      zeroed_o     <= 1'b0;
      label_late_o <= 1'b0;
    end else if (start_i) begin
      stale_o      <= 1'b0;
      zeroed_o     <= 1'b0;
      label_late_o <= 1'b0;
    end else if (label_r) begin
      if (!slot.valid || epoch_newer(newest_epoch_i, slot.epoch)) begin
        stale_o <= 1'b1;
      end
      if (!slot.valid) begin
        zeroed_o <= 1'b1;
      end
      if (label != '0) begin
        label_late_o <= 1'b1;
      end
    end
  end
  assign error_o = error_q;

  // ---------------------------------------------------------------------------
  // First superblock holding a loaded copy
  // ---------------------------------------------------------------------------

  logic [SbWidth:0] range_len;
  logic [SbWidth:0] copy_ahead;
  logic [SbWidth:0] copy_ahead_q;

  assign range_len = mcfg_i.meta_count;
  assign copy_ahead = (slot.ppa.block >= oldest_sb_i) ? {1'b0, slot.ppa.block - oldest_sb_i} :
                      {1'b0, slot.ppa.block} + range_len - {1'b0, oldest_sb_i};

  // Keep the copy nearest the oldest superblock in ring order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_seen_o  <= 1'b0;
      copy_sb_o    <= '0;
      copy_ahead_q <= '0;
    end else if (start_i) begin
      copy_seen_o <= 1'b0;
    end else if (label_r && slot.valid && (!copy_seen_o || (copy_ahead < copy_ahead_q))) begin
      copy_seen_o  <= 1'b1;
      copy_sb_o    <= slot.ppa.block;
      copy_ahead_q <= copy_ahead;
    end
  end

  // Credits bound the queues, so full is never seen, and the slot's write
  // sequence and reserved bits are not needed for a load
  logic unused_load;
  assign unused_load = ^{info_full, unit_full, zero_full, beat_full, slot.reserved_0};
  assign busy_o = (step_q != LdIdle);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_beat_held, beat_held_q == !beat_empty)
  `MW_ASSERT_HANDSHAKE(a_rd_handshake, rd_valid_o, rd_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_ar_handshake, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_set_handshake, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_handshake, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT(a_done_expected, !(rd_done_valid_i && (open_q == '0)))
  `MW_ASSERT(a_r_expected,
             !(r_fire && info_empty && !((step_q == LdSlotWait) || (step_q == LdStream))))
  `MW_ASSERT(a_beats_room, !(beat_push && beat_full))
  `MW_ASSERT(a_credit_bound, credit_used <= (CreditWidth + 1)'(Credits))
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT(a_unit_fill, unit_fill <= ($clog2(UnitDepth + 1))'(Credits))
  `MW_COVER(c_zeroed_item, zero_push)
  `MW_COVER(c_bad_member_loaded, bbt_wr_valid_o && bbt_ready_i)

endmodule
