// Single-port RAM wrapper

module mw_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic [Width-1:0]     wmask_i,
  output logic [Width-1:0]     rdata_o
);

`ifdef MW_SRAM_MACROS
  // Macro tiling: 64-bit slices, banks of MacroDepth words
  localparam int unsigned SmallBits = 4096;
  localparam bit UseMacros = (Depth * Width) > SmallBits;
  localparam int unsigned MacroDepth = (Depth > 1024) ? 2048 : (Depth > 512) ? 1024 :
                                       (Depth > 256) ? 512 : (Depth > 64) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Slices = (Width + 63) / 64;
  localparam int unsigned PaddedWidth = Slices * 64;

  if (UseMacros) begin : g_macro
    logic [PaddedWidth-1:0] wdata_pad;
    logic [PaddedWidth-1:0] wmask_pad;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rdata;
    logic [BankWidth-1:0] bank_sel;
    logic [BankWidth-1:0] bank_sel_q;
    logic [MacroAddrWidth-1:0] macro_addr;

    assign wdata_pad = PaddedWidth'(wdata_i);
    assign wmask_pad = PaddedWidth'(wmask_i);
    assign macro_addr = MacroAddrWidth'(addr_i);
    if (Banks > 1) begin : g_sel
      assign bank_sel = BankWidth'(addr_i >> MacroAddrWidth);
    end else begin : g_nosel
      assign bank_sel = '0;
    end

    // Track the bank of the last read only, so a write elsewhere leaves the output alone
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_sel_q <= bank_sel;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_req;
      assign bank_req = req_i && (bank_sel == BankWidth'(b));
      for (genvar s = 0; s < Slices; s++) begin : g_slice
        mw_sram_1p_macro #(
          .Depth (MacroDepth)
        ) u_macro (
          .clk_i   (clk_i),
          .req_i   (bank_req),
          .we_i    (we_i),
          .addr_i  (macro_addr),
          .wdata_i (wdata_pad[s*64+:64]),
          .wmask_i (wmask_pad[s*64+:64]),
          .rdata_o (bank_rdata[b][s*64+:64])
        );
      end
    end

    assign rdata_o = bank_rdata[bank_sel_q][Width-1:0];
  end else begin : g_flops
`endif

    logic [Width-1:0] mem [Depth];

    // Write with bit mask, read one cycle later
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= (mem[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end

`ifdef MW_SRAM_MACROS
  end
`endif

endmodule
