// Map cache word operation

module mw_mapc_word
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 2
    input logic                           exec_i,
    input logic                           clean_rsp_i,
    input mapc_entry_t                    entry_i,
    input logic        [MapcLineBits-1:0] line_i,

    // Word write to the data RAM
    output logic        write_o,
    output logic [31:0] new_word_o,

    // Responses
    output mapc_rsp_t [NumMapcClients-1:0] rsp_o,
    output logic      [NumMapcClients-1:0] rsp_valid_o
);

  `include "mw_assert.svh"

  logic [31:0] old_word;
  logic cas_match;
  logic modify;
  logic [31:0] bit_mask;

  assign old_word  = line_i[entry_i.word*32+:32];
  assign cas_match = (old_word == entry_i.expected);
  assign bit_mask  = 32'd1 << entry_i.wdata[4:0];

  always_comb begin
    new_word_o = old_word;
    modify     = 1'b0;
    unique case (entry_i.op)
      MapcWrite: begin
        new_word_o = entry_i.wdata;
        modify     = 1'b1;
      end
      MapcCas: begin
        new_word_o = cas_match ? entry_i.wdata : old_word;
        modify     = cas_match;
      end
      MapcSetBit: begin
        new_word_o = old_word | bit_mask;
        modify     = 1'b1;
      end
      MapcClrBit: begin
        new_word_o = old_word & ~bit_mask;
        modify     = 1'b1;
      end
      default: begin
        new_word_o = old_word;
        modify     = 1'b0;
      end
    endcase
  end

  assign write_o = exec_i && modify;

  // Answer one client per cycle
  logic rsp_fire;
  mapc_rsp_t rsp_d;
  mapc_rsp_t rsp_q;
  logic [NumMapcClients-1:0] rsp_valid_q;

  assign rsp_fire = exec_i || clean_rsp_i;

  always_comb begin
    rsp_d.id = entry_i.id;
    rsp_d.rdata = exec_i ? old_word : '0;
    rsp_d.ok = exec_i && (entry_i.op == MapcCas) ? cas_match : 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (rsp_fire) begin
        rsp_q <= rsp_d;
        rsp_valid_q[entry_i.client] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumMapcClients; c++) begin : g_rsp
    assign rsp_o[c] = rsp_q;
  end
  assign rsp_valid_o = rsp_valid_q;

  `MW_ASSERT(a_one_rsp, $onehot0(rsp_valid_o))
  `MW_ASSERT(a_one_kind, !(exec_i && clean_rsp_i))

endmodule
