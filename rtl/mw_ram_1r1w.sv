// Two-port RAM wrapper, one read and one write port

module mw_ram_1r1w #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

`ifdef MW_SRAM_MACROS
  // Macro tiling: 32-bit slices, banks of MacroDepth words
  localparam int unsigned SmallBits = 4096;
  localparam bit UseMacros = (Depth * Width) > SmallBits;
  localparam int unsigned MacroDepth = (Depth > 512) ? 1024 : (Depth > 256) ? 512 :
                                       (Depth > 64) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Slices = (Width + 31) / 32;
  localparam int unsigned PaddedWidth = Slices * 32;

  if (UseMacros) begin : g_macro
    logic [PaddedWidth-1:0] wdata_pad;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rdata;
    logic [BankWidth-1:0] wbank;
    logic [BankWidth-1:0] rbank;
    logic [BankWidth-1:0] rbank_q;

    assign wdata_pad = PaddedWidth'(wdata_i);
    if (Banks > 1) begin : g_sel
      assign wbank = BankWidth'(waddr_i >> MacroAddrWidth);
      assign rbank = BankWidth'(raddr_i >> MacroAddrWidth);
    end else begin : g_nosel
      assign wbank = '0;
      assign rbank = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rbank_q <= rbank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar s = 0; s < Slices; s++) begin : g_slice
        mw_sram_2p_macro #(
          .Depth (MacroDepth)
        ) u_macro (
          .clk_i   (clk_i),
          .we_i    (we_i && (wbank == BankWidth'(b))),
          .waddr_i (MacroAddrWidth'(waddr_i)),
          .wdata_i (wdata_pad[s*32+:32]),
          .re_i    (re_i && (rbank == BankWidth'(b))),
          .raddr_i (MacroAddrWidth'(raddr_i)),
          .rdata_o (bank_rdata[b][s*32+:32])
        );
      end
    end

    assign rdata_o = bank_rdata[rbank_q][Width-1:0];
  end else begin : g_flops
`endif

    logic [Width-1:0] mem [Depth];

    // The two-port macros leave a read of the word being written undefined.
    // Return X there, so that a unit which uses such a word fails in simulation.
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
`ifndef SYNTHESIS
        if (we_i && (raddr_i == waddr_i)) begin
          rdata_o <= 'x;
        end
`endif
      end
    end

`ifndef SYNTHESIS
    // Report the first few collisions of each instance
    int unsigned collisions;

    initial collisions = 0;

    always @(posedge clk_i) begin
      if (re_i && we_i && (raddr_i == waddr_i)) begin
        collisions <= collisions + 1;
        if (collisions < 4) begin
          $warning("read and write of word %0d in one cycle, read data undefined", raddr_i);
        end
      end
    end
`endif

`ifdef MW_SRAM_MACROS
  end
`endif

endmodule
