// Format sequencer

module mw_jrnl_fmt
  import mw_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  cfg_t cfg_i,
    input  logic start_i,
    output logic busy_o,
    output logic done_o,

    // Zero bursts to the write engine
    output logic                    zero_valid_o,
    output logic [   AddrWidth-1:0] zero_addr_o,
    output logic [             8:0] zero_beats_o,
    output logic [AxiStrbWidth-1:0] zero_first_strb_o,
    output logic [AxiStrbWidth-1:0] zero_last_strb_o,
    input  logic                    zero_ready_i,
    input  logic                    zero_idle_i,

    // Member masks
    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    // Erases
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i,

    // Superblock states
    output sb_set_t set_o,
    output logic    set_valid_o,
    input  logic    set_ready_i,

    // Bad-block table
    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned Window = 4;
  localparam int unsigned WindowWidth = 2;
  localparam int unsigned DieCount = MaxChannels * MaxDiesPerCh;
  localparam int unsigned BeatBytes = AxiStrbWidth;
  localparam int unsigned MaxBurst = 256;
  localparam logic [AxiStrbWidth-1:0] StrbAll = '1;

  typedef enum logic [2:0] {
    ZeroMap0,
    ZeroMap1,
    ZeroBitmap0,
    ZeroBitmap1,
    ZeroDone
  } zero_phase_e;

  typedef enum logic [1:0] {
    RangePart0,
    RangePart1,
    RangeMeta,
    RangeDone
  } erase_range_e;

  typedef enum logic [1:0] {
    EraseNext,
    EraseMask,
    EraseWait,
    EraseIssue
  } erase_step_e;

  logic active_q;

  // ---------------------------------------------------------------------------
  // Zero regions: map of each partition, then the bitmap of each superblock
  // ---------------------------------------------------------------------------

  zero_phase_e zero_phase_q;
  logic region_valid_q;
  logic [AddrWidth-1:0] region_end_q;
  logic [AddrWidth-1:0] cursor_q;
  logic [SbWidth:0] zero_sb_q;
  logic zero_walk_done;
  logic [AddrWidth-1:0] beat_addr;
  logic [AddrWidth-1:0] bytes_left;
  logic [AddrWidth-1:0] beats_to_end;
  logic [8:0] beats_to_page;
  logic [8:0] burst_beats;
  logic burst_has_end;
  logic zero_fire;

  function automatic logic [AddrWidth-1:0] map_start(input logic [MapIdxWidth-1:0] map_base,
                                                     input logic [AddrWidth-1:0] base);
    return base + (AddrWidth'(map_base) << 2);
  endfunction

  assign beat_addr = {cursor_q[AddrWidth-1:4], 4'b0000};
  assign bytes_left = region_end_q - beat_addr;
  assign beats_to_end = (bytes_left + AddrWidth'(BeatBytes - 1)) >> 4;
  assign beats_to_page = 9'(MaxBurst) - {1'b0, beat_addr[11:4]};
  assign burst_beats = (beats_to_end < AddrWidth'(beats_to_page)) ? 9'(beats_to_end) : beats_to_page;
  assign burst_has_end = (AddrWidth'(burst_beats) == beats_to_end);

  assign zero_valid_o = active_q && region_valid_q;
  assign zero_addr_o = beat_addr;
  assign zero_beats_o = burst_beats;
  assign zero_first_strb_o = StrbAll << cursor_q[3:0];
  assign zero_last_strb_o = (burst_has_end && (region_end_q[3:0] != '0)) ?
                            (StrbAll >> (5'd16 - {1'b0, region_end_q[3:0]})) : StrbAll;
  assign zero_fire = zero_valid_o && zero_ready_i;
  assign zero_walk_done = (zero_phase_q == ZeroDone);

  // Load the next region or walk the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_phase_q   <= ZeroDone;
      region_valid_q <= 1'b0;
      region_end_q   <= '0;
      cursor_q       <= '0;
      zero_sb_q      <= '0;
    end else if (start_i && !active_q) begin
      zero_phase_q   <= ZeroMap0;
      region_valid_q <= 1'b0;
      zero_sb_q      <= {1'b0, cfg_i.part[0].sb_first};
    end else if (active_q && region_valid_q) begin
      if (zero_fire) begin
        cursor_q <= beat_addr + (AddrWidth'(burst_beats) << 4);
        if (burst_has_end) begin
          region_valid_q <= 1'b0;
        end
      end
    end else if (active_q) begin
      case (zero_phase_q)
        ZeroMap0, ZeroMap1: begin
          logic part;
          part = (zero_phase_q == ZeroMap1);
          cursor_q <= map_start(cfg_i.part[part].map_base, cfg_i.map_base);
          region_end_q <= map_start(
              cfg_i.part[part].map_base, cfg_i.map_base
          ) + (AddrWidth'(cfg_i.part[part].capacity) << 2);
          region_valid_q <= cfg_i.part[part].enable && (cfg_i.part[part].capacity != '0);
          zero_phase_q <= part ? ZeroBitmap0 : ZeroMap1;
        end
        ZeroBitmap0, ZeroBitmap1: begin
          logic part;
          part = (zero_phase_q == ZeroBitmap1);
          if (!cfg_i.part[part].enable || (zero_sb_q > {1'b0, cfg_i.part[part].sb_last}) ||
              (cfg_i.pages == '0)) begin
            zero_phase_q <= part ? ZeroDone : ZeroBitmap1;
            zero_sb_q    <= {1'b0, cfg_i.part[1].sb_first};
          end else begin
            cursor_q <= cfg_i.bitmap_base + (AddrWidth'(zero_sb_q[SbWidth-1:0]) << 16);
            region_end_q   <= cfg_i.bitmap_base + (AddrWidth'(zero_sb_q[SbWidth-1:0]) << 16) +
                              (AddrWidth'(cfg_i.pages) << 5);
            region_valid_q <= 1'b1;
            zero_sb_q <= zero_sb_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Erase walk: one mask lookup per superblock, one erase per die with members
  // ---------------------------------------------------------------------------

  erase_range_e range_q;
  erase_step_e step_q;
  logic [SbWidth:0] erase_sb_q;
  logic [MaxMembers-1:0] mask_q;
  logic [DieIdWidth:0] die_index_q;
  logic [WindowWidth-1:0] slot_q;

  logic [Window-1:0] win_valid_q;
  logic [Window-1:0] win_issued_q;
  logic [Window-1:0] win_fail_q;
  logic [Window-1:0] win_data_q;
  logic [Window-1:0] win_part_q;
  logic [Window-1:0] win_few_q;
  logic [SbWidth-1:0] win_sb_q[Window];
  logic [MaxMembers-1:0] win_bad_q[Window];
  logic [5:0] win_out_q[Window];

  logic [SbWidth-1:0] range_last;
  logic range_enable;
  logic free_any;
  logic [WindowWidth-1:0] free_slot;
  logic [MaxPlanes-1:0] die_planes;
  logic erase_fire;
  logic erase_walk_done;
  logic [MemberWidth:0] good_members;

  always_comb begin
    range_last   = cfg_i.meta_sb_last;
    range_enable = 1'b1;
    if (range_q == RangePart0 || range_q == RangePart1) begin
      range_last   = cfg_i.part[range_q==RangePart1].sb_last;
      range_enable = cfg_i.part[range_q==RangePart1].enable;
    end
  end

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int w = Window - 1; w >= 0; w--) begin
      if (!win_valid_q[w]) begin
        free_any  = 1'b1;
        free_slot = WindowWidth'(w);
      end
    end
  end

  assign die_planes = mask_q[{die_index_q[DieIdWidth-1:0], 1'b0}+:MaxPlanes];
  assign erase_valid_o = active_q && (step_q == EraseIssue) && (die_planes != '0);
  assign erase_fire = erase_valid_o && erase_ready_i;
  assign erase_walk_done = (range_q == RangeDone);
  assign mask_req_valid_o = active_q && (step_q == EraseMask);
  assign mask_req_sb_o = erase_sb_q[SbWidth-1:0];

  always_comb begin
    erase_o            = '0;
    erase_o.tag        = {1'b0, slot_q, die_index_q[DieIdWidth-1:0]};
    erase_o.ch         = die_index_q[DieIdWidth-1:DieWidth];
    erase_o.die        = die_index_q[DieWidth-1:0];
    erase_o.plane_mask = die_planes;
    erase_o.block      = erase_sb_q[SbWidth-1:0];
  end

  always_comb begin
    good_members = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      good_members = good_members + (MemberWidth + 1)'(mask_rsp_i[m]);
    end
  end

  // Walk the superblock ranges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q     <= RangeDone;
      step_q      <= EraseNext;
      erase_sb_q  <= '0;
      die_index_q <= '0;
      slot_q      <= '0;
      mask_q      <= '0;
    end else if (start_i && !active_q) begin
      range_q    <= RangePart0;
      step_q     <= EraseNext;
      erase_sb_q <= {1'b0, cfg_i.part[0].sb_first};
    end else if (active_q && !erase_walk_done) begin
      case (step_q)
        EraseNext: begin
          if (!range_enable || (erase_sb_q > {1'b0, range_last})) begin
            range_q <= erase_range_e'(range_q + 1'b1);
            if (range_q == RangePart0) begin
              erase_sb_q <= {1'b0, cfg_i.part[1].sb_first};
            end else begin
              erase_sb_q <= {1'b0, cfg_i.meta_sb_first};
            end
          end else if (free_any) begin
            slot_q <= free_slot;
            step_q <= EraseMask;
          end
        end
        EraseMask: begin
          if (mask_req_ready_i) begin
            step_q <= EraseWait;
          end
        end
        EraseWait: begin
          if (mask_rsp_valid_i) begin
            mask_q      <= mask_rsp_i;
            die_index_q <= '0;
            step_q      <= EraseIssue;
          end
        end
        default: begin
          if (erase_fire || (die_planes == '0)) begin
            die_index_q <= die_index_q + 1'b1;
            if (die_index_q == (DieIdWidth + 1)'(DieCount - 1)) begin
              step_q     <= EraseNext;
              erase_sb_q <= erase_sb_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Window of superblocks with erases in flight
  // ---------------------------------------------------------------------------

  logic [WindowWidth-1:0] done_slot;
  logic set_pick_any;
  logic [WindowWidth-1:0] set_pick;
  logic set_valid_q;
  logic [WindowWidth-1:0] set_slot_q;
  logic set_fire;
  logic [Window-1:0] win_complete;
  logic drain_q;
  logic [WindowWidth-1:0] drain_slot_q;
  logic [MaxMembers-1:0] drain_mask;
  logic [MemberWidth-1:0] drain_member;
  logic drain_last;
  logic bbt_fire;

  assign done_slot = erase_done_i.tag[DieIdWidth+:WindowWidth];
  assign set_fire  = set_valid_q && set_ready_i;

  for (genvar w = 0; w < Window; w++) begin : g_complete
    assign win_complete[w] = win_valid_q[w] && win_issued_q[w] && (win_out_q[w] == '0) &&
                             !(set_valid_q && (set_slot_q == WindowWidth'(w))) &&
                             !(drain_q && (drain_slot_q == WindowWidth'(w)));
  end

  // Pick the lowest failed member of the metadata entry being drained
  assign drain_mask = win_bad_q[drain_slot_q];

  always_comb begin
    drain_member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (drain_mask[m]) begin
        drain_member = MemberWidth'(m);
      end
    end
  end

  assign drain_last = ((drain_mask & (drain_mask - 1'b1)) == '0);
  assign bbt_wr_valid_o = drain_q;
  assign bbt_fire = bbt_wr_valid_o && bbt_ready_i;

  always_comb begin
    bbt_wr_o        = '0;
    bbt_wr_o.block  = BlockWidth'(win_sb_q[drain_slot_q]);
    bbt_wr_o.member = drain_member;
    bbt_wr_o.bad    = 1'b1;
  end

  always_comb begin
    set_pick_any = 1'b0;
    set_pick = '0;
    for (int w = Window - 1; w >= 0; w--) begin
      if (win_complete[w]) begin
        set_pick_any = 1'b1;
        set_pick = WindowWidth'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q  <= '0;
      win_issued_q <= '0;
      win_fail_q   <= '0;
      win_data_q   <= '0;
      win_part_q   <= '0;
      win_few_q    <= '0;
      set_valid_q  <= 1'b0;
      set_slot_q   <= '0;
      drain_q      <= 1'b0;
      drain_slot_q <= '0;
      for (int w = 0; w < Window; w++) begin
        win_sb_q[w]  <= '0;
        win_out_q[w] <= '0;
        win_bad_q[w] <= '0;
      end
    end else begin
      // Open an entry with the mask response
      if (active_q && (step_q == EraseWait) && mask_rsp_valid_i) begin
        win_valid_q[slot_q]  <= 1'b1;
        win_issued_q[slot_q] <= 1'b0;
        win_fail_q[slot_q]   <= 1'b0;
        win_data_q[slot_q]   <= (range_q != RangeMeta);
        win_part_q[slot_q]   <= (range_q == RangePart1);
        win_few_q[slot_q]    <= (good_members < cfg_i.min_members);
        win_sb_q[slot_q]     <= erase_sb_q[SbWidth-1:0];
        win_bad_q[slot_q]    <= '0;
      end
      if (active_q && (step_q == EraseIssue) && (erase_fire || (die_planes == '0)) &&
          (die_index_q == (DieIdWidth + 1)'(DieCount - 1))) begin
        win_issued_q[slot_q] <= 1'b1;
      end

      // Count erases in flight per entry
      for (int w = 0; w < Window; w++) begin
        win_out_q[w] <= win_out_q[w] +
                        6'(erase_fire && (slot_q == WindowWidth'(w))) -
                        6'(erase_done_valid_i && (done_slot == WindowWidth'(w)));
      end
      if (erase_done_valid_i && (erase_done_i.status != DieOk)) begin
        win_fail_q[done_slot] <= 1'b1;
      end

      // Collect failed planes of metadata superblocks
      if (erase_done_valid_i && (erase_done_i.status != DieOk) && !win_data_q[done_slot]) begin
        win_bad_q[done_slot][{
          erase_done_i.tag[DieIdWidth-1:0], 1'b0
        }+:MaxPlanes] <= win_bad_q[done_slot][{erase_done_i.tag[DieIdWidth-1:0], 1'b0}+:MaxPlanes] |
            erase_done_i.fail_mask;
      end

      // Write each failed member to the bad-block table, then release the entry
      if (bbt_fire) begin
        win_bad_q[drain_slot_q][drain_member] <= 1'b0;
        if (drain_last) begin
          drain_q <= 1'b0;
          win_valid_q[drain_slot_q] <= 1'b0;
        end
      end

      // Set each data superblock once its erases are back
      if (set_fire) begin
        set_valid_q <= 1'b0;
        win_valid_q[set_slot_q] <= 1'b0;
      end else if (!set_valid_q && set_pick_any) begin
        if (win_data_q[set_pick]) begin
          set_valid_q <= 1'b1;
          set_slot_q  <= set_pick;
        end else if (win_bad_q[set_pick] == '0) begin
          win_valid_q[set_pick] <= 1'b0;
        end else if (!drain_q) begin
          drain_q      <= 1'b1;
          drain_slot_q <= set_pick;
        end
      end
    end
  end

  always_comb begin
    set_o            = '0;
    set_o.sb         = win_sb_q[set_slot_q];
    set_o.part       = win_part_q[set_slot_q];
    set_o.state      = (win_fail_q[set_slot_q] || win_few_q[set_slot_q]) ? SbBad : SbFree;
    set_o.bump_erase = 1'b1;
  end
  assign set_valid_o = set_valid_q;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic finish;

  assign finish = active_q && zero_walk_done && !region_valid_q && zero_idle_i &&
                  erase_walk_done && (win_valid_q == '0) && !set_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_o   <= 1'b0;
    end else begin
      done_o <= finish;
      if (start_i && !active_q) begin
        active_q <= 1'b1;
      end else if (finish) begin
        active_q <= 1'b0;
      end
    end
  end

  assign busy_o = active_q;

  // Fields of other units
  logic unused_inputs;
  assign unused_inputs = ^cfg_i;

  `MW_ASSERT_HANDSHAKE(a_zero_handshake, zero_valid_o, zero_ready_i, {
                       zero_addr_o, zero_beats_o, zero_first_strb_o, zero_last_strb_o})
  `MW_ASSERT_HANDSHAKE(a_mask_handshake, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT_HANDSHAKE(a_set_handshake, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_handshake, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT(a_drain_nonempty, !drain_q || (drain_mask != '0))
  `MW_ASSERT(a_zero_burst_len,
             !zero_valid_o || ((zero_beats_o != '0) && (zero_beats_o <= 9'(MaxBurst))))
  `MW_ASSERT(a_zero_in_page,
             !zero_valid_o || ({1'b0, zero_addr_o[11:4]} + zero_beats_o <= 9'(MaxBurst)))
  `MW_ASSERT(a_erase_done_known, !(erase_done_valid_i && !win_valid_q[done_slot]))
  `MW_ASSERT(a_mask_rsp_expected, !(mask_rsp_valid_i && !(active_q && step_q == EraseWait)))

endmodule
