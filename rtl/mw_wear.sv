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

    // Members of a failed program, retired at the next erase of their superblock
    input  logic                  retire_valid_i,
    input  logic [BlockWidth-1:0] retire_block_i,
    input  logic [MaxMembers-1:0] retire_members_i,
    output logic                  retire_ready_o,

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

  // The cycle after an allocator lookup is kept for the commit of its retired members
  logic                  commit_slot_q;
  logic                  commit;
  logic [BlockWidth-1:0] commit_block_q;

  assign ready_o = !sweep_q && !commit_slot_q;
  assign retire_ready_o = !sweep_q && !commit_slot_q && !bbt_wr_valid_i;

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

  logic retire;

  // A bad-block or retire write takes the RAM for its cycle and holds the lookups
  assign write  = ready_o && bbt_wr_valid_i;
  assign retire = retire_valid_i && retire_ready_o;
  assign serve  = ready_o && !bbt_wr_valid_i && !retire_valid_i && grant_valid;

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
  // Table RAM, a bad and a retire bit per member
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [MaxMembers-1:0] retire;
    logic [MaxMembers-1:0] bad;
  } bbt_word_t;

  logic                       ram_req;
  logic                       ram_we;
  logic      [BlockWidth-1:0] ram_addr;
  bbt_word_t                  ram_wdata;
  bbt_word_t                  ram_wmask;
  bbt_word_t                  ram_rdata;

  // Write priority: sweep, commit, bad-block write, retire write
  always_comb begin
    ram_req   = sweep_q || commit || write || retire || serve;
    ram_we    = sweep_q || commit || write || retire;
    ram_addr  = mask_req_sb_i[grant_port];
    ram_wdata = '0;
    ram_wmask = '1;
    if (sweep_q) begin
      ram_addr = sweep_block_q;
    end else if (commit) begin
      ram_addr      = commit_block_q;
      ram_wdata.bad = ram_rdata.bad | ram_rdata.retire;
    end else if (write) begin
      // A load or a marking settles the member, so it also drops a pending retirement
      ram_addr         = bbt_wr_i.block;
      ram_wdata.bad    = MaxMembers'(bbt_wr_i.bad) << bbt_wr_i.member;
      ram_wmask.bad    = MaxMembers'(1) << bbt_wr_i.member;
      ram_wmask.retire = MaxMembers'(1) << bbt_wr_i.member;
    end else if (retire) begin
      ram_addr         = retire_block_i;
      ram_wdata.retire = retire_members_i;
      ram_wmask.bad    = '0;
      ram_wmask.retire = retire_members_i;
    end
  end

  mw_ram_1p #(
      .Depth(MaxSuperblocks),
      .Width($bits(bbt_word_t))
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

  logic [MaxMembers-1:0] present_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      present_q <= geometry_members(cfg_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses, two cycles after the request
  // ---------------------------------------------------------------------------

  logic                    read_q;
  logic [   PortWidth-1:0] read_port_q;
  logic [NumMaskPorts-1:0] rsp_valid_q;
  logic [  MaxMembers-1:0] rsp_mask_q;
  logic                    layout;

  // Reconstruction still needs the members that a superblock was written with,
  // so its port alone keeps a retired member until the commit
  assign layout = (read_port_q == PortWidth'(MaskPortPar));

  // An allocator lookup opens an erased superblock, so its retired members become bad
  assign commit = commit_slot_q && (ram_rdata.retire != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= 1'b0;
      read_port_q    <= '0;
      rsp_valid_q    <= '0;
      rsp_mask_q     <= '0;
      commit_slot_q  <= 1'b0;
      commit_block_q <= '0;
    end else begin
      read_q        <= serve;
      commit_slot_q <= serve && (grant_port == PortWidth'(MaskPortAlloc));
      if (serve) begin
        read_port_q    <= grant_port;
        commit_block_q <= mask_req_sb_i[grant_port];
      end
      rsp_valid_q <= '0;
      if (read_q) begin
        rsp_valid_q[read_port_q] <= 1'b1;
        rsp_mask_q <= ~ram_rdata.bad & ~(layout ? '0 : ram_rdata.retire) & present_q;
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
  `MW_ASSERT(a_commit_after_alloc,
             commit_slot_q |-> read_q && (read_port_q == PortWidth'(MaskPortAlloc)))
  `MW_ASSERT(a_commit_alone, commit_slot_q |-> !serve && !write && !retire)
  `MW_ASSERT(a_retire_members, retire_valid_i |-> (retire_members_i != '0))
  `MW_ASSERT_HANDSHAKE(a_retire_hs, retire_valid_i, retire_ready_o, {retire_block_i,
                                                                     retire_members_i})
  `MW_ASSERT(a_grant_onehot, $onehot0(mask_req_ready_o))
  `MW_ASSERT(a_ready_needs_valid, |(mask_req_ready_o & ~mask_req_valid_i) == 1'b0)
  `MW_ASSERT(a_rsp_onehot, $onehot0(mask_rsp_valid_o))
  `MW_ASSERT_PAST(a_rsp_follows_read, |mask_rsp_valid_o |-> $past(read_q))
  `MW_ASSERT_KNOWN(a_ready_known, ready_o)
  `MW_ASSERT_KNOWN(a_rsp_valid_known, mask_rsp_valid_o)
  `MW_ASSERT_KNOWN(a_rsp_known, mask_rsp_valid_o[0] ? mask_rsp_o[0] : '0)
  `MW_COVER(c_write_holds_lookup, bbt_wr_valid_i && |mask_req_valid_i && !sweep_q)
  `MW_COVER(c_commit, commit)
  `MW_COVER(c_retire_waits, retire_valid_i && bbt_wr_valid_i && !sweep_q)

endmodule
