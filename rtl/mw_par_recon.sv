// Unit reconstruction from row parity

module mw_par_recon
  import mw_pkg::*;
#(
    parameter logic [ParIdWidth-1:0] ReadId = ParIdWidth'(2),
    parameter logic [ParIdWidth-1:0] WriteId = ParIdWidth'(3),
    localparam int unsigned BeatWidth = $clog2(UnitBytes / (ParDataWidth / 8))
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the geometry, the enable and the scratch base are read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Failed units from the die scheduler
    // The status and OOB of a failed unit are not kept
    // verilator lint_off UNUSEDSIGNAL
    input  rd_done_t fail_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     fail_valid_i,
    output logic     fail_ready_o,

    // Member mask of the failed unit's superblock
    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    // Member reads and their completions
    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    // Only the slot tag, the status and the OOB of a member completion are used
    // verilator lint_off UNUSEDSIGNAL
    input  rd_done_t member_done_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     member_done_valid_i,

    // Rebuilt unit, always accepted
    output rd_done_t done_o,
    output logic     done_valid_o,

    // Accumulator copy when the unit's row is still open
    output logic                    snap_req_o,
    output logic [  BlockWidth-1:0] snap_block_o,
    output logic [   PageWidth-1:0] snap_page_o,
    output logic [   UnitWidth-1:0] snap_position_o,
    input  logic                    snap_done_i,
    input  logic                    snap_found_i,
    input  logic [  MaxMembers-1:0] snap_members_i,
    input  oob_t                    snap_oob_i,
    input  logic                    snap_beat_valid_i,
    input  logic [   BeatWidth-1:0] snap_beat_i,
    input  logic [ParDataWidth-1:0] snap_data_i,

    // Write channels are used only while granted
    output logic write_request_o,
    input  logic write_grant_i,

    output par_req_t axi_req_o,
    // Response IDs are routed by the parent
    // verilator lint_off UNUSEDSIGNAL
    input  par_rsp_t axi_rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

  `include "mw_assert.svh"

  localparam int unsigned BeatBytes = ParDataWidth / 8;
  localparam int unsigned BeatsPerUnit = UnitBytes / BeatBytes;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageOffsetWidth = $clog2(UnitBytes);
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned StageSlots = 8;
  localparam int unsigned StageWidth = $clog2(StageSlots);
  localparam int unsigned WFifoDepth = 4;
  localparam logic [2:0] BeatSize = 3'(BeatShift);

  typedef struct packed {
    rd_src_e               src;
    logic [OpTagWidth-1:0] tag;
    ppa_t                  ppa;
    logic [AddrWidth-1:0]  addr;
  } failed_t;

  typedef enum logic [3:0] {
    RecoIdle,
    RecoLoad,
    RecoMask,
    RecoMaskWait,
    RecoSnap,
    RecoPlan,
    RecoIssue,
    RecoDrain,
    RecoWrite,
    RecoDone
  } reco_state_e;

  // ---------------------------------------------------------------------------
  // Failed unit queue
  // ---------------------------------------------------------------------------

  failed_t                         queue_head;
  logic        [QueuePtrWidth-1:0] queue_wr_q;
  logic        [QueuePtrWidth-1:0] queue_rd_q;
  logic        [  QueuePtrWidth:0] queue_count_q;
  logic                            queue_push;
  logic                            queue_pop;

  reco_state_e                     state_q;

  assign fail_ready_o = cfg_i.enable && (queue_count_q != (QueuePtrWidth + 1)'(QueueDepth));
  assign queue_push = fail_valid_i && fail_ready_o;
  assign queue_pop = (state_q == RecoIdle) && (queue_count_q != '0);

  // The read and write pointers differ whenever the head is read, because the
  // queue is not empty then and a full queue takes no write
  mw_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(failed_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .we_i   (queue_push),
      .waddr_i(queue_wr_q),
      .wdata_i({fail_i.src, fail_i.tag, fail_i.ppa, fail_i.addr}),
      .re_i   (queue_pop),
      .raddr_i(queue_rd_q),
      .rdata_o(queue_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueuePtrWidth + 1)'(queue_push) -
                       (QueuePtrWidth + 1)'(queue_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Row plan
  // ---------------------------------------------------------------------------

  failed_t                   active_q;
  logic    [ MaxMembers-1:0] good_q;
  logic    [MemberWidth-1:0] failed_member;
  logic    [MemberWidth-1:0] parity_member_q;
  logic    [MemberWidth-1:0] parity_member;
  logic    [MemberWidth-1:0] scan_q;
  logic                      scan_target;
  logic    [ StageSlots-1:0] slot_busy_q;
  logic    [ StageSlots-1:0] slot_parity_q;
  logic    [ StageSlots-1:0] slot_free;
  logic    [ StageWidth-1:0] free_slot;
  logic                      issue_want;
  logic                      issue_fire;
  logic                      plan_error_q;
  logic                      open_q;
  logic                      row_error_q;
  oob_t                      oob_sum_q;
  logic    [  MemberWidth:0] good_count;

  assign failed_member = {active_q.ppa.ch, active_q.ppa.die, active_q.ppa.plane};

  // Keep the members that exist in the geometry
  logic [MaxMembers-1:0] geometry_mask;

  assign geometry_mask = geometry_members(cfg_i);

  // Find the parity member, the last good member in stripe order {die, ch, plane}
  always_comb begin
    parity_member = '0;
    good_count = '0;
    for (int k = 0; k < MaxMembers; k++) begin
      logic [MemberWidth-1:0] key;
      logic [MemberWidth-1:0] member;
      key = MemberWidth'(k);
      member = {key[PlaneWidth+:ChWidth], key[MemberWidth-1-:DieWidth], key[0+:PlaneWidth]};
      if (good_q[member]) begin
        parity_member = member;
      end
      good_count = good_count + (MemberWidth + 1)'(good_q[k]);
    end
  end

  assign scan_target = good_q[scan_q] && (scan_q != failed_member);

  always_comb begin
    slot_free = ~slot_busy_q;
    free_slot = '0;
    for (int s = StageSlots - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        free_slot = StageWidth'(s);
      end
    end
  end

  // Member read into a staging slot
  // The read is registered before the die scheduler, which gates its host reads
  // with this valid. A member is issued into the register when it is empty or
  // being taken, and its slot is busy from then on.
  rd_req_t req_d;
  rd_req_t req_q;
  logic    req_valid_q;

  always_comb begin
    req_d = '0;
    req_d.src = RdSrcPar;
    req_d.tag = OpTagWidth'(free_slot);
    req_d.ppa = active_q.ppa;
    req_d.ppa.ch = scan_q[MemberWidth-1-:ChWidth];
    req_d.ppa.die = scan_q[PlaneWidth+:DieWidth];
    req_d.ppa.plane = scan_q[0+:PlaneWidth];
    req_d.addr = cfg_i.scratch_base + ScratchRebuildOffset +
                 (AddrWidth'(free_slot) << PageOffsetWidth);
    req_d.oob_only = 1'b0;
  end

  assign issue_want = (state_q == RecoIssue) && scan_target && !plan_error_q && (slot_free != '0);
  assign issue_fire = issue_want && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue_fire) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_o = req_q;
  assign rd_req_valid_o = req_valid_q;

  // ---------------------------------------------------------------------------
  // Member completions
  // ---------------------------------------------------------------------------

  logic      [StageWidth-1:0] done_slot;
  logic                       member_bad;
  logic                       member_pad;
  logic                       member_merge;
  oob_kind_e                  member_kind;

  assign done_slot = member_done_i.tag[StageWidth-1:0];
  assign member_kind = member_done_i.oob.kind;

  // Reject a failed member, an unwritten page and a parity page in the wrong place
  assign member_bad = member_done_i.err || (member_kind == OobBlank) ||
                      (slot_parity_q[done_slot] != (member_kind == OobParity));

  // Count a pad unit as zeros, because parity leaves pad units out. Its slot is
  // freed at once and neither its data nor its OOB is merged.
  assign member_pad = !member_done_i.err && (member_kind == OobPad);
  assign member_merge = member_done_valid_i && !member_pad;

  // ---------------------------------------------------------------------------
  // Merge of staged units into the buffer
  // ---------------------------------------------------------------------------

  logic [StageSlots-1:0][StageWidth-1:0] merge_mem_q;
  logic [StageWidth-1:0]                 merge_wr_q;
  logic [StageWidth-1:0]                 merge_rd_q;
  logic [  StageWidth:0]                 merge_count_q;
  logic [StageSlots-1:0][StageWidth-1:0] beat_mem_q;
  logic [StageWidth-1:0]                 beat_wr_q;
  logic [StageWidth-1:0]                 beat_rd_q;
  logic [ BeatWidth-1:0]                 r_beat_q;
  logic                                  ar_fire;
  logic                                  r_fire;
  logic                                  unit_merged;
  logic                                  buffer_empty_q;

  assign axi_req_o.ar.id = ReadId;
  assign axi_req_o.ar.addr = cfg_i.scratch_base + ScratchRebuildOffset +
                             (AddrWidth'(merge_mem_q[merge_rd_q]) << PageOffsetWidth);
  assign axi_req_o.ar.len = 8'(BeatsPerUnit - 1);
  assign axi_req_o.ar.size = BeatSize;
  assign axi_req_o.ar.burst = AxiBurstIncr;
  assign axi_req_o.ar_valid = (merge_count_q != '0);
  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;

  assign axi_req_o.r_ready = 1'b1;
  assign r_fire = axi_rsp_i.r_valid;
  assign unit_merged = r_fire && (r_beat_q == BeatWidth'(BeatsPerUnit - 1));

  // Buffer RAM, 128 beats of 256 bits
  logic                    buf_re;
  logic [   BeatWidth-1:0] buf_raddr;
  logic [ParDataWidth-1:0] buf_rdata;
  logic                    buf_we_q;
  logic [   BeatWidth-1:0] buf_waddr_q;
  logic [ParDataWidth-1:0] buf_wbeat_q;
  logic                    buf_overwrite_q;
  logic [ParDataWidth-1:0] buf_wdata;
  logic                    out_read;
  logic [     BeatWidth:0] out_count_q;

  // A merge reads beat b while it writes beat b-1, so no address meets itself
  assign buf_re = r_fire || out_read;
  assign buf_raddr = r_fire ? r_beat_q : out_count_q[BeatWidth-1:0];
  assign buf_wdata = buf_overwrite_q ? buf_wbeat_q : (buf_rdata ^ buf_wbeat_q);

  mw_ram_1r1w #(
      .Depth(BeatsPerUnit),
      .Width(ParDataWidth)
  ) u_buffer_ram (
      .clk_i  (clk_i),
      .we_i   (buf_we_q),
      .waddr_i(buf_waddr_q),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // The accumulator copy fills the buffer before any member read is issued
  always_ff @(posedge clk_i) begin
    if (snap_beat_valid_i) begin
      buf_waddr_q     <= snap_beat_i;
      buf_wbeat_q     <= snap_data_i;
      buf_overwrite_q <= 1'b1;
    end else if (r_fire) begin
      buf_waddr_q     <= r_beat_q;
      buf_wbeat_q     <= axi_rsp_i.r.data;
      buf_overwrite_q <= buffer_empty_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Write of the rebuilt unit, split at a 4 KiB boundary
  // ---------------------------------------------------------------------------

  logic [BeatWidth-1:0] out_offset;
  logic                 out_split;
  logic [          1:0] aw_count_q;
  logic [          1:0] b_count_q;
  logic [          1:0] bursts;
  logic [  BeatWidth:0] w_count_q;
  logic                 w_burst;
  logic                 wq_room;
  logic                 wq_valid;
  logic                 out_last;
  logic                 w_pop;
  logic                 write_done;

  assign out_offset = active_q.addr[PageOffsetWidth-1:BeatShift];
  assign out_split = (out_offset != '0);
  assign bursts = out_split ? 2'd2 : 2'd1;

  always_comb begin
    axi_req_o.aw.id    = WriteId;
    axi_req_o.aw.size  = BeatSize;
    axi_req_o.aw.burst = AxiBurstIncr;
    if (aw_count_q != '0) begin
      axi_req_o.aw.addr = {
        active_q.addr[AddrWidth-1:PageOffsetWidth] + 1'b1, {PageOffsetWidth{1'b0}}
      };
      axi_req_o.aw.len = 8'(out_offset) - 8'd1;
    end else begin
      axi_req_o.aw.addr = active_q.addr;
      axi_req_o.aw.len  = out_split ? 8'(BeatsPerUnit - 1) - 8'(out_offset) : 8'(BeatsPerUnit - 1);
    end
  end

  assign axi_req_o.aw_valid = (state_q == RecoWrite) && write_grant_i && (aw_count_q != bursts);

  // Read the buffer into a short write-data queue
  assign out_read = (state_q == RecoWrite) && write_grant_i &&
                    (out_count_q != (BeatWidth + 1)'(BeatsPerUnit)) && wq_room;

  // The second burst starts at the first beat past the 4 KiB boundary
  assign w_burst = out_split && (w_count_q >= (BeatWidth + 1)'(BeatsPerUnit) -
                                              (BeatWidth + 1)'(out_offset));
  logic [BeatWidth:0] out_last_first;

  // Beat that closes the first burst when the unit is split
  assign out_last_first = (BeatWidth + 1)'(BeatsPerUnit - 1) - (BeatWidth + 1)'(out_offset);

  // A beat ends a burst at the end of the unit and before the 4 KiB boundary
  assign out_last = (out_count_q == (BeatWidth + 1)'(BeatsPerUnit - 1)) ||
                    (out_split && (out_count_q == out_last_first));

  mw_par_wq #(
      .Depth(WFifoDepth)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (out_read),
      .read_last_i(out_last),
      .read_zero_i(1'b0),
      .rdata_i    (buf_rdata),
      .room_o     (wq_room),
      .w_o        (axi_req_o.w),
      .w_valid_o  (wq_valid),
      .w_pop_i    (w_pop)
  );

  assign axi_req_o.w_valid = wq_valid && (aw_count_q > {1'b0, w_burst});
  assign w_pop = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign axi_req_o.b_ready = 1'b1;
  assign write_done = (b_count_q == bursts) && (w_count_q == (BeatWidth + 1)'(BeatsPerUnit));
  assign write_request_o = (state_q == RecoWrite);


  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------


  always_ff @(posedge clk_i) begin
    if (state_q == RecoLoad) begin
      active_q <= queue_head;
    end
    if (mask_rsp_valid_i && (state_q == RecoMaskWait)) begin
      good_q <= mask_rsp_i & geometry_mask;
    end
    if (snap_done_i && snap_found_i && (state_q == RecoSnap)) begin
      good_q <= snap_members_i & geometry_mask;
    end
    if (state_q == RecoPlan) begin
      parity_member_q <= parity_member;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RecoIdle;
      scan_q         <= '0;
      slot_busy_q    <= '0;
      slot_parity_q  <= '0;
      plan_error_q   <= 1'b0;
      open_q         <= 1'b0;
      row_error_q    <= 1'b0;
      oob_sum_q      <= '0;
      merge_wr_q     <= '0;
      merge_rd_q     <= '0;
      merge_count_q  <= '0;
      beat_wr_q      <= '0;
      beat_rd_q      <= '0;
      r_beat_q       <= '0;
      buffer_empty_q <= 1'b1;
      buf_we_q       <= 1'b0;
      out_count_q    <= '0;
      aw_count_q     <= '0;
      b_count_q      <= '0;
      w_count_q      <= '0;
    end else begin
      buf_we_q <= r_fire || snap_beat_valid_i;

      // Track staging slots
      for (int s = 0; s < StageSlots; s++) begin
        if (issue_fire && (free_slot == StageWidth'(s))) begin
          slot_busy_q[s]   <= 1'b1;
          slot_parity_q[s] <= !open_q && (scan_q == parity_member_q);
        end else if (unit_merged && (beat_mem_q[beat_rd_q] == StageWidth'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end else if (member_done_valid_i && member_pad && (done_slot == StageWidth'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end
      end

      // Queue completed members for the merge
      if (member_done_valid_i && member_bad) begin
        row_error_q <= 1'b1;
      end
      if (member_merge) begin
        merge_mem_q[merge_wr_q] <= done_slot;
        merge_wr_q              <= merge_wr_q + 1'b1;
        oob_sum_q               <= oob_sum_q ^ member_done_i.oob;
      end
      merge_count_q <= merge_count_q + (StageWidth + 1)'(member_merge) - (StageWidth + 1)'(ar_fire);
      if (ar_fire) begin
        merge_rd_q            <= merge_rd_q + 1'b1;
        beat_mem_q[beat_wr_q] <= merge_mem_q[merge_rd_q];
        beat_wr_q             <= beat_wr_q + 1'b1;
      end
      if (r_fire) begin
        r_beat_q <= r_beat_q + 1'b1;
      end
      if (unit_merged) begin
        beat_rd_q      <= beat_rd_q + 1'b1;
        buffer_empty_q <= 1'b0;
      end

      // Stream the buffer out
      if (out_read) begin
        out_count_q <= out_count_q + 1'b1;
      end
      if (w_pop) begin
        w_count_q <= w_count_q + 1'b1;
      end
      if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (axi_rsp_i.b_valid) begin
        b_count_q <= b_count_q + 1'b1;
      end

      unique case (state_q)
        RecoIdle: begin
          if (queue_pop) begin
            plan_error_q   <= 1'b0;
            row_error_q    <= 1'b0;
            oob_sum_q      <= '0;
            buffer_empty_q <= 1'b1;
            state_q        <= RecoLoad;
          end
        end
        RecoLoad: begin
          state_q <= RecoMask;
        end
        RecoMask: begin
          if (mask_req_ready_i) begin
            state_q <= RecoMaskWait;
          end
        end
        RecoMaskWait: begin
          if (mask_rsp_valid_i) begin
            state_q <= RecoSnap;
          end
        end
        RecoSnap: begin
          if (snap_done_i) begin
            open_q <= snap_found_i;
            if (snap_found_i) begin
              oob_sum_q      <= snap_oob_i;
              buffer_empty_q <= 1'b0;
            end
            state_q <= RecoPlan;
          end
        end
        RecoPlan: begin
          // A failed unit outside the good members or a row without a data
          // member besides it cannot be rebuilt. In an open row the accumulator
          // stands in for the parity member, and the failed unit's own sources
          // must have been merged into it.
          if (open_q) begin
            plan_error_q <= !good_q[failed_member];
          end else begin
            plan_error_q <= !good_q[failed_member] || (good_count < (MemberWidth + 1)'(2)) ||
                            (parity_member == failed_member);
          end
          scan_q  <= '0;
          state_q <= RecoIssue;
        end
        RecoIssue: begin
          if (plan_error_q || !scan_target || issue_fire) begin
            scan_q <= scan_q + 1'b1;
            if (plan_error_q || (scan_q == MemberWidth'(MaxMembers - 1))) begin
              state_q <= RecoDrain;
            end
          end
        end
        RecoDrain: begin
          if ((slot_busy_q == '0) && !member_done_valid_i) begin
            if (plan_error_q || row_error_q) begin
              state_q <= RecoDone;
            end else begin
              out_count_q <= '0;
              aw_count_q  <= '0;
              b_count_q   <= '0;
              w_count_q   <= '0;
              state_q     <= RecoWrite;
            end
          end
        end
        RecoWrite: begin
          if (write_done) begin
            state_q <= RecoDone;
          end
        end
        RecoDone: begin
          state_q <= RecoIdle;
        end
        default: state_q <= RecoIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  localparam logic [StreamWidth-1:0] GcStream0 = StreamWidth'(2);
  localparam logic [StreamWidth-1:0] GcStream1 = StreamWidth'(5);

  // Restore the kind from the stream, because the parity OOB carries PARITY there
  logic rebuilt_gc;
  assign rebuilt_gc = (oob_sum_q.aux[StreamWidth-1:0] == GcStream0) ||
                      (oob_sum_q.aux[StreamWidth-1:0] == GcStream1);

  always_comb begin
    done_o          = '0;
    done_o.src      = active_q.src;
    done_o.tag      = active_q.tag;
    done_o.ppa      = active_q.ppa;
    done_o.addr     = active_q.addr;
    done_o.err      = plan_error_q || row_error_q;
    done_o.oob      = oob_sum_q;
    done_o.oob.kind = rebuilt_gc ? OobGc : OobHost;
  end
  assign done_valid_o     = (state_q == RecoDone);

  assign mask_req_valid_o = (state_q == RecoMask);
  assign mask_req_sb_o    = active_q.ppa.block;

  assign snap_req_o       = (state_q == RecoSnap);
  assign snap_block_o     = active_q.ppa.block;
  assign snap_page_o      = active_q.ppa.page;
  assign snap_position_o  = active_q.ppa.unit;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_fail_hs, fail_valid_i, fail_ready_o, fail_i)
  `MW_ASSERT_HANDSHAKE(a_rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_ar_hs, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_aw_hs, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_hs, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `MW_ASSERT(a_member_expected, member_done_valid_i |-> slot_busy_q[done_slot])
  `MW_ASSERT(a_member_src, member_done_valid_i |-> (member_done_i.src == RdSrcPar))
  `MW_ASSERT(a_r_expected, axi_rsp_i.r_valid |-> (slot_busy_q != '0))
  `MW_ASSERT(a_b_expected, axi_rsp_i.b_valid |-> (state_q == RecoWrite))
  `MW_ASSERT(a_write_granted, (axi_req_o.aw_valid || axi_req_o.w_valid) |-> write_grant_i)
  `MW_ASSERT(a_out_aligned, (state_q == RecoWrite) |-> (active_q.addr[BeatShift-1:0] == '0))
  `MW_ASSERT(a_merge_room, !(member_merge && (merge_count_q == (StageWidth + 1)'(StageSlots))))
  `MW_ASSERT(a_snap_expected, (snap_done_i || snap_beat_valid_i) |-> (state_q == RecoSnap))
  `MW_ASSERT(a_snap_alone, snap_beat_valid_i |-> !r_fire && (slot_busy_q == '0))
  `MW_COVER(c_open_rebuilt, (state_q == RecoDone) && open_q && !row_error_q && !plan_error_q)
  `MW_COVER(c_open_error, (state_q == RecoDone) && open_q && (row_error_q || plan_error_q))
  `MW_COVER(c_row_error, (state_q == RecoDone) && row_error_q)
  `MW_COVER(c_pad_member, member_done_valid_i && member_pad && !member_bad)
  `MW_COVER(c_rebuilt, (state_q == RecoDone) && !row_error_q && !plan_error_q)
  `MW_COVER(c_queue_full, queue_count_q == (QueuePtrWidth + 1)'(QueueDepth))
  `MW_ASSERT_KNOWN(a_done_known, done_valid_o)
  `MW_ASSERT_KNOWN(a_rd_req_known, rd_req_valid_o)

endmodule
