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

    // Checkpoint copies of the tables after the erases
    output logic copy_o,
    input  logic copy_done_i,
    input  logic copy_stop_i,

    // Zero bursts to the write engine
    output logic                    zero_valid_o,
    output logic [   AddrWidth-1:0] zero_addr_o,
    output logic [             8:0] zero_beats_o,
    output logic [AxiStrbWidth-1:0] zero_first_strb_o,
    output logic [AxiStrbWidth-1:0] zero_last_strb_o,
    input  logic                    zero_ready_i,
    input  logic                    zero_idle_i,

    // Erases of the shared engine
    output logic [  SbWidth-1:0] erase_sb_o,
    output logic                 erase_mark_o,
    output logic [          1:0] erase_ctx_o,
    output logic                 erase_valid_o,
    input  logic                 erase_ready_i,
    input  logic                 erase_idle_i,
    input  logic [  SbWidth-1:0] erase_done_sb_i,
    input  logic [          1:0] erase_done_ctx_i,
    input  logic [MemberWidth:0] erase_done_members_i,
    input  logic                 erase_done_failed_i,
    input  logic                 erase_done_valid_i,
    output logic                 erase_done_ready_o,

    // Superblock states
    output sb_set_t set_o,
    output logic    set_valid_o,
    input  logic    set_ready_i
);

  `include "mw_assert.svh"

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

  logic active_q;

  // ---------------------------------------------------------------------------
  // Zero regions: map of each partition, then the bitmap of each superblock
  // ---------------------------------------------------------------------------

  zero_phase_e zero_phase_q;
  logic region_valid_q;
  logic region_pending_q;
  logic [AddrWidth-1:0] region_size_q;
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
  // A region's end is added to its start a cycle after the start is loaded,
  // which keeps cfg_i off a chain of two address adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_phase_q     <= ZeroDone;
      region_valid_q   <= 1'b0;
      region_pending_q <= 1'b0;
      region_size_q    <= '0;
      region_end_q     <= '0;
      cursor_q         <= '0;
      zero_sb_q        <= '0;
    end else if (start_i && !active_q) begin
      zero_phase_q     <= ZeroMap0;
      region_valid_q   <= 1'b0;
      region_pending_q <= 1'b0;
      zero_sb_q        <= {1'b0, cfg_i.part[0].sb_first};
    end else if (active_q && region_valid_q) begin
      if (zero_fire) begin
        cursor_q <= beat_addr + (AddrWidth'(burst_beats) << 4);
        if (burst_has_end) begin
          region_valid_q <= 1'b0;
        end
      end
    end else if (active_q && region_pending_q) begin
      region_end_q     <= cursor_q + region_size_q;
      region_valid_q   <= 1'b1;
      region_pending_q <= 1'b0;
    end else if (active_q) begin
      case (zero_phase_q)
        ZeroMap0, ZeroMap1: begin
          logic part;
          part = (zero_phase_q == ZeroMap1);
          cursor_q <= map_start(cfg_i.part[part].map_base, cfg_i.map_base);
          region_size_q <= AddrWidth'(cfg_i.part[part].capacity) << 2;
          region_pending_q <= cfg_i.part[part].enable && (cfg_i.part[part].capacity != '0);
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
            region_size_q <= AddrWidth'(cfg_i.pages) << 5;
            region_pending_q <= 1'b1;
            zero_sb_q <= zero_sb_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Erase walk: one engine request per superblock of each range
  // ---------------------------------------------------------------------------

  erase_range_e range_q;
  logic [SbWidth:0] erase_sb_q;
  logic [SbWidth-1:0] range_last;
  logic range_enable;
  logic range_end;
  logic erase_walk_done;

  always_comb begin
    range_last   = cfg_i.meta_sb_last;
    range_enable = 1'b1;
    if (range_q == RangePart0 || range_q == RangePart1) begin
      range_last   = cfg_i.part[range_q==RangePart1].sb_last;
      range_enable = cfg_i.part[range_q==RangePart1].enable;
    end
  end

  assign erase_walk_done = (range_q == RangeDone);
  assign range_end = !range_enable || (erase_sb_q > {1'b0, range_last});

  // Data superblocks carry their partition, metadata members are marked bad
  assign erase_sb_o = erase_sb_q[SbWidth-1:0];
  assign erase_mark_o = (range_q == RangeMeta);
  assign erase_ctx_o = {range_q != RangeMeta, range_q == RangePart1};
  assign erase_valid_o = active_q && !erase_walk_done && !range_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q    <= RangeDone;
      erase_sb_q <= '0;
    end else if (start_i && !active_q) begin
      range_q    <= RangePart0;
      erase_sb_q <= {1'b0, cfg_i.part[0].sb_first};
    end else if (active_q && !erase_walk_done) begin
      if (range_end) begin
        range_q <= erase_range_e'(range_q + 1'b1);
        if (range_q == RangePart0) begin
          erase_sb_q <= {1'b0, cfg_i.part[1].sb_first};
        end else begin
          erase_sb_q <= {1'b0, cfg_i.meta_sb_first};
        end
      end else if (erase_ready_i) begin
        erase_sb_q <= erase_sb_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock state after the erase
  // ---------------------------------------------------------------------------

  // A data superblock is BAD after any failed member or with too few members
  logic done_data;

  assign done_data = erase_done_ctx_i[1];
  assign set_valid_o = erase_done_valid_i && done_data;
  assign erase_done_ready_o = !done_data || set_ready_i;

  always_comb begin
    set_o = '0;
    set_o.sb = erase_done_sb_i;
    set_o.part = erase_done_ctx_i[0];
    set_o.state      = (erase_done_failed_i || (erase_done_members_i < (MemberWidth + 1)'(cfg_i.min_members))) ?
                       SbBad : SbFree;
    set_o.bump_erase = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic finish;
  logic copy_q;

  assign finish = active_q && zero_walk_done && !region_valid_q && !region_pending_q &&
                  zero_idle_i && erase_walk_done && erase_idle_i;

  // Copy the tables once the erases are done, because a mount needs a copy
  // of every table item even before the first checkpoint round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      copy_q   <= 1'b0;
      done_o   <= 1'b0;
    end else begin
      done_o <= copy_q && copy_done_i && !copy_stop_i;
      if (start_i && !active_q) begin
        active_q <= 1'b1;
        copy_q   <= 1'b0;
      end else if (finish) begin
        active_q <= 1'b0;
        copy_q   <= 1'b1;
      end else if (copy_done_i || copy_stop_i) begin
        copy_q <= 1'b0;
      end
    end
  end

  assign busy_o = active_q;
  assign copy_o = copy_q;

  // Fields of other units
  logic unused_inputs;
  assign unused_inputs = ^cfg_i;

  `MW_ASSERT_HANDSHAKE(a_zero_handshake, zero_valid_o, zero_ready_i, {
                       zero_addr_o, zero_beats_o, zero_first_strb_o, zero_last_strb_o})
  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, {erase_sb_o, erase_mark_o,
                                                                         erase_ctx_o})
  `MW_ASSERT_HANDSHAKE(a_set_handshake, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT(a_zero_burst_len,
             !zero_valid_o || ((zero_beats_o != '0) && (zero_beats_o <= 9'(MaxBurst))))
  `MW_ASSERT(a_zero_in_page,
             !zero_valid_o || ({1'b0, zero_addr_o[11:4]} + zero_beats_o <= 9'(MaxBurst)))
  `MW_ASSERT(a_erase_in_walk, !(erase_done_valid_i && !active_q))
  `MW_ASSERT(a_copy_after_walk, !(copy_q && active_q))
  `MW_COVER(c_data_bad, set_valid_o && set_ready_i && (set_o.state == SbBad))

endmodule
