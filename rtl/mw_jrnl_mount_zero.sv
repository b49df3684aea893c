// Mount zero bursts

module mw_jrnl_mount_zero
  import mw_pkg::*;
#(
    parameter  int unsigned OpenMax   = 4,
    localparam int unsigned OpenWidth = $clog2(OpenMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Next burst
    input  logic                 issue_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [          7:0] len_i,
    output logic                 ready_o,
    output logic                 idle_o,

    // Write channels
    output logic [AddrWidth-1:0] aw_addr_o,
    output logic [          7:0] aw_len_o,
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic                 w_valid_o,
    output logic                 w_last_o,
    input  logic                 w_ready_i,
    input  logic                 b_valid_i
);

  `include "mw_assert.svh"

  logic                 aw_valid_q;
  logic [AddrWidth-1:0] addr_q;
  logic [          7:0] len_q;
  logic                 w_active_q;
  logic [          7:0] w_left_q;
  logic [OpenWidth-1:0] open_q;
  logic                 aw_fire;
  logic                 w_fire;

  assign aw_fire = aw_valid_q && aw_ready_i;
  assign w_fire  = w_active_q && w_ready_i;
  assign ready_o = !aw_valid_q && !w_active_q && (open_q < OpenWidth'(OpenMax));
  assign idle_o  = !aw_valid_q && !w_active_q && (open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      addr_q     <= '0;
      len_q      <= '0;
      w_active_q <= 1'b0;
      w_left_q   <= '0;
      open_q     <= '0;
    end else begin
      open_q <= open_q + OpenWidth'(aw_fire) - OpenWidth'(b_valid_i);

      // Take the next burst
      if (issue_i) begin
        aw_valid_q <= 1'b1;
        addr_q     <= addr_i;
        len_q      <= len_i;
      end

      // Send its beats once the address is taken
      if (aw_fire) begin
        aw_valid_q <= 1'b0;
        w_active_q <= 1'b1;
        w_left_q   <= len_q;
      end
      if (w_fire) begin
        w_left_q <= w_left_q - 1'b1;
        if (w_left_q == '0) begin
          w_active_q <= 1'b0;
        end
      end
    end
  end

  assign aw_addr_o  = addr_q;
  assign aw_len_o   = len_q;
  assign aw_valid_o = aw_valid_q;
  assign w_valid_o  = w_active_q;
  assign w_last_o   = (w_left_q == '0);

  `MW_ASSERT(a_issue_ready, !(issue_i && !ready_o))
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, aw_valid_o, aw_ready_i, {aw_addr_o, aw_len_o})
  `MW_ASSERT_HANDSHAKE(a_w_handshake, w_valid_o, w_ready_i, w_last_o)
  `MW_ASSERT(a_zero_b_expected, !(b_valid_i && (open_q == '0)))
  `MW_ASSERT(a_open_bounded, open_q <= OpenWidth'(OpenMax))

endmodule
