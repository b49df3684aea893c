// Parity unit testbench

module tb_par;
  import mw_pkg::*;

  localparam int unsigned Beats = UnitBytes / (ParDataWidth / 8);
  localparam int unsigned Rounds = 90;
  localparam int unsigned ResetRound = 40;
  localparam int unsigned RebuildCount = 60;
  localparam int unsigned OpenCount = 56;
  localparam logic [AddrWidth-1:0] ScratchBase = 40'h10_0000_0000;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  par_src_t                 src;
  logic                     src_valid;
  logic                     src_ready;
  logic                     src_done_valid;
  logic [ProgSlotWidth-1:0] src_done_slot;
  par_close_t               close;
  logic                     close_valid;
  logic                     close_ready;
  par_close_done_t          close_done;
  logic                     close_done_valid;
  par_req_t                 axi_req;
  par_rsp_t                 axi_rsp;
  rd_done_t                 fail;
  logic                     fail_valid;
  logic                     fail_ready;
  logic                     mask_req_valid;
  logic [SbWidth-1:0]       mask_req_sb;
  logic                     mask_req_ready;
  logic                     mask_rsp_valid;
  logic [MaxMembers-1:0]    mask_rsp;
  rd_req_t                  member_rd;
  logic                     member_rd_valid;
  logic                     member_rd_ready;
  rd_done_t                 member_done;
  logic                     member_done_valid;
  rd_done_t                 rebuilt;
  logic                     rebuilt_valid;

  mw_par u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .src_i              (src),
    .src_valid_i        (src_valid),
    .src_ready_o        (src_ready),
    .src_done_valid_o   (src_done_valid),
    .src_done_slot_o    (src_done_slot),
    .close_i            (close),
    .close_valid_i      (close_valid),
    .close_ready_o      (close_ready),
    .close_done_o       (close_done),
    .close_done_valid_o (close_done_valid),
    .fail_i             (fail),
    .fail_valid_i       (fail_valid),
    .fail_ready_o       (fail_ready),
    .mask_req_valid_o   (mask_req_valid),
    .mask_req_sb_o      (mask_req_sb),
    .mask_req_ready_i   (mask_req_ready),
    .mask_rsp_valid_i   (mask_rsp_valid),
    .mask_rsp_i         (mask_rsp),
    .rd_req_o           (member_rd),
    .rd_req_valid_o     (member_rd_valid),
    .rd_req_ready_i     (member_rd_ready),
    .member_done_i      (member_done),
    .member_done_valid_i(member_done_valid),
    .rebuilt_o          (rebuilt),
    .rebuilt_valid_o    (rebuilt_valid),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Source contents are a fixed function of the beat address
  function automatic logic [ParDataWidth-1:0] source_beat(input longint unsigned beat_addr);
    logic [ParDataWidth-1:0] value;
    for (int w = 0; w < ParDataWidth / 32; w++) begin
      value[w*32+:32] = 32'(beat_addr * 64'h9E37_79B1) ^ 32'(w * 32'h85EB_CA77) ^
                        32'(beat_addr >> 7);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model on the 256-bit master
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned         addr;
    int                      len;
    longint unsigned         due;
    logic [ParIdWidth-1:0]   id;
  } burst_t;

  logic [ParDataWidth-1:0] mem [longint unsigned];
  burst_t ar_queue [$];
  burst_t aw_queue [$];
  burst_t b_due [$];
  int r_beat;
  bit r_taken;
  int w_beat;
  int reads_outstanding_max;

  function automatic logic [ParDataWidth-1:0] mem_read(input longint unsigned beat_addr);
    if (mem.exists(beat_addr)) begin
      return mem[beat_addr];
    end
    return source_beat(beat_addr);
  endfunction

  task automatic dram_clear();
    ar_queue.delete();
    aw_queue.delete();
    b_due.delete();
    r_beat = 0;
    w_beat = 0;
  endtask

  // Accept requests and data at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        if (32'(axi_req.ar.addr[11:0]) + (32'(axi_req.ar.len) + 1) * 32 > 4096) begin
          $fatal(1, "read burst crosses 4 KiB at %h len %0d", axi_req.ar.addr, axi_req.ar.len);
        end
        if (axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstIncr) begin
          $fatal(1, "read burst size or type wrong");
        end
        b.addr = longint'(axi_req.ar.addr);
        b.len = int'(axi_req.ar.len);
        b.due = cycle + 5 + longint'($urandom_range(0, 40));
        b.id = axi_req.ar.id;
        ar_queue.push_back(b);
        if (ar_queue.size() > reads_outstanding_max) begin
          reads_outstanding_max = ar_queue.size();
        end
      end
      r_taken = axi_rsp.r_valid && axi_req.r_ready;
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (r_beat == ar_queue[0].len) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        if (32'(axi_req.aw.addr[11:0]) + (32'(axi_req.aw.len) + 1) * 32 > 4096) begin
          $fatal(1, "write burst crosses 4 KiB");
        end
        b.addr = longint'(axi_req.aw.addr);
        b.len = int'(axi_req.aw.len);
        b.due = 0;
        b.id = axi_req.aw.id;
        aw_queue.push_back(b);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          $fatal(1, "write data ahead of its address");
        end
        if (axi_req.w.strb != '1) begin
          $fatal(1, "partial write strobe");
        end
        mem[(aw_queue[0].addr >> 5) + longint'(w_beat)] = axi_req.w.data;
        if ((w_beat == aw_queue[0].len) != axi_req.w.last) begin
          $fatal(1, "write last flag wrong at beat %0d", w_beat);
        end
        if (w_beat == aw_queue[0].len) begin
          burst_t done_burst;
          done_burst = aw_queue.pop_front();
          done_burst.due = cycle + 3 + longint'($urandom_range(0, 30));
          b_due.push_back(done_burst);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_due.pop_front());
      end
    end
  end

  // Drive responses between edges with random stalls
  always @(negedge clk) begin
    axi_rsp.ar_ready = ($urandom_range(0, 3) != 0);
    axi_rsp.aw_ready = ($urandom_range(0, 3) != 0);
    axi_rsp.w_ready = ($urandom_range(0, 4) != 0);
    axi_rsp.ar_ready = axi_rsp.ar_ready && rst_n;
    // Hold a beat that was not taken at the last edge
    if (!(axi_rsp.r_valid && !r_taken)) begin
      axi_rsp.r_valid = rst_n && (ar_queue.size() != 0) && (ar_queue[0].due <= cycle) &&
                        ($urandom_range(0, 7) != 0);
    end
    if (ar_queue.size() != 0) begin
      axi_rsp.r.id = ar_queue[0].id;
      axi_rsp.r.data = mem_read((ar_queue[0].addr >> 5) + longint'(r_beat));
      axi_rsp.r.resp = AxiRespOkay;
      axi_rsp.r.last = (r_beat == ar_queue[0].len);
    end
    axi_rsp.b_valid = rst_n && (b_due.size() != 0) && (b_due[0].due <= cycle);
    axi_rsp.b.id = (b_due.size() != 0) ? b_due[0].id : '0;
    axi_rsp.b.resp = AxiRespOkay;
  end

  // Check that the master takes nothing in reset and is ready from the second edge after it
  int edges_out_of_reset;
  always @(posedge clk) begin
    edges_out_of_reset <= rst_n ? edges_out_of_reset + 1 : 0;
  end

  always @(negedge clk) begin
    if (!rst_n && edges_out_of_reset == 0 &&
        (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready ||
         axi_req.b_ready)) begin
      $fatal(1, "m_axi_par valid or ready high in reset");
    end
    if (rst_n && edges_out_of_reset >= 2 && !axi_req.b_ready) begin
      $fatal(1, "m_axi_par b_ready low after reset");
    end
    if (rst_n && edges_out_of_reset == 2 && !axi_req.r_ready) begin
      $fatal(1, "m_axi_par r_ready low after reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference accumulators
  // ---------------------------------------------------------------------------

  logic [ParDataWidth-1:0] ref_data [NumAccumulators][UnitsPerPlanePage][Beats];
  oob_t                    ref_oob [NumAccumulators][UnitsPerPlanePage];
  bit                      ref_used [NumAccumulators][UnitsPerPlanePage];
  int                      slot_expect [NumProgSlots];
  int                      closes_done;
  int                      srcs_sent;
  bit                      acc_closing [NumAccumulators];
  logic [ProgSlotWidth-1:0] acc_close_slot [NumAccumulators];

  task automatic ref_clear();
    for (int a = 0; a < NumAccumulators; a++) begin
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        ref_used[a][u] = 1'b0;
        ref_oob[a][u] = '0;
      end
      acc_closing[a] = 1'b0;
    end
    for (int s = 0; s < NumProgSlots; s++) begin
      slot_expect[s] = 0;
    end
  endtask

  task automatic ref_add(input par_src_t s);
    longint unsigned base;
    base = longint'(s.addr) >> 5;
    for (int b = 0; b < Beats; b++) begin
      if (!ref_used[s.acc][s.position]) begin
        ref_data[s.acc][s.position][b] = source_beat(base + longint'(b));
      end else begin
        ref_data[s.acc][s.position][b] ^= source_beat(base + longint'(b));
      end
    end
    ref_oob[s.acc][s.position] = ref_used[s.acc][s.position] ?
                                 (ref_oob[s.acc][s.position] ^ s.oob) : s.oob;
    ref_used[s.acc][s.position] = 1'b1;
  endtask

  // Check source completions and parity pages
  always @(posedge clk) begin
    if (rst_n && src_done_valid) begin
      if (slot_expect[src_done_slot] == 0) begin
        $fatal(1, "unexpected src_done for slot %0d", src_done_slot);
      end
      slot_expect[src_done_slot]--;
    end
    if (rst_n && close_done_valid) begin
      int a;
      a = int'(close_done.acc);
      if (!acc_closing[a] || acc_close_slot[a] != close_done.slot) begin
        $fatal(1, "close_done for acc %0d slot %0d not expected", a, close_done.slot);
      end
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        oob_t expected_oob;
        longint unsigned base;
        expected_oob = ref_used[a][u] ? ref_oob[a][u] : '0;
        expected_oob.kind = OobParity;
        if (close_done.oob[u] != expected_oob) begin
          $fatal(1, "acc %0d position %0d OOB %h, expected %h", a, u, close_done.oob[u],
                 expected_oob);
        end
        base = (64'(ScratchBase) + 64'(ScratchParityOffset) +
                longint'(close_done.slot) * 16384 + longint'(u) * 4096) >> 5;
        for (int b = 0; b < Beats; b++) begin
          logic [ParDataWidth-1:0] expected_beat;
          expected_beat = ref_used[a][u] ? ref_data[a][u][b] : '0;
          if (!mem.exists(base + longint'(b)) || mem[base + longint'(b)] != expected_beat) begin
            $fatal(1, "acc %0d position %0d beat %0d of the parity page differs", a, u, b);
          end
        end
        ref_used[a][u] = 1'b0;
      end
      acc_closing[a] = 1'b0;
      closes_done++;
    end
  end


  // ---------------------------------------------------------------------------
  // Reconstruction: flash rows, die reads and the member mask
  // ---------------------------------------------------------------------------

  localparam int unsigned Channels = 2;
  localparam int unsigned DiesPerCh = 2;
  localparam int unsigned Planes = 2;
  localparam logic [AddrWidth-1:0] HostBase = 40'h20_0000_0000;

  // Superblocks 0 to 3 have every member, 4 to 7 lose member {ch1, die0, plane1}
  // and 8 to 11 lose the last die program, so their parity moves. Superblocks 12
  // to 15 were written with every member and have since lost their parity member,
  // and superblocks 16 to 19 hold the open rows.
  function automatic logic [MaxMembers-1:0] sb_mask(input int sb);
    logic [MaxMembers-1:0] mask;
    mask = written_mask(sb);
    if (sb >= 12 && sb < 16) begin
      mask[{3'd1, 2'd1, 1'b1}] = 1'b0;
    end
    return mask;
  endfunction

  function automatic logic [MaxMembers-1:0] written_mask(input int sb);
    logic [MaxMembers-1:0] mask;
    mask = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      int ch;
      int die;
      int plane;
      ch = m >> 3;
      die = (m >> 1) & 3;
      plane = m & 1;
      if (ch < Channels && die < DiesPerCh && plane < Planes) begin
        mask[m] = 1'b1;
      end
    end
    if (sb >= 4 && sb < 8) begin
      mask[{3'd1, 2'd0, 1'b1}] = 1'b0;
    end
    if (sb >= 8 && sb < 12) begin
      mask[{3'd1, 2'd1, 1'b0}] = 1'b0;
      mask[{3'd1, 2'd1, 1'b1}] = 1'b0;
    end
    // Members outside the geometry read as good to check that the unit drops them
    mask[{3'd4, 2'd0, 1'b0}] = 1'b1;
    return mask;
  endfunction

  function automatic bit in_geometry(input int member);
    return (member >> 3) < Channels && ((member >> 1) & 3) < DiesPerCh && (member & 1) < Planes;
  endfunction

  function automatic bit member_good(input int sb, input int member);
    return sb_mask(sb)[member] && in_geometry(member);
  endfunction

  function automatic bit member_written(input int sb, input int member);
    return written_mask(sb)[member] && in_geometry(member);
  endfunction

  // Parity member: last written member in stripe order (die, then channel, then plane)
  function automatic int parity_of(input int sb);
    int parity;
    parity = -1;
    for (int die = 0; die < DiesPerCh; die++) begin
      for (int ch = 0; ch < Channels; ch++) begin
        for (int plane = 0; plane < Planes; plane++) begin
          if (member_written(sb, (ch << 3) | (die << 1) | plane)) begin
            parity = (ch << 3) | (die << 1) | plane;
          end
        end
      end
    end
    return parity;
  endfunction

  function automatic longint unsigned unit_key(input int sb, input int page, input int member,
                                               input int unit);
    return (longint'(sb) << 24) | (longint'(page) << 10) | (longint'(member) << 2) |
           longint'(unit);
  endfunction

  function automatic logic [ParDataWidth-1:0] data_beat(input longint unsigned key, input int beat);
    return source_beat((key << 8) ^ longint'(beat) ^ 64'h5A5A_0000_0000);
  endfunction

  function automatic oob_t data_oob(input longint unsigned key);
    oob_t oob;
    oob = {$bits(oob_t){1'b0}};
    oob.kind = OobHost;
    oob.seq = WriteSeqWidth'(key * 64'h0123_4567);
    oob.aux = 16'((key >> 3) & 16'h000b);
    oob.word = 32'(key * 32'h9E37_79B9);
    return oob;
  endfunction

  // Pages 1024 and up of superblocks 0 to 3 hold padded die programs. Each die
  // program but the parity member's keeps its first 1 to 8 units (plane 0, then
  // plane 1) and is padded after them. Pad units hold arbitrary data and are not
  // in the parity.
  function automatic bit unit_is_pad(input int sb, input int page, input int member,
                                     input int unit);
    int ch;
    int die;
    int plane;
    int fill;
    if (sb >= 4 || page < 1024) begin
      return 1'b0;
    end
    ch = member >> 3;
    die = (member >> 1) & 3;
    plane = member & 1;
    if (ch == Channels - 1 && die == DiesPerCh - 1) begin
      return 1'b0;
    end
    fill = 1 + ((sb * 7 + page * 13 + ch * 5 + die * 3) % 8);
    return (plane * 4 + unit) >= fill;
  endfunction

  function automatic logic [ParDataWidth-1:0] pad_beat(input longint unsigned key, input int beat);
    return source_beat((key << 8) ^ longint'(beat) ^ 64'hA5A5_0000_0000) | 256'h1;
  endfunction

  function automatic oob_t pad_oob(input longint unsigned key);
    oob_t oob;
    oob = {$bits(oob_t){1'b0}};
    oob.kind = OobPad;
    oob.seq = WriteSeqWidth'(key * 64'h89AB_CDEF);
    oob.aux = 16'h0009;
    return oob;
  endfunction

  // Flash contents of a unit as stored, parity and pads included
  function automatic logic [ParDataWidth-1:0] flash_beat(input int sb, input int page,
                                                         input int member, input int unit,
                                                         input int beat);
    logic [ParDataWidth-1:0] value;
    if (unit_is_pad(sb, page, member, unit)) begin
      return pad_beat(unit_key(sb, page, member, unit), beat);
    end
    if (member != parity_of(sb)) begin
      return data_beat(unit_key(sb, page, member, unit), beat);
    end
    value = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      if (member_written(sb, m) && m != member && !unit_is_pad(sb, page, m, unit)) begin
        value ^= data_beat(unit_key(sb, page, m, unit), beat);
      end
    end
    return value;
  endfunction

  function automatic oob_t flash_oob(input int sb, input int page, input int member,
                                     input int unit);
    oob_t value;
    if (unit_is_pad(sb, page, member, unit)) begin
      return pad_oob(unit_key(sb, page, member, unit));
    end
    if (member != parity_of(sb)) begin
      return data_oob(unit_key(sb, page, member, unit));
    end
    value = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      if (member_written(sb, m) && m != member && !unit_is_pad(sb, page, m, unit)) begin
        value ^= data_oob(unit_key(sb, page, m, unit));
      end
    end
    value.kind = OobParity;
    return value;
  endfunction

  // Open rows sit in superblocks 16 to 19. Their data comes from the sources that
  // were sent to an accumulator, and a member page is on flash only once marked.
  localparam logic [AddrWidth-1:0] OpenBase = 40'h30_0000_0000;
  bit open_programmed [longint unsigned];
  bit open_allowed [longint unsigned];
  int open_fill [longint unsigned];

  // Units of an open member page at or past its fill are pads
  function automatic bit open_is_pad(input int sb, input int page, input int member, input int unit);
    longint unsigned key;
    key = unit_key(sb, page, member, 0);
    return open_fill.exists(key) && unit >= open_fill[key];
  endfunction

  function automatic logic [AddrWidth-1:0] open_addr(input int sb, input int page, input int member,
                                                     input int unit);
    return OpenBase + AddrWidth'((((sb - 16) * 2048 + page) * 64 + member) * 4 + unit) * 40'h1000;
  endfunction

  function automatic logic [ParDataWidth-1:0] open_beat(input int sb, input int page,
                                                        input int member, input int unit,
                                                        input int beat);
    return source_beat((longint'(open_addr(sb, page, member, unit)) >> 5) + longint'(beat));
  endfunction

  function automatic oob_t open_oob(input int sb, input int page, input int member, input int unit);
    oob_t oob;
    oob = data_oob(unit_key(sb, page, member, unit));
    oob.aux = '0;
    return oob;
  endfunction

  // Failure injection: uncorrectable members and rows whose parity is unwritten
  bit uncorr_unit [longint unsigned];
  bit blank_row [longint unsigned];

  typedef struct {
    rd_req_t         req;
    longint unsigned due;
  } die_read_t;

  die_read_t die_reads [$];
  int member_reads;
  int mask_pending;
  int mask_delay;
  logic [SbWidth-1:0] mask_sb_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      die_reads.delete();
      mask_pending = 0;
    end else begin
      if (member_rd_valid && member_rd_ready) begin
        die_read_t r;
        int member;
        member = int'({member_rd.ppa.ch, member_rd.ppa.die, member_rd.ppa.plane});
        if (member_rd.src != RdSrcPar || member_rd.oob_only) begin
          $fatal(1, "member read with the wrong source or OOB only");
        end
        if (!member_good(int'(member_rd.ppa.block), member)) begin
          $fatal(1, "member read of a bad or absent member %0d", member);
        end
        if (member_rd.ppa.block >= 16 &&
            !open_allowed.exists(unit_key(int'(member_rd.ppa.block), int'(member_rd.ppa.page), member, 0))) begin
          $fatal(1, "open row: read of member %0d, which has no source in the accumulator", member);
        end
        r.req = member_rd;
        r.due = cycle + 4 + longint'($urandom_range(0, 60));
        die_reads.push_back(r);
        member_reads++;
      end
      if (mask_req_valid && mask_req_ready) begin
        mask_pending = 1;
        mask_sb_q <= mask_req_sb;
        mask_delay = $urandom_range(1, 4);
      end else if (mask_pending != 0 && mask_delay > 0) begin
        mask_delay--;
      end
    end
  end

  // Complete one due die read a cycle, in any order, after landing its data
  always @(negedge clk) begin
    member_done_valid = 1'b0;
    member_done = '0;
    member_rd_ready = rst_n && ($urandom_range(0, 3) != 0);
    mask_req_ready = rst_n && (mask_pending == 0) && ($urandom_range(0, 2) != 0);
    mask_rsp_valid = 1'b0;
    mask_rsp = sb_mask(int'(mask_sb_q));
    if (rst_n && mask_pending != 0 && mask_delay == 0) begin
      mask_rsp_valid = 1'b1;
      mask_pending = 0;
    end
    if (rst_n && die_reads.size() != 0) begin
      int pick;
      pick = $urandom_range(0, die_reads.size() - 1);
      if (die_reads[pick].due <= cycle) begin
        rd_req_t req;
        int sb;
        int page;
        int member;
        int unit;
        longint unsigned key;
        req = die_reads[pick].req;
        die_reads.delete(pick);
        sb = int'(req.ppa.block);
        page = int'(req.ppa.page);
        member = int'({req.ppa.ch, req.ppa.die, req.ppa.plane});
        unit = int'(req.ppa.unit);
        key = unit_key(sb, page, member, unit);
        member_done_valid = 1'b1;
        member_done.src = RdSrcPar;
        member_done.tag = req.tag;
        member_done.ppa = req.ppa;
        member_done.addr = req.addr;
        if (uncorr_unit.exists(key)) begin
          member_done.err = 1'b1;
          member_done.oob = {$urandom(), $urandom(), $urandom(), $urandom()};
        end else if (sb >= 16) begin
          // An open row's member page holds its source data once programmed, else reads erased
          if (open_programmed.exists(unit_key(sb, page, member, 0)) &&
              open_is_pad(sb, page, member, unit)) begin
            member_done.oob = pad_oob(key);
            for (int b = 0; b < Beats; b++) begin
              mem[(longint'(req.addr) >> 5) + longint'(b)] = pad_beat(key, b);
            end
          end else if (open_programmed.exists(unit_key(sb, page, member, 0))) begin
            member_done.oob = open_oob(sb, page, member, unit);
            for (int b = 0; b < Beats; b++) begin
              mem[(longint'(req.addr) >> 5) + longint'(b)] = open_beat(sb, page, member, unit, b);
            end
          end else begin
            member_done.oob = '0;
            for (int b = 0; b < Beats; b++) begin
              mem[(longint'(req.addr) >> 5) + longint'(b)] = '1;
            end
          end
        end else if (member == parity_of(sb) && blank_row.exists(unit_key(sb, page, 0, 0))) begin
          member_done.oob = '0;
          for (int b = 0; b < Beats; b++) begin
            mem[(longint'(req.addr) >> 5) + longint'(b)] = '1;
          end
        end else begin
          member_done.oob = flash_oob(sb, page, member, unit);
          for (int b = 0; b < Beats; b++) begin
            mem[(longint'(req.addr) >> 5) + longint'(b)] = flash_beat(sb, page, member, unit, b);
          end
        end
      end
    end
  end

  // Expected outcomes of the failed units in flight, by tag
  typedef struct {
    rd_done_t        fail;
    bit              expect_err;
    int              member;
    bit              open;
    bit              padded;
  } rebuild_t;

  rebuild_t rebuild_pending [int];
  int rebuilds_sent;
  int rebuilds_ok;
  int rebuilds_err;
  int rebuild_tag;
  int open_ok;
  int open_err;
  int open_expect_ok;
  int padded_ok;

  always @(posedge clk) begin
    if (rst_n && rebuilt_valid) begin
      rebuild_t e;
      int sb;
      int page;
      int unit;
      longint unsigned key;
      if (!rebuild_pending.exists(int'(rebuilt.tag))) begin
        $fatal(1, "rebuilt unit with unknown tag %0d", rebuilt.tag);
      end
      e = rebuild_pending[int'(rebuilt.tag)];
      rebuild_pending.delete(int'(rebuilt.tag));
      if (rebuilt.src != e.fail.src || rebuilt.ppa != e.fail.ppa || rebuilt.addr != e.fail.addr) begin
        $fatal(1, "rebuilt unit tag %0d carries the wrong request fields", rebuilt.tag);
      end
      if (rebuilt.err != e.expect_err) begin
        $fatal(1, "rebuild of tag %0d member %0d: err %0b, expected %0b", rebuilt.tag, e.member,
               rebuilt.err, e.expect_err);
      end
      sb = int'(e.fail.ppa.block);
      page = int'(e.fail.ppa.page);
      unit = int'(e.fail.ppa.unit);
      key = unit_key(sb, page, e.member, unit);
      if (!e.expect_err && e.open) begin
        if (rebuilt.oob != open_oob(sb, page, e.member, unit)) begin
          $fatal(1, "open row: rebuilt OOB %h, expected %h", rebuilt.oob,
                 open_oob(sb, page, e.member, unit));
        end
        for (int b = 0; b < Beats; b++) begin
          longint unsigned beat_addr;
          beat_addr = (longint'(e.fail.addr) >> 5) + longint'(b);
          if (!mem.exists(beat_addr) || mem[beat_addr] != open_beat(sb, page, e.member, unit, b)) begin
            $fatal(1, "open row: rebuilt tag %0d beat %0d differs", rebuilt.tag, b);
          end
        end
        rebuilds_ok++;
        open_ok++;
      end else if (!e.expect_err) begin
        if (rebuilt.oob != data_oob(key)) begin
          $fatal(1, "rebuilt OOB %h, expected %h", rebuilt.oob, data_oob(key));
        end
        for (int b = 0; b < Beats; b++) begin
          longint unsigned beat_addr;
          beat_addr = (longint'(e.fail.addr) >> 5) + longint'(b);
          if (!mem.exists(beat_addr) || mem[beat_addr] != data_beat(key, b)) begin
            $fatal(1, "rebuilt tag %0d beat %0d differs", rebuilt.tag, b);
          end
        end
        rebuilds_ok++;
        if (e.padded) padded_ok++;
      end else begin
        rebuilds_err++;
        if (e.open) open_err++;
      end
    end
  end

  typedef enum int {
    CaseClean,
    CaseSecondFailure,
    CaseParityMissing,
    CaseBadMember,
    CaseParityLost,
    CasePadded
  } rebuild_case_e;

  // Offer one failed unit and record what its rebuild must return
  task automatic send_failure(input rebuild_case_e kind);
    rebuild_t e;
    int sb;
    int page;
    int member;
    int unit;
    int other;
    e.fail = '0;
    e.expect_err = 1'b0;
    e.open = 1'b0;
    e.padded = 1'b0;
    // Keep injected failures off the rows of clean rebuilds
    sb = $urandom_range(0, 11);
    page = (kind inside {CaseSecondFailure, CaseParityMissing}) ? $urandom_range(32, 63) :
                                                                  $urandom_range(0, 31);
    if (kind == CaseParityLost) begin
      sb = $urandom_range(12, 15);
    end
    unit = $urandom_range(0, 3);
    do begin
      member = $urandom_range(0, MaxMembers - 1);
    end while (!member_good(sb, member) || member == parity_of(sb));
    if (kind == CaseParityLost) begin
      e.expect_err = 1'b1;
    end
    unique case (kind)
      CaseSecondFailure: begin
        do begin
          other = $urandom_range(0, MaxMembers - 1);
        end while (!member_good(sb, other) || other == member);
        uncorr_unit[unit_key(sb, page, other, unit)] = 1'b1;
        e.expect_err = 1'b1;
      end
      CaseParityMissing: begin
        blank_row[unit_key(sb, page, 0, 0)] = 1'b1;
        e.expect_err = 1'b1;
      end
      CaseBadMember: begin
        sb = $urandom_range(4, 11);
        member = (sb < 8) ? int'({3'd1, 2'd0, 1'b1}) : int'({3'd1, 2'd1, 1'b0});
        e.expect_err = 1'b1;
      end
      CasePadded: begin
        // Fail a data unit whose position holds a pad unit on another member
        bit pad_beside;
        do begin
          sb = $urandom_range(0, 3);
          page = $urandom_range(1024, 2047);
          unit = $urandom_range(0, 3);
          member = $urandom_range(0, MaxMembers - 1);
          pad_beside = 1'b0;
          for (int m = 0; m < MaxMembers; m++) begin
            if (m != member && member_good(sb, m) && unit_is_pad(sb, page, m, unit)) begin
              pad_beside = 1'b1;
            end
          end
        end while (!member_good(sb, member) || member == parity_of(sb) ||
                   unit_is_pad(sb, page, member, unit) || !pad_beside);
        e.padded = 1'b1;
      end
      default: begin
      end
    endcase
    e.member = member;
    e.fail.src = ($urandom_range(0, 1) == 0) ? RdSrcHost : RdSrcGc;
    e.fail.tag = OpTagWidth'(rebuild_tag);
    e.fail.ppa.block = SbWidth'(sb);
    e.fail.ppa.page = PageWidth'(page);
    e.fail.ppa.ch = ChWidth'(member >> 3);
    e.fail.ppa.die = DieWidth'((member >> 1) & 3);
    e.fail.ppa.plane = PlaneWidth'(member & 1);
    e.fail.ppa.unit = UnitWidth'(unit);
    e.fail.err = 1'b1;
    e.fail.oob = {$urandom(), $urandom(), $urandom(), $urandom()};
    e.fail.addr = HostBase + AddrWidth'(rebuild_tag) * 40'h2000;
    if ($urandom_range(0, 1) == 0) begin
      e.fail.addr[11:5] = 7'($urandom_range(1, 127));
    end
    rebuild_pending[rebuild_tag] = e;
    rebuild_tag = (rebuild_tag + 1) % 256;
    @(negedge clk);
    fail = e.fail;
    fail_valid = 1'b1;
    do begin
      @(posedge clk);
    end while (!fail_ready);
    @(negedge clk);
    fail_valid = 1'b0;
    rebuilds_sent++;
  endtask

  task automatic run_rebuilds(input int count);
    for (int i = 0; i < count; i++) begin
      int pick;
      pick = $urandom_range(0, 13);
      if (pick < 6) begin
        send_failure(CaseClean);
      end else if (pick < 8) begin
        send_failure(CaseSecondFailure);
      end else if (pick < 9) begin
        send_failure(CaseParityMissing);
      end else if (pick < 10) begin
        send_failure(CaseBadMember);
      end else if (pick < 12) begin
        send_failure(CaseParityLost);
      end else begin
        send_failure(CasePadded);
      end
      // Offer bursts of failures so that several wait
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(0, 3000)) @(posedge clk);
      end
    end
  endtask

  task automatic wait_rebuilds();
    int guard;
    guard = 0;
    while (rebuild_pending.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 400_000) begin
        $fatal(1, "%0d rebuilds never completed", rebuild_pending.size());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  par_src_t plan [NumAccumulators][$];
  logic [ProgSlotWidth-1:0] next_slot;

  // Build one row of sources for an accumulator, grouped into programs
  task automatic plan_row(input int a);
    int programs;
    int page;
    programs = $urandom_range(1, 4);
    page = $urandom_range(0, 2047);
    for (int p = 0; p < programs; p++) begin
      int units;
      units = $urandom_range(0, 5);
      for (int i = 0; i < units; i++) begin
        par_src_t s;
        s.acc = AccWidth'(a);
        s.slot = next_slot;
        s.position = UnitWidth'($urandom_range(0, 3));
        s.last = (i == units - 1);
        s.addr = {8'h0, $urandom_range(0, 32'h0fff_ffff)} & ~40'h1f;
        if ($urandom_range(0, 2) == 0) begin
          s.addr[11:0] = '0;
        end
        s.oob = {$urandom(), $urandom(), $urandom(), $urandom()};
        // Rows of the random traffic sit in superblocks that no rebuild names
        s.block = BlockWidth'(100 + a);
        s.page = PageWidth'(page);
        s.member = MemberWidth'($urandom_range(0, MaxMembers - 1));
        plan[a].push_back(s);
      end
      if (units != 0) begin
        next_slot = next_slot + 1'b1;
      end
    end
  endtask

  int rounds_started;
  int close_after = -1;
  bit reserved [NumAccumulators];
  bit hold_close [NumAccumulators];
  int close_request [$];
  logic src_taken;
  logic close_taken;

  // Record handshakes at the edge where they happen
  always @(posedge clk) begin
    src_taken <= src_valid && src_ready;
    close_taken <= close_valid && close_ready;
  end

  task automatic run_traffic(input int target_rounds);
    while (closes_done < target_rounds) begin
      int a;
      @(negedge clk);
      close_valid = close_valid && !close_taken;
      if (src_valid && !src_taken) begin
        continue;
      end
      src_valid = 1'b0;
      // Close right behind the last source so the unit must wait for it
      if (close_after >= 0 && !close_valid) begin
        close.acc = AccWidth'(close_after);
        close.slot = next_slot;
        next_slot = next_slot + 1'b1;
        close_valid = 1'b1;
        acc_closing[close_after] = 1'b1;
        acc_close_slot[close_after] = close.slot;
        close_after = -1;
      end
      if (close_valid) begin
        continue;
      end
      if (close_after < 0 && close_request.size() != 0) begin
        close_after = close_request.pop_front();
        continue;
      end
      a = $urandom_range(0, NumAccumulators - 1);
      if (acc_closing[a] || close_after == a) begin
        continue;
      end
      if (plan[a].size() == 0 && rounds_started < target_rounds && !reserved[a]) begin
        plan_row(a);
        rounds_started++;
        // Close rows with no source as well
        if (plan[a].size() == 0) begin
          close.acc = AccWidth'(a);
          close.slot = next_slot;
          next_slot = next_slot + 1'b1;
          close_valid = 1'b1;
          acc_closing[a] = 1'b1;
          acc_close_slot[a] = close.slot;
          continue;
        end
      end
      if (plan[a].size() == 0) begin
        continue;
      end
      if ($urandom_range(0, 5) == 0) begin
        continue;
      end
      src = plan[a].pop_front();
      src_valid = 1'b1;
      ref_add(src);
      srcs_sent++;
      if (src.last) begin
        slot_expect[src.slot]++;
      end
      if (plan[a].size() == 0 && !hold_close[a]) begin
        close_after = a;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rebuilds in open rows
  // ---------------------------------------------------------------------------

  typedef enum int {
    OpenClean,
    OpenSecondFailure,
    OpenUnprogrammed,
    OpenNotMerged,
    OpenLateSources,
    OpenClosed,
    OpenPadded
  } open_case_e;

  int open_next_page;
  int open_cases;

  // Send the sources of members to a held row and wait until each has merged
  task automatic open_sources(input int a, input int sb, input int page, input int members[$]);
    foreach (members[i]) begin
      int fill;
      fill = open_fill.exists(unit_key(sb, page, members[i], 0)) ?
             open_fill[unit_key(sb, page, members[i], 0)] : UnitsPerPlanePage;
      for (int u = 0; u < fill; u++) begin
        par_src_t src_unit;
        src_unit.acc = AccWidth'(a);
        src_unit.slot = next_slot;
        src_unit.position = UnitWidth'(u);
        src_unit.last = (u == fill - 1);
        src_unit.addr = open_addr(sb, page, members[i], u);
        src_unit.oob = open_oob(sb, page, members[i], u);
        src_unit.block = BlockWidth'(sb);
        src_unit.page = PageWidth'(page);
        src_unit.member = MemberWidth'(members[i]);
        plan[a].push_back(src_unit);
      end
      open_allowed[unit_key(sb, page, members[i], 0)] = 1'b1;
      next_slot = next_slot + 1'b1;
    end
  endtask

  task automatic open_row_case(input open_case_e kind);
    int stripe[$] = '{0, 1, 8, 9, 2, 3, 10, 11};
    int merged[$];
    int late[$];
    int a;
    int sb;
    int page;
    int failed;
    int unit;
    int reads_before;
    int guard;
    int padded;
    rebuild_t e;

    // Take an idle accumulator away from the random rows
    do begin
      @(negedge clk);
      a = $urandom_range(0, NumAccumulators - 1);
    end while (reserved[a] || acc_closing[a] || plan[a].size() != 0 || close_after == a);
    reserved[a] = 1'b1;
    hold_close[a] = 1'b1;

    // The data members written so far, a prefix of stripe order without the parity member
    sb = $urandom_range(16, 19);
    page = open_next_page;
    open_next_page = (open_next_page + 1) % 2048;
    merged = stripe[0:$urandom_range(0, (kind inside {OpenUnprogrammed, OpenNotMerged}) ? 5 : 6)];
    failed = merged[$urandom_range(0, merged.size() - 1)];
    unit = $urandom_range(0, 3);
    foreach (merged[i]) open_programmed[unit_key(sb, page, merged[i], 0)] = 1'b1;
    e.expect_err = 1'b0;
    e.padded = 1'b0;
    unique case (kind)
      OpenPadded: begin
        // Another merged member was padded after its first units, so the failed
        // position holds a pad unit there
        if (merged.size() < 2) begin
          merged.push_back(stripe[merged.size()]);
          open_programmed[unit_key(sb, page, merged[$], 0)] = 1'b1;
        end
        unit = $urandom_range(1, 3);
        do begin
          padded = merged[$urandom_range(0, merged.size() - 1)];
        end while (padded == failed);
        open_fill[unit_key(sb, page, padded, 0)] = $urandom_range(1, unit);
        e.padded = 1'b1;
      end
      OpenSecondFailure: begin
        if (merged.size() < 2) merged.push_back(stripe[merged.size()]);
        open_programmed[unit_key(sb, page, merged[$], 0)] = 1'b1;
        foreach (merged[i]) begin
          if (merged[i] != failed) uncorr_unit[unit_key(sb, page, merged[i], unit)] = 1'b1;
        end
        e.expect_err = 1'b1;
      end
      OpenUnprogrammed: begin
        // A member whose sources merged but whose program has not executed reads erased
        merged.push_back(stripe[merged.size()]);
        e.expect_err = 1'b1;
      end
      OpenNotMerged: begin
        failed = stripe[merged.size()];
        e.expect_err = 1'b1;
      end
      OpenLateSources: begin
        // Later members are on flash and may merge before or after the copy
        late = stripe[merged.size():6];
        foreach (late[i]) open_programmed[unit_key(sb, page, late[i], 0)] = 1'b1;
      end
      default: begin
      end
    endcase
    open_sources(a, sb, page, merged);
    guard = 0;
    while (plan[a].size() != 0 || src_valid) begin
      @(negedge clk);
    end
    repeat (2 * Beats * (merged.size() * 4 + 8)) @(negedge clk);

    // A closed row stays in its accumulator until the accumulator takes a new row
    if (kind == OpenClosed) begin
      hold_close[a] = 1'b0;
      close_request.push_back(a);
      while (!acc_closing[a]) @(negedge clk);
      while (acc_closing[a]) @(negedge clk);
    end

    // Offer the failed unit
    e.open = 1'b1;
    e.member = failed;
    e.fail = '0;
    e.fail.src = RdSrcHost;
    e.fail.tag = OpTagWidth'(rebuild_tag);
    e.fail.ppa.block = SbWidth'(sb);
    e.fail.ppa.page = PageWidth'(page);
    e.fail.ppa.ch = ChWidth'(failed >> 3);
    e.fail.ppa.die = DieWidth'((failed >> 1) & 3);
    e.fail.ppa.plane = PlaneWidth'(failed & 1);
    e.fail.ppa.unit = UnitWidth'(unit);
    e.fail.err = 1'b1;
    e.fail.addr = HostBase + AddrWidth'(rebuild_tag) * 40'h2000;
    if ($urandom_range(0, 1) == 0) e.fail.addr[11:5] = 7'($urandom_range(1, 127));
    rebuild_pending[rebuild_tag] = e;
    reads_before = member_reads;
    fail = e.fail;
    fail_valid = 1'b1;
    do @(posedge clk); while (!fail_ready);
    @(negedge clk);
    fail_valid = 1'b0;
    if (kind == OpenLateSources) open_sources(a, sb, page, late);
    while (rebuild_pending.exists(rebuild_tag)) begin
      @(negedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "open row: rebuild never completed");
    end

    // A clean rebuild reads every merged member but the failed one and nothing else
    if ((kind inside {OpenClean, OpenClosed, OpenPadded}) &&
        member_reads - reads_before != merged.size() - 1) begin
      $fatal(1, "open row: %0d member reads for %0d merged members", member_reads - reads_before,
             merged.size());
    end
    if (kind == OpenLateSources && (member_reads - reads_before < merged.size() - 1 ||
                                    member_reads - reads_before > merged.size() + late.size() - 1)) begin
      $fatal(1, "open row: %0d member reads with late sources", member_reads - reads_before);
    end
    rebuild_tag = (rebuild_tag + 1) % 256;
    rebuilds_sent++;
    open_cases++;
    if (!e.expect_err) open_expect_ok++;

    // Close the row, whose parity page is checked against the sources
    if (kind != OpenClosed) begin
      while (plan[a].size() != 0) @(negedge clk);
      hold_close[a] = 1'b0;
      close_request.push_back(a);
      while (!acc_closing[a]) @(negedge clk);
      while (acc_closing[a]) @(negedge clk);
    end
    reserved[a] = 1'b0;
  endtask

  task automatic run_open_rows(input int count);
    for (int i = 0; i < count; i++) begin
      open_row_case(open_case_e'(i % 7));
    end
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.scratch_base = ScratchBase;
    cfg.channels = 4'(Channels);
    cfg.dies_per_ch = 3'(DiesPerCh);
    cfg.planes = 2'(Planes);
    fail = '0;
    fail_valid = 1'b0;
    rebuilds_sent = 0;
    rebuilds_ok = 0;
    rebuilds_err = 0;
    rebuild_tag = 0;
    open_ok = 0;
    open_err = 0;
    open_expect_ok = 0;
    padded_ok = 0;
    open_cases = 0;
    open_next_page = 0;
    member_reads = 0;
    mask_pending = 0;
    mask_sb_q = '0;
    src = '0;
    src_valid = 1'b0;
    close = '0;
    close_valid = 1'b0;
    axi_rsp = '0;
    cycle = 0;
    edges_out_of_reset = 0;
    next_slot = '0;
    closes_done = 0;
    srcs_sent = 0;
    rounds_started = 0;
    reads_outstanding_max = 0;
    dram_clear();
    ref_clear();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_par: first phase, %0d rows", ResetRound);
    run_traffic(ResetRound);
    $display("tb_par: %0d rows checked, %0d sources, reset in traffic", closes_done, srcs_sent);

    // Reset while sources and a close are in flight
    rounds_started = 0;
    closes_done = 0;
    for (int a = 0; a < NumAccumulators; a++) begin
      if (plan[a].size() == 0) begin
        plan_row(a);
      end
    end
    fork
      run_traffic(1_000_000);
      run_rebuilds(1_000_000);
      repeat (1500) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    $display("tb_par: reset with %0d rebuilds in flight", rebuild_pending.size());
    rst_n = 1'b0;
    src_valid = 1'b0;
    fail_valid = 1'b0;
    rebuild_pending.delete();
    rebuilds_sent = 0;
    rebuilds_ok = 0;
    rebuilds_err = 0;
    padded_ok = 0;
    close_valid = 1'b0;
    close_after = -1;
    repeat (3) @(negedge clk);
    dram_clear();
    ref_clear();
    for (int a = 0; a < NumAccumulators; a++) begin
      plan[a].delete();
    end
    rst_n = 1'b1;

    $display("tb_par: second phase, %0d rows and %0d rebuilds alongside", Rounds - ResetRound,
             RebuildCount);
    rounds_started = 0;
    closes_done = 0;
    fork
      run_traffic(Rounds - ResetRound);
      run_rebuilds(RebuildCount);
    join
    wait_rebuilds();
    $display("tb_par: %0d rebuilds checked, %0d rebuilt, %0d media errors, %0d member reads",
             rebuilds_sent, rebuilds_ok, rebuilds_err, member_reads);
    if (rebuilds_ok == 0 || rebuilds_err == 0) begin
      $fatal(1, "rebuild outcomes not both seen");
    end
    $display("tb_par: %0d rebuilt units beside pad units", padded_ok);
    if (padded_ok == 0) begin
      $fatal(1, "no rebuild in a row with pad units");
    end

    // Rebuilds in open rows beside random rows in the other accumulators
    $display("tb_par: third phase, %0d rebuilds in open rows", OpenCount);
    fork
      run_traffic(1_000_000);
      run_open_rows(OpenCount);
    join_any
    disable fork;
    // Let a source or a close that is on offer finish its handshake
    @(negedge clk);
    while ((src_valid && !src_taken) || (close_valid && !close_taken)) begin
      @(negedge clk);
      if (src_taken) src_valid = 1'b0;
      if (close_taken) close_valid = 1'b0;
    end
    src_valid = 1'b0;
    close_valid = 1'b0;
    $display("tb_par: %0d open-row rebuilds, %0d rebuilt, %0d media errors", open_cases, open_ok,
             open_err);
    if (open_ok != open_expect_ok || open_err != open_cases - open_expect_ok) begin
      $fatal(1, "open-row outcomes short of the cases sent");
    end
    repeat (5000) @(posedge clk);
    for (int s = 0; s < NumProgSlots; s++) begin
      if (slot_expect[s] != 0) begin
        $fatal(1, "slot %0d missed its src_done", s);
      end
    end
    $display("tb_par: %0d rows checked, %0d sources in total, up to %0d reads outstanding",
             closes_done, srcs_sent, reads_outstanding_max);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
