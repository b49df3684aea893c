// Checkpoint copy engine

module mw_jrnl_ckpt_copy
  import mw_pkg::*;
#(
    parameter int unsigned StageDepth = 32,
    localparam int unsigned BufWidth = 2,
    localparam int unsigned BeatWidth = 9,
    localparam int unsigned StageCountWidth = $clog2(StageDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Reads the scratch base and the table size only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Item to copy
    input  logic                 load_i,
    input  logic                 load_dram_i,
    input  logic [BeatWidth-1:0] load_beats_i,
    input  logic [  SbWidth-1:0] load_block_i,
    input  logic                 active_i,
    input  logic [          1:0] source_i,
    input  logic [AddrWidth-1:0] src_addr_i,
    input  logic [BeatWidth-1:0] beats_i,
    input  logic [ BufWidth-1:0] buffer_i,
    output logic                 done_o,
    output logic                 idle_o,

    // Superblock table, write pointers and member masks
    output logic                                   info_req_valid_o,
    output logic      [   SbWidth-1:0]             info_req_sb_o,
    input  logic                                   info_req_ready_i,
    input  logic                                   info_rsp_valid_i,
    input  sb_entry_t                              info_rsp_i,
    input  logic      [           1:0][LbaWidth:0] part_wptr_i,
    output logic                                   mask_req_valid_o,
    output logic      [   SbWidth-1:0]             mask_req_sb_o,
    input  logic                                   mask_req_ready_i,
    input  logic                                   mask_rsp_valid_i,
    input  logic      [MaxMembers-1:0]             mask_rsp_i,

    // DRAM: the ring writes pass through here, with their records kept in the beat buffer
    input  axi_req_t                       ring_axi_req_i,
    output axi_rsp_t                       ring_axi_rsp_o,
    input  logic                           rec_push_i,
    input  logic     [   AxiDataWidth-1:0] rec_data_i,
    input  logic                           rec_beat_i,
    output logic                           rec_room_o,
    output logic     [StageCountWidth-1:0] rec_level_o,
    output logic     [StageCountWidth-1:0] rec_count_o,
    output axi_req_t                       axi_req_o,
    input  axi_rsp_t                       axi_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned Burst = 8;
  localparam int unsigned ClientWrites = 16;
  localparam int unsigned ClientWritesWidth = $clog2(ClientWrites + 1);
  localparam logic [1:0] SrcDram = 2'd0;
  localparam logic [1:0] SrcSbt = 2'd1;
  localparam logic [1:0] SrcPart = 2'd2;
  localparam logic [1:0] SrcBbt = 2'd3;

  // ---------------------------------------------------------------------------
  // DRAM or table entries into the staging FIFO, then to scratch
  // ---------------------------------------------------------------------------

  logic    [      BeatWidth-1:0] read_left_q;
  logic    [      BeatWidth-1:0] fill_left_q;
  logic    [      BeatWidth-1:0] write_left_q;
  logic    [      BeatWidth-1:0] write_pos_q;
  logic    [StageCountWidth-1:0] read_open_q;
  logic    [                4:0] bursts_open_q;
  logic                          ar_valid_q;
  axi_ax_t                       ar_q;
  logic                          aw_valid_q;
  axi_ax_t                       aw_q;
  logic                          w_active_q;
  logic    [                4:0] w_left_q;
  logic    [   AxiDataWidth-1:0] stage_in;
  logic                          stage_push;
  logic                          stage_pop;
  logic                          stage_empty;
  logic                          stage_full;
  logic    [StageCountWidth-1:0] stage_count;
  logic    [      BeatWidth-1:0] burst_beats;
  logic    [      BeatWidth-1:0] read_beats;
  logic                          ar_take;
  logic                          aw_take;
  logic                          ar_fire;
  logic                          r_fire;
  logic                          copy_aw_fire;
  logic                          copy_w_fire;
  logic                          copy_b_fire;
  logic    [      AddrWidth-1:0] copy_base;

  assign copy_base = cfg_i.scratch_base + ScratchCkptOffset + (AddrWidth'(buffer_i) << 12);

  assign read_beats = (read_left_q > BeatWidth'(Burst)) ? BeatWidth'(Burst) : read_left_q;
  assign burst_beats = (write_left_q > BeatWidth'(Burst)) ? BeatWidth'(Burst) : write_left_q;

  // Reserve staging room for every beat asked for
  assign ar_take = active_i && (source_i == SrcDram) && !ar_valid_q && (read_left_q != '0) &&
                   ((StageCountWidth + 1)'(stage_count) + (StageCountWidth + 1)'(read_open_q) +
                    (StageCountWidth + 1)'(read_beats) <= (StageCountWidth + 1)'(StageDepth));

  // Start a write burst only when all its beats are staged, so it never holds W
  assign aw_take = active_i && !aw_valid_q && !w_active_q && (write_left_q != '0) &&
                   (BeatWidth'(stage_count) >= burst_beats) && (bursts_open_q < 5'd2);

  assign ar_fire = ar_valid_q && axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid;
  assign stage_pop = copy_w_fire;

  assign done_o = active_i && (write_left_q == '0) && (bursts_open_q == '0) && !aw_valid_q &&
                     !w_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_left_q   <= '0;
      write_left_q  <= '0;
      write_pos_q   <= '0;
      read_open_q   <= '0;
      bursts_open_q <= '0;
      ar_valid_q    <= 1'b0;
      aw_valid_q    <= 1'b0;
      w_active_q    <= 1'b0;
      w_left_q      <= '0;
      ar_q          <= '0;
      aw_q          <= '0;
    end else begin
      if (load_i) begin
        read_left_q  <= load_dram_i ? load_beats_i : '0;
        write_left_q <= load_beats_i;
        write_pos_q  <= '0;
      end

      // Read bursts of the DRAM copy
      if (ar_take) begin
        ar_valid_q  <= 1'b1;
        ar_q.id     <= '0;
        ar_q.addr   <= src_addr_i + (AddrWidth'(beats_i - read_left_q) << 4);
        ar_q.len    <= 8'(read_beats - 1'b1);
        ar_q.size   <= 3'd4;
        ar_q.burst  <= AxiBurstIncr;
        read_left_q <= read_left_q - read_beats;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      read_open_q <= read_open_q + (ar_take ? StageCountWidth'(read_beats) : '0) -
                     StageCountWidth'(r_fire);

      // Write bursts into the copy buffer
      if (aw_take) begin
        aw_valid_q   <= 1'b1;
        aw_q.id      <= '0;
        aw_q.addr    <= copy_base + (AddrWidth'(write_pos_q) << 4);
        aw_q.len     <= 8'(burst_beats - 1'b1);
        aw_q.size    <= 3'd4;
        aw_q.burst   <= AxiBurstIncr;
        write_left_q <= write_left_q - burst_beats;
        write_pos_q  <= write_pos_q + burst_beats;
        w_left_q     <= 5'(burst_beats);
      end else if (copy_aw_fire) begin
        aw_valid_q <= 1'b0;
        w_active_q <= 1'b1;
      end
      if (copy_w_fire) begin
        w_left_q <= w_left_q - 1'b1;
        if (w_left_q == 5'd1) begin
          w_active_q <= 1'b0;
        end
      end
      bursts_open_q <= bursts_open_q + 5'(copy_aw_fire) - 5'(copy_b_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Table entry reader for the superblock table, write pointers and masks
  // ---------------------------------------------------------------------------

  logic                      gen_wait_q;
  logic                      gen_half_q;
  logic [       SbWidth-1:0] gen_block_q;
  logic [AxiDataWidth/2-1:0] gen_low_q;
  logic                      gen_go;
  logic                      mask_pend_q;
  logic                      info_pend_q;

  assign gen_go = active_i && !(source_i == SrcDram) && !gen_wait_q && (fill_left_q != '0) && !stage_full &&
                  (source_i != SrcPart);

  assign info_req_valid_o = info_pend_q;
  assign info_req_sb_o = gen_block_q;
  assign mask_req_valid_o = active_i && (source_i == SrcBbt) && mask_pend_q;
  assign mask_req_sb_o = gen_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_wait_q  <= 1'b0;
      gen_half_q  <= 1'b0;
      gen_block_q <= '0;
      gen_low_q   <= '0;
      fill_left_q <= '0;
      mask_pend_q <= 1'b0;
      info_pend_q <= 1'b0;
    end else begin
      if (load_i) begin
        fill_left_q <= load_beats_i;
        gen_half_q  <= 1'b0;
        gen_wait_q  <= 1'b0;
        gen_block_q <= load_block_i;
      end else begin
        if (gen_go) begin
          gen_wait_q  <= 1'b1;
          mask_pend_q <= (source_i == SrcBbt);
          info_pend_q <= (source_i == SrcSbt);
        end
        if (info_req_valid_o && info_req_ready_i) begin
          info_pend_q <= 1'b0;
        end
        if (mask_req_valid_o && mask_req_ready_i) begin
          mask_pend_q <= 1'b0;
        end
        if (info_rsp_valid_i && gen_wait_q && (source_i == SrcSbt)) begin
          gen_wait_q  <= 1'b0;
          gen_block_q <= gen_block_q + 1'b1;
        end
        if (mask_rsp_valid_i && gen_wait_q && (source_i == SrcBbt)) begin
          gen_wait_q  <= 1'b0;
          gen_block_q <= gen_block_q + 1'b1;
          gen_half_q  <= !gen_half_q;
          gen_low_q   <= mask_rsp_i;
        end
        if (stage_push) begin
          fill_left_q <= fill_left_q - 1'b1;
        end
      end
    end
  end

  // Pair masks into beats, low block in the low half. The last odd block of a
  // segment goes out alone.
  logic bbt_last_block;
  assign bbt_last_block = ({1'b0, gen_block_q} + 1'b1 == (SbWidth + 1)'(cfg_i.blocks)) ||
                          (gen_block_q[8:0] == 9'h1ff);

  always_comb begin
    stage_push = 1'b0;
    stage_in   = '0;
    if (active_i && (source_i == SrcDram)) begin
      stage_push = r_fire;
      stage_in   = axi_rsp_i.r.data;
    end else if (active_i && (source_i == SrcSbt)) begin
      stage_push = info_rsp_valid_i && gen_wait_q;
      stage_in   = AxiDataWidth'(info_rsp_i);
    end else if (active_i && (source_i == SrcBbt)) begin
      stage_push = mask_rsp_valid_i && gen_wait_q && (gen_half_q || bbt_last_block);
      stage_in   = gen_half_q ? {mask_rsp_i, gen_low_q} : AxiDataWidth'(mask_rsp_i);
    end else if (active_i && (source_i == SrcPart)) begin
      stage_push = (fill_left_q != '0) && !stage_full;
      stage_in   = AxiDataWidth'({part_wptr_i[1], part_wptr_i[0]});
    end
  end

  typedef enum logic [1:0] {
    OwnNone,
    OwnRing,
    OwnCopy
  } owner_e;

  owner_e owner_q;

  // Stage in the beat buffer, which also holds the ring's records. The W
  // channel has one owner at a time, so the two lanes share its read port.
  logic [StageCountWidth-1:0] stage_level;
  logic stage_head_valid;
  logic rec_head_valid;
  logic [AxiDataWidth-1:0] buffer_head;
  logic rec_pop;

  mw_jrnl_wbuf #(
      .LaneDepth(StageDepth)
  ) u_wbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rec_push_i        (rec_push_i),
      .rec_data_i        (rec_data_i),
      .rec_pop_i         (rec_pop),
      .rec_read_i        (owner_q == OwnRing),
      .rec_room_o        (rec_room_o),
      .rec_level_o       (rec_level_o),
      .rec_count_o       (rec_count_o),
      .rec_head_valid_o  (rec_head_valid),
      .stage_push_i      (stage_push),
      .stage_data_i      (stage_in),
      .stage_pop_i       (stage_pop),
      .stage_read_i      (owner_q == OwnCopy),
      .stage_level_o     (stage_level),
      .stage_head_valid_o(stage_head_valid),
      .head_o            (buffer_head)
  );

  assign stage_empty = (stage_level == '0);
  assign stage_full  = (stage_level == StageCountWidth'(StageDepth));
  assign stage_count = stage_level;

  // ---------------------------------------------------------------------------
  // Write channel sharing with the ring
  // ---------------------------------------------------------------------------

  logic ring_w_last;
  logic copy_w_last;
  logic aw_fire;
  logic aw_id_zero;
  logic b_id_zero;
  logic b_to_copy;
  logic order_empty;
  logic order_full;
  logic order_head;
  logic [ClientWritesWidth-1:0] unused_order_count;

  // Count the write bursts of the whole journal client
  logic [ClientWritesWidth-1:0] client_writes_q;
  logic client_room;
  logic client_b_fire;

  assign client_b_fire = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign client_room   = (client_writes_q < ClientWritesWidth'(ClientWrites));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_writes_q <= '0;
    end else begin
      client_writes_q <= client_writes_q + ClientWritesWidth'(aw_fire) -
                         ClientWritesWidth'(client_b_fire);
    end
  end

  // A burst owns AW and W from its address to its last beat, the way both
  // engines already issue them. Ownership is granted only below the client
  // limit, because the ring and the copy each count only their own bursts.
  assign ring_w_last = (owner_q == OwnRing) && ring_axi_req_i.w_valid && axi_rsp_i.w_ready &&
                       ring_axi_req_i.w.last;
  assign copy_w_last = copy_w_fire && (w_left_q == 5'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OwnNone;
    end else begin
      unique case (owner_q)
        OwnNone: begin
          if (ring_axi_req_i.aw_valid && client_room) begin
            owner_q <= OwnRing;
          end else if (aw_valid_q && client_room) begin
            owner_q <= OwnCopy;
          end
        end
        OwnRing: begin
          if (ring_w_last) begin
            owner_q <= OwnNone;
          end
        end
        default: begin
          if (copy_w_last) begin
            owner_q <= OwnNone;
          end
        end
      endcase
    end
  end

  assign copy_aw_fire = (owner_q == OwnCopy) && aw_valid_q && axi_rsp_i.aw_ready;
  assign copy_w_fire  = (owner_q == OwnCopy) && w_active_q && axi_rsp_i.w_ready;
  assign aw_fire      = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign aw_id_zero   = (axi_req_o.aw.id[AxiClientIdWidth-1:0] == '0);
  assign b_id_zero    = (axi_rsp_i.b.id[AxiClientIdWidth-1:0] == '0);

  // Both engines use ID 0, so remember which one issued each ID 0 burst. B
  // responses of one ID come back in issue order. The client limit bounds
  // the bursts in flight.
  mw_fifo #(
      .Width(1),
      .Depth(ClientWrites)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_fire && aw_id_zero),
      .data_i (owner_q == OwnCopy),
      .pop_i  (axi_rsp_i.b_valid && axi_req_o.b_ready && b_id_zero),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o(unused_order_count)
  );

  assign b_to_copy = axi_rsp_i.b_valid && b_id_zero && order_head;
  assign copy_b_fire = b_to_copy;

  // Pop a record on each journal beat of the ring
  assign rec_pop = (owner_q == OwnRing) && ring_axi_req_i.w_valid && axi_rsp_i.w_ready && rec_beat_i;

  always_comb begin
    axi_req_o = ring_axi_req_i;
    if (owner_q == OwnRing && rec_beat_i) begin
      axi_req_o.w.data = buffer_head;
    end
    if (owner_q == OwnCopy) begin
      axi_req_o.aw       = aw_q;
      axi_req_o.aw_valid = aw_valid_q;
      axi_req_o.w.data   = buffer_head;
      axi_req_o.w.strb   = '1;
      axi_req_o.w.last   = (w_left_q == 5'd1);
      axi_req_o.w_valid  = w_active_q;
    end else if (owner_q == OwnNone) begin
      axi_req_o.aw_valid = 1'b0;
      axi_req_o.w_valid  = 1'b0;
    end
    axi_req_o.ar            = ar_q;
    axi_req_o.ar_valid      = ar_valid_q;

    ring_axi_rsp_o          = axi_rsp_i;
    ring_axi_rsp_o.aw_ready = axi_rsp_i.aw_ready && (owner_q == OwnRing);
    ring_axi_rsp_o.w_ready  = axi_rsp_i.w_ready && (owner_q == OwnRing);
    ring_axi_rsp_o.b_valid  = axi_rsp_i.b_valid && !b_to_copy;
    ring_axi_rsp_o.r_valid  = 1'b0;
  end

  assign idle_o = (bursts_open_q == '0) && (read_open_q == '0) && !ar_valid_q && !aw_valid_q &&
                  !w_active_q;

  logic unused_inputs;
  assign unused_inputs = ^{ring_axi_req_i.ar, unused_order_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_info_handshake, info_req_valid_o, info_req_ready_i, info_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_mask_handshake, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_ar_handshake, ar_valid_q, axi_rsp_i.ar_ready, ar_q)
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_handshake, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `MW_ASSERT(a_no_stray_r, !(r_fire && (read_open_q == '0)))
  `MW_ASSERT(a_no_stray_b, !(copy_b_fire && (bursts_open_q == '0)))
  `MW_ASSERT(a_order_room, !(aw_fire && aw_id_zero && order_full))
  `MW_ASSERT(a_order_known, !(axi_rsp_i.b_valid && b_id_zero && order_empty))
  `MW_ASSERT(a_copy_ar_only, !(ring_axi_req_i.ar_valid))
  `MW_ASSERT(a_stage_no_overflow, !(stage_push && stage_full))
  `MW_ASSERT(a_stage_no_underflow, !(stage_pop && stage_empty))
  `MW_ASSERT(a_stage_head_ready, !(w_active_q && (owner_q == OwnCopy) && !stage_head_valid))
  `MW_ASSERT(a_rec_head_ready,
             !((owner_q == OwnRing) && ring_axi_req_i.w_valid && rec_beat_i && !rec_head_valid))
  `MW_ASSERT(a_load_idle, load_i |-> !active_i)
  `MW_ASSERT(a_client_writes_bound, client_writes_q <= ClientWritesWidth'(ClientWrites))
  `MW_ASSERT(a_client_no_stray_b, !(client_b_fire && (client_writes_q == '0)))

endmodule
