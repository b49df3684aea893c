// RAM wrappers against the SRAM macro models

module tb_sram_macros;

  localparam int unsigned Checks = 8;

  logic clk;
  logic [Checks-1:0] done;
  int errors[Checks];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Single-port shapes: one macro, banks, slices and padding
  tb_sram_1p_check #(
      .Depth(512),
      .Width(64)
  ) u_1p_512x64 (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_sram_1p_check #(
      .Depth(4096),
      .Width(64)
  ) u_1p_4096x64 (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_sram_1p_check #(
      .Depth(128),
      .Width(128)
  ) u_1p_128x128 (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  tb_sram_1p_check #(
      .Depth(1000),
      .Width(40)
  ) u_1p_1000x40 (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );

  // Two-port shapes
  tb_sram_1r1w_check #(
      .Depth(1024),
      .Width(32)
  ) u_2p_1024x32 (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  tb_sram_1r1w_check #(
      .Depth(2048),
      .Width(48)
  ) u_2p_2048x48 (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  tb_sram_1r1w_check #(
      .Depth(64),
      .Width(96)
  ) u_2p_64x96 (
      .clk_i(clk),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  tb_sram_1r1w_check #(
      .Depth(300),
      .Width(20)
  ) u_2p_300x20 (
      .clk_i(clk),
      .done_o(done[7]),
      .errors_o(errors[7])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) begin
      total += errors[i];
    end
    if (total != 0) begin
      $fatal(1, "TEST FAILED: %0d read mismatches", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
