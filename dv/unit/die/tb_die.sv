// Die scheduler testbench

module tb_die;
  import mw_pkg::*;

  localparam int Channels = MaxChannels;
  localparam int Dies = MaxDiesPerCh;
  localparam int RetryMax = 3;
  localparam int Never = 99;
  localparam int ReadTags = 256;
  localparam int EraseTags = 256;
  localparam int LatencyTarget = 3;
  localparam int WatchdogCycles = 80000;
  localparam int FullPageWait = 2000;
  localparam int MetaFirst = 2000;
  localparam int MetaLast = 2047;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t cfg;
  logic pwr_fail;
  die_req_t pf_req;
  logic [ChWidth-1:0] pf_ch;
  logic pf_valid;
  logic pf_ready;
  logic [ProgUnitIdxWidth-1:0] pf_index;
  die_unit_t pf_unit;

  rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_done_t rd_done;
  logic rd_done_valid;
  rd_req_t gc_rd_req;
  logic gc_rd_req_valid;
  logic gc_rd_req_ready;
  logic host_rd_valid;
  logic host_rd_ready;
  logic par_rd_valid;
  logic par_rd_ready;
  logic par_done_valid;
  logic fail_valid;
  logic fail_ready;
  rd_done_t rebuilt;
  logic rebuilt_valid;

  // Failed units offered for reconstruction keep their tag until they come back
  rd_done_t rebuild_wait[$];
  rd_done_t rebuild_sent[int];
  int rebuilds_back;

  // Parity member reads take the reconstruction port, the rest the host port
  assign host_rd_valid = rd_req_valid && (rd_req.src != RdSrcPar);
  assign par_rd_valid  = rd_req_valid && (rd_req.src == RdSrcPar);
  assign rd_req_ready  = (rd_req.src == RdSrcPar) ? par_rd_ready : host_rd_ready;
  prog_req_t prog;
  logic prog_valid;
  logic prog_ready;
  prog_done_t prog_done;
  logic prog_done_valid;
  slot_rd_t slot_rd;
  logic slot_rd_valid;
  die_unit_t slot_rd_data;
  erase_req_t erase;
  logic erase_valid;
  logic erase_ready;
  erase_done_t erase_done;
  logic erase_done_valid;

  // Metadata and GC erases meet in the erase arbiter ahead of the scheduler
  erase_req_t erase_in[2];
  logic erase_in_valid[2];
  logic erase_in_ready[2];
  erase_done_t erase_out_done[2];
  logic erase_out_done_valid[2];

  die_req_t [Channels-1:0] die_req;
  logic [Channels-1:0] die_req_valid;
  logic [Channels-1:0] die_req_ready;
  die_unit_t [Channels-1:0] die_unit;
  logic [Channels-1:0] die_unit_valid;
  logic [Channels-1:0] die_unit_ready;
  die_rsp_t [Channels-1:0] die_rsp;
  logic [Channels-1:0] die_rsp_valid;
  logic [Channels-1:0] die_rsp_ready;
  die_runit_t [Channels-1:0] die_runit;
  logic [Channels-1:0] die_runit_valid;
  logic [Channels-1:0] die_runit_ready;

  mw_die dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .pwr_fail_i         (pwr_fail),
    .rd_req_i           (rd_req),
    .rd_req_valid_i     (host_rd_valid),
    .rd_req_ready_o     (host_rd_ready),
    .rd_done_o          (rd_done),
    .rd_done_valid_o    (rd_done_valid),
    .gc_rd_req_i        (gc_rd_req),
    .gc_rd_req_valid_i  (gc_rd_req_valid),
    .gc_rd_req_ready_o  (gc_rd_req_ready),
    .par_rd_req_i       (rd_req),
    .par_rd_req_valid_i (par_rd_valid),
    .par_rd_req_ready_o (par_rd_ready),
    .par_done_valid_o   (par_done_valid),
    .fail_valid_o       (fail_valid),
    .fail_ready_i       (fail_ready),
    .rebuilt_i          (rebuilt),
    .rebuilt_valid_i    (rebuilt_valid),
    .prog_i             (prog),
    .prog_valid_i       (prog_valid),
    .prog_ready_o       (prog_ready),
    .prog_done_o        (prog_done),
    .prog_done_valid_o  (prog_done_valid),
    .slot_rd_o          (slot_rd),
    .slot_rd_valid_o    (slot_rd_valid),
    .slot_rd_data_i     (slot_rd_data),
    .erase_i            (erase),
    .erase_valid_i      (erase_valid),
    .erase_ready_o      (erase_ready),
    .erase_done_o       (erase_done),
    .erase_done_valid_o (erase_done_valid),
    .pf_req_i           (pf_req),
    .pf_ch_i            (pf_ch),
    .pf_valid_i         (pf_valid),
    .pf_ready_o         (pf_ready),
    .pf_index_o         (pf_index),
    .pf_unit_i          (pf_unit),
    .die_req_o          (die_req),
    .die_req_valid_o    (die_req_valid),
    .die_req_ready_i    (die_req_ready),
    .die_unit_o         (die_unit),
    .die_unit_valid_o   (die_unit_valid),
    .die_unit_ready_i   (die_unit_ready),
    .die_rsp_i          (die_rsp),
    .die_rsp_valid_i    (die_rsp_valid),
    .die_rsp_ready_o    (die_rsp_ready),
    .die_runit_i        (die_runit),
    .die_runit_valid_i  (die_runit_valid),
    .die_runit_ready_o  (die_runit_ready)
  );

  mw_die_erase arb (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .meta_i             (erase_in[0]),
    .meta_valid_i       (erase_in_valid[0]),
    .meta_ready_o       (erase_in_ready[0]),
    .meta_done_o        (erase_out_done[0]),
    .meta_done_valid_o  (erase_out_done_valid[0]),
    .gc_i               (erase_in[1]),
    .gc_valid_i         (erase_in_valid[1]),
    .gc_ready_o         (erase_in_ready[1]),
    .gc_done_o          (erase_out_done[1]),
    .gc_done_valid_o    (erase_out_done_valid[1]),
    .erase_o            (erase),
    .erase_valid_o      (erase_valid),
    .erase_ready_i      (erase_ready),
    .erase_done_i       (erase_done),
    .erase_done_valid_i (erase_done_valid)
  );

  // ---------------------------------------------------------------------------
  // Reference data
  // ---------------------------------------------------------------------------

  function automatic int unsigned mix(input int unsigned value);
    int unsigned h;
    h = value * 32'h9e37_79b1;
    h = h ^ (h >> 15);
    h = h * 32'h85eb_ca6b;
    h = h ^ (h >> 13);
    return h;
  endfunction

  // Clear levels set by a directed phase win over the hashed ones
  int level_override[logic [$bits(ppa_t)-1:0]];

  // Retry level at which a unit reads back clean
  function automatic int clear_level(input ppa_t ppa);
    int unsigned pick;
    if (level_override.exists(ppa)) return level_override[ppa];
    pick = mix(32'(ppa) ^ 32'h5a5a_1234) % 20;
    if (pick < 13) return 0;
    if (pick < 15) return 1;
    if (pick < 16) return 2;
    if (pick < 17) return 3;
    return Never;
  endfunction

  function automatic oob_t unit_oob(input ppa_t ppa);
    oob_t oob;
    oob.kind  = OobHost;
    oob.epoch = 8'(mix(32'(ppa)));
    oob.index = 20'(ppa);
    oob.seq   = {16'(mix(32'(ppa) + 1)), 32'(ppa)};
    oob.aux   = 16'(mix(32'(ppa) + 2));
    oob.word  = mix(32'(ppa) + 3);
    return oob;
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  class Op;
    die_req_t hdr;
    int ch;
    int die;
    int got;
    int slot;
    die_unit_t units[$];
    int finish = -1;
  endclass

  class Resp;
    bit is_unit;
    int slot;
    die_rsp_t rsp;
    die_runit_t runit;
    bit read;
    int die;
    logic [UnitsPerPlanePage-1:0] retry_mask;
    int retry_level;
    die_req_t hdr;
  endclass

  class Rd;
    rd_req_t req;
    int accepted;
    bit measure;
  endclass

  function automatic bit is_meta(input logic [BlockWidth-1:0] block);
    return int'(block) >= MetaFirst && int'(block) <= MetaLast;
  endfunction

  class Pe;
    bit is_erase;
    bit cancel;
    longint accepted;
    prog_req_t p;
    erase_req_t e;
  endclass

  // Program failures that the scheduler remembers: two data blocks and one
  // metadata block per die
  typedef struct {
    int block;
    logic [MaxPlanes-1:0] planes;
  } failed_t;

  localparam int FailSlots = 2;

  typedef struct {
    bit valid;
    logic [UnitsPerPlanePage-1:0] mask;
    int level;
    die_req_t hdr;
  } retry_exp_t;

  int cycle = 0;
  int phase = 0;
  bit gen_reads;
  bit gen_progs;
  bit gen_erases;
  bit gen_gc_reads;
  bit single_read;
  bit header_ready_always;
  int unit_ready_pct;
  int rsp_valid_pct;

  Op die_ops[Channels][Dies][$];
  Op unit_wait[Channels][$];
  Resp out_q[Channels][$];
  bit out_presenting[Channels];
  Rd pending[Channels][Dies][$];
  Rd rd_out[int];
  Pe pe_order[Channels][Dies][$];
  Pe meta_order[Channels][Dies][$];
  longint pe_free_cycle[Channels][Dies];
  int meta_overtakes;
  bit rd_busy[Channels][Dies];
  bit pe_busy[Channels][Dies];
  bit tag_busy[Channels][16];
  bit pf_busy[Channels][Dies];
  int pf_units_seen;
  bit pf_retired;

  // Power-fail program units as the journal would give them, by position
  function automatic die_unit_t pf_unit_at(input int index);
    die_unit_t unit;
    unit = '0;
    unit.plane = 1'(index / UnitsPerPlanePage);
    unit.unit = 2'(index % UnitsPerPlanePage);
    unit.addr = 40'h07_0000_0000 + 40'(index << 12);
    unit.oob.kind = (index < 3) ? OobJournal : OobPad;
    unit.oob.seq = 48'(1000 + index);
    unit.oob.word = 32'(256 * index);
    return unit;
  endfunction

  always_comb pf_unit = pf_unit_at(int'(pf_index));
  retry_exp_t retry_exp[Channels][Dies];

  int prog_expect[int];
  bit cancel_expect[int];
  failed_t failed[Channels][Dies][$];
  failed_t meta_failed[Channels][Dies];
  bit meta_failed_valid[Channels][Dies];
  int data_block[Channels][Dies];
  int meta_block[Channels][Dies];
  int force_status[int];
  prog_req_t directed_progs[$];
  int directed_status[$];
  int directed_slots[$];
  bit force_delay[int];
  int cancel_answers;
  int cancel_answered[int];
  int port_programs[int];
  int erase_status[int];
  int erase_mask[int];
  die_unit_t slot_mem[NumProgSlots][UnitsPerProgram];
  int slot_count[NumProgSlots];
  prog_req_t slot_req[NumProgSlots];
  bit slot_busy[NumProgSlots];
  bit slot_sent[NumProgSlots];
  bit rd_tag_busy[ReadTags];
  bit erase_tag_busy[EraseTags];
  int page_next[Channels][Dies];
  int meta_page_next[Channels][Dies];
  int measure_start[logic [AddrWidth-1:0]];

  logic [Dies-1:0] elig_q[Channels];
  logic [Dies-1:0] elig_qq[Channels];
  logic [Dies-1:0] host_elig_q[Channels];
  logic [Dies-1:0] host_elig_qq[Channels];
  bit prev_valid[Channels];
  bit prev_fire[Channels];
  die_req_t prev_hdr[Channels];
  bit pwr_fail_prev;

  // statistics
  int reads_done;
  int reads_err;
  int retries;
  int merged_reads;
  int progs_done;
  int prog_fails;
  int erases_done;
  int erase_fails;
  int cancelled;
  int dropped_erases;
  int erases_taken;
  int erases_after_warning;
  int latency_max;
  int latency_count;
  int latency_same_die;
  int member_done;
  int full_refusals;
  int gc_refusals;
  int burst_channel = -1;
  int burst_host_units;
  int gc_waits_seen;
  int latency_max_random;
  int rsp_stall_cycles;
  int host_out;
  int gc_reads_done;
  int gc_headers;
  int gc_passed_over;
  int gc_erases_done;
  int erase_contention;
  bit erase_in_fire[2];
  logic [AddrWidth-1:0] addr_next;
  ppa_t recent_ppa[8];
  rd_req_t directed_reads[$];
  rd_req_t directed_gc_reads[$];
  int held_channel;
  int full_page_reads[int];

  task automatic clear_models();
    for (int c = 0; c < Channels; c++) begin
      unit_wait[c].delete();
      out_q[c].delete();
      out_presenting[c] = 1'b0;
      elig_q[c] = '0;
      elig_qq[c] = '0;
      host_elig_q[c] = '0;
      host_elig_qq[c] = '0;
      prev_valid[c] = 1'b0;
      prev_fire[c] = 1'b0;
      for (int t = 0; t < 16; t++) tag_busy[c][t] = 1'b0;
      for (int d = 0; d < Dies; d++) begin
        die_ops[c][d].delete();
        pending[c][d].delete();
        pe_order[c][d].delete();
        meta_order[c][d].delete();
        pe_free_cycle[c][d] = 0;
        rd_busy[c][d] = 1'b0;
        pe_busy[c][d] = 1'b0;
        pf_busy[c][d] = 1'b0;
        retry_exp[c][d].valid = 1'b0;
        page_next[c][d] = 0;
        meta_page_next[c][d] = 0;
        failed[c][d].delete();
        meta_failed_valid[c][d] = 1'b0;
        data_block[c][d] = c * 4 + d;
        meta_block[c][d] = MetaFirst + c * 4 + d;
      end
    end
    rd_out.delete();
    host_out = 0;
    rebuild_wait.delete();
    rebuild_sent.delete();
    prog_expect.delete();
    cancel_expect.delete();
    force_status.delete();
    force_delay.delete();
    directed_status.delete();
    directed_slots.delete();
    directed_progs.delete();
    erase_status.delete();
    erase_mask.delete();
    erase_tag_by_key.delete();
    measure_start.delete();
    rebuilt = '0;
    rebuilt_valid = 1'b0;
    for (int s = 0; s < NumProgSlots; s++) begin
      slot_busy[s] = 1'b0;
      slot_sent[s] = 1'b0;
    end
    for (int t = 0; t < ReadTags; t++) rd_tag_busy[t] = 1'b0;
    for (int t = 0; t < EraseTags; t++) erase_tag_busy[t] = 1'b0;
  endtask

  function automatic int free_read_tag();
    int start;
    start = $urandom_range(0, ReadTags - 1);
    for (int i = 0; i < ReadTags; i++) begin
      if (!rd_tag_busy[(start + i) % ReadTags]) return (start + i) % ReadTags;
    end
    return -1;
  endfunction

  // Claim a slot for a program and fill its units
  function automatic void fill_slot(input prog_req_t p);
    int s;
    s = int'(p.slot);
    slot_busy[s] = 1'b1;
    slot_sent[s] = 1'b0;
    slot_count[s] = int'(p.count);
    slot_req[s] = p;
    for (int u = 0; u < UnitsPerProgram; u++) begin
      slot_mem[s][u].plane = PlaneWidth'(u / 4);
      slot_mem[s][u].unit = UnitWidth'(u % 4);
      slot_mem[s][u].addr = {8'(s), 8'(u), 24'($urandom())};
      slot_mem[s][u].oob = oob_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
  endfunction

  function automatic int free_slot();
    int start;
    start = $urandom_range(0, NumProgSlots - 1);
    for (int i = 0; i < NumProgSlots; i++) begin
      if (!slot_busy[(start + i) % NumProgSlots]) return (start + i) % NumProgSlots;
    end
    return -1;
  endfunction

  // Metadata erase tags have the GC bit clear, GC erase tags have it set
  function automatic int free_erase_tag(input int port);
    int half;
    int start;
    half = EraseTags / 2;
    start = $urandom_range(0, half - 1);
    for (int i = 0; i < half; i++) begin
      int t;
      t = port * half + (start + i) % half;
      if (!erase_tag_busy[t]) return t;
    end
    return -1;
  endfunction

  function automatic bit host_waiting(input int c, input int d);
    foreach (pending[c][d][i]) begin
      if (pending[c][d][i].req.src != RdSrcGc) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A GC unit may wait one cycle for the next unit of its plane page
  function automatic bit read_waiting(input int c, input int d);
    foreach (pending[c][d][i]) begin
      if (pending[c][d][i].req.src != RdSrcGc || pending[c][d][i].accepted < cycle - 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit gc_waiting(input int c, input int d);
    foreach (pending[c][d][i]) begin
      if (pending[c][d][i].req.src == RdSrcGc) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Source of the waiting request that a READ unit belongs to
  function automatic bit unit_is_gc(input int c, input int d, input die_req_t hdr,
                                    input die_unit_t unit);
    ppa_t ppa;
    ppa = '{block: hdr.block, page: hdr.page, ch: ChWidth'(c), die: DieWidth'(d),
            plane: unit.plane, unit: unit.unit};
    foreach (pending[c][d][i]) begin
      if (pending[c][d][i].req.ppa == ppa && pending[c][d][i].req.addr == unit.addr) begin
        return pending[c][d][i].req.src == RdSrcGc;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit die_read_idle(input int c, input int d);
    return !rd_busy[c][d] && !retry_exp[c][d].valid && (pending[c][d].size() == 0);
  endfunction

  // Programs of a failed block never reach the port, so drop them from the order
  task automatic skip_cancelled(ref Pe order[$]);
    while (order.size() != 0 && order[0].cancel) void'(order.pop_front());
  endtask

  function automatic bit hits_failed(input int c, input int d, input prog_req_t p);
    if (meta_failed_valid[c][d] && meta_failed[c][d].block == int'(p.block) &&
        (meta_failed[c][d].planes & p.plane_mask) != '0)
      return 1'b1;
    foreach (failed[c][d][i]) begin
      if (failed[c][d][i].block == int'(p.block) && (failed[c][d][i].planes & p.plane_mask) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic mark_cancel(input Pe p);
    if (p.is_erase || p.cancel) return;
    if (!hits_failed(int'(p.p.ch), int'(p.p.die), p.p)) return;
    p.cancel = 1'b1;
    cancel_expect[int'(p.p.slot)] = 1'b1;
  endtask

  // Remember a failed program and mark the programs of its block that wait
  task automatic record_failure(input int c, input int d, input int s);
    failed_t f;
    f.block = int'(slot_req[s].block);
    f.planes = slot_req[s].plane_mask;
    if (is_meta(slot_req[s].block)) begin
      if (meta_failed_valid[c][d] && meta_failed[c][d].block == f.block) f.planes |= meta_failed[c][d].planes;
      meta_failed[c][d] = f;
      meta_failed_valid[c][d] = 1'b1;
    end else begin
      failed[c][d].push_back(f);
      if (failed[c][d].size() > FailSlots) void'(failed[c][d].pop_front());
    end
    foreach (pe_order[c][d][i]) mark_cancel(pe_order[c][d][i]);
    foreach (meta_order[c][d][i]) mark_cancel(meta_order[c][d][i]);

    // Move the generator of this die to a fresh block, as the allocator would
    if (is_meta(slot_req[s].block)) begin
      meta_block[c][d] = (meta_block[c][d] + 32 > MetaLast) ? MetaFirst + c * 4 + d : meta_block[c][d] + 32;
      meta_page_next[c][d] = 0;
    end else if (int'(slot_req[s].block) == data_block[c][d]) begin
      data_block[c][d] = (data_block[c][d] + 32 >= 900) ? c * 4 + d : data_block[c][d] + 32;
      page_next[c][d] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Controller model: accept a header
  // ---------------------------------------------------------------------------

  task automatic accept_header(input int c, input die_req_t hdr);
    Op op;
    int d;
    d = int'(hdr.die);
    if (tag_busy[c][hdr.tag]) $fatal(1, "ch%0d: tag %0d reused while outstanding", c, hdr.tag);
    tag_busy[c][hdr.tag] = 1'b1;
    op = new();
    op.hdr = hdr;
    op.ch = c;
    op.die = d;
    op.got = 1;
    op.units.push_back(hdr.first);
    if (hdr.pf) begin
      die_req_t expect_hdr;
      expect_hdr = pf_req;
      expect_hdr.tag = {2'd2, pf_req.die};
      if (!pwr_fail_prev) $fatal(1, "ch%0d: power-fail program before the power fail", c);
      if (c != int'(pf_ch) || hdr != expect_hdr) $fatal(1, "ch%0d: power-fail header %p, expected %p", c, hdr, expect_hdr);
      if (pf_busy[c][d]) $fatal(1, "ch%0d die%0d: second power-fail program", c, d);
      pf_busy[c][d] = 1'b1;
      op.slot = -1;
      pf_units_seen = 1;
      unit_wait[c].push_back(op);
      die_ops[c][d].push_back(op);
      return;
    end
    case (hdr.op)
      DieRead: begin
        if (rd_busy[c][d]) $fatal(1, "ch%0d die%0d: second read at the controller", c, d);
        rd_busy[c][d] = 1'b1;
        if (hdr.count < 1 || hdr.count > 4) $fatal(1, "READ count %0d", hdr.count);
        if (hdr.plane_mask != (2'b01 << hdr.first.plane)) $fatal(1, "READ plane mask");
        if (retry_exp[c][d].valid) begin
          if (int'(hdr.retry) != retry_exp[c][d].level) begin
            $fatal(1, "ch%0d die%0d: retry level %0d, expected %0d", c, d, hdr.retry,
                   retry_exp[c][d].level);
          end
          if (hdr.block != retry_exp[c][d].hdr.block || hdr.page != retry_exp[c][d].hdr.page ||
              hdr.first.plane != retry_exp[c][d].hdr.first.plane) begin
            $fatal(1, "ch%0d die%0d: retry of another page", c, d);
          end
          if (int'(hdr.count) != $countones(retry_exp[c][d].mask)) $fatal(1, "retry unit count");
          retries++;
        end else if (hdr.retry != 0) begin
          $fatal(1, "ch%0d die%0d: unexpected retry level %0d", c, d, hdr.retry);
        end
        if (hdr.count > 1) merged_reads++;
        if (hdr.count == UnitsPerPlanePage) full_page_reads[int'(hdr.retry)]++;
        check_read_unit(c, d, hdr, hdr.first);
      end
      DieProgram, DieErase: begin
        Pe expect_pe;
        if (pe_busy[c][d]) $fatal(1, "ch%0d die%0d: second program or erase", c, d);
        pe_busy[c][d] = 1'b1;
        // Metadata-range operations keep their own order and go first
        if (is_meta(hdr.block)) begin
          // Programs cancelled by power fail never reach the port
          while (pwr_fail_prev && hdr.op == DieErase && meta_order[c][d].size() != 0 &&
                 !meta_order[c][d][0].is_erase) begin
            void'(meta_order[c][d].pop_front());
          end
          skip_cancelled(meta_order[c][d]);
          if (meta_order[c][d].size() == 0) $fatal(1, "ch%0d die%0d: metadata operation never queued", c, d);
          expect_pe = meta_order[c][d].pop_front();
          if (pe_order[c][d].size() != 0 && pe_order[c][d][0].accepted < expect_pe.accepted) meta_overtakes++;
        end else begin
          while (pwr_fail_prev && hdr.op == DieErase && pe_order[c][d].size() != 0 &&
                 !pe_order[c][d][0].is_erase) begin
            void'(pe_order[c][d].pop_front());
          end
          skip_cancelled(pe_order[c][d]);
          if (pe_order[c][d].size() == 0) $fatal(1, "ch%0d die%0d: operation never queued", c, d);
          expect_pe = pe_order[c][d].pop_front();

          // A metadata operation queued before the die went idle must have gone first
          skip_cancelled(meta_order[c][d]);
          if (!pwr_fail_prev && meta_order[c][d].size() != 0 &&
              meta_order[c][d][0].accepted < pe_free_cycle[c][d]) begin
            $fatal(1, "ch%0d die%0d: data operation sent ahead of a waiting metadata operation (taken %0d, die free %0d)", c, d, meta_order[c][d][0].accepted, pe_free_cycle[c][d]);
          end
        end
        if (expect_pe.is_erase != (hdr.op == DieErase)) $fatal(1, "ch%0d die%0d: order", c, d);
        if (hdr.op == DieErase) begin
          if (hdr.block != expect_pe.e.block || hdr.plane_mask != expect_pe.e.plane_mask ||
              hdr.count != 0) begin
            $fatal(1, "ch%0d die%0d: erase out of order or wrong", c, d);
          end
        end else begin
          int s;
          s = int'(expect_pe.p.slot);
          if (hdr.block != expect_pe.p.block || hdr.page != expect_pe.p.page ||
              hdr.plane_mask != expect_pe.p.plane_mask || hdr.count != expect_pe.p.count ||
              hdr.cell_mode != expect_pe.p.cell_mode) begin
            $fatal(1, "ch%0d die%0d: program out of order or wrong (page %0d, expected %0d)",
                   c, d, hdr.page, expect_pe.p.page);
          end
          if (hdr.first != slot_mem[s][0]) $fatal(1, "program first unit differs from slot");
          if (expect_pe.cancel) $fatal(1, "ch%0d die%0d: program of failed block %0d sent", c, d, hdr.block);
          op.slot = s;
          port_programs[s] = 1;
          slot_sent[s] = 1'b1;
        end
      end
      default: $fatal(1, "unexpected opcode %0d", hdr.op);
    endcase
    if (hdr.op != DieErase && hdr.count > 1) unit_wait[c].push_back(op);
    die_ops[c][d].push_back(op);
  endtask

  // A first-round READ unit must match a waiting request of this die
  task automatic check_read_unit(input int c, input int d, input die_req_t hdr,
                                 input die_unit_t unit);
    ppa_t ppa;
    ppa = '{block: hdr.block, page: hdr.page, ch: ChWidth'(c), die: DieWidth'(d),
            plane: unit.plane, unit: unit.unit};
    if (unit.plane != hdr.first.plane) $fatal(1, "READ unit of another plane");
    if (hdr.retry != 0) begin
      if (!retry_exp[c][d].mask[unit.unit]) $fatal(1, "retry of a unit that did not fail");
      retry_exp[c][d].mask[unit.unit] = 1'b0;
      if (retry_exp[c][d].mask == '0) retry_exp[c][d].valid = 1'b0;
      return;
    end
    for (int i = 0; i < pending[c][d].size(); i++) begin
      Rd r;
      r = pending[c][d][i];
      if (r.req.ppa == ppa && r.req.addr == unit.addr && r.req.oob_only == hdr.oob_only) begin
        pending[c][d].delete(i);
        return;
      end
    end
    $fatal(1, "ch%0d die%0d: READ unit %p matches no waiting request", c, d, unit);
  endtask

  // ---------------------------------------------------------------------------
  // Controller model: unit beat, execution, responses
  // ---------------------------------------------------------------------------

  task automatic accept_unit(input int c, input die_unit_t unit);
    Op op;
    if (unit_wait[c].size() == 0) $fatal(1, "ch%0d: unit beat without a header", c);
    op = unit_wait[c][0];
    if (op.hdr.pf) begin
      if (unit != pf_unit_at(op.got)) $fatal(1, "ch%0d: power-fail unit %0d differs", c, op.got);
      pf_units_seen++;
    end else if (op.hdr.op == DieProgram) begin
      int s;
      s = op.slot;
      if (unit != slot_mem[s][op.got]) $fatal(1, "ch%0d: program unit %0d differs from slot", c, op.got);
    end else begin
      check_read_unit(c, op.die, op.hdr, unit);
    end
    op.units.push_back(unit);
    op.got++;
    if (op.got == int'(op.hdr.count)) void'(unit_wait[c].pop_front());
  endtask

  task automatic complete_op(input Op op);
    Resp rsp;
    int c;
    int d;
    c = op.ch;
    d = op.die;
    rsp = new();
    rsp.is_unit = 1'b0;
    rsp.rsp.tag = op.hdr.tag;
    rsp.die = d;
    rsp.hdr = op.hdr;
    case (op.hdr.op)
      DieRead: begin
        Resp beats[$];
        logic [UnitsPerPlanePage-1:0] failed;
        failed = '0;
        foreach (op.units[i]) begin
          Resp beat;
          ppa_t ppa;
          bit ok;
          ppa = '{block: op.hdr.block, page: op.hdr.page, ch: ChWidth'(c), die: DieWidth'(d),
                  plane: op.units[i].plane, unit: op.units[i].unit};
          ok = int'(op.hdr.retry) >= clear_level(ppa);
          beat = new();
          beat.is_unit = 1'b1;
          beat.runit.tag = op.hdr.tag;
          beat.runit.plane = op.units[i].plane;
          beat.runit.unit = op.units[i].unit;
          beat.runit.status = ok ? DieOk : DieUncorr;
          beat.runit.oob = ok ? unit_oob(ppa) : oob_t'({$urandom(), $urandom(), $urandom(), $urandom()});
          if (!ok) failed[op.units[i].unit] = 1'b1;
          beats.insert($urandom_range(0, beats.size()), beat);
        end
        foreach (beats[i]) out_q[c].push_back(beats[i]);
        rsp.read = 1'b1;
        rsp.rsp.status = (failed != '0) ? DieUncorr : DieOk;
        rsp.retry_mask = (int'(op.hdr.retry) < RetryMax) ? failed : '0;
        rsp.retry_level = int'(op.hdr.retry) + 1;
      end
      DieProgram: begin
        int s;
        s = op.slot;
        rsp.rsp.status = ($urandom_range(0, 19) == 0) ? DieProgFail : DieOk;
        if (!op.hdr.pf && force_status.exists(s)) rsp.rsp.status = die_status_e'(force_status[s]);
        if (!op.hdr.pf) prog_expect[s] = int'(rsp.rsp.status);
        rsp.slot = s;
      end
      default: begin
        int t;
        t = int'(erase_tag_of(op));
        rsp.rsp.status = ($urandom_range(0, 9) == 0) ? DieEraseFail : DieOk;
        erase_status[t] = int'(rsp.rsp.status);
        erase_mask[t] = (rsp.rsp.status == DieOk) ? 0 : int'(op.hdr.plane_mask);
      end
    endcase
    out_q[c].push_back(rsp);
  endtask

  // Erase tags are not on the port, so the queue remembers them by block
  int erase_tag_by_key[string];

  function automatic string erase_key(input int c, input int d, input int block, input int mask);
    return $sformatf("%0d.%0d.%0d.%0d", c, d, block, mask);
  endfunction

  function automatic int erase_tag_of(input Op op);
    string key;
    int tag;
    key = erase_key(op.ch, op.die, int'(op.hdr.block), int'(op.hdr.plane_mask));
    if (!erase_tag_by_key.exists(key)) $fatal(1, "erase with no tag");
    tag = erase_tag_by_key[key];
    erase_tag_by_key.delete(key);
    return tag;
  endfunction

  task automatic retire_response(input int c, input Resp item);
    if (item.is_unit) return;
    tag_busy[c][item.rsp.tag] = 1'b0;
    if (item.read) begin
      rd_busy[c][item.die] = 1'b0;
      if (item.retry_mask != '0) begin
        retry_exp[c][item.die].valid = 1'b1;
        retry_exp[c][item.die].mask = item.retry_mask;
        retry_exp[c][item.die].level = item.retry_level;
        retry_exp[c][item.die].hdr = item.hdr;
      end
    end else if (item.hdr.pf) begin
      pf_busy[c][item.die] = 1'b0;
      pf_retired = 1'b1;
    end else begin
      pe_busy[c][item.die] = 1'b0;
      pe_free_cycle[c][item.die] = cycle;
      if (item.hdr.op == DieProgram && item.rsp.status == DieProgFail) begin
        record_failure(c, item.die, item.slot);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completions from the scheduler
  // ---------------------------------------------------------------------------

  task automatic check_rd_done(input rd_done_t done);
    Rd r;
    bit expect_err;
    int t;
    t = int'(done.tag);
    if (!rd_out.exists(t)) $fatal(1, "rd_done for tag %0d not outstanding", t);
    r = rd_out[t];
    if (done.ppa != r.req.ppa || done.src != r.req.src) $fatal(1, "rd_done tag %0d: wrong unit", t);
    expect_err = clear_level(r.req.ppa) > RetryMax;
    if (done.err != expect_err) $fatal(1, "rd_done tag %0d: err %0d, expected %0d", t, done.err, expect_err);
    if (!done.err && done.oob != unit_oob(r.req.ppa)) $fatal(1, "rd_done tag %0d: OOB differs", t);
    if (r.req.src == RdSrcGc) gc_reads_done++;
    else host_out--;
    rd_out.delete(t);
    rd_tag_busy[t] = 1'b0;
    reads_done++;
    if (done.err) reads_err++;
  endtask

  task automatic check_prog_done(input prog_done_t done);
    int s;
    s = int'(done.slot);
    if (done.status == ProgCancelled) begin
      if (!cancel_expect.exists(s)) $fatal(1, "slot %0d answered as cancelled, its block did not fail", s);
      if (slot_sent[s]) $fatal(1, "slot %0d answered as cancelled after its header", s);
      cancel_expect.delete(s);
      cancel_answered[s] = 1;
      force_status.delete(s);
      slot_busy[s] = 1'b0;
      cancel_answers++;
      return;
    end
    if (cancel_expect.exists(s)) $fatal(1, "slot %0d of a failed block executed", s);
    force_status.delete(s);
    force_delay.delete(s);
    if (!prog_expect.exists(s)) $fatal(1, "prog_done for slot %0d not executed", s);
    if (int'(done.status) != prog_expect[s]) $fatal(1, "prog_done slot %0d status", s);
    prog_expect.delete(s);
    slot_busy[s] = 1'b0;
    slot_sent[s] = 1'b0;
    progs_done++;
    if (done.status != DieOk) prog_fails++;
  endtask

  task automatic check_erase_done(input erase_done_t done);
    int t;
    t = int'(done.tag);
    if (!erase_status.exists(t)) $fatal(1, "erase_done for tag %0d not executed", t);
    if (int'(done.status) != erase_status[t] || int'(done.fail_mask) != erase_mask[t]) begin
      $fatal(1, "erase_done tag %0d: status or mask", t);
    end
    erase_status.delete(t);
    erase_mask.delete(t);
    erase_tag_busy[t] = 1'b0;
    erases_done++;
    if (done.tag[EraseTagGcBit]) gc_erases_done++;
    if (done.status != DieOk) erase_fails++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Every source but GC uses the host read port
  function automatic rd_src_e pick_host_src();
    int unsigned pick;
    pick = $urandom_range(0, 2);
    return (pick == 0) ? RdSrcHost : (pick == 1) ? RdSrcPar : RdSrcMount;
  endfunction

  function automatic rd_req_t new_read(input int tag);
    rd_req_t req;
    ppa_t ppa;
    if ($urandom_range(0, 1) == 0) begin
      ppa = recent_ppa[$urandom_range(0, 7)];
      ppa.unit = UnitWidth'($urandom_range(0, 3));
    end else begin
      ppa.block = BlockWidth'($urandom_range(0, 63));
      ppa.page  = PageWidth'($urandom_range(0, 63));
      ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
      ppa.die   = DieWidth'($urandom_range(0, Dies - 1));
      ppa.plane = PlaneWidth'($urandom_range(0, 1));
      ppa.unit  = UnitWidth'($urandom_range(0, 3));
      recent_ppa[$urandom_range(0, 7)] = ppa;
    end
    req.src = pick_host_src();
    req.tag = OpTagWidth'(tag);
    req.ppa = ppa;
    req.addr = addr_next;
    req.oob_only = ($urandom_range(0, 15) == 0);
    addr_next = addr_next + 40'h1000;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      gc_rd_req_valid <= 1'b0;
      prog_valid <= 1'b0;
      erase_in_valid[0] <= 1'b0;
      erase_in_valid[1] <= 1'b0;
      die_rsp_valid <= '0;
      die_runit_valid <= '0;
      die_req_ready <= '0;
      die_unit_ready <= '0;
    end else begin
      bit rd_fire;
      bit gc_rd_fire;
      bit prog_fire;
      bit erase_fire;

      // Sample handshakes of this cycle
      rd_fire = rd_req_valid && rd_req_ready;
      gc_rd_fire = gc_rd_req_valid && gc_rd_req_ready;
      prog_fire = prog_valid && prog_ready;
      erase_fire = erase_valid && erase_ready;
      for (int k = 0; k < 2; k++) erase_in_fire[k] = erase_in_valid[k] && erase_in_ready[k];
      if (erase_in_valid[0] && erase_in_valid[1]) erase_contention++;
      if (erase_fire != (erase_in_fire[0] || erase_in_fire[1]) || (erase_in_fire[0] && erase_in_fire[1])) begin
        $fatal(1, "erase arbiter: handshakes do not match");
      end
      if (erase_fire && (erase != erase_in[erase_in_fire[1]])) $fatal(1, "erase arbiter: wrong payload");

      // Each erase completion goes back to the port that issued the erase
      for (int k = 0; k < 2; k++) begin
        bit want;
        want = erase_done_valid && (erase_done.tag[EraseTagGcBit] == k[0]);
        if (erase_out_done_valid[k] != want || (want && erase_out_done[k] != erase_done)) begin
          $fatal(1, "erase completion tag %0d routed wrongly", erase_done.tag);
        end
      end

      if (rd_fire) begin
        Rd r;
        int c;
        int d;
        c = int'(rd_req.ppa.ch);
        d = int'(rd_req.ppa.die);
        r = new();
        r.req = rd_req;
        r.accepted = cycle;
        r.measure = die_read_idle(c, d);
        if (r.measure) measure_start[rd_req.addr] = cycle;
        pending[c][d].push_back(r);
        rd_out[int'(rd_req.tag)] = r;
      end
      if (gc_rd_fire) begin
        Rd r;
        r = new();
        r.req = gc_rd_req;
        r.accepted = cycle;
        r.measure = 1'b0;
        pending[int'(gc_rd_req.ppa.ch)][int'(gc_rd_req.ppa.die)].push_back(r);
        rd_out[int'(gc_rd_req.tag)] = r;
      end
      if (prog_fire) begin
        Pe p;
        p = new();
        p.is_erase = 1'b0;
        p.accepted = cycle;
        p.p = prog;
        mark_cancel(p);
        if (is_meta(prog.block)) meta_order[prog.ch][prog.die].push_back(p);
        else pe_order[prog.ch][prog.die].push_back(p);
      end
      if (erase_fire) begin
        Pe p;
        p = new();
        p.is_erase = 1'b1;
        p.accepted = cycle;
        p.e = erase;
        erases_taken++;
        if (pwr_fail_prev) erases_after_warning++;
        if (is_meta(erase.block)) meta_order[erase.ch][erase.die].push_back(p);
        else pe_order[erase.ch][erase.die].push_back(p);
      end

      // Slot RAM: data one cycle after the request
      if (slot_rd_valid) begin
        int s;
        s = int'(slot_rd.slot);
        if (!slot_busy[s] || int'(slot_rd.index) >= slot_count[s]) $fatal(1, "slot read of a free slot or past its count");
        slot_rd_data <= slot_mem[s][slot_rd.index];
      end else begin
        slot_rd_data <= die_unit_t'($bits(die_unit_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()}));
      end

      for (int c = 0; c < Channels; c++) begin
        bit fresh;
        fresh = die_req_valid[c] && (!prev_valid[c] || prev_fire[c]);

        // READ-first arbitration and power-fail cancel, seen on fresh headers
        if (fresh && die_req[c].op != DieRead && !die_req[c].pf) begin
          logic [Dies-1:0] waiting;
          waiting = elig_qq[c];
          if (prev_valid[c] && prev_hdr[c].op == DieRead) waiting[prev_hdr[c].die] = 1'b0;
          if (waiting != '0) $fatal(1, "ch%0d: program or erase header went ahead of a waiting READ (dies %b)", c, waiting);
          if (die_req[c].op == DieProgram && pwr_fail_prev) $fatal(1, "ch%0d: program presented after power fail", c);
          if (die_req[c].op == DieErase && pwr_fail_prev) $fatal(1, "ch%0d: erase presented after power fail", c);
        end

        // A GC READ goes out only when no host READ of the channel could
        if (fresh && die_req[c].op == DieRead && die_req[c].retry == 0 &&
            unit_is_gc(c, int'(die_req[c].die), die_req[c], die_req[c].first)) begin
          logic [Dies-1:0] waiting;
          waiting = host_elig_qq[c];
          if (prev_valid[c] && prev_hdr[c].op == DieRead) waiting[prev_hdr[c].die] = 1'b0;
          if (waiting != '0) $fatal(1, "ch%0d: GC READ header went ahead of a waiting host READ (dies %b)", c, waiting);
          gc_headers++;
        end
        if (fresh && die_req[c].op == DieRead && die_req[c].retry == 0 &&
            !unit_is_gc(c, int'(die_req[c].die), die_req[c], die_req[c].first) &&
            gc_waiting(c, int'(die_req[c].die))) begin
          gc_passed_over++;
        end

        // Read latency from the request handshake
        if (fresh && die_req[c].op == DieRead && die_req[c].retry == 0 &&
            measure_start.exists(die_req[c].first.addr)) begin
          int latency;
          latency = cycle - measure_start[die_req[c].first.addr];
          measure_start.delete(die_req[c].first.addr);
          if (header_ready_always) begin
            latency_count++;
            if (pe_busy[c][int'(die_req[c].die)]) latency_same_die++;
            if (latency > latency_max) latency_max = latency;
            if (latency > LatencyTarget) $fatal(1, "ch%0d: READ header %0d cycles after its request", c, latency);
          end else if (latency > latency_max_random) begin
            latency_max_random = latency;
          end
        end

        prev_valid[c] = die_req_valid[c];
        prev_fire[c] = die_req_valid[c] && die_req_ready[c];
        prev_hdr[c] = die_req[c];

        if (die_req_valid[c] && die_req_ready[c]) accept_header(c, die_req[c]);
        if (die_unit_valid[c] && die_unit_ready[c]) accept_unit(c, die_unit[c]);

        if (out_presenting[c]) begin
          Resp head;
          head = out_q[c][0];
          if ((head.is_unit && die_runit_ready[c]) || (!head.is_unit && die_rsp_ready[c])) begin
            void'(out_q[c].pop_front());
            out_presenting[c] = 1'b0;
            retire_response(c, head);
          end else begin
            rsp_stall_cycles++;
          end
        end
      end

      if (rd_done_valid && rebuild_sent.exists(int'(rd_done.tag))) begin
        if (rd_done != rebuild_sent[int'(rd_done.tag)]) begin
          $fatal(1, "rebuilt unit tag %0d changed on its way to the requester", rd_done.tag);
        end
        rebuild_sent.delete(int'(rd_done.tag));
        rd_tag_busy[int'(rd_done.tag)] = 1'b0;
        rebuilds_back++;
      end else if (rd_done_valid || par_done_valid || fail_valid) begin
        if (int'(rd_done_valid) + int'(par_done_valid) + int'(fail_valid) != 1) begin
          $fatal(1, "read completion offered on more than one output");
        end
        if (par_done_valid) member_done++;
        if (par_done_valid != (rd_done.src == RdSrcPar)) begin
          $fatal(1, "member read completion on the wrong output");
        end
        if (fail_valid && !(rd_done.err && rd_done.src inside {RdSrcHost, RdSrcGc})) begin
          $fatal(1, "unit offered for reconstruction without a host or GC failure");
        end
        if (rd_done_valid && rd_done.err && rd_done.src inside {RdSrcHost, RdSrcGc} &&
            fail_ready) begin
          $fatal(1, "failed unit not offered for reconstruction while it had room");
        end
        check_rd_done(rd_done);
        if (fail_valid) begin
          rd_tag_busy[int'(rd_done.tag)] = 1'b1;
          rebuild_wait.push_back(rd_done);
        end
      end
      if (prog_done_valid) check_prog_done(prog_done);
      if (erase_done_valid) check_erase_done(erase_done);

      // Execute each die's operations in acceptance order
      for (int c = 0; c < Channels; c++) begin
        for (int d = 0; d < Dies; d++) begin
          if (die_ops[c][d].size() != 0) begin
            Op op;
            op = die_ops[c][d][0];
            if (op.finish < 0 && (op.hdr.op == DieErase || op.got == int'(op.hdr.count))) begin
              op.finish = cycle + ((op.hdr.op == DieRead) ? $urandom_range(4, 40) : $urandom_range(20, 120));
              if (op.hdr.op == DieProgram && !op.hdr.pf && force_delay.exists(op.slot)) op.finish += 300;
            end
            if (op.finish == cycle) begin
              complete_op(op);
              void'(die_ops[c][d].pop_front());
            end
          end
        end
      end

      // Waiting READs of dies with a free read slot
      for (int c = 0; c < Channels; c++) begin
        elig_qq[c] = elig_q[c];
        host_elig_qq[c] = host_elig_q[c];
        for (int d = 0; d < Dies; d++) begin
          elig_q[c][d] = !rd_busy[c][d] && (read_waiting(c, d) || retry_exp[c][d].valid);
          host_elig_q[c][d] = !rd_busy[c][d] && !retry_exp[c][d].valid && host_waiting(c, d);
        end
      end
      pwr_fail_prev = pwr_fail;

      // Drive the controller side
      for (int c = 0; c < Channels; c++) begin
        die_req_ready[c] <= (header_ready_always ? 1'b1 : ($urandom_range(0, 3) != 0)) &&
                            (c != held_channel);
        die_unit_ready[c] <= ($urandom_range(0, 99) < unit_ready_pct);
        if (!out_presenting[c] && out_q[c].size() != 0 && $urandom_range(0, 99) < rsp_valid_pct) begin
          out_presenting[c] = 1'b1;
        end
        if (out_presenting[c]) begin
          die_rsp_valid[c] <= !out_q[c][0].is_unit;
          die_runit_valid[c] <= out_q[c][0].is_unit;
          die_rsp[c] <= out_q[c][0].rsp;
          die_runit[c] <= out_q[c][0].runit;
        end else begin
          die_rsp_valid[c] <= 1'b0;
          die_runit_valid[c] <= 1'b0;
        end
      end

      if (rd_req_valid && !rd_req_ready) full_refusals++;
      if (gc_rd_req_valid && !gc_rd_req_ready) gc_refusals++;
      if (rd_fire && int'(rd_req.ppa.ch) == burst_channel) burst_host_units++;

      // Drive the request side
      if (!(rd_req_valid && !rd_fire)) begin
        rd_req_valid <= 1'b0;
        if (directed_reads.size() != 0) begin
          int t;
          t = free_read_tag();
          if (t >= 0) begin
            rd_req_t req;
            req = directed_reads.pop_front();
            req.tag = OpTagWidth'(t);
            rd_tag_busy[t] = 1'b1;
            host_out++;
            rd_req <= req;
            rd_req_valid <= 1'b1;
          end
        end else if (gen_reads && $urandom_range(0, 3) == 0 && rd_out.size() < 96) begin
          int t;
          t = free_read_tag();
          if (t >= 0) begin
            rd_req_t req;
            req = new_read(t);
            if (single_read) begin
              int c;
              int d;
              c = $urandom_range(0, Channels - 1);
              d = $urandom_range(0, Dies - 1);
              req.ppa.ch = ChWidth'(c);
              req.ppa.die = DieWidth'(d);
              if (host_out != 0 || !die_read_idle(c, d)) t = -1;
            end
            if (t >= 0) begin
              rd_tag_busy[t] = 1'b1;
              host_out++;
              rd_req <= req;
              rd_req_valid <= 1'b1;
            end
          end
        end
      end
      if (!(gc_rd_req_valid && !gc_rd_fire)) begin
        gc_rd_req_valid <= 1'b0;
        if (directed_gc_reads.size() != 0) begin
          int t;
          t = free_read_tag();
          if (t >= 0) begin
            rd_req_t req;
            req = directed_gc_reads.pop_front();
            req.tag = OpTagWidth'(t);
            rd_tag_busy[t] = 1'b1;
            gc_rd_req <= req;
            gc_rd_req_valid <= 1'b1;
          end
        end else if (gen_gc_reads && $urandom_range(0, 2) == 0 && rd_out.size() < 160) begin
          int t;
          t = free_read_tag();
          if (t >= 0) begin
            rd_req_t req;
            req = new_read(t);
            req.src = RdSrcGc;
            rd_tag_busy[t] = 1'b1;
            gc_rd_req <= req;
            gc_rd_req_valid <= 1'b1;
          end
        end
      end
      if (!(prog_valid && !prog_fire)) begin
        prog_valid <= 1'b0;
        if (directed_progs.size() != 0) begin
          int s;
          s = free_slot();
          if (s >= 0) begin
            prog_req_t p;
            p = directed_progs.pop_front();
            p.slot = ProgSlotWidth'(s);
            fill_slot(p);
            force_status[s] = directed_status.pop_front();
            if (force_status[s] == int'(DieProgFail)) force_delay[s] = 1'b1;
            directed_slots.push_back(s);
            prog <= p;
            prog_valid <= 1'b1;
          end
        end else if (gen_progs && $urandom_range(0, single_read ? 0 : 5) == 0) begin
          int s;
          s = free_slot();
          if (s >= 0) begin
            prog_req_t p;
            int c;
            int d;
            c = $urandom_range(0, Channels - 1);
            d = $urandom_range(0, Dies - 1);
            p.slot = ProgSlotWidth'(s);
            p.ch = ChWidth'(c);
            p.die = DieWidth'(d);
            p.count = single_read ? 4'd8 : ProgUnitCountWidth'($urandom_range(1, 8));
            p.plane_mask = (p.count > 4) ? 2'b11 : 2'($urandom_range(1, 2));
            p.cell_mode = cell_mode_e'($urandom_range(0, 1));

            // One program in four goes to a metadata superblock
            if ($urandom_range(0, 3) == 0) begin
              p.block = BlockWidth'(meta_block[c][d]);
              p.page = PageWidth'(meta_page_next[c][d]);
              meta_page_next[c][d]++;
            end else begin
              p.block = BlockWidth'(data_block[c][d]);
              p.page = PageWidth'(page_next[c][d]);
              page_next[c][d]++;
            end
            fill_slot(p);
            prog <= p;
            prog_valid <= 1'b1;
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (!(erase_in_valid[k] && !erase_in_fire[k])) begin
          erase_in_valid[k] <= 1'b0;
          if (gen_erases && $urandom_range(0, 31) == 0) begin
            int t;
            t = free_erase_tag(k);
            if (t >= 0) begin
              erase_req_t e;
              string key;
              e.tag = OpTagWidth'(t);
              e.ch = ChWidth'($urandom_range(0, Channels - 1));
              e.die = DieWidth'($urandom_range(0, Dies - 1));
              e.plane_mask = 2'($urandom_range(1, 3));
              e.block = ($urandom_range(0, 3) == 0) ? BlockWidth'($urandom_range(MetaFirst, MetaLast)) :
                                                      BlockWidth'($urandom_range(0, MetaFirst - 1));
              key = erase_key(int'(e.ch), int'(e.die), int'(e.block), int'(e.plane_mask));
              if (!erase_tag_by_key.exists(key)) begin
                erase_tag_busy[t] = 1'b1;
                erase_tag_by_key[key] = t;
                erase_in[k] <= e;
                erase_in_valid[k] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset: die-port ready and valid low, response ports open one edge after release
  // ---------------------------------------------------------------------------

  int reset_checks = 0;
  bit released = 1'b0;
  bit release_checked = 1'b0;

  always @(posedge clk) begin
    released = rst_n;
  end

  // Reconstruction has room most of the time and returns units after a while,
  // often several in a row so that they meet parked read completions
  bit rebuilt_burst = 1'b0;

  always @(negedge clk) begin
    fail_ready = ($urandom_range(0, 3) != 0);
    rebuilt_burst = rebuilt_valid && ($urandom_range(0, 7) != 0);
    rebuilt_valid = 1'b0;
    if (rst_n && rebuild_wait.size() != 0 &&
        (rebuilt_burst || (rebuild_wait.size() >= 4 && $urandom_range(0, 1) == 0) ||
         $urandom_range(0, 31) == 0)) begin
      rebuilt = rebuild_wait.pop_front();
      rebuilt.err = 1'b0;
      rebuilt.oob = {$urandom(), $urandom(), $urandom(), $urandom()};
      rebuilt_valid = 1'b1;
      rebuild_sent[int'(rebuilt.tag)] = rebuilt;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      if (die_rsp_ready != '0 || die_runit_ready != '0 || die_req_valid != '0 || die_unit_valid != '0) begin
        $fatal(1, "die port ready or valid high in reset: rsp %h runit %h req %h unit %h",
               die_rsp_ready, die_runit_ready, die_req_valid, die_unit_valid);
      end
      if (rd_done_valid || prog_done_valid || erase_done_valid || slot_rd_valid) begin
        $fatal(1, "completion or slot valid high in reset");
      end
      reset_checks++;
      release_checked = 1'b0;
    end else if (released && !release_checked) begin
      release_checked = 1'b1;
      if (die_rsp_ready != '1 || die_runit_ready != '1) begin
        $fatal(1, "response ports closed after reset: rsp %h runit %h", die_rsp_ready, die_runit_ready);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic do_reset();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_models();
    #1 rst_n = 1'b1;
  endtask

  task automatic set_traffic(input bit reads, input bit progs, input bit erases);
    gen_reads = reads;
    gen_gc_reads = reads;
    gen_progs = progs;
    gen_erases = erases;
  endtask

  task automatic drain(input string name);
    int waited;
    set_traffic(0, 0, 0);
    waited = 0;
    while (rd_out.size() != 0 || prog_expect.size() != 0 || erase_status.size() != 0 ||
           busy_slots() != 0 || busy_erase_tags() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        $fatal(1, "%s: drain stuck with %0d reads, %0d programs, %0d erases", name,
               rd_out.size(), busy_slots(), busy_erase_tags());
      end
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic int busy_slots();
    int n;
    n = 0;
    for (int s = 0; s < NumProgSlots; s++) n += int'(slot_busy[s]);
    return n;
  endfunction

  function automatic int busy_erase_tags();
    int n;
    n = 0;
    for (int t = 0; t < EraseTags; t++) n += int'(erase_tag_busy[t]);
    return n;
  endfunction

  task automatic report(input string name);
    $display("[%0d] %s: reads %0d (err %0d, retries %0d, merged %0d), programs %0d (fail %0d), erases %0d (fail %0d)",
             cycle, name, reads_done, reads_err, retries, merged_reads, progs_done, prog_fails,
             erases_done, erase_fails);
  endtask

  rd_req_t directed_req;

  // Queue one directed read with the level at which it reads clean
  task automatic queue_read(input ppa_t ppa, input int level);
    level_override[ppa] = level;
    directed_req.src = pick_host_src();
    directed_req.tag = '0;
    directed_req.ppa = ppa;
    directed_req.addr = addr_next;
    directed_req.oob_only = 1'b0;
    addr_next = addr_next + 40'h1000;
    directed_reads.push_back(directed_req);
  endtask

  // Read every unit of one plane page as one merged READ. Every unit fails at level 0
  // and reads clean at level 1, so the retry carries the whole page.
  task automatic full_page_retry();
    ppa_t ppa;
    ppa_t blocker;
    int done_before;
    int err_before;
    int retries_before;
    int merged_before;
    int first_before;
    int retry_before;
    int waited;
    ppa.block = BlockWidth'($urandom_range(0, 2047));
    ppa.page  = PageWidth'($urandom_range(0, 255));
    ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
    ppa.die   = DieWidth'($urandom_range(0, Dies - 1));
    ppa.plane = PlaneWidth'($urandom_range(0, 1));
    done_before = reads_done;
    err_before = reads_err;
    retries_before = retries;
    merged_before = merged_reads;
    first_before = full_page_reads.exists(0) ? full_page_reads[0] : 0;
    retry_before = full_page_reads.exists(1) ? full_page_reads[1] : 0;

    // Occupy the read slot of the die with a clean read of another page, held at a closed
    // header port. The four units then wait as one group and merge.
    held_channel = int'(ppa.ch);
    blocker = ppa;
    blocker.page = ppa.page + 1'b1;
    blocker.unit = '0;
    queue_read(blocker, 0);
    for (int u = 0; u < UnitsPerPlanePage; u++) begin
      ppa.unit = UnitWidth'(u);
      queue_read(ppa, 1);
    end
    while (directed_reads.size() != 0 || rd_req_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    held_channel = -1;

    // Wait for the blocker and the four completions
    waited = 0;
    while (reads_done - done_before < UnitsPerPlanePage + 1) begin
      @(posedge clk);
      waited++;
      if (waited > FullPageWait) begin
        $fatal(1, "ch%0d die%0d: %0d of %0d directed reads done after %0d cycles", ppa.ch,
               ppa.die, reads_done - done_before, UnitsPerPlanePage + 1, FullPageWait);
      end
    end
    repeat (20) @(posedge clk);

    // Check one merged READ, one merged retry and no error
    if (reads_done - done_before != UnitsPerPlanePage + 1) $fatal(1, "full page: extra completions");
    if (reads_err != err_before) $fatal(1, "full page: %0d reads ended in error", reads_err - err_before);
    if (full_page_reads[0] - first_before != 1 || full_page_reads[1] - retry_before != 1) begin
      $fatal(1, "full page: %0d merged READs and %0d merged retries, expected one each",
             full_page_reads[0] - first_before, full_page_reads[1] - retry_before);
    end
    if (retries - retries_before != 1) $fatal(1, "full page: %0d retries", retries - retries_before);
    if (merged_reads - merged_before != 2) $fatal(1, "full page: %0d merged headers", merged_reads - merged_before);
    $display("[%0d] full-page retry on ch%0d die%0d block %0d page %0d plane %0d: 4 reads clean at level 1",
             cycle, ppa.ch, ppa.die, ppa.block, ppa.page, ppa.plane);
  endtask

  // The units of one plane page sent back to back on the GC port leave as one
  // READ, including an OOB-only page
  task automatic gc_page_merge(input bit oob_only);
    ppa_t ppa;
    int done_before;
    int first_before;
    int waited;
    ppa.block = BlockWidth'($urandom_range(0, 2047));
    ppa.page  = PageWidth'($urandom_range(0, 255));
    ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
    ppa.die   = DieWidth'($urandom_range(0, Dies - 1));
    ppa.plane = PlaneWidth'($urandom_range(0, 1));
    done_before = gc_reads_done;
    first_before = full_page_reads.exists(0) ? full_page_reads[0] : 0;
    for (int u = 0; u < UnitsPerPlanePage; u++) begin
      ppa.unit = UnitWidth'(u);
      level_override[ppa] = 0;
      directed_req.src = RdSrcGc;
      directed_req.tag = '0;
      directed_req.ppa = ppa;
      directed_req.addr = addr_next;
      directed_req.oob_only = oob_only;
      addr_next = addr_next + 40'h1000;
      directed_gc_reads.push_back(directed_req);
    end
    waited = 0;
    while (gc_reads_done - done_before < UnitsPerPlanePage) begin
      @(posedge clk);
      waited++;
      if (waited > FullPageWait) $fatal(1, "GC page: %0d of 4 reads done", gc_reads_done - done_before);
    end
    if (full_page_reads[0] - first_before != 1) begin
      $fatal(1, "GC page: the four units did not leave as one READ");
    end
    $display("[%0d] GC page on ch%0d die%0d (OOB only %0d): four back-to-back GC units read as one READ",
             cycle, ppa.ch, ppa.die, oob_only);
  endtask

  function automatic rd_req_t directed_read(input ppa_t ppa, input rd_src_e src);
    rd_req_t req;
    level_override[ppa] = 0;
    req.src = src;
    req.tag = '0;
    req.ppa = ppa;
    req.addr = addr_next;
    req.oob_only = 1'b0;
    addr_next = addr_next + 40'h1000;
    return req;
  endfunction

  task automatic wait_reads(input string name, input int count, input int done_before);
    int waited;
    waited = 0;
    while (reads_done - done_before < count) begin
      @(posedge clk);
      waited++;
      if (waited > FullPageWait) begin
        $fatal(1, "%s: %0d of %0d reads done after %0d cycles", name, reads_done - done_before,
               count, FullPageWait);
      end
    end
    repeat (20) @(posedge clk);
    if (reads_done - done_before != count) $fatal(1, "%s: extra completions", name);
  endtask

  // A host read that waits with a member read of its plane page leaves in the
  // same READ, and each completion goes to its own output
  task automatic member_merge();
    ppa_t ppa;
    ppa_t blocker;
    int done_before;
    int merged_before;
    int member_before;
    ppa.block = BlockWidth'($urandom_range(0, 2047));
    ppa.page  = PageWidth'($urandom_range(0, 254));
    ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
    ppa.die   = DieWidth'($urandom_range(0, Dies - 1));
    ppa.plane = PlaneWidth'($urandom_range(0, 1));
    done_before = reads_done;
    merged_before = merged_reads;
    member_before = member_done;

    // Hold the die's read slot, then queue a member unit and a host unit
    held_channel = int'(ppa.ch);
    blocker = ppa;
    blocker.page = ppa.page + 1'b1;
    blocker.unit = '0;
    directed_reads.push_back(directed_read(blocker, RdSrcHost));
    ppa.unit = 2'd1;
    directed_reads.push_back(directed_read(ppa, RdSrcPar));
    ppa.unit = 2'd3;
    directed_reads.push_back(directed_read(ppa, RdSrcHost));
    while (directed_reads.size() != 0 || rd_req_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    held_channel = -1;

    wait_reads("member merge", 3, done_before);
    if (merged_reads - merged_before != 1) begin
      $fatal(1, "member merge: %0d merged READs, expected 1", merged_reads - merged_before);
    end
    if (member_done - member_before != 1) begin
      $fatal(1, "member merge: %0d member completions, expected 1", member_done - member_before);
    end
    $display("[%0d] member read and host read of ch%0d die%0d page %0d left as one READ", cycle,
             ppa.ch, ppa.die, ppa.page);
  endtask

  // Four waiting plane pages fill a die's host queue. A fifth page, and a unit
  // of a page that waits, are refused until the die's READ leaves.
  task automatic host_queue_full();
    ppa_t ppa;
    ppa_t blocker;
    int done_before;
    int refusals_before;
    ppa.block = BlockWidth'($urandom_range(0, 2047));
    ppa.page  = PageWidth'($urandom_range(0, 200));
    ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
    ppa.die   = DieWidth'($urandom_range(0, Dies - 1));
    ppa.plane = PlaneWidth'($urandom_range(0, 1));
    ppa.unit  = '0;
    done_before = reads_done;
    held_channel = int'(ppa.ch);
    blocker = ppa;
    blocker.page = ppa.page + 8'd10;
    directed_reads.push_back(directed_read(blocker, RdSrcHost));
    for (int g = 0; g < 4; g++) begin
      ppa.page = ppa.page + 1'b1;
      directed_reads.push_back(directed_read(ppa, RdSrcHost));
    end

    // The blocker and four pages go in without a refusal
    refusals_before = full_refusals;
    while (directed_reads.size() != 0 || rd_req_valid) @(posedge clk);
    if (full_refusals != refusals_before) $fatal(1, "host queue: refused before it was full");

    // A fifth page and a unit of the last page wait at the closed port
    ppa.page = ppa.page + 1'b1;
    directed_reads.push_back(directed_read(ppa, RdSrcHost));
    ppa.page = ppa.page - 1'b1;
    ppa.unit = 2'd2;
    directed_reads.push_back(directed_read(ppa, RdSrcHost));
    repeat (30) @(posedge clk);
    if (full_refusals - refusals_before < 25) begin
      $fatal(1, "host queue: only %0d refusals while full", full_refusals - refusals_before);
    end
    if (host_rd_ready) $fatal(1, "host queue: ready while four pages wait");
    held_channel = -1;

    wait_reads("host queue full", 7, done_before);
    $display("[%0d] host queue of ch%0d die%0d full at four pages: %0d cycles refused", cycle,
             ppa.ch, ppa.die, full_refusals - refusals_before);
  endtask

  // GC units offered beside a burst of host units on their channel wait at
  // most one cycle for each host unit that the channel takes
  task automatic gc_beside_host_burst();
    ppa_t ppa;
    ppa_t gc_ppa;
    int done_before;
    int gc_done_before;
    int refusals_before;
    int waited;
    ppa.block = BlockWidth'($urandom_range(0, 2047));
    ppa.ch    = ChWidth'($urandom_range(0, Channels - 1));
    ppa.plane = PlaneWidth'($urandom_range(0, 1));
    done_before = reads_done;
    gc_done_before = gc_reads_done;
    refusals_before = gc_refusals;
    burst_channel = int'(ppa.ch);
    burst_host_units = 0;
    for (int n = 0; n < 12; n++) begin
      ppa.die  = DieWidth'(n % Dies);
      ppa.page = PageWidth'(n);
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        ppa.unit = UnitWidth'(u);
        directed_reads.push_back(directed_read(ppa, RdSrcHost));
      end
    end
    repeat (2) @(posedge clk);
    for (int n = 0; n < Dies; n++) begin
      gc_ppa = ppa;
      gc_ppa.die = DieWidth'(n);
      gc_ppa.page = PageWidth'(100 + n);
      gc_ppa.unit = '0;
      level_override[gc_ppa] = 0;
      directed_gc_reads.push_back('{src: RdSrcGc, tag: '0, ppa: gc_ppa, addr: addr_next,
                                    oob_only: 1'b0});
      addr_next = addr_next + 40'h1000;
    end

    waited = 0;
    while (reads_done - done_before < 48 || gc_reads_done - gc_done_before < Dies) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * FullPageWait) $fatal(1, "GC beside host burst: reads not done");
    end
    burst_channel = -1;
    if (gc_refusals - refusals_before > burst_host_units) begin
      $fatal(1, "GC beside host burst: %0d GC refusals for %0d host units on the channel",
             gc_refusals - refusals_before, burst_host_units);
    end
    gc_waits_seen += gc_refusals - refusals_before;
    $display("[%0d] GC units beside a host burst on ch%0d: %0d cycles refused for %0d host units",
             cycle, ppa.ch, gc_refusals - refusals_before, burst_host_units);
  endtask

  // ---------------------------------------------------------------------------
  // Programs queued behind a failed program
  // ---------------------------------------------------------------------------

  function automatic prog_req_t make_prog(input int c, input int d, input int block, input int page,
                                          input int count, input logic [MaxPlanes-1:0] planes);
    prog_req_t p;
    p = '0;
    p.ch = ChWidth'(c);
    p.die = DieWidth'(d);
    p.block = BlockWidth'(block);
    p.page = PageWidth'(page);
    p.count = ProgUnitCountWidth'(count);
    p.plane_mask = planes;
    p.cell_mode = CellTlc;
    return p;
  endfunction

  task automatic queue_prog(input prog_req_t p, input die_status_e status);
    directed_progs.push_back(p);
    directed_status.push_back(int'(status));
  endtask

  // The first program of a block fails while five more of that die wait. Two of
  // the same block and plane are answered, the other block, the other plane and
  // the other die run, and a program of the block that comes later is answered too.
  task automatic cancel_after_failure(input bit meta);
    int c;
    int d;
    int block;
    int waited;
    int slots[$];
    int expect_cancel[$];
    int expect_run[$];
    string kind;
    c = $urandom_range(0, Channels - 1);
    d = $urandom_range(0, Dies - 1);
    // Use a metadata block that random traffic never programs on this die or the next
    block = meta ? MetaFirst + (c * 4 + d + 16) % 32 : 1000 + $urandom_range(0, 40) * 2;
    cancel_answered.delete();
    port_programs.delete();
    directed_slots.delete();
    queue_prog(make_prog(c, d, block, 0, 4, 2'b01), DieProgFail);
    queue_prog(make_prog(c, d, block, 1, 8, 2'b11), DieOk);
    queue_prog(make_prog(c, d, block + 1, 0, 8, 2'b11), DieOk);
    queue_prog(make_prog(c, d, block, 2, 4, 2'b01), DieOk);
    queue_prog(make_prog(c, (d + 1) % Dies, block, 0, 8, 2'b11), DieOk);
    queue_prog(make_prog(c, d, block, 3, 4, 2'b10), DieOk);
    waited = 0;
    while (directed_slots.size() < 6 || prog_expect.exists(directed_slots[0]) ||
           slot_busy[directed_slots[0]]) begin
      @(posedge clk);
      waited++;
      if (waited > 3000) $fatal(1, "cancel: failed program never completed");
    end
    queue_prog(make_prog(c, d, block, 4, 8, 2'b11), DieOk);
    while (directed_slots.size() < 7) @(posedge clk);
    drain("cancel after failure");
    slots = directed_slots;
    expect_cancel = '{slots[1], slots[3], slots[6]};
    expect_run = '{slots[0], slots[2], slots[4], slots[5]};
    foreach (expect_cancel[i]) begin
      if (!cancel_answered.exists(expect_cancel[i])) $fatal(1, "cancel: slot %0d not answered as cancelled", expect_cancel[i]);
    end
    foreach (expect_run[i]) begin
      if (!port_programs.exists(expect_run[i])) $fatal(1, "cancel: slot %0d never reached the port", expect_run[i]);
    end
    if (cancel_answered.size() != 3 || port_programs.size() != 4) begin
      $fatal(1, "cancel: %0d answered and %0d sent, expected 3 and 4", cancel_answered.size(), port_programs.size());
    end
    kind = meta ? "metadata" : "data";
    $display("[%0d] %s block %0d failed on ch%0d die%0d: 3 programs answered as cancelled, 4 sent",
             cycle, kind, block, c, d);
  endtask

  // Wait until the last directed program has been answered
  task automatic wait_directed(input int count, input string name);
    int waited;
    waited = 0;
    while (directed_slots.size() < count || prog_expect.exists(directed_slots[count-1]) ||
           slot_busy[directed_slots[count-1]]) begin
      @(posedge clk);
      waited++;
      if (waited > 3000) $fatal(1, "%s: program %0d never completed", name, count - 1);
    end
  endtask

  // A metadata program fails, then two data programs of the same die fail. The
  // metadata block must still take no program on its failed plane, and a second
  // failure in the same block adds its plane.
  task automatic meta_cancel_after_data_failures(input int n);
    int c;
    int d;
    int block;
    int data;
    int slots[$];
    int expect_cancel[$];
    int expect_run[$];
    bit distinct_cancel[int];
    bit distinct_run[int];
    c = $urandom_range(0, Channels - 1);
    d = n % Dies;
    block = MetaFirst + (c * 4 + d + 8) % 32;
    data = 1100 + $urandom_range(0, 40) * 4;
    cancel_answered.delete();
    port_programs.delete();
    directed_slots.delete();
    queue_prog(make_prog(c, d, block, 0, 4, 2'b01), DieProgFail);
    wait_directed(1, "metadata failure");
    queue_prog(make_prog(c, d, data, 0, 4, 2'b01), DieProgFail);
    wait_directed(2, "first data failure");
    queue_prog(make_prog(c, d, data + 2, 0, 4, 2'b10), DieProgFail);
    wait_directed(3, "second data failure");
    queue_prog(make_prog(c, d, block, 1, 8, 2'b11), DieOk);
    queue_prog(make_prog(c, d, block, 2, 4, 2'b10), DieProgFail);
    wait_directed(5, "second metadata failure");
    queue_prog(make_prog(c, d, block, 3, 4, 2'b10), DieOk);
    queue_prog(make_prog(c, d, block, 4, 4, 2'b01), DieOk);
    queue_prog(make_prog(c, d, data + 1, 0, 4, 2'b01), DieOk);
    while (directed_slots.size() < 8) @(posedge clk);
    $display("[%0d] metadata cancel: 8 programs taken, draining", cycle);
    drain("metadata cancel after data failures");
    slots = directed_slots;
    expect_cancel = '{slots[3], slots[5], slots[6]};
    expect_run = '{slots[0], slots[1], slots[2], slots[4], slots[7]};
    foreach (expect_cancel[i]) begin
      if (!cancel_answered.exists(expect_cancel[i]))
        $fatal(1, "metadata cancel: slot %0d not answered as cancelled", expect_cancel[i]);
    end
    foreach (expect_run[i]) begin
      if (!port_programs.exists(expect_run[i]))
        $fatal(1, "metadata cancel: slot %0d never reached the port", expect_run[i]);
    end
    // Slots are reused, so count the distinct ones
    foreach (expect_cancel[i]) distinct_cancel[expect_cancel[i]] = 1;
    foreach (expect_run[i]) distinct_run[expect_run[i]] = 1;
    if (cancel_answered.size() != distinct_cancel.size() || port_programs.size() != distinct_run.size()) begin
      $fatal(1, "metadata cancel: %0d answered and %0d sent, expected %0d and %0d", cancel_answered.size(),
             port_programs.size(), distinct_cancel.size(), distinct_run.size());
    end
    $display("[%0d] metadata block %0d failed on ch%0d die%0d before two data failures: 3 later programs cancelled, 5 sent",
             cycle, block, c, d);
  endtask

  // Stop a stuck run after about twice the cycles of a passing one
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  initial begin
    $display("[0] watchdog at %0d cycles", WatchdogCycles);
    held_channel = -1;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'd8;
    cfg.dies_per_ch = 3'd4;
    cfg.planes = 2'd2;
    cfg.retry_max = RetryMax[RetryWidth-1:0];
    cfg.cell_mode = CellTlc;
    cfg.meta_sb_first = BlockWidth'(MetaFirst);
    cfg.meta_sb_last = BlockWidth'(MetaLast);
    pwr_fail = 1'b0;
    pwr_fail_prev = 1'b0;
    pf_valid = 1'b0;
    pf_req = '0;
    pf_ch = '0;
    pf_retired = 1'b0;
    rd_req_valid = 1'b0;
    gc_rd_req_valid = 1'b0;
    gen_gc_reads = 1'b0;
    prog_valid = 1'b0;
    erase_in_valid[0] = 1'b0;
    erase_in_valid[1] = 1'b0;
    die_rsp_valid = '0;
    die_runit_valid = '0;
    die_req_ready = '0;
    die_unit_ready = '0;
    addr_next = 40'h10_0000_0000;
    header_ready_always = 1'b0;
    single_read = 1'b0;
    unit_ready_pct = 60;
    rsp_valid_pct = 70;
    for (int i = 0; i < 8; i++) recent_ppa[i] = ppa_t'($urandom());
    set_traffic(0, 0, 0);
    clear_models();

    do_reset();

    // Random traffic, then a reset in the middle of it
    phase = 1;
    set_traffic(1, 1, 1);
    repeat (6000) @(posedge clk);
    report("traffic before reset");
    do_reset();
    $display("[%0d] reset under traffic done", cycle);

    // Random traffic with drain
    phase = 2;
    set_traffic(1, 1, 1);
    repeat (20000) @(posedge clk);
    drain("random traffic");
    report("random traffic");
    $display("[%0d] metadata operations sent ahead of older data operations: %0d", cycle, meta_overtakes);
    if (merged_reads == 0 || retries == 0 || reads_err == 0 || prog_fails == 0 || erase_fails == 0 ||
        meta_overtakes == 0) begin
      $fatal(1, "random traffic missed a case: merged %0d retries %0d err %0d", merged_reads, retries, reads_err);
    end
    $display("[%0d] read latency with random header backpressure: max %0d cycles", cycle, latency_max_random);
    $display("[%0d] GC reads: %0d done, %0d GC headers checked behind host reads, %0d host headers passed a waiting GC read",
             cycle, gc_reads_done, gc_headers, gc_passed_over);
    if (gc_reads_done == 0 || gc_headers == 0 || gc_passed_over == 0) $fatal(1, "GC read cases not covered");
    $display("[%0d] erases: %0d GC erases done, %0d cycles with both erase ports valid", cycle,
             gc_erases_done, erase_contention);
    if (gc_erases_done == 0 || erase_contention == 0) $fatal(1, "erase arbiter cases not covered");
    $display("[%0d] programs answered after a failure of their block: %0d", cycle, cancel_answers);
    if (cancel_answers == 0) $fatal(1, "random traffic cancelled no program after a failure");

    // Whole plane page failing together
    for (int n = 0; n < 4; n++) full_page_retry();
    gc_page_merge(1'b0);
    gc_page_merge(1'b1);
    for (int n = 0; n < 4; n++) member_merge();
    for (int n = 0; n < 4; n++) host_queue_full();
    for (int n = 0; n < 4; n++) gc_beside_host_burst();
    if (gc_waits_seen == 0) $fatal(1, "no GC unit waited for a host unit");
    for (int n = 0; n < 3; n++) cancel_after_failure(1'b0);
    cancel_after_failure(1'b1);
    for (int n = 0; n < 2; n++) meta_cancel_after_data_failures(n);

    // Read latency under program streams on the same channels
    phase = 3;
    header_ready_always = 1'b1;
    single_read = 1'b1;
    unit_ready_pct = 30;
    set_traffic(1, 1, 0);
    repeat (8000) @(posedge clk);
    drain("read latency");
    if (latency_count < 50) $fatal(1, "only %0d latency samples", latency_count);
    if (latency_same_die == 0) $fatal(1, "no READ sampled beside a program of its own die");
    $display("[%0d] READ headers beside a program of the same die: %0d within the target", cycle,
             latency_same_die);
    $display("[%0d] READ header latency under program traffic: %0d samples, max %0d cycles (target %0d)",
             cycle, latency_count, latency_max, LatencyTarget);
    header_ready_always = 1'b0;
    single_read = 1'b0;
    unit_ready_pct = 60;

    // Power fail with programs queued
    phase = 4;
    set_traffic(1, 1, 1);
    repeat (3000) @(posedge clk);
    gen_progs = 1'b0;
    #1 pwr_fail = 1'b1;
    repeat (200) @(posedge clk);

    // A power-fail program to a die with a program at the controller, ahead of queued reads
    begin
      int c;
      int d;
      int waited;
      c = 0;
      d = 0;
      for (int cc = 0; cc < Channels; cc++) begin
        for (int dd = 0; dd < Dies; dd++) begin
          if (pe_busy[cc][dd]) begin
            c = cc;
            d = dd;
          end
        end
      end
      pf_req = '0;
      pf_req.op = DieProgram;
      pf_req.die = DieWidth'(d);
      pf_req.plane_mask = 2'b11;
      pf_req.block = 11'd77;
      pf_req.pf = 1'b1;
      pf_req.count = 4'd8;
      pf_req.first = pf_unit_at(0);
      pf_ch = ChWidth'(c);
      $display("[%0d] power-fail program to ch%0d die%0d, program at the controller %0d, reads waiting %0d", cycle, c,
               d, pe_busy[c][d], pending[c][0].size() + pending[c][1].size() + pending[c][2].size() + pending[c][3].size());
      #1 pf_valid = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > 40) $fatal(1, "power-fail header not taken in 40 cycles");
      end while (!pf_ready);
      #1 pf_valid = 1'b0;
      waited = 0;
      while (!pf_retired) begin
        @(posedge clk);
        waited++;
        if (waited > 2000) $fatal(1, "power-fail program never finished");
      end
      if (pf_units_seen != 8) $fatal(1, "power-fail program with %0d units", pf_units_seen);
      $display("[%0d] power-fail program: header and 8 units on the port, response retired", cycle);
    end
    repeat (800) @(posedge clk);
    set_traffic(0, 0, 0);
    begin
      int waited;
      waited = 0;
      while (rd_out.size() != 0 || erase_status.size() != 0 || prog_expect.size() != 0 ||
             sent_programs() != 0 || die_ops_left() != 0) begin
        @(posedge clk);
        waited++;
        if (waited > 20000) $fatal(1, "power fail: drain stuck");
      end
      repeat (500) @(posedge clk);
      cancelled = busy_slots();
      dropped_erases = busy_erase_tags();
      if (prog_expect.size() != 0 || sent_programs() != 0) $fatal(1, "power fail: program still running");
      if (erase_status.size() != 0 || die_ops_left() != 0) $fatal(1, "power fail: erase still running");
    end
    report("power fail");
    $display("[%0d] power fail cancelled %0d queued programs and dropped %0d erases, %0d erases taken after the warning",
             cycle, cancelled, dropped_erases, erases_after_warning);
    if (cancelled == 0) $fatal(1, "power fail cancelled nothing");
    if (dropped_erases == 0 || erases_after_warning == 0) $fatal(1, "power fail dropped no erase");
    if (dropped_erases <= erases_after_warning) $fatal(1, "power fail dropped no erase queued before the warning");
    pwr_fail = 1'b0;
    do_reset();
    repeat (20) @(posedge clk);
    $display("[%0d] reset checks: %0d cycles with the die ports closed", cycle, reset_checks);
    if (reset_checks < 8) $fatal(1, "reset check ran only %0d times", reset_checks);

    $display("[%0d] %0d failed units returned through the rebuilt port", cycle, rebuilds_back);
    if (rebuilds_back == 0) $fatal(1, "no failed unit came back through the rebuilt port");
    $display("TEST PASSED");
    $finish;
  end

  function automatic int die_ops_left();
    int n;
    n = 0;
    for (int c = 0; c < Channels; c++) begin
      for (int d = 0; d < Dies; d++) n += die_ops[c][d].size();
    end
    return n;
  endfunction

  function automatic int sent_programs();
    int n;
    n = 0;
    for (int s = 0; s < NumProgSlots; s++) n += int'(slot_busy[s] && slot_sent[s]);
    return n;
  endfunction

endmodule
