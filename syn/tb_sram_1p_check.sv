// Single-port RAM check

module tb_sram_1p_check #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 64,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] wmask;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] model [Depth];

  mw_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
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
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    expect_read = 1'b0;
    expected = '0;

    // Fill every word so that no read sees the macro's unknown start-up content
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk_i);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(word);
      wdata = random_word();
      wmask = '1;
      model[word] = wdata;
    end

    // Mix masked writes, reads and idle cycles
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expect_read && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("1p %0dx%0d: read mismatch, got %h, expected %h", Depth, Width, rdata, expected);
        end
      end
      expect_read = 1'b0;
      req = ($urandom_range(3) != 0);
      we = 1'($urandom_range(1));
      addr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      wmask = random_word();
      if (req && we) begin
        model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
      end else if (req) begin
        expect_read = 1'b1;
        expected = model[addr];
      end
    end
    @(negedge clk_i);
    req = 1'b0;
    $display("1p %0dx%0d: %0d cycles, %0d errors", Depth, Width, Cycles, errors_o);
    done_o = 1'b1;
  end

endmodule
