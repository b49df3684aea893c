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
    output logic [1:0][LbaWidth:0] capacity_o
);

  `include "mw_assert.svh"

  localparam int unsigned ProductWidth = 54;
  localparam int unsigned MultWidth = 16;
  localparam int unsigned ScaleShift = 22;
  localparam int unsigned NumStages = 4;
  localparam logic [MultWidth-1:0] PercentScale = 16'd41943;
  localparam logic [31:0] MapLimit = 32'h4000_0000;

  typedef enum logic [2:0] {
    CapIdle,
    CapCheck,
    CapLoad,
    CapMul,
    CapNext,
    CapFinal
  } cap_state_e;

  cap_state_e                                state_q;
  logic                                      part_q;
  logic       [             1:0]             stage_q;
  logic       [ProductWidth-1:0]             acc_q;
  logic       [ProductWidth-1:0]             mcand_q;
  logic       [   MultWidth-1:0]             mult_q;
  logic                                      geo_ok_q;
  logic                                      done_q;
  logic                                      ok_q;
  logic       [             1:0][LbaWidth:0] capacity_q;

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
      2'd0:    next_mult = MultWidth'(pages);
      2'd1:    next_mult = MultWidth'(keep_pct);
      default: next_mult = PercentScale;
    endcase
  end

  // Serial shift-add multiply, one multiplier bit per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CapIdle;
      part_q     <= 1'b0;
      stage_q    <= '0;
      acc_q      <= '0;
      mcand_q    <= '0;
      mult_q     <= '0;
      geo_ok_q   <= 1'b0;
      done_q     <= 1'b0;
      ok_q       <= 1'b0;
      capacity_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        CapIdle: begin
          if (start_i) begin
            state_q <= CapCheck;
          end
        end

        CapCheck: begin
          geo_ok_q <= geo_ok && meta_ok && (&part_ok) && parts_apart;
          part_q   <= 1'b0;
          state_q  <= CapLoad;
        end

        CapLoad: begin
          stage_q <= '0;
          acc_q   <= '0;
          mcand_q <= ProductWidth'(sb_count);
          mult_q  <= MultWidth'(members_m1);
          state_q <= (cfg_i.part[part_q].enable && geo_ok_q) ? CapMul : CapNext;
        end

        CapMul: begin
          if (mult_q == '0) begin
            // Start the next stage from this product. Stage 2 also takes the
            // four units of a plane page.
            acc_q   <= '0;
            mcand_q <= (stage_q == 2'd1) ? (acc_q << 2) : acc_q;
            stage_q <= stage_q + 2'd1;
            if (stage_q == 2'(NumStages - 1)) begin
              capacity_q[part_q] <= (LbaWidth + 1)'(acc_q >> ScaleShift);
              state_q <= CapNext;
            end else begin
              mult_q <= next_mult;
            end
          end else begin
            if (mult_q[0]) begin
              acc_q <= acc_q + mcand_q;
            end
            mcand_q <= mcand_q << 1;
            mult_q  <= mult_q >> 1;
          end
        end

        CapNext: begin
          if (!(cfg_i.part[part_q].enable && geo_ok_q)) begin
            capacity_q[part_q] <= '0;
          end
          if (part_q) begin
            state_q <= CapFinal;
          end else begin
            part_q  <= 1'b1;
            state_q <= CapLoad;
          end
        end

        CapFinal: begin
          ok_q    <= geo_ok_q && (&map_ok) && map_apart;
          done_q  <= 1'b1;
          state_q <= CapIdle;
        end

        default: state_q <= CapIdle;
      endcase
    end
  end

  assign busy_o     = (state_q != CapIdle);
  assign done_o     = done_q;
  assign ok_o       = ok_q;
  assign capacity_o = capacity_q;

  // Fields outside the capacity and range checks
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.pages, cfg_i.sq_base, cfg_i.cq_base, cfg_i.map_base,
                        cfg_i.bitmap_base, cfg_i.scratch_base, cfg_i.part[0].mode,
                        cfg_i.part[0].policy, cfg_i.part[0].capacity, cfg_i.part[1].mode,
                        cfg_i.part[1].policy, cfg_i.part[1].capacity, cfg_i.gc_start,
                        cfg_i.gc_reserve, cfg_i.bucket_shift, cfg_i.pace_limit,
                        cfg_i.pad_timeout, cfg_i.retry_max, cfg_i.ckpt_rate, cfg_i.wl_threshold};

  // Checks
  `MW_ASSERT(a_start_idle, start_i |-> (state_q == CapIdle))
  `MW_ASSERT(a_no_overflow, ((state_q == CapMul) && (mult_q != '0)) |-> !mcand_q[ProductWidth-1])
  `MW_ASSERT_KNOWN(a_known_done, done_o)

endmodule
