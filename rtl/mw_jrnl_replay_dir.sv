// Replay directory lookups

module mw_jrnl_replay_dir
  import mw_pkg::*;
#(
    parameter int unsigned AnsDepth = 24
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups of the walk: table labels, then journal units
    input  logic          walk_want_i,
    input  replay_owner_e walk_owner_i,
    input  dir_req_t      walk_req_i,
    output logic          walk_fire_o,

    // Lookups of the record effects
    input  dir_req_t rec_req_i,
    input  logic     rec_want_i,
    output logic     rec_fire_o,

    // Recovery directory
    output dir_req_t dir_req_o,
    output logic     dir_req_valid_o,
    input  logic     dir_req_ready_i,
    input  dir_rsp_t dir_rsp_i,
    input  logic     dir_rsp_valid_i,

    // Answers in request order, each with its owner
    output replay_answer_t answer_o,
    output logic           answer_valid_o,
    input  logic           answer_pop_i,
    output logic           idle_o
);

  `include "mw_assert.svh"

  localparam int unsigned AnsCountWidth = $clog2(AnsDepth + 1);

  logic                     walk_valid;
  logic                     rec_valid;
  logic                     dir_fire;
  logic [AnsCountWidth-1:0] reserved_q;
  logic                     dir_room;
  logic                     rec_waiting_q;

  // A record lookup that is already offered keeps the port until it is taken
  assign dir_room        = (reserved_q < AnsCountWidth'(AnsDepth));
  assign walk_valid      = walk_want_i && !rec_waiting_q;
  assign rec_valid       = rec_want_i && !walk_valid;
  assign dir_req_o       = walk_valid ? walk_req_i : rec_req_i;
  assign dir_req_valid_o = dir_room && (walk_valid || rec_valid);
  assign dir_fire        = dir_req_valid_o && dir_req_ready_i;
  assign rec_fire_o      = dir_fire && !walk_valid;
  assign walk_fire_o     = dir_fire && walk_valid;

  replay_owner_e                     owner;
  replay_owner_e                     owner_head;
  logic                              owner_empty;
  logic                              owner_full;
  logic          [AnsCountWidth-1:0] owner_count;
  logic                              answer_empty;
  logic                              answer_full;
  logic          [AnsCountWidth-1:0] answer_count;

  assign owner = walk_valid ? walk_owner_i : ReplayOwnRecord;

  // Owners of the answers in flight, and the answers themselves
  mw_fifo #(
      .T    (replay_owner_e),
      .Depth(AnsDepth)
  ) u_owner_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dir_fire),
      .data_i (owner),
      .pop_i  (dir_rsp_valid_i),
      .data_o (owner_head),
      .empty_o(owner_empty),
      .full_o (owner_full),
      .count_o(owner_count)
  );

  mw_fifo_ram #(
      .T    (replay_answer_t),
      .Depth(AnsDepth)
  ) u_answer_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dir_rsp_valid_i),
      .data_i ('{owner: owner_head, rsp: dir_rsp_i}),
      .pop_i  (answer_pop_i),
      .data_o (answer_o),
      .empty_o(answer_empty),
      .full_o (answer_full),
      .count_o(answer_count)
  );

  assign answer_valid_o = !answer_empty;
  assign idle_o = (reserved_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      rec_waiting_q <= 1'b0;
    end else begin
      reserved_q    <= reserved_q + AnsCountWidth'(dir_fire) - AnsCountWidth'(answer_pop_i);
      rec_waiting_q <= dir_req_valid_o && !dir_req_ready_i && !walk_valid;
    end
  end

  `MW_ASSERT_HANDSHAKE(a_dir_hs, dir_req_valid_o, dir_req_ready_i, dir_req_o)
  `MW_ASSERT(a_answer_room, dir_rsp_valid_i |-> !answer_full && !owner_empty)
  `MW_ASSERT(a_owner_room, dir_fire |-> !owner_full)
  `MW_ASSERT(a_owners_match,
             ({1'b0, owner_count} + {1'b0, answer_count}) == (AnsCountWidth + 1)'(reserved_q))
  `MW_ASSERT(a_answers_reserved, reserved_q <= AnsCountWidth'(AnsDepth))
  `MW_ASSERT(a_pop_valid, answer_pop_i |-> !answer_empty)

endmodule
