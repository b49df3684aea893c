// Top testbench monitors

// Statistics model calls and event numbers
import "DPI-C" function void mdl_stat_event(input int kind, input int arg);
import "DPI-C" function longint mdl_stat(input int which);

// Model count numbers (mdl_stat) and monitor events (mdl_stat_event)
localparam int MdlHostRead = 0;
localparam int MdlReadUnsure = 1;
localparam int MdlHostWrite = 2;
localparam int MdlWriteUnsure = 3;
localparam int MdlHostTrim = 4;
localparam int MdlTrimUnsure = 5;
localparam int MdlJrnlProg = 6;
localparam int MdlCkptProg = 7;
localparam int MdlMapcRequest = 8;
localparam int MdlMapcFill = 9;
localparam int MdlProgFail = 10;
localparam int MdlErase = 11;
localparam int MdlEraseFail = 12;
localparam int MdlRetry = 13;

localparam int MdlEvMapcRequest = 0;
localparam int MdlEvMapcFill = 1;
localparam int MdlEvProgFail = 2;
localparam int MdlEvErase = 3;
localparam int MdlEvRetry = 4;

// Statistics monitors: die ports, map-cache requests and line fills
die_op_e stat_tag_op[MaxChannels][1 << DieTagWidth];

always @(posedge clk) begin
  if (hif.rst_n) begin
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        stat_tag_op[c][die_req[c].tag] = die_req[c].op;
        if (die_req[c].op == DieRead && die_req[c].retry != 0) mdl_stat_event(MdlEvRetry, int'(die_req[c].retry));
      end
      if (die_rsp_valid[c] && die_rsp_ready[c]) begin
        if (stat_tag_op[c][die_rsp[c].tag] == DieProgram && die_rsp[c].status != DieOk)
          mdl_stat_event(MdlEvProgFail, 0);
        if (stat_tag_op[c][die_rsp[c].tag] == DieErase) mdl_stat_event(MdlEvErase, int'(die_rsp[c].status != DieOk));
      end
    end

    // Requests on the map-cache client ports, CLEAN left out, and the cache's line fills on m_axi
`ifndef MW_NETLIST
    for (int i = 0; i < NumMapcClients; i++)
      if (u_dut.mapc_req_valid[i] && u_dut.mapc_req_ready[i] && u_dut.mapc_req[i].op != MapcClean)
        mdl_stat_event(MdlEvMapcRequest, i);
`endif
    if (m_axi_req.ar_valid && m_axi_rsp.ar_ready
        && m_axi_req.ar.id[AxiIdWidth-1-:AxiClientIdWidth] == AxiClientIdWidth'(AxiClientMapc))
      mdl_stat_event(MdlEvMapcFill, 0);
  end
end

// Reconstruction at the ports: member units read into the rebuild buffers and
// rebuilt-unit writes on m_axi_par. The die scheduler can merge a member read
// into a READ of host or GC units of the same plane page, so units are counted.
localparam longint unsigned RebuildBufferBase = ScratchBase + 64'h30_0000;
localparam longint unsigned RebuildBufferEnd = RebuildBufferBase + 8 * 4096;
localparam int unsigned ParIdRebuildWrite = 3;

typedef struct {
  int left;
  bit first_read;
  int members;
} recon_owed_t;

int          recon_member_reads;  // member units read at retry level 0
int          recon_writes;
int          recon_reads_since_write;
int          recon_reads_per_write[$];  // member units read before each rebuilt-unit write
recon_owed_t recon_owed[MaxChannels][$];  // unit beats still owed, in header order

function automatic bit is_rebuild_buffer(longint unsigned addr);
  return addr >= RebuildBufferBase && addr < RebuildBufferEnd;
endfunction

// One rebuild runs at a time and reads each member once, so a READ carries at most one member unit
function automatic void recon_read_done(int c, recon_owed_t r);
  if (r.members > 1) tb_error($sformatf("ch%0d: one READ carries %0d member units of a rebuild", c, r.members));
endfunction

always @(posedge clk) begin
  if (!hif.rst_n) begin
    foreach (recon_owed[c]) recon_owed[c].delete();
    recon_reads_since_write = 0;
  end else begin
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        automatic recon_owed_t r = '{int'(die_req[c].count) - 1, die_req[c].op == DieRead && die_req[c].retry == 0, 0};
        if (r.first_read && is_rebuild_buffer(longint'(die_req[c].first.addr))) r.members++;
        if (r.left > 0) recon_owed[c].push_back(r);
        else if (r.first_read) recon_read_done(c, r);
        recon_member_reads += r.members;
        recon_reads_since_write += r.members;
      end
      if (die_unit_valid[c] && die_unit_ready[c] && recon_owed[c].size() != 0) begin
        if (recon_owed[c][0].first_read && is_rebuild_buffer(longint'(die_unit[c].addr))) begin
          recon_owed[c][0].members++;
          recon_member_reads++;
          recon_reads_since_write++;
        end
        recon_owed[c][0].left--;
        if (recon_owed[c][0].left == 0) begin
          if (recon_owed[c][0].first_read) recon_read_done(c, recon_owed[c][0]);
          void'(recon_owed[c].pop_front());
        end
      end
    end
    if (m_axi_par_req.aw_valid && m_axi_par_rsp.aw_ready && m_axi_par_req.aw.id == ParIdWidth'(ParIdRebuildWrite)) begin
      automatic longint unsigned addr = longint'(m_axi_par_req.aw.addr);
      recon_writes++;
      recon_reads_per_write.push_back(recon_reads_since_write);
      recon_reads_since_write = 0;
      if (addr[11:0] != 0) tb_error($sformatf("rebuilt unit written at %h, not 4 KiB aligned", addr));
      if (!is_host_buffer(addr) && !is_gc_buffer(addr))
        tb_error($sformatf("rebuilt unit written at %h, outside the host and GC buffers", addr));
    end
  end
end

// Power-fail programs seen on the die ports
longint unsigned pf_edge_cycle;
bit              pf_raised;
int unsigned     pf_programs;
longint unsigned pf_last_unit_cycle;
int unsigned     pf_late_programs;
die_req_t        pf_headers[$];
int unsigned     pf_header_ch[$];
die_unit_t       pf_units[$];

// Unit beats owed per channel, in header order: count and whether the program is a power-fail one
int unsigned     pf_owed_beats[MaxChannels][$];
bit              pf_owed_pf[MaxChannels][$];
logic [MaxChannels-1:0] pf_req_wait_q;

always @(posedge clk) begin
  if (!hif.rst_n) begin
    for (int c = 0; c < MaxChannels; c++) begin
      pf_owed_beats[c].delete();
      pf_owed_pf[c].delete();
    end
    pf_req_wait_q <= '0;
  end else begin
    for (int c = 0; c < MaxChannels; c++) begin
      // A program header first offered after the synchronizer delay must be a power-fail one
      if (pf_raised && die_req_valid[c] && !pf_req_wait_q[c] && die_req[c].op == DieProgram && !die_req[c].pf &&
          cycle > pf_edge_cycle + 3) begin
        pf_late_programs++;
        tb_error($sformatf("ch%0d: program to block %0d page %0d offered %0d cycles after pwr_fail_i", c,
                           die_req[c].block, die_req[c].page, cycle - pf_edge_cycle));
      end
      if (die_req_valid[c] && die_req_ready[c]) begin
        if (die_req[c].pf) begin
          pf_programs++;
          pf_headers.push_back(die_req[c]);
          pf_header_ch.push_back(c);
          pf_units.push_back(die_req[c].first);
          if (die_req[c].count <= 1) pf_last_unit_cycle = cycle;
        end
        if (die_req[c].count > 1) begin
          pf_owed_beats[c].push_back(die_req[c].count - 1);
          pf_owed_pf[c].push_back(die_req[c].pf);
        end
      end
      if (die_unit_valid[c] && die_unit_ready[c] && pf_owed_beats[c].size() != 0) begin
        if (pf_owed_pf[c][0]) begin
          pf_units.push_back(die_unit[c]);
          if (pf_owed_beats[c][0] == 1) pf_last_unit_cycle = cycle;
        end
        pf_owed_beats[c][0]--;
        if (pf_owed_beats[c][0] == 0) begin
          void'(pf_owed_beats[c].pop_front());
          void'(pf_owed_pf[c].pop_front());
        end
      end
    end
    pf_req_wait_q <= die_req_valid & ~die_req_ready;
  end
end

// Metadata units by kind (journal, checkpoint, pad) and erases in the
// metadata range, counted for the checkpoint tests
int     ckpt_meta_lo = -1;
int     ckpt_meta_hi = -1;
longint ckpt_meta_units[3];
longint ckpt_meta_erases;

function automatic bit ckpt_meta_block(int block);
  return block >= ckpt_meta_lo && block <= ckpt_meta_hi;
endfunction

// Journal and checkpoint units with their cycle, kept while metadata_watch is set
bit              metadata_watch;
oob_t            metadata_oob[$];
longint unsigned metadata_cycle[$];

// GC copies, host reads, programs and erases per superblock, for the GC tests

typedef struct {
  die_req_t hdr;
  int left;
} port_wait_t;

bit              port_check;  // the GC tests enforce the erase and victim rules below
port_wait_t      port_units[MaxChannels][$];  // operations waiting for their unit beats
die_op_e         port_tag_op[MaxChannels][1 << DieTagWidth];
int              port_tag_block[MaxChannels][1 << DieTagWidth];
bit              port_tag_host[MaxChannels][1 << DieTagWidth];
int              port_tag_copies[MaxChannels][1 << DieTagWidth][$];  // source superblock of each GC copy
int              port_copies_out[int];  // source superblock -> GC copies programmed, not answered
int              port_reads_out[int];  // superblock -> host READs accepted, not answered
int              port_programs_out[int];  // superblock -> PROGRAMs accepted, not answered
longint unsigned port_copy_cycle[int];  // map index -> last unit beat of a GC copy
int unsigned     port_copy_ppa[int];  // map index -> PPA of that copy
longint unsigned port_gc_read_cycle[int unsigned];  // source PPA -> GC read request
longint unsigned port_read_rsp_cycle[int];  // superblock -> last host READ answer
longint unsigned port_copy_rsp_cycle[int];  // source superblock -> last answer of a program with its copies
longint unsigned port_erase_cycle[int];  // superblock -> first ERASE header since the last clear
longint unsigned port_program_rsp_cycle[int];  // superblock -> last PROGRAM answer
int              port_placed[int];  // superblock -> data and pad units programmed into it
longint unsigned port_durable_at_erase[int];

function automatic void port_clear();
  foreach (port_units[c]) port_units[c].delete();
  foreach (port_tag_copies[c, t]) port_tag_copies[c][t].delete();
  port_copies_out.delete();
  port_reads_out.delete();
  port_programs_out.delete();
  port_copy_cycle.delete();
  port_copy_ppa.delete();
  port_gc_read_cycle.delete();
  port_read_rsp_cycle.delete();
  port_copy_rsp_cycle.delete();
  port_erase_cycle.delete();
  port_program_rsp_cycle.delete();
  port_placed.delete();
  port_durable_at_erase.delete();
endfunction

function automatic int port_count(ref int counts[int], input int key);
  return counts.exists(key) ? counts[key] : 0;
endfunction

function automatic void port_unit(int c, die_req_t h, die_unit_t u);
  int unsigned ppa = make_ppa(int'(h.block), int'(h.page), c, int'(h.die), int'(u.plane), int'(u.unit));
  longint unsigned addr = longint'(u.addr);
  if (h.op == DieProgram && ckpt_meta_block(int'(h.block)))
    ckpt_meta_units[u.oob.kind == OobJournal ? 0 : u.oob.kind == OobPad ? 2 : 1]++;
  if (metadata_watch && h.op == DieProgram && !h.pf && u.oob.kind >= OobJournal) begin
    metadata_oob.push_back(u.oob);
    metadata_cycle.push_back(cycle);
  end
  if (h.op == DieProgram && u.oob.kind == OobGc) begin
    int map_idx = int'(u.oob.word);
    port_placed[int'(h.block)] = port_count(port_placed, int'(h.block)) + 1;
    port_copy_cycle[map_idx] = cycle;
    port_copy_ppa[map_idx] = ppa;
    if (gc_src_of_addr.exists(addr)) begin
      int src = int'(gc_src_of_addr[addr] >> 19);
      port_tag_copies[c][h.tag].push_back(src);
      port_copies_out[src] = port_count(port_copies_out, src) + 1;
    end
  end else if (h.op == DieProgram && u.oob.kind != OobParity) begin
    port_placed[int'(h.block)] = port_count(port_placed, int'(h.block)) + 1;
  end else if (h.op == DieRead && is_gc_buffer(addr) && !h.oob_only) begin
    port_gc_read_cycle[ppa] = cycle;
  end
endfunction

function automatic void port_header(int c, die_req_t h);
  int block = int'(h.block);
  port_tag_op[c][h.tag] = h.op;
  port_tag_block[c][h.tag] = block;
  port_tag_host[c][h.tag] = h.op == DieRead && is_host_buffer(longint'(h.first.addr));
  port_tag_copies[c][h.tag].delete();
  if (h.count != 0) port_unit(c, h, h.first);
  if (h.count > 1) port_units[c].push_back('{h, int'(h.count) - 1});
  if (h.op == DieProgram) port_programs_out[block] = port_count(port_programs_out, block) + 1;
  if (h.op == DieErase && ckpt_meta_block(block)) ckpt_meta_erases++;
  if (port_tag_host[c][h.tag]) port_reads_out[block] = port_count(port_reads_out, block) + 1;
  if (!port_check || !is_data_block(block)) return;

  // A victim has no program outstanding when GC first touches it
  if (h.op == DieRead && is_gc_buffer(longint'(h.first.addr)) && port_count(port_programs_out, block) != 0)
    tb_error($sformatf("ch%0d die%0d: GC read of superblock %0d while %0d programs into it are outstanding", c, h.die,
                       block, port_count(port_programs_out, block)));

  // The erase gate: no relocation from the victim and no host read of it still open
  if (h.op == DieErase) begin
    port_placed.delete(block);
    if (!port_erase_cycle.exists(block)) begin
      port_erase_cycle[block] = cycle;
      port_durable_at_erase[block] = tb_jrnl_durable;
    end
    if (port_count(port_copies_out, block) != 0)
      tb_error($sformatf("ch%0d die%0d: erase of superblock %0d while %0d GC copies from it wait for their program", c,
                         h.die, block, port_count(port_copies_out, block)));
    if (port_count(port_reads_out, block) != 0)
      tb_error($sformatf("ch%0d die%0d: erase of superblock %0d while %0d host READs of it are outstanding", c, h.die,
                         block, port_count(port_reads_out, block)));
    if (mdl_sbt_zero_seq(block) != 0 && tb_jrnl_durable <= unsigned'(mdl_sbt_zero_seq(block)))
      tb_error($sformatf("ch%0d die%0d: erase of superblock %0d with the durable pointer at %0d, not past record %0d that emptied it",
                         c, h.die, block, tb_jrnl_durable, mdl_sbt_zero_seq(block)));
  end
endfunction

function automatic void port_response(int c, die_rsp_t r);
  int block = port_tag_block[c][r.tag];
  if (port_tag_op[c][r.tag] == DieProgram) begin
    port_programs_out[block] = port_count(port_programs_out, block) - 1;
    port_program_rsp_cycle[block] = cycle;
    foreach (port_tag_copies[c][r.tag][i]) begin
      int src = port_tag_copies[c][r.tag][i];
      port_copies_out[src] = port_count(port_copies_out, src) - 1;
      port_copy_rsp_cycle[src] = cycle;
    end
    port_tag_copies[c][r.tag].delete();
  end
  if (port_tag_op[c][r.tag] == DieRead && port_tag_host[c][r.tag]) begin
    port_reads_out[block] = port_count(port_reads_out, block) - 1;
    port_read_rsp_cycle[block] = cycle;
  end
endfunction

// Headers go before answers in one cycle, so an answer never excuses a header of the same edge
always @(posedge clk) begin
  if (!hif.rst_n) begin
    port_clear();
  end else begin
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) port_header(c, die_req[c]);
      if (die_unit_valid[c] && die_unit_ready[c] && port_units[c].size() != 0) begin
        port_unit(c, port_units[c][0].hdr, die_unit[c]);
        port_units[c][0].left--;
        if (port_units[c][0].left == 0) void'(port_units[c].pop_front());
      end
    end
    for (int c = 0; c < MaxChannels; c++) if (die_rsp_valid[c] && die_rsp_ready[c]) port_response(c, die_rsp[c]);
  end
end
// End of a mount: the interrupt line marks the cycle in which MOUNT_DONE is set
bit              mount_irq_armed;
longint unsigned mount_ready_cycle;

always @(posedge clk)
  if (mount_irq_armed && hif.rst_n && hif.irq) begin
    mount_ready_cycle = cycle;
    mount_irq_armed = 0;
  end

// Outstanding m_axi bursts per client, from the AW or AR handshake to the B beat
// or the last R beat. The specification allows each client 16 of each.
localparam int unsigned AxiClientLimit = 16;
int unsigned axi_wr_out[NumAxiClients];
int unsigned axi_rd_out[NumAxiClients];
int unsigned axi_wr_peak[NumAxiClients];
int unsigned axi_rd_peak[NumAxiClients];

always @(posedge clk) begin
  if (!hif.rst_n) begin
    axi_wr_out = '{default: 0};
    axi_rd_out = '{default: 0};
  end else begin
    automatic int aw_client = int'(m_axi_req.aw.id[AxiIdWidth-1-:AxiClientIdWidth]);
    automatic int b_client = int'(m_axi_rsp.b.id[AxiIdWidth-1-:AxiClientIdWidth]);
    automatic int ar_client = int'(m_axi_req.ar.id[AxiIdWidth-1-:AxiClientIdWidth]);
    automatic int r_client = int'(m_axi_rsp.r.id[AxiIdWidth-1-:AxiClientIdWidth]);
    if (m_axi_req.aw_valid && m_axi_rsp.aw_ready) axi_wr_out[aw_client]++;
    if (m_axi_rsp.b_valid && m_axi_req.b_ready && axi_wr_out[b_client] != 0) axi_wr_out[b_client]--;
    if (m_axi_req.ar_valid && m_axi_rsp.ar_ready) axi_rd_out[ar_client]++;
    if (m_axi_rsp.r_valid && m_axi_req.r_ready && m_axi_rsp.r.last && axi_rd_out[r_client] != 0)
      axi_rd_out[r_client]--;
    for (int k = 0; k < NumAxiClients; k++) begin
      if (axi_wr_out[k] > axi_wr_peak[k]) axi_wr_peak[k] = axi_wr_out[k];
      if (axi_rd_out[k] > axi_rd_peak[k]) axi_rd_peak[k] = axi_rd_out[k];
    end
  end
end

for (genvar k = 0; k < NumAxiClients; k++) begin : g_axi_client
  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (!hif.rst_n) axi_wr_out[k] <= AxiClientLimit)
  else tb_error($sformatf("m_axi client %0d has %0d writes outstanding, the limit is %0d", k,
                          $sampled(axi_wr_out[k]), AxiClientLimit));

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!hif.rst_n) axi_rd_out[k] <= AxiClientLimit)
  else tb_error($sformatf("m_axi client %0d has %0d reads outstanding, the limit is %0d", k,
                          $sampled(axi_rd_out[k]), AxiClientLimit));
end

// Erase headers first offered once the warning has passed the synchronizer
int unsigned pf_late_erases;

always @(posedge clk) begin
  if (hif.rst_n && pf_raised)
    for (int c = 0; c < MaxChannels; c++)
      if (die_req_valid[c] && !pf_req_wait_q[c] && die_req[c].op == DieErase && cycle > pf_edge_cycle + 3) begin
        pf_late_erases++;
        tb_rule("pf_erase", $sformatf("ch%0d die%0d: erase of block %0d offered %0d cycles after pwr_fail_i", c,
                                      die_req[c].die, die_req[c].block, cycle - pf_edge_cycle));
      end
end

// Blocks whose program failed since the last reset, and programs later
// offered to them. A header offered within ProgFailReact cycles of the
// failure's response handshake is let through as already on its way.
localparam longint unsigned ProgFailReact = 3;

typedef struct {
  int              ch;
  int              die;
  int              block;
  logic [1:0]      mask;
  longint unsigned cycle;
} failed_prog_t;

failed_prog_t failed_progs[$];
die_req_t     fail_tag_hdr[MaxChannels][1 << DieTagWidth];
int unsigned  progs_after_fail;

always @(posedge clk) begin
  if (!hif.rst_n) begin
    failed_progs.delete();
  end else begin
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && !pf_req_wait_q[c] && die_req[c].op == DieProgram)
        foreach (failed_progs[i])
          if (failed_progs[i].ch == c && failed_progs[i].die == int'(die_req[c].die) &&
              failed_progs[i].block == int'(die_req[c].block) && (failed_progs[i].mask & die_req[c].plane_mask) != 0 &&
              cycle > failed_progs[i].cycle + ProgFailReact) begin
            progs_after_fail++;
            tb_rule("prog_after_fail", $sformatf("ch%0d die%0d: program to block %0d page %0d mask %b offered %0d cycles after its program failed",
                                                 c, die_req[c].die, die_req[c].block, die_req[c].page,
                                                 die_req[c].plane_mask, cycle - failed_progs[i].cycle));
          end
      if (die_req_valid[c] && die_req_ready[c]) fail_tag_hdr[c][die_req[c].tag] = die_req[c];
      if (die_rsp_valid[c] && die_rsp_ready[c] && die_rsp[c].status == DieProgFail &&
          fail_tag_hdr[c][die_rsp[c].tag].op == DieProgram)
        failed_progs.push_back('{c, int'(fail_tag_hdr[c][die_rsp[c].tag].die), int'(fail_tag_hdr[c][die_rsp[c].tag].block),
                                 fail_tag_hdr[c][die_rsp[c].tag].plane_mask, cycle});
    end
  end
end

// Checkpoint pace: cycles of each step of the item sequencer and of each copy
// buffer, summed over the items, for the checkpoint tests' reports
localparam int CkptSteps = 8;
longint ckpt_step_cycles[CkptSteps];  // idle free, idle no credit, idle buffer busy, quiet, clean, copy, end quiet, queue
longint ckpt_buf_cycles[3];  // waiting for JRNL_DURABLE, waiting for the stream, programming
longint ckpt_items_started;
longint ckpt_table_items;
longint ckpt_event_owed_cycles;  // table label waiting for an owed table write
longint ckpt_event_held_cycles;  // superblock event record held at the journal
longint ckpt_items_done;
longint ckpt_first_start;
longint ckpt_last_done;

function automatic void ckpt_pace_clear();
  foreach (ckpt_step_cycles[i]) ckpt_step_cycles[i] = 0;
  foreach (ckpt_buf_cycles[i]) ckpt_buf_cycles[i] = 0;
  ckpt_items_started = 0;
  ckpt_items_done = 0;
  ckpt_table_items = 0;
  ckpt_event_owed_cycles = 0;
  ckpt_event_held_cycles = 0;
  ckpt_first_start = -1;
  ckpt_last_done = 0;
  foreach (ckpt_meta_units[i]) ckpt_meta_units[i] = 0;
  ckpt_meta_erases = 0;
endfunction

string ckpt_pace_name = "";

initial ckpt_pace_clear();

// Report at the end of the run, so that a stopped run still gives its pace
final if (ckpt_pace_name != "") ckpt_pace_report(ckpt_pace_name);

// Report the cost of the superblock event hold wherever events met a table item
final if (ckpt_event_owed_cycles + ckpt_event_held_cycles != 0)
  $display("MEASURE %s: %0d superblock table items, label wait for owed table writes %0.1f cycles and superblock event records held %0.0f cycles an item",
           test_name, ckpt_table_items, real'(ckpt_event_owed_cycles) / real'(ckpt_table_items),
           real'(ckpt_event_held_cycles) / real'(ckpt_table_items));

`ifndef MW_NETLIST
always @(posedge clk) begin
  if (hif.rst_n && u_dut.u_jrnl.u_meta.u_ckpt.enable_i) begin
    int step;
    step = int'(u_dut.u_jrnl.u_meta.u_ckpt.step_q);
    if (step == 0) begin
      if (u_dut.u_jrnl.u_meta.u_ckpt.start) begin
        ckpt_items_started++;
        if (u_dut.u_jrnl.u_meta.u_ckpt.kind == CkptSbt) ckpt_table_items++;
        if (ckpt_first_start < 0) ckpt_first_start = longint'(cycle);
      end
      if (u_dut.u_jrnl.u_meta.u_ckpt.buf_state_q[u_dut.u_jrnl.u_meta.u_ckpt.alloc_ptr_q] != 0)
        ckpt_step_cycles[2]++;
      else if (u_dut.u_jrnl.u_meta.u_ckpt.credit_q == 0 && !u_dut.u_jrnl.u_meta.u_ckpt.eager_i)
        ckpt_step_cycles[1]++;
      else ckpt_step_cycles[0]++;
    end else if (step == 1) ckpt_step_cycles[u_dut.u_jrnl.u_meta.u_ckpt.second_quiet_q ? 6 : 3]++;
    else if (step == 2 || step == 3) ckpt_step_cycles[4]++;
    else if (step == 4) ckpt_step_cycles[5]++;
    else ckpt_step_cycles[7]++;
    if (step == 1 && u_dut.u_jrnl.u_meta.u_ckpt.event_hold_q && u_dut.u_jrnl.u_meta.u_ckpt.event_owed_i)
      ckpt_event_owed_cycles++;
    if ((u_dut.u_jrnl.jrec_valid_i & u_dut.u_jrnl.event_gate) != '0) ckpt_event_held_cycles++;
    for (int b = 0; b < 4; b++) begin
      if (u_dut.u_jrnl.u_meta.u_ckpt.buf_state_q[b] == 1)
        ckpt_buf_cycles[seq_reached(u_dut.u_jrnl.u_meta.u_ckpt.durable_i, u_dut.u_jrnl.u_meta.u_ckpt.buf_end_q[b]) ? 1 : 0]++;
      else if (u_dut.u_jrnl.u_meta.u_ckpt.buf_state_q[b] == 2) ckpt_buf_cycles[2]++;
    end
    if (u_dut.u_jrnl.u_meta.u_ckpt.ckpt_done && u_dut.u_jrnl.u_meta.meta_done_i.ok) begin
      ckpt_items_done++;
      ckpt_last_done = longint'(cycle);
    end
  end
end
`endif

function automatic void ckpt_pace_report(string name);
  string names[CkptSteps] = '{"idle with credit", "idle without credit", "idle for a copy buffer", "hold before J",
                              "CLEAN", "copy", "hold before E", "queue"};
  string buf_names[3] = '{"wait for JRNL_DURABLE", "wait for the stream", "program"};
  real per_item;
  if (ckpt_items_done == 0) begin
    tb_note($sformatf("%s: no checkpoint item programmed", name));
    return;
  end
  per_item = real'(ckpt_last_done - ckpt_first_start) / real'(ckpt_items_done);
  $display("MEASURE %s: checkpoint %0d items started, %0d programmed in %0d cycles, one per %0.0f cycles", name,
           ckpt_items_started, ckpt_items_done, ckpt_last_done - ckpt_first_start, per_item);
  for (int i = 0; i < CkptSteps; i++)
    $display("MEASURE %s: checkpoint sequencer %s %0.0f cycles an item", name, names[i],
             real'(ckpt_step_cycles[i]) / real'(ckpt_items_started));
  for (int i = 0; i < 3; i++)
    $display("MEASURE %s: checkpoint copy %s %0.0f cycles an item", name, buf_names[i],
             real'(ckpt_buf_cycles[i]) / real'(ckpt_items_done));
  if (ckpt_meta_lo >= 0)
    $display("MEASURE %s: metadata range %0d journal, %0d checkpoint and %0d pad units programmed, %0d erases", name,
             ckpt_meta_units[0], ckpt_meta_units[1], ckpt_meta_units[2], ckpt_meta_erases);
endfunction
