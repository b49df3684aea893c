// Register port

module mw_csr_axil
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,

    output logic [AxilAddrWidth-1:0] wr_addr_o,
    output logic [AxilDataWidth-1:0] wr_data_o,
    output logic                     wr_apply_o,
    input  logic                     wr_known_i,
    input  logic                     wr_refused_i,
    input  logic                     wr_hold_i,
    input  logic                     wr_done_i,
    input  logic                     wr_fail_i,

    output logic                     rd_fire_o,
    output logic [AxilAddrWidth-1:0] rd_addr_o,
    input  logic                     rd_known_i,
    input  logic [AxilDataWidth-1:0] rd_data_i
);

  `include "mw_assert.svh"

  typedef enum logic [1:0] {
    WrIdle,
    WrWait,
    WrResp
  } wr_state_e;

  logic                          live_q;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  logic                          aw_full_q;
  logic                          w_full_q;
  logic      [AxilAddrWidth-1:0] aw_addr_q;
  logic      [AxilDataWidth-1:0] w_data_q;
  logic      [              3:0] w_strb_q;
  wr_state_e                     wr_state_q;
  logic                          b_valid_q;
  logic      [              1:0] b_resp_q;

  logic                          aw_ready;
  logic                          w_ready;
  logic                          aw_fire;
  logic                          w_fire;
  logic                          b_fire;
  logic                          wr_start;
  logic                          wr_error;

  assign aw_ready   = live_q && !aw_full_q;
  assign w_ready    = live_q && !w_full_q;
  assign aw_fire    = s_axil_req_i.aw_valid && aw_ready;
  assign w_fire     = s_axil_req_i.w_valid && w_ready;
  assign b_fire     = b_valid_q && s_axil_req_i.b_ready;

  assign wr_start   = (wr_state_q == WrIdle) && aw_full_q && w_full_q;
  assign wr_error   = !wr_known_i || wr_refused_i || (w_strb_q != 4'hF);
  assign wr_addr_o  = {aw_addr_q[AxilAddrWidth-1:2], 2'b00};
  assign wr_data_o  = w_data_q;
  assign wr_apply_o = wr_start && !wr_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      aw_full_q  <= 1'b0;
      w_full_q   <= 1'b0;
      aw_addr_q  <= '0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      wr_state_q <= WrIdle;
      b_valid_q  <= 1'b0;
      b_resp_q   <= AxiRespOkay;
    end else begin
      live_q <= 1'b1;

      // Hold address and data
      if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_req_i.aw_addr;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_req_i.w_data;
        w_strb_q <= s_axil_req_i.w_strb;
      end

      // Perform the write, then answer
      unique case (wr_state_q)
        WrIdle: begin
          if (wr_start) begin
            b_resp_q <= wr_error ? AxiRespSlvErr : AxiRespOkay;
            if (wr_apply_o && wr_hold_i) begin
              wr_state_q <= WrWait;
            end else begin
              wr_state_q <= WrResp;
              b_valid_q  <= 1'b1;
            end
          end
        end

        WrWait: begin
          if (wr_done_i) begin
            if (wr_fail_i) begin
              b_resp_q <= AxiRespSlvErr;
            end
            wr_state_q <= WrResp;
            b_valid_q  <= 1'b1;
          end
        end

        default: begin
          if (b_fire) begin
            b_valid_q  <= 1'b0;
            aw_full_q  <= 1'b0;
            w_full_q   <= 1'b0;
            wr_state_q <= WrIdle;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic                     r_valid_q;
  logic [AxilDataWidth-1:0] r_data_q;
  logic [              1:0] r_resp_q;
  logic                     ar_ready;

  assign ar_ready  = live_q && !r_valid_q;
  assign rd_fire_o = s_axil_req_i.ar_valid && ar_ready;
  assign rd_addr_o = {s_axil_req_i.ar_addr[AxilAddrWidth-1:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AxiRespOkay;
    end else begin
      if (rd_fire_o) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_known_i ? rd_data_i : '0;
        r_resp_q  <= rd_known_i ? AxiRespOkay : AxiRespSlvErr;
      end else if (s_axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    s_axil_rsp_o          = '0;
    s_axil_rsp_o.aw_ready = aw_ready;
    s_axil_rsp_o.w_ready  = w_ready;
    s_axil_rsp_o.b_valid  = b_valid_q;
    s_axil_rsp_o.b_resp   = b_resp_q;
    s_axil_rsp_o.ar_ready = ar_ready;
    s_axil_rsp_o.r_valid  = r_valid_q;
    s_axil_rsp_o.r_data   = r_data_q;
    s_axil_rsp_o.r_resp   = r_resp_q;
  end

  // Protection bits and byte lanes of the address are not used
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_req_i.aw_prot, s_axil_req_i.ar_prot, s_axil_req_i.ar_addr[1:0],
                           aw_addr_q[1:0]};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Manager side
  `MW_ASSERT_HANDSHAKE(a_aw_hold, s_axil_req_i.aw_valid, aw_ready, s_axil_req_i.aw_addr)
  `MW_ASSERT_HANDSHAKE(a_w_hold, s_axil_req_i.w_valid, w_ready, {s_axil_req_i.w_data,
                                                                 s_axil_req_i.w_strb})
  `MW_ASSERT_HANDSHAKE(a_ar_hold, s_axil_req_i.ar_valid, ar_ready, s_axil_req_i.ar_addr)

  // Subordinate side
  `MW_ASSERT_HANDSHAKE(a_b_hold, b_valid_q, s_axil_req_i.b_ready, b_resp_q)
  `MW_ASSERT_HANDSHAKE(a_r_hold, r_valid_q, s_axil_req_i.r_ready, {r_data_q, r_resp_q})
  `MW_ASSERT(a_b_after_both, b_valid_q |-> (aw_full_q && w_full_q))
  `MW_ASSERT(a_no_accept_while_b, b_valid_q |-> (!aw_ready && !w_ready))
  `MW_ASSERT(a_resp_legal, (b_resp_q == AxiRespOkay) || (b_resp_q == AxiRespSlvErr))
  `MW_ASSERT(a_done_only_waiting, wr_done_i |-> (wr_state_q == WrWait))

  `MW_ASSERT_KNOWN(a_known_ready, {aw_ready, w_ready, ar_ready, b_valid_q, r_valid_q})

  `MW_COVER(c_w_before_aw, w_full_q && !aw_full_q)
  `MW_COVER(c_read_during_wait, rd_fire_o && (wr_state_q == WrWait))

endmodule
