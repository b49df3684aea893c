// Two-port SRAM macro, port A writes and port B reads

module mw_sram_2p_macro #(
    parameter int unsigned Depth = 256,
    localparam int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] unused_write_rdata;

  // Pick the macro for this depth, BIST ports idle
  // The macro has no collision logic, so a read of the word being written returns an
  // undefined value. A_DLY and B_DLY are tied high as the macro datasheet requires.
  case (Depth)
    64: begin : g_64
      RM_IHPSG13_2P_64x32_c2 u_sram (
          .A_CLK (clk_i),
          .A_MEN (we_i),
          .A_WEN (we_i),
          .A_REN (1'b0),
          .A_ADDR(waddr_i),
          .A_DIN (wdata_i),
          .A_DLY (1'b1),
          .A_DOUT(unused_write_rdata),
          .B_CLK (clk_i),
          .B_MEN (re_i),
          .B_WEN (1'b0),
          .B_REN (re_i),
          .B_ADDR(raddr_i),
          .B_DIN ({Width{1'b0}}),
          .B_DLY (1'b1),
          .B_DOUT(rdata_o)
      );
    end

    256: begin : g_256
      RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (we_i),
          .A_WEN      (we_i),
          .A_REN      (1'b0),
          .A_ADDR     (waddr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_write_rdata),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}}),
          .B_CLK      (clk_i),
          .B_MEN      (re_i),
          .B_WEN      (1'b0),
          .B_REN      (re_i),
          .B_ADDR     (raddr_i),
          .B_DIN      ({Width{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rdata_o),
          .B_BM       ({Width{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({AddrWidth{1'b0}}),
          .B_BIST_DIN ({Width{1'b0}}),
          .B_BIST_BM  ({Width{1'b0}})
      );
    end

    512: begin : g_512
      RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (we_i),
          .A_WEN      (we_i),
          .A_REN      (1'b0),
          .A_ADDR     (waddr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_write_rdata),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}}),
          .B_CLK      (clk_i),
          .B_MEN      (re_i),
          .B_WEN      (1'b0),
          .B_REN      (re_i),
          .B_ADDR     (raddr_i),
          .B_DIN      ({Width{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rdata_o),
          .B_BM       ({Width{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({AddrWidth{1'b0}}),
          .B_BIST_DIN ({Width{1'b0}}),
          .B_BIST_BM  ({Width{1'b0}})
      );
    end

    1024: begin : g_1024
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
          .A_CLK      (clk_i),
          .A_MEN      (we_i),
          .A_WEN      (we_i),
          .A_REN      (1'b0),
          .A_ADDR     (waddr_i),
          .A_DIN      (wdata_i),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_write_rdata),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrWidth{1'b0}}),
          .A_BIST_DIN ({Width{1'b0}}),
          .A_BIST_BM  ({Width{1'b0}}),
          .B_CLK      (clk_i),
          .B_MEN      (re_i),
          .B_WEN      (1'b0),
          .B_REN      (re_i),
          .B_ADDR     (raddr_i),
          .B_DIN      ({Width{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rdata_o),
          .B_BM       ({Width{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({AddrWidth{1'b0}}),
          .B_BIST_DIN ({Width{1'b0}}),
          .B_BIST_BM  ({Width{1'b0}})
      );
    end

    default:
    begin : g_bad_depth
      $error("mw_sram_2p_macro: no 32-bit macro of depth %0d", Depth);
    end
  endcase

endmodule
