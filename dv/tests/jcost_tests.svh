// Journal early close while the metadata log is short

localparam int unsigned     JcostPollGap = 32;
localparam longint unsigned JcostShortMargin = 256;
localparam int unsigned     JcostShortErased = 3;
localparam longint unsigned JcostCopyBase = ScratchBase + 64'h11_0000;
localparam int unsigned     JcostRunCycles = 900_000;
localparam int unsigned     JcostWantJudged = 12;
localparam int unsigned     JcostQuietTimeout = 4_096;

// A journal unit is closed early when a PAD record follows its records in the
// ring. While the log is short, the unit may close only for a copy that waits
// for its records, one whose end E is above the unit's first sequence F.
// Because a copy is programmed only once JRNL_DURABLE has reached E, and
// JRNL_DURABLE passes F only after a program holding the unit has returned OK,
// a copy sent on a die port up to that response has E <= F. So the check
// fires when, at that response, every copy begun before the first PAD record
// has already been sent. A copy begins with its first write into a copy
// buffer, before it can wait. The log counts as short only where the ports
// prove it: at most three erased metadata superblocks (the reserve, the room
// and one more) from JcostShortMargin cycles before a JRNL_HEAD read that
// showed the unit's last record not yet appended, up to the first PAD record.
// Where the log is short for its groups alone, or a copy is sent only after
// the program returns, nothing is judged.

typedef struct {
  int unsigned     first;
  int unsigned     records;
  longint unsigned pad_cycle;
  longint unsigned low_cycle;
  bit              judged;
} jcost_unit_t;

typedef struct {
  int              buffer;
  longint unsigned start;
  longint unsigned sent;
  oob_kind_e       kind;
  int unsigned     index;
  int unsigned     label;
} jcost_copy_t;

bit              jcost_watching;
bit              jcost_on;

// Write bursts on m_axi in AW order, for the address of each W beat
longint unsigned jcost_aw_addr[$];
int unsigned     jcost_aw_beats[$];
int unsigned     jcost_w_beat;

// Ring units: first sequence of the present use, records seen, first PAD seen
longint          jcost_ring_first[4];
int unsigned     jcost_ring_records[4];
bit              jcost_ring_padded[4];

// Early-closed units by first sequence, copies in the order they began, and
// the copy in each buffer until its program returns OK
jcost_unit_t     jcost_units[int unsigned];
jcost_copy_t     jcost_copies[$];
int              jcost_buffer_copy[4];

// Programs by channel and tag: journal units and copy buffers they carry
int unsigned     jcost_tag_words[MaxChannels][1 << DieTagWidth][$];
int              jcost_tag_buffers[MaxChannels][1 << DieTagWidth][$];
int              jcost_beat_tag[MaxChannels][$];
int unsigned     jcost_beat_left[MaxChannels][$];
longint unsigned jcost_journal_done[int unsigned];

// JRNL_HEAD reads: cycle of the request and value. JRNL_DURABLE reads: cycle
// of the answer and value, for the report of a copy's send.
longint unsigned jcost_poll_cycle[$];
int unsigned     jcost_poll_value[$];
longint unsigned jcost_durable_cycle[$];
int unsigned     jcost_durable_value[$];

// Cycle since which the ports have shown the log short, 0 while they do not
longint unsigned jcost_short_since;

int unsigned     jcost_closed;
int unsigned     jcost_short_closed;
int unsigned     jcost_judged;
int unsigned     jcost_broken;
int unsigned     jcost_stray_pads;

// ---------------------------------------------------------------------------
// Port monitor
// ---------------------------------------------------------------------------

function automatic void jcost_clear();
  jcost_aw_addr.delete();
  jcost_aw_beats.delete();
  jcost_w_beat = 0;
  foreach (jcost_ring_first[u]) begin
    jcost_ring_first[u] = -1;
    jcost_ring_records[u] = 0;
    jcost_ring_padded[u] = 0;
  end
  jcost_units.delete();
  jcost_copies.delete();
  foreach (jcost_buffer_copy[i]) jcost_buffer_copy[i] = -1;
  for (int c = 0; c < MaxChannels; c++) begin
    jcost_beat_tag[c].delete();
    jcost_beat_left[c].delete();
    for (int t = 0; t < (1 << DieTagWidth); t++) begin
      jcost_tag_words[c][t].delete();
      jcost_tag_buffers[c][t].delete();
    end
  end
  jcost_journal_done.delete();
  jcost_poll_cycle.delete();
  jcost_poll_value.delete();
  jcost_durable_cycle.delete();
  jcost_durable_value.delete();
  jcost_short_since = 0;
  {jcost_closed, jcost_short_closed, jcost_judged, jcost_broken, jcost_stray_pads} = '0;
endfunction

// Latest JRNL_DURABLE answered before a cycle, -1 when none was
function automatic longint jcost_durable_before(longint unsigned at);
  for (int i = jcost_durable_value.size() - 1; i >= 0; i--)
    if (jcost_durable_cycle[i] < at) return longint'(jcost_durable_value[i]);
  return -1;
endfunction

function automatic string jcost_copy_text(int k);
  jcost_copy_t copy = jcost_copies[k];
  string sent = copy.sent == 0 ? "not sent" :
                $sformatf("sent %0d with JRNL_DURABLE at least %0d", copy.sent, jcost_durable_before(copy.sent));
  return $sformatf("%s %0d (buffer %0d, begun %0d, %s, label %0d)", copy.kind.name(), copy.index, copy.buffer,
                   copy.start, sent, copy.label);
endfunction

// Latest JRNL_HEAD read, by request cycle, that showed sequence seq not yet appended
function automatic longint unsigned jcost_low_bound(int unsigned seq, output bit found);
  found = 0;
  for (int i = jcost_poll_value.size() - 1; i >= 0; i--)
    if (jcost_poll_value[i] <= seq) begin
      found = 1;
      return jcost_poll_cycle[i];
    end
  return 0;
endfunction

// Record a unit whose first PAD record has just been written at slot
function automatic void jcost_pad(int u, int unsigned slot);
  jcost_unit_t unit;
  bit found;
  jcost_closed++;
  if (jcost_ring_first[u] < 0 || jcost_ring_records[u] != slot || slot == 0) begin
    jcost_stray_pads++;
    return;
  end
  unit.first = int'(jcost_ring_first[u]);
  unit.records = slot;
  unit.pad_cycle = cycle;
  unit.low_cycle = jcost_low_bound(unit.first + slot - 1, found);
  unit.judged = 0;
  if (!found || jcost_short_since == 0 || unit.low_cycle < JcostShortMargin ||
      jcost_short_since > unit.low_cycle - JcostShortMargin)
    return;
  jcost_short_closed++;
  jcost_units[unit.first] = unit;
endfunction

function automatic void jcost_ring_beat(longint unsigned addr, logic [127:0] data);
  jrec_t rec = jrec_t'(data);
  int slot = int'((addr - JournalRing) >> 4);
  int u = slot / 256;
  int unsigned index = slot % 256;
  if (rec.typ == JrPad) begin
    if (!jcost_ring_padded[u]) begin
      jcost_ring_padded[u] = 1;
      jcost_pad(u, index);
    end
    return;
  end
  if (jcost_ring_first[u] != longint'(rec.seq) - longint'(index)) begin
    jcost_ring_first[u] = longint'(rec.seq) - longint'(index);
    jcost_ring_records[u] = 0;
    jcost_ring_padded[u] = 0;
  end
  if (jcost_ring_records[u] == index) jcost_ring_records[u]++;
endfunction

// Judge an early-closed unit once a program holding it has returned OK
function automatic void jcost_judge(int unsigned first);
  jcost_unit_t unit = jcost_units[first];
  int waiting = 0;
  int shown = 0;
  if (unit.judged) return;
  jcost_units[first].judged = 1;
  jcost_judged++;
  foreach (jcost_copies[k])
    if (jcost_copies[k].start <= unit.pad_cycle && (jcost_copies[k].sent == 0 || jcost_copies[k].sent > cycle))
      waiting++;
  if (waiting != 0) return;
  jcost_broken++;
  tb_error($sformatf("journal unit from sequence %0d (%0d records) closed early while the log was short (first PAD at cycle %0d, last record appended after cycle %0d), and every copy begun by then was sent before the unit's program returned OK at cycle %0d, so none waited for its records",
                     first, unit.records, unit.pad_cycle, unit.low_cycle, cycle));
  for (int k = jcost_copies.size() - 1; k >= 0 && shown < 6; k--) begin
    if (jcost_copies[k].start > unit.pad_cycle) continue;
    tb_note($sformatf("  copy %s", jcost_copy_text(k)));
    shown++;
  end
endfunction

function automatic void jcost_copy_write(longint unsigned addr);
  int buffer = int'((addr - JcostCopyBase) >> 12);
  jcost_copy_t copy;
  if (jcost_buffer_copy[buffer] >= 0) return;
  copy.buffer = buffer;
  copy.start = cycle;
  copy.sent = 0;
  copy.kind = OobBlank;
  copy.index = 0;
  copy.label = 0;
  jcost_buffer_copy[buffer] = jcost_copies.size();
  jcost_copies.push_back(copy);
endfunction

function automatic void jcost_unit(int c, int tag, die_unit_t u);
  longint unsigned addr = longint'(u.addr);
  if (u.oob.kind == OobJournal) jcost_tag_words[c][tag].push_back(u.oob.word);
  if (cut_is_ckpt(u.oob.kind) && addr >= JcostCopyBase && addr < JcostCopyBase + 4 * 4096) begin
    int buffer = int'((addr - JcostCopyBase) >> 12);
    int k = jcost_buffer_copy[buffer];

    // A copy begun before the monitor started counts as begun at cycle 0
    if (k < 0) begin
      jcost_copy_write(addr);
      k = jcost_buffer_copy[buffer];
      jcost_copies[k].start = 0;
    end
    if (jcost_copies[k].sent == 0) begin
      jcost_copies[k].sent = cycle;
      jcost_copies[k].kind = u.oob.kind;
      jcost_copies[k].index = u.oob.index;
      jcost_copies[k].label = u.oob.word;
    end
    jcost_tag_buffers[c][tag].push_back(buffer);
  end
endfunction

function automatic void jcost_response(int c, die_rsp_t r);
  int unsigned words[$] = jcost_tag_words[c][r.tag];
  int buffers[$] = jcost_tag_buffers[c][r.tag];
  jcost_tag_words[c][r.tag].delete();
  jcost_tag_buffers[c][r.tag].delete();
  if (r.status != DieOk) return;
  foreach (buffers[i]) jcost_buffer_copy[buffers[i]] = -1;
  foreach (words[i]) begin
    if (jcost_journal_done.exists(words[i])) continue;
    jcost_journal_done[words[i]] = cycle;
    if (jcost_units.exists(words[i])) jcost_judge(words[i]);
  end
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic jcost_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) begin
      jcost_aw_addr.delete();
      jcost_aw_beats.delete();
      jcost_w_beat = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        jcost_beat_tag[c].delete();
        jcost_beat_left[c].delete();
      end
      continue;
    end
    if (!jcost_on) continue;

    // Follow the log's room as the ports show it
    if (meta_free_count() <= JcostShortErased) begin
      if (jcost_short_since == 0) jcost_short_since = cycle;
    end else begin
      jcost_short_since = 0;
    end

    // Ring records, PAD records and copy writes on m_axi
    if (m_axi_req.aw_valid && m_axi_rsp.aw_ready) begin
      longint unsigned addr = longint'(m_axi_req.aw.addr);
      jcost_aw_addr.push_back(addr);
      jcost_aw_beats.push_back(int'(m_axi_req.aw.len) + 1);
      if (addr >= JcostCopyBase && addr < JcostCopyBase + 4 * 4096) jcost_copy_write(addr);
    end
    if (m_axi_req.w_valid && m_axi_rsp.w_ready && jcost_aw_addr.size() != 0) begin
      longint unsigned addr = jcost_aw_addr[0] + 16 * jcost_w_beat;
      if (addr >= JournalRing && addr < JournalRing + 16384 && m_axi_req.w.strb == 16'hffff)
        jcost_ring_beat(addr, m_axi_req.w.data);
      jcost_w_beat++;
      if (jcost_w_beat == jcost_aw_beats[0]) begin
        void'(jcost_aw_addr.pop_front());
        void'(jcost_aw_beats.pop_front());
        jcost_w_beat = 0;
      end
    end

    // Journal units and copies on the die ports
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        die_req_t h = die_req[c];
        bit watched = h.op == DieProgram && !h.pf;
        jcost_tag_words[c][h.tag].delete();
        jcost_tag_buffers[c][h.tag].delete();
        if (watched && h.count != 0) jcost_unit(c, int'(h.tag), h.first);
        if (h.op == DieProgram && h.count > 1) begin
          jcost_beat_tag[c].push_back(watched ? int'(h.tag) : -1);
          jcost_beat_left[c].push_back(int'(h.count) - 1);
        end
      end
      if (die_unit_valid[c] && die_unit_ready[c] && jcost_beat_tag[c].size() != 0) begin
        if (jcost_beat_tag[c][0] >= 0) jcost_unit(c, jcost_beat_tag[c][0], die_unit[c]);
        jcost_beat_left[c][0]--;
        if (jcost_beat_left[c][0] == 0) begin
          void'(jcost_beat_tag[c].pop_front());
          void'(jcost_beat_left[c].pop_front());
        end
      end
      if (die_rsp_valid[c] && die_rsp_ready[c]) jcost_response(c, die_rsp[c]);
    end
  end
endtask

// Read JRNL_HEAD and JRNL_DURABLE at short intervals, for the earliest cycle of each close
task automatic jcost_poll();
  forever begin
    longint unsigned asked = cycle;
    logic [31:0] head;
    logic [31:0] durable;
    regs.rd(RegJrnlHead, head);
    jcost_poll_cycle.push_back(asked);
    jcost_poll_value.push_back(head);
    regs.rd(RegJrnlDurable, durable);
    jcost_durable_cycle.push_back(cycle);
    jcost_durable_value.push_back(durable);
    wait_cycles(JcostPollGap);
  end
endtask

task automatic jcost_monitor_start();
  jcost_clear();
  jcost_on = 1;
  if (jcost_watching) return;
  jcost_watching = 1;
  fork
    jcost_monitor();
  join_none
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------

// Commands of 1 to 4 units over the window of partition 0, FLUSH among them
// only with flushes set
task automatic jcost_traffic(int unsigned window, bit flushes);
  forever random_traffic(16, int'(window), 4, 45, 25, 15, flushes ? 15 : 0);
endtask

// The configuration of the metadata-log tests at the smallest range FORMAT
// accepts, DRAM latency 20 to 60 cycles, and after the format the first
// program of each metadata superblock on the die of channel 0 fails, which
// leaves every metadata superblock the die of channel 1. Without flushes
// PAD_TIMEOUT is 4,096, and JCOST_CKPT_RATE=0 keeps the checkpoint idle
// until the log is short.
task automatic test_jcost_short(int unsigned run_cycles, bit flushes);
  tb_cfg_t c;
  int unsigned window;
  int unsigned round_size;
  longint unsigned start;
  bit ok;
  void'($value$plusargs("JCOST_CYCLES=%d", run_cycles));
  wait_cycles(1);
  holdrun_pick_range(0, c, ok);
  if (!ok) return;
  if (ml2_range < 5) begin
    tb_error($sformatf("metadata range of %0d superblocks keeps no reserve, so the ports cannot show the log short",
                       ml2_range));
    return;
  end
  dram_lat_min = 20;
  dram_lat_max = 60;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  track_start();
  cut_monitor_start();
  jcost_monitor_start();
  if (!flushes) c.pad_timeout = JcostQuietTimeout;
  void'($value$plusargs("JCOST_PAD_TIMEOUT=%d", c.pad_timeout));
  void'($value$plusargs("JCOST_CKPT_RATE=%d", c.ckpt_rate));
  tb_note($sformatf("configuration: %s, %s", ml2_describe(fit_space_bound(c)),
                    flushes ? "FLUSH in the traffic" : "no FLUSH in the traffic"));
  bring_up(c);
  fail_meta_channel = 0;
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);
  round_size = int'(ml2_round(cfg));

  // Run traffic and judge the units that close early while the log is short
  start = cycle;
  fork
    begin
      fork
        jcost_traffic(window, flushes);
        jcost_poll();
      join_none
      while (cycle - start < run_cycles && jcost_broken == 0 && jcost_judged < JcostWantJudged) wait_cycles(100);
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  tb_note($sformatf("%0d cycles of traffic: %0d units closed early, %0d of them while the ports showed the log short, %0d judged, %0d broke the rule, %0d PAD records not after a unit's records; %0d copies, %0d of %0d items on flash, %0d metadata superblocks lost a die",
                    cycle - start, jcost_closed, jcost_short_closed, jcost_judged, jcost_broken, jcost_stray_pads,
                    jcost_copies.size(), ckpt_on_flash.size(), round_size, fail_meta_taken.size()));
  if (jcost_broken == 0) hst.drain(Ml2DrainLimit);
  if (jcost_broken == 0 && hst.in_flight != 0)
    tb_error($sformatf("%0d commands never completed, the metadata stream stopped in superblock %0d", hst.in_flight,
                       track_meta_block));
  if (jcost_judged == 0)
    tb_error($sformatf("no unit closed early while the ports showed the log short and reached flash in %0d cycles",
                       run_cycles));
  jcost_on = 0;
  if (errors == 0)
    $display("MEASURE %s: %0d units closed early while the log was short, each for a copy that waited for its records",
             test_name, jcost_judged);
endtask

task automatic run_jcost_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "jcost_short_")) test_jcost_short(JcostRunCycles, 0);
  else if (ml2_named(name, "jcost_flush_")) test_jcost_short(JcostRunCycles, 1);
  else found = 0;
endtask
