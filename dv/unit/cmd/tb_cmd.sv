// Command front end testbench

module tb_cmd;
  import mw_pkg::*;

  localparam logic [AddrWidth-1:0] SqBase = 40'h00_0000_1c00;
  localparam logic [AddrWidth-1:0] CqBase = 40'h00_0000_4000;
  localparam logic [AddrWidth-1:0] MapBase = 40'h00_1000_0000;
  localparam logic [AddrWidth-1:0] BufBase = 40'h10_0000_0000;
  localparam longint BufStride = 64'h10_0000;
  localparam int Part0Capacity = 70000;
  localparam int Part1Capacity = 100000;
  localparam int Part0MapBase = 0;
  localparam int Part1MapBase = 32'h0002_0000;
  localparam int HotRange = 160;
  localparam longint OrderSlack = 32;
  localparam longint CycleLimit = 2_000_000;
  localparam int ReadBudget = 10;
  localparam int DieBudget = 3;

  typedef enum int {
    UnitMapped,
    UnitZero,
    UnitLost
  } unit_kind_e;

  // One host command and everything the testbench learns about it
  class Cmd;
    int cid;
    int sq_idx;
    longint sq_abs;
    sq_entry_t d;
    status_e dec_status;
    int op;
    int part;
    longint lba;
    int units;
    int lookups;
    int events_left;
    bit media_err;
    bit no_space;
    bit fetched;
    longint fetch_cycle;
    int tag;
    longint finish_cycle;
    bit order_exempt;
    bit written;
    bit trim_sent;
    int next_unit;
    longint flush_head;
    bit flush_pulsed;
    bit acked;
    bit hold_units;
    int held_units;
    longint first_unit_cycle = -1;
    unit_kind_e kind[];
    bit unit_seen[];
    bit zero_done[];
  endclass

  typedef struct {
    rd_done_t d;
    int cid;
  } rd_event_t;

  typedef struct {
    unit_done_t d;
    int cid;
  } alloc_event_t;

  typedef struct {
    upd_done_t d;
    int cid;
  } upd_event_t;

  typedef struct {
    axi_ax_t ax;
    longint ready_at;
    bit stale;
  } axi_pending_t;

  typedef struct {
    axi_b_t b;
    longint ready_at;
    int cid;
    int tag;
  } b_pending_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  cfg_t cfg;
  logic state_ready;
  logic pwr_fail;
  doorbell_t doorbell;
  logic [RingIdxWidth-1:0] sq_head;
  logic [RingIdxWidth-1:0] cq_tail;
  logic cq_event;
  logic [1:0][LbaWidth:0] part_wptr;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  mapc_req_t lookup_req;
  logic lookup_valid;
  logic lookup_ready;
  mapc_rsp_t lookup_rsp;
  logic lookup_rsp_valid;
  rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_done_t rd_done;
  logic rd_done_valid;
  wr_unit_t wr_unit;
  logic wr_unit_valid;
  logic wr_unit_ready;
  unit_done_t alloc_done;
  logic alloc_done_valid;
  upd_req_t trim_req;
  logic trim_req_valid;
  logic trim_req_ready;
  upd_done_t upd_done;
  logic upd_done_valid;
  logic flush_req;
  logic [JrnlSeqWidth-1:0] jrnl_head;
  logic [JrnlSeqWidth-1:0] jrnl_durable;
  logic [NumTags-1:0] rd_busy;

  mw_cmd dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .state_ready_i      (state_ready),
    .pwr_fail_i         (pwr_fail),
    .doorbell_i         (doorbell),
    .sq_head_o          (sq_head),
    .cq_tail_o          (cq_tail),
    .cq_event_o         (cq_event),
    .part_wptr_o        (part_wptr),
    .wptr_raise_i       (1'b0),
    .wptr_raise_part_i  (1'b0),
    .wptr_raise_value_i ('0),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .lookup_req_o       (lookup_req),
    .lookup_valid_o     (lookup_valid),
    .lookup_ready_i     (lookup_ready),
    .lookup_rsp_i       (lookup_rsp),
    .lookup_rsp_valid_i (lookup_rsp_valid),
    .rd_req_o           (rd_req),
    .rd_req_valid_o     (rd_req_valid),
    .rd_req_ready_i     (rd_req_ready),
    .rd_done_i          (rd_done),
    .rd_done_valid_i    (rd_done_valid),
    .wr_unit_o          (wr_unit),
    .wr_unit_valid_o    (wr_unit_valid),
    .wr_unit_ready_i    (wr_unit_ready),
    .alloc_done_i       (alloc_done),
    .alloc_done_valid_i (alloc_done_valid),
    .trim_req_o         (trim_req),
    .trim_req_valid_o   (trim_req_valid),
    .trim_req_ready_i   (trim_req_ready),
    .upd_done_i         (upd_done),
    .upd_done_valid_i   (upd_done_valid),
    .flush_req_o        (flush_req),
    .jrnl_head_i        (jrnl_head),
    .jrnl_durable_i     (jrnl_durable),
    .rd_busy_o          (rd_busy)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  logic [127:0] memory[logic [35:0]];

  Cmd cmds[int];
  int sq_slot_cid[RingEntries];
  int sq_slot_state[RingEntries];
  int sq_order[$];
  int fetched_q[$];
  longint cq_events_due[$];
  int cq_tail_expect;
  int flush_order[$];
  int next_cid = 1;
  int gen_left = 0;
  int live = 0;
  logic [LbaWidth:0] wptr_model[2];

  int sq_tail_h;
  longint sq_tail_abs = 0;
  int cq_head_h;
  bit cq_phase_h;
  int cq_wr_expect;
  bit cq_wr_phase;
  bit cq_slot_pending[RingEntries];
  bit hold_cq;
  int doorbell_pending;

  bit tag_busy[NumTags];
  int tag_cid[NumTags];
  Cmd tag_wt[NumTags];

  // Knobs
  int p_submit = 60;
  int p_ar_ready = 70;
  int p_aw_ready = 70;
  int p_w_ready = 80;
  int p_lookup_ready = 75;
  int p_rd_ready = 70;
  int p_wr_ready = 60;
  int p_trim_ready = 50;
  int p_durable = 15;
  int dram_lat_min = 10;
  int dram_lat_max = 60;
  int miss_lat_max = 100;
  int p_media_err = 4;
  int p_no_space = 3;
  int upd_delay_max = 300;
  bit part1_enabled = 1'b1;

  // DRAM model queues
  axi_pending_t ar_queue[$];
  int ar_beat;
  axi_ax_t aw_queue[$];
  int w_beat;
  b_pending_t b_queue[4][$];

  // Stub schedules, one response per cycle on each port
  mapc_rsp_t mapc_sched[longint];
  bit mapc_id_busy[256];
  rd_event_t rd_sched[longint];
  alloc_event_t alloc_sched[longint];
  upd_event_t upd_sched[longint];

  // Measurements and coverage
  int status_seen[8];
  int final_seen[8];
  int rank_pairs[4];
  int p_error = 16;
  int completions = 0;
  int order_checks = 0;
  int overlap_holds = 0;
  int retires_mid_scan = 0;
  int reads_past_writes = 0;
  int zero_units = 0;
  int mapped_units = 0;
  int cq_full_cycles = 0;
  int min_free_tags = NumTags;
  int wraps_seen = 0;
  int noise_events = 0;
  int resets_done = 0;
  int reads_open = 0;
  int writes_open = 0;
  int max_reads_open = 0;
  int max_writes_open = 0;
  bit doorbell_each = 1'b0;
  bit reuse_on_head = 1'b0;
  int sq_head_seen = 0;
  int head_steps = 0;
  int slots_reused_early = 0;
  longint entry_head_abs = -1;
  int entry_heads_behind = 0;
  localparam int MaxOpen = 16;
  int stale_ars = 0;
  int stale_beats_enabled = 0;

  // ---------------------------------------------------------------------------
  // Reference functions
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] mix(input logic [31:0] x);
    logic [31:0] h;
    h = x ^ 32'h5bd1_e995;
    h = h * 32'h9e37_79b1;
    h = h ^ (h >> 15);
    h = h * 32'h85eb_ca6b;
    h = h ^ (h >> 13);
    return h;
  endfunction

  // Map contents: mostly mapped, some unmapped, a few lost
  function automatic map_entry_t map_word(input longint map_idx);
    logic [31:0] h;
    logic [31:0] h2;
    map_entry_t e;
    h = mix(32'(map_idx));
    h2 = mix(h);
    e = '0;
    if ((h % 100) < 75) begin
      e.valid = 1'b1;
      e.ppa   = ppa_t'(h2[PpaWidth-1:0] | 30'h1);
    end else if ((h % 100) < 97) begin
      e = '0;
    end else if (h[21]) begin
      // As the update pipeline writes a LOST commit
      e.lost = 1'b1;
    end else begin
      e.valid = h[20];
      e.lost  = 1'b1;
      e.ppa   = ppa_t'(h2[PpaWidth-1:0]);
    end
    return e;
  endfunction

  function automatic bit map_hit(input longint map_idx);
    return (mix(32'(map_idx) ^ 32'h00c0_ffee) % 10) < 7;
  endfunction

  function automatic int part_map_base(input int p);
    return (p == 0) ? Part0MapBase : Part1MapBase;
  endfunction

  function automatic bit has_range(input int op);
    return (op == OpcRead) || (op == OpcWrite) || (op == OpcTrim);
  endfunction

  // Expected decode status, in the order the specification ranks the checks
  function automatic status_e ref_status(input sq_entry_t d);
    int op;
    longint cap;
    bit fault[5];
    status_e code[5];
    op = int'(d.opcode);
    cap = longint'(cfg.part[d.part].capacity);
    code = '{StInvalidOp, StInvalidField, StPartDisabled, StLbaRange, StSeqError};
    fault[0] = !(op inside {OpcWrite, OpcRead, OpcTrim, OpcFlush});
    fault[1] = (d.reserved_0 != 0) || (d.reserved_1 != 0) || (d.reserved_2 != 0) ||
               (d.reserved_3 != 0) || (d.hint == 2'd3) ||
               (has_range(op) && ((d.units == 0) || (d.units > 65536))) ||
               (((op == OpcRead) || (op == OpcWrite)) &&
                (((d.buf_addr % 4096) != 0) || (d.buf_addr >= 64'h100_0000_0000))) ||
               ((op == OpcFlush) && ((d.part != 0) || (d.lba != 0) || (d.units != 0)));
    fault[2] = has_range(op) && !cfg.part[d.part].enable;
    fault[3] = has_range(op) && ((longint'(d.lba) + longint'(d.units)) > cap);
    fault[4] = (op == OpcWrite) && (cfg.part[d.part].mode == ModeSeqAppend) &&
               (longint'(d.lba) != longint'(wptr_model[d.part]));
    for (int i = 0; i < 4; i++) begin
      if (fault[i] && fault[i + 1]) rank_pairs[i]++;
    end
    for (int i = 0; i < 5; i++) begin
      if (fault[i]) return code[i];
    end
    return StSuccess;
  endfunction

  function automatic status_e final_status(input Cmd c);
    if (c.dec_status != StSuccess) return c.dec_status;
    if ((c.op == OpcRead) && c.media_err) return StMediaError;
    if ((c.op == OpcWrite) && c.no_space) return StNoSpace;
    return StSuccess;
  endfunction

  function automatic bit overlaps(input Cmd a, input Cmd b);
    return (a.part == b.part) && (a.lba < b.lba + b.units) && (b.lba < a.lba + a.units);
  endfunction

  function automatic bit is_wt(input Cmd c);
    return (c.dec_status == StSuccess) && ((c.op == OpcWrite) || (c.op == OpcTrim));
  endfunction

  // A unit landed; the command finishes with its last unit
  function automatic void unit_event(input Cmd c, input longint when);
    if (c.events_left <= 0) $fatal(1, "cid %0d got more unit events than units", c.cid);
    c.events_left--;
    if (c.events_left == 0) c.finish_cycle = when;
  endfunction

  // Host buffer address back to command and unit
  function automatic bit buf_unit(input logic [AddrWidth-1:0] addr, output int cid, output int unit);
    longint off;
    off = longint'(addr) - longint'(BufBase);
    if ((off < 0) || ((off % 4096) != 0)) return 1'b0;
    cid  = int'(off / BufStride);
    unit = int'((off % BufStride) / 4096);
    return cmds.exists(cid);
  endfunction

  function automatic int rand_units();
    int r;
    r = $urandom_range(0, 99);
    if (r < 60) return $urandom_range(1, 4);
    if (r < 92) return $urandom_range(5, 16);
    return $urandom_range(17, 48);
  endfunction

  // Reference outcome of a descriptor
  function automatic void setup_cmd(input Cmd c, input sq_entry_t d);
    c.d = d;
    c.op = int'(d.opcode);
    c.part = int'(d.part);
    c.lba = longint'(d.lba);
    c.units = int'(d.units);
    c.tag = -1;
    c.finish_cycle = -1;
    c.dec_status = ref_status(d);
    status_seen[c.dec_status]++;
    if (c.dec_status == StSuccess) begin
      c.lookups = c.units;
      if ((c.op == OpcRead) && (cfg.part[c.part].mode == ModeSeqAppend)) begin
        longint below;
        below = longint'(wptr_model[c.part]) - c.lba;
        c.lookups = (below <= 0) ? 0 : ((below < c.units) ? int'(below) : c.units);
      end
      if ((c.op == OpcWrite) && (cfg.part[c.part].mode == ModeSeqAppend)) begin
        wptr_model[c.part] = wptr_model[c.part] + (LbaWidth + 1)'(c.units);
      end
      if (c.op == OpcRead) begin
        c.kind = new[c.units];
        c.unit_seen = new[c.units];
        c.zero_done = new[c.units];
        c.events_left = 0;
        for (int i = 0; i < c.units; i++) begin
          map_entry_t e;
          e = map_word(part_map_base(c.part) + c.lba + i);
          if (i >= c.lookups) begin
            c.kind[i] = UnitZero;
          end else if (e.lost) begin
            c.kind[i] = UnitLost;
          end else if (e.valid) begin
            c.kind[i] = UnitMapped;
          end else begin
            c.kind[i] = UnitZero;
          end
          if (c.kind[i] == UnitLost) begin
            c.media_err = 1'b1;
            c.order_exempt = 1'b1;
          end else begin
            c.events_left++;
          end
        end
      end else if (c.op == OpcWrite) begin
        c.unit_seen = new[c.units];
        c.events_left = c.units;
      end else if (c.op == OpcTrim) begin
        c.events_left = 1;
      end else begin
        flush_order.push_back(c.cid);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Host: build descriptors
  // ---------------------------------------------------------------------------

  function automatic Cmd make_cmd();
    Cmd c;
    sq_entry_t d;
    int r;
    int p;
    int wp;
    int faults;
    c = new();
    c.cid = next_cid;
    next_cid++;
    d = '0;
    d.cid = 16'(c.cid);
    d.buf_addr = 64'(BufBase) + 64'(longint'(c.cid) * BufStride);
    d.hint = 2'($urandom_range(0, 2));
    p = ($urandom_range(0, 2) == 0) ? 1 : 0;
    wp = int'(wptr_model[1]);
    r = $urandom_range(0, 99);
    if (r >= 100 - p_error) r = 99;
    else r = r * 84 / (100 - p_error);
    if (r < 32) begin
      d.opcode = OpcWrite;
      d.part = p[0];
      d.units = 32'(rand_units());
      d.lba = (p == 0) ? 32'($urandom_range(0, HotRange)) : 32'(wp);
    end else if (r < 66) begin
      d.opcode = OpcRead;
      d.part = p[0];
      d.units = 32'(rand_units());
      d.lba = (p == 0) ? 32'($urandom_range(0, HotRange)) :
              32'($urandom_range((wp > 12) ? wp - 12 : 0, wp + 4));
    end else if (r < 76) begin
      d.opcode = OpcTrim;
      d.part = p[0];
      d.buf_addr = 64'($urandom);
      if ($urandom_range(0, 30) == 0) begin
        d.part = 1'b0;
        d.lba = 0;
        d.units = 32'd65536;
      end else begin
        d.units = 32'(rand_units());
        d.lba = (p == 0) ? 32'($urandom_range(0, HotRange)) : 32'($urandom_range(0, wp + 4));
      end
    end else if (r < 84) begin
      d.opcode = OpcFlush;
      d.buf_addr = 64'($urandom);
    end else begin
      // Start from a good command and break one or two things
      d.opcode = 8'($urandom_range(1, 4));
      d.part = p[0];
      d.units = 32'(rand_units());
      d.lba = (p == 0) ? 32'($urandom_range(0, HotRange)) : 32'(wp);
      if (d.opcode == OpcFlush) begin
        d.part = 1'b0;
        d.lba = 0;
        d.units = 0;
      end
      faults = $urandom_range(1, 3);
      for (int k = 0; k < faults; k++) begin
        case ($urandom_range(0, 13))
          0: d.opcode = ($urandom_range(0, 1) == 0) ? 8'h00 : 8'($urandom_range(5, 255));
          1: d.reserved_0 = 3'($urandom_range(1, 7));
          2: d.reserved_1 = 2'($urandom_range(1, 3));
          3: d.reserved_2 = $urandom | 32'h1;
          4: d.reserved_3 = 64'(1) << $urandom_range(0, 63);
          5: d.hint = 2'd3;
          6: d.units = ($urandom_range(0, 1) == 0) ? 32'd0 : 32'd65537 + 32'($urandom_range(0, 9));
          7: d.buf_addr = d.buf_addr + 64'(1 << $urandom_range(0, 11));
          8: d.buf_addr = d.buf_addr | (64'(1) << $urandom_range(40, 63));
          9: begin
            d.opcode = OpcFlush;
            d.part = 1'($urandom_range(0, 1));
            d.lba = 32'($urandom_range(0, 3));
            d.units = 32'($urandom_range(0, 2));
          end
          10, 12, 13: begin
            d.lba = cfg.part[d.part].capacity - 32'($urandom_range(0, 2));
            d.units = 32'($urandom_range(1, 8));
            if ($urandom_range(0, 3) == 0) begin
              d.lba = 32'hffff_fff0;
            end
          end
          default: begin
            d.opcode = OpcWrite;
            d.part = 1'b1;
            d.lba = 32'(wp + $urandom_range(1, 5));
          end
        endcase
      end
    end
    if ((d.opcode == OpcFlush) && (r < 84)) begin
      d.part = 1'b0;
      d.lba = 0;
      d.units = 0;
    end
    setup_cmd(c, d);
    return c;
  endfunction

  // Write a descriptor into the ring
  task automatic submit_one();
    submit_cmd(make_cmd());
  endtask

  // A chosen descriptor, for the directed cases
  function automatic Cmd directed_cmd(input logic [7:0] op, input int part, input logic [31:0] lba,
                                      input logic [31:0] units);
    Cmd c;
    sq_entry_t d;
    c = new();
    c.cid = next_cid;
    next_cid++;
    d = '0;
    d.opcode = op;
    d.cid = 16'(c.cid);
    d.part = part[0];
    d.lba = lba;
    d.units = units;
    if ((op == OpcRead) || (op == OpcWrite)) begin
      d.buf_addr = 64'(BufBase) + 64'(longint'(c.cid) * BufStride);
    end
    setup_cmd(c, d);
    return c;
  endfunction

  task automatic submit_cmd(input Cmd c);
    logic [AddrWidth-1:0] addr;
    logic [255:0] image;
    if (sq_slot_state[sq_tail_h] != 0) slots_reused_early++;
    c.sq_idx = sq_tail_h;
    c.sq_abs = sq_tail_abs;
    sq_tail_abs++;
    cmds[c.cid] = c;
    sq_order.push_back(c.cid);
    sq_slot_cid[sq_tail_h] = c.cid;
    sq_slot_state[sq_tail_h] = 1;
    image = c.d;
    addr = SqBase + AddrWidth'(32 * sq_tail_h);
    memory[addr[39:4]] = image[127:0];
    memory[addr[39:4] + 1] = image[255:128];
    sq_tail_h = (sq_tail_h + 1) % RingEntries;
    live++;
    doorbell_pending++;
  endtask

  // ---------------------------------------------------------------------------
  // Checks when a completion entry is written
  // ---------------------------------------------------------------------------

  task automatic check_completion_write(input int slot, input logic [127:0] data);
    cq_entry_t e;
    Cmd c;
    longint head_abs;
    longint now_abs;
    e = cq_entry_t'(data);
    if (slot != cq_wr_expect) $fatal(1, "CQ write to slot %0d, expected %0d", slot, cq_wr_expect);
    if (cq_slot_pending[slot]) $fatal(1, "CQ slot %0d overwritten before the host consumed it", slot);
    if (e.phase != cq_wr_phase) $fatal(1, "CQ slot %0d phase %0d, expected %0d", slot, e.phase, cq_wr_phase);
    if ((e.reserved_0 != 0) || (e.reserved_1 != 0) || (e.reserved_2 != 0) || (e.reserved_3 != 0))
      $fatal(1, "CQ reserved bits set");
    if (!cmds.exists(int'(e.cid))) $fatal(1, "completion for unknown cid %0d", e.cid);
    c = cmds[int'(e.cid)];
    if (!c.fetched) $fatal(1, "cid %0d completed before fetch", c.cid);
    if (c.written) $fatal(1, "cid %0d completed twice", c.cid);
    final_seen[e.status[2:0]]++;
    if (e.status != final_status(c))
      $fatal(1, "cid %0d op %0d status %0d, expected %0d", c.cid, c.op, e.status, final_status(c));
    head_abs = sq_tail_abs - ((sq_tail_abs - longint'(e.sq_head)) % RingEntries);
    if (head_abs <= c.sq_abs)
      $fatal(1, "cid %0d at SQ %0d reports sq_head %0d (tail %0d)", c.cid, c.sq_idx, e.sq_head, sq_tail_h);

    // Check entry heads never move back, and count those behind SQ_HEAD
    now_abs = sq_tail_abs - ((sq_tail_abs - longint'(sq_head)) % RingEntries);
    head_abs = now_abs - ((now_abs - longint'(e.sq_head)) % RingEntries);
    if (head_abs < entry_head_abs)
      $fatal(1, "cid %0d reports sq_head %0d, behind the %0d of an earlier entry", c.cid, e.sq_head,
             entry_head_abs % RingEntries);
    if (head_abs < now_abs) entry_heads_behind++;
    entry_head_abs = head_abs;

    // Every unit accounted for
    if (c.dec_status == StSuccess) begin
      if (c.events_left != 0) $fatal(1, "cid %0d completed with %0d unit events missing", c.cid, c.events_left);
      if (c.op == OpcRead) begin
        for (int i = 0; i < c.units; i++) begin
          logic [35:0] base;
          base = 36'((BufBase + AddrWidth'(longint'(c.cid) * BufStride + 4096 * i)) >> 4);
          if ((c.kind[i] == UnitMapped) && !c.unit_seen[i]) $fatal(1, "cid %0d unit %0d never read", c.cid, i);
          if (c.kind[i] == UnitZero) begin
            if (!c.zero_done[i]) $fatal(1, "cid %0d unit %0d not zero filled", c.cid, i);
            for (int b = 0; b < 256; b++) begin
              if (!memory.exists(base + 36'(b)) || (memory[base + 36'(b)] != '0))
                $fatal(1, "cid %0d unit %0d beat %0d not zero", c.cid, i, b);
              memory.delete(base + 36'(b));
            end
          end else begin
            for (int b = 0; b < 256; b += 51) begin
              if (memory.exists(base + 36'(b))) $fatal(1, "cid %0d unit %0d written by zero fill", c.cid, i);
            end
          end
        end
      end
      if (c.op == OpcWrite) begin
        if (c.next_unit != c.units) $fatal(1, "cid %0d sent %0d of %0d units", c.cid, c.next_unit, c.units);
      end
      if ((c.op == OpcTrim) && !c.trim_sent) $fatal(1, "cid %0d TRIM never sent", c.cid);
      if (c.op == OpcFlush) begin
        if (!c.flush_pulsed) $fatal(1, "FLUSH cid %0d completed without a flush request", c.cid);
        if (!seq_reached(jrnl_durable, JrnlSeqWidth'(c.flush_head)))
          $fatal(1, "FLUSH cid %0d completed before the durable pointer reached %0h", c.cid, c.flush_head);
      end
    end

    // Overlapping WRITE and TRIM complete in submission order, FLUSH after every earlier one
    if (is_wt(c) || ((c.op == OpcFlush) && (c.dec_status == StSuccess))) begin
      foreach (sq_order[k]) begin
        Cmd a;
        if (sq_order[k] == c.cid) break;
        if (!cmds.exists(sq_order[k])) continue;
        a = cmds[sq_order[k]];
        if (is_wt(a) && !a.written && ((c.op == OpcFlush) || overlaps(a, c)))
          $fatal(1, "cid %0d completed ahead of earlier cid %0d", c.cid, a.cid);
      end
    end

    // A READ may pass an overlapping WRITE
    if ((c.op == OpcRead) && (c.dec_status == StSuccess)) begin
      foreach (sq_order[k]) begin
        Cmd a;
        if (sq_order[k] == c.cid) break;
        if (!cmds.exists(sq_order[k])) continue;
        a = cmds[sq_order[k]];
        if (is_wt(a) && (a.op == OpcWrite) && overlaps(a, c) && !a.written) begin
          reads_past_writes++;
          break;
        end
      end
    end

    // Finish order: nothing that finished well before this one may still wait
    if ((c.finish_cycle >= 0) && !c.order_exempt) begin
      foreach (cmds[k]) begin
        Cmd o;
        o = cmds[k];
        if ((o != c) && !o.written && o.fetched && (o.finish_cycle >= 0) && !o.order_exempt &&
            (o.finish_cycle + OrderSlack < c.finish_cycle))
          $fatal(1, "cid %0d (finished %0d) written before cid %0d (finished %0d)", c.cid,
                 c.finish_cycle, o.cid, o.finish_cycle);
      end
      order_checks++;
    end

    c.written = 1'b1;
    cq_slot_pending[slot] = 1'b1;
    cq_wr_expect = (cq_wr_expect + 1) % RingEntries;
    if (cq_wr_expect == 0) begin
      cq_wr_phase = !cq_wr_phase;
      wraps_seen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAM model: random latency and backpressure, 4 KiB rule, per-ID order
  // ---------------------------------------------------------------------------

  task automatic dram_step();
    axi_rsp_t rsp;
    rsp = '0;

    // Bursts open from the address handshake to the last R beat or the B beat
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) reads_open--;
    if (axi_rsp.b_valid && axi_req.b_ready) writes_open--;
    if (axi_req.ar_valid && axi_rsp.ar_ready) reads_open++;
    if (axi_req.aw_valid && axi_rsp.aw_ready) writes_open++;
    if (reads_open > MaxOpen) $fatal(1, "%0d read bursts outstanding", reads_open);
    if (writes_open > MaxOpen) $fatal(1, "%0d write bursts outstanding", writes_open);
    if (reads_open > max_reads_open) max_reads_open = reads_open;
    if (writes_open > max_writes_open) max_writes_open = writes_open;

    // Read address
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      axi_pending_t pend;
      axi_ax_t ar;
      longint first;
      ar = axi_req.ar;
      if ((ar.addr[11:0] + (int'(ar.len) + 1) * 16) > 4096) $fatal(1, "AR crosses 4 KiB: %0h len %0d", ar.addr, ar.len);
      if ((ar.size != 3'd4) || (ar.burst != AxiBurstIncr)) $fatal(1, "AR size or burst");
      if (ar.id != 0) $fatal(1, "AR id %0d", ar.id);
      if (((ar.addr - SqBase) % 32) != 0 || (ar.len[0] != 1'b1)) $fatal(1, "AR not whole descriptors");
      first = longint'(ar.addr - SqBase) / 32;
      pend.stale = (stale_ars > 0);
      if (pend.stale) stale_ars--;
      for (int k = 0; k < (pend.stale ? 0 : (int'(ar.len) + 1) / 2); k++) begin
        int slot;
        slot = int'(first) + k;
        if ((slot >= RingEntries) || (sq_slot_state[slot] != 1))
          $fatal(1, "fetch of SQ slot %0d that holds no new descriptor", slot);
        sq_slot_state[slot] = 2;
      end
      pend.ax = ar;
      pend.ready_at = cycle + longint'($urandom_range(dram_lat_min, dram_lat_max));
      ar_queue.push_back(pend);
    end

    // Read data, in order
    if ((ar_queue.size() != 0) && (ar_queue[0].ready_at <= cycle) && ($urandom_range(0, 99) < 85)) begin
      logic [AddrWidth-1:0] addr;
      addr = ar_queue[0].ax.addr + AddrWidth'(16 * ar_beat);
      rsp.r_valid = 1'b1;
      rsp.r.id = ar_queue[0].ax.id;
      rsp.r.data = memory.exists(addr[39:4]) ? memory[addr[39:4]] : '0;
      rsp.r.resp = AxiRespOkay;
      rsp.r.last = (ar_beat == int'(ar_queue[0].ax.len));
      if (ar_queue[0].stale) begin
        if (cfg.enable) stale_beats_enabled++;
      end else if (((addr - SqBase) % 32) == 16) begin
        int slot;
        Cmd c;
        slot = int'((addr - SqBase) / 32);
        c = cmds[sq_slot_cid[slot]];
        c.fetched = 1'b1;
        c.fetch_cycle = cycle + 1;
        fetched_q.push_back(c.cid);
        sq_slot_state[slot] = 0;
        if (c.dec_status != StSuccess) c.finish_cycle = cycle + 3;
      end
      if (rsp.r.last) begin
        void'(ar_queue.pop_front());
        ar_beat = 0;
      end else begin
        ar_beat++;
      end
    end

    // Write address
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      axi_ax_t aw;
      aw = axi_req.aw;
      if ((aw.addr[11:0] + (int'(aw.len) + 1) * 16) > 4096) $fatal(1, "AW crosses 4 KiB");
      if ((aw.size != 3'd4) || (aw.burst != AxiBurstIncr)) $fatal(1, "AW size or burst");
      if (aw.id == 1) begin
        if ((aw.len != 0) || (aw.addr < CqBase) || (aw.addr >= CqBase + 16 * RingEntries) || (aw.addr[3:0] != 0))
          $fatal(1, "completion write outside the ring: %0h", aw.addr);
      end else if (aw.id == 2) begin
        int cid;
        int unit;
        if (aw.len != 8'd255) $fatal(1, "zero fill length %0d", aw.len);
        if (!buf_unit(aw.addr, cid, unit)) $fatal(1, "zero fill to unknown address %0h", aw.addr);
        if ((cmds[cid].op != OpcRead) || (cmds[cid].kind[unit] != UnitZero) || cmds[cid].zero_done[unit])
          $fatal(1, "zero fill of cid %0d unit %0d not expected", cid, unit);
      end else begin
        $fatal(1, "AW id %0d", aw.id);
      end
      aw_queue.push_back(aw);
    end

    // Write data follows the write addresses in order
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      axi_ax_t aw;
      logic [AddrWidth-1:0] addr;
      if (aw_queue.size() == 0) $fatal(1, "W beat without a write address");
      aw = aw_queue[0];
      addr = aw.addr + AddrWidth'(16 * w_beat);
      if (axi_req.w.strb != '1) $fatal(1, "partial strobe");
      if (axi_req.w.last != (w_beat == int'(aw.len))) $fatal(1, "W last flag wrong at beat %0d", w_beat);
      if ((aw.id == 2) && (axi_req.w.data != '0)) $fatal(1, "zero fill beat not zero");
      memory[addr[39:4]] = axi_req.w.data;
      if (aw.id == 1) begin
        check_completion_write(int'((aw.addr - CqBase) / 16), axi_req.w.data);
      end
      if (axi_req.w.last) begin
        b_pending_t bp;
        bp.b.id = aw.id;
        bp.b.resp = AxiRespOkay;
        bp.ready_at = cycle + longint'($urandom_range(2, 30));
        bp.cid = -1;
        bp.tag = -1;
        if (aw.id == 1) begin
          cq_entry_t e;
          e = cq_entry_t'(axi_req.w.data);
          bp.cid = int'(e.cid);
          bp.tag = cmds[int'(e.cid)].tag;
        end else begin
          int cid;
          int unit;
          void'(buf_unit(aw.addr, cid, unit));
          bp.cid = cid;
          bp.tag = unit;
        end
        b_queue[aw.id].push_back(bp);
        void'(aw_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end

    // Write responses: in order per ID, any order across IDs
    begin
      int ids[$];
      for (int i = 1; i <= 2; i++) begin
        if ((b_queue[i].size() != 0) && (b_queue[i][0].ready_at <= cycle)) ids.push_back(i);
      end
      if ((ids.size() != 0) && ($urandom_range(0, 99) < 80)) begin
        int id;
        b_pending_t bp;
        id = ids[$urandom_range(0, ids.size() - 1)];
        bp = b_queue[id].pop_front();
        rsp.b_valid = 1'b1;
        rsp.b = bp.b;
        if (id == 1) begin
          tag_busy[bp.tag] = 1'b0;
          if (cmds.exists(bp.cid)) cmds[bp.cid].acked = 1'b1;
          cq_events_due.push_back(cycle + 2);
        end else begin
          Cmd c;
          c = cmds[bp.cid];
          c.zero_done[bp.tag] = 1'b1;
          unit_event(c, cycle);
          zero_units++;
        end
      end
    end

    rsp.ar_ready = ($urandom_range(0, 99) < p_ar_ready);
    rsp.aw_ready = ($urandom_range(0, 99) < p_aw_ready);
    rsp.w_ready = ($urandom_range(0, 99) < p_w_ready);
    axi_rsp <= rsp;
  endtask

  // Learn the tag of every fetched descriptor and check it was free
  task automatic tag_monitor();
    if (dut.ram_we) begin
      Cmd c;
      int t;
      t = int'(dut.ram_waddr);
      if (fetched_q.size() == 0) $fatal(1, "descriptor RAM write without a fetched descriptor");
      c = cmds[fetched_q.pop_front()];
      if (c.fetch_cycle != cycle) $fatal(1, "descriptor of cid %0d stored at %0d, fetched %0d", c.cid, cycle, c.fetch_cycle);
      if (tag_busy[t]) $fatal(1, "tag %0d reused before the completion of cid %0d was written", t, tag_cid[t]);
      tag_busy[t] = 1'b1;
      tag_cid[t] = c.cid;
      tag_wt[t] = is_wt(c) ? c : null;
      c.tag = t;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Map cache stub: hits in 3 cycles, misses up to 100
  // ---------------------------------------------------------------------------

  task automatic mapc_step();
    if (lookup_valid && lookup_ready) begin
      longint map_idx;
      longint due;
      mapc_rsp_t r;
      if (lookup_req.op != MapcRead) $fatal(1, "lookup op %0d", lookup_req.op);
      if ((lookup_req.addr < MapBase) || (lookup_req.addr[1:0] != 0)) $fatal(1, "lookup address %0h", lookup_req.addr);
      if (mapc_id_busy[lookup_req.id]) $fatal(1, "lookup id %0d reused while outstanding", lookup_req.id);
      mapc_id_busy[lookup_req.id] = 1'b1;
      map_idx = longint'(lookup_req.addr - MapBase) / 4;
      r.id = lookup_req.id;
      r.rdata = map_word(map_idx);
      r.ok = 1'b1;
      due = cycle + (map_hit(map_idx) ? 3 : longint'($urandom_range(4, miss_lat_max)));
      while (mapc_sched.exists(due)) due++;
      mapc_sched[due] = r;
    end
    if (mapc_sched.exists(cycle + 1)) begin
      lookup_rsp_valid <= 1'b1;
      lookup_rsp <= mapc_sched[cycle + 1];
      mapc_id_busy[mapc_sched[cycle + 1].id] = 1'b0;
      mapc_sched.delete(cycle + 1);
    end else begin
      lookup_rsp_valid <= 1'b0;
      lookup_rsp <= '0;
    end
    lookup_ready <= ($urandom_range(0, 99) < p_lookup_ready);
  endtask

  // ---------------------------------------------------------------------------
  // Die stub: host reads, done after a random delay, some uncorrectable
  // ---------------------------------------------------------------------------

  task automatic die_step();
    if (rd_req_valid && rd_req_ready) begin
      int cid;
      int unit;
      Cmd c;
      rd_event_t ev;
      longint due;
      map_entry_t e;
      if (!buf_unit(rd_req.addr, cid, unit)) $fatal(1, "read to unknown address %0h", rd_req.addr);
      c = cmds[cid];
      if ((c.op != OpcRead) || (c.dec_status != StSuccess) || (unit >= c.units)) $fatal(1, "read for cid %0d unit %0d", cid, unit);
      if (c.kind[unit] != UnitMapped) $fatal(1, "cid %0d unit %0d read but not mapped", cid, unit);
      if (c.unit_seen[unit]) $fatal(1, "cid %0d unit %0d read twice", cid, unit);
      e = map_word(part_map_base(c.part) + c.lba + unit);
      if ((rd_req.ppa != e.ppa) || (rd_req.src != RdSrcHost) || rd_req.oob_only || (int'(rd_req.tag) != c.tag))
        $fatal(1, "cid %0d unit %0d read fields wrong", cid, unit);
      c.unit_seen[unit] = 1'b1;
      mapped_units++;
      ev.d = '0;
      ev.d.src = RdSrcHost;
      ev.d.tag = rd_req.tag;
      ev.d.ppa = rd_req.ppa;
      ev.d.err = ($urandom_range(0, 99) < p_media_err);
      ev.cid = cid;
      due = cycle + longint'($urandom_range(1, 150));
      while (rd_sched.exists(due)) due++;
      rd_sched[due] = ev;
    end
    if (rd_sched.exists(cycle + 1)) begin
      rd_event_t ev;
      ev = rd_sched[cycle + 1];
      rd_sched.delete(cycle + 1);
      rd_done_valid <= 1'b1;
      rd_done <= ev.d;
      if (cmds.exists(ev.cid)) begin
        unit_event(cmds[ev.cid], cycle + 1);
        if (ev.d.err) cmds[ev.cid].media_err = 1'b1;
      end
    end else if ($urandom_range(0, 99) < 2) begin
      rd_done_valid <= 1'b1;
      rd_done <= '0;
      rd_done.src <= RdSrcGc;
      rd_done.tag <= OpTagWidth'($urandom);
      rd_done.err <= 1'b1;
      noise_events++;
    end else begin
      rd_done_valid <= 1'b0;
      rd_done <= '0;
    end
    rd_req_ready <= ($urandom_range(0, 99) < p_rd_ready);
  endtask

  // Earlier WRITE or TRIM still in flight over the same range
  task automatic check_no_overlap(input Cmd b);
    bit held;
    held = 1'b0;
    foreach (sq_order[k]) begin
      Cmd a;
      if (sq_order[k] == b.cid) break;
      if (!cmds.exists(sq_order[k])) continue;
      a = cmds[sq_order[k]];
      if (is_wt(a) && overlaps(a, b) && !a.acked)
        $fatal(1, "cid %0d sent before overlapping cid %0d completed", b.cid, a.cid);
      if (is_wt(a) && overlaps(a, b) && (a.finish_cycle > b.fetch_cycle)) held = 1'b1;
    end
    if (held) overlap_holds++;
  endtask

  // Let the map updates of a held WRITE's units arrive
  function automatic void release_units(input Cmd c);
    for (int i = 0; i < c.held_units; i++) begin
      upd_event_t ev;
      longint due;
      ev.d = '0;
      ev.d.op = UpdHost;
      ev.d.src = UpdSrcWidth'(UpdSrcAlloc);
      ev.d.tag = OpTagWidth'(c.tag);
      ev.d.ok = 1'b1;
      ev.cid = c.cid;
      due = cycle + longint'($urandom_range(2, 12));
      while (upd_sched.exists(due)) due++;
      upd_sched[due] = ev;
    end
    c.hold_units = 1'b0;
    c.held_units = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // READ tags that GC waits for
  // ---------------------------------------------------------------------------

  int rd_busy_checks = 0;
  int rd_busy_cycles = 0;

  task automatic rd_busy_step();
    // Set while a die read of the tag is outstanding or being issued
    foreach (rd_sched[due]) begin
      if (cmds.exists(rd_sched[due].cid) && !rd_busy[cmds[rd_sched[due].cid].tag]) begin
        $fatal(1, "rd_busy clear for tag %0d with a die read outstanding", cmds[rd_sched[due].cid].tag);
      end
      rd_busy_checks++;
    end
    if (rd_req_valid && rd_req_ready && !rd_busy[rd_req.tag[TagWidth-1:0]]) begin
      $fatal(1, "rd_busy clear for tag %0d issuing a die read", rd_req.tag);
    end

    // Clear for every other tag within three cycles of the last unit
    for (int t = 0; t < NumTags; t++) begin
      if (rd_busy[t]) begin
        Cmd c;
        if (!tag_busy[t] || !cmds.exists(tag_cid[t])) $fatal(1, "rd_busy set for idle tag %0d", t);
        c = cmds[tag_cid[t]];
        if ((c.op != OpcRead) || (c.dec_status != StSuccess)) $fatal(1, "rd_busy set for tag %0d of cid %0d, not a READ", t, c.cid);
        // A lost unit is no event here, so a READ with one finishes at a time the
        // testbench does not see, and its flag is checked at the completion write
        if ((c.events_left == 0) && (c.finish_cycle >= 0) && !c.order_exempt && (cycle > c.finish_cycle + 3)) begin
          $fatal(1, "rd_busy still set for tag %0d, %0d cycles after cid %0d finished", t, cycle - c.finish_cycle, c.cid);
        end
        if (c.written) $fatal(1, "rd_busy still set for tag %0d after the completion of cid %0d", t, c.cid);
      end
    end
    if (rd_busy != '0) rd_busy_cycles++;
  endtask

  // ---------------------------------------------------------------------------
  // Allocator and update stubs
  // ---------------------------------------------------------------------------

  task automatic alloc_step();
    if (wr_unit_valid && wr_unit_ready) begin
      int cid;
      int unit;
      Cmd c;
      temp_e temp;
      longint due;
      if (!buf_unit(wr_unit.addr, cid, unit)) $fatal(1, "write unit from unknown address %0h", wr_unit.addr);
      c = cmds[cid];
      if ((c.op != OpcWrite) || (c.dec_status != StSuccess)) $fatal(1, "write unit for cid %0d", cid);
      if (unit != c.next_unit) $fatal(1, "cid %0d unit %0d out of order (expected %0d)", cid, unit, c.next_unit);
      if (unit == 0) begin
        check_no_overlap(c);
        c.first_unit_cycle = cycle;
      end
      temp = ((cfg.part[c.part].mode == ModeSeqAppend) || (c.d.hint == HintCold)) ? TempCold : TempHot;
      if ((int'(wr_unit.tag) != c.tag) || (wr_unit.part != c.d.part) || (wr_unit.temp != temp) ||
          (longint'(wr_unit.map_idx) != part_map_base(c.part) + c.lba + unit))
        $fatal(1, "cid %0d unit %0d write fields wrong", cid, unit);
      c.next_unit++;
      if (c.hold_units) begin
        c.held_units++;
      end else if ($urandom_range(0, 99) < p_no_space) begin
        alloc_event_t ev;
        ev.d.tag = wr_unit.tag;
        ev.d.status = StNoSpace;
        ev.cid = cid;
        due = cycle + longint'($urandom_range(1, 40));
        while (alloc_sched.exists(due)) due++;
        alloc_sched[due] = ev;
      end else begin
        upd_event_t ev;
        ev.d = '0;
        ev.d.op = UpdHost;
        ev.d.src = UpdSrcWidth'(UpdSrcAlloc);
        ev.d.tag = OpTagWidth'(wr_unit.tag);
        ev.d.ok = 1'b1;
        ev.cid = cid;
        due = cycle + longint'($urandom_range(10, upd_delay_max));
        while (upd_sched.exists(due)) due++;
        upd_sched[due] = ev;
      end
    end

    if (trim_req_valid && trim_req_ready) begin
      Cmd c;
      upd_event_t ev;
      longint due;
      c = null;
      foreach (sq_order[k]) begin
        if (cmds.exists(sq_order[k])) begin
          Cmd t;
          t = cmds[sq_order[k]];
          if ((c == null) && (t.op == OpcTrim) && (t.dec_status == StSuccess) && !t.trim_sent &&
              (int'(trim_req.tag) == t.tag)) c = t;
        end
      end
      if (c == null) $fatal(1, "TRIM request with tag %0d matches no command", trim_req.tag);
      if ((trim_req.op != UpdTrim) || (longint'(trim_req.map_idx) != part_map_base(c.part) + c.lba) ||
          (int'(trim_req.count) != c.units))
        $fatal(1, "TRIM fields wrong for cid %0d", c.cid);
      check_no_overlap(c);
      c.trim_sent = 1'b1;
      ev.d = '0;
      ev.d.op = UpdTrim;
      ev.d.src = UpdSrcWidth'(UpdSrcCmd);
      ev.d.tag = trim_req.tag;
      ev.d.ok = 1'b1;
      ev.cid = c.cid;
      due = cycle + longint'($urandom_range(5, 200));
      while (upd_sched.exists(due)) due++;
      upd_sched[due] = ev;
    end

    if (alloc_sched.exists(cycle + 1)) begin
      alloc_event_t ev;
      ev = alloc_sched[cycle + 1];
      alloc_sched.delete(cycle + 1);
      alloc_done_valid <= 1'b1;
      alloc_done <= ev.d;
      cmds[ev.cid].no_space = 1'b1;
      unit_event(cmds[ev.cid], cycle + 1);
    end else begin
      alloc_done_valid <= 1'b0;
      alloc_done <= '0;
    end

    if (upd_sched.exists(cycle + 1)) begin
      upd_event_t ev;
      ev = upd_sched[cycle + 1];
      upd_sched.delete(cycle + 1);
      upd_done_valid <= 1'b1;
      upd_done <= ev.d;
      unit_event(cmds[ev.cid], cycle + 1);
      jrnl_head <= jrnl_head + 1'b1;
    end else if ($urandom_range(0, 99) < 2) begin
      upd_done_valid <= 1'b1;
      // Foreign completions, including HOST and TRIM ops of a source that does not own them
      upd_done <= '0;
      unique case ($urandom_range(0, 3))
        0: upd_done.op <= UpdReloc;
        1: upd_done.op <= UpdReplay;
        2: begin
          upd_done.op  <= UpdHost;
          upd_done.src <= UpdSrcWidth'($urandom_range(UpdSrcCmd, UpdSrcGc));
        end
        default: begin
          upd_done.op  <= UpdTrim;
          upd_done.src <= ($urandom_range(0, 1) == 0) ? UpdSrcWidth'(UpdSrcAlloc) :
                                                        UpdSrcWidth'($urandom_range(UpdSrcJrnl, UpdSrcGc));
        end
      endcase
      upd_done.tag <= OpTagWidth'($urandom);
      noise_events++;
    end else begin
      upd_done_valid <= 1'b0;
      upd_done <= '0;
      if ($urandom_range(0, 39) == 0) jrnl_head <= jrnl_head + 1'b1;
    end

    wr_unit_ready <= ($urandom_range(0, 99) < p_wr_ready);
    trim_req_ready <= ($urandom_range(0, 99) < p_trim_ready);
  endtask

  // ---------------------------------------------------------------------------
  // Journal pointers and the FLUSH barrier
  // ---------------------------------------------------------------------------

  task automatic journal_step();
    if (flush_req) begin
      Cmd f;
      if (flush_order.size() == 0) $fatal(1, "flush request without a FLUSH");
      f = cmds[flush_order.pop_front()];
      foreach (sq_order[k]) begin
        Cmd a;
        if (sq_order[k] == f.cid) break;
        if (!cmds.exists(sq_order[k])) continue;
        a = cmds[sq_order[k]];
        if (is_wt(a) && !a.acked)
          $fatal(1, "FLUSH cid %0d requested before cid %0d completed", f.cid, a.cid);
      end
      f.flush_pulsed = 1'b1;
      f.flush_head = longint'(jrnl_head);
    end
    foreach (cmds[k]) begin
      if (cmds[k].flush_pulsed && (cmds[k].finish_cycle < 0) &&
          seq_reached(jrnl_durable, JrnlSeqWidth'(cmds[k].flush_head))) cmds[k].finish_cycle = cycle;
    end
    if ((jrnl_durable != jrnl_head) && ($urandom_range(0, 99) < p_durable)) begin
      logic [JrnlSeqWidth-1:0] gap;
      gap = jrnl_head - jrnl_durable;
      jrnl_durable <= jrnl_durable + ((gap > 3) ? JrnlSeqWidth'($urandom_range(1, 3)) : gap);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host: submissions, doorbells, completion polling
  // ---------------------------------------------------------------------------

  task automatic host_step();
    doorbell_t db;
    db = '0;

    // Submit while the ring has room
    if ((gen_left > 0) && ($urandom_range(0, 99) < p_submit) &&
        (((sq_tail_h + 1) % RingEntries) != int'(sq_head)) && (reuse_on_head || (sq_slot_state[sq_tail_h] == 0))) begin
      submit_one();
      gen_left--;
    end
    if ((doorbell_pending > 0) && (doorbell_each || $urandom_range(0, 2) == 0 || doorbell_pending >= 4)) begin
      db.sq_tail_set = 1'b1;
      db.sq_tail = RingIdxWidth'(sq_tail_h);
      doorbell_pending = 0;
    end

    // Consume completions
    if (!hold_cq) begin
      logic [AddrWidth-1:0] addr;
      cq_entry_t e;
      addr = CqBase + AddrWidth'(16 * cq_head_h);
      e = cq_entry_t'(memory.exists(addr[39:4]) ? memory[addr[39:4]] : '0);
      if (memory.exists(addr[39:4]) && (e.phase == cq_phase_h)) begin
        Cmd c;
        if (!cq_slot_pending[cq_head_h]) $fatal(1, "host sees a completion in slot %0d never written", cq_head_h);
        c = cmds[int'(e.cid)];
        if (!c.written) $fatal(1, "host consumed cid %0d before its write", c.cid);
        cq_slot_pending[cq_head_h] = 1'b0;
        cq_head_h = (cq_head_h + 1) % RingEntries;
        if (cq_head_h == 0) cq_phase_h = !cq_phase_h;
        if ((cq_head_h % 3 == 0) || ($urandom_range(0, 3) == 0)) begin
          db.cq_head_set = 1'b1;
          db.cq_head = RingIdxWidth'(cq_head_h);
        end
        completions++;
        live--;
        foreach (sq_order[k]) begin
          if (sq_order[k] == c.cid) begin
            sq_order.delete(k);
            break;
          end
        end
        cmds.delete(c.cid);
      end else if ($urandom_range(0, 15) == 0) begin
        db.cq_head_set = 1'b1;
        db.cq_head = RingIdxWidth'(cq_head_h);
      end
    end else begin
      db.cq_head_set = 1'b1;
      db.cq_head = RingIdxWidth'(cq_head_h);
    end
    doorbell <= db;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  logic ar_valid_prev = 1'b0;
  logic enable_prev = 1'b0;
  logic wr_valid_prev = 1'b0;
  logic pwr_fail_prev = 1'b0;
  bit pwr_glitches = 1'b0;
  int pwr_pulses = 0;
  longint lat_fetch_cycle = -1;
  longint lat_decode_cycle = -1;
  longint lat_read_cycle = -1;
  bit lat_armed = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) $fatal(1, "cycle limit reached");
    if (rst_n) begin
      tag_monitor();
      dram_step();
      mapc_step();
      die_step();
      rd_busy_step();
      alloc_step();
      journal_step();
      host_step();
      if (dut.u_fetch.tag_count < min_free_tags) min_free_tags = int'(dut.u_fetch.tag_count);
      if (dut.u_cq.comp_valid_i && !dut.u_cq.cq_room) cq_full_cycles++;
      // Count blocking commands that complete while the head's scan has steps in flight
      if (dut.tag_free && (dut.u_write.s0_valid_q || dut.u_write.s1_valid_q) &&
          (tag_wt[dut.tag_free_tag] != null) && (tag_wt[dut.u_write.head_tag] != null) &&
          overlaps(tag_wt[dut.tag_free_tag], tag_wt[dut.u_write.head_tag]))
        retires_mid_scan++;
      // One completion event per written entry, tail follows
      if (cq_event) begin
        if ((cq_events_due.size() == 0) || (cq_events_due[0] != cycle)) $fatal(1, "cq_event without a written entry");
        void'(cq_events_due.pop_front());
        cq_tail_expect = (cq_tail_expect + 1) % RingEntries;
      end else if ((cq_events_due.size() != 0) && (cq_events_due[0] <= cycle)) begin
        $fatal(1, "no cq_event for a written entry");
      end
      if (!cfg.enable || !enable_prev) cq_tail_expect = 0;
      else if (int'(cq_tail) != cq_tail_expect) $fatal(1, "cq_tail %0d, expected %0d", cq_tail, cq_tail_expect);

      // Check that SQ_HEAD passes a slot only after its descriptor has arrived
      if (!cfg.enable || !enable_prev) begin
        sq_head_seen = 0;
      end else begin
        while (sq_head_seen != int'(sq_head)) begin
          if (sq_slot_state[sq_head_seen] != 0)
            $fatal(1, "SQ_HEAD %0d passed slot %0d before its descriptor arrived", sq_head, sq_head_seen);
          sq_head_seen = (sq_head_seen + 1) % RingEntries;
          head_steps++;
        end
      end

      if ((axi_rsp.r_valid && !axi_req.r_ready) || (axi_rsp.b_valid && !axi_req.b_ready))
        $fatal(1, "response beat not taken");
      if (axi_req.ar_valid && !ar_valid_prev && pwr_fail_prev) $fatal(1, "descriptor fetch started under pwr_fail");
      if (wr_unit_valid && !wr_valid_prev && pwr_fail_prev) $fatal(1, "write unit started under pwr_fail");
      ar_valid_prev <= axi_req.ar_valid;
      enable_prev <= cfg.enable;
      wr_valid_prev <= wr_unit_valid;
      pwr_fail_prev <= pwr_fail;

      // Short power-fail warnings under traffic
      if (pwr_glitches) begin
        if (pwr_fail && ($urandom_range(0, 99) == 0)) begin
          pwr_fail <= 1'b0;
        end else if (!pwr_fail && ($urandom_range(0, 999) == 0)) begin
          pwr_fail <= 1'b1;
          pwr_pulses++;
        end
      end

      // Read latency probes
      if (lat_armed) begin
        if (axi_rsp.r_valid && axi_rsp.r.last && (lat_fetch_cycle < 0)) lat_fetch_cycle = cycle;
        if (dut.read_valid && (lat_decode_cycle < 0)) lat_decode_cycle = cycle;
        if (rd_req_valid && (lat_read_cycle < 0)) lat_read_cycle = cycle;
      end
    end else begin
      sq_head_seen = 0;
    end
  end

  // No port accepts or offers a transfer while reset is asserted
  task automatic check_reset_outputs();
    if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready || axi_req.b_ready ||
        lookup_valid || rd_req_valid || wr_unit_valid || trim_req_valid || flush_req || cq_event)
      $fatal(1, "output high during reset: ar %0b aw %0b w %0b r %0b b %0b lookup %0b rd %0b wr %0b trim %0b flush %0b cq %0b",
             axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, axi_req.r_ready, axi_req.b_ready, lookup_valid,
             rd_req_valid, wr_unit_valid, trim_req_valid, flush_req, cq_event);
  endtask

  always @(clk) begin
    #1;
    if (!rst_n) check_reset_outputs();
  end

  task automatic check_ready_after_reset();
    @(posedge clk);
    #1;
    if (!axi_req.r_ready || !axi_req.b_ready) $fatal(1, "r_ready or b_ready low one edge after reset");
  endtask

  // Clear every model, as a power cut would
  task automatic clear_models();
    cmds.delete();
    sq_order.delete();
    fetched_q.delete();
    flush_order.delete();
    ar_queue.delete();
    aw_queue.delete();
    for (int i = 0; i < 4; i++) b_queue[i].delete();
    mapc_sched.delete();
    rd_sched.delete();
    alloc_sched.delete();
    upd_sched.delete();
    foreach (mapc_id_busy[i]) mapc_id_busy[i] = 1'b0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    foreach (tag_wt[i]) tag_wt[i] = null;
    foreach (sq_slot_state[i]) sq_slot_state[i] = 0;
    foreach (cq_slot_pending[i]) cq_slot_pending[i] = 1'b0;
    for (int i = 0; i < RingEntries; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = CqBase + AddrWidth'(16 * i);
      memory.delete(addr[39:4]);
    end
    axi_rsp = '0;
    lookup_rsp = '0;
    lookup_rsp_valid = 1'b0;
    rd_done = '0;
    rd_done_valid = 1'b0;
    alloc_done = '0;
    alloc_done_valid = 1'b0;
    upd_done = '0;
    upd_done_valid = 1'b0;
    doorbell = '0;
    ar_beat = 0;
    w_beat = 0;
    sq_tail_h = 0;
    sq_tail_abs = 0;
    entry_head_abs = -1;
    cq_head_h = 0;
    cq_phase_h = 1'b1;
    cq_wr_expect = 0;
    cq_events_due.delete();
    cq_tail_expect = 0;
    cq_wr_phase = 1'b1;
    doorbell_pending = 0;
    gen_left = 0;
    live = 0;
    reads_open = 0;
    writes_open = 0;
  endtask

  // Forget the rings as an enable does, keeping the DRAM reads in flight
  task automatic disable_models();
    cmds.delete();
    sq_order.delete();
    fetched_q.delete();
    foreach (sq_slot_state[i]) sq_slot_state[i] = 0;
    foreach (cq_slot_pending[i]) cq_slot_pending[i] = 1'b0;
    for (int i = 0; i < RingEntries; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = CqBase + AddrWidth'(16 * i);
      memory.delete(addr[39:4]);
    end
    sq_tail_h = 0;
    sq_tail_abs = 0;
    entry_head_abs = -1;
    cq_head_h = 0;
    cq_phase_h = 1'b1;
    cq_wr_expect = 0;
    cq_tail_expect = 0;
    cq_wr_phase = 1'b1;
    doorbell_pending = 0;
    gen_left = 0;
    live = 0;
  endtask

  task automatic drain(input string what);
    longint start;
    start = cycle;
    while ((live != 0) || (gen_left != 0)) begin
      @(posedge clk);
      if (cycle - start > 400_000) $fatal(1, "%s: %0d commands never completed", what, live);
    end
    repeat (50) @(posedge clk);
    if (cmds.size() != 0) $fatal(1, "%s: commands left over", what);
  endtask

  task automatic report(input string what);
    $display("[%0d] %s: completions %0d, order checks %0d, zero units %0d, read units %0d, min free tags %0d",
             cycle, what, completions, order_checks, zero_units, mapped_units, min_free_tags);
  endtask

  initial begin
    int i0;
    #1 rst_n = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.sq_base = SqBase;
    cfg.cq_base = CqBase;
    cfg.map_base = MapBase;
    cfg.part[0].enable = 1'b1;
    cfg.part[0].mode = ModeRandom;
    cfg.part[0].map_base = MapIdxWidth'(Part0MapBase);
    cfg.part[0].capacity = (LbaWidth + 1)'(Part0Capacity);
    cfg.part[1].enable = 1'b1;
    cfg.part[1].mode = ModeSeqAppend;
    cfg.part[1].map_base = MapIdxWidth'(Part1MapBase);
    cfg.part[1].capacity = (LbaWidth + 1)'(Part1Capacity);
    state_ready = 1'b0;
    pwr_fail = 1'b0;
    doorbell = '0;
    axi_rsp = '0;
    lookup_ready = 1'b0;
    lookup_rsp = '0;
    lookup_rsp_valid = 1'b0;
    rd_req_ready = 1'b0;
    rd_done = '0;
    rd_done_valid = 1'b0;
    wr_unit_ready = 1'b0;
    alloc_done = '0;
    alloc_done_valid = 1'b0;
    trim_req_ready = 1'b0;
    upd_done = '0;
    upd_done_valid = 1'b0;
    jrnl_head = 32'hffff_ff00;
    jrnl_durable = 32'hffff_ff00;
    wptr_model[0] = '0;
    wptr_model[1] = '0;
    clear_models();

    repeat (4) @(posedge clk);
    check_reset_outputs();
    @(negedge clk);
    rst_n = 1'b1;
    check_ready_after_reset();
    repeat (3) @(posedge clk);
    state_ready <= 1'b1;

    // Random traffic
    $display("[%0d] random traffic", cycle);
    gen_left = 700;
    while (gen_left != 0) begin
      repeat (10000) @(posedge clk);
      report("progress");
    end
    drain("random traffic");
    report("random traffic done");
    if (part_wptr[1] != wptr_model[1]) $fatal(1, "write pointer %0d, expected %0d", part_wptr[1], wptr_model[1]);

    // Read latency on a map hit, idle design, no backpressure
    $display("[%0d] read latency", cycle);
    p_lookup_ready = 100;
    p_rd_ready = 100;
    p_ar_ready = 100;
    i0 = 0;
    forever begin
      map_entry_t e;
      e = map_word(Part0MapBase + i0);
      if (map_hit(Part0MapBase + i0) && e.valid && !e.lost) break;
      i0++;
    end
    begin
      Cmd c;
      sq_entry_t d;
      logic [AddrWidth-1:0] addr;
      logic [255:0] image;
      c = new();
      c.cid = next_cid;
      next_cid++;
      d = '0;
      d.opcode = OpcRead;
      d.cid = 16'(c.cid);
      d.lba = 32'(i0);
      d.units = 1;
      d.buf_addr = 64'(BufBase) + 64'(longint'(c.cid) * BufStride);
      c.d = d;
      c.op = OpcRead;
      c.lba = i0;
      c.units = 1;
      c.lookups = 1;
      c.tag = -1;
      c.finish_cycle = -1;
      c.dec_status = ref_status(d);
      c.kind = new[1];
      c.unit_seen = new[1];
      c.zero_done = new[1];
      c.kind[0] = UnitMapped;
      c.events_left = 1;
      c.sq_idx = sq_tail_h;
      c.sq_abs = sq_tail_abs;
      sq_tail_abs++;
      cmds[c.cid] = c;
      sq_order.push_back(c.cid);
      sq_slot_cid[sq_tail_h] = c.cid;
      sq_slot_state[sq_tail_h] = 1;
      image = d;
      addr = SqBase + AddrWidth'(32 * sq_tail_h);
      memory[addr[39:4]] = image[127:0];
      memory[addr[39:4] + 1] = image[255:128];
      sq_tail_h = (sq_tail_h + 1) % RingEntries;
      live++;
      lat_armed = 1'b1;
      doorbell_pending++;
    end
    drain("read latency");
    lat_armed = 1'b0;
    $display("[%0d] read latency: fetch R beat to rd_req %0d cycles, decode to rd_req %0d cycles",
             cycle, lat_read_cycle - lat_fetch_cycle, lat_read_cycle - lat_decode_cycle);
    $display("[%0d] read latency with %0d die cycles: %0d from decode, %0d from the R beat (budget %0d)",
             cycle, DieBudget, lat_read_cycle - lat_decode_cycle + DieBudget,
             lat_read_cycle - lat_fetch_cycle + DieBudget, ReadBudget);
    if ((lat_fetch_cycle < 0) || (lat_read_cycle < 0) || (lat_decode_cycle < 0)) $fatal(1, "latency not measured");
    if (lat_read_cycle - lat_fetch_cycle + DieBudget > ReadBudget) $fatal(1, "read latency over budget");
    if (lat_decode_cycle - lat_fetch_cycle > 2) $fatal(1, "fetch to decode over 2 cycles");
    p_lookup_ready = 75;
    p_rd_ready = 70;
    p_ar_ready = 70;

    // Fetch stops while pwr_fail is high
    $display("[%0d] power fail holds fetch", cycle);
    pwr_fail <= 1'b1;
    @(posedge clk);
    gen_left = 10;
    repeat (300) @(posedge clk);
    if (live == 0) $fatal(1, "no commands queued under pwr_fail");
    foreach (cmds[k]) begin
      if (cmds[k].fetched) $fatal(1, "cid %0d fetched while pwr_fail was high", k);
    end
    pwr_fail <= 1'b0;
    drain("power fail");

    // Completion ring full: 64 commands in flight, completions held
    $display("[%0d] completion ring full", cycle);
    hold_cq = 1'b1;
    upd_delay_max = 60;
    min_free_tags = NumTags;
    gen_left = 140;
    begin
      longint start;
      int pending;
      start = cycle;
      while (cq_full_cycles == 0) begin
        @(posedge clk);
        if (cycle - start > 100_000) $fatal(1, "completion ring never filled");
      end
      repeat (2000) @(posedge clk);
      pending = 0;
      foreach (cq_slot_pending[s]) pending += int'(cq_slot_pending[s]);
      if (pending != RingEntries - 1) $fatal(1, "ring stalled with %0d entries, expected %0d", pending, RingEntries - 1);
    end
    if (min_free_tags != 0) $fatal(1, "never had 64 commands in flight (min free tags %0d)", min_free_tags);
    $display("[%0d] ring full for %0d cycles, 64 tags held", cycle, cq_full_cycles);
    hold_cq = 1'b0;
    upd_delay_max = 300;
    drain("completion ring full");
    report("completion ring full done");

    // Reset in the middle of traffic, then traffic again at once
    $display("[%0d] reset under traffic", cycle);
    gen_left = 400;
    repeat (3000) @(posedge clk);
    if (live < 8) $fatal(1, "too little traffic at reset (%0d)", live);
    @(negedge clk);
    rst_n = 1'b0;
    $display("[%0d] reset with %0d commands in flight", cycle, live);
    repeat (3) @(posedge clk);
    clear_models();
    wptr_model[0] = '0;
    wptr_model[1] = '0;
    state_ready = 1'b0;
    for (int k = 0; k < 3; k++) submit_one();
    check_reset_outputs();
    @(negedge clk);
    rst_n = 1'b1;
    doorbell.sq_tail_set = 1'b1;
    doorbell.sq_tail = RingIdxWidth'(sq_tail_h);
    doorbell_pending = 0;
    resets_done++;
    check_ready_after_reset();
    repeat (49) @(posedge clk);
    foreach (cmds[k]) begin
      if (cmds[k].fetched) $fatal(1, "cid %0d fetched before state_ready", k);
    end
    state_ready <= 1'b1;
    gen_left = 300;
    pwr_glitches = 1'b1;
    drain("after reset");
    pwr_glitches = 1'b0;
    pwr_fail <= 1'b0;
    if (pwr_pulses < 5) $fatal(1, "only %0d power-fail pulses", pwr_pulses);
    $display("[%0d] %0d power-fail pulses under traffic", cycle, pwr_pulses);
    report("after reset");

    // Back-to-back submissions, one doorbell each, slow DRAM: 16 reads at most
    $display("[%0d] outstanding burst limit", cycle);
    max_reads_open = 0;
    max_writes_open = 0;
    dram_lat_min = 40;
    dram_lat_max = 100;
    p_submit = 100;
    p_error = 0;
    doorbell_each = 1'b1;
    gen_left = 64;
    drain("outstanding burst limit");
    $display("[%0d] most reads outstanding %0d, most writes %0d", cycle, max_reads_open, max_writes_open);
    if (max_reads_open != MaxOpen) $fatal(1, "read limit never reached (%0d)", max_reads_open);

    // Host reuses a slot as soon as SQ_HEAD has passed it, over several ring wraps
    $display("[%0d] slot reuse on SQ_HEAD", cycle);
    reuse_on_head = 1'b1;
    head_steps = 0;
    gen_left = 200;
    drain("slot reuse on SQ_HEAD");
    reuse_on_head = 1'b0;
    $display("[%0d] SQ_HEAD advanced over %0d slots, %0d slots rewritten while still being fetched", cycle,
             head_steps, slots_reused_early);
    if (head_steps < 200) $fatal(1, "SQ_HEAD advanced over only %0d slots", head_steps);
    if (slots_reused_early != 0) $fatal(1, "%0d slots rewritten before their descriptor arrived", slots_reused_early);
    dram_lat_min = 10;
    dram_lat_max = 60;
    p_submit = 60;
    p_error = 16;
    doorbell_each = 1'b0;

    // An overlapping TRIM and a FLUSH wait for the WRITE's completion entry, not its last unit
    $display("[%0d] overlap held until completion", cycle);
    begin
      Cmd w;
      Cmd f;
      Cmd t;
      longint start;
      p_aw_ready = 0;
      w = directed_cmd(OpcWrite, 0, 32'd300, 32'd6);
      f = directed_cmd(OpcFlush, 0, 32'd0, 32'd0);
      t = directed_cmd(OpcTrim, 0, 32'd301, 32'd4);
      submit_cmd(w);
      submit_cmd(f);
      submit_cmd(t);
      start = cycle;
      while ((w.events_left != 0) || !t.fetched) begin
        @(posedge clk);
        if (cycle - start > 20_000) $fatal(1, "directed WRITE never finished its units");
      end
      repeat (400) @(posedge clk);
      if (t.trim_sent) $fatal(1, "TRIM cid %0d sent before WRITE cid %0d completed", t.cid, w.cid);
      if (f.flush_pulsed) $fatal(1, "FLUSH cid %0d started before WRITE cid %0d completed", f.cid, w.cid);
      p_aw_ready = 70;
      while (!t.written) begin
        @(posedge clk);
        if (cycle - start > 40_000) $fatal(1, "directed TRIM never completed");
      end
      if (!w.written || !f.flush_pulsed) $fatal(1, "directed order broken");
      $display("[%0d] TRIM cid %0d held until WRITE cid %0d completed", cycle, t.cid, w.cid);
    end
    drain("overlap held");

    // A WRITE over three of six dispatched WRITEs, behind a TRIM of the same
    // range in the other partition
    $display("[%0d] overlap scan over several dispatched commands", cycle);
    begin
      Cmd w[6];
      Cmd y;
      Cmd x;
      longint start;
      bit units_done;
      p_aw_ready = 0;
      for (int i = 0; i < 6; i++) begin
        w[i] = directed_cmd(OpcWrite, 0, 32'(2000 + 10 * i), 32'd2);
        submit_cmd(w[i]);
      end
      y = directed_cmd(OpcTrim, 1, 32'd2030, 32'd10);
      x = directed_cmd(OpcWrite, 0, 32'd2031, 32'd25);
      submit_cmd(y);
      submit_cmd(x);
      start = cycle;
      units_done = 1'b0;
      while (!units_done || !x.fetched) begin
        @(posedge clk);
        units_done = 1'b1;
        foreach (w[i]) if (w[i].events_left != 0) units_done = 1'b0;
        if (cycle - start > 20_000) $fatal(1, "directed WRITEs never finished their units");
      end
      repeat (400) @(posedge clk);
      if (!y.trim_sent) $fatal(1, "TRIM cid %0d in partition 1 held by WRITEs of partition 0", y.cid);
      if (x.next_unit != 0) $fatal(1, "WRITE cid %0d sent %0d units over dispatched WRITEs", x.cid, x.next_unit);
      p_aw_ready = 70;
      while (!x.written) begin
        @(posedge clk);
        if (cycle - start > 60_000) $fatal(1, "directed WRITE cid %0d never completed", x.cid);
      end
      for (int i = 3; i < 6; i++) begin
        if (!w[i].written) $fatal(1, "WRITE cid %0d not completed before cid %0d", w[i].cid, x.cid);
      end
      $display("[%0d] WRITE cid %0d sent after WRITEs cid %0d to %0d completed, TRIM cid %0d passed them", cycle,
               x.cid, w[3].cid, w[5].cid, y.cid);
    end
    drain("overlap scan");

    // A WRITE or TRIM held by one dispatched WRITE, at every tag in turn. Each
    // round first sends a WRITE beside the blocker, which must pass at once.
    $display("[%0d] overlap at every tag", cycle);
    begin
      bit tag_tested[NumTags];
      int group_holds[NumTags / 8];
      longint empty_latency;
      longint full_latency;
      Cmd e;
      p_wr_ready = 100;
      upd_delay_max = 20;
      e = directed_cmd(OpcWrite, 0, 32'd9000, 32'd2);
      submit_cmd(e);
      drain("empty table");
      empty_latency = e.first_unit_cycle - e.fetch_cycle;
      full_latency = 0;
      foreach (group_holds[g]) group_holds[g] = 0;
      for (int batch = 0; batch < 2; batch++) begin
        Cmd b[NumTags-1];
        longint start;
        bit all_sent;
        foreach (b[i]) begin
          b[i] = directed_cmd(OpcWrite, 0, 32'(10000 + 4 * i), 32'd2);
          b[i].hold_units = 1'b1;
          submit_cmd(b[i]);
        end
        start = cycle;
        all_sent = 1'b0;
        while (!all_sent) begin
          @(posedge clk);
          all_sent = 1'b1;
          foreach (b[i]) if (b[i].next_unit != b[i].units) all_sent = 1'b0;
          if (cycle - start > 20_000) $fatal(1, "blocking WRITEs never dispatched");
        end
        $display("[%0d] batch %0d: %0d WRITEs dispatched and held", cycle, batch, NumTags - 1);
        foreach (b[i]) begin
          Cmd z;
          Cmd x;
          logic [31:0] lba;
          logic [31:0] units;
          // Send a WRITE beside the blocker past all the held ones
          z = directed_cmd(OpcWrite, 0, 32'(b[i].lba + 2), 32'd2);
          submit_cmd(z);
          while (!z.written) begin
            @(posedge clk);
            if (cycle - start > 400_000) $fatal(1, "WRITE cid %0d beside cid %0d never completed", z.cid, b[i].cid);
          end
          if ((i == 0) && (z.first_unit_cycle - z.fetch_cycle > full_latency))
            full_latency = z.first_unit_cycle - z.fetch_cycle;

          // Overlap the blocker's first unit, last unit or both
          unique case (i % 3)
            0: begin
              lba   = 32'(b[i].lba - 2);
              units = 32'd3;
            end
            1: begin
              lba   = 32'(b[i].lba + 1);
              units = 32'd3;
            end
            default: begin
              lba   = 32'(b[i].lba);
              units = 32'd2;
            end
          endcase
          x = directed_cmd(((i % 4) == 3) ? OpcTrim : OpcWrite, 0, lba, units);
          submit_cmd(x);
          while (!x.fetched) begin
            @(posedge clk);
            if (cycle - start > 400_000) $fatal(1, "cid %0d never fetched", x.cid);
          end
          repeat (60) @(posedge clk);
          if ((x.next_unit != 0) || x.trim_sent)
            $fatal(1, "cid %0d sent over WRITE cid %0d at tag %0d", x.cid, b[i].cid, b[i].tag);
          release_units(b[i]);
          while (!x.written) begin
            @(posedge clk);
            if (cycle - start > 400_000) $fatal(1, "cid %0d never completed after cid %0d", x.cid, b[i].cid);
          end
          tag_tested[b[i].tag] = 1'b1;
          group_holds[b[i].tag / 8]++;
        end
        drain("overlap at every tag");
      end
      foreach (group_holds[g]) $display("[%0d] group %0d: %0d commands held by a WRITE in it", cycle, g, group_holds[g]);
      foreach (tag_tested[t]) if (!tag_tested[t]) $fatal(1, "no command was held by a WRITE at tag %0d", t);
      $display("[%0d] first unit after fetch: %0d cycles with the table empty, %0d with %0d WRITEs in flight",
               cycle, empty_latency, full_latency, NumTags - 1);
      if (full_latency - empty_latency > NumTags / 8)
        $fatal(1, "full table scan added %0d cycles, more than %0d", full_latency - empty_latency, NumTags / 8);
    end

    // One long WRITE over 40 held WRITEs that complete one by one at random
    // times, so that blockers complete while the scan has steps in flight
    $display("[%0d] blockers completing during the scan", cycle);
    for (int trial = 0; trial < 10; trial++) begin
      Cmd b[40];
      Cmd x;
      int order[$];
      longint start;
      order.delete();
      foreach (b[i]) begin
        b[i] = directed_cmd(OpcWrite, 0, 32'(20000 + 4 * i), 32'd2);
        b[i].hold_units = 1'b1;
        submit_cmd(b[i]);
        order.push_back(i);
      end
      x = directed_cmd(OpcWrite, 0, 32'd20000, 32'd160);
      submit_cmd(x);
      order.shuffle();
      start = cycle;
      while (!x.fetched || (b[order[0]].next_unit != 2)) begin
        @(posedge clk);
        if (cycle - start > 20_000) $fatal(1, "held WRITEs never dispatched");
      end
      foreach (order[k]) begin
        while (b[order[k]].next_unit != 2) @(posedge clk);
        repeat ($urandom_range(0, 8)) @(posedge clk);
        if (x.next_unit != 0) $fatal(1, "WRITE cid %0d sent while cid %0d was held", x.cid, b[order[k]].cid);
        release_units(b[order[k]]);
      end
      while (!x.written) begin
        @(posedge clk);
        if (cycle - start > 100_000) $fatal(1, "WRITE cid %0d never completed", x.cid);
      end
      drain("blockers completing during the scan");
    end
    $display("[%0d] %0d blockers completed with scan steps in flight", cycle, retires_mid_scan);
    if (retires_mid_scan == 0) $fatal(1, "no blocker completed while a scan was in flight");
    p_wr_ready = 60;
    upd_delay_max = 300;

    // A power-fail warning that takes one unit of a WRITE: the rest waits for its end
    $display("[%0d] power fail in the middle of a WRITE", cycle);
    begin
      Cmd w;
      longint start;
      p_wr_ready = 0;
      w = directed_cmd(OpcWrite, 0, 32'd3000, 32'd8);
      submit_cmd(w);
      start = cycle;
      while (!wr_unit_valid) begin
        @(posedge clk);
        if (cycle - start > 5_000) $fatal(1, "directed WRITE cid %0d offered no unit", w.cid);
      end
      @(negedge clk);
      pwr_fail = 1'b1;
      p_wr_ready = 100;
      repeat (200) @(posedge clk);
      if (w.next_unit != 1) $fatal(1, "WRITE cid %0d sent %0d units under pwr_fail, expected 1", w.cid, w.next_unit);
      @(negedge clk);
      pwr_fail = 1'b0;
      p_wr_ready = 60;
      while (!w.written) begin
        @(posedge clk);
        if (cycle - start > 20_000) $fatal(1, "WRITE cid %0d never completed after pwr_fail", w.cid);
      end
      $display("[%0d] WRITE cid %0d sent 1 unit under pwr_fail and the other 7 after it", cycle, w.cid);
    end
    drain("power fail in a WRITE");

    // Decode of LBAs at and above 2^30: the range check answers
    $display("[%0d] LBA above the map", cycle);
    begin
      Cmd c[$];
      c.push_back(directed_cmd(OpcTrim, 0, 32'h4000_0000, 32'd1));
      c.push_back(directed_cmd(OpcRead, 0, 32'hffff_fffe, 32'd4));
      c.push_back(directed_cmd(OpcWrite, 1, 32'hc000_0000, 32'd2));
      c.push_back(directed_cmd(OpcRead, 0, 32'h4000_0000, 32'd0));
      foreach (c[i]) begin
        if (c[i].dec_status != ((i == 3) ? StInvalidField : StLbaRange))
          $fatal(1, "reference status %0d for directed cid %0d", c[i].dec_status, c[i].cid);
        submit_cmd(c[i]);
      end
      drain("LBA above the map");
    end

    // Disable with descriptor reads outstanding, enable again before they return.
    // The late descriptors must be dropped: no tag, no decode, no completion.
    $display("[%0d] disable with descriptor reads outstanding", cycle);
    dram_lat_min = 150;
    dram_lat_max = 200;
    for (int round = 0; round < 4; round++) begin
      longint start;
      start = cycle;
      for (int k = 0; k < 6; k++) submit_cmd(directed_cmd(OpcRead, 0, 32'(100 * k + round), 32'd2));
      while (reads_open == 0) begin
        @(posedge clk);
        if (cycle - start > 1000) $fatal(1, "no descriptor read issued");
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);
      @(negedge clk);
      cfg.enable = 1'b0;
      foreach (ar_queue[k]) ar_queue[k].stale = 1'b1;
      stale_ars = axi_req.ar_valid ? 1 : 0;
      foreach (cmds[k]) begin
        if (cmds[k].fetched) $fatal(1, "cid %0d arrived before the disable", k);
      end
      repeat ($urandom_range(2, 10)) @(posedge clk);
      @(negedge clk);
      disable_models();
      cfg.enable = 1'b1;
      dram_lat_min = 10;
      dram_lat_max = 60;
      gen_left = 40;
      drain("disable with reads outstanding");
      dram_lat_min = 150;
      dram_lat_max = 200;
    end
    dram_lat_min = 10;
    dram_lat_max = 60;
    $display("[%0d] %0d beats of reads issued before a disable arrived after the enable", cycle,
             stale_beats_enabled);
    if (stale_beats_enabled == 0) $fatal(1, "no late descriptor arrived after the enable");
    report("disable with reads outstanding");

    // Partition 1 disabled
    $display("[%0d] partition disabled", cycle);
    cfg.enable = 1'b0;
    repeat (5) @(posedge clk);
    cfg.part[1].enable = 1'b0;
    clear_models();
    repeat (2) @(posedge clk);
    cfg.enable = 1'b1;
    p_error = 60;
    gen_left = 150;
    drain("partition disabled");
    begin
      Cmd c;
      c = directed_cmd(OpcTrim, 1, 32'h4000_0000, 32'd1);
      if (c.dec_status != StPartDisabled) $fatal(1, "reference status %0d for a disabled partition", c.dec_status);
      submit_cmd(c);
      drain("disabled partition above the map");
    end
    report("partition disabled");

    // Coverage of every decode outcome
    for (int s = 0; s < 8; s++) begin
      $display("status %0d: %0d decoded, %0d completed", s, status_seen[s], final_seen[s]);
      if ((s != StNoSpace) && (s != StMediaError) && (status_seen[s] == 0)) $fatal(1, "status %0d never produced", s);
    end
    if (wraps_seen < 4) $fatal(1, "completion ring wrapped only %0d times", wraps_seen);
    if (order_checks < 500) $fatal(1, "only %0d order checks", order_checks);
    if ((zero_units == 0) || (mapped_units == 0)) $fatal(1, "read paths not covered");
    if (noise_events == 0) $fatal(1, "no foreign done events");
    if ((rd_busy_checks == 0) || (rd_busy_cycles == 0)) $fatal(1, "rd_busy never checked");
    $display("rd_busy: %0d outstanding-read checks, set in %0d cycles", rd_busy_checks, rd_busy_cycles);
    if ((final_seen[StNoSpace] == 0) || (final_seen[StMediaError] == 0)) $fatal(1, "NO_SPACE or MEDIA_ERROR never completed");
    for (int i = 0; i < 4; i++) begin
      $display("descriptors failing checks %0d and %0d at once: %0d", i, i + 1, rank_pairs[i]);
      if (rank_pairs[i] == 0) $fatal(1, "check order %0d/%0d never exercised", i, i + 1);
    end
    if (overlap_holds == 0) $fatal(1, "no WRITE or TRIM was ever held by an overlap");
    if (reads_past_writes == 0) $fatal(1, "no READ ever passed an overlapping WRITE");
    $display("overlap holds %0d, reads past in-flight writes %0d", overlap_holds, reads_past_writes);

    // A host that takes SQ_HEAD from both entries and the register must never move it back
    if (entry_heads_behind == 0) $fatal(1, "no completion entry reported an SQ_HEAD behind the register");
    $display("completion entries with SQ_HEAD behind the register %0d", entry_heads_behind);
    $display("cycles %0d, completions %0d, ring wraps %0d, foreign events ignored %0d", cycle, completions,
             wraps_seen, noise_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
