// Garbage collection testbench

module tb_gc;
  import mw_pkg::*;

  localparam int unsigned Channels = 2;
  localparam int unsigned Dies = 2;
  localparam int unsigned Planes = 2;
  localparam int unsigned Pages = 4;
  localparam int unsigned Members = Channels * Dies * Planes;
  localparam int unsigned DataPerRow = (Members - 1) * UnitsPerPlanePage;
  localparam int unsigned Capacity = Pages * DataPerRow;
  localparam int unsigned NumBlocks = 32;
  localparam int unsigned MapSpan = 600;
  localparam int unsigned BucketShift = 4;
  localparam int unsigned GcStart = 4;
  localparam int unsigned GcReserve = 2;
  localparam int unsigned PaceLimit = 64;
  localparam int unsigned MinGain = Members * UnitsPerPlanePage;
  localparam int unsigned SbUnits = Capacity;
  localparam int unsigned WearSlack = 64;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam logic [AddrWidth-1:0] MapBase = 40'h10_0000_0000;
  localparam logic [AddrWidth-1:0] BitmapBase = 40'h20_0000_0000;
  localparam logic [AddrWidth-1:0] ScratchBase = 40'h30_0000_0000;

  // Victim range, host and GC destinations of each partition
  localparam int unsigned PartFirst[2] = '{0, 14};
  localparam int unsigned PartLast[2] = '{13, 27};
  localparam int unsigned HostDest[2] = '{12, 26};
  localparam int unsigned GcDest[2] = '{13, 27};
  localparam int unsigned MapFirst[2] = '{0, 10000};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  cfg_t                            cfg;
  logic                            state_ready;
  logic                            pwr_fail;
  logic          [  1:0][SbWidth:0] free_count;
  logic          [WriteSeqWidth-1:0] write_seq;
  logic                            victim_req_valid;
  logic                            victim_req_part;
  logic                            victim_req_ready;
  logic                            victim_rsp_valid;
  logic          [    SbWidth-1:0] victim_rsp_sb;
  logic                            victim_rsp_empty;
  logic                            scan_req_valid;
  logic          [    SbWidth-1:0] scan_req_start;
  logic                            scan_req_ready;
  sb_scan_t                        scan;
  logic                            scan_valid;
  logic                            zero_valid;
  logic          [    SbWidth-1:0] zero_sb;
  logic                            info_req_valid;
  logic          [    SbWidth-1:0] info_req_sb;
  logic                            info_req_ready;
  logic                            info_rsp_valid;
  sb_entry_t                       info_rsp;
  sb_set_t                         set;
  logic                            set_valid;
  logic                            set_ready;
  logic                            event_owed;
  logic                            mask_req_valid;
  logic          [    SbWidth-1:0] mask_req_sb;
  logic                            mask_req_ready;
  logic                            mask_rsp_valid;
  logic          [ MaxMembers-1:0] mask_rsp;
  bbt_wr_t                         bbt_wr;
  logic                            bbt_wr_valid;
  logic                            bbt_ready;
  mapc_req_t                       mapc_req;
  logic                            mapc_valid;
  logic                            mapc_ready;
  mapc_rsp_t                       mapc_rsp;
  logic                            mapc_rsp_valid;
  rd_req_t                         rd_req;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  rd_done_t                        rd_done;
  logic                            rd_done_valid;
  logic          [    NumTags-1:0] rd_busy;
  erase_req_t                      erase_req;
  logic                            erase_valid;
  logic                            erase_ready;
  erase_done_t                     erase_done;
  logic                            erase_done_valid;
  jrec_t                           jrec;
  logic                            jrec_valid;
  logic                            jrec_ready;
  logic          [ JrnlSeqWidth-1:0] jrnl_head;
  logic          [ JrnlSeqWidth-1:0] jrnl_durable;
  upd_req_t                        upd_req;
  logic                            upd_req_valid;
  logic                            upd_req_ready;
  upd_done_t                       upd_done;
  logic                            upd_done_valid;
  gc_unit_t                        gc_unit;
  logic                            gc_unit_valid;
  logic                            gc_unit_ready;
  gc_unit_done_t                   gc_done;
  logic                            gc_done_valid;
  pace_evt_t                       pace_evt;
  logic          [            1:0] host_placed;
  logic          [            1:0] gc_placed;
  logic          [            1:0] host_waiting;
  logic          [            1:0] pace_hold;
  gc_stat_t                        stat;
  gc_room_t                        gc_room;
  gc_part_status_t                 part_status;

  mw_gc dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .state_ready_i     (state_ready),
    .mount_collect_i   (2'b00),
    .pwr_fail_i        (pwr_fail),
    .free_count_i      (free_count),
    .write_seq_i       (write_seq),
    .gc_room_i         (gc_room),
    .part_status_o     (part_status),
    .victim_req_valid_o(victim_req_valid),
    .victim_req_part_o (victim_req_part),
    .victim_req_ready_i(victim_req_ready),
    .victim_rsp_valid_i(victim_rsp_valid),
    .victim_rsp_sb_i   (victim_rsp_sb),
    .victim_rsp_empty_i(victim_rsp_empty),
    .scan_req_valid_o  (scan_req_valid),
    .scan_req_start_o  (scan_req_start),
    .scan_req_ready_i  (scan_req_ready),
    .scan_i            (scan),
    .scan_valid_i      (scan_valid),
    .zero_valid_i      (zero_valid),
    .zero_sb_i         (zero_sb),
    .info_req_valid_o  (info_req_valid),
    .info_req_sb_o     (info_req_sb),
    .info_req_ready_i  (info_req_ready),
    .info_rsp_valid_i  (info_rsp_valid),
    .info_rsp_i        (info_rsp),
    .set_o             (set),
    .set_valid_o       (set_valid),
    .set_ready_i       (set_ready),
    .event_owed_o      (event_owed),
    .mask_req_valid_o  (mask_req_valid),
    .mask_req_sb_o     (mask_req_sb),
    .mask_req_ready_i  (mask_req_ready),
    .mask_rsp_valid_i  (mask_rsp_valid),
    .mask_rsp_i        (mask_rsp),
    .bbt_wr_o          (bbt_wr),
    .bbt_wr_valid_o    (bbt_wr_valid),
    .bbt_ready_i       (bbt_ready),
    .mapc_req_o        (mapc_req),
    .mapc_valid_o      (mapc_valid),
    .mapc_ready_i      (mapc_ready),
    .mapc_rsp_i        (mapc_rsp),
    .mapc_rsp_valid_i  (mapc_rsp_valid),
    .rd_req_o          (rd_req),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready),
    .rd_done_i         (rd_done),
    .rd_done_valid_i   (rd_done_valid),
    .rd_busy_i         (rd_busy),
    .erase_o           (erase_req),
    .erase_valid_o     (erase_valid),
    .erase_ready_i     (erase_ready),
    .erase_done_i      (erase_done),
    .erase_done_valid_i(erase_done_valid),
    .jrec_o            (jrec),
    .jrec_valid_o      (jrec_valid),
    .jrec_ready_i      (jrec_ready),
    .jrnl_head_i       (jrnl_head),
    .jrnl_durable_i    (jrnl_durable),
    .upd_req_o         (upd_req),
    .upd_req_valid_o   (upd_req_valid),
    .upd_req_ready_i   (upd_req_ready),
    .upd_done_i        (upd_done),
    .upd_done_valid_i  (upd_done_valid),
    .gc_unit_o         (gc_unit),
    .gc_unit_valid_o   (gc_unit_valid),
    .gc_unit_ready_i   (gc_unit_ready),
    .gc_done_i         (gc_done),
    .gc_done_valid_i   (gc_done_valid),
    .pace_evt_i        (pace_evt),
    .pace_hold_o       (pace_hold),
    .stat_o            (stat)
  );

  assign pace_evt = '{host_placed: host_placed, gc_placed: gc_placed, host_waiting: host_waiting};

  always_comb begin
    for (int p = 0; p < 2; p++) gc_room[p] = ValidCountWidth'(tb_room[p]);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Fresh random numbers every cycle for the ready inputs
  logic [31:0] rnd [10];

  always @(posedge clk) begin
    for (int k = 0; k < 10; k++) rnd[k] <= $urandom;
  end

  // Variable loop bounds keep the model loops rolled
  int parts_total = 2;
  int bucket_total = NumBuckets;
  int member_total = Members;
  int page_total = Pages;
  int unit_total = UnitsPerPlanePage;
  int tag_total = NumTags;
  int bit_total = 32;
  int plane_total = MaxPlanes;
  int block_total = NumBlocks;

  int unsigned errors = 0;
  int unsigned cycles = 0;

  function automatic void fail(string what);
    errors++;
    $error("[%0t] %s", $time, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Array model: superblock table, map_model, OOB and media state
  // ---------------------------------------------------------------------------

  typedef struct {
    sb_state_e   state;
    int unsigned part;
    int unsigned count;
    int unsigned capacity;
    int unsigned erase_count;
    int unsigned owner;
    longint unsigned close_seq;
    bit [MaxMembers-1:0] mask;
  } sb_t;

  sb_t         sbt [MaxSuperblocks];
  int unsigned bucket_list [2][NumBuckets][$];
  map_entry_t  map_model [int unsigned];
  int unsigned owner_of [int unsigned];  // valid PPA -> map_model index
  oob_t        oob_of [int unsigned];
  int unsigned uncorr [int unsigned];
  int unsigned dest_next [2];
  longint unsigned seq_next = 1;
  int unsigned zero_queue [$];
  int unsigned scan_blocks = NumBlocks;
  bit unique_fill = 1'b0;
  int unsigned unique_next [2];

  function automatic int unsigned ppa_key(ppa_t ppa);
    return int'(ppa);
  endfunction

  function automatic int unsigned bucket_of(int unsigned count);
    int unsigned scaled;
    scaled = count >> BucketShift;
    return (scaled > 31) ? 31 : scaled;
  endfunction

  function automatic int unsigned part_of_idx(int unsigned idx);
    return (idx >= MapFirst[1]) ? 1 : 0;
  endfunction

  function automatic void unlist(int unsigned sb);
    for (int p = 0; p < parts_total; p++) begin
      for (int b = 0; b < bucket_total; b++) begin
        foreach (bucket_list[p][b][k]) begin
          if (bucket_list[p][b][k] == sb) begin
            bucket_list[p][b].delete(k);
            return;
          end
        end
      end
    end
  endfunction

  // Count changes move a CLOSED entry when its bucket changes
  function automatic void count_change(int unsigned sb, bit inc);
    int unsigned old_count;
    old_count = sbt[sb].count;
    if (inc) begin
      sbt[sb].count++;
    end else begin
      if (sbt[sb].count == 0) fail($sformatf("count of superblock %0d below zero", sb));
      sbt[sb].count--;
      if (sbt[sb].count == 0) zero_queue.push_back(sb);
    end
    if ((sbt[sb].state == SbClosed) && (bucket_of(old_count) != bucket_of(sbt[sb].count))) begin
      unlist(sb);
      bucket_list[sbt[sb].part][bucket_of(sbt[sb].count)].push_back(sb);
    end
  endfunction

  // Point a map_model index at a new location (or unmap it) with count side effects
  function automatic void remap(int unsigned idx, map_entry_t entry);
    if (map_model.exists(idx) && map_model[idx].valid) begin
      if (!map_model[idx].lost) begin
        owner_of.delete(ppa_key(map_model[idx].ppa));
        count_change(map_model[idx].ppa.block, 1'b0);
      end
    end
    map_model[idx] = entry;
    if (entry.valid && !entry.lost) begin
      owner_of[ppa_key(entry.ppa)] = idx;
      count_change(entry.ppa.block, 1'b1);
    end
  endfunction

  function automatic ppa_t member_ppa(int unsigned sb, int unsigned page, int unsigned member,
                                      int unsigned unit);
    ppa_t ppa;
    ppa.block = SbWidth'(sb);
    ppa.page  = PageWidth'(page);
    ppa.ch    = ChWidth'(member >> 3);
    ppa.die   = DieWidth'((member >> 1) & 3);
    ppa.plane = PlaneWidth'(member & 1);
    ppa.unit  = UnitWidth'(unit);
    return ppa;
  endfunction

  // Stripe order: die programs channel first, plane 0 old_count plane 1
  function automatic int unsigned stripe_member(int unsigned k);
    int unsigned plane;
    int unsigned ch;
    int unsigned die;
    plane = k % Planes;
    ch    = (k / Planes) % Channels;
    die   = k / (Planes * Channels);
    return (ch << 3) | (die << 1) | plane;
  endfunction

  function automatic bit [MaxMembers-1:0] full_mask();
    bit [MaxMembers-1:0] mask;
    mask = '0;
    for (int k = 0; k < member_total; k++) mask[stripe_member(k)] = 1'b1;
    return mask;
  endfunction

  // Program a whole superblock with host units of random map_model indexes and
  // close it; the last good member of each row holds the parity OOB
  function automatic void fill_superblock(int unsigned sb, int unsigned part, sb_state_e state);
    int unsigned parity;
    sbt[sb].state = SbOpen;
    sbt[sb].part = part;
    sbt[sb].owner = part * 3;
    sbt[sb].capacity = 0;
    parity = 0;
    for (int k = 0; k < member_total; k++) begin
      if (sbt[sb].mask[stripe_member(k)]) parity = stripe_member(k);
    end
    for (int page = 0; page < page_total; page++) begin
      oob_t parity_oob [UnitsPerPlanePage];
      for (int u = 0; u < unit_total; u++) parity_oob[u] = '0;
      for (int k = 0; k < member_total; k++) begin
        int unsigned m;
        m = stripe_member(k);
        if (!sbt[sb].mask[m] || (m == parity)) continue;
        for (int u = 0; u < unit_total; u++) begin
          int unsigned idx;
          ppa_t ppa;
          oob_t oob;
          if (unique_fill) begin
            idx = MapFirst[part] + unique_next[part];
            unique_next[part]++;
          end else begin
            idx = MapFirst[part] + $urandom_range(0, MapSpan - 1);
          end
          ppa = member_ppa(sb, page, m, u);
          oob = '0;
          oob.kind = OobHost;
          oob.seq = seq_next++;
          oob.aux = 16'({part[0], 3'(part * 3)});
          oob.word = idx;
          oob_of[ppa_key(ppa)] = oob;
          uncorr.delete(ppa_key(ppa));
          remap(idx, '{valid: 1'b1, lost: 1'b0, ppa: ppa});
          parity_oob[u] ^= oob;
          sbt[sb].capacity++;
        end
      end
      for (int u = 0; u < unit_total; u++) begin
        oob_t oob;
        oob = parity_oob[u];
        oob.kind = OobParity;
        oob_of[ppa_key(member_ppa(sb, page, parity, u))] = oob;
      end
    end
    sbt[sb].state = state;
    sbt[sb].close_seq = seq_next;
    seq_next += $urandom_range(0, 40);
    if (state == SbClosed) bucket_list[part][bucket_of(sbt[sb].count)].push_back(sb);
  endfunction

  function automatic ppa_t dest_ppa(int unsigned part, bit gc);
    ppa_t ppa;
    int unsigned n;
    n = dest_next[part]++;
    ppa = '0;
    ppa.block = SbWidth'(gc ? GcDest[part] : HostDest[part]);
    ppa.page = PageWidth'(n / 32);
    ppa.ch = ChWidth'((n / 8) % 4);
    ppa.die = DieWidth'((n / 2) % 4);
    ppa.plane = PlaneWidth'(n % 2);
    ppa.unit = UnitWidth'((n / 128) % 4);
    return ppa;
  endfunction

  function automatic int unsigned free_in(int unsigned part);
    int unsigned n;
    n = 0;
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if (sbt[sb].state == SbFree) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Superblock table ports
  // ---------------------------------------------------------------------------

  int victim_latency = 2;
  int scan_gap_pct = 20;

  sb_entry_t entry_view [MaxSuperblocks];

  function automatic sb_entry_t entry_of(int unsigned sb);
    sb_entry_t e;
    e.count       = ValidCountWidth'(sbt[sb].count);
    e.capacity    = ValidCountWidth'(sbt[sb].capacity);
    e.erase_count = EraseCountWidth'(sbt[sb].erase_count);
    e.state       = sbt[sb].state;
    e.part        = sbt[sb].part[0];
    e.owner       = StreamWidth'(sbt[sb].owner);
    e.close_seq   = sbt[sb].close_seq;
    return e;
  endfunction

  function automatic int greedy_head(int unsigned part);
    for (int b = 0; b < bucket_total; b++) begin
      if (bucket_list[part][b].size() != 0) return int'(bucket_list[part][b][0]);
    end
    return -1;
  endfunction

  // Victim port: ready after a short wait, the answer one cycle later
  int unsigned victim_wait = 0;

  always @(posedge clk) begin
    victim_rsp_valid <= 1'b0;
    if (!rst_n) begin
      victim_wait <= 0;
    end else if (victim_req_valid && victim_req_ready) begin
      int head;
      head = greedy_head(victim_req_part);
      victim_rsp_valid <= 1'b1;
      victim_rsp_empty <= (head < 0);
      victim_rsp_sb <= (head < 0) ? '0 : SbWidth'(head);
      victim_wait <= 0;
    end else if (victim_req_valid) begin
      victim_wait <= victim_wait + 1;
    end
  end
  assign victim_req_ready = victim_req_valid && (victim_wait >= victim_latency);

  // Scan port: beats of four entries from the start to the end of the table
  logic scan_busy = 1'b0;
  int unsigned scan_base;
  longint unsigned scan_start_time;

  assign scan_req_ready = !scan_busy;

  always @(posedge clk) begin
    scan_valid <= 1'b0;
    if (!rst_n) begin
      scan_busy <= 1'b0;
    end else if (scan_req_valid && scan_req_ready) begin
      scan_busy <= 1'b1;
      scan_base <= scan_req_start;
      scan_start_time <= cycles;
    end else if (scan_busy && ($urandom_range(0, 99) >= scan_gap_pct)) begin
      scan_valid <= 1'b1;
      scan.base <= SbWidth'(scan_base);
      for (int j = 0; j < ScanWidth; j++) begin
        scan.entry[j] <= entry_of((scan_base + j) % MaxSuperblocks);
      end
      scan_base <= scan_base + ScanWidth;
      if (scan_base + ScanWidth >= scan_blocks) scan_busy <= 1'b0;
    end
  end

  // Info port
  int unsigned info_pending [$];
  sb_entry_t   info_given [MaxSuperblocks];

  assign info_req_ready = (rnd[0][1:0] != 0);

  always @(posedge clk) begin
    info_rsp_valid <= 1'b0;
    if (!rst_n) begin
      info_pending.delete();
    end else begin
      if (info_req_valid && info_req_ready) info_pending.push_back(info_req_sb);
      if ((info_pending.size() != 0) && ($urandom_range(0, 2) == 0)) begin
        int unsigned sb;
        sb = info_pending.pop_front();
        info_rsp_valid <= 1'b1;
        info_rsp <= entry_of(sb);
        info_given[sb] = entry_of(sb);
      end
    end
  end

  // Zero pulses, one a cycle
  always @(posedge clk) begin
    zero_valid <= 1'b0;
    if (rst_n && (zero_queue.size() != 0)) begin
      zero_valid <= 1'b1;
      zero_sb <= SbWidth'(zero_queue.pop_front());
    end
  end

  // Mask port
  always @(posedge clk) begin
    mask_rsp_valid <= 1'b0;
    if (rst_n && mask_req_valid && mask_req_ready) begin
      mask_rsp_valid <= 1'b1;
      mask_rsp <= sbt[mask_req_sb].mask;
    end
  end
  assign mask_req_ready = rnd[1][0];

  // ---------------------------------------------------------------------------
  // Victim checks on the set port
  // ---------------------------------------------------------------------------

  typedef enum int {
    KindRetiring,
    KindSetAside,
    KindWear,
    KindPolicy
  } victim_kind_e;

  int expected_victim [2];  // -1: not checked
  victim_kind_e expected_kind [2];
  bit wear_last [2];
  int unsigned alternations = 0;
  int unsigned victim_log [$];
  longint unsigned victim_set_time [2];
  int unsigned set_aside_seen = 0;
  int unsigned fits_checked = 0;
  bit check_fit = 1'b0;
  int tb_room [2];
  bit room_track = 1'b0;
  int unsigned victims_seen = 0;
  int unsigned victims_checked = 0;
  int unsigned wear_nominations = 0;
  int unsigned erased_seen = 0;
  int unsigned bad_seen = 0;
  int unsigned latched_valid [2];
  bit          latch_pending = 1'b0;
  int unsigned latch_part;
  int unsigned latch_valid;
  int unsigned latch_invalid;
  int unsigned latch_capacity;
  int unsigned latched_invalid [2];
  int unsigned latched_capacity [2];
  longint unsigned scan_pass_cycles = 0;
  longint unsigned zero_head [MaxSuperblocks];
  bit snapshot_tags [MaxSuperblocks][int];
  int unsigned tag_gen [NumTags];
  int unsigned snap_gen [MaxSuperblocks][NumTags];
  bit erase_seen [MaxSuperblocks];
  bit [MaxMembers-1:0] erase_failed_members [MaxSuperblocks];
  bit [MaxMembers-1:0] erase_done_members [MaxSuperblocks];
  int unsigned bad_records [MaxSuperblocks];
  bit [MaxMembers-1:0] bad_recorded [MaxSuperblocks];
  bit erase_record [MaxSuperblocks];

  // A table write is owed from the cycle after its record to its handshake
  bit owed_model = 1'b0;
  int unsigned bad_before_last = 0;

  assign set_ready = set_valid && (rnd[2][1:0] == 0);

  always @(posedge clk) begin
    if (rst_n && set_valid && set_ready) begin
      int unsigned sb;
      sb = set.sb;
      unique case (set.state)
        SbVictim: begin
          victim_kind_e kind;
          victims_seen++;
          if ((sbt[sb].state != SbClosed) && (sbt[sb].state != SbRetiring) &&
              !((sbt[sb].state == SbSetAside) && (sbt[sb].count == 0)))
            fail($sformatf("victim %0d is %s with count %0d", sb, sbt[sb].state.name(), sbt[sb].count));
          if ((sb < PartFirst[set.part]) || (sb > PartLast[set.part]) || (sbt[sb].part != set.part))
            fail($sformatf("victim %0d outside partition %0d", sb, set.part));
          if ((set.capacity != sbt[sb].capacity) || (set.owner != sbt[sb].owner) ||
              (set.close_seq != sbt[sb].close_seq))
            fail($sformatf("victim %0d set loses its capacity, owner or close sequence", sb));
          kind = scan_seen[set.part] ? scan_kind[set.part] : kind_of(sb, set.part);

          // A superblock that the host closes during the scan may be seen by it or not, so
          // the coldest at the end of the scan is accepted as well as the predicted one
          if ((kind == KindWear) && (int'(sb) != scan_victim[set.part]) &&
              (int'(sb) != coldest(set.part)))
            fail($sformatf("victim %0d taken where superblock %0d was nominated, %0d at the scan end",
                           sb, scan_victim[set.part], coldest(set.part)));
          scan_seen[set.part] = 1'b0;
          if ((kind == KindPolicy) && (sbt[sb].capacity < sbt[sb].count + MinGain))
            fail($sformatf("policy victim %0d gains %0d of %0d, below the minimum %0d", sb,
                           sbt[sb].capacity - sbt[sb].count, sbt[sb].capacity, MinGain));
          if (check_fit) begin
            int unsigned need;
            int unsigned room;
            need = sbt[sb].count;
            for (int v = 0; v < block_total; v++) begin
              if ((sbt[v].state == SbVictim) && (sbt[v].part == set.part))
                need += sbt[v].count - relocs_open[v];
            end
            room = tb_room[set.part] + ((free_in(set.part) > 1) ? free_in(set.part) - 1 : 0) * SbUnits;
            fits_checked++;
            if ((sbt[sb].count != 0) && (need > room))
              fail($sformatf("victim %0d needs %0d units of room, %0d left", sb, need, room));
          end
          if (kind == KindWear) begin
            wear_last[set.part] = 1'b1;
          end else if (kind == KindPolicy) begin
            if (wear_last[set.part] && (coldest(set.part) >= 0)) alternations++;
            wear_last[set.part] = 1'b0;
          end
          if (expected_victim[set.part] >= 0) begin
            victims_checked++;
            if ((sbt[sb].state == SbClosed) && (cfg.wl_threshold < 256) && wear_spread(set.part))
              wear_nominations++;
            if (sb != expected_victim[set.part])
              fail($sformatf("partition %0d victim %0d, expected %0d", set.part, sb,
                             expected_victim[set.part]));
          end
          expected_victim[set.part] = -1;
          victim_log.push_back(sb);
          victim_set_time[set.part] = cycles;
          if ((kind == KindWear) && (set.part == 0)) wear_window_open(sb);
          latch_pending = (kind != KindWear);
          latch_part = set.part;
          latch_valid = info_given[sb].count;
          latch_invalid = info_given[sb].capacity - info_given[sb].count;
          latch_capacity = info_given[sb].capacity;
          unlist(sb);
          sbt[sb].state = SbVictim;
          erase_seen[sb] = 1'b0;
          erase_failed_members[sb] = '0;
          erase_done_members[sb] = '0;
          bad_records[sb] = 0;
          bad_recorded[sb] = '0;
          erase_record[sb] = 1'b0;
          if (sbt[sb].count == 0) note_zero(sb);
        end
        SbFree, SbBad: begin
          bit [MaxMembers-1:0] left;
          int unsigned good;
          if (sbt[sb].state != SbVictim) fail($sformatf("free of %0d in %s", sb, sbt[sb].state.name()));
          if (erase_done_members[sb] != sbt[sb].mask)
            fail($sformatf("superblock %0d set old_count every member erase returned", sb));
          left = sbt[sb].mask & ~erase_failed_members[sb];
          good = $countones(left);
          if ((set.state == SbFree) != (good >= cfg.min_members))
            fail($sformatf("superblock %0d set %s with %0d good members", sb, set.state.name(), good));
          if (!owed_model) fail($sformatf("superblock %0d set %s without its record", sb, set.state.name()));
          owed_model <= 1'b0;
          // BAD follows the SB_BAD record that left fewer than MIN_MEMBERS, FREE every record
          if ((set.state == SbBad) &&
              ($countones(sbt[sb].mask & ~bad_recorded[sb]) != int'(cfg.min_members) - 1))
            fail($sformatf("superblock %0d set BAD with %0d members left by its records", sb,
                           $countones(sbt[sb].mask & ~bad_recorded[sb])));
          if ((set.state == SbFree) && (bad_records[sb] != $countones(erase_failed_members[sb])))
            fail($sformatf("superblock %0d has %0d SB_BAD records for %0d failed members", sb,
                           bad_records[sb], $countones(erase_failed_members[sb])));
          if ((set.state == SbBad) && (bad_recorded[sb] != erase_failed_members[sb])) bad_before_last++;
          if ((set.state == SbFree) != erase_record[sb])
            fail($sformatf("superblock %0d SB_ERASE record missing or extra", sb));
          if (set.bump_erase != (set.state == SbFree)) fail("erase count bump wrong");
          sbt[sb].mask = left;
          sbt[sb].state = set.state;
          sbt[sb].count = 0;
          if (set.state == SbFree) begin
            sbt[sb].erase_count++;
            erased_seen++;
          end else begin
            bad_seen++;
          end
        end
        SbSetAside: begin
          if (sbt[sb].state != SbVictim) fail($sformatf("set-aside of %0d in %s", sb, sbt[sb].state.name()));
          if (sbt[sb].count == 0) fail($sformatf("set-aside of %0d with a count of zero", sb));
          foreach (owner_of[k]) begin
            ppa_t ppa;
            ppa = PpaWidth'(k);
            if ((ppa.block == sb) && !unrebuildable(ppa))
              fail($sformatf("set-aside of %0d keeps map index %0d, which can be moved", sb, owner_of[k]));
          end
          sbt[sb].state = SbSetAside;
          set_aside_seen++;
        end
        default: fail($sformatf("unexpected set state %s", set.state.name()));
      endcase
    end
  end

  // Read tags and journal head when a victim's count reaches zero
  function automatic void note_zero(int unsigned sb);
    zero_head[sb] = jrnl_head;
    for (int t = 0; t < tag_total; t++) snap_gen[sb][t] = rd_busy[t] ? tag_gen[t] : 32'hffff_ffff;
  endfunction

  always @(posedge clk) begin
    if (rst_n && zero_valid && (sbt[zero_sb].state == SbVictim)) note_zero(zero_sb);
  end

  // A unit whose OOB cannot be rebuilt: it and another member of its parity group are uncorrectable
  function automatic bit unrebuildable(ppa_t ppa);
    int unsigned own;
    if (!uncorr.exists(ppa_key(ppa))) return 1'b0;
    own = member_of(ppa);
    for (int m = 0; m < MaxMembers; m++) begin
      if ((m != own) && sbt[ppa.block].mask[m] &&
          uncorr.exists(ppa_key(member_ppa(ppa.block, ppa.page, m, ppa.unit))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Kind of a victim that was not predicted
  function automatic victim_kind_e kind_of(int unsigned sb, int unsigned part);
    if (sbt[sb].state == SbRetiring) return KindRetiring;
    if (sbt[sb].state == SbSetAside) return KindSetAside;
    // Without a prediction, any CLOSED superblock as cold as the coldest counts as nominated
    if ((cfg.wl_threshold < 256) && wear_spread(part) && (coldest(part) >= 0) &&
        (sbt[sb].erase_count <= sbt[coldest(part)].erase_count))
      return KindWear;
    return KindPolicy;
  endfunction

  // ---------------------------------------------------------------------------
  // Map cache
  // ---------------------------------------------------------------------------

  typedef struct {
    mapc_rsp_t rsp;
    longint unsigned due;
  } mapc_pending_t;

  mapc_pending_t mapc_pending [$];
  int unsigned bitmap_reads = 0;
  int unsigned map_reads = 0;

  function automatic logic [31:0] bitmap_word(logic [AddrWidth-1:0] addr);
    logic [AddrWidth-1:0] word_index;
    logic [31:0] value;
    word_index = (addr - BitmapBase) >> 2;
    value = '0;
    for (int b = 0; b < bit_total; b++) begin
      ppa_t ppa;
      ppa = PpaWidth'({word_index, 5'(b)});
      if (owner_of.exists(ppa_key(ppa))) value[b] = 1'b1;
    end
    return value;
  endfunction

  assign mapc_ready = (rnd[3][1:0] != 0);

  always @(posedge clk) begin
    mapc_rsp_valid <= 1'b0;
    if (!rst_n) begin
      mapc_pending.delete();
    end else begin
      if (mapc_valid && mapc_ready) begin
        mapc_pending_t p;
        if (mapc_req.op != MapcRead) fail("GC map_model cache request is not a READ");
        p.rsp.id = mapc_req.id;
        p.rsp.ok = 1'b1;
        if (mapc_req.addr >= BitmapBase) begin
          p.rsp.rdata = bitmap_word(mapc_req.addr);
          bitmap_reads++;

        end else begin
          int unsigned idx;
          idx = int'((mapc_req.addr - MapBase) >> 2);
          p.rsp.rdata = map_model.exists(idx) ? 32'(map_model[idx]) : '0;
          map_reads++;
        end
        p.due = cycles + (($urandom_range(0, 3) == 0) ? $urandom_range(20, 60) : 2);
        mapc_pending.push_back(p);
      end
      foreach (mapc_pending[k]) begin
        if (mapc_pending[k].due <= cycles) begin
          mapc_rsp_valid <= 1'b1;
          mapc_rsp <= mapc_pending[k].rsp;

          mapc_pending.delete(k);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die reads: data goes to the buffer, OOB and status come back
  // ---------------------------------------------------------------------------

  typedef struct {
    rd_done_t done;
    longint unsigned due;
    logic [AddrWidth-1:0] addr;
    bit oob_only;
    longint unsigned issued;
  } read_pending_t;

  read_pending_t read_pending [$];
  int unsigned buffer_holds [logic [AddrWidth-1:0]];  // buffer address -> PPA read into it
  int unsigned buffer_busy [logic [AddrWidth-1:0]];   // buffer address -> relocations holding it
  int unsigned reads_issued = 0;
  int unsigned oob_reads = 0;
  int unsigned host_done_noise = 0;
  int read_ready_pct = 70;

  int read_pick;

  function automatic bit read_due();
    foreach (read_pending[k]) begin
      if (read_pending[k].due <= cycles) begin
        read_pick = k;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  assign rd_req_ready = ((rnd[4] % 100) < read_ready_pct);

  always @(posedge clk) begin
    rd_done_valid <= 1'b0;
    if (!rst_n) begin
      read_pending.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_pending_t p;
        if (rd_req.src != RdSrcGc) fail("GC read without the GC source");
        if ((rd_req.addr < ScratchBase + ScratchGcOffset) ||
            (rd_req.addr >= ScratchBase + ScratchGcOffset + 40'h10_0000) ||
            (rd_req.addr[11:0] != '0))
          fail($sformatf("GC read into %h, outside the GC buffers", rd_req.addr));
        p.done.src = RdSrcGc;
        p.done.tag = rd_req.tag;
        p.done.ppa = rd_req.ppa;
        p.done.err = uncorr.exists(ppa_key(rd_req.ppa));
        p.done.oob = p.done.err ? oob_t'({$urandom, $urandom, $urandom, $urandom}) :
                     oob_of.exists(ppa_key(rd_req.ppa)) ? oob_of[ppa_key(rd_req.ppa)] : '0;
        p.due = cycles + $urandom_range(10, 120);
        p.issued = cycles;
        p.addr = rd_req.addr;
        p.oob_only = rd_req.oob_only;
        if (rd_req.oob_only) oob_reads++;
        else reads_issued++;

        read_pending.push_back(p);
      end
      if (read_due()) begin
        read_pending_t p;
        p = read_pending[read_pick];
        read_pending.delete(read_pick);
        rd_done_valid <= 1'b1;
        rd_done <= p.done;
        if (!p.oob_only) begin
          if (buffer_busy.exists(p.addr) && (buffer_busy[p.addr] != 0))
            fail($sformatf("read into buffer %h while a relocation still holds it", p.addr));
          buffer_holds[p.addr] = ppa_key(p.done.ppa);
        end
      end else if ($urandom_range(0, 29) == 0) begin
        // Host and parity reads share the completion port
        rd_done_valid <= 1'b1;
        rd_done <= '{src: RdSrcHost, tag: 8'($urandom), ppa: PpaWidth'($urandom), err: 1'b0,
                     addr: '0, oob: '0};
        host_done_noise++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host read tags
  // ---------------------------------------------------------------------------

  int host_read_pct = 2;
  int hold_tag = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= '0;
    end else begin
      for (int t = 0; t < tag_total; t++) begin
        if (t == hold_tag) begin
          if (!rd_busy[t]) tag_gen[t]++;
          rd_busy[t] <= 1'b1;
        end else if (!rd_busy[t] && ($urandom_range(0, 999) < host_read_pct)) begin
          rd_busy[t] <= 1'b1;
          tag_gen[t]++;
        end else if (rd_busy[t] && ($urandom_range(0, 99) < 3)) begin
          rd_busy[t] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Journal
  // ---------------------------------------------------------------------------

  bit hold_durable = 1'b0;

  assign jrec_ready = (rnd[5][1:0] != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      jrnl_head <= '0;
      jrnl_durable <= '0;
      owed_model <= 1'b0;
    end else begin
      if (event_owed !== owed_model)
        fail($sformatf("event owed %0b, expected %0b", event_owed, owed_model));
      if ($urandom_range(0, 19) == 0) jrnl_head <= jrnl_head + 1;
      if (!hold_durable && (jrnl_durable != jrnl_head) && ($urandom_range(0, 3) == 0))
        jrnl_durable <= jrnl_durable + 1;
      if (jrec_valid && jrec_ready) begin
        int unsigned sb;
        sb = jrec.map_idx[SbWidth-1:0];
        jrnl_head <= jrnl_head + 1;
        if ((jrec.map_idx[14] != sbt[sb].part[0]) || (jrec.map_idx[13:11] != 0) ||
            (jrec.map_idx[MapIdxWidth-1:15] != 0))
          fail($sformatf("GC record of %0d carries a wrong partition field", sb));
        unique case (jrec.typ)
          JrSbErase: begin
            if (erase_done_members[sb] != sbt[sb].mask)
              fail($sformatf("SB_ERASE of %0d old_count its erases returned", sb));
            if (jrec.new_loc.ppa[15:0] != 16'(sbt[sb].erase_count + 1))
              fail($sformatf("SB_ERASE of %0d carries count %0d, expected %0d", sb,
                             jrec.new_loc.ppa[15:0], sbt[sb].erase_count + 1));
            erase_record[sb] = 1'b1;
            owed_model <= 1'b1;
          end
          JrSbBad: begin
            int unsigned member;
            member = member_of(jrec.new_loc.ppa);
            if ((jrec.new_loc.ppa.block != sb) || !erase_failed_members[sb][member] ||
                !jrec.new_loc.valid)
              fail($sformatf("SB_BAD of %0d names member %0d", sb, member));
            if (sbt[sb].state != SbVictim && sbt[sb].state != SbBad)
              fail($sformatf("SB_BAD of %0d in %s", sb, sbt[sb].state.name()));
            bad_records[sb]++;
            bad_recorded[sb][member] = 1'b1;
            if ((sbt[sb].state == SbVictim) &&
                ($countones(sbt[sb].mask & ~bad_recorded[sb]) == int'(cfg.min_members) - 1))
              owed_model <= 1'b1;
          end
          default: fail($sformatf("unexpected GC journal record %s", jrec.typ.name()));
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Erases and the erase gate
  // ---------------------------------------------------------------------------

  typedef struct {
    erase_done_t done;
    longint unsigned due;
    int unsigned sb;
    bit [MaxMembers-1:0] members;
  } erase_pending_t;

  erase_pending_t erase_pending [$];
  int unsigned erase_fail_pct = 0;
  int unsigned erases_failed = 0;
  int unsigned relocs_open [MaxSuperblocks];
  int unsigned bbt_writes = 0;

  assign erase_ready = rnd[6][0];

  always @(posedge clk) begin
    erase_done_valid <= 1'b0;
    if (!rst_n) begin
      erase_pending.delete();
    end else begin
      if (erase_valid && erase_ready) begin
        erase_pending_t p;
        int unsigned sb;
        sb = erase_req.block;
        if (!erase_req.tag[EraseTagGcBit]) fail("GC erase tag without the GC bit");
        if (sbt[sb].state != SbVictim) fail($sformatf("erase of %0d in %s", sb, sbt[sb].state.name()));
        if (!erase_seen[sb]) begin
          erase_seen[sb] = 1'b1;
          if (sbt[sb].count != 0) fail($sformatf("erase of %0d with count %0d", sb, sbt[sb].count));
          foreach (owner_of[k]) begin
            ppa_t ppa;
            ppa = PpaWidth'(k);
            if (ppa.block == sb) fail($sformatf("erase of %0d while map_model index %0d points into it", sb, owner_of[k]));
          end
          if (relocs_open[sb] != 0) fail($sformatf("erase of %0d with %0d relocations open", sb, relocs_open[sb]));
          if (!seq_reached(jrnl_durable, JrnlSeqWidth'(zero_head[sb])))
            fail($sformatf("erase of %0d old_count the durable pointer passed %0d", sb, zero_head[sb]));
          for (int t = 0; t < tag_total; t++) begin
            if ((snap_gen[sb][t] != 32'hffff_ffff) && rd_busy[t] && (tag_gen[t] == snap_gen[sb][t]))
              fail($sformatf("erase of %0d while read tag %0d from its zero count is busy", sb, t));
          end
        end
        p.sb = sb;
        p.members = '0;
        for (int pl = 0; pl < plane_total; pl++) begin
          if (erase_req.plane_mask[pl]) p.members[{erase_req.ch, erase_req.die, 1'(pl)}] = 1'b1;
        end
        if ((p.members & ~sbt[sb].mask) != '0) fail($sformatf("erase of a bad member of %0d", sb));
        p.done.tag = erase_req.tag;
        p.done.status = DieOk;
        p.done.fail_mask = '0;
        if ($urandom_range(0, 99) < erase_fail_pct) begin
          p.done.status = DieEraseFail;
          p.done.fail_mask = erase_req.plane_mask & MaxPlanes'($urandom_range(1, 3));
          if (p.done.fail_mask == '0) p.done.fail_mask = erase_req.plane_mask;
          erases_failed++;
        end
        p.due = cycles + $urandom_range(20, 200);
        erase_pending.push_back(p);
      end
      foreach (erase_pending[k]) begin
        if (erase_pending[k].due <= cycles) begin
          erase_pending_t p;
          p = erase_pending[k];
          erase_pending.delete(k);
          erase_done_valid <= 1'b1;
          erase_done <= p.done;
          erase_done_members[p.sb] |= p.members;
          for (int pl = 0; pl < plane_total; pl++) begin
            if (p.done.fail_mask[pl]) begin
              erase_failed_members[p.sb][{p.done.tag[DieIdWidth-1:0], 1'(pl)}] = 1'b1;
            end
          end
          break;
        end
      end
    end
  end

  assign bbt_ready = rnd[7][0];

  always @(posedge clk) begin
    if (rst_n && bbt_wr_valid && bbt_ready) begin
      bbt_writes++;
      if (!bbt_wr.bad || !erase_failed_members[bbt_wr.block][bbt_wr.member])
        fail($sformatf("bad-block write of %0d member %0d without a failed erase", bbt_wr.block,
                       bbt_wr.member));
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator: GC placement, CAS commit and host units with pacing
  // ---------------------------------------------------------------------------

  typedef struct {
    gc_unit_t unit;
    longint unsigned due;
    bit no_space;
  } reloc_pending_t;

  reloc_pending_t reloc_pending [$];
  bit          tag_open [NumGcBuffers];
  int unsigned relocated = 0;
  int unsigned cas_failed = 0;
  int unsigned no_space = 0;
  int unsigned no_space_pct = 0;
  int unit_ready_pct = 60;
  int unsigned commit_delay_min = 30;
  int unsigned commit_delay_max = 300;
  bit hold_commits = 1'b0;

  assign gc_unit_ready = ((rnd[8] % 100) < unit_ready_pct);

  always @(posedge clk) begin
    gc_done_valid <= 1'b0;
    gc_placed <= '0;
    if (!rst_n) begin
      reloc_pending.delete();
      foreach (tag_open[b]) tag_open[b] = 1'b0;
    end else begin
      if (gc_unit_valid && gc_unit_ready) begin
        reloc_pending_t p;
        int unsigned src;
        int unsigned b;
        b = gc_unit.tag;
        src = gc_unit.expected.ppa.block;
        if (tag_open[b]) fail($sformatf("GC unit tag %0d reused while open", b));
        tag_open[b] = 1'b1;
        if (!gc_unit.expected.valid || gc_unit.expected.lost) fail("GC unit expects an unmapped entry");
        if (!oob_of.exists(ppa_key(gc_unit.expected.ppa)) ||
            (oob_of[ppa_key(gc_unit.expected.ppa)].word != gc_unit.map_idx))
          fail($sformatf("GC unit of map_model index %0d does not match its source OOB", gc_unit.map_idx));
        if (gc_unit.part != part_of_idx(gc_unit.map_idx)) fail("GC unit in the wrong partition");
        if (!buffer_holds.exists(gc_unit.addr) ||
            (buffer_holds[gc_unit.addr] != ppa_key(gc_unit.expected.ppa)))
          fail($sformatf("GC buffer %h does not hold the source of map_model index %0d", gc_unit.addr,
                         gc_unit.map_idx));
        buffer_busy[gc_unit.addr] = 1;
        relocs_open[src]++;
        p.unit = gc_unit;
        p.due = cycles + $urandom_range(commit_delay_min, commit_delay_max);
        p.no_space = ($urandom_range(0, 99) < no_space_pct);
        if (!p.no_space) begin
          gc_placed[gc_unit.part] <= 1'b1;
          if (room_track && (tb_room[gc_unit.part] > 0)) tb_room[gc_unit.part]--;
        end
        reloc_pending.push_back(p);
      end
      if (!hold_commits) begin
        foreach (reloc_pending[k]) begin
          if (reloc_pending[k].due <= cycles) begin
            reloc_pending_t p;
            bit ok;
            p = reloc_pending[k];
            reloc_pending.delete(k);
            ok = 1'b0;
            if (p.no_space) begin
              no_space++;
            end else if (map_model.exists(p.unit.map_idx) && (map_model[p.unit.map_idx] == p.unit.expected)) begin
              ok = 1'b1;
              remap(p.unit.map_idx, '{valid: 1'b1, lost: 1'b0, ppa: dest_ppa(p.unit.part, 1'b1)});
              relocated++;
            end else begin
              cas_failed++;
            end
            gc_done_valid <= 1'b1;
            gc_done <= '{tag: p.unit.tag, committed: ok};
            tag_open[p.unit.tag] = 1'b0;
            buffer_busy[p.unit.addr] = 0;
            relocs_open[p.unit.expected.ppa.block]--;
            break;
          end
        end
      end
    end
  end

  // LOST commits through the update pipeline
  typedef struct {
    upd_req_t req;
    longint unsigned due;
  } lost_pending_t;

  lost_pending_t lost_pending [$];
  int unsigned lost_committed = 0;
  int unsigned lost_expected = 0;

  assign upd_req_ready = rnd[9][0];

  always @(posedge clk) begin
    upd_done_valid <= 1'b0;
    if (!rst_n) begin
      lost_pending.delete();
    end else begin
      if (upd_req_valid && upd_req_ready) begin
        lost_pending_t p;
        if ((upd_req.op != UpdReloc) || !upd_req.lost) fail("GC update is not a LOST relocation");
        // Check against the OOB at the source, because a host write may have moved the
        // unit since the GC read, and then the compare fails at the commit
        if (!oob_of.exists(ppa_key(upd_req.expected.ppa)) ||
            (oob_of[ppa_key(upd_req.expected.ppa)].word != upd_req.map_idx))
          fail($sformatf("LOST commit of map_model index %0d names the wrong unit", upd_req.map_idx));
        relocs_open[upd_req.expected.ppa.block]++;
        p.req = upd_req;
        p.due = cycles + $urandom_range(5, 40);
        lost_pending.push_back(p);
      end
      if ((lost_pending.size() != 0) && (lost_pending[0].due <= cycles)) begin
        lost_pending_t p;
        bit ok;
        p = lost_pending.pop_front();
        ok = map_model.exists(p.req.map_idx) && (map_model[p.req.map_idx] == p.req.expected);
        if (ok) begin
          remap(p.req.map_idx, '{valid: 1'b0, lost: 1'b1, ppa: '0});
          lost_committed++;
        end
        relocs_open[p.req.expected.ppa.block]--;
        upd_done_valid <= 1'b1;
        upd_done <= '{op: UpdReloc, src: UpdSrcWidth'(UpdSrcGc), tag: p.req.tag, ok: ok};
      end else if ($urandom_range(0, 19) == 0) begin
        // Completions of other sources share the port
        upd_done_valid <= 1'b1;
        upd_done <= '{op: UpdHost, src: UpdSrcWidth'(UpdSrcAlloc), tag: 8'($urandom), ok: 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host traffic and pacing reference
  // ---------------------------------------------------------------------------

  bit host_traffic = 1'b0;
  int host_pct = 10;
  int trim_pct = 10;
  int unsigned host_units = 0;
  longint unsigned host_wait [2];
  longint unsigned host_wait_max [2];
  bit host_want [2];
  longint unsigned debt [2];
  bit running_q [2];
  int unsigned latched_capacity_q [2];
  longint unsigned limit_q [2];
  longint unsigned scaled_q [2];
  longint unsigned spare_q [2];
  bit wear_reference = 1'b1;
  bit pace_converse = 1'b0;
  int unsigned holds_full = 0;
  int unsigned holds_shrunken = 0;

  // A victim of the partition has been copied for a while and still holds valid units
  function automatic bit copying(int unsigned part);
    if (cycles < victim_set_time[part] + 16) return 1'b0;
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].state == SbVictim) && (sbt[sb].count != 0)) return 1'b1;
    end
    return 1'b0;
  endfunction
  int unsigned holds_seen = 0;

  always @(posedge clk) begin
    host_placed <= '0;
    host_waiting <= '0;
    if (rst_n) begin
      for (int p = 0; p < parts_total; p++) begin
        if (host_traffic && !host_want[p] && ($urandom_range(0, 99) < host_pct)) host_want[p] = 1'b1;
        if (host_want[p]) begin
          if (pace_hold[p]) begin
            host_wait[p]++;
            host_waiting[p] <= 1'b1;
            if (host_wait[p] > host_wait_max[p]) host_wait_max[p] = host_wait[p];
          end else begin
            int unsigned idx;
            idx = MapFirst[p] + $urandom_range(0, MapSpan - 1);
            if ($urandom_range(0, 99) < trim_pct) begin
              remap(idx, '0);
            end else begin
              remap(idx, '{valid: 1'b1, lost: 1'b0, ppa: dest_ppa(p, 1'b0)});
            end
            host_placed[p] <= 1'b1;
            host_units++;
            host_want[p] = 1'b0;
            host_wait[p] = 0;
          end
        end
      end
    end
  end

  // Debt as the specification states it, checked against pace_hold
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < parts_total; p++) begin
        debt[p] = 0;
        running_q[p] = 1'b0;
        limit_q[p] = 0;
        scaled_q[p] = 0;
        spare_q[p] = 0;
        latched_capacity[p] = 0;
        latched_capacity_q[p] = 0;
      end
    end else begin
      for (int p = 0; p < parts_total; p++) begin
        bit running;
        longint unsigned next;
        running = cfg.enable && state_ready && cfg.part[p].enable && (free_count[p] <= GcStart);
        if (pace_hold[p] && wear_reference) begin
          holds_seen++;
          if (!running_q[p] || (debt[p] <= limit_q[p]))
            fail($sformatf("partition %0d held with debt %0d and limit %0d", p, debt[p], limit_q[p]));
        end
        if (pace_converse && running_q[p] && copying(p) && (debt[p] > limit_q[p]) && !pace_hold[p])
          fail($sformatf("partition %0d not held with debt %0d above limit %0d", p, debt[p], limit_q[p]));
        if (pace_converse && pace_hold[p] && copying(p)) begin
          if (latched_capacity_q[p] == Capacity) holds_full++;
          else holds_shrunken++;
        end
        next = debt[p];
        if (pace_evt.host_placed[p]) next += latched_valid[p];
        if (pace_evt.gc_placed[p]) next = (next > latched_invalid[p]) ? next - latched_invalid[p] : 0;
        if (running && !running_q[p]) begin
          next = 0;
          latched_valid[p] = 0;
          latched_invalid[p] = 0;
        end
        if (!(running && !running_q[p]) && latch_pending && mask_rsp_valid && (latch_part == p)) begin
          latched_valid[p] = latch_valid;
          latched_invalid[p] = latch_invalid;
          latched_capacity[p] = latch_capacity;
        end
        debt[p] = next;
        running_q[p] = running;
        // the limit follows its factors, each registered: capacity scaled in 1/1024, then the
        // free superblocks above the reserve
        limit_q[p] = scaled_q[p] * spare_q[p];
        scaled_q[p] = (PaceLimit * longint'(latched_capacity_q[p])) / 1024;
        latched_capacity_q[p] = latched_capacity[p];
        spare_q[p] = (free_count[p] > GcReserve) ? free_count[p] - GcReserve : 0;
      end
      if (mask_rsp_valid) latch_pending = 1'b0;
    end
  end

  // Free counts follow the model, and FREE superblocks are refilled by the host
  bit refill = 1'b0;

  always @(posedge clk) begin
    for (int p = 0; p < parts_total; p++) free_count[p] <= (SbWidth + 1)'(free_in(p));
    if (rst_n && refill && ($urandom_range(0, 199) == 0)) begin
      for (int p = 0; p < parts_total; p++) begin
        for (int sb = PartFirst[p]; sb <= PartLast[p]; sb++) begin
          if ((sbt[sb].state == SbFree) && (sb != HostDest[p]) && (sb != GcDest[p])) begin
            fill_superblock(sb, p, SbClosed);
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wear pacing and partition status
  // ---------------------------------------------------------------------------

  // A nominated victim trades host units for copies one for one until its last unit has
  // gone to the allocator. Each cycle is kept and judged once the victim's last hand-off is known.
  typedef struct {
    longint unsigned cycle;
    bit hold;
    bit running;
    int balance;
    bit host;
    bit gc;
  } wear_sample_t;

  bit wear_window = 1'b0;
  int unsigned wear_sb;
  longint unsigned wear_start;
  longint unsigned wear_handoff;
  int wear_balance;
  wear_sample_t wear_samples [$];
  int unsigned wear_windows = 0;
  int unsigned wear_hold_cycles = 0;
  localparam int unsigned WearTolerance = 24;

  function automatic void wear_window_close();
    int unsigned host_end;
    int unsigned gc_end;
    if (!wear_window) return;
    wear_window = 1'b0;
    host_end = 0;
    gc_end = 0;
    foreach (wear_samples[k]) begin
      wear_sample_t w;
      w = wear_samples[k];
      if ((w.cycle < wear_start + WearTolerance) || (w.cycle + WearTolerance > wear_handoff)) continue;
      // Count the share only while GC runs, because pacing holds nothing otherwise
      if (w.running) begin
        host_end += w.host;
        gc_end += w.gc;
      end
      if (w.hold) begin
        wear_hold_cycles++;
        if (w.balance + WearTolerance <= WearSlack)
          fail($sformatf("host held by wear victim %0d at balance %0d", wear_sb, w.balance));
      end else if (w.running && (w.balance > WearSlack + WearTolerance)) begin
        fail($sformatf("host not held by wear victim %0d at balance %0d", wear_sb, w.balance));
      end
    end
    if (host_end > gc_end + WearSlack + WearTolerance)
      fail($sformatf("wear victim %0d: %0d host units against %0d copies while GC ran", wear_sb,
                     host_end, gc_end));
    $display("[%0t] wear victim %0d: %0d host units and %0d GC units while GC ran and its copies went out",
             $time, wear_sb, host_end, gc_end);
    wear_samples.delete();
  endfunction

  function automatic void wear_window_open(int unsigned sb);
    wear_window_close();
    wear_window = 1'b1;
    wear_sb = sb;
    wear_start = cycles;
    wear_handoff = cycles;
    wear_balance = 0;
    wear_windows++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wear_window = 1'b0;
      wear_samples.delete();
    end else if (wear_window) begin
      if (pace_evt.host_placed[0] && !pace_evt.gc_placed[0]) wear_balance++;
      if (pace_evt.gc_placed[0] && !pace_evt.host_placed[0] && (wear_balance > 0)) wear_balance--;
      wear_samples.push_back('{cycle: cycles, hold: pace_hold[0], running: running_q[0],
                               balance: wear_balance, host: pace_evt.host_placed[0],
                               gc: pace_evt.gc_placed[0]});
      if (gc_unit_valid && gc_unit_ready && (gc_unit.expected.ppa.block == wear_sb))
        wear_handoff = cycles;
      if ((sbt[wear_sb].state == SbFree) || (sbt[wear_sb].state == SbBad) ||
          (sbt[wear_sb].state == SbSetAside))
        wear_window_close();
    end
  end

  // Units to come while a GC read is outstanding, and no victim only with none in collection
  int unsigned no_victim_clash [2];
  int unsigned pending_cycles [2];
  int unsigned no_victim_cycles [2];
  int unsigned status_clash [2];
  int unsigned stalled_cycles [2];
  int unsigned last_fit_cycles [2];

  function automatic bit victim_in(int unsigned part);
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].state == SbVictim) && (sbt[sb].part == part)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < parts_total; p++) begin
        no_victim_clash[p] = 0;
        status_clash[p] = 0;
      end
    end else begin
      foreach (read_pending[k]) begin
        int unsigned p;
        p = sbt[read_pending[k].done.ppa.block].part;
        if ((cycles > read_pending[k].issued + 2) && !part_status.units_pending[p])
          fail($sformatf("partition %0d shows no units to come with a GC read outstanding", p));
      end
      for (int p = 0; p < parts_total; p++) begin
        pending_cycles[p] += part_status.units_pending[p];
        no_victim_cycles[p] += part_status.no_victim[p];
        no_victim_clash[p] = (part_status.no_victim[p] && victim_in(p)) ? no_victim_clash[p] + 1 : 0;
        if (no_victim_clash[p] > 16)
          fail($sformatf("partition %0d shows no victim with one in collection", p));

        // A stall and a last fit need a victim in collection
        stalled_cycles[p] += part_status.stalled[p];
        last_fit_cycles[p] += part_status.last_fit[p];
        status_clash[p] = ((part_status.stalled[p] || part_status.last_fit[p]) && !victim_in(p)) ?
                          status_clash[p] + 1 : 0;
        if (status_clash[p] > 16)
          fail($sformatf("partition %0d shows a stall or a last fit with no victim in collection", p));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victim prediction
  // ---------------------------------------------------------------------------

  function automatic longint unsigned benefit(int unsigned u);
    return (u == 0) ? 65535 : (128 * (256 - u)) / u;
  endfunction

  function automatic bit gains(int unsigned sb);
    return sbt[sb].capacity >= sbt[sb].count + MinGain;
  endfunction

  // Coldest CLOSED superblock of the partition, lowest index on ties
  function automatic int coldest(int unsigned part);
    int cold;
    cold = -1;
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].part == part) && (sbt[sb].state == SbClosed) &&
          ((cold < 0) || (sbt[sb].erase_count < sbt[cold].erase_count)))
        cold = sb;
    end
    return cold;
  endfunction

  // Policy choice among CLOSED superblocks that gain at least the minimum
  function automatic int policy_victim(int unsigned part, longint unsigned w);
    int best;
    longint unsigned best_score;
    best = -1;
    best_score = 0;
    if (cfg.part[part].policy == GcGreedy) begin
      int head;
      head = greedy_head(part);
      if ((head >= 0) && gains(head)) return head;
      for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
        if ((sbt[sb].state != SbClosed) || (sbt[sb].part != part) || !gains(sb)) continue;
        if ((best < 0) || (sbt[sb].count < sbt[best].count)) best = sb;
      end
      return best;
    end
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      longint unsigned u;
      longint unsigned age;
      longint unsigned score;
      if ((sbt[sb].state != SbClosed) || (sbt[sb].part != part) || !gains(sb)) continue;
      u = (256 * longint'(sbt[sb].count)) / sbt[sb].capacity;
      if (u > 255) u = 255;
      age = (sbt[sb].close_seq >= w) ? 0 : w - sbt[sb].close_seq;
      if (age > 24'hff_ffff) age = 24'hff_ffff;
      score = age * benefit(u);
      if ((best < 0) || (score > best_score)) begin
        best = sb;
        best_score = score;
      end
    end
    return best;
  endfunction

  // Independent victim choice: RETIRING, SET_ASIDE at zero, wear in turn with the policy
  function automatic int predict_victim(int unsigned part, longint unsigned w,
                                        output victim_kind_e kind);
    int policy;
    int cold;
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].part == part) && (sbt[sb].state == SbRetiring)) begin
        kind = KindRetiring;
        return sb;
      end
    end
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].part == part) && (sbt[sb].state == SbSetAside) && (sbt[sb].count == 0)) begin
        kind = KindSetAside;
        return sb;
      end
    end
    policy = policy_victim(part, w);
    cold = coldest(part);
    if ((cold >= 0) && wear_spread(part) && (!wear_last[part] || (policy < 0))) begin
      kind = KindWear;
      return cold;
    end
    kind = KindPolicy;
    return policy;
  endfunction

  // Highest erase count over the superblocks that are not BAD, lowest over the CLOSED ones
  function automatic bit wear_spread(int unsigned part);
    int unsigned high;
    int unsigned low;
    high = 0;
    low = 32'hffff_ffff;
    for (int sb = PartFirst[part]; sb <= PartLast[part]; sb++) begin
      if ((sbt[sb].part != part) || (sbt[sb].state == SbBad)) continue;
      if (sbt[sb].erase_count > high) high = sbt[sb].erase_count;
      if ((sbt[sb].state == SbClosed) && (sbt[sb].erase_count < low)) low = sbt[sb].erase_count;
    end
    return (low <= high) && (high - low > cfg.wl_threshold);
  endfunction

  bit predict = 1'b0;

  // The kind of each selection's victim is predicted at the start of its scan, and the
  // victim itself too when no host traffic can change the counts meanwhile
  bit scan_seen [2];
  victim_kind_e scan_kind [2];
  int scan_victim [2];

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_seen = '{1'b0, 1'b0};
    end else if (scan_req_valid && scan_req_ready) begin
      int unsigned part;
      part = (scan_req_start >= PartFirst[1]) ? 1 : 0;
      scan_victim[part] = predict_victim(part, write_seq, scan_kind[part]);
      scan_seen[part] = 1'b1;
      if (predict) begin
        expected_victim[part] = scan_victim[part];
        expected_kind[part] = scan_kind[part];
      end
    end
  end

  // Scan pass length: from the scan request to the victim's table lookup
  always @(posedge clk) begin
    if (rst_n && info_req_valid && info_req_ready && (scan_pass_cycles == 0) &&
        (scan_blocks == MaxSuperblocks))
      scan_pass_cycles = cycles - scan_start_time;
  end

  // ---------------------------------------------------------------------------
  // Statistics pulses
  // ---------------------------------------------------------------------------

  int unsigned stat_victim = 0;
  int unsigned stat_relocated = 0;
  int unsigned stat_cas_failed = 0;
  int unsigned stat_erased = 0;
  int unsigned stat_erase_failed = 0;
  int unsigned stat_lost = 0;
  int unsigned stat_set_aside = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      stat_victim += stat.victim;
      stat_relocated += stat.relocated;
      stat_cas_failed += stat.cas_failed;
      stat_erased += stat.erased;
      stat_erase_failed += stat.erase_failed;
      stat_lost += stat.lost;
      stat_set_aside += stat.set_aside;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  function automatic void model_reset();
    map_model.delete();
    owner_of.delete();
    oob_of.delete();
    uncorr.delete();
    zero_queue.delete();
    for (int p = 0; p < parts_total; p++) begin
      for (int b = 0; b < bucket_total; b++) bucket_list[p][b].delete();
      dest_next[p] = 0;
      expected_victim[p] = -1;
      host_want[p] = 1'b0;
      host_wait[p] = 0;
      latched_valid[p] = 0;
      latched_invalid[p] = 0;
      wear_last[p] = 1'b0;
      tb_room[p] = 100000;
    end
    foreach (sbt[sb]) begin
      sbt[sb].state = SbBad;
      sbt[sb].part = 0;
      sbt[sb].count = 0;
      sbt[sb].capacity = 0;
      sbt[sb].erase_count = 0;
      sbt[sb].owner = 0;
      sbt[sb].close_seq = 0;
      sbt[sb].mask = '0;
      relocs_open[sb] = 0;
      zero_head[sb] = 0;
      erase_failed_members[sb] = '0;
      bad_recorded[sb] = '0;
      for (int t = 0; t < tag_total; t++) snap_gen[sb][t] = 32'hffff_ffff;
    end
  endfunction

  // Fill both partitions: host and GC destinations OPEN, the rest CLOSED
  task automatic format_and_fill(int unsigned retiring);
    for (int p = 0; p < parts_total; p++) begin
      for (int sb = PartFirst[p]; sb <= PartLast[p]; sb++) begin
        sbt[sb].mask = full_mask();
        sbt[sb].erase_count = $urandom_range(0, 20);
        sbt[sb].part = p;
        sbt[sb].state = SbFree;
      end
      sbt[HostDest[p]].state = SbOpen;
      sbt[GcDest[p]].state = SbOpen;
      for (int sb = PartFirst[p]; sb <= PartLast[p]; sb++) begin
        if ((sb == HostDest[p]) || (sb == GcDest[p])) continue;
        fill_superblock(sb, p, SbClosed);
      end
    end
    for (int k = 0; k < int'(retiring); k++) begin
      int unsigned p;
      int unsigned sb;
      p = k % 2;
      sb = PartFirst[p] + $urandom_range(0, 11);
      if (sbt[sb].state == SbClosed) begin
        unlist(sb);
        sbt[sb].state = SbRetiring;
      end
    end
  endtask

  // Let GC run until no victim is left in collection and the free counts settle
  task automatic settle(int unsigned limit);
    int unsigned quiet;
    quiet = 0;
    for (int unsigned c = 0; c < limit; c++) begin
      @(posedge clk);
      if ((reloc_pending.size() == 0) && (read_pending.size() == 0) &&
          (erase_pending.size() == 0) && !victim_open())
        quiet++;
      else
        quiet = 0;
      if (quiet > 3000) return;
    end
    for (int sb = 0; sb < block_total; sb++) begin
      if (sbt[sb].state == SbVictim) begin
        int unsigned bad;
        bad = 0;
        foreach (owner_of[k]) begin
          ppa_t ppa;
          ppa = PpaWidth'(k);
          if ((ppa.block == sb) && uncorr.exists(k)) bad++;
        end
        $display("[%0t] victim %0d: count %0d, %0d uncorrectable, %0d relocations open, erase %0d",
                 $time, sb, sbt[sb].count, bad, relocs_open[sb], erase_seen[sb]);
      end
    end
    fail("GC did not settle");
  endtask

  function automatic bit victim_open();
    for (int sb = 0; sb < block_total; sb++) begin
      if (sbt[sb].state == SbVictim) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count invariant: each superblock's count equals the map_model entries into it
  task automatic audit();
    int unsigned refs [MaxSuperblocks];
    foreach (refs[sb]) refs[sb] = 0;
    foreach (owner_of[k]) begin
      ppa_t ppa;
      ppa = PpaWidth'(k);
      refs[ppa.block]++;
    end
    for (int sb = 0; sb < block_total; sb++) begin
      if (refs[sb] != sbt[sb].count) fail($sformatf("superblock %0d count %0d, %0d map_model entries", sb,
                                                   sbt[sb].count, refs[sb]));
      if ((sbt[sb].state == SbFree) && (refs[sb] != 0)) fail($sformatf("FREE %0d holds data", sb));
      if ((sbt[sb].state == SbBad) && (bad_recorded[sb] != erase_failed_members[sb]))
        fail($sformatf("BAD %0d has SB_BAD records of members %h, failed %h", sb, bad_recorded[sb],
                       erase_failed_members[sb]));
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_policy(gc_policy_e policy);
    cfg.part[0].policy = policy;
    cfg.part[1].policy = policy;
  endtask

  // Unmap units of a superblock until its count is keep
  function automatic void thin(int unsigned sb, int unsigned keep);
    int unsigned indexes [$];
    foreach (owner_of[k]) begin
      ppa_t ppa;
      ppa = PpaWidth'(k);
      if (ppa.block == sb) indexes.push_back(owner_of[k]);
    end
    while ((sbt[sb].count > keep) && (indexes.size() != 0)) remap(indexes.pop_front(), '0);
    if (sbt[sb].count != keep) fail($sformatf("setup: superblock %0d count %0d, not %0d", sb,
                                              sbt[sb].count, keep));
  endfunction

  // Partition 0 holds a directed case with unique map indexes, superblock 0 short of two
  // members; partition 1 stays free and out of GC
  task automatic directed_setup(gc_policy_e policy, int unsigned free_sbs);
    do_reset();
    set_policy(policy);
    unique_fill = 1'b1;
    for (int p = 0; p < parts_total; p++) begin
      unique_next[p] = 0;
      cfg.part[p].capacity = (LbaWidth + 1)'(4000);
      for (int sb = PartFirst[p]; sb <= PartLast[p]; sb++) begin
        sbt[sb].mask = full_mask();
        sbt[sb].erase_count = 5;
        sbt[sb].part = p;
        sbt[sb].state = SbFree;
      end
    end
    for (int p = 0; p < parts_total; p++) begin
      sbt[HostDest[p]].state = SbOpen;
      sbt[GcDest[p]].state = SbOpen;
    end
    sbt[0].mask = full_mask() & ~(MaxMembers'(1) << stripe_member(0)) &
                  ~(MaxMembers'(1) << stripe_member(1));
    for (int sb = 0; sb < 12 - int'(free_sbs); sb++) fill_superblock(sb, 0, SbClosed);
    write_seq = WriteSeqWidth'(seq_next + 100);
    victim_log.delete();
  endtask

  task automatic directed_end();
    state_ready = 1'b0;
    predict = 1'b0;
    check_fit = 1'b0;
    room_track = 1'b0;
    unique_fill = 1'b0;
    for (int p = 0; p < parts_total; p++) cfg.part[p].capacity = (LbaWidth + 1)'(MapSpan);
    audit();
  endtask

  function automatic string log_text();
    string text;
    text = "";
    foreach (victim_log[k]) text = {text, $sformatf(" %0d", victim_log[k])};
    return text;
  endfunction

  // Run an idle stretch and check that the partition stops collecting
  task automatic expect_idle(int unsigned part, int unsigned span);
    int unsigned victims_before;
    int unsigned pending_before;
    int unsigned no_victim_before;
    victims_before = victims_seen;
    pending_before = pending_cycles[part];
    no_victim_before = no_victim_cycles[part];
    repeat (span) @(posedge clk);
    if (victims_seen != victims_before)
      fail($sformatf("partition %0d chose %0d victims while idle", part, victims_seen - victims_before));
    if (!part_status.no_victim[part]) fail($sformatf("partition %0d does not show no victim", part));
    if ((pending_cycles[part] - pending_before) * 10 > span)
      fail($sformatf("partition %0d shows units to come in %0d of %0d idle cycles", part,
                     pending_cycles[part] - pending_before, span));
    if ((no_victim_cycles[part] - no_victim_before) * 2 < span)
      fail($sformatf("partition %0d shows no victim in only %0d of %0d idle cycles", part,
                     no_victim_cycles[part] - no_victim_before, span));
    $display("[%0t] partition %0d idle: units to come in %0d of %0d cycles, no victim in %0d", $time,
             part, pending_cycles[part] - pending_before, span,
             no_victim_cycles[part] - no_victim_before);
  endtask

  initial begin
    $display("[%0t] watchdog at %0d cycles", $time, WatchdogCycles);
    void'($urandom(32'h5eed_0060));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'(Channels);
    cfg.dies_per_ch = 3'(Dies);
    cfg.planes = 2'(Planes);
    cfg.blocks = (BlockWidth + 1)'(NumBlocks);
    cfg.pages = (PageWidth + 1)'(Pages);
    cfg.map_base = MapBase;
    cfg.bitmap_base = BitmapBase;
    cfg.scratch_base = ScratchBase;
    for (int p = 0; p < parts_total; p++) begin
      cfg.part[p].enable = 1'b1;
      cfg.part[p].sb_first = SbWidth'(PartFirst[p]);
      cfg.part[p].sb_last = SbWidth'(PartLast[p]);
      cfg.part[p].map_base = MapIdxWidth'(MapFirst[p]);
      cfg.part[p].capacity = (LbaWidth + 1)'(MapSpan);
    end
    cfg.meta_sb_first = SbWidth'(28);
    cfg.meta_sb_last = SbWidth'(31);
    cfg.gc_start = SbWidth'(GcStart);
    cfg.gc_reserve = SbWidth'(GcReserve);
    cfg.bucket_shift = 5'(BucketShift);
    cfg.pace_limit = 16'(PaceLimit);
    cfg.min_members = 7'd2;
    cfg.wl_threshold = 16'd256;
    state_ready = 1'b0;
    pwr_fail = 1'b0;
    write_seq = '0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Victim prediction under both policies, RETIRING first, no host traffic
    for (int round = 0; round < 4; round++) begin
      gc_policy_e policy;
      policy = (round % 2 == 0) ? GcCostBenefit : GcGreedy;
      $display("[%0t] round %0d: %s victims against the reference choice", $time, round, policy.name());
      set_policy(policy);
      cfg.wl_threshold = (round >= 2) ? 16'd12 : 16'd256;
      format_and_fill((round == 3) ? 3 : 0);
      write_seq = WriteSeqWidth'(seq_next + 100);
      predict = 1'b1;
      state_ready = 1'b1;
      settle(400000);
      state_ready = 1'b0;
      predict = 1'b0;
      audit();
      $display("[%0t] round %0d: %0d victims, %0d checked, %0d under a wear spread, %0d erased, %0d relocated, %0d CAS failed",
               $time, round, victims_seen, victims_checked, wear_nominations, erased_seen, relocated,
               cas_failed);
      do_reset();
    end
    cfg.wl_threshold = 16'd256;
    if (victims_checked < 20) fail($sformatf("only %0d victims checked", victims_checked));
    if (wear_nominations < 5) fail($sformatf("only %0d victims under a wear spread", wear_nominations));

    // Scan pass length at 2,048 superblocks, beats every cycle
    $display("[%0t] cost-benefit scan pass at %0d superblocks", $time, MaxSuperblocks);
    set_policy(GcCostBenefit);
    format_and_fill(0);
    scan_blocks = MaxSuperblocks;
    cfg.blocks = '0;
    scan_gap_pct = 0;
    scan_pass_cycles = 0;
    state_ready = 1'b1;
    wait (scan_pass_cycles != 0);
    $display("[%0t] scan pass: %0d cycles from the scan request to the victim lookup", $time,
             scan_pass_cycles);
    state_ready = 1'b0;
    settle(400000);
    scan_blocks = NumBlocks;
    cfg.blocks = (BlockWidth + 1)'(NumBlocks);
    scan_gap_pct = 20;
    do_reset();

    // Host overwrites, trims, uncorrectable sources, erase failures and pacing
    for (int round = 0; round < 3; round++) begin
      $display("[%0t] round %0d: host traffic, uncorrectable sources, erase failures, pacing", $time,
               round);
      set_policy((round == 1) ? GcGreedy : GcCostBenefit);
      format_and_fill(1);
      for (int k = 0; k < 6; k++) begin
        int unsigned sb;
        int unsigned page;
        int unsigned m;
        ppa_t ppa;
        sb = PartFirst[k % 2] + $urandom_range(0, 11);
        page = $urandom_range(0, Pages - 1);
        m = stripe_member($urandom_range(0, Members - 2));
        ppa = member_ppa(sb, page, m, $urandom_range(0, 3));
        if (owner_of.exists(ppa_key(ppa))) begin
          uncorr[ppa_key(ppa)] = 1;
          lost_expected++;
        end
      end
      erase_fail_pct = 8;
      no_space_pct = 2;
      host_traffic = 1'b1;
      refill = 1'b1;
      state_ready = 1'b1;
      repeat (150000) @(posedge clk);
      host_traffic = 1'b0;
      refill = 1'b0;
      settle(400000);
      state_ready = 1'b0;
      erase_fail_pct = 0;
      no_space_pct = 0;
      audit();
      $display("[%0t] round %0d: %0d host units, %0d relocated, %0d CAS failed, %0d no space, %0d lost, %0d erase failures, %0d BAD",
               $time, round, host_units, relocated, cas_failed, no_space, lost_committed,
               erases_failed, bad_seen);
      $display("[%0t] round %0d: longest pacing wait %0d and %0d cycles, %0d held cycles", $time,
               round, host_wait_max[0], host_wait_max[1], holds_seen);
      if (round < 2) begin
        do_reset();
      end
    end

    // Erase gate: each condition alone holds the erase
    $display("[%0t] erase gate: durable pointer, read tags, open relocation", $time);
    for (int cond = 0; cond < 3; cond++) begin
      int unsigned erases_before;
      do_reset();
      set_policy(GcGreedy);
      format_and_fill(0);
      if (cond == 0) hold_durable = 1'b1;
      if (cond == 1) hold_tag = 5;
      if (cond == 2) hold_commits = 1'b1;
      erases_before = erased_seen;
      host_read_pct = 0;
      state_ready = 1'b1;
      wait (victims_seen > 0);
      repeat (20000) @(posedge clk);
      if (erased_seen != erases_before) fail($sformatf("erase passed gate condition %0d", cond));
      hold_durable = 1'b0;
      hold_tag = -1;
      hold_commits = 1'b0;
      settle(400000);
      if (erased_seen == erases_before) fail($sformatf("no erase after gate condition %0d opened", cond));
      state_ready = 1'b0;
      host_read_pct = 2;
      audit();
    end

    // One uncorrectable unit in every candidate, no host traffic
    $display("[%0t] uncorrectable sources, one in every superblock", $time);
    begin
      int unsigned marked_idx [int unsigned];
      int unsigned lost_before;
      int unsigned expected;
      do_reset();
      set_policy(GcGreedy);
      format_and_fill(0);
      for (int sb = 0; sb < block_total; sb++) begin
        if (sbt[sb].state != SbClosed) continue;
        for (int tries = 0; tries < 20; tries++) begin
          ppa_t ppa;
          ppa = member_ppa(sb, $urandom_range(0, Pages - 1), stripe_member($urandom_range(0, Members - 2)),
                           $urandom_range(0, 3));
          if (owner_of.exists(ppa_key(ppa))) begin
            uncorr[ppa_key(ppa)] = 1;
            marked_idx[ppa_key(ppa)] = owner_of[ppa_key(ppa)];
            break;
          end
        end
      end
      lost_before = lost_committed;
      state_ready = 1'b1;
      settle(400000);
      state_ready = 1'b0;
      expected = 0;
      foreach (marked_idx[k]) begin
        ppa_t ppa;
        ppa = PpaWidth'(k);
        if ((sbt[ppa.block].state == SbFree) || (sbt[ppa.block].state == SbBad)) begin
          expected++;
          if (map_model[marked_idx[k]] != '{valid: 1'b0, lost: 1'b1, ppa: '0})
            fail($sformatf("uncorrectable unit of map index %0d not marked lost", marked_idx[k]));
        end
      end
      $display("[%0t] %0d of %0d uncorrectable units collected, %0d LOST commits", $time, expected,
               marked_idx.size(), lost_committed - lost_before);
      if (lost_committed - lost_before != expected) fail("LOST commits disagree with the collected units");
      if (expected < 4) fail("too few uncorrectable units collected");
      audit();
    end

    // Reset in the middle of collection, then collect again
    $display("[%0t] reset under traffic", $time);
    do_reset();
    format_and_fill(0);
    host_traffic = 1'b1;
    state_ready = 1'b1;
    repeat ($urandom_range(3000, 9000)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    host_traffic = 1'b0;
    state_ready = 1'b0;
    do_reset();
    format_and_fill(0);
    state_ready = 1'b1;
    settle(400000);
    state_ready = 1'b0;
    audit();

    // Minimum gain: a superblock short of two members heads the lowest bucket nearly full
    for (int round = 0; round < 2; round++) begin
      gc_policy_e policy;
      policy = (round == 0) ? GcGreedy : GcCostBenefit;
      $display("[%0t] minimum gain of %0d under %s, short superblock at the bucket head", $time,
               MinGain, policy.name());
      directed_setup(policy, 0);
      thin(0, 70);
      thin(1, 76);
      thin(2, 74);
      if (greedy_head(0) != 0) fail("setup: superblock 0 does not head the lowest bucket");
      predict = 1'b1;
      state_ready = 1'b1;
      settle(200000);
      $display("[%0t] victims:%s", $time, log_text());
      if ((victim_log.size() != 2) || !(((victim_log[0] == 2) && (victim_log[1] == 1)) ||
                                        ((policy == GcCostBenefit) && (victim_log[0] == 1) &&
                                         (victim_log[1] == 2))))
        fail($sformatf("%s took victims%s, expected 2 then 1", policy.name(), log_text()));
      expect_idle(0, 20000);
      directed_end();
    end

    // Minimum gain met exactly, by a superblock behind a short bucket head
    for (int round = 0; round < 2; round++) begin
      gc_policy_e policy;
      policy = (round == 0) ? GcGreedy : GcCostBenefit;
      $display("[%0t] gain of exactly %0d under %s, short superblock at the bucket head", $time,
               MinGain, policy.name());
      directed_setup(policy, 0);
      thin(0, 50);
      thin(1, Capacity - MinGain);
      if (greedy_head(0) != 0) fail("setup: superblock 0 does not head the lowest bucket");
      predict = 1'b1;
      state_ready = 1'b1;
      settle(200000);
      $display("[%0t] victims:%s", $time, log_text());
      if ((victim_log.size() != 1) || (victim_log[0] != 1))
        fail($sformatf("%s took victims%s, expected superblock 1 alone", policy.name(), log_text()));
      expect_idle(0, 20000);
      directed_end();
    end

    // Room: the chosen victim waits until its copies fit
    $display("[%0t] room for the copies: one free superblock, GC superblock short of room", $time);
    begin
      int unsigned victims_before;
      directed_setup(GcGreedy, 1);
      thin(0, 70);
      thin(1, 76);
      thin(2, 74);
      tb_room[0] = 60;
      room_track = 1'b1;
      check_fit = 1'b1;
      predict = 1'b1;
      state_ready = 1'b1;
      victims_before = victims_seen;
      expect_idle(0, 8000);
      tb_room[0] = 80;
      settle(200000);
      $display("[%0t] victims:%s, %0d units left in the GC superblock", $time, log_text(), tb_room[0]);
      if ((victim_log.size() != 2) || (victim_log[0] != 2) || (victim_log[1] != 1))
        fail($sformatf("room case took victims%s, expected 2 then 1", log_text()));
      if (fits_checked < 2) fail("room never checked");
      directed_end();
    end

    // Room over two free superblocks, the last one kept back. The units of the first victim
    // are held at the hand-off, so the second victim must wait until they go.
    $display("[%0t] room for the copies: two free superblocks, one kept back", $time);
    begin
      longint unsigned start;
      directed_setup(GcGreedy, 2);
      thin(0, 70);
      thin(1, 76);
      thin(2, 40);
      tb_room[0] = 0;
      room_track = 1'b1;
      check_fit = 1'b1;
      predict = 1'b1;
      unit_ready_pct = 0;
      state_ready = 1'b1;
      start = cycles;
      while ((victim_log.size() == 0) && (cycles - start < 100000)) @(posedge clk);
      repeat (20000) @(posedge clk);
      $display("[%0t] victims:%s while the hand-off is held", $time, log_text());
      if ((victim_log.size() != 1) || (victim_log[0] != 2))
        fail($sformatf("victims%s while the first victim's copies held the room, expected 2 alone",
                       log_text()));
      // Change the ready chance away from the clock edge, where the handshake checks sample it
      @(negedge clk);
      unit_ready_pct = 60;
      settle(200000);
      $display("[%0t] victims:%s", $time, log_text());
      if ((victim_log.size() != 2) || (victim_log[0] != 2) || (victim_log[1] != 1))
        fail($sformatf("room case with two free superblocks took victims%s, expected 2 then 1",
                       log_text()));
      directed_end();
    end

    // Set-aside: a victim whose last units cannot be rebuilt frees its slot
    $display("[%0t] set-aside victim", $time);
    begin
      int unsigned stuck_idx [$];
      int unsigned lost_before;
      directed_setup(GcGreedy, 0);
      thin(1, 40);
      foreach (owner_of[k]) begin
        ppa_t first;
        first = PpaWidth'(k);
        if ((first.block != 1) || (stuck_idx.size() != 0)) continue;
        for (int m = 0; m < MaxMembers; m++) begin
          ppa_t other;
          other = member_ppa(1, first.page, m, first.unit);
          if ((m != member_of(first)) && owner_of.exists(ppa_key(other)) && (stuck_idx.size() == 0)) begin
            uncorr[k] = 1;
            uncorr[ppa_key(other)] = 1;
            stuck_idx.push_back(owner_of[k]);
            stuck_idx.push_back(owner_of[ppa_key(other)]);
          end
        end
      end
      if (stuck_idx.size() != 2) fail("setup: no two valid units in one parity group");
      lost_before = lost_committed;
      predict = 1'b1;
      state_ready = 1'b1;
      settle(200000);
      if ((sbt[1].state != SbSetAside) || (sbt[1].count != 2))
        fail($sformatf("superblock 1 is %s with count %0d, expected SET_ASIDE with 2",
                       sbt[1].state.name(), sbt[1].count));
      if ((set_aside_seen != 1) || (stat_set_aside != 1))
        fail($sformatf("%0d set-asides, %0d counted", set_aside_seen, stat_set_aside));
      if (lost_committed != lost_before) fail("a unit that cannot be rebuilt was committed LOST");
      expect_idle(0, 8000);
      $display("[%0t] superblock 1 set aside with 2 units, host overwrites them", $time);
      foreach (stuck_idx[k]) remap(stuck_idx[k], '{valid: 1'b1, lost: 1'b0, ppa: dest_ppa(0, 1'b0)});
      settle(200000);
      if (sbt[1].state != SbFree) fail($sformatf("set-aside superblock 1 ends %s", sbt[1].state.name()));
      $display("[%0t] victims:%s", $time, log_text());
      directed_end();
    end

    // Pacing limit in proportion to the victim's capacity, checked both ways
    $display("[%0t] pacing limit proportional to capacity", $time);
    directed_setup(GcGreedy, 3);
    thin(0, 40);
    thin(1, 60);
    thin(2, 70);
    pace_converse = 1'b1;
    trim_pct = 0;
    host_pct = 100;
    host_traffic = 1'b1;
    state_ready = 1'b1;
    settle(300000);
    host_traffic = 1'b0;
    settle(300000);
    pace_converse = 1'b0;
    $display("[%0t] victims:%s, held cycles %0d at capacity %0d and %0d at %0d", $time, log_text(),
             holds_shrunken, 80, holds_full, Capacity);
    if ((holds_shrunken == 0) || (holds_full == 0)) fail("pacing not exercised at both capacities");
    directed_end();

    // Wear nomination right after an empty policy victim. Superblock 2 is nominated first,
    // the alternation then takes the empty superblock 7 as greedy's choice, and the next
    // selection nominates superblock 8 whatever its gain, because the warm superblock 10
    // keeps the spread open. In round 1 superblock 7 is warmer than 8, so a selection that
    // skips the alternation takes 8 second.
    for (int round = 0; round < 2; round++) begin
      longint unsigned start;
      $display("[%0t] round %0d: wear nomination after an empty policy victim", $time, round);
      directed_setup(GcGreedy, 0);
      for (int sb = PartFirst[0]; sb <= PartLast[0]; sb++) sbt[sb].erase_count = 4;
      sbt[10].erase_count = 6;
      sbt[2].erase_count = 1;
      sbt[7].erase_count = (round == 0) ? 3 : 4;
      sbt[8].erase_count = 3;
      thin(7, 0);
      thin(8, Capacity - MinGain + 8);
      cfg.wl_threshold = 16'd2;
      predict = 1'b1;
      state_ready = 1'b1;
      start = cycles;
      while ((victim_log.size() < 3) && (cycles - start < 200000)) @(posedge clk);

      // Stop nominating once the three victims are in, so the partition goes idle
      cfg.wl_threshold = 16'd256;
      settle(200000);
      $display("[%0t] victims:%s", $time, log_text());
      if ((victim_log.size() != 3) || (victim_log[0] != 2) || (victim_log[1] != 7) ||
          (victim_log[2] != 8))
        fail($sformatf("round %0d took victims%s, expected 2, 7 then 8", round, log_text()));
      directed_end();
    end

    // Idle partition whose coldest superblock is OPEN. Only the cold CLOSED superblock 4 may be
    // nominated, after which the spread down to the CLOSED counts is within the threshold.
    for (int round = 0; round < 2; round++) begin
      gc_policy_e policy;
      policy = (round == 0) ? GcGreedy : GcCostBenefit;
      $display("[%0t] %s: wear spread of an idle partition with a cold OPEN superblock", $time,
               policy.name());
      directed_setup(policy, 0);
      sbt[HostDest[0]].erase_count = 0;
      sbt[GcDest[0]].erase_count = 1;
      sbt[4].erase_count = 1;
      cfg.wl_threshold = 16'd2;
      predict = 1'b1;
      state_ready = 1'b1;
      settle(200000);
      $display("[%0t] victims:%s", $time, log_text());
      if ((victim_log.size() != 1) || (victim_log[0] != 4))
        fail($sformatf("%s took victims%s, expected superblock 4 alone", policy.name(), log_text()));
      expect_idle(0, 20000);
      cfg.wl_threshold = 16'd256;
      directed_end();
    end

    // Wear leveling: nominated copies share bandwidth and alternate with policy victims
    $display("[%0t] wear pacing under host writes", $time);
    do_reset();
    set_policy(GcGreedy);
    format_and_fill(0);
    for (int sb = PartFirst[0]; sb <= PartLast[0]; sb++) sbt[sb].erase_count = 40;
    sbt[3].erase_count = 0;
    sbt[7].erase_count = 2;
    cfg.wl_threshold = 16'd12;
    wear_reference = 1'b0;
    host_pct = 100;
    host_traffic = 1'b1;
    refill = 1'b1;
    state_ready = 1'b1;
    repeat (200000) @(posedge clk);
    host_traffic = 1'b0;
    refill = 1'b0;
    settle(400000);
    state_ready = 1'b0;
    cfg.wl_threshold = 16'd256;
    wear_reference = 1'b1;
    host_pct = 10;
    trim_pct = 10;
    audit();
    $display("[%0t] %0d wear passes, host held %0d cycles in them, %0d alternations", $time,
             wear_windows, wear_hold_cycles, alternations);
    if (wear_windows < 2) fail("too few wear passes");
    if (wear_hold_cycles == 0) fail("wear pacing never held the host");
    if (alternations < 2) fail("wear nominations never gave way to a policy victim");

    // With every member needed, the first SB_BAD of a failed die erase turns the
    // victim BAD, and its table write goes ahead of the die's second SB_BAD
    $display("[%0t] erase failures with MIN_MEMBERS %0d", $time, Members);
    do_reset();
    set_policy(GcGreedy);
    format_and_fill(0);
    cfg.min_members = 7'(Members);
    erase_fail_pct = 30;
    host_traffic = 1'b1;
    refill = 1'b1;
    state_ready = 1'b1;
    for (int c = 0; c < 200000 && bad_before_last < 2; c++) @(posedge clk);
    host_traffic = 1'b0;
    refill = 1'b0;
    settle(400000);
    state_ready = 1'b0;
    erase_fail_pct = 0;
    cfg.min_members = 7'd2;
    audit();
    $display("[%0t] %0d BAD, %0d of them set BAD before their last SB_BAD record", $time, bad_seen,
             bad_before_last);
    if (bad_before_last == 0) fail("no victim turned BAD before its last SB_BAD record");

    // Totals
    if (relocated < 200) fail($sformatf("only %0d relocations", relocated));
    if (cas_failed < 10) fail($sformatf("only %0d CAS failures", cas_failed));
    if (lost_committed < 3) fail($sformatf("only %0d LOST commits", lost_committed));
    if (bad_seen + erases_failed < 3) fail("too few erase failures");
    if (holds_seen == 0) fail("pacing never held a host unit");
    if (stat_relocated != relocated) fail("relocated statistic disagrees");
    if (stat_lost != lost_committed) fail("lost statistic disagrees");
    if (stat_set_aside != set_aside_seen) fail("set-aside statistic disagrees");
    $display("[%0t] %0d victims, %0d erased, %0d BAD, %0d relocated, %0d CAS failed, %0d lost, %0d reads, %0d OOB reads",
             $time, victims_seen, erased_seen, bad_seen, relocated, cas_failed, lost_committed,
             reads_issued, oob_reads);
    $display("[%0t] %0d cycles", $time, cycles);
    $display("[%0t] partition 0 stalled %0d cycles, last fit %0d cycles", $time, stalled_cycles[0],
             last_fit_cycles[0]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
