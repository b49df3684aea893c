// Mount m_axi steering

module mw_jrnl_mount_axi
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Step of the mount
    input logic clear_i,
    input logic scan_i,
    input logic load_i,
    input logic search_i,
    input logic replay_i,

    // Directory clear writes
    input  logic [AddrWidth-1:0] zero_addr_i,
    input  logic [          7:0] zero_len_i,
    input  logic                 zero_aw_valid_i,
    input  logic                 zero_w_valid_i,
    input  logic                 zero_w_last_i,
    output logic                 zero_b_valid_o,

    // Scan and load engines
    input  axi_req_t scan_req_i,
    output axi_rsp_t scan_rsp_o,
    input  axi_req_t load_req_i,
    output axi_rsp_t load_rsp_o,

    // Directory lookups
    input  axi_ax_t dir_ar_i,
    input  logic    dir_ar_valid_i,
    output logic    dir_ar_ready_o,
    output logic    dir_r_valid_o,
    input  logic    dir_r_ready_i,

    // Replay reads
    input  axi_ax_t replay_ar_i,
    input  logic    replay_ar_valid_i,
    output logic    replay_ar_ready_o,
    output axi_r_t  replay_r_o,
    output logic    replay_r_valid_o,
    input  logic    replay_r_ready_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  `include "mw_assert.svh"

  logic replay_phase;
  logic ar_lock_q;
  logic ar_dir_q;
  logic pick_dir;
  logic ar_up_valid;
  logic ar_up_ready;
  axi_ax_t ar_up;
  logic ar_valid_q;
  axi_ax_t ar_q;

  assign replay_phase = search_i || replay_i;

  // Keep a granted but unaccepted address until it is taken, then alternate
  always_comb begin
    if (ar_lock_q) begin
      pick_dir = ar_dir_q;
    end else if (dir_ar_valid_i && replay_ar_valid_i && replay_i) begin
      pick_dir = !ar_dir_q;
    end else begin
      pick_dir = dir_ar_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_lock_q <= 1'b0;
      ar_dir_q  <= 1'b0;
    end else if (replay_phase && ar_up_valid) begin
      ar_lock_q <= !ar_up_ready;
      ar_dir_q  <= pick_dir;
    end
  end

  // Read address register
  // Every engine's address goes out through this register, so that no address
  // arithmetic and no engine's valid logic reaches the port.
  assign ar_up_ready = !ar_valid_q || axi_rsp_i.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_up_ready) begin
      ar_valid_q <= ar_up_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_up_ready && ar_up_valid) begin
      ar_q <= ar_up;
    end
  end

  // Each engine sees the channels only in its own step, and the address register's ready
  always_comb begin
    scan_rsp_o = axi_rsp_i;
    load_rsp_o = axi_rsp_i;
    scan_rsp_o.ar_ready = ar_up_ready;
    load_rsp_o.ar_ready = ar_up_ready;
    if (!scan_i) begin
      scan_rsp_o.aw_ready = 1'b0;
      scan_rsp_o.w_ready  = 1'b0;
      scan_rsp_o.b_valid  = 1'b0;
      scan_rsp_o.ar_ready = 1'b0;
      scan_rsp_o.r_valid  = 1'b0;
    end
    if (!load_i) begin
      load_rsp_o.aw_ready = 1'b0;
      load_rsp_o.w_ready  = 1'b0;
      load_rsp_o.b_valid  = 1'b0;
      load_rsp_o.ar_ready = 1'b0;
      load_rsp_o.r_valid  = 1'b0;
    end
  end

  assign zero_b_valid_o = clear_i && axi_rsp_i.b_valid;
  assign dir_r_valid_o = replay_phase && axi_rsp_i.r_valid && (axi_rsp_i.r.id[1:0] == MountIdDir);
  assign replay_r_o = axi_rsp_i.r;
  assign replay_r_valid_o = replay_i && axi_rsp_i.r_valid && (axi_rsp_i.r.id[1:0] == MountIdReplay);

  always_comb begin
    axi_req_o         = '0;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
    ar_up             = '0;
    ar_up_valid       = 1'b0;
    dir_ar_ready_o    = 1'b0;
    replay_ar_ready_o = 1'b0;
    if (clear_i) begin
      axi_req_o.aw.id    = AxiIdWidth'(MountIdSeq);
      axi_req_o.aw.addr  = zero_addr_i;
      axi_req_o.aw.len   = zero_len_i;
      axi_req_o.aw.size  = 3'd4;
      axi_req_o.aw.burst = AxiBurstIncr;
      axi_req_o.aw_valid = zero_aw_valid_i;
      axi_req_o.w.strb   = '1;
      axi_req_o.w.last   = zero_w_last_i;
      axi_req_o.w_valid  = zero_w_valid_i;
    end else if (scan_i) begin
      axi_req_o   = scan_req_i;
      ar_up       = scan_req_i.ar;
      ar_up_valid = scan_req_i.ar_valid;
    end else if (load_i) begin
      axi_req_o   = load_req_i;
      ar_up       = load_req_i.ar;
      ar_up_valid = load_req_i.ar_valid;
    end else if (replay_phase) begin
      if (pick_dir) begin
        ar_up          = dir_ar_i;
        ar_up_valid    = dir_ar_valid_i;
        dir_ar_ready_o = ar_up_ready;
      end else begin
        ar_up             = replay_ar_i;
        ar_up.id          = AxiIdWidth'(MountIdReplay);
        ar_up_valid       = replay_ar_valid_i && replay_i;
        replay_ar_ready_o = ar_up_ready && replay_i;
      end
      if (axi_rsp_i.r.id[1:0] == MountIdDir) begin
        axi_req_o.r_ready = dir_r_ready_i;
      end else if (axi_rsp_i.r.id[1:0] == MountIdReplay) begin
        axi_req_o.r_ready = replay_r_ready_i;
      end
    end
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
  end

`ifndef SYNTHESIS
  // Count the port's writes in flight
  localparam int unsigned WritesOpenWidth = 5;

  logic [WritesOpenWidth-1:0] writes_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q +
                       WritesOpenWidth'(axi_req_o.aw_valid && axi_rsp_i.aw_ready) -
                       WritesOpenWidth'(axi_rsp_i.b_valid && axi_req_o.b_ready);
    end
  end
`endif

  // The clear and the load count every B response of their step as their own
  // write, so a step that writes must start with every earlier write answered.
  `MW_ASSERT_PAST(a_writes_answered, $changed({clear_i, scan_i, load_i}) |-> (writes_open_q == '0))
  `MW_ASSERT_HANDSHAKE(a_ar_handshake, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_ar_up_handshake, ar_up_valid, ar_up_ready, ar_up)
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT(a_one_step, $onehot0({clear_i, scan_i, load_i, search_i, replay_i}))

endmodule
