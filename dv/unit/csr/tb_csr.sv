// Register block testbench

module tb_csr;
  import mw_pkg::*;

  localparam int unsigned NumConfigs = 60;
  localparam int unsigned NumRandomOps = 600;
  localparam int unsigned WatchdogCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  cfg_t      cfg;
  doorbell_t doorbell;
  logic      format_start;
  logic      mount_start;
  logic      format_done;
  logic      mount_done;
  logic      mount_error;
  logic      state_ready;
  logic      pwr_fail;
  logic [RingIdxWidth-1:0] sq_head;
  logic [RingIdxWidth-1:0] cq_tail;
  logic [JrnlSeqWidth-1:0] jrnl_head;
  logic [JrnlSeqWidth-1:0] jrnl_durable;
  logic [1:0][LbaWidth:0]  part_wptr;
  logic [1:0][SbWidth:0]   free_count;
  logic [1:0][SbWidth:0]   usable_count;
  logic [NumIrq-1:0]       irq_event;
  stat_evt_t               stat_evt;
  logic                    info_req_valid;
  logic [SbWidth-1:0]      info_req_sb;
  logic                    info_rsp_valid;
  sb_entry_t               info_rsp;
  logic                    mask_req_valid;
  logic [SbWidth-1:0]      mask_req_sb;
  logic                    mask_req_ready;
  logic                    mask_rsp_valid;
  logic [MaxMembers-1:0]   mask_rsp;
  bbt_wr_t                 bbt_wr;
  logic                    bbt_wr_valid;
  logic                    bbt_ready;
  logic                    irq;

  mw_csr dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_req_i     (axil_req),
    .s_axil_rsp_o     (axil_rsp),
    .cfg_o            (cfg),
    .doorbell_o       (doorbell),
    .format_start_o   (format_start),
    .mount_start_o    (mount_start),
    .format_done_i    (format_done),
    .mount_done_i     (mount_done),
    .mount_error_i    (mount_error),
    .state_ready_i    (state_ready),
    .pwr_fail_i       (pwr_fail),
    .sq_head_i        (sq_head),
    .cq_tail_i        (cq_tail),
    .jrnl_head_i      (jrnl_head),
    .jrnl_durable_i   (jrnl_durable),
    .part_wptr_i      (part_wptr),
    .free_count_i     (free_count),
    .usable_count_i   (usable_count),
    .irq_event_i      (irq_event),
    .stat_evt_i       (stat_evt),
    .info_req_valid_o (info_req_valid),
    .info_req_sb_o    (info_req_sb),
    .info_rsp_valid_i (info_rsp_valid),
    .info_rsp_i       (info_rsp),
    .mask_req_valid_o (mask_req_valid),
    .mask_req_sb_o    (mask_req_sb),
    .mask_req_ready_i (mask_req_ready),
    .mask_rsp_valid_i (mask_rsp_valid),
    .mask_rsp_i       (mask_rsp),
    .bbt_wr_o         (bbt_wr),
    .bbt_wr_valid_o   (bbt_wr_valid),
    .bbt_ready_i      (bbt_ready),
    .irq_o            (irq)
  );

  // ---------------------------------------------------------------------------
  // Register map as the specification gives it
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          prot;
  } rw_reg_t;

  rw_reg_t rw_regs[$];
  logic [31:0] mreg[logic [11:0]];
  bit          mprot[logic [11:0]];
  logic [31:0] mmask[logic [11:0]];

  localparam logic [11:0] AId = 12'h000, ACtrl = 12'h004, AStatus = 12'h008;
  localparam logic [11:0] AIrqStatus = 12'h00C, AIrqEnable = 12'h010;
  localparam logic [11:0] AGeometry = 12'h020, ABlocks = 12'h024, APages = 12'h028;
  localparam logic [11:0] ASqTail = 12'h050, ACqHead = 12'h054, ASqHead = 12'h058;
  localparam logic [11:0] ACqTail = 12'h05C, AMetaSb = 12'h080, AMinMembers = 12'h0A4;
  localparam logic [11:0] ACkptRate = 12'h09C;
  localparam logic [11:0] AJrnlHead = 12'h0C0, AJrnlDurable = 12'h0C4;
  localparam logic [11:0] ASbSel = 12'h180, ASbCount = 12'h184, ASbCap = 12'h188;
  localparam logic [11:0] ASbState = 12'h18C, ASbErase = 12'h190;
  localparam logic [11:0] ASbMaskLo = 12'h194, ASbMaskHi = 12'h198, ABbt = 12'h1A0;
  localparam logic [11:0] AStatCount = 12'h200, AStatRetry = 12'h240, AStatWait = 12'h260;
  localparam logic [11:0] AStatTotal = 12'h280, AStatLimit = 12'h2A0;
  localparam int unsigned NumStatCounts = 12;
  localparam int unsigned NumStatTotals = 4;
  localparam int unsigned NumStatLimits = 3;

  task automatic add_rw(logic [11:0] addr, logic [31:0] mask, logic [31:0] reset_value, bit prot);
    rw_regs.push_back('{addr: addr, mask: mask, reset: reset_value, prot: prot});
    mmask[addr] = mask;
    mprot[addr] = prot;
  endtask

  initial begin
    add_rw(AIrqEnable, 32'h0000_00FF, 32'h0, 1'b0);
    add_rw(AGeometry, 32'h0000_137F, 32'h0000_0248, 1'b1);
    add_rw(ABlocks, 32'h0000_0FFF, 32'h0000_0800, 1'b1);
    add_rw(APages, 32'h0FFF_0FFF, 32'h0800_0800, 1'b1);
    add_rw(12'h040, 32'hFFFF_F800, 32'h0, 1'b1);
    add_rw(12'h044, 32'h0000_00FF, 32'h0, 1'b1);
    add_rw(12'h048, 32'hFFFF_FC00, 32'h0, 1'b1);
    add_rw(12'h04C, 32'h0000_00FF, 32'h0, 1'b1);
    add_rw(12'h060, 32'hFFFF_F000, 32'h0, 1'b1);
    add_rw(12'h064, 32'h0000_00FF, 32'h0, 1'b1);
    add_rw(12'h068, 32'hFFFF_F000, 32'h0, 1'b1);
    add_rw(12'h06C, 32'h0000_00FF, 32'h0, 1'b1);
    add_rw(12'h070, 32'hFFFF_F000, 32'h0, 1'b1);
    add_rw(12'h074, 32'h0000_00FF, 32'h0, 1'b1);
    add_rw(AMetaSb, 32'h07FF_07FF, 32'h0, 1'b1);
    add_rw(12'h084, 32'h0000_07FF, 32'd4, 1'b1);
    add_rw(12'h088, 32'h0000_07FF, 32'd2, 1'b1);
    add_rw(12'h08C, 32'h0000_001F, 32'd14, 1'b1);
    add_rw(12'h090, 32'h0000_FFFF, 32'd4096, 1'b1);
    add_rw(12'h094, 32'h0000_FFFF, 32'd4096, 1'b1);
    add_rw(12'h098, 32'h0000_0007, 32'd3, 1'b1);
    add_rw(12'h09C, 32'h0000_000F, 32'd1, 1'b1);
    add_rw(12'h0A0, 32'h0000_FFFF, 32'd256, 1'b1);
    add_rw(AMinMembers, 32'h0000_007F, 32'd2, 1'b1);
    for (int p = 0; p < 2; p++) begin
      add_rw(Host::part_addr(p, 0), 32'h0000_7F07, 32'h0000_0700, 1'b1);
      add_rw(Host::part_addr(p, 4), 32'h07FF_07FF, 32'h0, 1'b1);
      add_rw(Host::part_addr(p, 8), 32'h3FFF_FFFF, 32'h0, 1'b1);
    end
    add_rw(ASbSel, 32'h0000_07FF, 32'h0, 1'b0);
    for (int i = 0; i < NumStatLimits; i++) add_rw(AStatLimit + 12'(4 * i), 32'h0000_FFFF, 32'h0, 1'b0);
    add_rw(ABbt, 32'h803F_07FF, 32'h0, 1'b1);
  end

  logic [11:0] addr_list_ro[] = '{AId, AStatus, ASqHead, ACqTail, AJrnlHead, AJrnlDurable,
                                   12'h10C, 12'h110, 12'h114, 12'h118, 12'h12C, 12'h130,
                                   12'h134, 12'h138,
                                   ASbCount, ASbCap, ASbState, ASbErase, ASbMaskLo, ASbMaskHi};

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  bit          m_enable;
  bit          m_fbusy;
  bit          m_mbusy;
  bit          m_merr;
  bit          m_cfg_err;
  logic [1:0]  m_space_err;
  bit          m_below[2];
  logic [7:0]  m_irq_status;
  logic [5:0]  m_sq_tail;
  logic [5:0]  m_cq_head;
  logic [30:0] m_capacity[2];
  sb_entry_t   m_info;
  logic [63:0] m_mask;

  // ---------------------------------------------------------------------------
  // Statistics as the specification gives them
  // ---------------------------------------------------------------------------

  localparam longint unsigned CountMax = 64'hFFFF_FFFF;
  localparam int unsigned TotalMax = 65535;
  localparam int unsigned WaitLimit = 65535;

  typedef enum int {
    StatNone,
    StatCount,
    StatRetry,
    StatWait,
    StatTotal
  } stat_reg_e;

  function automatic stat_reg_e stat_reg(logic [11:0] addr, output int index);
    index = 0;
    if (addr >= AStatCount && addr < AStatCount + 12'(4 * NumStatCounts)) begin
      index = int'(addr - AStatCount) / 4;
      return StatCount;
    end
    if (addr >= AStatRetry && addr < AStatRetry + 12'(4 * RetryLevels)) begin
      index = int'(addr - AStatRetry) / 4;
      return StatRetry;
    end
    if (addr == AStatWait || addr == AStatWait + 12'h4) begin
      index = int'(addr - AStatWait) / 4;
      return StatWait;
    end
    if (addr >= AStatTotal && addr < AStatTotal + 12'(4 * NumStatTotals)) begin
      index = int'(addr - AStatTotal) / 4;
      return StatTotal;
    end
    return StatNone;
  endfunction

  longint unsigned m_count[NumStatCounts];
  longint unsigned m_retry[RetryLevels];
  int unsigned     m_run[2];
  int unsigned     m_wait[2];
  bit              m_wait_clear[2];
  int unsigned     m_total[NumStatTotals];
  bit              m_limit_irq;
  bit              m_limit_irq_next;
  int unsigned     m_limit_hits;
  stat_evt_t       stat_seen;
  logic [31:0]     stat_expect;

  function automatic longint unsigned sat_count(longint unsigned value, longint unsigned add);
    return (value + add > CountMax) ? CountMax : value + add;
  endfunction

  function automatic void stat_model_clear();
    foreach (m_count[i]) m_count[i] = 0;
    foreach (m_retry[i]) m_retry[i] = 0;
    foreach (m_total[i]) m_total[i] = 0;
    for (int p = 0; p < 2; p++) begin
      m_run[p] = 0;
      m_wait[p] = 0;
      m_wait_clear[p] = 0;
    end
    m_limit_irq_next = 0;
    stat_seen = '0;
  endfunction

  // A read takes the count of every event up to two cycles before its AR handshake
  function automatic void stat_capture(logic [11:0] addr);
    int index;
    case (stat_reg(addr, index))
      StatCount: begin
        stat_expect = 32'(m_count[index]);
        m_count[index] = 0;
      end
      StatRetry: begin
        stat_expect = 32'(m_retry[index]);
        m_retry[index] = 0;
      end
      StatWait: begin
        stat_expect = m_wait[index];
        m_wait_clear[index] = 1;
      end
      StatTotal: stat_expect = m_total[index];
      default: ;
    endcase
  endfunction

  function automatic void stat_apply(stat_evt_t e);
    bit add[NumStatTotals];
    if (m_limit_irq_next) m_irq_status[IrqStatLimit] = 1'b1;
    m_limit_irq_next = 0;
    m_count[0] = sat_count(m_count[0], longint'(e.host_read));
    m_count[1] = sat_count(m_count[1], longint'(e.host_write));
    m_count[2] = sat_count(m_count[2], longint'(e.host_trim));
    m_count[3] = sat_count(m_count[3], longint'(e.mapc.hit));
    m_count[4] = sat_count(m_count[4], longint'(e.mapc.miss));
    m_count[5] = sat_count(m_count[5], longint'(e.jrnl_prog));
    m_count[6] = sat_count(m_count[6], longint'(e.ckpt_prog));
    m_count[7] = sat_count(m_count[7], longint'(e.gc_victim));
    m_count[8] = sat_count(m_count[8], longint'(e.gc_relocated));
    m_count[9] = sat_count(m_count[9], longint'(e.gc_cas_failed));
    m_count[10] = sat_count(m_count[10], longint'(e.erase));
    m_count[11] = sat_count(m_count[11], longint'(e.gc_set_aside));
    for (int c = 0; c < MaxChannels; c++) begin
      if (e.retry[c]) m_retry[e.retry_level[c] - 1] = sat_count(m_retry[e.retry_level[c] - 1], 1);
    end
    for (int p = 0; p < 2; p++) begin
      m_run[p] = !e.host_waiting[p] ? 0 : (m_run[p] == WaitLimit) ? WaitLimit : m_run[p] + 1;
      if (m_wait_clear[p]) m_wait[p] = 0;
      m_wait_clear[p] = 0;
      if (m_run[p] > m_wait[p]) m_wait[p] = m_run[p];
    end
    add = '{e.prog_failed, e.erase_failed, e.lost, e.recon};
    for (int i = 0; i < NumStatTotals; i++) begin
      if (!add[i] || m_total[i] == TotalMax) continue;
      m_total[i]++;
      if (i < NumStatLimits && mreg[AStatLimit + 12'(4 * i)] != 0
          && m_total[i] == mreg[AStatLimit + 12'(4 * i)]) begin
        m_limit_irq_next = 1;
        m_limit_hits++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_model_clear();
    end else begin
      if (axil_req.ar_valid && axil_rsp.ar_ready) stat_capture({axil_req.ar_addr[11:2], 2'b00});
      stat_apply(stat_seen);
      stat_seen = stat_evt;
    end
  end

  // Random events, each field with the given chance in percent
  task automatic drive_stat_events(int unsigned cycles, int unsigned percent);
    stat_evt_t e;
    repeat (cycles) begin
      e = '0;
      e.host_read = ($urandom_range(0, 99) < percent);
      e.host_write = ($urandom_range(0, 99) < percent);
      if ($urandom_range(0, 99) < percent) begin
        e.host_trim = ($urandom_range(0, 3) == 0) ? UnitCountWidth'($urandom)
                                                  : UnitCountWidth'($urandom_range(1, 64));
      end
      e.mapc.hit = ($urandom_range(0, 99) < percent);
      e.mapc.miss = ($urandom_range(0, 99) < percent);
      e.jrnl_prog = ($urandom_range(0, 99) < percent);
      e.ckpt_prog = ($urandom_range(0, 99) < percent);
      e.gc_victim = ($urandom_range(0, 99) < percent);
      e.gc_relocated = ($urandom_range(0, 99) < percent);
      e.gc_cas_failed = ($urandom_range(0, 99) < percent);
      e.erase = ($urandom_range(0, 99) < percent);
      e.gc_set_aside = ($urandom_range(0, 99) < percent);
      e.erase_failed = ($urandom_range(0, 99) < percent);
      e.prog_failed = ($urandom_range(0, 99) < percent);
      e.lost = ($urandom_range(0, 99) < percent);
      e.recon = ($urandom_range(0, 99) < percent);
      for (int c = 0; c < MaxChannels; c++) begin
        e.retry_level[c] = RetryWidth'($urandom);
        e.retry[c] = ($urandom_range(0, 99) < percent) && (e.retry_level[c] != 0);
      end
      // Waits come in runs
      for (int p = 0; p < 2; p++) begin
        e.host_waiting[p] = ($urandom_range(0, 99) < 90) ? stat_evt.host_waiting[p]
                                                         : ($urandom_range(0, 99) < percent);
      end
      stat_evt <= e;
      @(posedge clk);
    end
    stat_evt <= '0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stub responders
  // ---------------------------------------------------------------------------

  int unsigned info_delay_max = 6;
  int unsigned bbt_busy_percent = 30;
  bit          bbt_hold_low = 0;
  int          info_rsp_cycle = -1;
  int          mask_rsp_cycle = -1;
  int          cycle = 0;
  bbt_wr_t     bbt_seen[$];
  int          bbt_accept_cycle = -1;
  int unsigned format_pulses = 0;
  int unsigned mount_pulses = 0;
  doorbell_t   doorbells_seen[$];

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    logic [10:0] sb;
    int unsigned wait_cycles;
    info_rsp_valid = 1'b0;
    info_rsp = '0;
    forever begin
      @(posedge clk);
      info_rsp_valid <= 1'b0;
      if (rst_n && info_req_valid) begin
        sb = info_req_sb;
        wait_cycles = $urandom_range(0, info_delay_max);
        repeat (wait_cycles) @(posedge clk);
        info_rsp <= Host::stub_info(sb);
        info_rsp_valid <= 1'b1;
        info_rsp_cycle = cycle;
      end
    end
  end

  initial begin
    logic [10:0] sb;
    int unsigned wait_cycles;
    mask_req_ready = 1'b0;
    mask_rsp_valid = 1'b0;
    mask_rsp = '0;
    forever begin
      @(posedge clk);
      mask_rsp_valid <= 1'b0;
      if (rst_n && mask_req_valid && mask_req_ready) begin
        sb = mask_req_sb;
        mask_req_ready <= 1'b0;
        wait_cycles = $urandom_range(1, info_delay_max + 1);
        repeat (wait_cycles - 1) @(posedge clk);
        mask_rsp <= Host::stub_mask(sb);
        mask_rsp_valid <= 1'b1;
        mask_rsp_cycle = cycle;
      end else begin
        mask_req_ready <= ($urandom_range(0, 2) != 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bbt_wr_valid && bbt_ready) begin
      bbt_seen.push_back(bbt_wr);
      bbt_accept_cycle = cycle;
    end
    bbt_ready <= !bbt_hold_low && ($urandom_range(0, 99) >= bbt_busy_percent);
    if (rst_n && format_start) format_pulses++;
    if (rst_n && mount_start) mount_pulses++;
    if (rst_n && (doorbell.sq_tail_set || doorbell.cq_head_set)) doorbells_seen.push_back(doorbell);
  end

  // Register port state
  bit abort_traffic = 0;
  int b_valid_cycle = -1;
  int enable_cycles_max = 0;
  logic ar_bbt_ready;
  int unsigned checks = 0;

  // ---------------------------------------------------------------------------
  // Interrupt model
  // ---------------------------------------------------------------------------

  task automatic pulse_events(logic [6:0] events);
    irq_event <= events;
    @(posedge clk);
    irq_event <= '0;
    m_irq_status = m_irq_status | events;
  endtask

  task automatic check_irq();
    @(posedge clk);
    if (irq !== |(m_irq_status & mreg[AIrqEnable][7:0])) $fatal(1, "irq_o %b, expected %b", irq,
                                                                |(m_irq_status & mreg[AIrqEnable][7:0]));
    checks++;
  endtask

  // Idle every input port
  task automatic idle_inputs();
    axil_req <= '0;
    irq_event <= '0;
    format_done <= 1'b0;
    mount_done <= 1'b0;
    mount_error <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Register host
  // ---------------------------------------------------------------------------

  // Keep the port driver, the model and the checks in class methods. Verilator compiles a
  // method once, where it would inline a module task at each of its hundred call sites.
  class Host;

    static function automatic logic [11:0] part_addr(int p, int offset);
      return 12'(12'h100 + 32 * p + offset);
    endfunction

    static task automatic model_reset();
      foreach (rw_regs[i]) mreg[rw_regs[i].addr] = rw_regs[i].reset;
      m_enable = 0;
      m_fbusy = 0;
      m_mbusy = 0;
      m_merr = 0;
      m_cfg_err = 0;
      m_space_err = '0;
      m_below[0] = 0;
      m_below[1] = 0;
      m_irq_status = '0;
      m_sq_tail = '0;
      m_cq_head = '0;
      m_capacity[0] = '0;
      m_capacity[1] = '0;
      m_info = '0;
      m_mask = '0;
    endtask

    // Stub contents of the superblock table and the mask table
    static function automatic sb_entry_t stub_info(logic [10:0] sb);
      sb_entry_t e;
      e.count       = 20'(sb * 37 + 5);
      e.capacity    = 20'(sb * 91 + 1000);
      e.erase_count = 16'(sb * 7 + 3);
      e.state       = sb_state_e'(sb % 6);
      e.part        = sb[3];
      e.owner       = 3'(sb % 7);
      e.close_seq   = 48'(sb) << 20;
      return e;
    endfunction

    static function automatic logic [63:0] stub_mask(logic [10:0] sb);
      return {32'(sb) * 32'h9E37_79B9, 32'(sb) ^ 32'h5A5A_0F0F};
    endfunction

    // Capacity as the specification states it
    static function automatic longint unsigned ref_capacity(logic [31:0] geometry, logic [31:0] pages_reg,
                                                     logic [31:0] part_cfg, logic [31:0] part_sb);
      longint unsigned members;
      longint unsigned pages;
      longint unsigned nominal;
      longint unsigned first;
      longint unsigned last;
      longint unsigned op;
      members = longint'(geometry[3:0]) * longint'(geometry[6:4]) * longint'(geometry[9:8]);
      pages   = geometry[12] ? longint'(pages_reg[27:16]) : longint'(pages_reg[11:0]);
      first   = longint'(part_sb[10:0]);
      last    = longint'(part_sb[26:16]);
      op      = longint'(part_cfg[14:8]);
      nominal = (last - first + 1) * (members - 1) * pages * 4;
      return (nominal * (100 - op) * 41943) >> 22;
    endfunction

    // Space bound of one partition as the specification states it
    static function automatic bit ref_bound_ok(logic [31:0] geometry, logic [31:0] pages_reg,
                                               longint unsigned sb_count, longint unsigned capacity);
      longint unsigned members;
      longint unsigned pages;
      longint unsigned sb_units;
      longint unsigned min_gain;
      longint unsigned open_reserve;
      longint unsigned needed;
      members = longint'(geometry[3:0]) * longint'(geometry[6:4]) * longint'(geometry[9:8]);
      pages = geometry[12] ? longint'(pages_reg[27:16]) : longint'(pages_reg[11:0]);
      sb_units = (members - 1) * pages * 4;
      min_gain = members * 4;
      open_reserve = 4 + longint'(mreg[12'h084][10:0]);
      if (mreg[12'h084][10:0] < 2) return 0;
      if (sb_count <= open_reserve) return 0;
      needed = open_reserve * sb_units + (sb_count - open_reserve) * min_gain;
      return (sb_count * sb_units >= capacity + needed);
    endfunction

    // Metadata range needed by a format: the die programs of a round while the log is short
    // (a batch of four copies and the journal unit it waits for take one each, for N items and
    // eight more in flight, and two programs open), plus the oldest superblock and the partly
    // filled one, in the superblocks the stream may use, each counted without one die
    static function automatic longint unsigned ref_round_items(longint unsigned cap[2]);
      longint unsigned pages;
      longint unsigned blocks;
      longint unsigned items;
      longint unsigned first;
      longint unsigned last;
      pages = mreg[AGeometry][12] ? longint'(mreg[APages][27:16]) : longint'(mreg[APages][11:0]);
      blocks = longint'(mreg[ABlocks][11:0]);
      items = (blocks + 255) / 256 + 1 + (blocks + 511) / 512;
      for (int p = 0; p < 2; p++) begin
        if (!mreg[part_addr(p, 0)][0]) continue;
        first = longint'(mreg[part_addr(p, 4)][10:0]);
        last = longint'(mreg[part_addr(p, 4)][26:16]);
        items += (last - first + 1) * ((pages + 127) / 128);
        if (cap[p] != 0) begin
          items += (longint'(mreg[part_addr(p, 8)]) + cap[p] - 1) / 1024
                   - longint'(mreg[part_addr(p, 8)]) / 1024 + 1;
        end
      end
      return items;
    endfunction

    static function automatic longint unsigned ref_meta_needed(longint unsigned cap[2]);
      logic [31:0] g;
      longint unsigned dies;
      longint unsigned cut;
      longint unsigned per_sb;
      longint unsigned items;
      longint unsigned programs;
      g = mreg[AGeometry];
      dies = longint'(g[3:0]) * longint'(g[6:4]);
      cut = (g[9:8] == 1) ? 2 : 1;
      if (dies <= cut) return 64'hFFFF;
      per_sb = (dies - cut) * (g[12] ? longint'(mreg[APages][27:16]) : longint'(mreg[APages][11:0]));
      items = ref_round_items(cap);
      programs = 2 * ((items + 11) / 4) + 2;
      return (programs + per_sb - 1) / per_sb + 2;
    endfunction

    // A metadata superblock must stay in use after losing one die, and the range must
    // stay within the log's 32 sealed groups and below 2^23 units
    static function automatic bit ref_meta_ok(longint unsigned cap[2], longint unsigned range_sbs);
      logic [31:0] g;
      longint unsigned members;
      longint unsigned floor;
      longint unsigned range_units;
      longint unsigned stream;
      g = mreg[AGeometry];
      members = longint'(g[3:0]) * longint'(g[6:4]) * longint'(g[9:8]);
      floor = (mreg[AMinMembers] > 2) ? longint'(mreg[AMinMembers]) : 2;
      if (members < floor + longint'(g[9:8])) return 0;
      if (range_sbs > 33) return 0;
      range_units = range_sbs * (members - 1) * 4
                    * (g[12] ? longint'(mreg[APages][27:16]) : longint'(mreg[APages][11:0]));
      if (range_units >= 64'd1 << 23) return 0;
      stream = (range_sbs > 2) ? range_sbs - 2 : 0;
      return stream >= ref_meta_needed(cap);
    endfunction

    static function automatic bit ranges_meet(longint unsigned a_first, longint unsigned a_last,
                                       longint unsigned b_first, longint unsigned b_last);
      return (a_first <= b_last) && (b_first <= a_last);
    endfunction

    // Configuration check, returns whether the range checks passed in checks_ok
    static function automatic bit ref_config_ok(output bit checks_ok, output longint unsigned cap[2],
                                                output logic [1:0] bound_fail);
      logic [31:0] g;
      longint unsigned members;
      longint unsigned blocks;
      longint unsigned meta_first;
      longint unsigned meta_last;
      longint unsigned f[2];
      longint unsigned l[2];
      longint unsigned base[2];
      bit en[2];
      bit ok;
      g = mreg[AGeometry];
      members = longint'(g[3:0]) * longint'(g[6:4]) * longint'(g[9:8]);
      blocks = longint'(mreg[ABlocks][11:0]);
      ok = (g[3:0] >= 1) && (g[3:0] <= 8) && (g[6:4] >= 1) && (g[6:4] <= 4)
           && (g[9:8] >= 1) && (g[9:8] <= 2) && (blocks >= 1) && (blocks <= 2048)
           && (mreg[APages][11:0] >= 1) && (mreg[APages][11:0] <= 2048)
           && (mreg[APages][27:16] >= 1) && (mreg[APages][27:16] <= 2048)
           && (mreg[AMinMembers] >= 2) && (longint'(mreg[AMinMembers]) <= members);
      meta_first = longint'(mreg[AMetaSb][10:0]);
      meta_last = longint'(mreg[AMetaSb][26:16]);
      ok = ok && (meta_first <= meta_last) && (meta_last < blocks);
      for (int p = 0; p < 2; p++) begin
        en[p] = mreg[part_addr(p, 0)][0];
        f[p] = longint'(mreg[part_addr(p, 4)][10:0]);
        l[p] = longint'(mreg[part_addr(p, 4)][26:16]);
        base[p] = longint'(mreg[part_addr(p, 8)]);
        if (en[p]) begin
          ok = ok && (f[p] <= l[p]) && (l[p] < blocks) && (mreg[part_addr(p, 0)][14:8] <= 99)
               && !ranges_meet(f[p], l[p], meta_first, meta_last);
        end
      end
      if (en[0] && en[1]) ok = ok && !ranges_meet(f[0], l[0], f[1], l[1]);
      checks_ok = ok;
      bound_fail = '0;
      for (int p = 0; p < 2; p++) begin
        cap[p] = (ok && en[p]) ? ref_capacity(g, mreg[APages], mreg[part_addr(p, 0)],
                                              mreg[part_addr(p, 4)]) : 0;
        if (checks_ok && en[p]) bound_fail[p] = !ref_bound_ok(g, mreg[APages], l[p] - f[p] + 1, cap[p]);
        if (en[p]) ok = ok && (base[p] + cap[p] <= 64'h4000_0000);
      end
      ok = ok && (bound_fail == '0);
      if (en[0] && en[1] && cap[0] != 0 && cap[1] != 0) begin
        ok = ok && !((base[0] < base[1] + cap[1]) && (base[1] < base[0] + cap[0]));
      end
      return ok;
    endfunction

    static task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [1:0] resp);
      int unsigned watchdog;
      fork
        begin
          repeat ($urandom_range(0, 3)) @(posedge clk);
          axil_req.aw_valid <= 1'b1;
          axil_req.aw_addr  <= addr;
          axil_req.aw_prot  <= 3'($urandom);
          do @(posedge clk); while (!axil_rsp.aw_ready && !abort_traffic);
          axil_req.aw_valid <= 1'b0;
          axil_req.aw_addr  <= 12'($urandom);
        end
        begin
          repeat ($urandom_range(0, 3)) @(posedge clk);
          axil_req.w_valid <= 1'b1;
          axil_req.w_data  <= data;
          axil_req.w_strb  <= strb;
          do @(posedge clk); while (!axil_rsp.w_ready && !abort_traffic);
          axil_req.w_valid <= 1'b0;
          axil_req.w_data  <= $urandom;
        end
      join
      resp = 2'bxx;
      watchdog = 0;
      axil_req.b_ready <= ($urandom_range(0, 2) != 0);
      forever begin
        @(posedge clk);
        if (abort_traffic) break;
        if (axil_rsp.b_valid && b_valid_cycle < 0) b_valid_cycle = cycle;
        if (axil_rsp.b_valid && axil_req.b_ready) begin
          resp = axil_rsp.b_resp;
          break;
        end
        axil_req.b_ready <= ($urandom_range(0, 2) != 0);
        if (++watchdog > WatchdogCycles) $fatal(1, "write to %03h got no response", addr);
      end
      axil_req.b_ready <= 1'b0;
    endtask

    static task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                             output logic [1:0] resp);
      int unsigned watchdog;
      repeat ($urandom_range(0, 2)) @(posedge clk);
      axil_req.ar_valid <= 1'b1;
      axil_req.ar_addr  <= addr | 12'($urandom_range(0, 3));
      do @(posedge clk); while (!axil_rsp.ar_ready && !abort_traffic);
      ar_bbt_ready = bbt_ready;
      axil_req.ar_valid <= 1'b0;
      data = 'x;
      resp = 2'bxx;
      watchdog = 0;
      axil_req.r_ready <= ($urandom_range(0, 2) != 0);
      forever begin
        @(posedge clk);
        if (abort_traffic) break;
        if (axil_rsp.r_valid && axil_req.r_ready) begin
          data = axil_rsp.r_data;
          resp = axil_rsp.r_resp;
          break;
        end
        axil_req.r_ready <= ($urandom_range(0, 2) != 0);
        if (++watchdog > WatchdogCycles) $fatal(1, "read of %03h got no response", addr);
      end
      axil_req.r_ready <= 1'b0;
    endtask

    static function automatic logic [31:0] expected_read(logic [11:0] addr, output logic [1:0] resp);
      logic [31:0] value;
      int index;
      resp = AxiRespOkay;
      value = '0;
      if (stat_reg(addr, index) != StatNone) begin
        value = stat_expect;
      end else if (mmask.exists(addr)) begin
        value = mreg[addr];
      end else begin
        case (addr)
          AId: value = 32'h4D57_0100;
          ACtrl: value = {31'b0, m_enable};
          AStatus: value = {22'b0, m_space_err, ar_bbt_ready, m_cfg_err, pwr_fail, m_merr, m_mbusy,
                            m_fbusy, state_ready && !m_fbusy, m_enable};
          AIrqStatus: value = {24'b0, m_irq_status};
          ASqTail: value = {26'b0, m_sq_tail};
          ACqHead: value = {26'b0, m_cq_head};
          ASqHead: value = {26'b0, sq_head};
          ACqTail: value = {26'b0, cq_tail};
          AJrnlHead: value = jrnl_head;
          AJrnlDurable: value = jrnl_durable;
          ASbCount: value = 32'(m_info.count);
          ASbCap: value = 32'(m_info.capacity);
          ASbState: value = {21'b0, m_info.owner, 3'b0, m_info.part, 1'b0, m_info.state};
          ASbErase: value = 32'(m_info.erase_count);
          ASbMaskLo: value = m_mask[31:0];
          ASbMaskHi: value = m_mask[63:32];
          default: begin
            if (addr == part_addr(0, 12) || addr == part_addr(1, 12)) begin
              value = 32'(m_capacity[addr[5]]);
            end else if (addr == part_addr(0, 16) || addr == part_addr(1, 16)) begin
              value = 32'(part_wptr[addr[5]]);
            end else if (addr == part_addr(0, 20) || addr == part_addr(1, 20)) begin
              value = 32'(free_count[addr[5]]);
            end else if (addr == part_addr(0, 24) || addr == part_addr(1, 24)) begin
              value = {m_below[addr[5]], 19'b0, usable_count[addr[5]]};
            end else begin
              resp = AxiRespSlvErr;
            end
          end
        endcase
      end
      return value;
    endfunction

    static task automatic check_read(logic [11:0] addr);
      logic [31:0] data;
      logic [31:0] expected;
      logic [1:0] resp;
      logic [1:0] expected_resp;
      axil_read(addr, data, resp);
      expected = expected_read(addr, expected_resp);
      if (data !== expected || resp !== expected_resp) begin
        $fatal(1, "read %03h: got %08h/%0d, expected %08h/%0d", addr, data, resp, expected,
               expected_resp);
      end
      checks++;
    endtask

    // Predict the response and the effect of a write, then perform it
    static task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [1:0] resp;
      logic [1:0] expected_resp;
      bit err;
      bit known;
      bit cfg_checks;
      bit cfg_ok;
      longint unsigned cap[2];
      logic [1:0] bound_fail;
      int unsigned format_before;
      int unsigned mount_before;
      int unsigned bbt_before;
      int unsigned doorbells_before;
      bit enabling;
      int write_start;

      known = mmask.exists(addr) || addr inside {ACtrl, AIrqStatus, ASqTail, ACqHead};
      err = !known || (strb != 4'hF);
      if (known && mprot.exists(addr) && mprot[addr] && m_enable) err = 1;
      if (addr inside {ASqTail, ACqHead} && !m_enable) err = 1;
      if (addr == ACtrl && (data[1] || data[2])
          && (!data[0] || (data[1] && data[2]) || m_fbusy || m_mbusy)) err = 1;
      if (addr == ACtrl && data[1] && m_enable) err = 1;
      enabling = !err && addr == ACtrl && data[0] && !m_enable;
      cfg_ok = 1;
      if (enabling) cfg_ok = ref_config_ok(cfg_checks, cap, bound_fail);
      if (enabling && cfg_checks && data[1]) begin
        cfg_ok = cfg_ok && ref_meta_ok(cap, longint'(mreg[AMetaSb][26:16])
                                            - longint'(mreg[AMetaSb][10:0]) + 1);
      end
      expected_resp = (err || !cfg_ok) ? AxiRespSlvErr : AxiRespOkay;

      format_before = format_pulses;
      mount_before = mount_pulses;
      bbt_before = bbt_seen.size();
      doorbells_before = doorbells_seen.size();
      info_rsp_cycle = -1;
      mask_rsp_cycle = -1;
      bbt_accept_cycle = -1;
      b_valid_cycle = -1;

      write_start = cycle;
      axil_write(addr, data, strb, resp);
      if (abort_traffic) return;
      // The enable check takes at most 200 cycles, after up to 3 cycles of address delay
      if (enabling && (b_valid_cycle - write_start > 205)) begin
        $fatal(1, "enable answered after %0d cycles", b_valid_cycle - write_start);
      end
      if (enabling && (b_valid_cycle - write_start > enable_cycles_max)) begin
        enable_cycles_max = b_valid_cycle - write_start;
      end
      if (resp !== expected_resp) begin
        $fatal(1, "write %03h=%08h strb %h: resp %0d, expected %0d", addr, data, strb, resp,
               expected_resp);
      end
      checks++;

      // Apply the effect to the model
      if (!err) begin
        if (mmask.exists(addr)) mreg[addr] = data & mmask[addr];
        case (addr)
          ACtrl: begin
            if (!data[0]) begin
              m_enable = 0;
              m_fbusy = 0;
              m_mbusy = 0;
            end else if (enabling) begin
              m_cfg_err = !cfg_ok;
              m_space_err = bound_fail;
              m_below[0] = 0;
              m_below[1] = 0;
              m_capacity[0] = 31'(cap[0]);
              m_capacity[1] = 31'(cap[1]);
              if (cfg_ok) begin
                m_enable = 1;
                m_sq_tail = '0;
                m_cq_head = '0;
                m_fbusy = data[1];
                m_mbusy = data[2];
                if (data[2]) m_merr = 0;
              end
            end else if (data[2]) begin
              m_mbusy = 1;
              m_merr = 0;
            end
          end
          AIrqStatus: m_irq_status = m_irq_status & ~data[7:0];
          ASqTail: m_sq_tail = data[5:0];
          ACqHead: m_cq_head = data[5:0];
          ASbSel: begin
            m_info = stub_info(data[10:0]);
            m_mask = stub_mask(data[10:0]);
            if (info_rsp_cycle < 0 || mask_rsp_cycle < 0) $fatal(1, "window B before lookups");
            if (b_valid_cycle <= info_rsp_cycle || b_valid_cycle <= mask_rsp_cycle) begin
              $fatal(1, "window B at %0d, answers at %0d and %0d", b_valid_cycle, info_rsp_cycle,
                     mask_rsp_cycle);
            end
          end
          default: ;
        endcase
      end

      // Side outputs
      repeat (2) @(posedge clk);
      if (!err && cfg_ok && addr == ACtrl && data[0] && data[1]) begin
        if (format_pulses != format_before + 1) $fatal(1, "format start pulses %0d", format_pulses - format_before);
      end else if (format_pulses != format_before) begin
        $fatal(1, "unexpected format start");
      end
      if (!err && cfg_ok && addr == ACtrl && data[0] && data[2]) begin
        if (mount_pulses != mount_before + 1) $fatal(1, "mount start missing");
      end else if (mount_pulses != mount_before) begin
        $fatal(1, "unexpected mount start");
      end
      if (!err && addr == ABbt) begin
        if (bbt_seen.size() != bbt_before + 1) $fatal(1, "bad-block write missing");
        if (bbt_seen[$] !== bbt_wr_t'{block: data[10:0], member: data[21:16], bad: data[31]}) begin
          $fatal(1, "bad-block payload %p for %08h", bbt_seen[$], data);
        end
        if (b_valid_cycle <= bbt_accept_cycle) $fatal(1, "BBT B before acceptance");
      end else if (bbt_seen.size() != bbt_before) begin
        $fatal(1, "unexpected bad-block write");
      end
      if (!err && addr inside {ASqTail, ACqHead}) begin
        if (doorbells_seen.size() != doorbells_before + 1) $fatal(1, "doorbell pulse missing");
        if (addr == ASqTail && !(doorbells_seen[$].sq_tail_set && doorbells_seen[$].sq_tail == data[5:0]
                                 && !doorbells_seen[$].cq_head_set)) $fatal(1, "SQ doorbell wrong");
        if (addr == ACqHead && !(doorbells_seen[$].cq_head_set && doorbells_seen[$].cq_head == data[5:0]
                                 && !doorbells_seen[$].sq_tail_set)) $fatal(1, "CQ doorbell wrong");
      end else if (doorbells_seen.size() != doorbells_before) begin
        $fatal(1, "unexpected doorbell");
      end
    endtask

    // Request a format on a running block: SLVERR, no start, still enabled and not busy
    static task automatic refuse_format_while_enabled();
      logic [1:0] resp;
      logic [31:0] status;
      int unsigned format_before;
      if (!m_enable) $fatal(1, "format refusal check needs an enabled block");
      format_before = format_pulses;
      axil_write(ACtrl, 32'h3, 4'hF, resp);
      if (resp !== AxiRespSlvErr) $fatal(1, "format while enabled: resp %0d, expected SLVERR", resp);
      repeat (4) @(posedge clk);
      if (format_pulses != format_before) $fatal(1, "format while enabled started a format");
      axil_read(AStatus, status, resp);
      if (status[0] !== 1'b1 || status[2] !== 1'b0) $fatal(1, "format while enabled: STATUS %08h", status);
      checks++;
    endtask

    // Compare cfg_o with the model registers
    static task automatic check_cfg();
      logic [31:0] g;
      g = mreg[AGeometry];
      if (cfg.enable !== m_enable || cfg.channels !== g[3:0] || cfg.dies_per_ch !== g[6:4]
          || cfg.planes !== g[9:8] || cfg.cell_mode !== cell_mode_e'(g[12])
          || cfg.blocks !== mreg[ABlocks][11:0] || cfg.pages_tlc !== mreg[APages][11:0]
          || cfg.pages_pslc !== mreg[APages][27:16]
          || cfg.pages !== (g[12] ? mreg[APages][27:16] : mreg[APages][11:0])) begin
        $fatal(1, "cfg geometry mismatch");
      end
      if (cfg.sq_base !== {mreg[12'h044][7:0], mreg[12'h040]}
          || cfg.cq_base !== {mreg[12'h04C][7:0], mreg[12'h048]}
          || cfg.map_base !== {mreg[12'h064][7:0], mreg[12'h060]}
          || cfg.bitmap_base !== {mreg[12'h06C][7:0], mreg[12'h068]}
          || cfg.scratch_base !== {mreg[12'h074][7:0], mreg[12'h070]}) begin
        $fatal(1, "cfg base mismatch");
      end
      if (cfg.meta_sb_first !== mreg[AMetaSb][10:0] || cfg.meta_sb_last !== mreg[AMetaSb][26:16]
          || cfg.gc_start !== mreg[12'h084][10:0] || cfg.gc_reserve !== mreg[12'h088][10:0]
          || cfg.bucket_shift !== mreg[12'h08C][4:0] || cfg.pace_limit !== mreg[12'h090][15:0]
          || cfg.pad_timeout !== mreg[12'h094][15:0] || cfg.retry_max !== mreg[12'h098][2:0]
          || cfg.ckpt_rate !== mreg[12'h09C][3:0] || cfg.wl_threshold !== mreg[12'h0A0][15:0]
          || cfg.min_members !== mreg[AMinMembers][6:0]) begin
        $fatal(1, "cfg policy mismatch");
      end
      for (int p = 0; p < 2; p++) begin
        if (cfg.part[p].enable !== mreg[part_addr(p, 0)][0]
            || cfg.part[p].mode !== part_mode_e'(mreg[part_addr(p, 0)][1])
            || cfg.part[p].policy !== gc_policy_e'(mreg[part_addr(p, 0)][2])
            || cfg.part[p].op_pct !== mreg[part_addr(p, 0)][14:8]
            || cfg.part[p].sb_first !== mreg[part_addr(p, 4)][10:0]
            || cfg.part[p].sb_last !== mreg[part_addr(p, 4)][26:16]
            || cfg.part[p].map_base !== mreg[part_addr(p, 8)][29:0]
            || cfg.part[p].capacity !== m_capacity[p]) begin
          $fatal(1, "cfg partition %0d mismatch", p);
        end
      end
      checks++;
    endtask

    static task automatic check_all_registers();
      foreach (rw_regs[i]) check_read(rw_regs[i].addr);
      check_read(AId);
      check_read(ACtrl);
      check_read(AStatus);
      check_read(AIrqStatus);
      check_read(ASqTail);
      check_read(ACqHead);
      check_read(ASqHead);
      check_read(ACqTail);
      check_read(AJrnlHead);
      check_read(AJrnlDurable);
      for (int p = 0; p < 2; p++) begin
        check_read(part_addr(p, 12));
        check_read(part_addr(p, 16));
        check_read(part_addr(p, 20));
      end
      check_read(ASbCount);
      check_read(ASbCap);
      check_read(ASbState);
      check_read(ASbErase);
      check_read(ASbMaskLo);
      check_read(ASbMaskHi);
      check_stat_registers();
    endtask

    static task automatic check_stat_registers();
      for (int i = 0; i < NumStatCounts; i++) check_read(AStatCount + 12'(4 * i));
      for (int i = 0; i < RetryLevels; i++) check_read(AStatRetry + 12'(4 * i));
      for (int p = 0; p < 2; p++) check_read(AStatWait + 12'(4 * p));
      for (int i = 0; i < NumStatTotals; i++) check_read(AStatTotal + 12'(4 * i));
    endtask

    static function automatic logic [11:0] random_stat_addr();
      case ($urandom_range(0, 3))
        0: return AStatCount + 12'(4 * $urandom_range(0, NumStatCounts - 1));
        1: return AStatRetry + 12'(4 * $urandom_range(0, RetryLevels - 1));
        2: return AStatWait + 12'(4 * $urandom_range(0, 1));
        default: return AStatTotal + 12'(4 * $urandom_range(0, NumStatTotals - 1));
      endcase
    endfunction

    // Read a statistics register and compare it with a fixed value as well as the model
    static task automatic expect_stat(logic [11:0] addr, logic [31:0] value, string what);
      logic [31:0] data;
      logic [1:0] resp;
      axil_read(addr, data, resp);
      if (data !== value || data !== stat_expect || resp !== AxiRespOkay) begin
        $fatal(1, "%s at %03h: read %08h, expected %08h, model %08h", what, addr, data, value,
               stat_expect);
      end
      checks++;
    endtask

    // Pulse one total's event n times and check the limit interrupt after the last one
    static task automatic pulse_total(int index, int n, bit expect_irq);
      stat_evt_t e;
      repeat (n) begin
        e = '0;
        case (index)
          0: e.prog_failed = 1'b1;
          1: e.erase_failed = 1'b1;
          2: e.lost = 1'b1;
          default: e.recon = 1'b1;
        endcase
        stat_evt <= e;
        @(posedge clk);
        stat_evt <= '0;
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
      repeat (5) @(posedge clk);
      if (irq !== expect_irq) $fatal(1, "total %0d: irq_o %b after %0d events", index, irq, n);
      check_read(AIrqStatus);
      check_read(AStatTotal + 12'(4 * index));
      if (expect_irq) model_write(AIrqStatus, 32'h40);
      check_irq();
    endtask

    static task automatic random_config(bit make_valid);
      int unsigned channels;
      int unsigned dies;
      int unsigned planes;
      int unsigned blocks;
      int unsigned cut;
      int unsigned meta_len;
      logic [31:0] value;
      if ($urandom_range(0, 3) == 0) begin
        channels = 8;
        dies = 4;
        planes = 2;
        blocks = 2048;
      end else begin
        channels = $urandom_range(1, 8);
        dies = $urandom_range(1, 4);
        planes = (channels * dies == 1) ? 2 : $urandom_range(1, 2);
        blocks = $urandom_range(8, 2048);
      end
      model_write(AGeometry, 32'(channels) | (32'(dies) << 4) | (32'(planes) << 8)
                  | (32'($urandom_range(0, 1)) << 12));
      model_write(ABlocks, 32'(blocks));
      model_write(APages, ($urandom_range(0, 1) ? 32'd2048 : 32'($urandom_range(1, 2048)))
                  | (32'($urandom_range(1, 2048)) << 16));
      model_write(AMinMembers, 32'($urandom_range(2, channels * dies * planes)));
      model_write(ACkptRate, 32'($urandom_range(0, 15)));
      model_write(12'h084, 32'($urandom_range(2, 4)));

      // Metadata first, then partition 0, then partition 1
      meta_len = $urandom_range(1, 6);
      model_write(AMetaSb, 32'(meta_len - 1) << 16);
      cut = $urandom_range(meta_len, blocks - 2);
      model_write(part_addr(0, 4), 32'(meta_len) | (32'(cut) << 16));
      model_write(part_addr(1, 4), 32'(cut + 1) | (32'(blocks - 1) << 16));
      for (int p = 0; p < 2; p++) begin
        value = 32'($urandom_range(0, 1) ? 1 : ($urandom_range(0, 3) != 0));
        value |= 32'($urandom_range(0, 3)) << 1;
        value |= 32'($urandom_range(0, 99)) << 8;
        model_write(part_addr(p, 0), value);
      end
      model_write(part_addr(0, 8), 32'($urandom_range(0, 1000)));
      model_write(part_addr(1, 8), 32'h2000_0000 + 32'($urandom_range(0, 1000)));

      // Break one rule
      if (!make_valid) begin
        case ($urandom_range(0, 10))
          0: model_write(AGeometry, 32'h0000_0248 & ~32'hF);
          1: model_write(AGeometry, 32'h0000_0249);
          2: model_write(ABlocks, 32'd0);
          3: model_write(APages, 32'h0800_0000);
          4: model_write(AMinMembers, 32'd1);
          5: model_write(AMetaSb, 32'h0000_0001);
          6: model_write(part_addr(0, 4), 32'd0 | (32'(cut) << 16));
          7: model_write(part_addr(1, 4), 32'(cut) | (32'(blocks - 1) << 16));
          8: model_write(part_addr(0, 0), 32'h0000_6401);
          9: model_write(12'h084, 32'($urandom_range(0, 1)));
          default: model_write(part_addr(1, 8), 32'h3FFF_FFF0);
        endcase
      end
    endtask

    // Check that nothing is accepted or offered while reset is low
    // Format at the smallest metadata range and one superblock below it
    static task automatic meta_range_case(logic [31:0] geometry, int unsigned blocks, logic [31:0] pages,
                                          int unsigned split, int unsigned data_last, bit two_parts,
                                          int unsigned rate);
      longint unsigned cap[2];
      longint unsigned range_min;
      int unsigned op;
      bit bound_ok;
      model_write(ACtrl, 32'h0);
      model_write(AGeometry, geometry);
      model_write(ABlocks, 32'(blocks));
      model_write(APages, pages);
      model_write(AMinMembers, 32'd2);
      model_write(12'h084, 32'd4);
      model_write(ACkptRate, 32'(rate));
      model_write(part_addr(0, 4), 32'(split) << 16);
      model_write(part_addr(0, 8), 32'd0);
      model_write(part_addr(1, 4), 32'(split + 1) | (32'(data_last) << 16));
      model_write(part_addr(1, 8), 32'h2000_0000);

      // Find the smallest OP_PCT that passes the space bound
      for (op = 0; op < 100; op++) begin
        model_write(part_addr(0, 0), 32'h1 | (32'(op) << 8));
        model_write(part_addr(1, 0), (two_parts ? 32'h1 : 32'h0) | (32'(op) << 8));
        bound_ok = 1;
        for (int p = 0; p < 2; p++) begin
          cap[p] = 0;
          if (p == 1 && !two_parts) continue;
          cap[p] = ref_capacity(geometry, pages, mreg[part_addr(p, 0)], mreg[part_addr(p, 4)]);
          bound_ok = bound_ok && ref_bound_ok(geometry, pages, longint'(mreg[part_addr(p, 4)][26:16])
                                              - longint'(mreg[part_addr(p, 4)][10:0]) + 1, cap[p]);
          bound_ok = bound_ok && (cap[p] < 64'h2000_0000);
        end
        if (bound_ok) break;
      end
      if (!bound_ok) $fatal(1, "metadata range case: no OP_PCT passes the space bound");

      // Find the smallest range the reference accepts
      range_min = 0;
      for (longint unsigned r = 1; r <= blocks - data_last - 1; r++) begin
        if (ref_meta_ok(cap, r)) begin
          range_min = r;
          break;
        end
      end
      if (range_min < 2) $fatal(1, "metadata range case: minimum %0d out of reach", range_min);
      $display("[tb_csr] metadata range: N %0d, %0d superblocks needed, smallest range %0d, OP_PCT %0d",
               ref_round_items(cap), ref_meta_needed(cap), range_min, op);

      // Refuse one below, enable without format there, then format at the minimum
      model_write(AMetaSb, 32'(data_last + 1) | (32'(data_last + range_min - 1) << 16));
      model_write(ACtrl, 32'h3);
      if (m_enable || !m_cfg_err) $fatal(1, "metadata range %0d below the minimum was formatted",
                                         range_min - 1);
      check_read(AStatus);
      check_read(part_addr(0, 12));
      model_write(ACtrl, 32'h1);
      if (!m_enable) $fatal(1, "enable without format refused by the metadata range");
      model_write(ACtrl, 32'h0);
      model_write(AMetaSb, 32'(data_last + 1) | (32'(data_last + range_min) << 16));
      model_write(ACtrl, 32'h3);
      if (!m_enable || !m_fbusy) $fatal(1, "metadata range %0d at the minimum refused", range_min);
      check_read(AStatus);
      model_write(ACtrl, 32'h0);

      // Check one superblock above the minimum
      model_write(AMetaSb, 32'(data_last + 1) | (32'(data_last + range_min + 1) << 16));
      model_write(ACtrl, 32'h3);
      if (!m_enable) $fatal(1, "metadata range %0d above the minimum refused", range_min + 1);
      check_read(AStatus);
      model_write(ACtrl, 32'h0);
    endtask

    // Format one partition with an explicit metadata range, against a stated outcome
    static task automatic meta_limit_case(string what, logic [31:0] geometry, int unsigned blocks,
                                          logic [31:0] pages, int unsigned min_members,
                                          int unsigned data_last, int unsigned meta_first,
                                          int unsigned meta_last, bit expect_ok);
      longint unsigned cap[2];
      int unsigned op;
      bit bound_ok;
      model_write(ACtrl, 32'h0);
      model_write(AGeometry, geometry);
      model_write(ABlocks, 32'(blocks));
      model_write(APages, pages);
      model_write(AMinMembers, 32'(min_members));
      model_write(12'h084, 32'd4);
      model_write(ACkptRate, 32'd8);
      model_write(part_addr(0, 4), 32'(data_last) << 16);
      model_write(part_addr(0, 8), 32'd0);
      model_write(part_addr(1, 0), 32'h0);

      // Find the smallest OP_PCT that passes the space bound
      for (op = 0; op < 100; op++) begin
        model_write(part_addr(0, 0), 32'h1 | (32'(op) << 8));
        cap[0] = ref_capacity(geometry, pages, mreg[part_addr(0, 0)], mreg[part_addr(0, 4)]);
        cap[1] = 0;
        bound_ok = ref_bound_ok(geometry, pages, longint'(data_last) + 1, cap[0])
                   && (cap[0] <= 64'h4000_0000);
        if (bound_ok) break;
      end
      if (!bound_ok) $fatal(1, "%s: no OP_PCT passes the space bound", what);

      // Format, then enable alone, which the metadata range never refuses
      model_write(AMetaSb, 32'(meta_first) | (32'(meta_last) << 16));
      model_write(ACtrl, 32'h3);
      if (m_enable != expect_ok || m_cfg_err == expect_ok) begin
        $fatal(1, "%s: format outcome %0d, expected %0d", what, m_enable, expect_ok);
      end
      check_read(AStatus);
      model_write(ACtrl, 32'h0);
      model_write(ACtrl, 32'h1);
      if (!m_enable) $fatal(1, "%s: enable without format refused", what);
      model_write(ACtrl, 32'h0);
      if (expect_ok) $display("[tb_csr] metadata limit: %s, format accepted", what);
      else $display("[tb_csr] metadata limit: %s, format refused", what);
    endtask

    static task automatic hold_reset(int unsigned cycles);
      rst_n <= 1'b0;
      repeat (cycles) begin
        @(posedge clk);
        #1;
        if (axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.ar_ready || axil_rsp.b_valid
            || axil_rsp.r_valid || info_req_valid || mask_req_valid || bbt_wr_valid
            || format_start || mount_start || doorbell.sq_tail_set || doorbell.cq_head_set
            || irq || cfg.enable) begin
          $fatal(1, "port active during reset");
        end
      end
    endtask

    // Access in the first cycle after reset: AW, W and AR all valid at once
    static task automatic first_cycle_access();
      logic [31:0] enable_value;
      int unsigned waited;
      enable_value = 32'($urandom_range(1, 63));
      @(negedge clk);
      rst_n = 1'b1;
      axil_req.aw_valid = 1'b1;
      axil_req.aw_addr = AIrqEnable;
      axil_req.w_valid = 1'b1;
      axil_req.w_data = enable_value;
      axil_req.w_strb = 4'hF;
      axil_req.ar_valid = 1'b1;
      axil_req.ar_addr = AId;
      axil_req.b_ready = 1'b1;
      axil_req.r_ready = 1'b1;
      waited = 0;
      fork
        begin
          do @(posedge clk); while (!axil_rsp.aw_ready);
          axil_req.aw_valid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!axil_rsp.w_ready);
          axil_req.w_valid <= 1'b0;
        end
        begin
          do begin
            @(posedge clk);
            waited++;
          end while (!axil_rsp.ar_ready);
          axil_req.ar_valid <= 1'b0;
          do @(posedge clk); while (!axil_rsp.r_valid);
          if (axil_rsp.r_data !== 32'h4D57_0100 || axil_rsp.r_resp !== AxiRespOkay) begin
            $fatal(1, "first-cycle read %08h", axil_rsp.r_data);
          end
        end
        begin
          do @(posedge clk); while (!axil_rsp.b_valid);
          if (axil_rsp.b_resp !== AxiRespOkay) $fatal(1, "first-cycle write refused");
        end
      join
      if (waited > 2) $fatal(1, "first access accepted after %0d cycles", waited);
      axil_req.b_ready <= 1'b0;
      axil_req.r_ready <= 1'b0;
      mreg[AIrqEnable] = enable_value;
      check_read(AIrqEnable);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    logic [1:0] resp;
    logic [31:0] data;
    logic [11:0] addr;
    bit valid_config;
    int unsigned enables_ok;
    int unsigned enables_refused;
    int unsigned bbt_before_hold;

    axil_req = '0;
    irq_event = '0;
    stat_evt = '0;
    format_done = 1'b0;
    mount_done = 1'b0;
    mount_error = 1'b0;
    state_ready = 1'b0;
    pwr_fail = 1'b0;
    sq_head = 6'd17;
    cq_tail = 6'd42;
    jrnl_head = 32'h1234_5678;
    jrnl_durable = 32'h1234_5000;
    part_wptr[0] = 31'h0ABC_DEF0;
    part_wptr[1] = 31'h7000_0001;
    free_count[0] = 12'd123;
    free_count[1] = 12'd2048;
    usable_count[0] = 12'd32;
    usable_count[1] = 12'd28;
    bbt_ready = 1'b0;
    Host::model_reset();

    // Reset, then an access in the first cycle after it
    $display("[tb_csr] reset and first-cycle access");
    Host::hold_reset(5);
    Host::first_cycle_access();

    // Reset values
    $display("[tb_csr] reset values");
    Host::hold_reset(3);
    Host::model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    Host::check_all_registers();
    Host::check_cfg();

    // Access types while disabled
    $display("[tb_csr] access types");
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr == ABbt) continue;
      Host::model_write(rw_regs[i].addr, $urandom);
      Host::check_read(rw_regs[i].addr);
      Host::model_write(rw_regs[i].addr, 32'hFFFF_FFFF);
      Host::check_read(rw_regs[i].addr);
      Host::model_write(rw_regs[i].addr, 32'h0);
      Host::check_read(rw_regs[i].addr);
      Host::model_write(rw_regs[i].addr, $urandom, 4'($urandom_range(0, 14)));
      Host::check_read(rw_regs[i].addr);
    end
    foreach (addr_list_ro[i]) begin
      Host::model_write(addr_list_ro[i], $urandom);
      Host::check_read(addr_list_ro[i]);
    end
    for (logic [11:0] a = AStatCount; a < AStatLimit + 12'h10; a += 12'h4) begin
      Host::model_write(a, $urandom);
      Host::check_read(a);
    end
    for (int i = 0; i < 40; i++) begin
      addr = 12'($urandom_range(2, 1023) * 4);
      Host::model_write(addr, $urandom);
      Host::check_read(addr);
    end
    Host::model_write(ASqTail, 32'd5);
    Host::model_write(ACqHead, 32'd9);
    Host::check_cfg();

    // Bad-block window with a slow table
    $display("[tb_csr] bad-block window");
    bbt_hold_low = 1;
    bbt_before_hold = bbt_seen.size();
    fork
      Host::model_write(ABbt, 32'h8025_0123);
      begin
        repeat (30) @(posedge clk);
        if (bbt_seen.size() != bbt_before_hold) $fatal(1, "bad-block write passed a busy table");
        bbt_hold_low = 0;
      end
    join
    Host::check_read(ABbt);
    for (int i = 0; i < 30; i++) begin
      bbt_busy_percent = $urandom_range(0, 90);
      Host::model_write(ABbt, $urandom);
      Host::check_read(AStatus);
    end
    bbt_busy_percent = 30;

    // Superblock window
    $display("[tb_csr] superblock window");
    for (int i = 0; i < 40; i++) begin
      info_delay_max = $urandom_range(0, 12);
      Host::model_write(ASbSel, $urandom);
      Host::check_read(ASbSel);
      Host::check_read(ASbCount);
      Host::check_read(ASbCap);
      Host::check_read(ASbState);
      Host::check_read(ASbErase);
      Host::check_read(ASbMaskLo);
      Host::check_read(ASbMaskHi);
    end

    // Capacity, configuration check, protection and doorbells
    $display("[tb_csr] enable and capacity over %0d configurations", NumConfigs);
    enables_ok = 0;
    enables_refused = 0;
    for (int n = 0; n < NumConfigs; n++) begin
      valid_config = ($urandom_range(0, 3) != 0);
      Host::random_config(valid_config);
      Host::model_write(ACtrl, 32'h1 | ($urandom_range(0, 3) == 0 ? 32'h2 : 32'h0));
      if (m_enable) enables_ok++;
      else enables_refused++;
      Host::check_read(AStatus);
      Host::check_read(Host::part_addr(0, 12));
      Host::check_read(Host::part_addr(1, 12));
      Host::check_cfg();
      if (m_enable) begin
        // Protected registers refuse, doorbells pass
        for (int i = 0; i < 6; i++) begin
          int unsigned pick;
          pick = $urandom_range(0, rw_regs.size() - 1);
          Host::model_write(rw_regs[pick].addr, $urandom);
          Host::check_read(rw_regs[pick].addr);
        end
        Host::model_write(ASqTail, $urandom);
        Host::model_write(ACqHead, $urandom);
        Host::check_read(ASqTail);
        Host::check_read(ACqHead);
        Host::check_cfg();
        if (m_fbusy) begin
          format_done <= 1'b1;
          @(posedge clk);
          format_done <= 1'b0;
          m_fbusy = 0;
          m_irq_status[IrqFormatDone] = 1'b1;
          irq_event <= 6'b000010;
          @(posedge clk);
          irq_event <= '0;
          Host::check_read(AStatus);
        end
      end
      Host::model_write(ACtrl, 32'h0);
      Host::check_read(AStatus);
    end
    $display("[tb_csr] %0d enables accepted, %0d refused, longest answer %0d cycles", enables_ok,
             enables_refused, enable_cycles_max);
    if (enables_ok < NumConfigs / 3 || enables_refused < NumConfigs / 10) begin
      $fatal(1, "configuration mix too thin");
    end

    // Directed capacity: the worked example of the specification
    Host::model_write(AGeometry, 32'h0000_0222);
    Host::model_write(ABlocks, 32'd64);
    Host::model_write(APages, 32'h0020_0040);
    Host::model_write(AMinMembers, 32'd2);
    Host::model_write(12'h084, 32'd4);
    Host::model_write(AMetaSb, 32'h0003_0000);
    Host::model_write(Host::part_addr(0, 4), 32'h0023_0004);
    Host::model_write(Host::part_addr(0, 0), 32'h0000_0701);
    Host::model_write(Host::part_addr(0, 8), 32'd0);
    Host::model_write(Host::part_addr(1, 0), 32'h0000_0000);
    Host::model_write(ACtrl, 32'h1);
    Host::check_read(Host::part_addr(0, 12));
    Host::axil_read(Host::part_addr(0, 12), data, resp);
    if (data != 32'd53329) $fatal(1, "worked example capacity %0d", data);

    // The worked example holds 4,015 spare units against a bound of 15,104, so its
    // enable is refused, and OP_PCT 27 is the smallest that passes for 32 superblocks
    Host::axil_read(AStatus, data, resp);
    if (m_enable || data[9:8] != 2'b01) $fatal(1, "worked example enabled, STATUS %08h", data);
    Host::model_write(Host::part_addr(0, 0), 32'h0000_1A01);
    Host::model_write(ACtrl, 32'h1);
    if (m_enable) $fatal(1, "OP_PCT 26 passed the space bound");
    Host::model_write(Host::part_addr(0, 0), 32'h0000_1B01);
    Host::model_write(ACtrl, 32'h1);
    if (!m_enable) $fatal(1, "OP_PCT 27 failed the space bound");
    Host::check_read(AStatus);

    // Format and mount control
    $display("[tb_csr] format and mount");
    Host::refuse_format_while_enabled();
    Host::model_write(ACtrl, 32'h0);
    Host::model_write(ACtrl, 32'h3);
    Host::check_read(AStatus);
    Host::model_write(ACtrl, 32'h5);
    Host::model_write(ACtrl, 32'h3);

    // Read STATUS with the journal ready while FORMAT_BUSY is still set
    begin
      logic ready_before;
      ready_before = state_ready;
      state_ready  = 1'b1;
      @(posedge clk);
      Host::check_read(AStatus);
      state_ready = ready_before;
    end

    format_done <= 1'b1;
    @(posedge clk);
    format_done <= 1'b0;
    m_fbusy = 0;
    Host::check_read(AStatus);
    Host::refuse_format_while_enabled();
    Host::model_write(ACtrl, 32'h7);
    Host::model_write(ACtrl, 32'h2);
    Host::model_write(ACtrl, 32'h5);
    Host::check_read(AStatus);
    mount_done <= 1'b1;
    mount_error <= 1'b1;
    @(posedge clk);
    mount_done <= 1'b0;
    mount_error <= 1'b0;
    m_mbusy = 0;
    m_merr = 1;
    Host::check_read(AStatus);
    state_ready = 1'b1;
    Host::check_read(AStatus);
    Host::model_write(ACtrl, 32'h5);
    Host::check_read(AStatus);
    Host::model_write(ACtrl, 32'h0);
    Host::check_read(AStatus);

    // Space bound: the refusal names the partition, and a loss of usable superblocks
    // after the enable sets BELOW and SPACE_LOW
    $display("[tb_csr] space bound");
    Host::model_write(Host::part_addr(1, 4), 32'h003F_0024);
    Host::model_write(Host::part_addr(1, 8), 32'h1000_0000);
    for (int n = 0; n < 4; n++) begin
      Host::model_write(Host::part_addr(0, 0), (n[0] ? 32'h0000_1A01 : 32'h0000_1B01));
      Host::model_write(Host::part_addr(1, 0), (n[1] ? 32'h0000_1401 : 32'h0000_1E01));
      Host::model_write(ACtrl, 32'h1);
      Host::axil_read(AStatus, data, resp);
      if (data[9:8] != 2'(n) || data[6] != (n != 0) || data[0] != (n == 0)) begin
        $fatal(1, "space bound case %0d: STATUS %08h", n, data);
      end
      Host::check_read(AStatus);
      if (m_enable) Host::model_write(ACtrl, 32'h0);
    end
    Host::model_write(Host::part_addr(0, 0), 32'h0000_1B01);
    Host::model_write(Host::part_addr(1, 0), 32'h0000_1E01);
    Host::model_write(AIrqEnable, 32'h80);
    Host::model_write(ACtrl, 32'h1);
    if (!m_enable) $fatal(1, "space bound: valid configuration refused");
    repeat (100) @(posedge clk);
    check_irq();
    Host::check_read(Host::part_addr(0, 24));
    Host::check_read(Host::part_addr(1, 24));
    Host::check_read(AIrqStatus);

    // 31 usable superblocks give 23 * 1,760 = 40,480 units against a capacity of 41,861
    usable_count[0] = 12'd31;
    m_below[0] = 1;
    m_irq_status[IrqSpaceLow] = 1'b1;
    repeat (62) @(posedge clk);
    check_irq();
    Host::check_read(Host::part_addr(0, 24));
    Host::check_read(AIrqStatus);
    Host::model_write(AIrqStatus, 32'h80);
    usable_count[0] = 12'd32;
    m_below[0] = 0;
    repeat (100) @(posedge clk);
    check_irq();
    Host::check_read(Host::part_addr(0, 24));
    Host::check_read(AIrqStatus);

    // Partition 1 at 26 usable: 18 * 1,760 = 31,680 against 35,122, and a check
    // waits while the block is not ready
    state_ready = 1'b0;
    usable_count[1] = 12'd26;
    repeat (100) @(posedge clk);
    Host::check_read(Host::part_addr(1, 24));
    Host::check_read(AIrqStatus);
    state_ready = 1'b1;
    m_below[1] = 1;
    m_irq_status[IrqSpaceLow] = 1'b1;
    repeat (62) @(posedge clk);
    check_irq();
    Host::check_read(Host::part_addr(1, 24));
    Host::check_read(AIrqStatus);
    Host::model_write(AIrqStatus, 32'h80);
    Host::model_write(ACtrl, 32'h0);
    Host::check_read(Host::part_addr(1, 24));
    usable_count[1] = 12'd28;
    Host::model_write(Host::part_addr(1, 0), 32'h0000_0000);

    // Refuse GC_START 0 and 1 on the enabled partition, accept 2
    for (int start = 0; start <= 2; start++) begin
      Host::model_write(12'h084, 32'(start));
      Host::model_write(ACtrl, 32'h1);
      Host::axil_read(AStatus, data, resp);
      if (m_enable != (start == 2) || data[9:8] != ((start == 2) ? 2'b00 : 2'b01) ||
          data[6] != (start != 2)) begin
        $fatal(1, "GC_START %0d: STATUS %08h", start, data);
      end
      Host::check_read(AStatus);
      if (m_enable) Host::model_write(ACtrl, 32'h0);
    end
    Host::model_write(12'h084, 32'd4);
    $display("[tb_csr] space bound: refusals named partitions 0 and 1, two losses reported, GC_START below 2 refused");

    // Metadata range at format
    $display("[tb_csr] metadata range");
    // Keep READY low so that the space monitor stays off while these enables last
    state_ready = 1'b0;
    Host::meta_range_case(32'h0000_0222, 64, 32'h0020_0040, 29, 55, 1, 8);
    Host::meta_range_case(32'h0000_0248, 2048, 32'h0400_0800, 999, 1999, 1, 8);
    Host::meta_range_case(32'h0000_1124, 512, 32'h0040_00C0, 399, 499, 1, 0);
    Host::meta_range_case(32'h0000_0221, 64, 32'h0010_0010, 39, 55, 0, 3);

    // Spare die, sealed groups and range size, each just inside and just past its limit
    Host::meta_limit_case("MIN_MEMBERS 6 of 8 members", 32'h0000_0222, 64, 32'h0020_0040, 6, 29, 59,
                          63, 1);
    Host::meta_limit_case("MIN_MEMBERS 7 of 8 members", 32'h0000_0222, 64, 32'h0020_0040, 7, 29, 59,
                          63, 0);
    Host::meta_limit_case("4 superblocks at K = 3", 32'h0000_0222, 64, 32'h0020_0040, 2, 29, 60, 63, 0);
    Host::meta_limit_case("5 superblocks at K = 3", 32'h0000_0222, 64, 32'h0020_0040, 2, 29, 59, 63, 1);
    Host::meta_limit_case("one die of two planes", 32'h0000_0211, 64, 32'h0010_0010, 2, 39, 40, 63,
                          0);
    Host::meta_limit_case("33 superblocks", 32'h0000_0222, 64, 32'h0020_0040, 2, 30, 31, 63, 1);
    Host::meta_limit_case("34 superblocks", 32'h0000_0222, 64, 32'h0020_0040, 2, 29, 30, 63, 0);
    Host::meta_limit_case("16 superblocks of 516,096 units", 32'h0000_0248, 2048, 32'h0400_0800, 2,
                          1999, 2000, 2015, 1);
    Host::meta_limit_case("17 superblocks of 516,096 units", 32'h0000_0248, 2048, 32'h0400_0800, 2,
                          1999, 2000, 2016, 0);
    Host::model_write(ACtrl, 32'h0);
    state_ready = 1'b1;

    // Interrupts
    $display("[tb_csr] interrupts");
    for (int i = 0; i < 60; i++) begin
      Host::model_write(AIrqEnable, $urandom);
      pulse_events(7'($urandom));
      check_irq();
      Host::check_read(AIrqStatus);
      Host::model_write(AIrqStatus, $urandom);
      check_irq();
      Host::check_read(AIrqStatus);
    end

    // A new event in the cycle of the clear wins
    Host::model_write(AIrqEnable, 32'h7F);
    pulse_events(7'h7F);
    fork
      Host::model_write(AIrqStatus, 32'h7F);
      begin
        while (!(dut.wr_apply && dut.wr_addr == AIrqStatus)) begin
          @(posedge clk);
          #1;
        end
        irq_event <= 6'b000101;
        @(posedge clk);
        irq_event <= '0;
      end
    join
    m_irq_status = 7'b0000101;
    Host::check_read(AIrqStatus);
    check_irq();

    // Power-fail edge
    pwr_fail = 1'b1;
    m_irq_status[IrqPowerFail] = 1'b1;
    repeat (2) @(posedge clk);
    Host::check_read(AIrqStatus);
    Host::check_read(AStatus);
    Host::model_write(AIrqStatus, 32'h7F);
    Host::check_read(AIrqStatus);
    pwr_fail = 1'b0;
    check_irq();

    // Statistics against the model, with reads in the middle of the events
    $display("[tb_csr] statistics under random events");
    Host::model_write(AIrqStatus, 32'h7F);
    Host::model_write(AIrqEnable, 32'h40);
    m_limit_hits = 0;
    for (int round = 0; round < 60; round++) begin
      for (int i = 0; i < NumStatLimits; i++) begin
        Host::model_write(AStatLimit + 12'(4 * i),
                          ($urandom_range(0, 3) == 0) ? 32'h0 : 32'(m_total[i] + $urandom_range(1, 6)));
      end
      fork
        drive_stat_events($urandom_range(20, 300), $urandom_range(3, 100));
        repeat ($urandom_range(3, 16)) Host::check_read(Host::random_stat_addr());
      join
      repeat (6) @(posedge clk);
      check_irq();
      Host::check_read(AIrqStatus);
      if (m_irq_status[IrqStatLimit]) Host::model_write(AIrqStatus, 32'h40);
    end
    Host::check_stat_registers();
    $display("[tb_csr] %0d limit interrupts", m_limit_hits);
    if (m_limit_hits < 5) $fatal(1, "too few limit interrupts");

    // Widths and saturation: every counter past 16 bits, TRIM and the totals to their ceilings
    $display("[tb_csr] statistics widths and saturation");
    for (int i = 0; i < NumStatLimits; i++) Host::model_write(AStatLimit + 12'(4 * i), 32'h0);
    Host::model_write(AStatLimit + 12'h8, 32'hFFFF);
    Host::check_stat_registers();
    for (int n = 0; n < 70000; n++) begin
      stat_evt_t e;
      e = '1;
      for (int c = 0; c < MaxChannels; c++) e.retry_level[c] = RetryWidth'(1 + (n % RetryLevels));
      stat_evt <= e;
      @(posedge clk);
    end
    stat_evt <= '0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < NumStatCounts; i++) begin
      Host::expect_stat(AStatCount + 12'(4 * i), (i == 2) ? 32'hFFFF_FFFF : 32'd70000, "count");
    end
    for (int i = 0; i < RetryLevels; i++) begin
      Host::expect_stat(AStatRetry + 12'(4 * i), 32'((70000 / RetryLevels) * MaxChannels), "retry");
    end
    for (int p = 0; p < 2; p++) Host::expect_stat(AStatWait + 12'(4 * p), 32'd65535, "wait");
    for (int i = 0; i < NumStatTotals; i++) Host::expect_stat(AStatTotal + 12'(4 * i), 32'd65535, "total");
    for (int i = 0; i < NumStatCounts; i++) Host::expect_stat(AStatCount + 12'(4 * i), 32'd0, "cleared count");
    for (int i = 0; i < RetryLevels; i++) Host::expect_stat(AStatRetry + 12'(4 * i), 32'd0, "cleared retry");
    for (int p = 0; p < 2; p++) Host::expect_stat(AStatWait + 12'(4 * p), 32'd0, "cleared wait");
    for (int i = 0; i < NumStatTotals; i++) Host::expect_stat(AStatTotal + 12'(4 * i), 32'd65535, "kept total");
    if (!m_irq_status[IrqStatLimit]) $fatal(1, "limit at the ceiling gave no interrupt");
    check_irq();
    Host::model_write(AIrqStatus, 32'h40);
    Host::pulse_total(2, 3, 0);

    // Limits: the interrupt comes once, on the event that reaches the limit
    $display("[tb_csr] statistics limits");
    Host::hold_reset(3);
    Host::model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    Host::check_stat_registers();
    Host::model_write(AIrqEnable, 32'h40);
    Host::model_write(AStatLimit, 32'd3);
    Host::model_write(AStatLimit + 12'h4, 32'd0);
    Host::model_write(AStatLimit + 12'h8, 32'd1);
    Host::pulse_total(0, 2, 0);
    Host::pulse_total(0, 1, 1);
    Host::pulse_total(0, 1, 0);
    Host::pulse_total(1, 5, 0);
    Host::pulse_total(2, 1, 1);
    Host::pulse_total(2, 3, 0);
    Host::pulse_total(3, 4, 0);
    Host::model_write(AStatLimit, 32'd2);
    Host::pulse_total(0, 2, 0);
    Host::model_write(AStatLimit, 32'd7);
    Host::pulse_total(0, 1, 1);
    Host::check_stat_registers();

    // Random mixed traffic with reads and writes in flight together
    $display("[tb_csr] random traffic");
    for (int i = 0; i < NumRandomOps; i++) begin
      int unsigned pick;
      pick = $urandom_range(0, rw_regs.size() - 1);
      if (rw_regs[pick].addr == ABbt) continue;
      fork
        Host::model_write(rw_regs[pick].addr, $urandom);
        begin
          logic [31:0] d;
          logic [1:0] r;
          repeat ($urandom_range(0, 2)) @(posedge clk);
          Host::axil_read(AId, d, r);
          if (d !== 32'h4D57_0100 || r !== AxiRespOkay) $fatal(1, "ID read during write");
        end
      join
      if ($urandom_range(0, 3) == 0) Host::check_read(rw_regs[pick].addr);
    end
    Host::check_all_registers();

    // Reset in the middle of traffic
    $display("[tb_csr] reset under traffic");
    for (int i = 0; i < 10; i++) begin
      fork
        begin
          Host::model_write(Host::part_addr(0, 0), $urandom);
        end
        begin
          repeat ($urandom_range(0, 4)) @(posedge clk);
          abort_traffic = 1;
        end
      join_any
      wait fork;
      abort_traffic = 0;
      idle_inputs();
      Host::hold_reset(3);
      Host::model_reset();
      Host::first_cycle_access();
      Host::check_all_registers();
    end

    $display("[tb_csr] %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
