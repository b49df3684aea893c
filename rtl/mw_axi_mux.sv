// AXI4 manager multiplexer

module mw_axi_mux
  import mw_pkg::*;
#(
    parameter  int unsigned NumClients  = 4,
    parameter  int unsigned WOrderDepth = 8,
    localparam int unsigned ClientWidth = $clog2(NumClients)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  axi_req_t [NumClients-1:0] client_req_i,
    output axi_rsp_t [NumClients-1:0] client_rsp_o,
    output axi_req_t                  axi_req_o,
    input  axi_rsp_t                  axi_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned OrderPtrWidth = $clog2(WOrderDepth);

  // ---------------------------------------------------------------------------
  // Address channel arbitration
  // ---------------------------------------------------------------------------

  logic [NumClients-1:0] ar_request;
  logic [NumClients-1:0] aw_request;
  logic [ClientWidth-1:0] ar_grant;
  logic [ClientWidth-1:0] aw_grant;
  logic ar_grant_valid;
  logic aw_grant_valid;
  logic ar_fire;
  logic aw_fire;
  logic order_full;

  for (genvar c = 0; c < NumClients; c++) begin : g_request
    assign ar_request[c] = client_req_i[c].ar_valid;
    assign aw_request[c] = client_req_i[c].aw_valid;
  end

  mw_axi_mux_arb #(
      .NumClients(NumClients)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ar_request),
      .enable_i     (1'b1),
      .fire_i       (ar_fire),
      .grant_o      (ar_grant),
      .grant_valid_o(ar_grant_valid)
  );

  mw_axi_mux_arb #(
      .NumClients(NumClients)
  ) u_aw_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (aw_request),
      .enable_i     (!order_full),
      .fire_i       (aw_fire),
      .grant_o      (aw_grant),
      .grant_valid_o(aw_grant_valid)
  );

  assign ar_fire = ar_grant_valid && axi_rsp_i.ar_ready;
  assign aw_fire = aw_grant_valid && axi_rsp_i.aw_ready;

  // ---------------------------------------------------------------------------
  // Write data order
  // ---------------------------------------------------------------------------

  logic order_empty;
  logic [ClientWidth-1:0] w_client;
  logic w_fire;
  logic w_done;
  // Occupancy is not needed beyond empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OrderPtrWidth:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue each accepted AW so its W beats follow in the same order
  mw_fifo #(
      .Width(ClientWidth),
      .Depth(WOrderDepth)
  ) u_w_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_fire),
      .data_i (aw_grant),
      .pop_i  (w_done),
      .data_o (w_client),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o(order_count)
  );

  assign w_fire = !order_empty && client_req_i[w_client].w_valid && axi_rsp_i.w_ready;
  assign w_done = w_fire && client_req_i[w_client].w.last;

  // ---------------------------------------------------------------------------
  // Response routing by ID[3:2]
  // ---------------------------------------------------------------------------

  logic [ClientWidth-1:0] r_client;
  logic [ClientWidth-1:0] b_client;

  assign r_client = axi_rsp_i.r.id[AxiIdWidth-1-:ClientWidth];
  assign b_client = axi_rsp_i.b.id[AxiIdWidth-1-:ClientWidth];

  // Drive the shared channels, with the client number in ID[3:2]
  always_comb begin
    axi_req_o.ar = client_req_i[ar_grant].ar;
    axi_req_o.ar.id = {ClientWidth'(ar_grant), client_req_i[ar_grant].ar.id[AxiClientIdWidth-1:0]};
    axi_req_o.ar_valid = ar_grant_valid;
    axi_req_o.aw = client_req_i[aw_grant].aw;
    axi_req_o.aw.id = {ClientWidth'(aw_grant), client_req_i[aw_grant].aw.id[AxiClientIdWidth-1:0]};
    axi_req_o.aw_valid = aw_grant_valid;
    axi_req_o.w = client_req_i[w_client].w;
    axi_req_o.w_valid = !order_empty && client_req_i[w_client].w_valid;
    axi_req_o.r_ready = client_req_i[r_client].r_ready;
    axi_req_o.b_ready = client_req_i[b_client].b_ready;
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      client_rsp_o[c].ar_ready = ar_grant_valid && (ar_grant == ClientWidth'(c)) && axi_rsp_i.ar_ready;
      client_rsp_o[c].aw_ready = aw_grant_valid && (aw_grant == ClientWidth'(c)) && axi_rsp_i.aw_ready;
      client_rsp_o[c].w_ready = !order_empty && (w_client == ClientWidth'(c)) && axi_rsp_i.w_ready;
      client_rsp_o[c].r = axi_rsp_i.r;
      client_rsp_o[c].r_valid = axi_rsp_i.r_valid && (r_client == ClientWidth'(c));
      client_rsp_o[c].b = axi_rsp_i.b;
      client_rsp_o[c].b_valid = axi_rsp_i.b_valid && (b_client == ClientWidth'(c));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_ar_stable, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_aw_stable, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_stable, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)

endmodule
