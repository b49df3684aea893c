// Superblock bucket and free lists

module mw_blk_lists
  import mw_pkg::*;
#(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // List operations
    input  logic                          op_valid_i,
    input  blk_list_op_t                  op_i,
    output logic         [CountWidth-1:0] count_o,
    output logic                          busy_o,

    // Free list head
    input  logic                          free_part_i,
    output logic [SbWidth-1:0]            free_head_o,
    output logic                          free_empty_o,
    output logic [        1:0][SbWidth:0] free_count_o,

    // Lowest non-empty bucket
    input  logic               victim_part_i,
    output logic [SbWidth-1:0] victim_head_o,
    output logic               victim_empty_o
);

  `include "mw_assert.svh"

  typedef struct packed {
    blk_list_t          list;
    logic [SbWidth-1:0] sb;
  } prev_t;

  localparam int unsigned PrevWidth = $bits(prev_t);

  // ---------------------------------------------------------------------------
  // Link RAMs
  // ---------------------------------------------------------------------------

  // Links, one list per entry at most
  logic                prev_we;
  logic  [SbWidth-1:0] prev_waddr;
  prev_t               prev_wdata;
  logic                next_we;
  logic  [SbWidth-1:0] next_waddr;
  logic  [SbWidth-1:0] next_wdata;
  logic                link_re;
  logic  [SbWidth-1:0] link_raddr;
  prev_t               prev_rdata;
  logic  [SbWidth-1:0] next_rdata;

  mw_ram_1r1w #(
      .Depth(MaxSuperblocks),
      .Width(PrevWidth)
  ) u_prev (
      .clk_i  (clk_i),
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(prev_rdata)
  );

  mw_ram_1r1w #(
      .Depth(MaxSuperblocks),
      .Width(SbWidth)
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(next_rdata)
  );

  // ---------------------------------------------------------------------------
  // List heads, tails and masks
  // ---------------------------------------------------------------------------

  logic [            1:0][NumBuckets-1:0][SbWidth-1:0] bucket_head_q;
  logic [            1:0][NumBuckets-1:0][SbWidth-1:0] bucket_tail_q;
  logic [            1:0][NumBuckets-1:0]              bucket_mask_q;
  logic [            1:0][   SbWidth-1:0]              free_head_q;
  logic [            1:0][   SbWidth-1:0]              free_tail_q;
  logic [            1:0][     SbWidth:0]              free_count_q;
  logic [BucketWidth-1:0]                              victim_bucket;

  function automatic logic [SbWidth-1:0] head_of(
      input blk_list_t list, input logic [1:0][NumBuckets-1:0][SbWidth-1:0] bucket_head,
      input logic [1:0][SbWidth-1:0] free_head);
    return list.bucket_list ? bucket_head[list.part][list.bucket] : free_head[list.part];
  endfunction

  // Find the lowest non-empty bucket
  always_comb begin
    victim_bucket = '0;
    for (int k = NumBuckets - 1; k >= 0; k--) begin
      if (bucket_mask_q[victim_part_i][k]) begin
        victim_bucket = BucketWidth'(k);
      end
    end
  end

  assign free_head_o    = free_head_q[free_part_i];
  assign free_empty_o   = (free_count_q[free_part_i] == '0);
  assign free_count_o   = free_count_q;
  assign victim_head_o  = bucket_head_q[victim_part_i][victim_bucket];
  assign victim_empty_o = (bucket_mask_q[victim_part_i] == '0);

  // ---------------------------------------------------------------------------
  // List engine
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ListIdle,
    ListUnlink,
    ListInsert
  } list_state_e;

  list_state_e  list_state_q;
  blk_list_op_t list_op_q;
  blk_list_op_t list_head;
  logic         list_empty;
  logic         list_full;
  logic         list_pop;

  mw_fifo #(
      .T    (blk_list_op_t),
      .Depth(Depth)
  ) u_list_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (op_valid_i),
      .data_i (op_i),
      .pop_i  (list_pop),
      .data_o (list_head),
      .empty_o(list_empty),
      .full_o (list_full),
      .count_o(count_o)
  );

  assign list_pop = (list_state_q == ListIdle) && !list_empty;
  assign busy_o   = (list_state_q != ListIdle);

  // Decode the operation in flight
  blk_list_t               insert_target;
  logic      [SbWidth-1:0] insert_sb;
  blk_list_t               unlink_list;
  logic                    unlink_is_head;
  logic                    unlink_is_tail;
  logic                    do_insert;
  logic                    do_unlink;
  logic      [SbWidth-1:0] insert_tail;
  logic                    insert_empty;

  assign do_unlink = (list_state_q == ListUnlink);
  assign do_insert = (list_state_q == ListInsert) ||
                     (list_pop && !list_head.remove && list_head.insert);
  assign insert_target = (list_state_q == ListInsert) ? list_op_q.target : list_head.target;
  assign insert_sb = (list_state_q == ListInsert) ? list_op_q.sb : list_head.sb;

  always_comb begin
    unlink_list = prev_rdata.list;
    unlink_is_head = (head_of(unlink_list, bucket_head_q, free_head_q) == list_op_q.sb);
    unlink_is_tail = (unlink_list.bucket_list ?
                      bucket_tail_q[unlink_list.part][unlink_list.bucket] :
                      free_tail_q[unlink_list.part]) == list_op_q.sb;
    insert_tail    = insert_target.bucket_list ?
                     bucket_tail_q[insert_target.part][insert_target.bucket] :
                     free_tail_q[insert_target.part];
    insert_empty   = insert_target.bucket_list ?
                     !bucket_mask_q[insert_target.part][insert_target.bucket] :
                     (free_count_q[insert_target.part] == '0);
  end

  // Drive link reads and writes
  always_comb begin
    link_re    = list_pop && list_head.remove;
    link_raddr = list_head.sb;
    prev_we    = 1'b0;
    prev_waddr = next_rdata;
    prev_wdata = '{list: unlink_list, sb: prev_rdata.sb};
    next_we    = 1'b0;
    next_waddr = prev_rdata.sb;
    next_wdata = next_rdata;
    if (do_unlink) begin
      prev_we = !unlink_is_tail;
      next_we = !unlink_is_head;
    end else if (do_insert) begin
      prev_we    = 1'b1;
      prev_waddr = insert_sb;
      prev_wdata = '{list: insert_target, sb: insert_tail};
      next_we    = !insert_empty;
      next_waddr = insert_tail;
      next_wdata = insert_sb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_state_q  <= ListIdle;
      list_op_q     <= '0;
      bucket_head_q <= '0;
      bucket_tail_q <= '0;
      bucket_mask_q <= '0;
      free_head_q   <= '0;
      free_tail_q   <= '0;
      free_count_q  <= '0;
    end else begin
      unique case (list_state_q)
        ListIdle: begin
          if (list_pop) begin
            list_op_q <= list_head;
            if (list_head.remove) begin
              list_state_q <= ListUnlink;
            end
          end
        end
        ListUnlink: begin
          list_state_q <= list_op_q.insert ? ListInsert : ListIdle;
        end
        default: begin
          list_state_q <= ListIdle;
        end
      endcase

      // Unlink from the list recorded with the entry
      if (do_unlink) begin
        if (unlink_list.bucket_list) begin
          if (unlink_is_head) begin
            bucket_head_q[unlink_list.part][unlink_list.bucket] <= next_rdata;
          end
          if (unlink_is_tail) begin
            bucket_tail_q[unlink_list.part][unlink_list.bucket] <= prev_rdata.sb;
          end
          if (unlink_is_head && unlink_is_tail) begin
            bucket_mask_q[unlink_list.part][unlink_list.bucket] <= 1'b0;
          end
        end else begin
          if (unlink_is_head) begin
            free_head_q[unlink_list.part] <= next_rdata;
          end
          if (unlink_is_tail) begin
            free_tail_q[unlink_list.part] <= prev_rdata.sb;
          end
          free_count_q[unlink_list.part] <= free_count_q[unlink_list.part] - 1'b1;
        end
      end

      // Insert at the tail
      if (do_insert) begin
        if (insert_target.bucket_list) begin
          if (insert_empty) begin
            bucket_head_q[insert_target.part][insert_target.bucket] <= insert_sb;
          end
          bucket_tail_q[insert_target.part][insert_target.bucket] <= insert_sb;
          bucket_mask_q[insert_target.part][insert_target.bucket] <= 1'b1;
        end else begin
          if (insert_empty) begin
            free_head_q[insert_target.part] <= insert_sb;
          end
          free_tail_q[insert_target.part]  <= insert_sb;
          free_count_q[insert_target.part] <= free_count_q[insert_target.part] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_list_fifo_room, op_valid_i |-> !list_full)
  `MW_ASSERT(a_links_not_written_when_read, !(link_re && (prev_we || next_we)))
  `MW_ASSERT(
      a_unlink_listed,
      do_unlink |-> (unlink_list.bucket_list ? bucket_mask_q[unlink_list.part][unlink_list.bucket] : (free_count_q[unlink_list.part] != '0)))
  `MW_ASSERT(a_unlink_kind,
             do_unlink |-> list_op_q.remove && (unlink_list.bucket_list == list_op_q.from_bucket))
  `MW_ASSERT(a_unlink_single,
             do_unlink && unlink_is_head && !unlink_is_tail |-> (next_rdata != list_op_q.sb))
  `MW_ASSERT(a_free_one_entry, (free_count_q[0] == 1) |-> (free_head_q[0] == free_tail_q[0]))
  `MW_ASSERT(a_free_one_entry_1, (free_count_q[1] == 1) |-> (free_head_q[1] == free_tail_q[1]))
  `MW_ASSERT(a_free_bound, (free_count_q[0] + free_count_q[1]) <= (SbWidth + 1)'(MaxSuperblocks))

endmodule
