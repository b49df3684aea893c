// Single-port SRAM macro

module mw_sram_1p_macro #(
    parameter int unsigned Depth = 256,
    localparam int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [    Width-1:0] wmask_i,
    output logic [    Width-1:0] rdata_o
);

  logic write;
  logic read;

  // Split the request into write and read strobes
  assign write = req_i && we_i;
  assign read  = req_i && !we_i;

  // Pick the macro for this depth, BIST port idle
  // A_DLY is tied high as the macro datasheet requires.
  case (Depth)
    64: begin : g_64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o),
          .A_BM       (wmask_i),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}})
      );
    end

    256: begin : g_256
      RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o),
          .A_BM       (wmask_i),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}})
      );
    end

    512: begin : g_512
      RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o),
          .A_BM       (wmask_i),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}})
      );
    end

    1024: begin : g_1024
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o),
          .A_BM       (wmask_i),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}})
      );
    end

    2048: begin : g_2048
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o),
          .A_BM       (wmask_i),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}})
      );
    end

    default:
    begin : g_bad_depth
      $error("mw_sram_1p_macro: no 64-bit macro of depth %0d", Depth);
    end
  endcase

endmodule
