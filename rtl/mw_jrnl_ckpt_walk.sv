// Checkpoint round walker

module mw_jrnl_ckpt_walk
  import mw_pkg::*;
#(
    parameter int unsigned SegWidth = 20,
    parameter int unsigned SubWidth = 4,
    parameter int unsigned BeatWidth = 9,
    parameter int unsigned ItemCountWidth = 24
) (
    input logic clk_i,
    input logic rst_ni,
    // Reads the geometry, bases and partitions only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic restart_i,
    input logic restart_tables_i,
    input logic [ItemCountWidth-1:0] restart_skip_i,
    input logic advance_i,

    // Item at the walker
    output logic                            valid_o,
    output ckpt_item_e                      kind_o,
    output logic       [      SegWidth-1:0] seg_o,
    output logic       [      SubWidth-1:0] sub_o,
    output logic       [      SegWidth-1:0] index_o,
    output logic       [     AddrWidth-1:0] src_o,
    output logic       [     BeatWidth-1:0] beats_o,
    output logic       [ItemCountWidth-1:0] round_items_o,
    output logic       [ItemCountWidth-1:0] table_items_o
);

  `include "mw_assert.svh"

  ckpt_item_e                kind_q;
  logic                      part_q;
  logic       [SegWidth-1:0] seg_q;
  logic       [SubWidth-1:0] sub_q;
  logic                      walk_q;

  logic       [SegWidth-1:0] map_first   [2];
  logic       [SegWidth-1:0] map_last    [2];
  logic       [         1:0] map_on;
  logic       [SubWidth-1:0] bitmap_subs;
  logic       [SegWidth-1:0] sbt_last;
  logic       [SegWidth-1:0] bbt_last;
  logic                      pos_valid;

  // Segment ranges of the current configuration
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [MapIdxWidth:0] end_index;
      end_index = {1'b0, cfg_i.part[p].map_base} + (MapIdxWidth + 1)'(cfg_i.part[p].capacity) - 1'b1;
      map_first[p] = SegWidth'(cfg_i.part[p].map_base >> 10);
      map_last[p] = SegWidth'(end_index >> 10);
      map_on[p] = cfg_i.part[p].enable && (cfg_i.part[p].capacity != '0);
    end
    bitmap_subs = SubWidth'((cfg_i.pages + 12'd127) >> 7);
    sbt_last = SegWidth'((SegWidth'(cfg_i.blocks) - 1'b1) >> 8);
    bbt_last = SegWidth'((SegWidth'(cfg_i.blocks) - 1'b1) >> 9);
  end

  always_comb begin
    unique case (kind_q)
      CkptMap:
      pos_valid = map_on[part_q] && (seg_q >= map_first[part_q]) && (seg_q <= map_last[part_q]);
      CkptBitmap:
      pos_valid = cfg_i.part[part_q].enable && (seg_q >= SegWidth'(cfg_i.part[part_q].sb_first)) &&
          (seg_q <= SegWidth'(cfg_i.part[part_q].sb_last)) && (sub_q < bitmap_subs);
      CkptSbt: pos_valid = (seg_q <= sbt_last);
      CkptBbt: pos_valid = (seg_q <= bbt_last);
      default: pos_valid = 1'b1;
    endcase
  end

  // Pass over the items before the resume point of a mount
  logic [ItemCountWidth-1:0] skip_q;
  logic                      skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (restart_i) begin
      skip_q <= restart_tables_i ? '0 : restart_skip_i;
    end else if (skip) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  assign skip = !walk_q && pos_valid && (skip_q != '0);
  assign valid_o = !walk_q && pos_valid && (skip_q == '0);

  // Items in one round. The count only follows the configuration, so it is
  // summed in two register stages to keep cfg_i off a long adder chain. It
  // reads all ones until both stages hold the configuration.
  logic [ItemCountWidth-1:0] table_items_q;
  logic [ItemCountWidth-1:0] map_items_q   [2];
  logic [ItemCountWidth-1:0] bitmap_items_q[2];
  logic                      terms_valid_q;
  logic [         SbWidth:0] part_sbs      [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_items_q <= '0;
      terms_valid_q <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        map_items_q[p]    <= '0;
        bitmap_items_q[p] <= '0;
      end
    end else begin
      table_items_q <= ItemCountWidth'(sbt_last) + ItemCountWidth'(bbt_last) + ItemCountWidth'(3);
      terms_valid_q <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        map_items_q[p] <= map_on[p] ? ItemCountWidth'(map_last[p] - map_first[p]) + 1'b1 : '0;
        if (cfg_i.part[p].enable && (cfg_i.part[p].sb_last >= cfg_i.part[p].sb_first)) begin
          bitmap_items_q[p] <= ItemCountWidth'(16'(part_sbs[p]) * 16'(bitmap_subs));
        end else begin
          bitmap_items_q[p] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      part_sbs[p] = {1'b0, cfg_i.part[p].sb_last} - {1'b0, cfg_i.part[p].sb_first} + 1'b1;
    end
  end

  assign table_items_o = table_items_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_items_o <= '1;
    end else if (terms_valid_q) begin
      round_items_o <= table_items_q + map_items_q[0] + map_items_q[1] + bitmap_items_q[0] +
                       bitmap_items_q[1];
    end
  end

  // Step to the next position, then on until it names an item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= CkptMap;
      part_q <= 1'b0;
      seg_q  <= '0;
      sub_q  <= '0;
      walk_q <= 1'b1;
    end else if (restart_i) begin
      kind_q <= restart_tables_i ? CkptSbt : CkptMap;
      part_q <= 1'b0;
      seg_q  <= restart_tables_i ? '0 : map_first[0];
      sub_q  <= '0;
      walk_q <= 1'b1;
    end else if (advance_i || skip || (walk_q && !pos_valid)) begin
      walk_q <= 1'b1;
      unique case (kind_q)
        CkptMap: begin
          if (map_on[part_q] && (seg_q < map_first[part_q])) begin
            seg_q <= map_first[part_q];
          end else if (map_on[part_q] && (seg_q < map_last[part_q])) begin
            seg_q <= seg_q + 1'b1;
          end else if (!part_q) begin
            part_q <= 1'b1;
            seg_q  <= map_first[1];
          end else begin
            kind_q <= CkptBitmap;
            part_q <= 1'b0;
            seg_q  <= SegWidth'(cfg_i.part[0].sb_first);
            sub_q  <= '0;
          end
        end
        CkptBitmap: begin
          if (cfg_i.part[part_q].enable && (sub_q + 1'b1 < bitmap_subs)) begin
            sub_q <= sub_q + 1'b1;
          end else if (cfg_i.part[part_q].enable && (seg_q < SegWidth'(cfg_i.part[part_q].sb_last))) begin
            seg_q <= seg_q + 1'b1;
            sub_q <= '0;
          end else if (!part_q) begin
            part_q <= 1'b1;
            seg_q  <= SegWidth'(cfg_i.part[1].sb_first);
            sub_q  <= '0;
          end else begin
            kind_q <= CkptSbt;
            seg_q  <= '0;
          end
        end
        CkptSbt: begin
          if (seg_q < sbt_last) begin
            seg_q <= seg_q + 1'b1;
          end else begin
            kind_q <= CkptPart;
            seg_q  <= '0;
          end
        end
        CkptPart: begin
          kind_q <= CkptBbt;
          seg_q  <= '0;
        end
        default: begin
          if (seg_q < bbt_last) begin
            seg_q <= seg_q + 1'b1;
          end else begin
            kind_q <= CkptMap;
            part_q <= 1'b0;
            seg_q  <= map_first[0];
          end
        end
      endcase
    end else begin
      walk_q <= 1'b0;
    end
  end

  assign kind_o = kind_q;
  assign seg_o  = seg_q;
  assign sub_o  = sub_q;

  logic [PageWidth+1:0] bitmap_left;
  logic [ BlockWidth:0] table_left;
  logic [AddrWidth-1:0] dram_src;

  // Share one adder between the map and the bitmap. A bitmap's sub-item
  // fills address bits 12 to 15 below its superblock.
  assign dram_src = ((kind_q == CkptMap) ? cfg_i.map_base : cfg_i.bitmap_base) +
                    ((kind_q == CkptMap) ? (AddrWidth'(seg_q) << 12) : AddrWidth'({seg_q, sub_q, 12'h000}));

  // Source and size of the item
  always_comb begin
    bitmap_left = {cfg_i.pages, 1'b0} - ((PageWidth + 2)'(sub_q) << 8);
    table_left  = cfg_i.blocks - ((kind_q == CkptSbt) ? ((BlockWidth + 1)'(seg_q) << 8) :
                                                       ((BlockWidth + 1)'(seg_q) << 9));
    src_o = '0;
    beats_o = BeatWidth'(1);
    index_o = seg_q;
    unique case (kind_q)
      CkptMap: begin
        src_o   = dram_src;
        beats_o = BeatWidth'(256);
      end
      CkptBitmap: begin
        src_o = dram_src;
        beats_o = (bitmap_left > (PageWidth + 2)'(256)) ? BeatWidth'(256) : BeatWidth'(bitmap_left);
        index_o = SegWidth'({seg_q[SbWidth-1:0], sub_q});
      end
      CkptSbt: begin
        beats_o = (table_left > (BlockWidth + 1)'(256)) ? BeatWidth'(256) : BeatWidth'(table_left);
      end
      CkptBbt: begin
        beats_o = (table_left > (BlockWidth + 1)'(512)) ? BeatWidth'(256) :
                  BeatWidth'((table_left + 1'b1) >> 1);
      end
      default: begin
      end
    endcase
  end

  `MW_ASSERT(a_advance_valid, advance_i |-> !walk_q)
  `MW_ASSERT(a_skip_in_round,
             !(restart_i && !restart_tables_i && (restart_skip_i >= round_items_o)))
  `MW_ASSERT_KNOWN(a_kind_known, kind_q)

endmodule
