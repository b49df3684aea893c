// Waiting read groups of one die

module mw_die_rdgrp
  import mw_pkg::*;
#(
    parameter int unsigned Groups = 4,
    parameter bit HoldFresh = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Enqueue
    input  logic    push_i,
    input  rd_req_t push_req_i,
    output logic    full_o,

    // Oldest group
    output logic                                 head_valid_o,
    output die_rd_key_t                          head_key_o,
    output logic         [UnitsPerPlanePage-1:0] head_mask_o,
    output die_rd_unit_t [UnitsPerPlanePage-1:0] head_unit_o,
    input  logic                                 pop_i
);

  `include "mw_assert.svh"

  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned GroupCountWidth = $clog2(Groups + 1);

  die_rd_key_t group_key_q[Groups];
  logic [UnitsPerPlanePage-1:0] group_mask_q[Groups];
  die_rd_unit_t group_unit_q[Groups][UnitsPerPlanePage];
  logic [GroupWidth-1:0] head_q;
  logic [GroupWidth-1:0] tail_q;
  logic [GroupCountWidth-1:0] count_q;
  logic [Groups-1:0] group_live;

  die_rd_key_t push_key;
  die_rd_unit_t push_entry;
  logic [UnitWidth-1:0] push_unit;
  logic [Groups-1:0] merge_hit;
  logic merge_any;
  logic [GroupWidth-1:0] merge_index;
  logic [GroupWidth-1:0] write_index;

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
                     !group_mask_q[g][push_unit] && !(pop_i && (GroupWidth'(g) == head_q));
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
      if (pop_i) begin
        head_q <= next_group(head_q);
      end
      count_q <= count_q + GroupCountWidth'(push_i && !merge_any) - GroupCountWidth'(pop_i);
    end
  end

  assign full_o = (count_q == GroupCountWidth'(Groups));
  // With HoldFresh a group that took a unit in the last cycle waits one more
  // cycle, so units of one plane page sent back to back leave as one READ.
  logic pushed_q;
  logic [GroupWidth-1:0] pushed_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q       <= 1'b0;
      pushed_index_q <= '0;
    end else begin
      pushed_q       <= push_i;
      pushed_index_q <= write_index;
    end
  end

  assign head_valid_o = (count_q != '0) && !(HoldFresh && pushed_q && (pushed_index_q == head_q));
  assign head_key_o   = group_key_q[head_q];
  assign head_mask_o  = group_mask_q[head_q];

  always_comb begin
    for (int u = 0; u < UnitsPerPlanePage; u++) begin
      head_unit_o[u] = group_unit_q[head_q][u];
    end
  end

  // Channel and die were used for routing
  logic unused_route;
  assign unused_route = ^{push_req_i.ppa.ch, push_req_i.ppa.die};

  `MW_ASSERT(a_push_room, !(push_i && full_o && !merge_any))
  `MW_ASSERT(a_pop_valid, !(pop_i && !head_valid_o))
  `MW_ASSERT(a_count_bound, count_q <= GroupCountWidth'(Groups))

endmodule
