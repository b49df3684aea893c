// Row parity accumulators

module mw_par
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the enable and the scratch base are read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  par_src_t                     src_i,
    input  logic                         src_valid_i,
    output logic                         src_ready_o,
    output logic                         src_done_valid_o,
    output logic     [ProgSlotWidth-1:0] src_done_slot_o,

    input  par_close_t      close_i,
    input  logic            close_valid_i,
    output logic            close_ready_o,
    output par_close_done_t close_done_o,
    output logic            close_done_valid_o,

    input  rd_done_t fail_i,
    input  logic     fail_valid_i,
    output logic     fail_ready_o,

    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    input  rd_done_t member_done_i,
    input  logic     member_done_valid_i,

    output rd_done_t rebuilt_o,
    output logic     rebuilt_valid_o,

    output par_req_t axi_req_o,
    input  par_rsp_t axi_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned BeatBytes = ParDataWidth / 8;
  localparam int unsigned BeatsPerUnit = UnitBytes / BeatBytes;
  localparam int unsigned BeatWidth = $clog2(BeatsPerUnit);
  localparam int unsigned PageOffsetWidth = $clog2(UnitBytes);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned AccDepth = NumAccumulators * UnitsPerPlanePage * BeatsPerUnit;
  localparam int unsigned AccAddrWidth = $clog2(AccDepth);
  localparam int unsigned AccBanks = 2;
  localparam int unsigned AccBankAddrWidth = AccAddrWidth - 1;
  localparam int unsigned NumPositions = NumAccumulators * UnitsPerPlanePage;
  localparam int unsigned SrcDepth = 8;
  localparam int unsigned SrcPtrWidth = $clog2(SrcDepth);
  localparam int unsigned SrcCountWidth = SrcPtrWidth + 1;
  localparam int unsigned WFifoDepth = 4;
  localparam int unsigned ReadoutBeats = UnitsPerPlanePage * BeatsPerUnit;
  localparam int unsigned ReadoutWidth = $clog2(ReadoutBeats) + 1;
  localparam int unsigned SlotShift = $clog2(UnitsPerPlanePage * UnitBytes);
  localparam logic [ParIdWidth-1:0] ReadId = '0;
  localparam logic [ParIdWidth-1:0] WriteId = ParIdWidth'(1);
  localparam logic [ParIdWidth-1:0] RebuildReadId = ParIdWidth'(2);
  localparam logic [ParIdWidth-1:0] RebuildWriteId = ParIdWidth'(3);
  localparam logic [2:0] BeatSize = 3'(BeatShift);

  typedef enum logic [1:0] {
    CloseIdle,
    CloseWait,
    CloseReadout,
    CloseResp
  } close_state_e;

  // ---------------------------------------------------------------------------
  // Reconstruction and master sharing
  // ---------------------------------------------------------------------------

  par_req_t                          rebuild_req;
  par_rsp_t                          rebuild_rsp;
  par_req_t                          acc_req;
  // The accumulator engine ignores response IDs, which are routed here
  // verilator lint_off UNUSEDSIGNAL
  par_rsp_t                          acc_rsp;
  // verilator lint_on UNUSEDSIGNAL
  logic                              rebuild_write_request;

  // Snapshot of an open row's accumulator for a rebuild
  logic                              snap_req;
  logic     [        BlockWidth-1:0] snap_block;
  logic     [         PageWidth-1:0] snap_page;
  logic     [         UnitWidth-1:0] snap_position;
  logic                              snap_done;
  logic                              snap_found;
  logic     [        MaxMembers-1:0] snap_members;
  oob_t                              snap_oob;
  logic                              snap_beat_valid;
  logic     [         BeatWidth-1:0] snap_beat;
  logic     [      ParDataWidth-1:0] snap_data;
  logic                              snap_hold;
  logic                              snap_read;
  logic     [      AccAddrWidth-1:0] snap_read_addr;
  logic                              snap_oob_read;
  logic     [AccWidth+UnitWidth-1:0] snap_oob_addr;
  logic                              snap_block_close;
  logic                              rebuild_grant_q;

  mw_par_recon #(
      .ReadId (RebuildReadId),
      .WriteId(RebuildWriteId)
  ) u_recon (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .fail_i             (fail_i),
      .fail_valid_i       (fail_valid_i),
      .fail_ready_o       (fail_ready_o),
      .mask_req_valid_o   (mask_req_valid_o),
      .mask_req_sb_o      (mask_req_sb_o),
      .mask_req_ready_i   (mask_req_ready_i),
      .mask_rsp_valid_i   (mask_rsp_valid_i),
      .mask_rsp_i         (mask_rsp_i),
      .rd_req_o           (rd_req_o),
      .rd_req_valid_o     (rd_req_valid_o),
      .rd_req_ready_i     (rd_req_ready_i),
      .member_done_i      (member_done_i),
      .member_done_valid_i(member_done_valid_i),
      .done_o             (rebuilt_o),
      .done_valid_o       (rebuilt_valid_o),
      .snap_req_o         (snap_req),
      .snap_block_o       (snap_block),
      .snap_page_o        (snap_page),
      .snap_position_o    (snap_position),
      .snap_done_i        (snap_done),
      .snap_found_i       (snap_found),
      .snap_members_i     (snap_members),
      .snap_oob_i         (snap_oob),
      .snap_beat_valid_i  (snap_beat_valid),
      .snap_beat_i        (snap_beat),
      .snap_data_i        (snap_data),
      .write_request_o    (rebuild_write_request),
      .write_grant_i      (rebuild_grant_q),
      .axi_req_o          (rebuild_req),
      .axi_rsp_i          (rebuild_rsp)
  );

  mw_par_axi #(
      .RebuildReadId (RebuildReadId),
      .RebuildWriteId(RebuildWriteId)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acc_req_i      (acc_req),
      .acc_rsp_o      (acc_rsp),
      .rebuild_req_i  (rebuild_req),
      .rebuild_rsp_o  (rebuild_rsp),
      .rebuild_write_i(rebuild_grant_q),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Source queue with separate read-issue and data pointers
  // ---------------------------------------------------------------------------

  par_src_t                     src_mem_q      [SrcDepth];
  logic     [  SrcPtrWidth-1:0] src_wr_q;
  logic     [  SrcPtrWidth-1:0] src_ar_q;
  logic     [  SrcPtrWidth-1:0] src_rd_q;
  logic     [SrcCountWidth-1:0] src_count_q;
  logic     [SrcCountWidth-1:0] src_unissued_q;
  logic                         ar_second_q;

  logic                         src_push;
  logic                         src_pop;
  logic                         ar_unit_done;

  assign src_ready_o = cfg_i.enable && (src_count_q != SrcCountWidth'(SrcDepth));
  assign src_push = src_valid_i && src_ready_o;

  always_ff @(posedge clk_i) begin
    if (src_push) begin
      src_mem_q[src_wr_q] <= src_i;
    end
  end

  // Read address: one burst, or two when the unit crosses a 4 KiB page
  logic [AddrWidth-1:0] ar_src_addr;
  logic [BeatWidth-1:0] ar_offset;
  logic [AddrWidth-1:0] ar_addr;
  logic [          7:0] ar_len;
  logic                 ar_split;

  assign ar_src_addr = src_mem_q[src_ar_q].addr;
  assign ar_offset = ar_src_addr[PageOffsetWidth-1:BeatShift];
  assign ar_split = (ar_offset != '0);

  always_comb begin
    if (ar_second_q) begin
      ar_addr = {ar_src_addr[AddrWidth-1:PageOffsetWidth] + 1'b1, {PageOffsetWidth{1'b0}}};
      ar_len  = 8'(ar_offset) - 8'd1;
    end else begin
      ar_addr = ar_src_addr;
      ar_len  = ar_split ? 8'(BeatsPerUnit - 1) - 8'(ar_offset) : 8'(BeatsPerUnit - 1);
    end
  end

  assign acc_req.ar.id = ReadId;
  assign acc_req.ar.addr = ar_addr;
  assign acc_req.ar.len = ar_len;
  assign acc_req.ar.size = BeatSize;
  assign acc_req.ar.burst = AxiBurstIncr;
  assign acc_req.ar_valid = (src_unissued_q != '0);

  logic ar_fire;
  assign ar_fire = acc_req.ar_valid && acc_rsp.ar_ready;
  assign ar_unit_done = ar_fire && (ar_second_q || !ar_split);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_wr_q       <= '0;
      src_ar_q       <= '0;
      src_rd_q       <= '0;
      src_count_q    <= '0;
      src_unissued_q <= '0;
      ar_second_q    <= 1'b0;
    end else begin
      if (src_push) begin
        src_wr_q <= src_wr_q + 1'b1;
      end
      if (src_pop) begin
        src_rd_q <= src_rd_q + 1'b1;
      end
      src_count_q <= src_count_q + SrcCountWidth'(src_push) - SrcCountWidth'(src_pop);
      src_unissued_q <= src_unissued_q + SrcCountWidth'(src_push) - SrcCountWidth'(ar_unit_done);
      if (ar_fire) begin
        ar_second_q <= ar_split && !ar_second_q;
      end
      if (ar_unit_done) begin
        src_ar_q <= src_ar_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator RAM, one read-modify-write beat a cycle
  // ---------------------------------------------------------------------------

  logic                                          ram_re;
  logic [AccAddrWidth-1:0]                       ram_raddr;
  logic [ParDataWidth-1:0]                       ram_rdata;
  logic                                          ram_we;
  logic [AccAddrWidth-1:0]                       ram_waddr;
  logic [ParDataWidth-1:0]                       ram_wdata;
  logic [    AccBanks-1:0]                       bank_req;
  logic [    AccBanks-1:0]                       bank_we;
  logic [    AccBanks-1:0][AccBankAddrWidth-1:0] bank_addr;
  logic [    AccBanks-1:0][    ParDataWidth-1:0] bank_rdata;
  logic                                          read_bank_q;

  // Split the beats over two single-port banks by the low address bit. A unit
  // walks its beats in order, so the write of one beat and the read of the next
  // always fall in different banks. The readout waits for a cycle in which the
  // merge write leaves its bank free.
  for (genvar b = 0; b < AccBanks; b++) begin : g_acc_bank
    assign bank_we[b]   = ram_we && (ram_waddr[0] == 1'(b));
    assign bank_req[b]  = bank_we[b] || (ram_re && (ram_raddr[0] == 1'(b)));
    assign bank_addr[b] = bank_we[b] ? ram_waddr[AccAddrWidth-1:1] : ram_raddr[AccAddrWidth-1:1];

    mw_ram_1p #(
        .Depth(AccDepth / AccBanks),
        .Width(ParDataWidth)
    ) u_acc_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(ram_wdata),
        .wmask_i({ParDataWidth{1'b1}}),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else if (ram_re) begin
      read_bank_q <= ram_raddr[0];
    end
  end

  assign ram_rdata = bank_rdata[read_bank_q];

  logic     [        NumPositions-1:0]                    empty_q;
  logic     [     NumAccumulators-1:0][SrcCountWidth-1:0] pending_q;

  logic                                                   readout_read;
  logic                                                   r_fire;
  par_src_t                                               rd_src;
  logic     [           BeatWidth-1:0]                    rd_beat_q;
  logic                                                   rd_overwrite_q;
  logic                                                   rd_overwrite;
  logic     [$clog2(NumPositions)-1:0]                    rd_position;

  assign rd_src = src_mem_q[src_rd_q];

  // Beat offset of the unit at the data pointer, for the burst-end check
  logic [BeatWidth-1:0] ar_offset_rd;
  assign ar_offset_rd = rd_src.addr[PageOffsetWidth-1:BeatShift];
  assign rd_position = {rd_src.acc, rd_src.position};
  // A snapshot holds the next source before its first beat, so the accumulator and
  // its member set stay consistent while they are copied
  assign acc_req.r_ready = !readout_read && !(snap_hold && (rd_beat_q == '0));
  assign r_fire = acc_rsp.r_valid && acc_req.r_ready;
  assign src_pop = r_fire && (rd_beat_q == BeatWidth'(BeatsPerUnit - 1));
  assign rd_overwrite = (rd_beat_q == '0) ? empty_q[rd_position] : rd_overwrite_q;

  // Merge stage registers
  logic                    merge_valid_q;
  logic                    merge_end_q;
  logic [    AccWidth-1:0] merge_acc_q;
  logic [AccAddrWidth-1:0] merge_addr_q;
  logic [ParDataWidth-1:0] merge_data_q;
  logic                    merge_overwrite_q;
  logic [AccAddrWidth-1:0] r_addr;

  assign r_addr = {rd_src.acc, rd_src.position, rd_beat_q};

  // Merge the beat into the accumulator. The beat read in one cycle never has the
  // address written in that cycle, because a unit walks its 128 beats in order, so
  // the read-write collision of the RAM needs no forwarding.
  assign ram_we = merge_valid_q;
  assign ram_waddr = merge_addr_q;
  assign ram_wdata = merge_overwrite_q ? merge_data_q : (ram_rdata ^ merge_data_q);

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      merge_acc_q       <= rd_src.acc;
      merge_addr_q      <= r_addr;
      merge_data_q      <= acc_rsp.r.data;
      merge_overwrite_q <= rd_overwrite;
    end
  end

  // Source completion
  logic src_done_q;
  logic [ProgSlotWidth-1:0] src_done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q       <= '0;
      rd_overwrite_q  <= 1'b0;
      merge_valid_q   <= 1'b0;
      merge_end_q     <= 1'b0;
      src_done_q      <= 1'b0;
      src_done_slot_q <= '0;
    end else begin
      merge_valid_q <= r_fire;
      merge_end_q   <= src_pop;
      src_done_q    <= src_pop && rd_src.last;
      if (src_pop) begin
        src_done_slot_q <= rd_src.slot;
      end
      if (r_fire) begin
        rd_beat_q      <= rd_beat_q + 1'b1;
        rd_overwrite_q <= rd_overwrite;
      end
    end
  end

  assign src_done_valid_o = src_done_q;
  assign src_done_slot_o  = src_done_slot_q;

  // ---------------------------------------------------------------------------
  // Close engine
  // ---------------------------------------------------------------------------

  close_state_e                         close_state_q;
  logic                                 close_pending_q;
  par_close_t                           close_next_q;
  par_close_t                           close_active_q;
  logic         [                  2:0] aw_count_q;
  logic         [                  2:0] b_count_q;
  logic         [     ReadoutWidth-1:0] read_count_q;
  logic         [     ReadoutWidth-1:0] w_count_q;
  logic                                 close_start;
  logic                                 close_finish;
  logic                                 oob_read_done;
  oob_t         [UnitsPerPlanePage-1:0] oob_close_q;

  assign close_ready_o = cfg_i.enable && !close_pending_q;

  always_ff @(posedge clk_i) begin
    if (close_valid_i && close_ready_o) begin
      close_next_q <= close_i;
    end
  end

  assign close_start  = (close_state_q == CloseIdle) && close_pending_q && !rebuild_grant_q &&
                        !snap_block_close;
  assign close_finish = (close_state_q == CloseResp) && (b_count_q == 3'(UnitsPerPlanePage));

  // Write addresses, one 4 KiB burst per position
  logic [AddrWidth-1:0] scratch_addr;
  assign scratch_addr = cfg_i.scratch_base + ScratchParityOffset +
                        (AddrWidth'(close_active_q.slot) << SlotShift) +
                        (AddrWidth'(aw_count_q[1:0]) << PageOffsetWidth);

  assign acc_req.aw.id = WriteId;
  assign acc_req.aw.addr = scratch_addr;
  assign acc_req.aw.len = 8'(BeatsPerUnit - 1);
  assign acc_req.aw.size = BeatSize;
  assign acc_req.aw.burst = AxiBurstIncr;
  assign acc_req.aw_valid = (close_state_q == CloseReadout) &&
                              (aw_count_q != 3'(UnitsPerPlanePage));

  // Readout into the write-data queue
  logic                 wq_room;
  logic                 wq_valid;
  logic                 w_pop;
  logic [UnitWidth-1:0] read_position;
  logic [UnitWidth-1:0] w_position;

  assign read_position = read_count_q[BeatWidth+:UnitWidth];
  assign w_position = w_count_q[BeatWidth+:UnitWidth];
  assign readout_read = (close_state_q == CloseReadout) &&
                        (read_count_q != ReadoutWidth'(ReadoutBeats)) && wq_room &&
                        !(merge_valid_q && (merge_addr_q[0] == read_count_q[0]));

  // Positions without a source read out as zero
  mw_par_wq #(
      .Depth(WFifoDepth)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (readout_read),
      .read_last_i(read_count_q[BeatWidth-1:0] == BeatWidth'(BeatsPerUnit - 1)),
      .read_zero_i(empty_q[{close_active_q.acc, read_position}]),
      .rdata_i    (ram_rdata),
      .room_o     (wq_room),
      .w_o        (acc_req.w),
      .w_valid_o  (wq_valid),
      .w_pop_i    (w_pop)
  );

  assign ram_re = readout_read || r_fire || snap_read;
  always_comb begin
    if (readout_read) begin
      ram_raddr = {close_active_q.acc, read_count_q[BeatWidth+UnitWidth-1:0]};
    end else if (r_fire) begin
      ram_raddr = r_addr;
    end else begin
      ram_raddr = snap_read_addr;
    end
  end

  assign acc_req.w_valid = wq_valid && (aw_count_q > 3'(w_position));
  assign w_pop = acc_req.w_valid && acc_rsp.w_ready;
  assign acc_req.b_ready = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_state_q   <= CloseIdle;
      close_pending_q <= 1'b0;
      close_active_q  <= '0;
      aw_count_q      <= '0;
      b_count_q       <= '0;
      read_count_q    <= '0;
      w_count_q       <= '0;
    end else begin
      if (close_valid_i && close_ready_o) begin
        close_pending_q <= 1'b1;
      end else if (close_start) begin
        close_pending_q <= 1'b0;
      end

      if (readout_read) begin
        read_count_q <= read_count_q + 1'b1;
      end
      if (w_pop) begin
        w_count_q <= w_count_q + 1'b1;
      end
      if (acc_req.aw_valid && acc_rsp.aw_ready) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (acc_rsp.b_valid) begin
        b_count_q <= b_count_q + 1'b1;
      end

      unique case (close_state_q)
        CloseIdle: begin
          if (close_start) begin
            close_active_q <= close_next_q;
            close_state_q  <= CloseWait;
          end
        end
        CloseWait: begin
          if (pending_q[close_active_q.acc] == '0) begin
            aw_count_q    <= '0;
            b_count_q     <= '0;
            read_count_q  <= '0;
            w_count_q     <= '0;
            close_state_q <= CloseReadout;
          end
        end
        CloseReadout: begin
          if ((w_count_q == ReadoutWidth'(ReadoutBeats)) && oob_read_done) begin
            close_state_q <= CloseResp;
          end
        end
        CloseResp: begin
          if (close_finish) begin
            close_state_q <= CloseIdle;
          end
        end
        default: close_state_q <= CloseIdle;
      endcase
    end
  end

  // Report the parity OOB of each position, zero where nothing was added
  always_comb begin
    close_done_o.acc  = close_active_q.acc;
    close_done_o.slot = close_active_q.slot;
    for (int u = 0; u < UnitsPerPlanePage; u++) begin
      if (empty_q[{close_active_q.acc, UnitWidth'(u)}]) begin
        close_done_o.oob[u] = '0;
      end else begin
        close_done_o.oob[u] = oob_close_q[u];
      end
      close_done_o.oob[u].kind = OobParity;
    end
  end
  assign close_done_valid_o = close_finish;

  // Give the write channels to a rebuild only between row closes, so that the
  // W beats of the two writers never interleave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_grant_q <= 1'b0;
    end else if (!rebuild_write_request) begin
      rebuild_grant_q <= 1'b0;
    end else if ((close_state_q == CloseIdle) && !close_pending_q) begin
      rebuild_grant_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Position state: empty flags, OOB sums, sources in flight per accumulator
  // ---------------------------------------------------------------------------

  logic src_first_beat;
  assign src_first_beat = r_fire && (rd_beat_q == '0);

  // OOB sums, read-modify-written one cycle after the first beat of each source.
  // The RAM has 64 words for 32 positions, because 64 is the depth of the
  // smallest two-port macro and a 4,096-bit table would otherwise stay in flops.
  logic                            oob_re;
  logic [$clog2(NumPositions)-1:0] oob_raddr;
  oob_t                            oob_rdata;
  logic                            oob_wr_valid_q;
  logic [$clog2(NumPositions)-1:0] oob_wr_position_q;
  logic                            oob_wr_overwrite_q;
  oob_t                            oob_wr_src_q;
  oob_t                            oob_wdata;
  logic                            oob_close_read;
  logic                            oob_close_inflight_q;
  logic [             UnitWidth:0] oob_read_count_q;
  logic [           UnitWidth-1:0] oob_inflight_unit_q;

  // Gather the closing row's four sums in cycles without a first beat
  assign oob_close_read = (close_state_q == CloseReadout) &&
                          (oob_read_count_q != (UnitWidth + 1)'(UnitsPerPlanePage)) &&
                          !src_first_beat;
  assign oob_read_done = (oob_read_count_q == (UnitWidth + 1)'(UnitsPerPlanePage)) &&
                         !oob_close_inflight_q;
  assign oob_re = src_first_beat || oob_close_read || snap_oob_read;
  always_comb begin
    if (src_first_beat) begin
      oob_raddr = rd_position;
    end else if (oob_close_read) begin
      oob_raddr = {close_active_q.acc, oob_read_count_q[UnitWidth-1:0]};
    end else begin
      oob_raddr = snap_oob_addr;
    end
  end
  assign oob_wdata = oob_wr_overwrite_q ? oob_wr_src_q : (oob_rdata ^ oob_wr_src_q);

  mw_ram_1r1w #(
      .Depth(2 * NumPositions),
      .Width($bits(oob_t))
  ) u_oob_ram (
      .clk_i  (clk_i),
      .we_i   (oob_wr_valid_q),
      .waddr_i({1'b0, oob_wr_position_q}),
      .wdata_i(oob_wdata),
      .re_i   (oob_re),
      .raddr_i({1'b0, oob_raddr}),
      .rdata_o(oob_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (src_first_beat) begin
      oob_wr_position_q  <= rd_position;
      oob_wr_overwrite_q <= rd_overwrite;
      oob_wr_src_q       <= rd_src.oob;
    end
    if (oob_close_read) begin
      oob_inflight_unit_q <= oob_read_count_q[UnitWidth-1:0];
    end
    if (oob_close_inflight_q) begin
      oob_close_q[oob_inflight_unit_q] <= oob_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oob_wr_valid_q       <= 1'b0;
      oob_close_inflight_q <= 1'b0;
      oob_read_count_q     <= '0;
    end else begin
      oob_wr_valid_q       <= src_first_beat;
      oob_close_inflight_q <= oob_close_read;
      if (close_start) begin
        oob_read_count_q <= '0;
      end else if (oob_close_read) begin
        oob_read_count_q <= oob_read_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q   <= '1;
      pending_q <= '0;
    end else begin
      for (int p = 0; p < NumPositions; p++) begin
        if (close_finish && (AccWidth'(p >> UnitWidth) == close_active_q.acc)) begin
          empty_q[p] <= 1'b1;
        end else if (src_first_beat && (rd_position == $clog2(NumPositions)'(p))) begin
          empty_q[p] <= 1'b0;
        end
      end
      for (int a = 0; a < NumAccumulators; a++) begin
        pending_q[a] <= pending_q[a] +
                        SrcCountWidth'(src_push && (src_i.acc == AccWidth'(a))) -
                        SrcCountWidth'(merge_end_q && (merge_acc_q == AccWidth'(a)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Open-row snapshot for the reconstruction
  // ---------------------------------------------------------------------------

  mw_par_snap u_snap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (snap_req),
      .block_i       (snap_block),
      .page_i        (snap_page),
      .position_i    (snap_position),
      .done_o        (snap_done),
      .found_o       (snap_found),
      .members_o     (snap_members),
      .oob_o         (snap_oob),
      .beat_valid_o  (snap_beat_valid),
      .beat_o        (snap_beat),
      .data_o        (snap_data),
      .add_i         (src_first_beat),
      .add_acc_i     (rd_src.acc),
      .add_block_i   (rd_src.block),
      .add_page_i    (rd_src.page),
      .add_member_i  (rd_src.member),
      .add_position_i(rd_src.position),
      .close_i       (close_finish),
      .close_acc_i   (close_active_q.acc),
      .source_idle_i (rd_beat_q == '0),
      .merge_valid_i (merge_valid_q),
      .oob_write_i   (oob_wr_valid_q),
      .readout_read_i(readout_read),
      .source_beat_i (r_fire),
      .oob_read_i    (src_first_beat || oob_close_read),
      .hold_o        (snap_hold),
      .block_close_o (snap_block_close),
      .read_o        (snap_read),
      .read_addr_o   (snap_read_addr),
      .read_data_i   (ram_rdata),
      .oob_read_o    (snap_oob_read),
      .oob_addr_o    (snap_oob_addr),
      .oob_data_i    (oob_rdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic closing_acc_src;
  assign closing_acc_src = src_push &&
                           ((close_pending_q && (close_next_q.acc == src_i.acc)) ||
                            ((close_state_q != CloseIdle) && (close_active_q.acc == src_i.acc)));

  `MW_ASSERT_HANDSHAKE(a_src_hs, src_valid_i, src_ready_o, src_i)
  `MW_ASSERT_HANDSHAKE(a_close_hs, close_valid_i, close_ready_o, close_i)
  `MW_ASSERT_HANDSHAKE(a_ar_hs, acc_req.ar_valid, acc_rsp.ar_ready, acc_req.ar)
  `MW_ASSERT_HANDSHAKE(a_aw_hs, acc_req.aw_valid, acc_rsp.aw_ready, acc_req.aw)
  `MW_ASSERT_HANDSHAKE(a_w_hs, acc_req.w_valid, acc_rsp.w_ready, acc_req.w)
  `MW_ASSERT(a_src_aligned, src_push |-> (src_i.addr[BeatShift-1:0] == '0))
  `MW_ASSERT(a_src_closing_acc, !closing_acc_src)
  `MW_ASSERT(
      a_close_closing_acc,
      !(close_valid_i && close_ready_o && (close_state_q != CloseIdle) && (close_active_q.acc == close_i.acc)))
  // The first burst of a split unit can return before the second is issued
  `MW_ASSERT(a_r_expected, acc_rsp.r_valid |-> ((src_count_q != src_unissued_q) || ar_second_q))
  `MW_ASSERT(
      a_r_last,
      (r_fire && acc_rsp.r.last) |-> ((rd_beat_q == BeatWidth'(BeatsPerUnit - 1)) || (rd_beat_q == BeatWidth'(BeatsPerUnit - 1) - ar_offset_rd)))
  `MW_ASSERT(a_b_expected, acc_rsp.b_valid |-> (close_state_q inside {CloseReadout, CloseResp}))
  `MW_ASSERT(a_no_collision, !(ram_we && ram_re && (ram_waddr[0] == ram_raddr[0])))
  `MW_ASSERT(a_readout_drained,
             (close_state_q == CloseReadout) |-> (pending_q[close_active_q.acc] == '0))
  `MW_COVER(
      c_readout_bank_wait,
      (close_state_q == CloseReadout) && merge_valid_q && (merge_addr_q[0] == read_count_q[0]))
  `MW_COVER(
      c_oob_read_waits,
      (close_state_q == CloseReadout) && src_first_beat && (oob_read_count_q != (UnitWidth + 1)'(UnitsPerPlanePage)))
  `MW_ASSERT(a_write_exclusive, !(rebuild_grant_q && (close_state_q != CloseIdle)))
  `MW_ASSERT_KNOWN(a_src_done_known, src_done_valid_o)
  `MW_ASSERT_KNOWN(a_close_done_known, close_done_valid_o)

endmodule
