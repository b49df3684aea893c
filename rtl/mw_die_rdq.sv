// Read queue and read slot of one die

module mw_die_rdq
  import mw_pkg::*;
#(
    parameter int unsigned Groups = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   ChWidth-1:0] ch_i,
    input logic [  DieWidth-1:0] die_i,
    input logic [RetryWidth-1:0] retry_max_i,

    // Enqueue
    input  logic    push_i,
    input  rd_req_t push_req_i,
    output logic    full_o,

    // Next READ of this die
    output logic                         issue_valid_o,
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

  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned GroupCountWidth = $clog2(Groups + 1);

  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0]  page;
    logic [PlaneWidth-1:0] plane;
    logic                  oob_only;
  } page_key_t;

  typedef struct packed {
    rd_src_e               src;
    logic [OpTagWidth-1:0] tag;
    logic [AddrWidth-1:0]  addr;
  } unit_entry_t;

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

  page_key_t group_key_q[Groups];
  logic [UnitsPerPlanePage-1:0] group_mask_q[Groups];
  unit_entry_t group_unit_q[Groups][UnitsPerPlanePage];
  logic [GroupWidth-1:0] head_q;
  logic [GroupWidth-1:0] tail_q;
  logic [GroupCountWidth-1:0] count_q;
  logic [Groups-1:0] group_live;

  page_key_t push_key;
  unit_entry_t push_entry;
  logic [UnitWidth-1:0] push_unit;
  logic [Groups-1:0] merge_hit;
  logic merge_any;
  logic [GroupWidth-1:0] merge_index;
  logic [GroupWidth-1:0] write_index;
  logic group_pop;

  function automatic logic [GroupWidth-1:0] next_group(input logic [GroupWidth-1:0] index);
    return (index == GroupWidth'(Groups - 1)) ? '0 : index + 1'b1;
  endfunction

  assign push_key = '{
          block: push_req_i.ppa.block,
          page: push_req_i.ppa.page,
          plane: push_req_i.ppa.plane,
          oob_only: push_req_i.oob_only
      };
  assign push_unit = push_req_i.ppa.unit;
  assign push_entry = '{src: push_req_i.src, tag: push_req_i.tag, addr: push_req_i.addr};

  // Mark the occupied group slots
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [GroupWidth:0] offset;
      offset = (GroupWidth + 1)'(g) - (GroupWidth + 1)'(head_q);
      if (offset[GroupWidth]) begin
        offset = offset + (GroupWidth + 1)'(Groups);
      end
      group_live[g] = (offset < (GroupWidth + 1)'(count_q));
    end
  end

  // Find a waiting group of the same plane page without this unit. The head
  // group leaving in this cycle takes no new unit.
  always_comb begin
    merge_any   = 1'b0;
    merge_index = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      merge_hit[g] = group_live[g] && (group_key_q[g] == push_key) &&
                     !group_mask_q[g][push_unit] &&
                     !(group_pop && (GroupWidth'(g) == head_q));
      if (merge_hit[g]) begin
        merge_any   = 1'b1;
        merge_index = GroupWidth'(g);
      end
    end
  end

  assign write_index = merge_any ? merge_index : tail_q;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      group_unit_q[write_index][push_unit] <= push_entry;
      if (!merge_any) begin
        group_key_q[write_index] <= push_key;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < Groups; g++) begin
        group_mask_q[g] <= '0;
      end
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        if (merge_any) begin
          group_mask_q[write_index][push_unit] <= 1'b1;
        end else begin
          group_mask_q[write_index] <= UnitsPerPlanePage'(1) << push_unit;
          tail_q <= next_group(tail_q);
        end
      end
      if (group_pop) begin
        head_q <= next_group(head_q);
      end
      count_q <= count_q + GroupCountWidth'(push_i && !merge_any) - GroupCountWidth'(group_pop);
    end
  end

  assign full_o = (count_q == GroupCountWidth'(Groups));

  // ---------------------------------------------------------------------------
  // Read slot: the READ at the controller and its retries
  // ---------------------------------------------------------------------------

  logic ctx_valid_q;
  logic ctx_out_q;
  page_key_t ctx_key_q;
  unit_entry_t ctx_unit_q[UnitsPerPlanePage];
  logic [RetryWidth-1:0] ctx_level_q;
  logic [UnitsPerPlanePage-1:0] ctx_retry_q;
  logic [UnitsPerPlanePage-1:0] retry_next;
  logic retry_pending;
  logic take_group;
  logic runit_fail;
  logic runit_final;

  assign retry_pending = ctx_valid_q && !ctx_out_q && (ctx_retry_q != '0);
  assign take_group = !ctx_valid_q && (count_q != '0);
  assign group_pop = issue_i && !retry_pending;
  assign busy_o = ctx_out_q;

  // Present a retry ahead of the waiting groups
  always_comb begin
    logic [UnitsPerPlanePage-1:0] mask;
    page_key_t key;
    mask = retry_pending ? ctx_retry_q : group_mask_q[head_q];
    key = retry_pending ? ctx_key_q : group_key_q[head_q];
    issue_valid_o = retry_pending || take_group;
    issue_block_o = key.block;
    issue_page_o = key.page;
    issue_plane_o = key.plane;
    issue_oob_only_o = key.oob_only;
    issue_retry_o = retry_pending ? ctx_level_q : '0;
    issue_first_o = lowest(mask);
    issue_rest_o = mask & ~(UnitsPerPlanePage'(1) << issue_first_o);
    issue_addr_o     = retry_pending ? ctx_unit_q[issue_first_o].addr :
                                       group_unit_q[head_q][issue_first_o].addr;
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
      ctx_key_q <= group_key_q[head_q];
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        ctx_unit_q[u] <= group_unit_q[head_q][u];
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

  // Channel and die were used for routing
  logic unused_route;
  assign unused_route = ^{push_req_i.ppa.ch, push_req_i.ppa.die, runit_i.tag};

  `MW_ASSERT(a_push_room, !(push_i && full_o && !merge_any))
  `MW_ASSERT(a_issue_valid, !(issue_i && !issue_valid_o))
  `MW_ASSERT(a_runit_outstanding, !(runit_valid_i && !ctx_out_q))
  `MW_ASSERT(a_rsp_outstanding, !(rsp_valid_i && !ctx_out_q))
  `MW_ASSERT(a_runit_plane, !(runit_valid_i && (runit_i.plane != ctx_key_q.plane)))
  `MW_ASSERT(a_level_bound, !(ctx_valid_q && (ctx_level_q > retry_max_i)))
  `MW_ASSERT(a_count_bound, count_q <= GroupCountWidth'(Groups))

endmodule
