// Journal write beat buffer

module mw_jrnl_wbuf
  import mw_pkg::*;
#(
    parameter  int unsigned LaneDepth  = 32,
    localparam int unsigned CountWidth = $clog2(LaneDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Journal records of the ring
    input  logic                    rec_push_i,
    input  logic [AxiDataWidth-1:0] rec_data_i,
    input  logic                    rec_pop_i,
    input  logic                    rec_read_i,
    output logic                    rec_room_o,
    output logic [  CountWidth-1:0] rec_level_o,
    output logic [  CountWidth-1:0] rec_count_o,
    output logic                    rec_head_valid_o,

    // Checkpoint copy beats
    input  logic                    stage_push_i,
    input  logic [AxiDataWidth-1:0] stage_data_i,
    input  logic                    stage_pop_i,
    input  logic                    stage_read_i,
    output logic [  CountWidth-1:0] stage_level_o,
    output logic                    stage_head_valid_o,

    // Head of the lane that reads
    output logic [AxiDataWidth-1:0] head_o
);

  `include "mw_assert.svh"

  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneRec = 0;
  localparam int unsigned LaneStage = 1;
  localparam int unsigned PtrWidth = $clog2(LaneDepth);
  localparam int unsigned Depth = Lanes * LaneDepth;
  localparam int unsigned RamAddrWidth = $clog2(Depth);

  logic [  PtrWidth-1:0] write_q[Lanes];
  logic [  PtrWidth-1:0] read_q [Lanes];
  logic [CountWidth-1:0] level_q[Lanes];
  logic                  head_q [Lanes];
  logic [     Lanes-1:0] push;
  logic [     Lanes-1:0] pop;
  logic [     Lanes-1:0] reader;
  logic [     Lanes-1:0] fetch;

  assign pop    = {stage_pop_i, rec_pop_i};
  assign reader = {stage_read_i, rec_read_i};

  // Write port
  // Copy beats come from the R channel and cannot wait, so they write first.
  // A record that meets one waits in the hold register, and no new record is
  // taken until the hold has drained.
  logic                    hold_valid_q;
  logic [AxiDataWidth-1:0] hold_data_q;
  logic                    we;
  logic [RamAddrWidth-1:0] waddr;
  logic [AxiDataWidth-1:0] wdata;

  assign push[LaneStage] = stage_push_i;
  assign push[LaneRec]   = !stage_push_i && (hold_valid_q || rec_push_i);

  assign we    = |push;
  assign waddr = stage_push_i ? {1'b1, write_q[LaneStage]} : {1'b0, write_q[LaneRec]};
  assign wdata = stage_push_i ? stage_data_i : (hold_valid_q ? hold_data_q : rec_data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (rec_push_i && stage_push_i) begin
      hold_valid_q <= 1'b1;
    end else if (!stage_push_i) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_push_i && stage_push_i) begin
      hold_data_q <= rec_data_i;
    end
  end

  // Read port
  // Only the lane that owns the W channel reads, so a head on the read data
  // stays put while its beat waits for w_ready. A read by the other lane
  // takes the read data away, and the lane fetches its head again. Levels
  // count only words written in earlier cycles, so a fetch never reads the
  // word being written.
  logic                    re;
  logic [RamAddrWidth-1:0] raddr;
  logic [    PtrWidth-1:0] fetch_ptr[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_fetch
    assign fetch_ptr[l] = read_q[l] + PtrWidth'(head_q[l]);
    assign fetch[l] = reader[l] && (head_q[l] ? (pop[l] && (level_q[l] >= CountWidth'(2))) :
                                                (level_q[l] != '0));
  end

  assign re    = |fetch;
  assign raddr = fetch[LaneStage] ? {1'b1, fetch_ptr[LaneStage]} : {1'b0, fetch_ptr[LaneRec]};

  mw_ram_1r1w #(
      .Depth(Depth),
      .Width(AxiDataWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(head_o)
  );

  // Lane pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        write_q[l] <= '0;
        read_q[l]  <= '0;
        level_q[l] <= '0;
        head_q[l]  <= 1'b0;
      end
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (push[l]) begin
          write_q[l] <= write_q[l] + 1'b1;
        end
        if (pop[l]) begin
          read_q[l] <= read_q[l] + 1'b1;
        end
        level_q[l] <= level_q[l] + CountWidth'(push[l]) - CountWidth'(pop[l]);
        if (fetch[l]) begin
          head_q[l] <= 1'b1;
        end else if (pop[l] || re) begin
          head_q[l] <= 1'b0;
        end
      end
    end
  end

  assign rec_room_o = !hold_valid_q && (level_q[LaneRec] < CountWidth'(LaneDepth));
  assign rec_level_o = level_q[LaneRec];
  assign rec_count_o = level_q[LaneRec] + CountWidth'(hold_valid_q);
  assign rec_head_valid_o = head_q[LaneRec];
  assign stage_level_o = level_q[LaneStage];
  assign stage_head_valid_o = head_q[LaneStage];

  `MW_ASSERT(a_one_reader, !(rec_read_i && stage_read_i))
  `MW_ASSERT(a_rec_room, !(rec_push_i && !rec_room_o))
  `MW_ASSERT(a_stage_room, !(stage_push_i && (level_q[LaneStage] == CountWidth'(LaneDepth))))
  `MW_ASSERT(a_rec_pop_head, !(rec_pop_i && !head_q[LaneRec]))
  `MW_ASSERT(a_stage_pop_head, !(stage_pop_i && !head_q[LaneStage]))
  `MW_ASSERT(a_pop_reader, !((rec_pop_i && !rec_read_i) || (stage_pop_i && !stage_read_i)))
  `MW_ASSERT(a_rec_bound, level_q[LaneRec] <= CountWidth'(LaneDepth))
  `MW_ASSERT(a_stage_bound, level_q[LaneStage] <= CountWidth'(LaneDepth))
  `MW_ASSERT(a_head_known, !((head_q[LaneRec] || head_q[LaneStage]) && $isunknown(head_o)))
  `MW_COVER(c_record_held, rec_push_i && stage_push_i)

endmodule
