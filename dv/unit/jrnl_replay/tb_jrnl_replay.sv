// Journal replay testbench

module tb_jrnl_replay;
  import mw_pkg::*;

  localparam logic [39:0] ScratchBase = 40'h08_0000_0000;
  localparam int unsigned Part1MapBase = 32'h0001_0000;
  localparam int unsigned Capacity = 53329;
  localparam int unsigned Pages = 64;
  localparam int unsigned MinMembers = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  cfg_t                     cfg;
  logic                     start;
  mount_ctx_t               ctx;
  logic                     end_valid;
  mount_end_t               end_info;
  logic                     live;
  logic                     done;
  logic                     error;
  dir_req_t                 dir_req;
  logic                     dir_req_valid;
  logic                     dir_req_ready;
  dir_rsp_t                 dir_rsp;
  logic                     dir_rsp_valid;
  rd_req_t                  rd_req;
  logic                     rd_req_valid;
  logic                     rd_req_ready;
  rd_done_t                 rd_done;
  logic                     rd_done_valid;
  axi_ax_t                  ar;
  logic                     ar_valid;
  logic                     ar_ready;
  axi_r_t                   r;
  logic                     r_valid;
  logic                     r_ready;
  upd_req_t                 upd_req;
  logic                     upd_valid;
  logic                     upd_ready;
  upd_done_t                upd_done;
  logic                     upd_done_valid;
  logic                     upd_idle;
  sb_set_t                  set;
  logic                     set_valid;
  logic                     set_ready;
  bbt_wr_t                  bbt_wr;
  logic                     bbt_wr_valid;
  logic                     bbt_ready;
  logic                     mask_req_valid;
  logic     [  SbWidth-1:0] mask_req_sb;
  logic                     mask_req_ready;
  logic                     mask_rsp_valid;
  logic     [MaxMembers-1:0] mask_rsp;
  logic                     wptr_valid;
  logic                     wptr_part;
  logic     [   LbaWidth:0] wptr;
  logic                     scan_req_valid;
  logic     [  SbWidth-1:0] scan_req_start;
  logic                     scan_req_ready;
  sb_scan_t                 scan;
  logic                     scan_valid;
  jrec_t                    jrec;
  logic                     jrec_valid;
  logic                     jrec_ready;
  logic                     event_owed;
  logic     [          1:0] collect;
  logic                     zero_valid;
  logic     [  SbWidth-1:0] zero_sb;

  mw_jrnl_replay dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .start_i         (start),
      .ctx_i           (ctx),
      .end_valid_o     (end_valid),
      .end_o           (end_info),
      .live_i          (live),
      .done_o          (done),
      .error_o         (error),
      .dir_req_o       (dir_req),
      .dir_req_valid_o (dir_req_valid),
      .dir_req_ready_i (dir_req_ready),
      .dir_rsp_i       (dir_rsp),
      .dir_rsp_valid_i (dir_rsp_valid),
      .rd_req_o        (rd_req),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_done_i       (rd_done),
      .rd_done_valid_i (rd_done_valid),
      .ar_o            (ar),
      .ar_valid_o      (ar_valid),
      .ar_ready_i      (ar_ready),
      .r_i             (r),
      .r_valid_i       (r_valid),
      .r_ready_o       (r_ready),
      .upd_req_o       (upd_req),
      .upd_valid_o     (upd_valid),
      .upd_ready_i     (upd_ready),
      .upd_done_i      (upd_done),
      .upd_done_valid_i(upd_done_valid),
      .upd_idle_i      (upd_idle),
      .set_o           (set),
      .set_valid_o     (set_valid),
      .set_ready_i     (set_ready),
      .bbt_wr_o        (bbt_wr),
      .bbt_wr_valid_o  (bbt_wr_valid),
      .bbt_ready_i     (bbt_ready),
      .mask_req_valid_o(mask_req_valid),
      .mask_req_sb_o   (mask_req_sb),
      .mask_req_ready_i(mask_req_ready),
      .mask_rsp_valid_i(mask_rsp_valid),
      .mask_rsp_i      (mask_rsp),
      .wptr_valid_o    (wptr_valid),
      .wptr_part_o     (wptr_part),
      .wptr_o          (wptr),
      .scan_req_valid_o(scan_req_valid),
      .scan_req_start_o(scan_req_start),
      .scan_req_ready_i(scan_req_ready),
      .scan_i          (scan),
      .scan_valid_i    (scan_valid),
      .jrec_o          (jrec),
      .jrec_valid_o    (jrec_valid),
      .jrec_ready_i    (jrec_ready),
      .event_owed_o    (event_owed),
      .collect_o       (collect),
      .zero_valid_i    (zero_valid),
      .zero_sb_i       (zero_sb)
  );

  // ---------------------------------------------------------------------------
  // Scenario state: journal units, item labels, member masks, open superblocks
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] first;
    ppa_t        ppa;
    logic [MountEpochWidth-1:0] epoch;
    bit          torn;
    bit          listed;
    jrec_t       records[$];
  } unit_t;

  unit_t       units[$];
  logic [31:0] oldest;
  logic [31:0] walk_end;
  int unsigned ready_pct = 70;
  int unsigned dir_latency_min = 2;
  int unsigned dir_latency_max = 8;

  // Labels are chosen at the first lookup and kept for the expectation
  logic [31:0] map_j[int unsigned];
  logic [31:0] bitmap_j[int unsigned];
  logic [31:0] sbt_j[int unsigned];
  logic [31:0] bbt_j[int unsigned];
  logic [31:0] part_j;
  logic [47:0] meta_write_seq;
  logic [31:0] label_low;
  int unsigned label_span;

  function automatic logic [31:0] new_label();
    return label_low + 32'($urandom_range(0, label_span));
  endfunction

  function automatic bit map_found(int unsigned idx);
    return (idx < Capacity) || ((idx >= Part1MapBase) && (idx < Part1MapBase + Capacity));
  endfunction

  function automatic logic [31:0] label_of(ref logic [31:0] table_j[int unsigned],
                                          input int unsigned item);
    if (!table_j.exists(item)) table_j[item] = new_label();
    return table_j[item];
  endfunction

  // At or past a label, modulo 2^32
  function automatic bit reached(logic [31:0] seq, logic [31:0] label);
    logic [31:0] diff;
    diff = seq - label;
    return !diff[31];
  endfunction

  function automatic logic [MaxMembers-1:0] mask_of(logic [SbWidth-1:0] sb);
    logic [MaxMembers-1:0] mask;
    mask = '0;
    for (int ch = 0; ch < 2; ch++)
    for (int die = 0; die < 2; die++)
    for (int plane = 0; plane < 2; plane++) mask[ch*8+die*2+plane] = 1'b1;
    if (sb % 5 == 2) mask[2] = 1'b0;
    if (sb % 7 == 3) mask[9] = 1'b0;
    return mask | 64'hF000_0000_0000_0000;
  endfunction

  function automatic int unsigned good_members(logic [SbWidth-1:0] sb);
    logic [MaxMembers-1:0] mask;
    int unsigned total;
    mask = mask_of(sb);
    total = 0;
    for (int ch = 0; ch < 2; ch++)
    for (int die = 0; die < 2; die++)
    for (int plane = 0; plane < 2; plane++) total += mask[ch*8+die*2+plane];
    return total;
  endfunction

  // Members of a superblock in stripe order: die, then channel, then plane
  function automatic void stripe_members(logic [SbWidth-1:0] sb, ref int unsigned order[$]);
    logic [MaxMembers-1:0] mask;
    mask = mask_of(sb);
    order.delete();
    for (int die = 0; die < 2; die++)
    for (int ch = 0; ch < 2; ch++)
    for (int plane = 0; plane < 2; plane++) begin
      if (mask[ch*8+die*2+plane]) order.push_back(ch * 8 + die * 2 + plane);
    end
  endfunction

  typedef struct {
    logic [SbWidth-1:0]     sb;
    logic                   part;
    logic [StreamWidth-1:0] owner;
    int unsigned            capacity;
    int unsigned            full_rows;
    int unsigned            partial;  // data members programmed in the row after the full ones
    bit                     torn;     // one unit of that row is torn
    int unsigned            count;
  } open_sb_t;

  open_sb_t    open_sbs[$];
  sb_entry_t   table_image[MaxSuperblocks];
  oob_t        flash_oob[string];
  bit          flash_torn[string];
  logic [47:0] data_seq_max;
  logic [47:0] next_data_seq;

  function automatic string unit_key(ppa_t ppa);
    return $sformatf("%0d.%0d.%0d.%0d.%0d.%0d", ppa.block, ppa.page, ppa.ch, ppa.die, ppa.plane,
                     ppa.unit);
  endfunction

  function automatic ppa_t member_ppa(logic [SbWidth-1:0] sb, int unsigned page,
                                      int unsigned member, int unsigned unit);
    ppa_t ppa;
    ppa.block = sb;
    ppa.page  = PageWidth'(page);
    ppa.ch    = ChWidth'(member >> 3);
    ppa.die   = DieWidth'((member >> 1) & 3);
    ppa.plane = PlaneWidth'(member & 1);
    ppa.unit  = UnitWidth'(unit);
    return ppa;
  endfunction

  // Program the rows of an open superblock into the flash model
  function automatic void program_open(open_sb_t o);
    int unsigned order[$];
    stripe_members(o.sb, order);
    for (int unsigned page = 0; page <= o.full_rows; page++) begin
      int unsigned members;
      members = (page < o.full_rows) ? order.size() : o.partial;
      for (int unsigned k = 0; k < members; k++) begin
        for (int unsigned unit = 0; unit < 4; unit++) begin
          oob_t oob;
          oob = '0;
          oob.aux = 16'({o.part, o.owner});
          if (k == order.size() - 1) begin
            oob.kind = OobParity;
            oob.seq = 48'hFFFF_0000_0000 | 48'($urandom);
          end else begin
            oob.kind = ($urandom_range(0, 9) == 0) ? OobPad : ((o.owner % 3 == 2) ? OobGc : OobHost);
            oob.seq = next_data_seq;
            if (o.sb < 60 && next_data_seq > data_seq_max) data_seq_max = next_data_seq;
            next_data_seq = next_data_seq + 1;
          end
          flash_oob[unit_key(member_ppa(o.sb, page, order[k], unit))] = oob;
        end
      end
    end
    if (o.torn) flash_torn[unit_key(member_ppa(o.sb, o.full_rows, order[0], 1))] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Directory model: in-order answers a few cycles late
  // ---------------------------------------------------------------------------

  typedef struct {
    longint   due;
    dir_rsp_t rsp;
  } dir_pend_t;

  dir_pend_t dir_q[$];

  function automatic dir_rsp_t dir_answer(dir_req_t req);
    dir_rsp_t rsp;
    rsp = '0;
    rsp.found = 1'b1;
    unique case (req.kind)
      OobCkptMap: begin
        rsp.found = map_found(req.key);
        if (rsp.found) rsp.label = label_of(map_j, req.key >> 10);
      end
      OobCkptBitmap: begin
        ppa_t ppa;
        ppa = ppa_t'(req.key[PpaWidth-1:0]);
        rsp.found = (ppa.block < 60);
        if (rsp.found) rsp.label = label_of(bitmap_j, 16 * ppa.block + (ppa.page >> 7));
      end
      OobCkptSbt: begin
        rsp.found = (req.key < 64);
        if (rsp.found) rsp.label = label_of(sbt_j, req.key >> 8);
      end
      OobCkptBbt: rsp.label = label_of(bbt_j, req.key >> 9);
      OobCkptPart: rsp.label = part_j;
      OobJournal: begin
        rsp.found = 1'b0;
        foreach (units[i]) begin
          if (units[i].listed && units[i].first == req.key) begin
            rsp.found = 1'b1;
            rsp.label = units[i].first;
            rsp.ppa = units[i].ppa;
            rsp.epoch = units[i].epoch;
          end
        end
      end
      default: $fatal(1, "directory lookup of kind %0d", req.kind);
    endcase
    return rsp;
  endfunction

  int unsigned dir_lookups = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_q.delete();
      dir_rsp_valid <= 1'b0;
      dir_req_ready <= 1'b0;
    end else begin
      longint due;
      if (dir_req_valid && dir_req_ready) begin
        due = cycle + $urandom_range(dir_latency_min, dir_latency_max);
        if (dir_q.size() != 0 && dir_q[$].due > due) due = dir_q[$].due;
        dir_q.push_back('{due: due, rsp: dir_answer(dir_req)});
        dir_lookups++;
      end
      dir_rsp_valid <= 1'b0;
      if (dir_q.size() != 0 && dir_q[0].due <= cycle) begin
        dir_rsp <= dir_q[0].rsp;
        dir_rsp_valid <= 1'b1;
        void'(dir_q.pop_front());
      end
      dir_req_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Die model: journal units land in DRAM, OOB reads of open superblocks
  // ---------------------------------------------------------------------------

  logic [127:0] dram[logic [39:0]];

  typedef struct {
    longint   due;
    rd_done_t done;
  } rd_pend_t;

  rd_pend_t    rd_q[$];
  int unsigned unit_reads = 0;
  int unsigned oob_reads = 0;

  function automatic rd_done_t die_read(rd_req_t req);
    rd_done_t d;
    d = '0;
    d.src = req.src;
    d.tag = req.tag;
    d.ppa = req.ppa;
    d.addr = req.addr;
    if (req.src != RdSrcMount || !req.tag[MountTagReplayBit]) $fatal(1, "read without the replay tag");
    if (!req.oob_only) begin
      bit hit;
      hit = 1'b0;
      unit_reads++;
      if (req.addr < ScratchBase + DirReplayOffset || req.addr >= ScratchBase + DirReplayOffset + 40'h8000 ||
          req.addr[11:0] != 0) begin
        $fatal(1, "journal unit read to %h", req.addr);
      end
      foreach (units[i]) begin
        if (!hit && units[i].ppa == req.ppa) begin
          hit = 1'b1;
          d.err = units[i].torn;
          d.oob.kind = OobJournal;
          d.oob.epoch = units[i].epoch[7:0];
          d.oob.aux[15:8] = units[i].epoch[15:8];
          d.oob.word = units[i].first;
          for (int k = 0; k < 256; k++) begin
            dram[req.addr+40'(16*k)] = (k < units[i].records.size()) ? 128'(units[i].records[k]) : '0;
          end
        end
      end
      if (!hit) $fatal(1, "read of a unit that is not in the journal: %h", req.ppa);
    end else begin
      string key;
      oob_reads++;
      key = unit_key(req.ppa);
      d.oob = flash_oob.exists(key) ? flash_oob[key] : '0;
      d.err = flash_torn.exists(key);
      if (d.err) d.oob = '0;
    end
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      rd_done_valid <= 1'b0;
      rd_req_ready <= 1'b0;
    end else begin
      int pick;
      if (rd_req_valid && rd_req_ready) begin
        rd_q.push_back('{due: cycle + $urandom_range(4, 60), done: die_read(rd_req)});
      end
      rd_done_valid <= 1'b0;
      pick = -1;
      foreach (rd_q[i]) if (pick < 0 && rd_q[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        rd_done <= rd_q[pick].done;
        rd_done_valid <= 1'b1;
        rd_q.delete(pick);
      end
      rd_req_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM read slave
  // ---------------------------------------------------------------------------

  // The R channel is shared with the directory's DRAM reads, so the replay must take every
  // beat of its bursts as it comes
  logic [39:0] burst_addr[$];
  int          burst_left = 0;
  int unsigned bursts_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid <= 1'b0;
      burst_addr.delete();
      burst_left = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        if (ar.len != 8'd7 || ar.size != 3'd4 || ar.burst != AxiBurstIncr) $fatal(1, "bad burst %p", ar);
        burst_addr.push_back(ar.addr);
        bursts_seen++;
      end
      if (r_valid && !r_ready) $fatal(1, "replay held a read burst");
      if (r_valid && r_ready) begin
        burst_addr[0] = burst_addr[0] + 16;
        burst_left--;
        r_valid <= 1'b0;
        if (burst_left == 0) void'(burst_addr.pop_front());
      end
      if (burst_left == 0 && burst_addr.size() != 0) burst_left = 8;
      if (!r_valid && burst_left > 0 && $urandom_range(0, 99) < 80) begin
        r.id <= '0;
        r.data <= dram.exists(burst_addr[0]) ? dram[burst_addr[0]] : '0;
        r.resp <= AxiRespOkay;
        r.last <= (burst_left == 1);
        r_valid <= 1'b1;
      end
      ar_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Update pipeline, table, bad-block, mask and scan models, and the effect log
  // ---------------------------------------------------------------------------

  typedef enum {
    EvUpdate,
    EvSet,
    EvBad
  } event_e;

  typedef struct {
    event_e        kind;
    jrec_t         record;
    replay_apply_t apply;
    bit            wptr;
    bit            wptr_part;
    int unsigned   wptr_value;
    sb_set_t       set;
    bbt_wr_t       bad;
  } effect_t;

  effect_t     observed[$];
  longint      upd_due[$];
  int unsigned upd_open = 0;
  jrec_t       closes[$];
  bit          close_owed;
  longint      mask_due = -1;
  logic [SbWidth-1:0] mask_sb;
  int unsigned scan_next = 0;
  bit          scan_on = 1'b0;

  assign upd_idle = (upd_open == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_due.delete();
      upd_open = 0;
      upd_ready <= 1'b0;
      upd_done_valid <= 1'b0;
      set_ready <= 1'b0;
      bbt_ready <= 1'b0;
      jrec_ready <= 1'b0;
      mask_req_ready <= 1'b0;
      mask_rsp_valid <= 1'b0;
      mask_due = -1;
      scan_req_ready <= 1'b0;
      scan_valid <= 1'b0;
      scan_on = 1'b0;
      close_owed <= 1'b0;
    end else begin
      effect_t e;

      // Update pipeline
      if (upd_valid && upd_ready) begin
        e = '{kind: EvUpdate, record: upd_req.record, apply: upd_req.apply, wptr: wptr_valid,
              wptr_part: wptr_part, wptr_value: wptr, set: '0, bad: '0};
        if (upd_req.op != UpdReplay) $fatal(1, "update operation %0d", upd_req.op);
        observed.push_back(e);
        upd_due.push_back(cycle + $urandom_range(2, 30));
        upd_open++;
      end else if (wptr_valid) begin
        $fatal(1, "write pointer moved without an update");
      end
      upd_done_valid <= 1'b0;
      if (upd_due.size() != 0 && upd_due[0] <= cycle) begin
        void'(upd_due.pop_front());
        upd_done <= '{op: UpdReplay, src: UpdSrcWidth'(UpdSrcJrnl), tag: '0, ok: 1'b1};
        upd_done_valid <= 1'b1;
      end
      if (upd_done_valid) upd_open--;

      // A table event must not overtake the count effects of earlier records
      if (set_valid && set_ready) begin
        if (upd_open != 0) $fatal(1, "superblock set with %0d updates still open", upd_open);
        if (scan_on) $fatal(1, "set while the table is scanned");
        e = '{kind: EvSet, record: '0, apply: '0, wptr: 0, wptr_part: 0, wptr_value: 0, set: set,
              bad: '0};
        observed.push_back(e);
      end
      if (bbt_wr_valid && bbt_ready) begin
        e = '{kind: EvBad, record: '0, apply: '0, wptr: 0, wptr_part: 0, wptr_value: 0, set: '0,
              bad: bbt_wr};
        observed.push_back(e);
      end
      if (jrec_valid && jrec_ready) closes.push_back(jrec);

      // Each close appends its record first, and its table write is owed until the set
      if (event_owed !== close_owed) $fatal(1, "event owed %0b, expected %0b", event_owed, close_owed);
      if (live && set_valid && set_ready) begin
        if (!close_owed) $fatal(1, "superblock %0d closed before its SB_CLOSE record", set.sb);
        close_owed <= 1'b0;
      end
      if (jrec_valid && jrec_ready) close_owed <= 1'b1;

      // Member masks
      mask_rsp_valid <= 1'b0;
      if (mask_req_valid && mask_req_ready) begin
        if (mask_due >= 0) $fatal(1, "second mask request in flight");
        mask_due = cycle + $urandom_range(1, 6);
        mask_sb = mask_req_sb;
      end else if (mask_due >= 0 && mask_due <= cycle) begin
        mask_rsp <= mask_of(mask_sb);
        mask_rsp_valid <= 1'b1;
        mask_due = -1;
      end

      // Table scan, four entries a cycle
      scan_valid <= 1'b0;
      if (scan_req_valid && scan_req_ready) begin
        if (scan_req_start != '0) $fatal(1, "scan from %0d", scan_req_start);
        scan_next = 0;
        scan_on = 1'b1;
      end else if (scan_on && $urandom_range(0, 3) != 0) begin
        sb_scan_t s;
        s.base = SbWidth'(scan_next);
        for (int j = 0; j < ScanWidth; j++) s.entry[j] = table_image[scan_next+j];
        scan <= s;
        scan_valid <= 1'b1;
        scan_next += ScanWidth;
        if (scan_next >= 64) scan_on = 1'b0;
      end

      upd_ready <= ($urandom_range(0, 99) < ready_pct);
      set_ready <= set_valid && !set_ready && ($urandom_range(0, 99) < ready_pct);
      bbt_ready <= ($urandom_range(0, 99) < ready_pct);
      jrec_ready <= ($urandom_range(0, 99) < ready_pct);
      mask_req_ready <= ($urandom_range(0, 99) < ready_pct);
      scan_req_ready <= !scan_on && ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // GC model: a superblock's count reaches zero some time after its partition is collected
  // ---------------------------------------------------------------------------

  logic [SbWidth-1:0] retiring[$];
  logic [SbWidth-1:0] emptied[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_valid <= 1'b0;
      retiring.delete();
    end else begin
      zero_valid <= 1'b0;
      if (retiring.size() != 0 && collect[open_part(retiring[0])] && $urandom_range(0, 199) == 0) begin
        zero_valid <= 1'b1;
        zero_sb <= retiring[0];
        emptied.push_back(retiring[0]);
        void'(retiring.pop_front());
      end else if ($urandom_range(0, 49) == 0) begin
        // Counts of superblocks that were not open reach zero too
        logic [SbWidth-1:0] other;
        other = SbWidth'($urandom_range(0, 59));
        zero_valid <= 1'b1;
        zero_sb <= other;
        foreach (open_sbs[i]) if (open_sbs[i].sb == other) zero_valid <= 1'b0;
      end
    end
  end

  function automatic logic open_part(logic [SbWidth-1:0] sb);
    foreach (open_sbs[i]) if (open_sbs[i].sb == sb) return open_sbs[i].part;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario building
  // ---------------------------------------------------------------------------

  logic [31:0] seq_base;
  logic [31:0] seq_next;

  function automatic ppa_t data_ppa();
    ppa_t ppa;
    ppa = ppa_t'($urandom);
    ppa.block = SbWidth'($urandom_range(0, 59));
    if ($urandom_range(0, 19) == 0) ppa.block = SbWidth'($urandom_range(60, 63));
    return ppa;
  endfunction

  function automatic jrec_t random_record(logic [31:0] seq);
    jrec_t rec;
    int unsigned pick;
    int unsigned idx;
    rec = '0;
    rec.seq = seq;
    pick = $urandom_range(0, 99);
    idx = ($urandom_range(0, 1) == 0) ? $urandom_range(0, Capacity + 50) :
          Part1MapBase + $urandom_range(0, Capacity + 50);
    rec.map_idx = MapIdxWidth'(idx);
    if (pick < 45) begin
      rec.typ = JrHost;
      rec.old_loc = '{valid: ($urandom_range(0, 2) != 0), ppa: data_ppa()};
      rec.new_loc = '{valid: 1'b1, ppa: data_ppa()};
    end else if (pick < 55) begin
      rec.typ = JrReloc;
      rec.old_loc = '{valid: 1'b1, ppa: data_ppa()};
      rec.new_loc = '{valid: 1'b1, ppa: data_ppa()};
    end else if (pick < 65) begin
      rec.typ = (pick < 61) ? JrTrim : JrLost;
      rec.old_loc = '{valid: 1'b1, ppa: data_ppa()};
    end else if (pick < 90) begin
      logic [SbWidth-1:0] sb;
      sb = SbWidth'($urandom_range(0, 63));
      rec.typ = (pick < 72) ? JrSbOpen : (pick < 79) ? JrSbClose : (pick < 86) ? JrSbErase : JrSbBad;
      rec.map_idx = MapIdxWidth'({1'($urandom), 3'($urandom_range(0, 5)), sb});
      if (rec.typ == JrSbErase) rec.new_loc.ppa = PpaWidth'($urandom_range(1, 60000));

      // Close as RETIRING now and then, with a close sequence of up to 48 bits
      if (rec.typ == JrSbClose) begin
        logic [47:0] close_seq;
        close_seq = {16'($urandom), 32'($urandom)};
        rec.map_idx[15] = ($urandom_range(0, 3) == 0);
        {rec.old_loc.ppa, rec.new_loc.ppa} = 60'(close_seq);
      end
      if (rec.typ == JrSbBad) begin
        bit program_fail;
        program_fail = ($urandom_range(0, 2) == 0);
        rec.map_idx[15] = program_fail;
        rec.new_loc.valid = 1'b1;
        rec.new_loc.ppa = member_ppa(sb, program_fail ? $urandom_range(0, 63) : 0,
                                     $urandom_range(0, 11) & 11, 0);
      end
    end else begin
      rec.typ = JrEpoch;
      rec.map_idx = MapIdxWidth'($urandom_range(0, 65535));
    end
    return rec;
  endfunction

  // Append a unit of the given number of records
  function automatic void add_unit(int unsigned count, logic [MountEpochWidth-1:0] epoch);
    unit_t u;
    u.first = seq_next;
    u.ppa = ppa_t'({SbWidth'($urandom_range(60, 63)), 19'($urandom)});
    u.epoch = epoch;
    u.torn = 1'b0;
    u.listed = 1'b1;
    u.records = {};
    for (int unsigned k = 0; k < count; k++) begin
      u.records.push_back(random_record(seq_next));
      seq_next++;
    end
    units.push_back(u);
  endfunction

  function automatic void new_scenario();
    units.delete();
    map_j.delete();
    bitmap_j.delete();
    sbt_j.delete();
    bbt_j.delete();
    observed.delete();
    closes.delete();
    flash_oob.delete();
    flash_torn.delete();
    open_sbs.delete();
    dram.delete();
    foreach (table_image[i]) begin
      table_image[i] = '0;
      table_image[i].state = (i < 60) ? SbClosed : SbFree;
    end
    seq_base = 32'hFFFF_FF00 + 32'($urandom_range(0, 200));
    seq_next = seq_base;
    data_seq_max = '0;
    next_data_seq = 48'h0000_0080_0000 + 48'($urandom_range(0, 1000));
    meta_write_seq = ($urandom_range(0, 1) == 0) ? 48'h0000_0100_0000 : 48'h0000_0000_0010;
  endfunction

  function automatic void add_open(logic [SbWidth-1:0] sb, logic part, logic [2:0] owner,
                                   int unsigned full_rows, int unsigned partial, bit torn);
    open_sb_t o;
    o = '{sb: sb, part: part, owner: owner, capacity: 4 * (good_members(sb) - 1) * Pages,
          full_rows: full_rows, partial: partial, torn: torn,
          count: ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 500)};
    table_image[sb].state = SbOpen;
    table_image[sb].part = part;
    table_image[sb].owner = owner;
    table_image[sb].capacity = ValidCountWidth'(o.capacity);
    table_image[sb].count = ValidCountWidth'(o.count);
    program_open(o);
    if (sb < 60) open_sbs.push_back(o);
  endfunction

  // ---------------------------------------------------------------------------
  // Expectation from the journal, the labels and the table
  // ---------------------------------------------------------------------------

  function automatic void expect_walk(ref effect_t expected[$]);
    expected.delete();
    foreach (units[i]) begin
      foreach (units[i].records[k]) begin
        jrec_t rec;
        effect_t e;
        logic [SbWidth-1:0] sb;
        rec = units[i].records[k];
        if (!reached(rec.seq, oldest) || reached(rec.seq, walk_end)) continue;
        e = '{kind: EvUpdate, record: rec, apply: '0, wptr: 0, wptr_part: 0, wptr_value: 0,
              set: '0, bad: '0};
        sb = rec.map_idx[SbWidth-1:0];
        unique case (rec.typ)
          JrHost, JrReloc, JrTrim, JrLost: begin
            int unsigned idx;
            idx = rec.map_idx;
            e.apply.map = map_found(idx) && reached(rec.seq, label_of(map_j, idx >> 10));
            if (rec.old_loc.valid) begin
              e.apply.old_cnt = reached(rec.seq, label_of(sbt_j, rec.old_loc.ppa.block >> 8));
              e.apply.old_bit = (rec.old_loc.ppa.block < 60) &&
                  reached(rec.seq, label_of(bitmap_j, 16 * rec.old_loc.ppa.block + (rec.old_loc.ppa.page >> 7)));
            end
            if (rec.new_loc.valid) begin
              e.apply.new_cnt = reached(rec.seq, label_of(sbt_j, rec.new_loc.ppa.block >> 8));
              e.apply.new_bit = (rec.new_loc.ppa.block < 60) &&
                  reached(rec.seq, label_of(bitmap_j, 16 * rec.new_loc.ppa.block + (rec.new_loc.ppa.page >> 7)));
            end
            // Partition 1 appends sequentially
            if (rec.typ == JrHost && idx >= Part1MapBase && idx < Part1MapBase + Capacity &&
                reached(rec.seq, part_j)) begin
              e.wptr = 1;
              e.wptr_part = 1;
              e.wptr_value = idx - Part1MapBase + 1;
            end
            if (e.apply != '0 || e.wptr) expected.push_back(e);
          end
          JrSbOpen, JrSbClose, JrSbErase: begin
            if (sb < 60 && reached(rec.seq, label_of(sbt_j, sb >> 8))) begin
              e.kind = EvSet;
              e.record = '0;
              e.set.sb = sb;
              e.set.part = rec.map_idx[14];
              e.set.owner = rec.map_idx[13:11];
              if (rec.typ == JrSbErase) begin
                e.set.state = SbFree;
                e.set.owner = '0;
                e.set.load = 1'b1;
                e.set.erase_count = rec.new_loc.ppa[15:0];
              end else begin
                e.set.state = (rec.typ == JrSbOpen) ? SbOpen : rec.map_idx[15] ? SbRetiring : SbClosed;
                e.set.capacity = ValidCountWidth'(4 * (good_members(sb) - 1) * Pages);
                if (rec.typ == JrSbClose) e.set.close_seq = 48'({rec.old_loc.ppa, rec.new_loc.ppa});
              end
              expected.push_back(e);
            end
          end
          JrSbBad: begin
            if (reached(rec.seq, label_of(bbt_j, rec.new_loc.ppa.block >> 9))) begin
              e.kind = EvBad;
              e.record = '0;
              e.bad = '{block: rec.new_loc.ppa.block, member: member_of(rec.new_loc.ppa), bad: 1'b1};
              expected.push_back(e);
            end

            // An erase failure leaves the superblock BAD below MIN_MEMBERS good members
            if (!rec.map_idx[15] && sb < 60 && reached(rec.seq, label_of(sbt_j, sb >> 8)) &&
                good_members(sb) < MinMembers) begin
              e.kind = EvSet;
              e.record = '0;
              e.bad = '0;
              e.set = '0;
              e.set.sb = sb;
              e.set.part = rec.map_idx[14];
              e.set.state = SbBad;
              expected.push_back(e);
            end
          end
          default: ;
        endcase
      end
    end
  endfunction

  function automatic string show(effect_t e);
    unique case (e.kind)
      EvUpdate: return $sformatf("update typ %0d seq %h idx %h apply %b wptr %0d/%0d/%0d", e.record.typ,
                                 e.record.seq, e.record.map_idx, e.apply, e.wptr, e.wptr_part, e.wptr_value);
      EvSet: return $sformatf("set %p", e.set);
      default: return $sformatf("bad block %p", e.bad);
    endcase
  endfunction

  function automatic bit same(effect_t a, effect_t b);
    if (a.kind != b.kind) return 0;
    unique case (a.kind)
      EvUpdate: return a.record == b.record && a.apply == b.apply && a.wptr == b.wptr &&
                       (!a.wptr || (a.wptr_part == b.wptr_part && a.wptr_value == b.wptr_value));
      EvSet: return a.set == b.set;
      default: return a.bad == b.bad;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // One mount's replay
  // ---------------------------------------------------------------------------

  int unsigned total_effects = 0;
  longint      walk_cycles;
  int unsigned walk_records;

  task automatic run_replay(input string name, input bit start_found,
                            input logic [MountEpochWidth-1:0] epoch);
    effect_t expected[$];
    logic [47:0] write_seq;
    longint started;
    int unsigned records;
    records = 0;
    foreach (units[i]) foreach (units[i].records[k]) begin
      if (reached(units[i].records[k].seq, oldest) && !reached(units[i].records[k].seq, walk_end)) records++;
    end
    ctx = '0;
    ctx.oldest_label = oldest;
    ctx.start_found = start_found;
    if (start_found) begin
      ctx.start_ppa = units[0].ppa;
      ctx.start_seq = units[0].first;
      ctx.start_epoch = units[0].epoch;
    end
    ctx.newest_epoch = epoch;
    ctx.write_seq = meta_write_seq;
    started = cycle;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // Walk to its end
    while (!end_valid) begin
      @(posedge clk);
      if (live) $fatal(1, "live before the end");
      if (jrec_valid) $fatal(1, "%s: record appended before the journal is live", name);
      if (cycle - started > 400000) $fatal(1, "%s: no end of the walk (state %0d dispatch %0d reserved %0d expected %h close %0d)", name, dut.state_q, dut.u_apply.ds_q, dut.u_dir.reserved_q, dut.expected_q, dut.u_close.state_q);
    end
    write_seq = (data_seq_max + 1 > meta_write_seq) ? data_seq_max + 1 : meta_write_seq;
    walk_cycles = cycle - started;
    walk_records = records;
    if (end_info.end_seq != walk_end) begin
      $fatal(1, "%s: walk ended at %h, expected %h", name, end_info.end_seq, walk_end);
    end
    if (end_info.write_seq != write_seq) begin
      $fatal(1, "%s: write sequence %h after the walk, expected %h", name, end_info.write_seq, write_seq);
    end
    $display("[%0t] %s: walk ended at %h after %0d cycles, write sequence %h", $time, name,
             end_info.end_seq, cycle - started, end_info.write_seq);

    // Every effect in record order
    expect_walk(expected);
    if (observed.size() != expected.size()) begin
      foreach (observed[i]) if (i < expected.size() && !same(observed[i], expected[i])) begin
        $display("first difference at %0d:\n got      %s\n expected %s", i, show(observed[i]), show(expected[i]));
        break;
      end
      $fatal(1, "%s: %0d effects, expected %0d", name, observed.size(), expected.size());
    end
    foreach (expected[i]) begin
      if (!same(observed[i], expected[i])) begin
        $fatal(1, "%s: effect %0d\n got      %s\n expected %s", name, i, show(observed[i]), show(expected[i]));
      end
    end
    $display("[%0t] %s: %0d effects of %0d records match in order", $time, name, expected.size(), records);
    total_effects += expected.size();
    observed.delete();

    // Close after the journal restarts
    repeat ($urandom_range(1, 40)) @(posedge clk);
    emptied.delete();
    foreach (open_sbs[i]) begin
      if ((open_sbs[i].partial != 0 || open_sbs[i].torn) && open_sbs[i].count != 0) begin
        retiring.push_back(open_sbs[i].sb);
      end
    end
    live <= 1'b1;
    while (!done) begin
      logic [1:0] want;
      @(posedge clk);
      want = '0;
      #1;
      foreach (retiring[i]) want[open_part(retiring[i])] = 1'b1;
      if (zero_valid && emptied.size() != 0 && zero_sb == emptied[$]) want[open_part(zero_sb)] = 1'b1;
      if (collect & ~want) $fatal(1, "%s: GC runs on partitions %b, only %b hold RETIRING units", name, collect, want);
      if (cycle - started > 800000) $fatal(1, "%s: close did not finish", name);
    end
    if (retiring.size() != 0) $fatal(1, "%s: done with %0d superblocks still to relocate", name, retiring.size());
    live <= 1'b0;
    if (error) $fatal(1, "%s: replay error", name);
    if (observed.size() != open_sbs.size() || closes.size() != open_sbs.size()) begin
      $fatal(1, "%s: %0d sets and %0d records for %0d open superblocks", name, observed.size(),
             closes.size(), open_sbs.size());
    end
    foreach (open_sbs[i]) begin
      sb_set_t want;
      jrec_t rec;
      want = '0;
      want.sb = open_sbs[i].sb;
      want.state = (open_sbs[i].partial != 0 || open_sbs[i].torn) ? SbRetiring : SbClosed;
      want.part = open_sbs[i].part;
      want.owner = open_sbs[i].owner;
      want.capacity = ValidCountWidth'(open_sbs[i].capacity);
      want.close_seq = write_seq;
      if (observed[i].kind != EvSet || observed[i].set != want) begin
        $fatal(1, "%s: close %0d\n got      %p\n expected %p", name, i, observed[i].set, want);
      end
      rec = '0;
      rec.typ = JrSbClose;
      rec.map_idx = MapIdxWidth'({want.state == SbRetiring, open_sbs[i].part, open_sbs[i].owner, open_sbs[i].sb});
      {rec.old_loc.ppa, rec.new_loc.ppa} = 60'(write_seq);
      if (closes[i] != rec) $fatal(1, "%s: close record %p", name, closes[i]);
    end
    $display("[%0t] %s: %0d open superblocks closed, %0d with an unfinished row, %0d relocated by GC", $time, name,
             open_sbs.size(), open_sbs.size() - open_sbs.find with (item.partial == 0 && !item.torn).size(),
             emptied.size());
    observed.delete();
    closes.delete();
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    start <= 1'b0;
    live <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    void'($urandom(32'h5eed_0007));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'd2;
    cfg.dies_per_ch = 3'd2;
    cfg.planes = 2'd2;
    cfg.blocks = 12'd64;
    cfg.pages = 12'(Pages);
    cfg.scratch_base = ScratchBase;
    cfg.meta_sb_first = 11'd60;
    cfg.min_members = 7'(MinMembers);
    cfg.meta_sb_last = 11'd63;
    cfg.part[0] = '{enable: 1'b1, mode: ModeRandom, policy: GcGreedy, op_pct: 7'd7, sb_first: 11'd0,
                    sb_last: 11'd29, map_base: '0, capacity: 31'(Capacity)};
    cfg.part[1] = '{enable: 1'b1, mode: ModeSeqAppend, policy: GcGreedy, op_pct: 7'd7,
                    sb_first: 11'd30, sb_last: 11'd59, map_base: 30'(Part1MapBase),
                    capacity: 31'(Capacity)};
    start = 1'b0;
    live = 1'b0;
    ctx = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Full units and early closed ones, ending at a unit that is not in the directory
    $display("[%0t] case 1: walk to a missing unit, sequences wrap", $time);
    new_scenario();
    add_unit(256, 8'd4);
    add_unit(256, 8'd4);
    add_unit(120, 8'd4);
    add_unit(256, 8'd4);
    add_unit(37, 8'd4);
    oldest = units[0].first + 90;
    walk_end = seq_next;
    label_low = oldest;
    label_span = seq_next - oldest + 20;
    part_j = new_label();
    add_open(11'd5, 1'b0, 3'd0, 3, 0, 0);
    add_open(11'd7, 1'b0, 3'd2, 1, 0, 0);
    add_open(11'd33, 1'b1, 3'd4, 2, 3, 0);
    add_open(11'd43, 1'b1, 3'd5, 4, 0, 0);
    add_open(11'd61, 1'b0, 3'd1, 1, 0, 0);
    run_replay("case 1", 1'b1, 8'd4);

    // A unit of an older epoch after the chain is a gap
    $display("[%0t] case 2: a unit of an older epoch ends the walk", $time);
    new_scenario();
    add_unit(256, 8'd7);
    add_unit(200, 8'd8);
    add_unit(256, 8'd8);
    walk_end = seq_next;
    add_unit(256, 8'd6);
    add_unit(256, 8'd6);
    oldest = units[0].first;
    label_low = oldest;
    label_span = walk_end - oldest;
    part_j = new_label();
    add_open(11'd12, 1'b0, 3'd2, 0, 4, 1);
    add_open(11'd40, 1'b1, 3'd3, 5, 0, 0);
    run_replay("case 2", 1'b1, 8'd8);

    // A unit stranded 200 mounts back is older still, and one 30,000 mounts back
    // across the wrap of the epoch as well
    $display("[%0t] case 2b: units stranded many mounts back end the walk", $time);
    new_scenario();
    add_unit(256, 16'd300);
    add_unit(256, 16'd300);
    walk_end = seq_next;
    add_unit(256, 16'd100);
    oldest = units[0].first;
    label_low = oldest;
    label_span = walk_end - oldest;
    part_j = new_label();
    run_replay("case 2b", 1'b1, 16'd300);
    new_scenario();
    add_unit(256, 16'd2000);
    walk_end = seq_next;
    add_unit(256, 16'd37536);
    oldest = units[0].first;
    label_low = oldest;
    label_span = walk_end - oldest;
    part_j = new_label();
    run_replay("case 2b", 1'b1, 16'd2000);

    // Reset in the middle of a walk, then a torn unit ends the next one
    $display("[%0t] case 3: reset during a walk", $time);
    new_scenario();
    for (int k = 0; k < 6; k++) add_unit(256, 8'd2);
    oldest = units[0].first;
    walk_end = seq_next;
    label_low = oldest;
    label_span = 3000;
    part_j = new_label();
    fork
      run_replay("case 3", 1'b1, 8'd2);
      begin
        repeat ($urandom_range(2000, 5000)) @(posedge clk);
      end
    join_any
    disable fork;
    reset_all();
    $display("[%0t] case 3: reset, torn unit in the next walk", $time);
    new_scenario();
    add_unit(256, 8'd2);
    add_unit(256, 8'd2);
    units[$].torn = 1'b1;
    walk_end = units[$].first;
    add_unit(256, 8'd2);
    oldest = units[0].first + 100;
    label_low = oldest;
    label_span = 600;
    part_j = new_label();
    add_open(11'd20, 1'b0, 3'd1, 2, 7, 0);
    run_replay("case 3", 1'b1, 8'd2);

    // No unit holds the oldest label: nothing to replay, the close still runs
    $display("[%0t] case 4: nothing to replay", $time);
    new_scenario();
    add_unit(256, 8'd1);
    oldest = seq_next;
    walk_end = oldest;
    label_low = oldest;
    label_span = 10;
    part_j = oldest;
    add_open(11'd1, 1'b0, 3'd0, 1, 0, 0);
    run_replay("case 4", 1'b0, 8'd1);

    // The start unit ends below the oldest label and no unit follows it, as on a
    // retired member that kept it after the log reclaimed the rest: the end is
    // the oldest label, not the gap below it
    $display("[%0t] case 4b: start unit ends below the oldest label", $time);
    new_scenario();
    add_unit(100, 8'd1);
    oldest = seq_next + 60;
    walk_end = oldest;
    label_low = oldest;
    label_span = 10;
    part_j = oldest;
    add_open(11'd3, 1'b0, 3'd0, 1, 0, 0);
    run_replay("case 4b", 1'b1, 8'd2);

    // Throughput with every port ready and directory answers 40 to 100 cycles late, as from DRAM
    $display("[%0t] case 5: replay rate at DRAM latency", $time);
    new_scenario();
    for (int k = 0; k < 4; k++) add_unit(256, 8'd3);
    oldest = units[0].first;
    walk_end = seq_next;
    label_low = oldest;
    label_span = 1100;
    part_j = new_label();
    ready_pct = 100;
    dir_latency_min = 40;
    dir_latency_max = 100;
    run_replay("case 5", 1'b1, 8'd3);
    $display("[%0t] case 5: %0d records in %0d cycles, %.2f cycles per record", $time, walk_records,
             walk_cycles, real'(walk_cycles) / real'(walk_records));

    $display("[%0t] %0d effects checked, %0d directory lookups, %0d unit reads, %0d OOB reads",
             $time, total_effects, dir_lookups, unit_reads, oob_reads);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #200ms;
    $fatal(1, "timeout");
  end

endmodule
