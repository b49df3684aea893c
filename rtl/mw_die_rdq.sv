// Read queue and read slot of one die

module mw_die_rdq
  import mw_pkg::*;
#(
    parameter int unsigned Groups   = 4,
    parameter int unsigned GcGroups = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   ChWidth-1:0] ch_i,
    input logic [  DieWidth-1:0] die_i,
    input logic [RetryWidth-1:0] retry_max_i,

    // Enqueue, host and GC apart
    input  logic    push_i,
    input  rd_req_t push_req_i,
    output logic    full_o,
    input  logic    gc_push_i,
    input  rd_req_t gc_push_req_i,
    output logic    gc_full_o,

    // Next READ of this die
    output logic                         issue_valid_o,
    output logic                         issue_gc_o,
    output logic [       BlockWidth-1:0] issue_block_o,
    output logic [        PageWidth-1:0] issue_page_o,
    output logic [       PlaneWidth-1:0] issue_plane_o,
    output logic [       RetryWidth-1:0] issue_retry_o,
    output logic                         issue_oob_only_o,
    output logic [        UnitWidth-1:0] issue_first_o,
    output logic [UnitsPerPlanePage-1:0] issue_rest_o,
    output logic [        AddrWidth-1:0] issue_addr_o,
    input  logic                         issue_i,

    // Unit beats of the READ at the controller
    input  logic      [UnitWidth-1:0] unit_sel_i,
    output die_unit_t                 unit_o,

    // Controller responses
    input  logic       runit_valid_i,
    input  die_runit_t runit_i,
    input  logic       rsp_valid_i,
    output logic       done_valid_o,
    output rd_done_t   done_o,
    output logic       busy_o
);

  `include "mw_assert.svh"

  function automatic logic [UnitWidth-1:0] lowest(input logic [UnitsPerPlanePage-1:0] mask);
    logic [UnitWidth-1:0] index;
    index = '0;
    for (int u = UnitsPerPlanePage - 1; u >= 0; u--) begin
      if (mask[u]) begin
        index = UnitWidth'(u);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting groups, one plane page each
  // ---------------------------------------------------------------------------

  logic                                 host_valid;
  die_rd_key_t                          host_key;
  logic         [UnitsPerPlanePage-1:0] host_mask;
  die_rd_unit_t [UnitsPerPlanePage-1:0] host_unit;
  logic                                 host_pop;
  logic                                 gc_valid;
  die_rd_key_t                          gc_key;
  logic         [UnitsPerPlanePage-1:0] gc_mask;
  die_rd_unit_t [UnitsPerPlanePage-1:0] gc_unit;
  logic                                 gc_pop;

  mw_die_rdgrp #(
      .Groups(Groups)
  ) u_host (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_req_i  (push_req_i),
      .full_o      (full_o),
      .head_valid_o(host_valid),
      .head_key_o  (host_key),
      .head_mask_o (host_mask),
      .head_unit_o (host_unit),
      .pop_i       (host_pop)
  );

  mw_die_rdgrp #(
      .Groups   (GcGroups),
      .HoldFresh(1'b1)
  ) u_gc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (gc_push_i),
      .push_req_i  (gc_push_req_i),
      .full_o      (gc_full_o),
      .head_valid_o(gc_valid),
      .head_key_o  (gc_key),
      .head_mask_o (gc_mask),
      .head_unit_o (gc_unit),
      .pop_i       (gc_pop)
  );

  // Host groups go first whenever the read slot frees
  die_rd_key_t                          next_key;
  logic         [UnitsPerPlanePage-1:0] next_mask;
  die_rd_unit_t [UnitsPerPlanePage-1:0] next_unit;
  logic                                 next_gc;

  assign next_gc   = !host_valid;
  assign next_key  = host_valid ? host_key : gc_key;
  assign next_mask = host_valid ? host_mask : gc_mask;
  assign next_unit = host_valid ? host_unit : gc_unit;

  // ---------------------------------------------------------------------------
  // Read slot: the READ at the controller and its retries
  // ---------------------------------------------------------------------------

  logic ctx_valid_q;
  logic ctx_out_q;
  logic ctx_gc_q;
  die_rd_key_t ctx_key_q;
  die_rd_unit_t ctx_unit_q[UnitsPerPlanePage];
  logic [RetryWidth-1:0] ctx_level_q;
  logic [UnitsPerPlanePage-1:0] ctx_retry_q;
  logic [UnitsPerPlanePage-1:0] retry_next;
  logic retry_pending;
  logic take_group;
  logic group_pop;
  logic runit_fail;
  logic runit_final;

  assign retry_pending = ctx_valid_q && !ctx_out_q && (ctx_retry_q != '0);
  assign take_group = !ctx_valid_q && (host_valid || gc_valid);
  assign group_pop = issue_i && !retry_pending;
  assign host_pop = group_pop && host_valid;
  assign gc_pop = group_pop && !host_valid;
  assign busy_o = ctx_out_q;

  // Present a retry ahead of the waiting groups
  always_comb begin
    logic [UnitsPerPlanePage-1:0] mask;
    die_rd_key_t key;
    mask = retry_pending ? ctx_retry_q : next_mask;
    key = retry_pending ? ctx_key_q : next_key;
    issue_valid_o = retry_pending || take_group;
    issue_gc_o = retry_pending ? ctx_gc_q : next_gc;
    issue_block_o = key.block;
    issue_page_o = key.page;
    issue_plane_o = key.plane;
    issue_oob_only_o = key.oob_only;
    issue_retry_o = retry_pending ? ctx_level_q : '0;
    issue_first_o = lowest(mask);
    issue_rest_o = mask & ~(UnitsPerPlanePage'(1) << issue_first_o);
    issue_addr_o = retry_pending ? ctx_unit_q[issue_first_o].addr : next_unit[issue_first_o].addr;
  end

  // Judge each read unit. A failed unit goes to the next retry level while
  // levels remain, otherwise it completes with an error.
  assign runit_fail  = runit_valid_i && (runit_i.status != DieOk);
  assign runit_final = runit_valid_i && (!runit_fail || (ctx_level_q >= retry_max_i));

  always_comb begin
    retry_next = ctx_retry_q;
    if (issue_i && retry_pending) begin
      retry_next = '0;
    end
    if (runit_fail && !runit_final) begin
      retry_next[runit_i.unit] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i && !retry_pending) begin
      ctx_key_q <= next_key;
      ctx_gc_q  <= next_gc;
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        ctx_unit_q[u] <= next_unit[u];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_out_q   <= 1'b0;
      ctx_level_q <= '0;
      ctx_retry_q <= '0;
    end else begin
      ctx_retry_q <= retry_next;
      if (issue_i) begin
        ctx_valid_q <= 1'b1;
        ctx_out_q   <= 1'b1;
        if (!retry_pending) begin
          ctx_level_q <= '0;
        end
      end
      if (rsp_valid_i) begin
        ctx_out_q <= 1'b0;
        if (retry_next == '0) begin
          ctx_valid_q <= 1'b0;
        end else begin
          ctx_level_q <= ctx_level_q + 1'b1;
        end
      end
    end
  end

  // Unit beat for the unit channel
  always_comb begin
    unit_o       = '0;
    unit_o.plane = ctx_key_q.plane;
    unit_o.unit  = unit_sel_i;
    unit_o.addr  = ctx_unit_q[unit_sel_i].addr;
  end

  // Completion of one read unit
  always_comb begin
    done_valid_o     = runit_final;
    done_o           = '0;
    done_o.src       = ctx_unit_q[runit_i.unit].src;
    done_o.tag       = ctx_unit_q[runit_i.unit].tag;
    done_o.ppa.block = ctx_key_q.block;
    done_o.ppa.page  = ctx_key_q.page;
    done_o.ppa.ch    = ch_i;
    done_o.ppa.die   = die_i;
    done_o.ppa.plane = ctx_key_q.plane;
    done_o.ppa.unit  = runit_i.unit;
    done_o.err       = runit_fail;
    done_o.oob       = runit_i.oob;
    done_o.addr      = ctx_unit_q[runit_i.unit].addr;
  end

  // The tag was used for routing
  logic unused_route;
  assign unused_route = ^runit_i.tag;

  `MW_ASSERT(a_issue_valid, !(issue_i && !issue_valid_o))
  `MW_ASSERT(a_runit_outstanding, !(runit_valid_i && !ctx_out_q))
  `MW_ASSERT(a_rsp_outstanding, !(rsp_valid_i && !ctx_out_q))
  `MW_ASSERT(a_runit_plane, !(runit_valid_i && (runit_i.plane != ctx_key_q.plane)))
  `MW_ASSERT(a_level_bound, !(ctx_valid_q && (ctx_level_q > retry_max_i)))
  `MW_ASSERT(a_gc_push_source, gc_push_i |-> (gc_push_req_i.src inside {RdSrcGc, RdSrcMount}))
  `MW_ASSERT(a_host_first, (group_pop && host_valid) |-> !issue_gc_o)
  `MW_COVER(c_gc_behind_host, issue_i && !retry_pending && host_valid && gc_valid)

endmodule
