// Bad-block table

module mw_wear
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the array geometry of the configuration is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  bbt_wr_t bbt_wr_i,
    input  logic    bbt_wr_valid_i,
    output logic    ready_o,

    input  logic [NumMaskPorts-1:0]                 mask_req_valid_i,
    input  logic [NumMaskPorts-1:0][   SbWidth-1:0] mask_req_sb_i,
    output logic [NumMaskPorts-1:0]                 mask_req_ready_o,
    output logic [NumMaskPorts-1:0]                 mask_rsp_valid_o,
    output logic [NumMaskPorts-1:0][MaxMembers-1:0] mask_rsp_o
);

  `include "mw_assert.svh"

  localparam int unsigned PortWidth = $clog2(NumMaskPorts);

  // ---------------------------------------------------------------------------
  // Clear sweep after reset
  // ---------------------------------------------------------------------------

  logic                  sweep_q;
  logic [BlockWidth-1:0] sweep_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_block_q <= '0;
    end else if (sweep_q) begin
      sweep_block_q <= sweep_block_q + 1'b1;
      if (sweep_block_q == BlockWidth'(MaxSuperblocks - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign ready_o = !sweep_q;

  // ---------------------------------------------------------------------------
  // Mask port arbitration
  // ---------------------------------------------------------------------------

  logic [PortWidth-1:0] rr_q;
  logic [PortWidth-1:0] grant_port;
  logic                 grant_valid;
  logic                 serve;
  logic                 write;

  // Pick the first requesting port from the round-robin pointer
  always_comb begin
    grant_port  = rr_q;
    grant_valid = 1'b0;
    for (int k = NumMaskPorts - 1; k >= 0; k--) begin
      logic [PortWidth:0] port;
      port = {1'b0, rr_q} + (PortWidth + 1)'(k);
      if (port >= (PortWidth + 1)'(NumMaskPorts)) begin
        port = port - (PortWidth + 1)'(NumMaskPorts);
      end
      if (mask_req_valid_i[port[PortWidth-1:0]]) begin
        grant_port  = port[PortWidth-1:0];
        grant_valid = 1'b1;
      end
    end
  end

  // A bad-block write takes the RAM for its cycle and holds the lookups
  assign write = !sweep_q && bbt_wr_valid_i;
  assign serve = !sweep_q && !bbt_wr_valid_i && grant_valid;

  for (genvar p = 0; p < NumMaskPorts; p++) begin : g_ready
    assign mask_req_ready_o[p] = serve && (grant_port == PortWidth'(p));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (serve) begin
      rr_q <= (grant_port == PortWidth'(NumMaskPorts - 1)) ? '0 : grant_port + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table RAM, one bit per member (1: bad)
  // ---------------------------------------------------------------------------

  logic                  ram_req;
  logic                  ram_we;
  logic [BlockWidth-1:0] ram_addr;
  logic [MaxMembers-1:0] ram_wdata;
  logic [MaxMembers-1:0] ram_wmask;
  logic [MaxMembers-1:0] ram_rdata;

  always_comb begin
    ram_req   = sweep_q || write || serve;
    ram_we    = sweep_q || write;
    ram_addr  = mask_req_sb_i[grant_port];
    ram_wdata = '0;
    ram_wmask = '1;
    if (sweep_q) begin
      ram_addr = sweep_block_q;
    end else if (write) begin
      ram_addr  = bbt_wr_i.block;
      ram_wdata = MaxMembers'(bbt_wr_i.bad) << bbt_wr_i.member;
      ram_wmask = MaxMembers'(1) << bbt_wr_i.member;
    end
  end

  mw_ram_1p #(
      .Depth(MaxSuperblocks),
      .Width(MaxMembers)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Members present in the configured geometry
  // ---------------------------------------------------------------------------

  logic [MaxMembers-1:0] present;
  logic [MaxMembers-1:0] present_q;

  for (genvar m = 0; m < MaxMembers; m++) begin : g_present
    localparam logic [MemberWidth-1:0] Member = MemberWidth'(m);
    assign present[m] = ({1'b0, Member[MemberWidth-1-:ChWidth]} < cfg_i.channels) &&
                        ({1'b0, Member[DieWidth:1]} < cfg_i.dies_per_ch) &&
                        ({1'b0, Member[0]} < cfg_i.planes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      present_q <= present;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses, two cycles after the request
  // ---------------------------------------------------------------------------

  logic                    read_q;
  logic [   PortWidth-1:0] read_port_q;
  logic [NumMaskPorts-1:0] rsp_valid_q;
  logic [  MaxMembers-1:0] rsp_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_port_q <= '0;
      rsp_valid_q <= '0;
      rsp_mask_q  <= '0;
    end else begin
      read_q <= serve;
      if (serve) begin
        read_port_q <= grant_port;
      end
      rsp_valid_q <= '0;
      if (read_q) begin
        rsp_valid_q[read_port_q] <= 1'b1;
        rsp_mask_q               <= ~ram_rdata & present_q;
      end
    end
  end

  for (genvar p = 0; p < NumMaskPorts; p++) begin : g_rsp
    assign mask_rsp_valid_o[p] = rsp_valid_q[p];
    assign mask_rsp_o[p]       = rsp_mask_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_no_write_in_sweep, sweep_q |-> !bbt_wr_valid_i)
  `MW_ASSERT(a_grant_onehot, $onehot0(mask_req_ready_o))
  `MW_ASSERT(a_ready_needs_valid, |(mask_req_ready_o & ~mask_req_valid_i) == 1'b0)
  `MW_ASSERT(a_rsp_onehot, $onehot0(mask_rsp_valid_o))
  `MW_ASSERT(a_rsp_follows_read, |mask_rsp_valid_o |-> $past(read_q))
  `MW_ASSERT_KNOWN(a_ready_known, ready_o)
  `MW_ASSERT_KNOWN(a_rsp_valid_known, mask_rsp_valid_o)
  `MW_ASSERT_KNOWN(a_rsp_known, mask_rsp_valid_o[0] ? mask_rsp_o[0] : '0)
  `MW_COVER(c_write_holds_lookup, bbt_wr_valid_i && |mask_req_valid_i && !sweep_q)

endmodule
