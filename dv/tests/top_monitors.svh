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
    for (int i = 0; i < NumMapcClients; i++)
      if (u_dut.mapc_req_valid[i] && u_dut.mapc_req_ready[i] && u_dut.mapc_req[i].op != MapcClean)
        mdl_stat_event(MdlEvMapcRequest, i);
    if (m_axi_req.ar_valid && m_axi_rsp.ar_ready
        && m_axi_req.ar.id[AxiIdWidth-1-:AxiClientIdWidth] == AxiClientIdWidth'(AxiClientMapc))
      mdl_stat_event(MdlEvMapcFill, 0);
  end
end

// Reconstruction at the ports: member reads into the rebuild buffers and
// rebuilt-unit writes on m_axi_par
localparam longint unsigned RebuildBufferBase = ScratchBase + 64'h30_0000;
localparam longint unsigned RebuildBufferEnd = RebuildBufferBase + 8 * 4096;
localparam int unsigned ParIdRebuildWrite = 3;

int recon_member_reads;
int recon_writes;

always @(posedge clk) begin
  if (hif.rst_n) begin
    for (int c = 0; c < MaxChannels; c++)
      if (die_req_valid[c] && die_req_ready[c] && die_req[c].op == DieRead && die_req[c].retry == 0
          && longint'(die_req[c].first.addr) >= RebuildBufferBase && longint'(die_req[c].first.addr) < RebuildBufferEnd) begin
        recon_member_reads++;
        if (die_req[c].count != 1) tb_error($sformatf("ch%0d: member read of %0d units", c, die_req[c].count));
      end
    if (m_axi_par_req.aw_valid && m_axi_par_rsp.aw_ready && m_axi_par_req.aw.id == ParIdWidth'(ParIdRebuildWrite)) begin
      automatic longint unsigned addr = longint'(m_axi_par_req.aw.addr);
      recon_writes++;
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
