// Mount configuration figures

module mw_jrnl_mount_cfg
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Geometry, partitions, metadata range and region bases
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Key width of the journal slots, taken when the scan ends
    input logic                    take_key_i,
    input logic                    jrnl_found_i,
    input logic [JrnlSeqWidth-1:0] jrnl_span_i,

    output mount_cfg_t mcfg_o
);

  `include "mw_assert.svh"

  // The configuration is static while a mount runs, so its figures go through a
  // few register stages and are valid a few cycles after the start. Nothing of
  // the mount then sees cfg_i through logic on the way to a port.
  logic [1:0][MapIdxWidth-1:0] last_index;
  logic [MemberWidth:0] members_q;
  logic [SbWidth:0] meta_count_q;
  logic [MetaUnitsWidth-1:0] row_units_q;
  logic [MetaUnitsWidth-1:0] meta_units_q;
  mount_cfg_t mcfg_d;
  mount_cfg_t mcfg_q;
  logic [JrnlKeyWidth-1:0] jrnl_key_q;
  logic [JrnlSeqWidth-1:0] jrnl_mask_q;

  // Last map index of each partition. The configuration check keeps it below 2^30.
  for (genvar p = 0; p < 2; p++) begin : g_last_index
    assign last_index[p] = cfg_i.part[p].map_base + cfg_i.part[p].capacity[MapIdxWidth-1:0] - 1'b1;
  end

  // Count the metadata range in groups of four units, one product a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_q    <= '0;
      meta_count_q <= '0;
      row_units_q  <= '0;
      meta_units_q <= '0;
    end else begin
      members_q    <= (MemberWidth + 1)'(cfg_i.channels) * (MemberWidth + 1)'(cfg_i.dies_per_ch) *
                      (MemberWidth + 1)'(cfg_i.planes);
      meta_count_q <= {1'b0, cfg_i.meta_sb_last} - {1'b0, cfg_i.meta_sb_first} + 1'b1;
      row_units_q <= MetaUnitsWidth'(members_q - 1'b1) * MetaUnitsWidth'(cfg_i.pages);
      meta_units_q <= row_units_q * MetaUnitsWidth'(meta_count_q);
    end
  end

  // Derive the directory figures and bases
  always_comb begin
    mcfg_d = '0;
    for (int p = 0; p < 2; p++) begin
      mcfg_d.map_on[p]      = cfg_i.part[p].enable && (cfg_i.part[p].capacity != '0);
      mcfg_d.seg_first[p]   = cfg_i.part[p].map_base[MapIdxWidth-1:10];
      mcfg_d.seg_last[p]    = last_index[p][MapIdxWidth-1:10];
      mcfg_d.index_first[p] = cfg_i.part[p].map_base;
      mcfg_d.index_last[p]  = last_index[p];
    end
    mcfg_d.bitmap_segs      = 5'((cfg_i.pages + 12'd127) >> 7);
    mcfg_d.sbt_segs         = 4'((cfg_i.blocks + 12'd255) >> 8);
    mcfg_d.bbt_segs         = 3'((cfg_i.blocks + 12'd511) >> 9);
    mcfg_d.jrnl_too_long    = (meta_units_q >= MetaUnitsWidth'(MetaGroupsMax));
    mcfg_d.small_base       = cfg_i.scratch_base + DirSmallOffset;
    mcfg_d.list_base        = cfg_i.scratch_base + DirListOffset;
    mcfg_d.bitmap_slot_base = cfg_i.scratch_base + DirBitmapOffset;
    mcfg_d.map_slot_base    = cfg_i.scratch_base + DirMapOffset;
    mcfg_d.jrnl_slot_base   = cfg_i.scratch_base + DirJournalOffset;
    mcfg_d.load_base        = cfg_i.scratch_base + DirLoadOffset;
    mcfg_d.map_base         = cfg_i.map_base;
    mcfg_d.bitmap_base      = cfg_i.bitmap_base;
    mcfg_d.meta_first       = cfg_i.meta_sb_first;
    mcfg_d.meta_last        = cfg_i.meta_sb_last;
    mcfg_d.meta_count       = meta_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcfg_q <= '0;
    end else begin
      mcfg_q <= mcfg_d;
    end
  end

  // Key width: the significant bits of the span of first sequences, at least JrnlKeyMin
  logic [JrnlKeyWidth-1:0] span_key;

  always_comb begin
    span_key = JrnlKeyWidth'(JrnlKeyMin);
    for (int b = JrnlKeyMin; b < JrnlKeyMax; b++) begin
      if (jrnl_found_i && jrnl_span_i[b]) begin
        span_key = JrnlKeyWidth'(b + 1);
      end
    end
    if (jrnl_found_i && jrnl_span_i[JrnlSeqWidth-1]) begin
      span_key = JrnlKeyWidth'(JrnlKeyMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jrnl_key_q  <= JrnlKeyWidth'(JrnlKeyMin);
      jrnl_mask_q <= JrnlSeqWidth'((1 << JrnlKeyMin) - 1);
    end else if (take_key_i) begin
      jrnl_key_q  <= span_key;
      jrnl_mask_q <= JrnlSeqWidth'((33'd1 << span_key) - 1'b1);
    end
  end

  always_comb begin
    mcfg_o           = mcfg_q;
    mcfg_o.jrnl_key  = jrnl_key_q;
    mcfg_o.jrnl_mask = jrnl_mask_q;
  end

  // The capacity's top bit is beyond every map index
  logic unused_bits;
  assign unused_bits = ^{cfg_i.part[0].capacity[LbaWidth], cfg_i.part[1].capacity[LbaWidth]};

  `MW_ASSERT(a_key_range, jrnl_key_q >= JrnlKeyWidth'(JrnlKeyMin))
  `MW_ASSERT(a_mask_of_key, jrnl_mask_q == JrnlSeqWidth'((33'd1 << jrnl_key_q) - 1'b1))

endmodule
