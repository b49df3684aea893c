// Two-port RAM check

module tb_sram_1r1w_check #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 32,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] model [Depth];

  mw_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic             expect_read;
    logic [Width-1:0] expected;
    done_o = 1'b0;
    errors_o = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_read = 1'b0;
    expected = '0;

    // Fill every word
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AddrWidth'(word);
      wdata = random_word();
      model[word] = wdata;
    end

    // Read and write together, never one address on both ports in a cycle
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expect_read && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("1r1w %0dx%0d: read mismatch, got %h, expected %h", Depth, Width, rdata,
                   expected);
        end
      end
      re = 1'($urandom_range(1));
      we = 1'($urandom_range(1));
      raddr = AddrWidth'($urandom_range(Depth - 1));
      waddr = AddrWidth'($urandom_range(Depth - 1));
      if (we && waddr == raddr) begin
        waddr = waddr + 1'b1;
        if (32'(waddr) >= Depth) begin
          waddr = '0;
        end
      end
      wdata = random_word();
      expect_read = re;
      expected = model[raddr];
      if (we) begin
        model[waddr] = wdata;
      end
    end
    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    $display("1r1w %0dx%0d: %0d cycles, %0d errors", Depth, Width, Cycles, errors_o);
    done_o = 1'b1;
  end

endmodule
