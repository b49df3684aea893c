// AXI multiplexer testbench

module tb_axi_mux;
  import mw_pkg::*;

  localparam int unsigned NumClients = 4;
  localparam int unsigned OpsPerClient = 300;
  localparam int unsigned RegionWords = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  axi_req_t [NumClients-1:0] client_req;
  axi_rsp_t [NumClients-1:0] client_rsp;
  axi_req_t mux_req;
  axi_rsp_t mux_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  mw_axi_mux #(
    .NumClients (NumClients)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .client_req_i (client_req),
    .client_rsp_o (client_rsp),
    .axi_req_o    (mux_req),
    .axi_rsp_i    (mux_rsp)
  );

  // Port register slice, as in mw_top
  mw_axi_slice u_slice (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .in_req_i  (mux_req),
    .in_rsp_o  (mux_rsp),
    .out_req_o (axi_req),
    .out_rsp_i (axi_rsp)
  );

  // Check the port's ready outputs in reset
  always @(posedge clk) begin
    if (!rst_n && (axi_req.r_ready || axi_req.b_ready)) $fatal(1, "ready output high in reset");
  end

  // ---------------------------------------------------------------------------
  // Memory side: in-order slave with random latency and backpressure
  // ---------------------------------------------------------------------------

  logic [127:0] memory [logic [39:0]];
  axi_ax_t aw_queue [$];
  axi_ax_t ar_queue [$];
  axi_b_t b_queue [$];

  initial begin
    axi_rsp = '0;
    forever begin
      @(negedge clk);
      axi_rsp.aw_ready = ($urandom_range(0, 3) != 0);
      axi_rsp.ar_ready = ($urandom_range(0, 3) != 0);
      axi_rsp.w_ready = ($urandom_range(0, 3) != 0);
    end
  end

  // Address and data capture
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_queue.push_back(axi_req.aw);
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_queue.push_back(axi_req.ar);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        axi_ax_t aw;
        if (aw_queue.size() == 0) $fatal(1, "W beat before its AW");
        aw = aw_queue[0];
        memory[aw.addr] = axi_req.w.data;
        if (axi_req.w.last !== (aw.len == 0)) $fatal(1, "W last flag wrong");
        if (aw.len == 0) begin
          b_queue.push_back('{id: aw.id, resp: AxiRespOkay});
          void'(aw_queue.pop_front());
        end else begin
          aw_queue[0].len = aw.len - 1;
          aw_queue[0].addr = aw.addr + 16;
        end
      end
    end
  end

  // Responses after a random delay, driven on the falling edge
  initial begin
    axi_ax_t ar;
    forever begin
      @(negedge clk);
      if (b_queue.size() > 0 && $urandom_range(0, 2) == 0) begin
        axi_rsp.b = b_queue[0];
        axi_rsp.b_valid = 1'b1;
        @(posedge clk); while (!axi_req.b_ready) @(posedge clk);
        @(negedge clk);
        axi_rsp.b_valid = 1'b0;
        void'(b_queue.pop_front());
      end else if (ar_queue.size() > 0 && $urandom_range(0, 2) == 0) begin
        ar = ar_queue.pop_front();
        for (int beat = 0; beat <= int'(ar.len); beat++) begin
          axi_rsp.r.id = ar.id;
          axi_rsp.r.data = memory.exists(ar.addr + 40'(16 * beat)) ? memory[ar.addr + 40'(16 * beat)] : '0;
          axi_rsp.r.resp = AxiRespOkay;
          axi_rsp.r.last = (beat == int'(ar.len));
          axi_rsp.r_valid = 1'b1;
          @(posedge clk); while (!axi_req.r_ready) @(posedge clk);
          @(negedge clk);
          axi_rsp.r_valid = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clients: write a region, then read it back and compare
  // ---------------------------------------------------------------------------

  int unsigned done_clients = 0;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    axi_req_t req;
    logic [127:0] expect_data [int unsigned];

    assign client_req[c] = req;

    int unsigned reads_checked = 0;

    function automatic logic [127:0] pattern(int unsigned word, int unsigned pass);
      return {32'(c), 32'(word), 32'(pass), 32'hC0DE_0000 + 32'(c)};
    endfunction

    // Drive on the falling edge, sample handshakes on the rising edge
    task automatic handshake(input int unsigned channel);
      @(posedge clk);
      case (channel)
        0: while (!client_rsp[c].aw_ready) @(posedge clk);
        1: while (!client_rsp[c].w_ready) @(posedge clk);
        2: while (!client_rsp[c].b_valid) @(posedge clk);
        3: while (!client_rsp[c].ar_ready) @(posedge clk);
        default: while (!client_rsp[c].r_valid) @(posedge clk);
      endcase
    endtask

    initial begin
      req = '0;
      wait (rst_n);
      for (int unsigned op = 0; op < OpsPerClient; op++) begin
        int unsigned word;
        int unsigned len;
        word = $urandom_range(0, RegionWords - 4);
        len = $urandom_range(0, 3);
        if (op % 100 == 0) $display("%0t client %0d: op %0d", $time, c, op);
        @(negedge clk);
        if ($urandom_range(0, 1) == 0) begin
          // write burst
          req.aw.id = 4'($urandom_range(0, 3));
          req.aw.addr = 40'(c * 4096 + word * 16);
          req.aw.len = 8'(len);
          req.aw.size = 3'd4;
          req.aw.burst = AxiBurstIncr;
          req.aw_valid = 1'b1;
          handshake(0);
          @(negedge clk);
          req.aw_valid = 1'b0;
          for (int unsigned beat = 0; beat <= len; beat++) begin
            req.w.data = pattern(word + beat, op);
            req.w.strb = '1;
            req.w.last = (beat == len);
            req.w_valid = 1'b1;
            handshake(1);
            @(negedge clk);
            req.w_valid = 1'b0;
            expect_data[word + beat] = pattern(word + beat, op);
          end
          req.b_ready = 1'b1;
          handshake(2);
          @(negedge clk);
          req.b_ready = 1'b0;
        end else begin
          // read burst and compare
          req.ar.id = 4'($urandom_range(0, 3));
          req.ar.addr = 40'(c * 4096 + word * 16);
          req.ar.len = 8'(len);
          req.ar.size = 3'd4;
          req.ar.burst = AxiBurstIncr;
          req.ar_valid = 1'b1;
          handshake(3);
          @(negedge clk);
          req.ar_valid = 1'b0;
          req.r_ready = 1'b1;
          for (int unsigned beat = 0; beat <= len; beat++) begin
            handshake(4);
            if (client_rsp[c].r.id[3:2] != 2'(c)) $fatal(1, "client %0d got R of client %0d", c, client_rsp[c].r.id[3:2]);
            if (expect_data.exists(word + beat) && client_rsp[c].r.data !== expect_data[word + beat]) begin
              $fatal(1, "client %0d word %0d read %h expected %h", c, word + beat, client_rsp[c].r.data, expect_data[word + beat]);
            end
            if (client_rsp[c].r.last !== (beat == len)) $fatal(1, "client %0d R last flag wrong", c);
            reads_checked++;
          end
          @(negedge clk);
          req.r_ready = 1'b0;
        end
      end
      $display("client %0d: %0d ops, %0d beats checked", c, OpsPerClient, reads_checked);
      if (reads_checked == 0) $fatal(1, "client %0d checked nothing", c);
      done_clients++;
    end
  end

  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (done_clients == NumClients);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
