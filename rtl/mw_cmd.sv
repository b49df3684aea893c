// Host command front end

module mw_cmd
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic state_ready_i,
    input logic pwr_fail_i,

    // Rings
    input  doorbell_t                                doorbell_i,
    output logic      [RingIdxWidth-1:0]             sq_head_o,
    output logic      [RingIdxWidth-1:0]             cq_tail_o,
    output logic                                     cq_event_o,
    output logic      [             1:0][LbaWidth:0] part_wptr_o,
    input  logic                                     wptr_raise_i,
    input  logic                                     wptr_raise_part_i,
    input  logic      [      LbaWidth:0]             wptr_raise_value_i,

    // DRAM client
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Map lookups
    output mapc_req_t lookup_req_o,
    output logic      lookup_valid_o,
    input  logic      lookup_ready_i,
    input  mapc_rsp_t lookup_rsp_i,
    input  logic      lookup_rsp_valid_i,

    // Host reads
    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    input  rd_done_t rd_done_i,
    input  logic     rd_done_valid_i,

    // Host writes
    output wr_unit_t   wr_unit_o,
    output logic       wr_unit_valid_o,
    input  logic       wr_unit_ready_i,
    input  unit_done_t alloc_done_i,
    input  logic       alloc_done_valid_i,

    // Trims and map update completions
    output upd_req_t  trim_req_o,
    output logic      trim_req_valid_o,
    input  logic      trim_req_ready_i,
    input  upd_done_t upd_done_i,
    input  logic      upd_done_valid_i,

    // Journal
    output logic                    flush_req_o,
    input  logic [JrnlSeqWidth-1:0] jrnl_head_i,
    input  logic [JrnlSeqWidth-1:0] jrnl_durable_i,

    // READ tags that GC must wait for before an erase
    output logic [NumTags-1:0] rd_busy_o
);

  `include "mw_assert.svh"

  // Lookup address of LBA 0 in each partition
  logic [1:0][AddrWidth-1:0] lookup_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_base_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        lookup_base_q[p] <= cfg_i.map_base + AddrWidth'({cfg_i.part[p].map_base, 2'b00});
      end
    end
  end

  // Take every R and B beat once out of reset
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  assign axi_req_o.r_ready = accept_q;
  assign axi_req_o.b_ready = accept_q;

  // Fetch
  logic ram_we;
  logic [TagWidth-1:0] ram_waddr;
  cmd_ctx_t ram_wdata;
  logic head_valid;
  logic [AxiDataWidth-1:0] head;
  logic ds_valid;
  logic [TagWidth-1:0] ds_tag;
  sq_entry_t ds_desc;
  logic [AddrWidth-1:0] ds_lookup_addr;
  logic tag_free;
  logic [TagWidth-1:0] tag_free_tag;

  mw_cmd_fetch u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .state_ready_i   (state_ready_i),
      .pwr_fail_i      (pwr_fail_i),
      .doorbell_i      (doorbell_i),
      .lookup_base_i   (lookup_base_q),
      .sq_head_o       (sq_head_o),
      .ar_o            (axi_req_o.ar),
      .ar_valid_o      (axi_req_o.ar_valid),
      .ar_ready_i      (axi_rsp_i.ar_ready),
      .r_i             (axi_rsp_i.r),
      .r_valid_i       (axi_rsp_i.r_valid && accept_q),
      .tag_free_i      (tag_free),
      .tag_free_tag_i  (tag_free_tag),
      .ram_we_o        (ram_we),
      .ram_waddr_o     (ram_waddr),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .ds_valid_o      (ds_valid),
      .ds_tag_o        (ds_tag),
      .ds_desc_o       (ds_desc),
      .ds_lookup_addr_o(ds_lookup_addr)
  );


  // Context RAM, one read port shared by the read stage, the completion
  // queue and the write stage, in that order
  logic rd_ram_req;
  logic [TagWidth-1:0] rd_ram_tag;
  logic rd_ram_gnt;
  logic cp_ram_req;
  logic [TagWidth-1:0] cp_ram_tag;
  logic cp_ram_gnt;
  logic wt_ram_req;
  logic [TagWidth-1:0] wt_ram_tag;
  logic wt_ram_gnt;
  logic ram_re;
  logic [TagWidth-1:0] ram_raddr;
  logic [$bits(cmd_ctx_t)-1:0] ram_rdata_raw;
  cmd_ctx_t ram_rdata;

  assign rd_ram_gnt = rd_ram_req;
  assign cp_ram_gnt = cp_ram_req && !rd_ram_req;
  assign wt_ram_gnt = wt_ram_req && !rd_ram_req && !cp_ram_req;
  assign ram_re     = rd_ram_req || cp_ram_req || wt_ram_req;
  assign ram_rdata  = cmd_ctx_t'(ram_rdata_raw);

  always_comb begin
    if (rd_ram_req) begin
      ram_raddr = rd_ram_tag;
    end else if (cp_ram_req) begin
      ram_raddr = cp_ram_tag;
    end else begin
      ram_raddr = wt_ram_tag;
    end
  end

  mw_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(cmd_ctx_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata_raw)
  );

  // Decode
  logic dec_valid;
  logic [TagWidth-1:0] dec_tag;
  status_e dec_status;
  logic dec_read;
  logic dec_write;
  logic dec_trim;
  logic dec_flush;
  logic dec_part;
  logic [LbaWidth-1:0] dec_lba;
  logic [UnitCountWidth-1:0] dec_units;
  logic read_valid;
  logic [TagWidth-1:0] read_tag;
  logic [UnitCountWidth-1:0] read_units;
  logic [UnitCountWidth-1:0] read_lookups;
  logic [AddrWidth-1:0] read_lookup_addr;
  logic [AddrWidth-13:0] read_buf_unit;

  mw_cmd_decode u_decode (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .ds_valid_i        (ds_valid),
      .ds_tag_i          (ds_tag),
      .ds_desc_i         (ds_desc),
      .ds_lookup_addr_i  (ds_lookup_addr),
      .ctx_o             (ram_wdata),
      .part_wptr_o       (part_wptr_o),
      .wptr_raise_i      (wptr_raise_i),
      .wptr_raise_part_i (wptr_raise_part_i),
      .wptr_raise_value_i(wptr_raise_value_i),
      .read_valid_o      (read_valid),
      .read_tag_o        (read_tag),
      .read_units_o      (read_units),
      .read_lookups_o    (read_lookups),
      .read_lookup_addr_o(read_lookup_addr),
      .read_buf_unit_o   (read_buf_unit),
      .dec_valid_o       (dec_valid),
      .dec_tag_o         (dec_tag),
      .dec_status_o      (dec_status),
      .dec_read_o        (dec_read),
      .dec_write_o       (dec_write),
      .dec_trim_o        (dec_trim),
      .dec_flush_o       (dec_flush),
      .dec_part_o        (dec_part),
      .dec_lba_o         (dec_lba),
      .dec_units_o       (dec_units)
  );

  // Tag table
  logic zero_done;
  logic [TagWidth-1:0] zero_done_tag;
  logic lost;
  logic [TagWidth-1:0] lost_tag;
  logic flush_done;
  logic [TagWidth-1:0] flush_done_tag;
  logic comp_valid;
  logic [TagWidth-1:0] comp_tag;
  logic [15:0] comp_cid;
  status_e comp_status;
  logic comp_pop;
  logic dec_counted;
  logic [UnitCountWidth-1:0] dec_count;
  logic [NumTags-1:0] tags_rd_busy;

  assign dec_counted = dec_read || dec_write || dec_trim;
  assign dec_count   = dec_trim ? UnitCountWidth'(1) : dec_units;

  mw_cmd_tags u_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dec_valid_i       (dec_valid),
      .dec_tag_i         (dec_tag),
      .dec_status_i      (dec_status),
      .dec_counted_i     (dec_counted),
      .dec_read_i        (dec_read),
      .dec_count_i       (dec_count),
      .rd_done_i         (rd_done_i),
      .rd_done_valid_i   (rd_done_valid_i),
      .alloc_done_i      (alloc_done_i),
      .alloc_done_valid_i(alloc_done_valid_i),
      .upd_done_i        (upd_done_i),
      .upd_done_valid_i  (upd_done_valid_i),
      .zero_done_i       (zero_done),
      .zero_done_tag_i   (zero_done_tag),
      .lost_i            (lost),
      .lost_tag_i        (lost_tag),
      .flush_done_i      (flush_done),
      .flush_done_tag_i  (flush_done_tag),
      .ram_req_o         (cp_ram_req),
      .ram_tag_o         (cp_ram_tag),
      .ram_gnt_i         (cp_ram_gnt),
      .ram_rdata_i       (ram_rdata),
      .comp_valid_o      (comp_valid),
      .comp_tag_o        (comp_tag),
      .comp_cid_o        (comp_cid),
      .comp_status_o     (comp_status),
      .comp_pop_i        (comp_pop),
      .tag_free_i        (tag_free),
      .tag_free_tag_i    (tag_free_tag),
      .rd_busy_o         (tags_rd_busy)
  );

  // The read stage looks up a READ's first unit in its decode cycle, one cycle
  // before the decode register shows the READ busy and two before the tag
  // table does. That cycle needs no cover, because a relocation that the
  // lookup misses reaches the map cache after it, and GC sees the count
  // change only after the update has passed mw_upd and mw_blk.
  logic [NumTags-1:0] read_staged;

  always_comb begin
    read_staged = '0;
    read_staged[dec_tag] = dec_read;
  end

  assign rd_busy_o = tags_rd_busy | read_staged;

  // Reads
  logic zero_valid;
  logic [TagWidth-1:0] zero_tag;
  logic [AddrWidth-13:0] zero_unit;
  logic zero_pop;

  mw_cmd_read u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_base_i     (lookup_base_q),
      .dec_read_i        (read_valid),
      .dec_tag_i         (read_tag),
      .dec_units_i       (read_units),
      .dec_lookups_i     (read_lookups),
      .dec_lookup_addr_i (read_lookup_addr),
      .dec_buf_unit_i    (read_buf_unit),
      .ram_req_o         (rd_ram_req),
      .ram_tag_o         (rd_ram_tag),
      .ram_gnt_i         (rd_ram_gnt),
      .ram_rdata_i       (ram_rdata),
      .lookup_req_o      (lookup_req_o),
      .lookup_valid_o    (lookup_valid_o),
      .lookup_ready_i    (lookup_ready_i),
      .lookup_rsp_i      (lookup_rsp_i),
      .lookup_rsp_valid_i(lookup_rsp_valid_i),
      .rd_req_o          (rd_req_o),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .zero_valid_o      (zero_valid),
      .zero_tag_o        (zero_tag),
      .zero_unit_o       (zero_unit),
      .zero_pop_i        (zero_pop),
      .lost_o            (lost),
      .lost_tag_o        (lost_tag)
  );

  // Writes and trims
  mw_cmd_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .pwr_fail_i      (pwr_fail_i),
      .dec_write_i     (dec_write),
      .dec_trim_i      (dec_trim),
      .dec_tag_i       (dec_tag),
      .dec_part_i      (dec_part),
      .dec_lba_i       (dec_lba),
      .dec_units_i     (dec_units),
      .tag_free_i      (tag_free),
      .tag_free_tag_i  (tag_free_tag),
      .ram_req_o       (wt_ram_req),
      .ram_tag_o       (wt_ram_tag),
      .ram_gnt_i       (wt_ram_gnt),
      .ram_rdata_i     (ram_rdata),
      .wr_unit_o       (wr_unit_o),
      .wr_unit_valid_o (wr_unit_valid_o),
      .wr_unit_ready_i (wr_unit_ready_i),
      .trim_req_o      (trim_req_o),
      .trim_req_valid_o(trim_req_valid_o),
      .trim_req_ready_i(trim_req_ready_i)
  );

  // Flush barrier
  mw_cmd_flush u_flush (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_wt_i      (dec_write || dec_trim),
      .dec_flush_i   (dec_flush),
      .dec_tag_i     (dec_tag),
      .tag_free_i    (tag_free),
      .tag_free_tag_i(tag_free_tag),
      .flush_req_o   (flush_req_o),
      .jrnl_head_i   (jrnl_head_i),
      .jrnl_durable_i(jrnl_durable_i),
      .done_o        (flush_done),
      .done_tag_o    (flush_done_tag)
  );

  // Completion ring and zero fill
  mw_cmd_cq u_cq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .doorbell_i     (doorbell_i),
      .sq_head_i      (sq_head_o),
      .cq_tail_o      (cq_tail_o),
      .cq_event_o     (cq_event_o),
      .comp_valid_i   (comp_valid),
      .comp_tag_i     (comp_tag),
      .comp_cid_i     (comp_cid),
      .comp_status_i  (comp_status),
      .comp_pop_o     (comp_pop),
      .zero_valid_i   (zero_valid),
      .zero_tag_i     (zero_tag),
      .zero_unit_i    (zero_unit),
      .zero_pop_o     (zero_pop),
      .aw_o           (axi_req_o.aw),
      .aw_valid_o     (axi_req_o.aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_o            (axi_req_o.w),
      .w_valid_o      (axi_req_o.w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_i            (axi_rsp_i.b),
      .b_valid_i      (axi_rsp_i.b_valid && accept_q),
      .tag_free_o     (tag_free),
      .tag_free_tag_o (tag_free_tag),
      .zero_done_o    (zero_done),
      .zero_done_tag_o(zero_done_tag)
  );

  `MW_ASSERT(OneReadPortUser, $countones({rd_ram_gnt, cp_ram_gnt, wt_ram_gnt}) <= 1)
  `MW_ASSERT(ContextNotOverwrittenWhileRead, (ram_we && ram_re) |-> (ram_waddr != ram_raddr))
  `MW_ASSERT(NoResponseBeforeAccept, (axi_rsp_i.r_valid || axi_rsp_i.b_valid) |-> accept_q)
  `MW_ASSERT_KNOWN(CqEventKnown, cq_event_o)
  `MW_ASSERT_KNOWN(FlushReqKnown, flush_req_o)

endmodule
