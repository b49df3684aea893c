// Partition capacity and configuration check

module mw_csr_cap
  import mw_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  cfg_t                   cfg_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic                   ok_o,
    output logic [1:0][LbaWidth:0] capacity_o,
    output logic                   meta_fail_o,

    // Space bound, at enable and against the usable superblocks after it
    input  logic                  monitor_i,
    input  logic [1:0][SbWidth:0] usable_i,
    output logic [1:0]            bound_fail_o,
    output logic [1:0]            below_o,
    output logic                  below_rise_o
);

  `include "mw_assert.svh"

  localparam int unsigned ProductWidth = 54;
  localparam int unsigned MultWidth = 16;
  localparam int unsigned ScaleShift = 22;
  localparam int unsigned NumStages = 4;
  localparam logic [2:0] BoundStage = 3'd4;
  localparam int unsigned SpanWidth = 20;
  localparam int unsigned StepWidth = SpanWidth + 2;
  localparam int unsigned OpenSuperblocks = 4;
  localparam int unsigned GcStartMin = 2;
  localparam logic [MultWidth-1:0] PercentScale = 16'd41943;
  localparam logic [31:0] MapLimit = 32'h4000_0000;
  localparam int unsigned ItemWidth = 22;
  localparam int unsigned MetaGroups = 32;
  localparam int unsigned MetaQuadLimit = 1 << 21;

  typedef enum logic [3:0] {
    CapIdle,
    CapCheck,
    CapLoad,
    CapMul,
    CapNext,
    CapFinal,
    CapBound,
    MonDone,
    MetaItems,
    MetaSize,
    MetaLoad,
    MetaMul
  } cap_state_e;

  cap_state_e                                state_q;
  logic                                      part_q;
  logic       [             2:0]             stage_q;
  logic       [ProductWidth-1:0]             acc_q;
  logic       [ProductWidth-1:0]             mcand_q;
  logic       [   MultWidth-1:0]             mult_q;
  logic                                      geo_ok_q;
  logic                                      done_q;
  logic                                      ok_q;
  logic       [             1:0][LbaWidth:0] capacity_q;
  logic                                      monitor_q;
  logic       [       SbWidth:0]             count_q;
  logic       [   SpanWidth-1:0]             span_q;
  logic       [   SpanWidth-1:0]             meta_span_q;
  logic       [             1:0]             bound_fail_q;
  logic       [             1:0]             below_q;
  logic       [             1:0]             checked_valid_q;
  logic       [             1:0][ SbWidth:0] checked_q;
  logic                                      below_rise_q;
  logic       [   ItemWidth-1:0]             items_q;
  logic                                      meta_fail_q;

  // Geometry terms
  logic       [             6:0]             members;
  logic       [             6:0]             members_m1;
  logic       [     PageWidth:0]             pages;
  logic       [       SbWidth:0]             sb_count;
  logic       [             6:0]             keep_pct;

  assign members = 7'(cfg_i.channels) * 7'(cfg_i.dies_per_ch) * 7'(cfg_i.planes);
  assign members_m1 = members - 7'd1;
  assign pages = (cfg_i.cell_mode == CellPslc) ? cfg_i.pages_pslc : cfg_i.pages_tlc;
  assign sb_count   = {1'b0, cfg_i.part[part_q].sb_last} - {1'b0, cfg_i.part[part_q].sb_first}
                      + (SbWidth + 1)'(1);
  assign keep_pct = 7'd100 - cfg_i.part[part_q].op_pct;

  // Space bound terms
  // The bound (4 + GC_START) * SB_UNITS + (N - 4 - GC_START) * MIN_GAIN <= nominal - capacity
  // is checked as (N - 4 - GC_START) * (SB_UNITS - MIN_GAIN) >= capacity, which is the
  // same inequality with a single product. GC_START below 2 fails it, because the GC
  // stream opens a superblock only while two are free.
  logic [    SbWidth:0] reserve_sb;
  logic                 count_above;
  logic [StepWidth-1:0] bound_step;
  logic                 step_ok;

  assign reserve_sb = (SbWidth + 1)'(OpenSuperblocks) + {1'b0, cfg_i.gc_start};
  assign count_above = (count_q > reserve_sb) && (cfg_i.gc_start >= SbWidth'(GcStartMin));
  assign step_ok = (span_q >= SpanWidth'(members));
  assign bound_step = {span_q - SpanWidth'(members), 2'b00};

  // Checkpoint round and metadata room
  // The log holds back the power-fail reserve and the restart room, so the stream may
  // use R - 2 superblocks. One of them is the oldest in use and one is partly filled
  // when the round starts.
  logic [1:0][  LbaWidth:0] map_last_index;
  logic [1:0][   SbWidth:0] part_sbs;
  logic [1:0][ItemWidth-1:0] map_segs;
  logic [1:0][ItemWidth-1:0] bitmap_segs;
  logic [4:0] bitmap_subs;
  logic [BlockWidth:0] sbt_segs;
  logic [BlockWidth:0] bbt_segs;
  logic [ItemWidth-1:0] round_items;
  logic [SbWidth:0] meta_count;
  logic [SbWidth:0] stream_sb;
  logic [6:0] member_floor;
  logic [6:0] dies_kept;
  logic meta_spare_ok;
  logic meta_short;

  always_comb begin
    bitmap_subs = 5'((pages + (PageWidth + 1)'(127)) >> 7);
    sbt_segs = (cfg_i.blocks + (BlockWidth + 1)'(255)) >> 8;
    bbt_segs = (cfg_i.blocks + (BlockWidth + 1)'(511)) >> 9;
    for (int p = 0; p < 2; p++) begin
      map_last_index[p] = (LbaWidth + 1)'(cfg_i.part[p].map_base) + capacity_q[p] - 1'b1;
      part_sbs[p] = {1'b0, cfg_i.part[p].sb_last} - {1'b0, cfg_i.part[p].sb_first} + 1'b1;
      map_segs[p] = '0;
      bitmap_segs[p] = '0;
      if (cfg_i.part[p].enable && (capacity_q[p] != '0)) begin
        map_segs[p] = ItemWidth'(map_last_index[p] >> 10) - ItemWidth'(cfg_i.part[p].map_base >> 10)
                      + 1'b1;
      end
      if (cfg_i.part[p].enable) begin
        bitmap_segs[p] = ItemWidth'(part_sbs[p]) * ItemWidth'(bitmap_subs);
      end
    end
    round_items = map_segs[0] + map_segs[1] + bitmap_segs[0] + bitmap_segs[1]
                  + ItemWidth'(sbt_segs) + ItemWidth'(bbt_segs) + 1'b1;
    meta_count = {1'b0, cfg_i.meta_sb_last} - {1'b0, cfg_i.meta_sb_first} + 1'b1;
    stream_sb = (meta_count > (SbWidth + 1)'(2)) ? meta_count - (SbWidth + 1)'(2) : '0;

    // Refuse a metadata superblock that one failed die would take out of use, and a
    // range longer than the log's list of sealed groups covers
    member_floor = (cfg_i.min_members > 7'd2) ? cfg_i.min_members : 7'd2;
    dies_kept = meta_dies_kept(cfg_i);
    meta_spare_ok = (members >= 7'(cfg_i.planes) + member_floor);
    meta_short = !meta_spare_ok || (meta_count > (SbWidth + 1)'(MetaGroups + 1));
  end

  // Count the die programs of a round while the log is short, for N items and
  // eight more in flight
  logic [ProductWidth-1:0] round_programs;

  assign round_programs = ProductWidth'(meta_short_programs(
      MetaProgWidth'(items_q) + MetaProgWidth'(8)
  ));

  // Range checks
  logic geo_ok;
  logic [1:0] part_ok;
  logic meta_ok;
  logic parts_apart;

  always_comb begin
    geo_ok = (cfg_i.channels >= 4'd1) && (cfg_i.channels <= 4'(MaxChannels))
             && (cfg_i.dies_per_ch >= 3'd1) && (cfg_i.dies_per_ch <= 3'(MaxDiesPerCh))
             && (cfg_i.planes >= 2'd1) && (cfg_i.planes <= 2'(MaxPlanes))
             && (cfg_i.blocks >= 12'd1) && (cfg_i.blocks <= 12'(MaxSuperblocks))
             && (cfg_i.pages_tlc >= 12'd1) && (cfg_i.pages_tlc <= 12'(MaxPages))
             && (cfg_i.pages_pslc >= 12'd1) && (cfg_i.pages_pslc <= 12'(MaxPages))
             && (cfg_i.min_members >= 7'd2) && (cfg_i.min_members <= members);

    meta_ok = (cfg_i.meta_sb_first <= cfg_i.meta_sb_last)
              && ({1'b0, cfg_i.meta_sb_last} < cfg_i.blocks);

    for (int p = 0; p < 2; p++) begin
      part_ok[p] = !cfg_i.part[p].enable
                   || ((cfg_i.part[p].sb_first <= cfg_i.part[p].sb_last)
                       && ({1'b0, cfg_i.part[p].sb_last} < cfg_i.blocks)
                       && (cfg_i.part[p].op_pct <= 7'd99)
                       && !((cfg_i.part[p].sb_first <= cfg_i.meta_sb_last)
                            && (cfg_i.meta_sb_first <= cfg_i.part[p].sb_last)));
    end

    parts_apart = !(cfg_i.part[0].enable && cfg_i.part[1].enable)
                  || !((cfg_i.part[0].sb_first <= cfg_i.part[1].sb_last)
                       && (cfg_i.part[1].sb_first <= cfg_i.part[0].sb_last));
  end

  // Map index ranges
  logic [1:0][31:0] map_end;
  logic [1:0] map_ok;
  logic map_apart;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      map_end[p] = 32'(cfg_i.part[p].map_base) + 32'(capacity_q[p]);
      map_ok[p]  = !cfg_i.part[p].enable || (map_end[p] <= MapLimit);
    end
    map_apart = !(cfg_i.part[0].enable && cfg_i.part[1].enable)
                || (capacity_q[0] == '0) || (capacity_q[1] == '0)
                || !((32'(cfg_i.part[0].map_base) < map_end[1])
                     && (32'(cfg_i.part[1].map_base) < map_end[0]));
  end

  // Multiplier of the next stage
  logic [MultWidth-1:0] next_mult;

  always_comb begin
    unique case (stage_q)
      3'd0:    next_mult = MultWidth'(pages);
      3'd1:    next_mult = MultWidth'(keep_pct);
      default: next_mult = PercentScale;
    endcase
  end

  // Partition whose usable count has moved since its last check
  logic mon_want;
  logic mon_part;

  always_comb begin
    mon_want = 1'b0;
    mon_part = 1'b0;
    for (int p = 1; p >= 0; p--) begin
      if (cfg_i.part[p].enable && (!checked_valid_q[p] || (checked_q[p] != usable_i[p]))) begin
        mon_want = 1'b1;
        mon_part = 1'(p);
      end
    end
  end

  // Serial shift-add multiply, one multiplier bit per cycle
  // Shift-add multiplier shared by the capacity and metadata checks
  logic mul_busy;
  assign mul_busy = ((state_q == CapMul) || (state_q == MetaSize) || (state_q == MetaMul))
                    && (mult_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CapIdle;
      part_q          <= 1'b0;
      stage_q         <= '0;
      acc_q           <= '0;
      mcand_q         <= '0;
      mult_q          <= '0;
      geo_ok_q        <= 1'b0;
      done_q          <= 1'b0;
      ok_q            <= 1'b0;
      capacity_q      <= '0;
      monitor_q       <= 1'b0;
      count_q         <= '0;
      span_q          <= '0;
      meta_span_q     <= '0;
      bound_fail_q    <= '0;
      below_q         <= '0;
      checked_valid_q <= '0;
      checked_q       <= '0;
      below_rise_q    <= 1'b0;
      items_q         <= '0;
      meta_fail_q     <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      below_rise_q <= 1'b0;
      if (!monitor_i) begin
        checked_valid_q <= '0;
      end

      // Step the multiplier until its last bit is used
      if (mul_busy) begin
        if (mult_q[0]) begin
          acc_q <= acc_q + mcand_q;
        end
        mcand_q <= mcand_q << 1;
        mult_q  <= mult_q >> 1;
      end else begin
        unique case (state_q)
          CapIdle: begin
            monitor_q <= 1'b0;
            if (start_i) begin
              state_q <= CapCheck;
            end else if (monitor_i && mon_want) begin
              monitor_q <= 1'b1;
              part_q    <= mon_part;
              count_q   <= usable_i[mon_part];
              state_q   <= CapBound;
            end
          end

          CapCheck: begin
            geo_ok_q     <= geo_ok && meta_ok && (&part_ok) && parts_apart;
            part_q       <= 1'b0;
            span_q       <= SpanWidth'(members_m1) * SpanWidth'(pages);
            meta_span_q  <= SpanWidth'(dies_kept) * SpanWidth'(pages);
            bound_fail_q <= '0;
            below_q      <= '0;
            meta_fail_q  <= 1'b0;
            state_q      <= CapLoad;
          end

          CapLoad: begin
            stage_q <= '0;
            acc_q   <= '0;
            mcand_q <= ProductWidth'(sb_count);
            mult_q  <= MultWidth'(members_m1);
            count_q <= sb_count;
            state_q <= (cfg_i.part[part_q].enable && geo_ok_q) ? CapMul : CapNext;
          end

          CapMul: begin
            // Start the next stage from this product. Stage 2 also takes the
            // four units of a plane page.
            acc_q   <= '0;
            mcand_q <= (stage_q == 3'd1) ? (acc_q << 2) : acc_q;
            stage_q <= stage_q + 3'd1;
            if (stage_q == BoundStage) begin
              bound_fail_q[part_q] <= (acc_q < ProductWidth'(capacity_q[part_q]));
              state_q <= monitor_q ? MonDone : CapNext;
            end else if (stage_q == 3'(NumStages - 1)) begin
              capacity_q[part_q] <= (LbaWidth + 1)'(acc_q >> ScaleShift);
              state_q <= CapBound;
            end else begin
              mult_q <= next_mult;
            end
          end

          // Too few superblocks or too few pages fail at once, without the product
          CapBound: begin
            stage_q <= BoundStage;
            acc_q   <= '0;
            mcand_q <= ProductWidth'(bound_step);
            mult_q  <= MultWidth'(count_q - reserve_sb);
            if (count_above && step_ok) begin
              state_q <= CapMul;
            end else begin
              bound_fail_q[part_q] <= 1'b1;
              state_q <= monitor_q ? MonDone : CapNext;
            end
          end

          // Record the check, unless a disable came meanwhile
          MonDone: begin
            if (monitor_i) begin
              checked_valid_q[part_q] <= 1'b1;
              checked_q[part_q]       <= count_q;
              below_q[part_q]         <= bound_fail_q[part_q];
              below_rise_q            <= bound_fail_q[part_q] && !below_q[part_q];
            end
            state_q <= CapIdle;
          end

          CapNext: begin
            if (!(cfg_i.part[part_q].enable && geo_ok_q)) begin
              capacity_q[part_q]   <= '0;
              bound_fail_q[part_q] <= 1'b0;
            end
            if (part_q) begin
              state_q <= geo_ok_q ? MetaItems : CapFinal;
            end else begin
              part_q  <= 1'b1;
              state_q <= CapLoad;
            end
          end

          // Size the range in groups of four units
          MetaItems: begin
            items_q <= round_items;
            acc_q   <= '0;
            mcand_q <= ProductWidth'(span_q);
            mult_q  <= MultWidth'(meta_count);
            if (meta_short) begin
              meta_fail_q <= 1'b1;
              state_q     <= CapFinal;
            end else begin
              state_q <= MetaSize;
            end
          end

          // Refuse 2^23 units or more, where journal sequences no longer order
          MetaSize: begin
            if (acc_q >= ProductWidth'(MetaQuadLimit)) begin
              meta_fail_q <= 1'b1;
              state_q     <= CapFinal;
            end else begin
              state_q <= MetaLoad;
            end
          end

          // Count the room for the round in superblocks that have each lost one die
          MetaLoad: begin
            acc_q   <= '0;
            mcand_q <= ProductWidth'(meta_span_q);
            mult_q  <= MultWidth'(stream_sb - 2'd2);
            if ((stream_sb > (SbWidth + 1)'(2)) && (meta_span_q != '0)) begin
              state_q <= MetaMul;
            end else begin
              meta_fail_q <= 1'b1;
              state_q     <= CapFinal;
            end
          end

          MetaMul: begin
            meta_fail_q <= (acc_q < round_programs);
            state_q     <= CapFinal;
          end

          CapFinal: begin
            ok_q    <= geo_ok_q && (&map_ok) && map_apart && !(|bound_fail_q);
            done_q  <= 1'b1;
            state_q <= CapIdle;
          end

          default: state_q <= CapIdle;
        endcase
      end

      // An enable takes the multiplier from a check in progress
      if (start_i && monitor_q) begin
        monitor_q <= 1'b0;
        state_q   <= CapCheck;
      end
    end
  end

  assign busy_o       = (state_q != CapIdle) && !monitor_q;
  assign done_o       = done_q;
  assign ok_o         = ok_q;
  assign capacity_o   = capacity_q;
  assign meta_fail_o  = meta_fail_q;
  assign bound_fail_o = bound_fail_q;
  assign below_o      = below_q;
  assign below_rise_o = below_rise_q;

  // Fields outside the capacity and range checks
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.pages, cfg_i.sq_base, cfg_i.cq_base, cfg_i.map_base,
                        cfg_i.bitmap_base, cfg_i.scratch_base, cfg_i.part[0].mode,
                        cfg_i.part[0].policy, cfg_i.part[0].capacity, cfg_i.part[1].mode,
                        cfg_i.part[1].policy, cfg_i.part[1].capacity,
                        cfg_i.gc_reserve, cfg_i.bucket_shift, cfg_i.pace_limit,
                        cfg_i.pad_timeout, cfg_i.retry_max, cfg_i.wl_threshold, cfg_i.ckpt_rate};

  // Checks
  `MW_ASSERT(a_start_idle, start_i |-> ((state_q == CapIdle) || monitor_q))
  `MW_ASSERT(a_start_disabled, start_i |-> !monitor_i)
  `MW_ASSERT(a_bound_product,
             ((state_q == CapMul) && (stage_q == BoundStage)) |-> !acc_q[ProductWidth-1])
  `MW_ASSERT(a_no_overflow, ((state_q == CapMul) && (mult_q != '0)) |-> !mcand_q[ProductWidth-1])
  `MW_ASSERT(a_meta_no_overflow,
             ((state_q == MetaMul) && (mult_q != '0)) |-> !mcand_q[ProductWidth-1])
  `MW_ASSERT(a_meta_spare_members, (state_q == MetaLoad) |-> (meta_span_q != '0))
  `MW_ASSERT_KNOWN(a_known_done, done_o)

endmodule
