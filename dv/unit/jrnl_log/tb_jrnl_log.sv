// Metadata log testbench

module tb_jrnl_log;
  import mw_pkg::*;

  localparam int unsigned ItemCountWidth = 24;
  localparam int unsigned RoundItems = 20;
  localparam int unsigned UnitsPerSb = 3;
  localparam int unsigned CycleLimit = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  cfg_t                        cfg;
  logic                        restart;
  logic                        clear;
  logic                        fmt_busy;
  logic                        meta_fire;
  logic       [OpTagWidth-1:0] meta_tag;
  meta_done_t                  meta_done;
  logic                        meta_done_valid;
  logic [ItemCountWidth-1:0]   items_started;
  logic [ItemCountWidth-1:0]   items_done;
  logic                        eager;
  logic                        short_hold;
  logic                        quiet;
  logic                        meta_block_valid;
  logic       [   SbWidth-1:0] meta_block;
  logic                        pf_valid;
  logic       [   SbWidth-1:0] pf_sb;
  logic       [MaxMembers-1:0] pf_mask;
  logic       [   SbWidth-1:0] erase_sb;
  logic                        erase_valid;
  logic                        erase_ready;
  logic       [   SbWidth-1:0] erase_done_sb;
  logic                        erase_start;
  logic       [   SbWidth-1:0] erase_start_sb;
  logic                        erase_done;
  logic                        tail_load;
  logic       [   SbWidth-1:0] tail_sb;
  logic       [   SbWidth-1:0] restart_sb;
  logic                        mount_erasing;
  logic                        group_push;
  logic       [   SbWidth-1:0] group_end;
  logic [ItemCountWidth-1:0]   group_count;
  logic                        room;
  logic                        hold;
  logic                        spare_valid;
  logic       [   SbWidth-1:0] spare_sb;
  logic                        ahead_valid;
  logic       [   SbWidth-1:0] ahead_sb;

  mw_jrnl_log dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .restart_i           (restart),
      .clear_i             (clear),
      .fmt_busy_i          (fmt_busy),
      .tail_load_i         (tail_load),
      .tail_sb_i           (tail_sb),
      .restart_sb_i        (restart_sb),
      .group_push_i        (group_push),
      .group_end_i         (group_end),
      .group_count_i       (group_count),
      .hold_i              (hold),
      .live_i              (!fmt_busy && !clear && !hold),
      .room_o              (room),
      .meta_fire_i         (meta_fire),
      .meta_tag_i          (meta_tag),
      .meta_done_i         (meta_done),
      .meta_done_valid_i   (meta_done_valid),
      .items_started_i     (items_started),
      .items_done_i        (items_done),
      .round_items_i       (ItemCountWidth'(RoundItems)),
      .eager_o             (eager),
      .short_o             (short_hold),
      .quiet_o             (quiet),
      .meta_block_valid_o  (meta_block_valid),
      .meta_block_o        (meta_block),
      .spare_valid_i       (spare_valid),
      .spare_sb_i          (spare_sb),
      .ahead_valid_i       (ahead_valid),
      .ahead_sb_i          (ahead_sb),
      .spare_mask_i        ('0),
      .pf_valid_o          (pf_valid),
      .pf_sb_o             (pf_sb),
      .pf_mask_o           (pf_mask),
      .erase_sb_o          (erase_sb),
      .erase_valid_o       (erase_valid),
      .erase_ready_i       (erase_ready),
      .erase_done_sb_i     (erase_done_sb),
      .erase_start_i       (erase_start),
      .erase_start_sb_i    (erase_start_sb),
      .erase_done_meta_i   (1'b1),
      .erase_done_members_i((MemberWidth + 1)'(4)),
      .erase_done_mask_i   (MaxMembers'(4'b1111)),
      .erase_done_i        (erase_done)
  );

  // ---------------------------------------------------------------------------
  // Reference state of the metadata range
  // ---------------------------------------------------------------------------

  int  range_first;
  int  range_last;
  int  stream_sb;
  int  seal_sb;
  int  units_in_sb;
  int  tag_next;
  int  erased_sb[int];
  int  seal_item[int];
  int  oldest_sb;
  int  log_erases;
  int  seals;
  int  folds;
  bit  stream_started;
  int  erase_pending[$];

  function automatic int ring_next(input int sb);
    return (sb == range_last) ? range_first : sb + 1;
  endfunction

  function automatic int ring_prev(input int sb);
    return (sb == range_first) ? range_last : sb - 1;
  endfunction

  // Note a power-fail target, which is the reserve while no spare is offered
  bit reserve_seen;
  always @(posedge clk) begin
    if (rst_n && pf_valid) reserve_seen = 1'b1;
  end

  // Count folds of a full group list
  always @(posedge clk) begin
    if (rst_n && dut.seal_pop && dut.group_full) folds <= folds + 1;
  end

  // Check each reclaim against the reference and answer it a few cycles later
  always @(posedge clk) begin
    if (rst_n && erase_valid && erase_ready) begin
      int sb;
      sb = int'(erase_sb);
      if (sb != oldest_sb) $fatal(1, "[%0d] log erased superblock %0d, oldest in use is %0d", cycle, sb, oldest_sb);
      if (sb == stream_sb) $fatal(1, "[%0d] log erased superblock %0d while the stream writes it", cycle, sb);
      if (!seal_item.exists(sb)) $fatal(1, "[%0d] log erased superblock %0d before its seal", cycle, sb);
      if (int'(items_done) - seal_item[sb] < RoundItems)
        $fatal(1, "[%0d] log erased superblock %0d with %0d items done, sealed at item %0d", cycle, sb,
               items_done, seal_item[sb]);
      seal_item.delete(sb);
      oldest_sb = ring_next(sb);
      erase_pending.push_back(sb);
    end
  end

  initial begin
    erase_done    = 1'b0;
    erase_done_sb = '0;
    forever begin
      @(negedge clk);
      erase_done = 1'b0;
      if (erase_pending.size() != 0 && $urandom_range(0, 7) == 0) begin
        erase_done_sb = SbWidth'(erase_pending.pop_front());
        erased_sb[int'(erase_done_sb)] = 1;
        erase_done = 1'b1;
        if (!mount_erasing) log_erases++;
      end
    end
  end

  always @(negedge clk) erase_ready = ($urandom_range(0, 3) != 0);

  // Die programs of data in a metadata superblock that has lost one die
  function automatic int ref_per_sb(input int channels, input int dies, input int planes, input int pages);
    int kept;
    kept = channels * dies - ((planes == 1) ? 2 : 1);
    return (kept <= 0) ? 0 : kept * pages;
  endfunction

  task automatic set_geometry(input int channels, input int dies, input int planes, input int pages);
    cfg.channels    = 4'(channels);
    cfg.dies_per_ch = 3'(dies);
    cfg.planes      = 2'(planes);
    cfg.pages       = (PageWidth + 1)'(pages);
  endtask

  // Check the programs counted per superblock on a few geometries
  task automatic check_per_sb(input int channels, input int dies, input int planes, input int pages);
    int expected;
    set_geometry(channels, dies, planes, pages);
    repeat (100) @(negedge clk);
    expected = ref_per_sb(channels, dies, planes, pages);
    if (int'(dut.per_sb_q) != expected)
      $fatal(1, "[%0d] %0dx%0dx%0d, %0d pages: %0d die programs a superblock, expected %0d", cycle, channels, dies,
             planes, pages, dut.per_sb_q, expected);
    $display("[%0d] %0dx%0dx%0d, %0d pages: %0d die programs a superblock", cycle, channels, dies, planes, pages,
             expected);
  endtask

  // Whether the log must be short: one erased superblock left ahead, or a
  // sealed superblock whose remaining items, at two die programs a batch of
  // four and two more, exceed the erased superblocks ahead and those in use
  // before it
  function automatic bit ref_short(input int held);
    return ref_room_short(erased_sb.size() - held, 0) || (erased_sb.size() - held <= 1);
  endfunction

  // Whether a sealed superblock could not reach its round with the room
  // counted for the stream. While the log holds fewer superblocks than it
  // keeps back, the first superblocks in use that it erases restore those.
  function automatic bit ref_room_short(input int free_ahead, input int owed);
    int older;
    int per_sb;
    bit short_now;
    per_sb    = ref_per_sb(int'(cfg.channels), int'(cfg.dies_per_ch), int'(cfg.planes), int'(cfg.pages));
    short_now = 1'b0;
    older     = 0;
    for (int sb = oldest_sb; sb != stream_sb; sb = ring_next(sb)) begin
      int left;
      int programs;
      if (!seal_item.exists(sb)) break;
      left = RoundItems - (int'(items_done) - seal_item[sb]);
      if (left < 0) left = 0;
      programs = 2 * ((left + 3) / 4) + 2;
      if (programs > (free_ahead + ((older > owed) ? older - owed : 0)) * per_sb) short_now = 1'b1;
      older++;
    end
    return short_now;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_format(input int first, input int last);
    cfg               = '0;
    cfg.meta_sb_first = SbWidth'(first);
    cfg.meta_sb_last  = SbWidth'(last);
    cfg.min_members   = 7'd2;
    set_geometry(2, 1, 2, 4);
    range_first       = first;
    range_last        = last;
    erased_sb.delete();
    seal_item.delete();
    erase_pending.delete();
    stream_sb      = first;
    seal_sb        = first;
    oldest_sb      = first;
    units_in_sb    = 0;
    stream_started = 1'b0;
    items_started  = '0;
    items_done     = '0;
    log_erases     = 0;
    seals          = 0;
    folds          = 0;

    // Reset the log, then erase the whole range as a format does
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);
    fmt_busy = 1'b1;
    clear    = 1'b1;
    idle(1);
    clear = 1'b0;
    for (int sb = first; sb <= last; sb++) begin
      erase_start    = 1'b1;
      erase_start_sb = SbWidth'(sb);
      idle(1);
      erase_start   = 1'b0;
      erase_done_sb = SbWidth'(sb);
      erase_done    = 1'b1;
      idle(1);
      erase_done = 1'b0;
      erased_sb[sb] = 1;
    end
    fmt_busy = 1'b0;
    idle(2);
    $display("[%0d] format of superblocks %0d..%0d done", cycle, first, last);
  endtask

  // Pick the superblock of the next unit, entering the next one when the
  // current one is full and the log allows it. The allocator then shows the
  // new superblock as its spare until the first unit is written. Returns -1
  // when the stream has to wait.
  task automatic enter_target(output int target);
    target = stream_sb;
    if (stream_started && units_in_sb == UnitsPerSb) begin
      target = ring_next(stream_sb);
      if (meta_block_valid && (int'(meta_block) == target)) begin
        target = -1;
        return;
      end
      if (!erased_sb.exists(target)) begin
        target = -1;
        return;
      end
    end
    if (target != stream_sb || !stream_started) begin
      spare_valid = 1'b1;
      spare_sb    = SbWidth'(target);
      idle(2);
      erased_sb.delete(target);
      stream_sb      = target;
      units_in_sb    = 0;
      stream_started = 1'b1;
    end
  endtask

  // Issue one unit of the stream's superblock
  task automatic fire_unit(output int tag);
    tag       = tag_next;
    meta_fire = 1'b1;
    meta_tag  = OpTagWidth'(tag);
    idle(1);
    meta_fire   = 1'b0;
    spare_valid = ahead_valid;
    spare_sb    = ahead_sb;
    tag_next    = (tag_next + 1) % 8;
    units_in_sb++;
  endtask

  // Complete one unit. The first unit that comes back from a superblock after
  // the last one sealed seals every superblock before it, unless it is late.
  task automatic complete_unit(input int tag, input int target, input bit late);
    meta_done           = '0;
    meta_done.tag       = OpTagWidth'(tag);
    meta_done.ppa.block = BlockWidth'(target);
    meta_done.ok        = 1'b1;
    meta_done_valid     = 1'b1;
    idle(1);
    meta_done_valid = 1'b0;
    if (!late && target != seal_sb) begin
      for (int sb = seal_sb; sb != target; sb = ring_next(sb)) begin
        seal_item[sb] = int'(items_started);
        seals++;
      end
      seal_sb = target;
    end
  endtask

  // Place one unit, moving to the next superblock when the current one is full
  // and the log allows it. Returns 0 when the stream has to wait.
  task automatic place_unit(output bit placed);
    int target;
    int tag;
    bit first;
    placed = 1'b0;
    first  = !stream_started;
    enter_target(target);
    if (target < 0) return;
    if (first) seal_sb = target;
    fire_unit(tag);
    complete_unit(tag, target, 1'b0);
    placed = 1'b1;
    idle(2);
  endtask

  // Issue the given number of units before any comes back, then complete them
  // in issue order. Every unit after the first one that lands beyond the
  // superblock last sealed is late, so a superblock that the burst enters
  // after that one is written by late units only. Returns the units placed.
  task automatic place_burst(input int units, output int placed);
    int targets[$];
    int tags[$];
    int target;
    int tag;
    int sealed_before;
    bit first;
    bit switched;
    placed = 0;
    while (placed < units) begin
      first = !stream_started;
      enter_target(target);
      if (target < 0) break;
      if (first) seal_sb = target;
      fire_unit(tag);
      targets.push_back(target);
      tags.push_back(tag);
      placed++;
    end
    switched = 1'b0;
    foreach (targets[u]) begin
      sealed_before = seal_sb;
      complete_unit(tags[u], targets[u], switched);
      if (seal_sb != sealed_before) switched = 1'b1;
      idle($urandom_range(0, 2));
    end
    idle(2);
  endtask

  // Cut and mount: erase every superblock from the one after the stream's up to
  // the one before the oldest in use, then restart the stream after the newest
  task automatic do_mount(input bit hold_after = 1'b0, input int split_end = -1, input int split_count = 0);
    int first_sb;
    int stop_sb;
    int sb;
    while (erase_pending.size() != 0 || !quiet) idle(1);
    first_sb = ring_next(stream_sb);
    stop_sb  = (oldest_sb == range_first) ? range_last : oldest_sb - 1;
    fmt_busy = 1'b1;
    clear    = 1'b1;
    idle(1);
    clear         = 1'b0;
    mount_erasing = 1'b1;
    erase_start    = 1'b1;
    erase_start_sb = SbWidth'(first_sb);
    idle(1);
    erase_start = 1'b0;
    sb = first_sb;
    forever begin
      erase_pending.push_back(sb);
      if (sb == stop_sb) break;
      sb = ring_next(sb);
    end
    while (erase_pending.size() != 0) idle(1);
    idle(2);
    mount_erasing = 1'b0;

    // Take the superblocks in use as one group that waits for a whole round,
    // or split them into an older group that waits for fewer items
    seal_item.delete();
    for (sb = oldest_sb; sb != first_sb; sb = ring_next(sb)) seal_item[sb] = 0;
    if (split_end >= 0) begin
      for (sb = oldest_sb; sb != split_end; sb = ring_next(sb)) seal_item[sb] = split_count - RoundItems;
    end
    items_started = '0;
    items_done    = '0;
    tail_load     = 1'b1;
    tail_sb       = SbWidth'(oldest_sb);
    restart_sb    = SbWidth'(first_sb);
    restart       = 1'b1;
    idle(1);
    restart        = 1'b0;
    tail_load      = 1'b0;
    hold           = hold_after;
    if (split_end >= 0) begin
      group_push  = 1'b1;
      group_end   = SbWidth'(split_end);
      group_count = ItemCountWidth'(split_count);
      idle(1);
    end
    group_push     = 1'b1;
    group_end      = SbWidth'(first_sb);
    group_count    = ItemCountWidth'(RoundItems);
    idle(1);
    group_push     = 1'b0;
    fmt_busy       = 1'b0;
    stream_sb      = first_sb;
    seal_sb        = first_sb;
    units_in_sb    = 0;
    stream_started = 1'b0;
    idle(2);
    $display("[%0d] mount: superblocks %0d to %0d in use, restart in %0d", cycle, oldest_sb, ring_prev(first_sb),
             first_sb);
  endtask

  // Fill the stream while no checkpoint item finishes, so that every seal
  // waits with its own item count. With held given, check at each new
  // superblock that the log is short exactly when no more than the room for a
  // round is left erased ahead, besides the held superblocks.
  task automatic fill_without_rounds(output int sealed, input int held = -1);
    bit placed;
    int stalled;
    bit expected;
    int shorts;
    sealed  = 0;
    stalled = 0;
    shorts  = 0;
    while (stalled < 200) begin
      place_unit(placed);
      if (!placed) begin
        stalled++;
        idle(1);
      end else if (units_in_sb == 1) begin
        items_started = items_started + 2;
        idle(2);
        if (held >= 0) begin
          idle(60);
          expected = ref_short(held);
          if (short_hold != expected)
            $fatal(1, "[%0d] short %0d with %0d superblocks erased ahead, stream in %0d, oldest in use %0d", cycle,
                   short_hold, erased_sb.size() - held, stream_sb, oldest_sb);
          shorts += int'(expected);
        end
      end
    end
    sealed = seals;
    if (held >= 0) begin
      if (shorts == 0) $fatal(1, "[%0d] the log was never short while the stream filled the range", cycle);
      $display("[%0d] short at %0d of %0d new superblocks", cycle, shorts, sealed + 1);
    end
  endtask

  // Write while the checkpoint runs slower than the stream, so many groups
  // wait, until the log has wrapped the given number of times
  task automatic run_laps(input int laps, input int item_period, input bit bursts = 1'b0);
    bit placed;
    int burst;
    int since_item;
    since_item = 0;
    while (log_erases < laps * (range_last - range_first + 1)) begin
      if (cycle > CycleLimit) $fatal(1, "[%0d] log stalled after %0d erases", cycle, log_erases);
      if (bursts && units_in_sb == UnitsPerSb) begin
        place_burst(2 * UnitsPerSb, burst);
        placed = (burst != 0);
      end else begin
        place_unit(placed);
      end
      if (!placed) idle(1);
      since_item++;
      if (since_item >= item_period) begin
        since_item = 0;
        if (int'(items_started) - int'(items_done) < 4 && $urandom_range(0, 3) != 0) items_started++;
        else if (items_done != items_started) items_done++;
        idle(2);
      end
      if (log_erases % 16 == 0 && placed && units_in_sb == 1)
        $display("[%0d] stream in superblock %0d: %0d seals, %0d log erases, items %0d started %0d done",
                 cycle, stream_sb, seals, log_erases, items_started, items_done);
    end
  endtask

  // Check that the hold cannot end while a group is short of room
  bit hold_watch;
  always @(negedge clk) begin
    if (rst_n && hold_watch && room)
      $fatal(1, "[%0d] the hold may end with %0d items done, but a group is short of room", cycle, items_done);
  end

  // A mount holds, and the stream takes the reserve as its spare. The next
  // superblock that the log erases goes back to the reserve, so the scan must
  // not count it as room for the newer group, and the hold must not end on a
  // pass from before that erase.
  task automatic hold_reserve_taken();
    bit placed;
    bit expected;
    int reserve;
    int watch_start;
    do_format(100, 111);
    for (int u = 0; u < 6 * UnitsPerSb; u++) place_unit(placed);
    do_mount(1'b1, 102, 4);
    hold_watch = 1'b0;

    // Fill the mount's four free superblocks, then offer the reserve as spare
    for (int u = 0; u < 4 * UnitsPerSb; u++) begin
      place_unit(placed);
      if (!placed) $fatal(1, "[%0d] the stream stopped in %0d during the hold", cycle, stream_sb);
    end
    reserve = ring_next(stream_sb);
    if (int'(dut.held_q) != 2 || int'(dut.reserve_sb_q) != reserve)
      $fatal(1, "[%0d] %0d superblocks held and the reserve is %0d, expected 2 and %0d", cycle, dut.held_q,
             dut.reserve_sb_q, reserve);
    ahead_valid = 1'b1;
    ahead_sb    = SbWidth'(reserve);
    spare_valid = 1'b1;
    spare_sb    = SbWidth'(reserve);
    idle(100);

    // Two erased superblocks, one of them still held, with one owed
    expected = ref_room_short(erased_sb.size() - 1, 1);
    $display("[%0d] hold: reserve %0d taken as spare, %0d erased, scan short %0d, expected %0d", cycle, reserve,
             erased_sb.size(), dut.scan_short_q, expected);
    if (!expected) $fatal(1, "the case leaves no group short of room");
    if (dut.scan_short_q != expected)
      $fatal(1, "[%0d] the scan counts the superblock that restores the reserve as room", cycle);
    if (room) $fatal(1, "[%0d] the hold may end without the reserve", cycle);

    // Let the older group reach its count. The log erases its two superblocks,
    // the first of which restores the reserve.
    hold_watch  = 1'b1;
    watch_start = log_erases;
    items_started = 8;
    items_done    = 4;
    while (log_erases < watch_start + 2) idle(1);
    idle(200);
    if (int'(dut.held_q) != 2) $fatal(1, "[%0d] the erases did not restore the reserve", cycle);
    $display("[%0d] hold: the log erased %0d superblocks and holds %0d, no room yet", cycle, log_erases - watch_start,
             dut.held_q);

    // The newer group needs 12 items left, at 8 die programs, for its room of two
    // erased superblocks
    for (int item = 5; item <= 8; item++) begin
      if (item == 8) hold_watch = 1'b0;
      items_started = ItemCountWidth'(item + 4);
      items_done    = ItemCountWidth'(item);
      idle(100);
    end
    if (!room) $fatal(1, "[%0d] no room for the hold to end with %0d items done", cycle, items_done);
    if (ref_room_short(erased_sb.size() - 2, 0))
      $fatal(1, "[%0d] the hold may end, but the reference finds a group short of room", cycle);
    $display("[%0d] hold: room with %0d items done, %0d erased", cycle, items_done, erased_sb.size());
    hold        = 1'b0;
    spare_valid = 1'b0;
    ahead_valid = 1'b0;
    idle(10);
  endtask

  // Write each superblock after the first in bursts that cover two superblocks,
  // as a stream with one die a superblock does when it issues the units of the
  // superblock after next before the first unit of the next one comes back.
  // Every second superblock is then written by late units only. The log must
  // count it as started, go short as the erased superblocks run out, keep the
  // reserve, and reclaim it in ring order.
  task automatic late_only_superblocks();
    bit placed;
    int burst;
    int late_only;
    int shorts;
    int reserve;
    bit expected;
    do_format(100, 111);
    for (int u = 0; u < UnitsPerSb; u++) place_unit(placed);
    late_only = 0;
    shorts    = 0;
    forever begin
      place_burst(2 * UnitsPerSb, burst);
      if (burst == 0) break;
      if (burst == 2 * UnitsPerSb) late_only++;
      items_started = items_started + 2;
      idle(60);

      // Check the free count and the short state at the ports
      expected = ref_short(2);
      $display("[%0d] burst of %0d units up to superblock %0d: %0d erased, short %0d, expected %0d", cycle, burst,
               stream_sb, erased_sb.size(), short_hold, expected);
      if (short_hold != expected)
        $fatal(1, "[%0d] short %0d with %0d superblocks erased, stream in %0d", cycle, short_hold,
               erased_sb.size(), stream_sb);
      if (eager != (expected || erased_sb.size() <= (range_last - range_first + 1) / 2))
        $fatal(1, "[%0d] eager %0d with %0d superblocks erased", cycle, eager, erased_sb.size());
      if (int'(dut.free_q) != erased_sb.size())
        $fatal(1, "[%0d] the log counts %0d erased superblocks, %0d are erased", cycle, dut.free_q,
               erased_sb.size());
      shorts += int'(expected);
      if (burst < 2 * UnitsPerSb) break;
    end
    if (late_only < 3) $fatal(1, "only %0d superblocks were written by late units only", late_only);
    if (shorts == 0) $fatal(1, "[%0d] the log was never short", cycle);

    // The stream stops right before the reserve, which is the power-fail target
    reserve = ring_next(stream_sb);
    if (!meta_block_valid || int'(meta_block) != reserve || !pf_valid || int'(pf_sb) != reserve)
      $fatal(1, "[%0d] the stream stops at %0d with power-fail target %0d (valid %0d), expected the reserve %0d",
             cycle, meta_block, pf_sb, pf_valid, reserve);
    if (erased_sb.size() != 2) $fatal(1, "[%0d] %0d superblocks erased when the stream stopped", cycle, erased_sb.size());
    $display("[%0d] %0d superblocks written by late units only, the stream stops before the reserve %0d", cycle,
             late_only, reserve);
    run_laps(2, 6, 1'b1);
    $display("[%0d] late units only: %0d log erases, %0d seals", cycle, log_erases, seals);
  endtask

  initial begin
    int sealed;
    bit placed;
    cfg             = '0;
    restart         = 1'b0;
    clear           = 1'b0;
    fmt_busy        = 1'b0;
    meta_fire       = 1'b0;
    meta_tag        = '0;
    meta_done       = '0;
    meta_done_valid = 1'b0;
    items_started   = '0;
    items_done      = '0;
    erase_start     = 1'b0;
    erase_start_sb  = '0;
    tag_next        = 0;
    tail_load       = 1'b0;
    tail_sb         = '0;
    restart_sb      = '0;
    mount_erasing   = 1'b0;
    group_push      = 1'b0;
    group_end       = '0;
    group_count     = '0;
    hold            = 1'b0;
    hold_watch      = 1'b0;
    spare_valid     = 1'b0;
    spare_sb        = '0;
    ahead_valid     = 1'b0;
    ahead_sb        = '0;

    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    check_per_sb(2, 1, 2, 4);
    check_per_sb(2, 2, 2, 64);
    check_per_sb(4, 1, 1, 4);
    check_per_sb(1, 1, 2, 64);
    check_per_sb(8, 4, 2, 2048);

    // Sixteen superblocks: more seals wait than four seals and four groups hold.
    // The log is short once a sealed superblock can no longer reach its round.
    do_format(344, 359);
    idle(300);
    if (short_hold) $fatal(1, "[%0d] the log is short right after the format", cycle);
    fill_without_rounds(sealed, 2);
    if (!short_hold) $fatal(1, "[%0d] the stream stopped but the log is not short", cycle);
    $display("[%0d] 16-superblock range: %0d superblocks sealed and waiting for a round", cycle, sealed);
    if (sealed < 12) $fatal(1, "only %0d seals before the stream stopped", sealed);
    if (log_erases != 0) $fatal(1, "log erased %0d superblocks before any round", log_erases);
    run_laps(3, 6);
    $display("[%0d] 16-superblock range: %0d log erases, %0d seals", cycle, log_erases, seals);

    // A mount holds back the reserve and the room from the superblocks it
    // erased, so the power-fail flush has the reserve as soon as the journal
    // takes records, and the stream may use the rest
    do_format(344, 359);
    for (int u = 0; u < 5 * UnitsPerSb; u++) place_unit(placed);
    do_mount();
    if (!meta_block_valid || int'(meta_block) != ring_prev(ring_prev(oldest_sb)))
      $fatal(1, "[%0d] after the mount the stream stops at %0d, expected the reserve %0d", cycle, meta_block,
             ring_prev(ring_prev(oldest_sb)));
    if (!pf_valid || int'(pf_sb) != ring_prev(ring_prev(oldest_sb)))
      $fatal(1, "[%0d] right after the mount the power-fail target is %0d (valid %0d), expected the reserve %0d",
             cycle, pf_sb, pf_valid, ring_prev(ring_prev(oldest_sb)));
    fill_without_rounds(sealed);
    if (stream_sb != ring_prev(ring_prev(ring_prev(oldest_sb))))
      $fatal(1, "[%0d] the stream stopped in %0d after the mount, expected %0d", cycle, stream_sb,
             ring_prev(ring_prev(ring_prev(oldest_sb))));
    if (log_erases != 0) $fatal(1, "log erased %0d superblocks before the round after the mount", log_erases);
    $display("[%0d] after the mount the stream filled up to superblock %0d", cycle, stream_sb);
    reserve_seen = 1'b0;
    run_laps(2, 6);
    if (!reserve_seen || !pf_valid) $fatal(1, "the power-fail reserve was not kept after the mount");
    $display("[%0d] after the mount: %0d log erases, the reserve kept", cycle, log_erases);

    hold_reserve_taken();
    late_only_superblocks();

    // Forty superblocks: the group list fills and folds seals into its newest group
    do_format(200, 239);
    fill_without_rounds(sealed);
    $display("[%0d] 40-superblock range: %0d superblocks sealed, %0d folds", cycle, sealed, folds);
    if (folds == 0) $fatal(1, "the group list never filled");
    run_laps(2, 4);
    $display("[%0d] 40-superblock range: %0d log erases, %0d seals", cycle, log_erases, seals);

    $display("TEST PASSED");
    $finish;
  end

endmodule
