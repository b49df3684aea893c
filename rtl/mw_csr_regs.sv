// Control and configuration registers

module mw_csr_regs
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxilAddrWidth-1:0] wr_addr_i,
    input  logic [AxilDataWidth-1:0] wr_data_i,
    input  logic                     wr_apply_i,
    output logic                     wr_known_o,
    output logic                     wr_refused_o,
    output logic                     wr_hold_o,
    output logic                     wr_done_o,
    output logic                     wr_fail_o,

    input  logic [AxilAddrWidth-1:0] rd_addr_i,
    output logic                     rd_known_o,
    output logic [AxilDataWidth-1:0] rd_data_o,

    output cfg_t      cfg_o,
    output doorbell_t doorbell_o,
    output logic      format_start_o,
    output logic      mount_start_o,
    input  logic      format_done_i,
    input  logic      mount_done_i,
    input  logic      mount_error_i,
    input  logic      state_ready_i,
    input  logic      pwr_fail_i,
    input  logic      bbt_ready_i,

    input logic [RingIdxWidth-1:0]             sq_head_i,
    input logic [RingIdxWidth-1:0]             cq_tail_i,
    input logic [JrnlSeqWidth-1:0]             jrnl_head_i,
    input logic [JrnlSeqWidth-1:0]             jrnl_durable_i,
    input logic [             1:0][LbaWidth:0] part_wptr_i,
    input logic [             1:0][ SbWidth:0] free_count_i,
    input logic [             1:0][ SbWidth:0] usable_count_i,
    input logic [      NumIrq-1:0]             irq_event_i,

    output logic irq_o
);

  `include "mw_assert.svh"

  // Register offsets
  localparam logic [AxilAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxilAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [AxilAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [AxilAddrWidth-1:0] RegIrqStatus = 12'h00C;
  localparam logic [AxilAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [AxilAddrWidth-1:0] RegGeometry = 12'h020;
  localparam logic [AxilAddrWidth-1:0] RegBlocks = 12'h024;
  localparam logic [AxilAddrWidth-1:0] RegPages = 12'h028;
  localparam logic [AxilAddrWidth-1:0] RegSqBaseLo = 12'h040;
  localparam logic [AxilAddrWidth-1:0] RegSqBaseHi = 12'h044;
  localparam logic [AxilAddrWidth-1:0] RegCqBaseLo = 12'h048;
  localparam logic [AxilAddrWidth-1:0] RegCqBaseHi = 12'h04C;
  localparam logic [AxilAddrWidth-1:0] RegSqTail = 12'h050;
  localparam logic [AxilAddrWidth-1:0] RegCqHead = 12'h054;
  localparam logic [AxilAddrWidth-1:0] RegSqHead = 12'h058;
  localparam logic [AxilAddrWidth-1:0] RegCqTail = 12'h05C;
  localparam logic [AxilAddrWidth-1:0] RegMapBaseLo = 12'h060;
  localparam logic [AxilAddrWidth-1:0] RegMapBaseHi = 12'h064;
  localparam logic [AxilAddrWidth-1:0] RegBitmapBaseLo = 12'h068;
  localparam logic [AxilAddrWidth-1:0] RegBitmapBaseHi = 12'h06C;
  localparam logic [AxilAddrWidth-1:0] RegScratchLo = 12'h070;
  localparam logic [AxilAddrWidth-1:0] RegScratchHi = 12'h074;
  localparam logic [AxilAddrWidth-1:0] RegMetaSb = 12'h080;
  localparam logic [AxilAddrWidth-1:0] RegGcStart = 12'h084;
  localparam logic [AxilAddrWidth-1:0] RegGcReserve = 12'h088;
  localparam logic [AxilAddrWidth-1:0] RegBucketShift = 12'h08C;
  localparam logic [AxilAddrWidth-1:0] RegPaceLimit = 12'h090;
  localparam logic [AxilAddrWidth-1:0] RegPadTimeout = 12'h094;
  localparam logic [AxilAddrWidth-1:0] RegRetryMax = 12'h098;
  localparam logic [AxilAddrWidth-1:0] RegCkptRate = 12'h09C;
  localparam logic [AxilAddrWidth-1:0] RegWlThreshold = 12'h0A0;
  localparam logic [AxilAddrWidth-1:0] RegMinMembers = 12'h0A4;
  localparam logic [AxilAddrWidth-1:0] RegJrnlHead = 12'h0C0;
  localparam logic [AxilAddrWidth-1:0] RegJrnlDurable = 12'h0C4;

  // Partition blocks at 0x100 and 0x120, registers by offset within
  localparam logic [AxilAddrWidth-1:0] RegPartBase = 12'h100;
  localparam logic [4:0] PartCfg = 5'h00;
  localparam logic [4:0] PartSb = 5'h04;
  localparam logic [4:0] PartMapBase = 5'h08;
  localparam logic [4:0] PartCapacity = 5'h0C;
  localparam logic [4:0] PartWptr = 5'h10;
  localparam logic [4:0] PartFree = 5'h14;
  localparam logic [4:0] PartSpace = 5'h18;
  localparam int unsigned SpaceBelow = 31;

  localparam logic [31:0] IdValue = 32'h4D57_0100;

  // Reset values
  localparam logic [3:0] ResetChannels = 4'd8;
  localparam logic [2:0] ResetDiesPerCh = 3'd4;
  localparam logic [1:0] ResetPlanes = 2'd2;
  localparam logic [11:0] ResetBlocks = 12'd2048;
  localparam logic [11:0] ResetPages = 12'd2048;
  localparam logic [SbWidth-1:0] ResetGcStart = 11'd4;
  localparam logic [SbWidth-1:0] ResetGcReserve = 11'd2;
  localparam logic [4:0] ResetBucketShift = 5'd14;
  localparam logic [15:0] ResetPaceLimit = 16'd4096;
  localparam logic [15:0] ResetPadTimeout = 16'd4096;
  localparam logic [RetryWidth-1:0] ResetRetryMax = 3'd3;
  localparam logic [3:0] ResetCkptRate = 4'd1;
  localparam logic [EraseCountWidth-1:0] ResetWlThreshold = 16'd256;
  localparam logic [MemberWidth:0] ResetMinMembers = 7'd2;
  localparam logic [6:0] ResetOpPct = 7'd7;

  // Field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlFormat = 1;
  localparam int unsigned CtrlMount = 2;
  localparam int unsigned SqAlign = 11;
  localparam int unsigned CqAlign = 10;
  localparam int unsigned RegionAlign = 12;
  localparam int unsigned HiBits = AddrWidth - 32;

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------

  logic                                 enable_q;
  logic                                 format_busy_q;
  logic                                 mount_busy_q;
  logic                                 mount_error_q;
  logic                                 config_error_q;
  logic       [                    1:0] space_error_q;
  logic                                 pwr_fail_q;
  logic       [             NumIrq-1:0] irq_status_q;
  logic       [             NumIrq-1:0] irq_enable_q;

  logic       [                    3:0] channels_q;
  logic       [                    2:0] dies_per_ch_q;
  logic       [                    1:0] planes_q;
  cell_mode_e                           cell_mode_q;
  logic       [           BlockWidth:0] blocks_q;
  logic       [            PageWidth:0] pages_tlc_q;
  logic       [            PageWidth:0] pages_pslc_q;

  logic       [    AddrWidth-1:SqAlign] sq_base_q;
  logic       [    AddrWidth-1:CqAlign] cq_base_q;
  logic       [AddrWidth-1:RegionAlign] map_base_q;
  logic       [AddrWidth-1:RegionAlign] bitmap_base_q;
  logic       [AddrWidth-1:RegionAlign] scratch_base_q;
  logic       [       RingIdxWidth-1:0] sq_tail_q;
  logic       [       RingIdxWidth-1:0] cq_head_q;

  logic       [            SbWidth-1:0] meta_first_q;
  logic       [            SbWidth-1:0] meta_last_q;
  logic       [            SbWidth-1:0] gc_start_q;
  logic       [            SbWidth-1:0] gc_reserve_q;
  logic       [                    4:0] bucket_shift_q;
  logic       [                   15:0] pace_limit_q;
  logic       [                   15:0] pad_timeout_q;
  logic       [         RetryWidth-1:0] retry_max_q;
  logic       [                    3:0] ckpt_rate_q;
  logic       [    EraseCountWidth-1:0] wl_threshold_q;
  logic       [          MemberWidth:0] min_members_q;

  part_cfg_t  [                    1:0] part_q;

  // ---------------------------------------------------------------------------
  // Configuration out
  // ---------------------------------------------------------------------------

  cfg_t                                 cfg;

  always_comb begin
    cfg               = '0;
    cfg.enable        = enable_q;
    cfg.channels      = channels_q;
    cfg.dies_per_ch   = dies_per_ch_q;
    cfg.planes        = planes_q;
    cfg.blocks        = blocks_q;
    cfg.pages_tlc     = pages_tlc_q;
    cfg.pages_pslc    = pages_pslc_q;
    cfg.cell_mode     = cell_mode_q;
    cfg.pages         = (cell_mode_q == CellPslc) ? pages_pslc_q : pages_tlc_q;
    cfg.sq_base       = {sq_base_q, SqAlign'(0)};
    cfg.cq_base       = {cq_base_q, CqAlign'(0)};
    cfg.map_base      = {map_base_q, RegionAlign'(0)};
    cfg.bitmap_base   = {bitmap_base_q, RegionAlign'(0)};
    cfg.scratch_base  = {scratch_base_q, RegionAlign'(0)};
    cfg.part          = part_q;
    cfg.meta_sb_first = meta_first_q;
    cfg.meta_sb_last  = meta_last_q;
    cfg.gc_start      = gc_start_q;
    cfg.gc_reserve    = gc_reserve_q;
    cfg.bucket_shift  = bucket_shift_q;
    cfg.pace_limit    = pace_limit_q;
    cfg.pad_timeout   = pad_timeout_q;
    cfg.retry_max     = retry_max_q;
    cfg.ckpt_rate     = ckpt_rate_q;
    cfg.wl_threshold  = wl_threshold_q;
    cfg.min_members   = min_members_q;
  end

  assign cfg_o = cfg;

  // ---------------------------------------------------------------------------
  // Capacity and configuration check
  // ---------------------------------------------------------------------------

  logic                   cap_start;
  logic                   cap_busy;
  logic                   cap_done;
  logic                   cap_ok;
  logic [1:0][LbaWidth:0] cap_value;
  logic [1:0]             cap_bound_fail;
  logic                   cap_meta_fail;
  logic                   enable_ok;
  logic [1:0]             space_below;
  logic                   space_below_rise;

  mw_csr_cap u_cap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (cap_start),
      .cfg_i       (cfg),
      .busy_o      (cap_busy),
      .done_o      (cap_done),
      .ok_o        (cap_ok),
      .capacity_o  (cap_value),
      .meta_fail_o (cap_meta_fail),
      .monitor_i   (enable_q && state_ready_i),
      .usable_i    (usable_count_i),
      .bound_fail_o(cap_bound_fail),
      .below_o     (space_below),
      .below_rise_o(space_below_rise)
  );

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------

  logic [AxilAddrWidth-1:0] waddr;
  logic [             31:0] wdata;
  logic                     wr_known;
  logic                     wr_protected;
  logic                     wr_readonly;
  logic                     wr_doorbell;
  logic                     wr_is_part;
  logic                     wr_part;
  logic [              4:0] wr_part_reg;
  logic                     wr_ctrl_bad;

  assign waddr = wr_addr_i;
  assign wdata = wr_data_i;
  assign wr_is_part  = (waddr[AxilAddrWidth-1:6] == RegPartBase[AxilAddrWidth-1:6])
                       && (waddr[4:0] <= PartSpace);
  assign wr_part = waddr[5];
  assign wr_part_reg = waddr[4:0];

  always_comb begin
    wr_known     = 1'b1;
    wr_protected = 1'b0;
    wr_readonly  = 1'b0;
    wr_doorbell  = 1'b0;
    if (wr_is_part) begin
      wr_readonly  = (wr_part_reg >= PartCapacity);
      wr_protected = !wr_readonly;
    end else begin
      unique case (waddr)
        RegCtrl, RegIrqStatus, RegIrqEnable: ;
        RegId, RegStatus, RegSqHead, RegCqTail, RegJrnlHead, RegJrnlDurable: wr_readonly = 1'b1;
        RegSqTail, RegCqHead: wr_doorbell = 1'b1;
        RegGeometry, RegBlocks, RegPages, RegSqBaseLo, RegSqBaseHi, RegCqBaseLo,
        RegCqBaseHi, RegMapBaseLo, RegMapBaseHi, RegBitmapBaseLo, RegBitmapBaseHi,
        RegScratchLo, RegScratchHi, RegMetaSb, RegGcStart, RegGcReserve,
        RegBucketShift, RegPaceLimit, RegPadTimeout, RegRetryMax, RegCkptRate,
        RegWlThreshold, RegMinMembers:
        wr_protected = 1'b1;
        default: wr_known = 1'b0;
      endcase
    end
  end

  // CTRL requests that are refused whole. A format is accepted only with the
  // write that enables the block, because the units must be quiet when it starts.
  logic ctrl_format;
  logic ctrl_mount;
  logic ctrl_enable;
  logic ctrl_enabling;

  assign ctrl_enable = wdata[CtrlEnable];
  assign ctrl_format = wdata[CtrlFormat];
  assign ctrl_mount = wdata[CtrlMount];
  assign ctrl_enabling = ctrl_enable && !enable_q;
  assign wr_ctrl_bad   = (waddr == RegCtrl)
                         && ((ctrl_format || ctrl_mount)
                             && (!ctrl_enable || (ctrl_format && ctrl_mount)
                                 || (ctrl_format && enable_q)
                                 || format_busy_q || mount_busy_q));

  assign wr_known_o = wr_known;
  assign wr_refused_o = wr_readonly
                        || (wr_protected && enable_q) || (wr_doorbell && !enable_q)
                        || wr_ctrl_bad;

  // An enable holds the response until the capacity check has finished
  logic wr_apply;
  logic start_enable;

  assign wr_apply     = wr_apply_i;
  assign start_enable = wr_apply && (waddr == RegCtrl) && ctrl_enabling;
  assign cap_start    = start_enable;
  assign wr_hold_o    = start_enable;
  assign wr_done_o    = cap_done;
  assign wr_fail_o    = cap_done && !enable_ok;

  logic pend_format_q;
  logic pend_mount_q;

  // A format also needs a metadata range that holds a checkpoint round
  assign enable_ok = cap_ok && !(pend_format_q && cap_meta_fail);

  // ---------------------------------------------------------------------------
  // Register updates
  // ---------------------------------------------------------------------------

  logic irq_w1c;
  logic pwr_fail_rise;
  logic [NumIrq-1:0] irq_set;

  assign irq_w1c       = wr_apply && (waddr == RegIrqStatus);
  assign pwr_fail_rise = pwr_fail_i && !pwr_fail_q;

  always_comb begin
    irq_set = irq_event_i;
    irq_set[IrqPowerFail] = irq_event_i[IrqPowerFail] || pwr_fail_rise;
    irq_set[IrqSpaceLow] = irq_event_i[IrqSpaceLow] || space_below_rise;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      format_busy_q  <= 1'b0;
      mount_busy_q   <= 1'b0;
      mount_error_q  <= 1'b0;
      config_error_q <= 1'b0;
      space_error_q  <= '0;
      pwr_fail_q     <= 1'b0;
      pend_format_q  <= 1'b0;
      pend_mount_q   <= 1'b0;
      format_start_o <= 1'b0;
      mount_start_o  <= 1'b0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      doorbell_o     <= '0;
      channels_q     <= ResetChannels;
      dies_per_ch_q  <= ResetDiesPerCh;
      planes_q       <= ResetPlanes;
      cell_mode_q    <= CellTlc;
      blocks_q       <= ResetBlocks;
      pages_tlc_q    <= ResetPages;
      pages_pslc_q   <= ResetPages;
      sq_base_q      <= '0;
      cq_base_q      <= '0;
      map_base_q     <= '0;
      bitmap_base_q  <= '0;
      scratch_base_q <= '0;
      sq_tail_q      <= '0;
      cq_head_q      <= '0;
      meta_first_q   <= '0;
      meta_last_q    <= '0;
      gc_start_q     <= ResetGcStart;
      gc_reserve_q   <= ResetGcReserve;
      bucket_shift_q <= ResetBucketShift;
      pace_limit_q   <= ResetPaceLimit;
      pad_timeout_q  <= ResetPadTimeout;
      retry_max_q    <= ResetRetryMax;
      ckpt_rate_q    <= ResetCkptRate;
      wl_threshold_q <= ResetWlThreshold;
      min_members_q  <= ResetMinMembers;
      for (int p = 0; p < 2; p++) begin
        part_q[p]        <= '0;
        part_q[p].op_pct <= ResetOpPct;
      end
    end else begin
      pwr_fail_q             <= pwr_fail_i;
      format_start_o         <= 1'b0;
      mount_start_o          <= 1'b0;
      doorbell_o.sq_tail_set <= 1'b0;
      doorbell_o.cq_head_set <= 1'b0;

      // Interrupt causes, a new event wins over a clear
      irq_status_q           <= (irq_status_q & ~(irq_w1c ? wdata[NumIrq-1:0] : '0)) | irq_set;

      // Format and mount progress
      if (format_done_i) begin
        format_busy_q <= 1'b0;
      end
      if (mount_done_i) begin
        mount_busy_q  <= 1'b0;
        mount_error_q <= mount_error_i;
      end

      // Enable finishes after the capacity computation
      if (cap_done) begin
        for (int p = 0; p < 2; p++) begin
          part_q[p].capacity <= cap_value[p];
        end
        config_error_q <= !enable_ok;
        space_error_q  <= cap_bound_fail;
        pend_format_q  <= 1'b0;
        pend_mount_q   <= 1'b0;
        if (enable_ok) begin
          enable_q       <= 1'b1;
          sq_tail_q      <= '0;
          cq_head_q      <= '0;
          format_start_o <= pend_format_q;
          mount_start_o  <= pend_mount_q;
          format_busy_q  <= pend_format_q;
          mount_busy_q   <= pend_mount_q;
          if (pend_mount_q) begin
            mount_error_q <= 1'b0;
          end
        end
      end

      if (wr_apply) begin
        unique case (waddr)
          RegCtrl: begin
            if (!ctrl_enable) begin
              enable_q      <= 1'b0;
              format_busy_q <= 1'b0;
              mount_busy_q  <= 1'b0;
            end else if (ctrl_enabling) begin
              pend_format_q <= ctrl_format;
              pend_mount_q  <= ctrl_mount;
            end else if (ctrl_mount) begin
              mount_start_o <= 1'b1;
              mount_busy_q  <= 1'b1;
              mount_error_q <= 1'b0;
            end
          end
          RegIrqEnable:    irq_enable_q <= wdata[NumIrq-1:0];
          RegGeometry: begin
            channels_q    <= wdata[3:0];
            dies_per_ch_q <= wdata[6:4];
            planes_q      <= wdata[9:8];
            cell_mode_q   <= cell_mode_e'(wdata[12]);
          end
          RegBlocks:       blocks_q <= wdata[BlockWidth:0];
          RegPages: begin
            pages_tlc_q  <= wdata[PageWidth:0];
            pages_pslc_q <= wdata[16+:PageWidth+1];
          end
          RegSqBaseLo:     sq_base_q[31:SqAlign] <= wdata[31:SqAlign];
          RegSqBaseHi:     sq_base_q[AddrWidth-1:32] <= wdata[HiBits-1:0];
          RegCqBaseLo:     cq_base_q[31:CqAlign] <= wdata[31:CqAlign];
          RegCqBaseHi:     cq_base_q[AddrWidth-1:32] <= wdata[HiBits-1:0];
          RegMapBaseLo:    map_base_q[31:RegionAlign] <= wdata[31:RegionAlign];
          RegMapBaseHi:    map_base_q[AddrWidth-1:32] <= wdata[HiBits-1:0];
          RegBitmapBaseLo: bitmap_base_q[31:RegionAlign] <= wdata[31:RegionAlign];
          RegBitmapBaseHi: bitmap_base_q[AddrWidth-1:32] <= wdata[HiBits-1:0];
          RegScratchLo:    scratch_base_q[31:RegionAlign] <= wdata[31:RegionAlign];
          RegScratchHi:    scratch_base_q[AddrWidth-1:32] <= wdata[HiBits-1:0];
          RegSqTail: begin
            sq_tail_q              <= wdata[RingIdxWidth-1:0];
            doorbell_o.sq_tail     <= wdata[RingIdxWidth-1:0];
            doorbell_o.sq_tail_set <= 1'b1;
          end
          RegCqHead: begin
            cq_head_q              <= wdata[RingIdxWidth-1:0];
            doorbell_o.cq_head     <= wdata[RingIdxWidth-1:0];
            doorbell_o.cq_head_set <= 1'b1;
          end
          RegMetaSb: begin
            meta_first_q <= wdata[SbWidth-1:0];
            meta_last_q  <= wdata[16+:SbWidth];
          end
          RegGcStart:      gc_start_q <= wdata[SbWidth-1:0];
          RegGcReserve:    gc_reserve_q <= wdata[SbWidth-1:0];
          RegBucketShift:  bucket_shift_q <= wdata[4:0];
          RegPaceLimit:    pace_limit_q <= wdata[15:0];
          RegPadTimeout:   pad_timeout_q <= wdata[15:0];
          RegRetryMax:     retry_max_q <= wdata[RetryWidth-1:0];
          RegCkptRate:     ckpt_rate_q <= wdata[3:0];
          RegWlThreshold:  wl_threshold_q <= wdata[EraseCountWidth-1:0];
          RegMinMembers:   min_members_q <= wdata[MemberWidth:0];
          default:         ;
        endcase

        if (wr_is_part) begin
          unique case (wr_part_reg)
            PartCfg: begin
              part_q[wr_part].enable <= wdata[0];
              part_q[wr_part].mode   <= part_mode_e'(wdata[1]);
              part_q[wr_part].policy <= gc_policy_e'(wdata[2]);
              part_q[wr_part].op_pct <= wdata[14:8];
            end
            PartSb: begin
              part_q[wr_part].sb_first <= wdata[SbWidth-1:0];
              part_q[wr_part].sb_last  <= wdata[16+:SbWidth];
            end
            PartMapBase: part_q[wr_part].map_base <= wdata[MapIdxWidth-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic [AxilAddrWidth-1:0] raddr;
  logic [             31:0] rdata;
  logic                     rknown;
  logic                     rd_is_part;
  logic                     rd_part;

  assign raddr = rd_addr_i;
  assign rd_is_part = (raddr[AxilAddrWidth-1:6] == RegPartBase[AxilAddrWidth-1:6])
                      && (raddr[4:0] <= PartSpace);
  assign rd_part = raddr[5];

  always_comb begin
    rdata  = '0;
    rknown = 1'b1;
    if (rd_is_part) begin
      unique case (raddr[4:0])
        PartCfg: begin
          rdata[0]    = part_q[rd_part].enable;
          rdata[1]    = part_q[rd_part].mode;
          rdata[2]    = part_q[rd_part].policy;
          rdata[14:8] = part_q[rd_part].op_pct;
        end
        PartSb: begin
          rdata[SbWidth-1:0] = part_q[rd_part].sb_first;
          rdata[16+:SbWidth] = part_q[rd_part].sb_last;
        end
        PartMapBase:  rdata[MapIdxWidth-1:0] = part_q[rd_part].map_base;
        PartCapacity: rdata[LbaWidth:0] = part_q[rd_part].capacity;
        PartWptr:     rdata[LbaWidth:0] = part_wptr_i[rd_part];
        PartFree:     rdata[SbWidth:0] = free_count_i[rd_part];
        PartSpace: begin
          rdata[SbWidth:0]  = usable_count_i[rd_part];
          rdata[SpaceBelow] = space_below[rd_part];
        end
        default:      rknown = 1'b0;
      endcase
    end else begin
      unique case (raddr)
        RegId: rdata = IdValue;
        RegCtrl: rdata[CtrlEnable] = enable_q;
        // Mask READY while FORMAT_BUSY is set. The journal raises its ready a cycle
        // before the format done pulse clears FORMAT_BUSY, and a read must not see both.
        RegStatus:
        rdata[9:0] = {
          space_error_q,
          bbt_ready_i,
          config_error_q,
          pwr_fail_i,
          mount_error_q,
          mount_busy_q,
          format_busy_q,
          state_ready_i && !format_busy_q,
          enable_q
        };
        RegIrqStatus: rdata[NumIrq-1:0] = irq_status_q;
        RegIrqEnable: rdata[NumIrq-1:0] = irq_enable_q;
        RegGeometry: begin
          rdata[3:0] = channels_q;
          rdata[6:4] = dies_per_ch_q;
          rdata[9:8] = planes_q;
          rdata[12]  = cell_mode_q;
        end
        RegBlocks: rdata[BlockWidth:0] = blocks_q;
        RegPages: begin
          rdata[PageWidth:0]     = pages_tlc_q;
          rdata[16+:PageWidth+1] = pages_pslc_q;
        end
        RegSqBaseLo: rdata[31:SqAlign] = sq_base_q[31:SqAlign];
        RegSqBaseHi: rdata[HiBits-1:0] = sq_base_q[AddrWidth-1:32];
        RegCqBaseLo: rdata[31:CqAlign] = cq_base_q[31:CqAlign];
        RegCqBaseHi: rdata[HiBits-1:0] = cq_base_q[AddrWidth-1:32];
        RegSqTail: rdata[RingIdxWidth-1:0] = sq_tail_q;
        RegCqHead: rdata[RingIdxWidth-1:0] = cq_head_q;
        RegSqHead: rdata[RingIdxWidth-1:0] = sq_head_i;
        RegCqTail: rdata[RingIdxWidth-1:0] = cq_tail_i;
        RegMapBaseLo: rdata[31:RegionAlign] = map_base_q[31:RegionAlign];
        RegMapBaseHi: rdata[HiBits-1:0] = map_base_q[AddrWidth-1:32];
        RegBitmapBaseLo: rdata[31:RegionAlign] = bitmap_base_q[31:RegionAlign];
        RegBitmapBaseHi: rdata[HiBits-1:0] = bitmap_base_q[AddrWidth-1:32];
        RegScratchLo: rdata[31:RegionAlign] = scratch_base_q[31:RegionAlign];
        RegScratchHi: rdata[HiBits-1:0] = scratch_base_q[AddrWidth-1:32];
        RegMetaSb: begin
          rdata[SbWidth-1:0] = meta_first_q;
          rdata[16+:SbWidth] = meta_last_q;
        end
        RegGcStart: rdata[SbWidth-1:0] = gc_start_q;
        RegGcReserve: rdata[SbWidth-1:0] = gc_reserve_q;
        RegBucketShift: rdata[4:0] = bucket_shift_q;
        RegPaceLimit: rdata[15:0] = pace_limit_q;
        RegPadTimeout: rdata[15:0] = pad_timeout_q;
        RegRetryMax: rdata[RetryWidth-1:0] = retry_max_q;
        RegCkptRate: rdata[3:0] = ckpt_rate_q;
        RegWlThreshold: rdata[EraseCountWidth-1:0] = wl_threshold_q;
        RegMinMembers: rdata[MemberWidth:0] = min_members_q;
        RegJrnlHead: rdata = jrnl_head_i;
        RegJrnlDurable: rdata = jrnl_durable_i;
        default: rknown = 1'b0;
      endcase
    end
  end

  assign rd_data_o  = rdata;
  assign rd_known_o = rknown;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_cap_one_start, cap_start |-> !cap_busy)

  // A format starts only with the enable that precedes it
  `MW_ASSERT_PAST(a_format_on_enable, format_start_o |-> (enable_q && !$past(enable_q)))

  // Configuration only changes while disabled
  `MW_ASSERT_PAST(a_cfg_stable, (enable_q && $past(enable_q)) |-> $stable(cfg))

  `MW_ASSERT_KNOWN(a_known_irq, irq_o)
  `MW_ASSERT_KNOWN(a_known_starts, {format_start_o, mount_start_o, doorbell_o.sq_tail_set,
                                    doorbell_o.cq_head_set})

  `MW_COVER(c_enable_fail, cap_done && !cap_ok)

endmodule
