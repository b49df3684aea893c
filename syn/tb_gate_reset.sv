// Gate-level reset from X

`timescale 1ns / 1ps

module tb_gate_reset;
  import mw_pkg::*;

  localparam int MaxWidth = 8192;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 16;

  // Inputs, held at zero, and outputs of the netlist, with its own port names
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  `include "gate_ports.svh"

  `GATE_UNIT u_dut (.*);

  always #7.8125 clk_i = ~clk_i;

  string kinds[NumOutputs];
  string names[NumOutputs];
  int widths[NumOutputs];
  logic [MaxWidth-1:0] control[NumOutputs];
  logic [MaxWidth-1:0] unknown[NumOutputs];

  function automatic logic [MaxWidth-1:0] ones(int width);
    logic [MaxWidth:0] one = 1;
    return MaxWidth'((one << width) - 1'b1);
  endfunction

  // Handshake fields of an AXI struct port or a packed array of them, chosen by its width
  function automatic logic [MaxWidth-1:0] handshake_mask(string name, int width);
    axi_req_t  axi_req = '0;
    axi_rsp_t  axi_rsp = '0;
    par_req_t  par_req = '0;
    par_rsp_t  par_rsp = '0;
    axil_req_t axil_req = '0;
    axil_rsp_t axil_rsp = '0;
    logic [MaxWidth-1:0] element;
    logic [MaxWidth-1:0] mask;
    int element_width;
    int fits = 0;

    // Mark the fields of each bundle
    {axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready, axi_req.ar_valid, axi_req.r_ready} = '1;
    {axi_rsp.aw_ready, axi_rsp.w_ready, axi_rsp.b_valid, axi_rsp.ar_ready, axi_rsp.r_valid} = '1;
    {par_req.aw_valid, par_req.w_valid, par_req.b_ready, par_req.ar_valid, par_req.r_ready} = '1;
    {par_rsp.aw_ready, par_rsp.w_ready, par_rsp.b_valid, par_rsp.ar_ready, par_rsp.r_valid} = '1;
    {axil_req.aw_valid, axil_req.w_valid, axil_req.b_ready, axil_req.ar_valid, axil_req.r_ready} = '1;
    {axil_rsp.aw_ready, axil_rsp.w_ready, axil_rsp.b_valid, axil_rsp.ar_ready, axil_rsp.r_valid} = '1;

    // Pick the one bundle whose width divides the port
    if (width % $bits(axi_req_t) == 0) begin
      element = MaxWidth'(axi_req);
      element_width = $bits(axi_req_t);
      fits++;
    end
    if (width % $bits(axi_rsp_t) == 0) begin
      element = MaxWidth'(axi_rsp);
      element_width = $bits(axi_rsp_t);
      fits++;
    end
    if (width % $bits(par_req_t) == 0) begin
      element = MaxWidth'(par_req);
      element_width = $bits(par_req_t);
      fits++;
    end
    if (width % $bits(par_rsp_t) == 0) begin
      element = MaxWidth'(par_rsp);
      element_width = $bits(par_rsp_t);
      fits++;
    end
    if (width % $bits(axil_req_t) == 0) begin
      element = MaxWidth'(axil_req);
      element_width = $bits(axil_req_t);
      fits++;
    end
    if (width % $bits(axil_rsp_t) == 0) begin
      element = MaxWidth'(axil_rsp);
      element_width = $bits(axil_rsp_t);
      fits++;
    end
    if (fits != 1) $fatal(1, "gate_reset: %0d AXI structs fit the %0d bits of %s", fits, width, name);

    // Repeat it for every element of an array
    mask = '0;
    for (int offset = 0; offset < width; offset += element_width) mask |= element << offset;
    return mask;
  endfunction

  function automatic logic [MaxWidth-1:0] unknown_bits(logic [MaxWidth-1:0] value, int width);
    logic [MaxWidth-1:0] mask = '0;
    for (int i = 0; i < width; i++) mask[i] = (value[i] !== 1'b0 && value[i] !== 1'b1);
    return mask;
  endfunction

  function automatic int count_ones(logic [MaxWidth-1:0] value);
    int count = 0;
    for (int i = 0; i < MaxWidth; i++) count += int'(value[i]);
    return count;
  endfunction

  // Record name, width and control bits of every output
  `define GATE_OUTPUT(index, port, kind) \
    names[index] = `"port`"; \
    kinds[index] = kind; \
    widths[index] = $bits(port); \
    if ($bits(port) > MaxWidth) $fatal(1, "gate_reset: %s is wider than %0d bits", `"port`", MaxWidth); \
    control[index] = kind == "control" ? ones($bits(port)) : kind == "axi" ? handshake_mask(`"port`", $bits(port)) : '0;
  initial begin
    `include "gate_outputs.svh"
  end
  `undef GATE_OUTPUT

  // Collect the unknown bits of every output
  `define GATE_OUTPUT(index, port, kind) unknown[index] |= unknown_bits(MaxWidth'(port), $bits(port));
  task automatic sample_outputs();
    `include "gate_outputs.svh"
  endtask
  `undef GATE_OUTPUT

  initial begin
    int control_count;
    int data_count;
    int in_control;
    int in_data;

    foreach (unknown[i]) unknown[i] = '0;

    // Hold reset with the clock running
    $display("gate_reset: reset held for %0d cycles from X", ResetCycles);
    repeat (ResetCycles) @(posedge clk_i);

    // Release away from the clock edge
    @(negedge clk_i);
    rst_ni = 1'b1;
    $display("gate_reset: reset released at %0t", $time);

    // Sample every output once a cycle
    repeat (CheckCycles) begin
      @(negedge clk_i);
      sample_outputs();
    end

    // Report the unknown bits per output
    control_count = 0;
    data_count = 0;
    for (int i = 0; i < NumOutputs; i++) begin
      in_control = count_ones(unknown[i] & control[i]);
      in_data = count_ones(unknown[i] & ~control[i]);
      control_count += in_control;
      data_count += in_data;
      if (in_control != 0) begin
        $display("gate_reset: %s (%s, %0d bits) has %0d control bits at X or Z", names[i], kinds[i], widths[i],
                 in_control);
      end
      if (in_data != 0) begin
        $display("gate_reset: %s (%s, %0d bits) has %0d data bits at X or Z", names[i], kinds[i], widths[i], in_data);
      end
    end
    $display("gate_reset: %0d outputs, %0d cycles checked after the release", NumOutputs, CheckCycles);
    $display("gate_reset_data %0d", data_count);
    $display("gate_reset %0d", control_count);
    $finish;
  end

endmodule
