// Mount scan of the metadata range

module mw_jrnl_mount_scan
  import mw_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Geometry, partition ranges and the metadata range
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       cfg_i,
    input  mount_cfg_t mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       start_i,
    input  logic       list_start_i,
    output logic       busy_o,
    output logic       done_o,

    // OOB reads through the die scheduler
    output rd_req_t  rd_req_o,
    output logic     rd_valid_o,
    input  logic     rd_ready_i,
    // Only the OOB, the location and the error bit of a completion are used, and
    // the one ID of the scan needs no routing
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_done_t rd_done_i,
    input  logic     rd_done_valid_i,

    // Directory updates on m_axi
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Newest and oldest intact metadata unit
    output logic                       found_o,
    output logic [  WriteSeqWidth-1:0] newest_seq_o,
    output logic [MountEpochWidth-1:0] newest_epoch_o,
    output logic [        SbWidth-1:0] newest_sb_o,
    output logic [        SbWidth-1:0] oldest_sb_o,
    // The newest epoch has no journal unit and no older unit shares its superblock
    output logic                       epoch_alone_o,
    output logic                       newest_jrnl_o,

    // Span of the first sequences of the intact journal units
    output logic                    jrnl_found_o,
    output logic [JrnlSeqWidth-1:0] jrnl_span_o
);

  `include "mw_assert.svh"

  // Thirty-two entries is the smallest depth at which the RAM wrapper places the
  // found queue in SRAM macros instead of flops
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned OpenWidth = 6;
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingPtrWidth = 3;

  localparam int unsigned ListBurst = 8;
  localparam int unsigned ListWidth = MetaUnitsWidth;
  localparam int unsigned OrderDepth = 16;

  typedef struct packed {
    oob_t oob;
    ppa_t ppa;
  } found_unit_t;

  // Entry of the journal list, one beat
  typedef struct packed {
    logic [49:0]                reserved;
    logic [MountEpochWidth-1:0] epoch;
    logic [JrnlSeqWidth-1:0]    first;
    ppa_t                       ppa;
  } list_entry_t;

  // ---------------------------------------------------------------------------
  // Read issue: unit, plane, channel, die, page, superblock
  // ---------------------------------------------------------------------------

  logic                      issuing_q;
  logic [       SbWidth-1:0] sb_q;
  logic [     PageWidth-1:0] page_q;
  logic [      DieWidth-1:0] die_q;
  logic [       ChWidth-1:0] ch_q;
  logic [    PlaneWidth-1:0] plane_q;
  logic [     UnitWidth-1:0] unit_q;
  logic [     OpenWidth-1:0] open_q;
  logic [FifoCountWidth-1:0] fifo_count;
  logic                      room_q;
  logic                      issue;
  logic                      last_unit;
  logic                      last_plane;
  logic                      last_ch;
  logic                      last_die;
  logic                      last_page;
  logic                      last_sb;

  // Register the geometry and partition ranges of the scan
  // cfg_i comes late from the register block, and it changes only while no mount runs.
  logic [      PlaneWidth:0] plane_end_q;
  logic [         ChWidth:0] ch_end_q;
  logic [        DieWidth:0] die_end_q;
  logic [       PageWidth:0] page_end_q;
  logic [       SbWidth-1:0] sb_end_q;
  logic                      part_on_q   [2];
  logic [       SbWidth-1:0] part_first_q[2];
  logic [       SbWidth-1:0] part_last_q [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_end_q <= '0;
      ch_end_q    <= '0;
      die_end_q   <= '0;
      page_end_q  <= '0;
      sb_end_q    <= '0;
      part_on_q    <= '{default: '0};
      part_first_q <= '{default: '0};
      part_last_q  <= '{default: '0};
    end else begin
      plane_end_q <= cfg_i.planes - 1'b1;
      ch_end_q    <= cfg_i.channels - 1'b1;
      die_end_q   <= cfg_i.dies_per_ch - 1'b1;
      page_end_q  <= cfg_i.pages - 1'b1;
      sb_end_q    <= cfg_i.meta_sb_last;
      for (int p = 0; p < 2; p++) begin
        part_on_q[p]    <= cfg_i.part[p].enable;
        part_first_q[p] <= cfg_i.part[p].sb_first;
        part_last_q[p]  <= cfg_i.part[p].sb_last;
      end
    end
  end

  // Keep one place free for the read of this cycle
  // The room flag is registered, so it counts one read more than are in flight. A read
  // that waits keeps its valid even when the flag falls behind the read issued before it.
  logic rd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= 1'b0;
      rd_wait_q <= 1'b0;
    end else begin
      room_q    <= ({1'b0, open_q} + (OpenWidth + 1)'(fifo_count) + 1'b1) <
                   (OpenWidth + 1)'(FifoDepth);
      rd_wait_q <= rd_valid_o && !rd_ready_i;
    end
  end

  assign rd_valid_o = issuing_q && (room_q || rd_wait_q);
  assign issue = rd_valid_o && rd_ready_i;

  assign last_unit = (unit_q == UnitWidth'(UnitsPerPlanePage - 1));
  assign last_plane = ({1'b0, plane_q} == plane_end_q);
  assign last_ch = ({1'b0, ch_q} == ch_end_q);
  assign last_die = ({1'b0, die_q} == die_end_q);
  assign last_page = ({1'b0, page_q} == page_end_q);
  assign last_sb = (sb_q == sb_end_q);

  always_comb begin
    rd_req_o           = '0;
    rd_req_o.src       = RdSrcMount;
    rd_req_o.oob_only  = 1'b1;
    rd_req_o.ppa.block = sb_q;
    rd_req_o.ppa.page  = page_q;
    rd_req_o.ppa.ch    = ch_q;
    rd_req_o.ppa.die   = die_q;
    rd_req_o.ppa.plane = plane_q;
    rd_req_o.ppa.unit  = unit_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      sb_q      <= '0;
      page_q    <= '0;
      die_q     <= '0;
      ch_q      <= '0;
      plane_q   <= '0;
      unit_q    <= '0;
    end else if (start_i) begin
      issuing_q <= 1'b1;
      sb_q      <= cfg_i.meta_sb_first;
      page_q    <= '0;
      die_q     <= '0;
      ch_q      <= '0;
      plane_q   <= '0;
      unit_q    <= '0;
    end else if (issue) begin
      // Step the innermost counter and carry outward
      unit_q <= unit_q + 1'b1;
      if (last_unit) begin
        plane_q <= last_plane ? '0 : plane_q + 1'b1;
        if (last_plane) begin
          ch_q <= last_ch ? '0 : ch_q + 1'b1;
          if (last_ch) begin
            die_q <= last_die ? '0 : die_q + 1'b1;
            if (last_die) begin
              page_q <= last_page ? '0 : page_q + 1'b1;
              if (last_page) begin
                sb_q <= sb_q + 1'b1;
                if (last_sb) begin
                  issuing_q <= 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions: keep the intact metadata units
  // ---------------------------------------------------------------------------

  logic        intact;
  logic        fifo_pop;
  logic        fifo_empty;
  logic        fifo_full;
  found_unit_t fifo_head;

  assign intact = rd_done_valid_i && !rd_done_i.err &&
                  (rd_done_i.oob.kind inside {OobJournal, OobCkptMap, OobCkptBitmap,
                                              OobCkptSbt, OobCkptPart, OobCkptBbt});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OpenWidth'(issue) - OpenWidth'(rd_done_valid_i);
    end
  end

  // The list pass feeds the queue from the list's read beats instead of from flash
  logic        list_beat;
  found_unit_t list_unit;
  list_entry_t list_entry;
  found_unit_t found_new;

  assign list_entry = list_entry_t'(axi_rsp_i.r.data);

  always_comb begin
    list_unit = '0;
    list_unit.oob.kind = OobJournal;
    list_unit.oob.epoch = list_entry.epoch[7:0];
    list_unit.oob.aux[15:8] = list_entry.epoch[15:8];
    list_unit.oob.word = list_entry.first;
    list_unit.ppa = list_entry.ppa;
    found_new = intact ? '{oob: rd_done_i.oob, ppa: rd_done_i.ppa} : list_unit;
  end

  // Found queue
  logic found_push;

  assign found_push = intact || list_beat;

  mw_fifo_ram #(
      .T    (found_unit_t),
      .Depth(FifoDepth)
  ) u_found (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (found_push),
      .data_i (found_new),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .count_o(fifo_count)
  );

  // Track the lowest and highest first sequence of the journal units, in serial order
  logic [JrnlSeqWidth-1:0] low_first_q;
  logic [JrnlSeqWidth-1:0] high_first_q;
  logic                    jrnl_intact;

  assign jrnl_intact = intact && (rd_done_i.oob.kind == OobJournal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jrnl_found_o <= 1'b0;
      low_first_q  <= '0;
      high_first_q <= '0;
    end else if (start_i) begin
      jrnl_found_o <= 1'b0;
    end else if (jrnl_intact) begin
      jrnl_found_o <= 1'b1;
      if (!jrnl_found_o || !seq_reached(rd_done_i.oob.word, low_first_q)) begin
        low_first_q <= rd_done_i.oob.word;
      end
      if (!jrnl_found_o || seq_reached(rd_done_i.oob.word, high_first_q)) begin
        high_first_q <= rd_done_i.oob.word;
      end
    end
  end

  assign jrnl_span_o = high_first_q - low_first_q;

  // Track the newest unit by write sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_o        <= 1'b0;
      newest_seq_o   <= '0;
      newest_epoch_o <= '0;
      newest_sb_o    <= '0;
    end else if (start_i) begin
      found_o <= 1'b0;
    end else if (intact) begin
      found_o <= 1'b1;
      if (!found_o || (rd_done_i.oob.seq > newest_seq_o)) begin
        newest_seq_o   <= rd_done_i.oob.seq;
        newest_epoch_o <= oob_epoch(rd_done_i.oob);
        newest_sb_o    <= rd_done_i.ppa.block;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest superblock: the first one after the newest in ring order
  // ---------------------------------------------------------------------------

  // A member retired by a failed program keeps the units of an earlier use of
  // its superblock, and the stream skips a superblock that lost too many
  // members. Such units can therefore lie between superblocks in use, although
  // they are older than all of them, so ring order decides So and not age.
  localparam int unsigned Slots = 33;
  localparam int unsigned SlotWidth = 6;

  logic                 age_valid_q;
  logic [    Slots-1:0] age_hot_q;
  logic                 slot_seen_q [Slots];
  logic [SlotWidth-1:0] age_slot;

  assign age_slot = SlotWidth'(rd_done_i.ppa.block - cfg_i.meta_sb_first);

  // Register each intact unit ahead of its slot, decoded one-hot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q <= 1'b0;
      age_hot_q   <= '0;
    end else begin
      age_valid_q <= intact;
      for (int i = 0; i < Slots; i++) begin
        age_hot_q[i] <= (age_slot == SlotWidth'(i));
      end
    end
  end

  // Mark the superblocks that hold an intact unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        slot_seen_q[i] <= 1'b0;
      end
    end else if (start_i) begin
      for (int i = 0; i < Slots; i++) begin
        slot_seen_q[i] <= 1'b0;
      end
    end else if (age_valid_q) begin
      for (int i = 0; i < Slots; i++) begin
        if (age_hot_q[i]) begin
          slot_seen_q[i] <= 1'b1;
        end
      end
    end
  end

  // Walk the slots one per cycle once every read has returned
  logic                 walk_wait_q;
  logic                 walk_q;
  logic [SlotWidth-1:0] walk_slot_q;
  logic [    Slots-1:0] walk_hot_q;
  logic                 walk_last;
  logic                 walk_seen;
  logic [SlotWidth-1:0] newest_slot_q;
  logic                 first_found_q;
  logic [SlotWidth-1:0] first_slot_q;
  logic                 after_found_q;
  logic [SlotWidth-1:0] after_slot_q;
  logic [SlotWidth-1:0] oldest_slot;
  logic [  SbWidth-1:0] oldest_sb_q;

  assign walk_last = (SbWidth'(walk_slot_q) == (sb_end_q - cfg_i.meta_sb_first)) ||
                     (walk_slot_q == SlotWidth'(Slots - 1));

  // Read the walked slot through its one-hot copy
  always_comb begin
    walk_seen = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      walk_seen = walk_seen | (walk_hot_q[i] & slot_seen_q[i]);
    end
  end

  // The newest unit has settled a cycle before the walk starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_slot_q <= '0;
    end else begin
      newest_slot_q <= SlotWidth'(newest_sb_o - cfg_i.meta_sb_first);
    end
  end

  // Find the first superblock with a unit above Sn and the first one overall,
  // which follows Sn after the wrap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q   <= 1'b0;
      walk_q        <= 1'b0;
      walk_slot_q   <= '0;
      walk_hot_q    <= '0;
      first_found_q <= 1'b0;
      first_slot_q  <= '0;
      after_found_q <= 1'b0;
      after_slot_q  <= '0;
    end else if (start_i) begin
      walk_wait_q   <= 1'b1;
      walk_q        <= 1'b0;
      walk_slot_q   <= '0;
      walk_hot_q    <= Slots'(1);
      first_found_q <= 1'b0;
      after_found_q <= 1'b0;
    end else if (walk_wait_q) begin
      if (!issuing_q && (open_q == '0) && !age_valid_q) begin
        walk_wait_q <= 1'b0;
        walk_q      <= 1'b1;
      end
    end else if (walk_q) begin
      if (walk_seen && !first_found_q) begin
        first_found_q <= 1'b1;
        first_slot_q  <= walk_slot_q;
      end
      if (walk_seen && !after_found_q && (walk_slot_q > newest_slot_q)) begin
        after_found_q <= 1'b1;
        after_slot_q  <= walk_slot_q;
      end
      walk_slot_q <= walk_slot_q + 1'b1;
      walk_hot_q  <= walk_hot_q << 1;
      if (walk_last) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign oldest_slot = after_found_q ? after_slot_q : first_slot_q;

  // Register the oldest superblock. The walk ends at least a cycle before
  // done_o, so the register has settled by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_sb_q <= '0;
    end else begin
      oldest_sb_q <= cfg_i.meta_sb_first + SbWidth'(oldest_slot);
    end
  end

  assign oldest_sb_o = oldest_sb_q;

  // Track the newest unit of an older epoch and the journal units of the newest
  logic                     older_valid_q;
  logic [      SbWidth-1:0] older_sb_q;
  logic [WriteSeqWidth-1:0] older_seq_q;
  logic                     newest_jrnl_q;
  logic                     epoch_step;
  logic                     epoch_older;

  assign epoch_step  = found_o && epoch_newer(oob_epoch(rd_done_i.oob), newest_epoch_o);
  assign epoch_older = found_o && epoch_newer(newest_epoch_o, oob_epoch(rd_done_i.oob));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_valid_q <= 1'b0;
      older_sb_q    <= '0;
      older_seq_q   <= '0;
      newest_jrnl_q <= 1'b0;
    end else if (start_i) begin
      older_valid_q <= 1'b0;
      newest_jrnl_q <= 1'b0;
    end else if (intact) begin
      // Demote the newest unit when a newer epoch appears
      if (epoch_step) begin
        older_valid_q <= 1'b1;
        older_sb_q    <= newest_sb_o;
        older_seq_q   <= newest_seq_o;
      end else if (epoch_older && (!older_valid_q || (rd_done_i.oob.seq > older_seq_q))) begin
        older_valid_q <= 1'b1;
        older_sb_q    <= rd_done_i.ppa.block;
        older_seq_q   <= rd_done_i.oob.seq;
      end

      if (!found_o || epoch_step) begin
        newest_jrnl_q <= (rd_done_i.oob.kind == OobJournal);
      end else if (!epoch_older && (rd_done_i.oob.kind == OobJournal)) begin
        newest_jrnl_q <= 1'b1;
      end
    end
  end

  assign epoch_alone_o = found_o && !newest_jrnl_q && !(older_valid_q && (older_sb_q == newest_sb_o));
  assign newest_jrnl_o = newest_jrnl_q;

  // ---------------------------------------------------------------------------
  // Directory slots of the oldest found unit
  // ---------------------------------------------------------------------------

  // The slot address is worked out over two registered steps ahead of the ring.
  // The first picks the region and the offset inside it, the second adds the
  // scratch base, so the ring's hazard check starts from a register.
  typedef enum logic [2:0] {
    RegionJournal,
    RegionList,
    RegionMap,
    RegionBitmap,
    RegionSmall
  } region_e;

  localparam int unsigned OffsetWidth = JrnlKeyMax + 3;

  logic                         list_pass_q;
  logic      [   ListWidth-1:0] list_count_q;
  logic                         slot_valid;
  logic                         slot_journal;
  region_e                      slot_region;
  logic      [ OffsetWidth-1:0] slot_offset;
  logic      [AxiDataWidth-1:0] slot_value;
  logic      [  JrnlKeyMin-1:0] slot_first;
  logic                         slot_take;

  oob_t                         oob;
  dir_item_t                    old_item;
  dir_item_t                    new_item;
  dir_jrnl_t                    old_jrnl;
  dir_jrnl_t                    new_jrnl;

  always_comb begin
    logic      [MapSegWidth-1:0] index;
    logic      [    SbWidth-1:0] bitmap_sb;
    logic      [            3:0] bitmap_k;
    logic                        in_first;
    logic                        in_second;
    logic                        sb_in_part;
    dir_item_t                   item;
    dir_jrnl_t                   jrnl;

    oob = fifo_head.oob;
    index = oob.index;
    bitmap_sb = index[14:4];
    bitmap_k = index[3:0];
    in_first = mcfg_i.map_on[0] && (index >= mcfg_i.seg_first[0]) && (index <= mcfg_i.seg_last[0]);
    in_second = mcfg_i.map_on[1] && (index >= mcfg_i.seg_first[1]) && (index <= mcfg_i.seg_last[1]);
    sb_in_part = (part_on_q[0] && (bitmap_sb >= part_first_q[0]) &&
                  (bitmap_sb <= part_last_q[0])) ||
                 (part_on_q[1] && (bitmap_sb >= part_first_q[1]) &&
                  (bitmap_sb <= part_last_q[1]));

    item = '0;
    item.epoch = oob_epoch(oob);
    item.seq = oob.seq;
    item.label = oob.word;
    item.valid = 1'b1;
    item.ppa = fifo_head.ppa;

    jrnl = '0;
    jrnl.valid = 1'b1;
    jrnl.ppa = fifo_head.ppa;
    jrnl.epoch = oob_epoch(oob);
    jrnl.seq_high = oob.word[JrnlSeqWidth-1:JrnlKeyMin];

    slot_valid = 1'b0;
    slot_journal = 1'b0;
    slot_region = RegionSmall;
    slot_offset = '0;
    slot_value = AxiDataWidth'(item);
    slot_first = oob.word[JrnlKeyMin-1:0];

    unique case (oob.kind)
      OobJournal: begin
        // The scan appends journal units to the list, and the list pass enters
        // them once the key width is known from their span
        slot_valid = 1'b1;
        if (list_pass_q) begin
          slot_journal = 1'b1;
          slot_region  = RegionJournal;
          slot_offset  = OffsetWidth'(oob.word & mcfg_i.jrnl_mask) << 3;
          slot_value   = {jrnl, jrnl};
        end else begin
          slot_region = RegionList;
          slot_offset = OffsetWidth'(list_count_q) << 4;
          slot_value = AxiDataWidth'(list_entry_t
'{reserved: '0, epoch: oob_epoch(oob), first: oob.word, ppa: fifo_head.ppa}
          );
        end
      end
      OobCkptMap: begin
        // A segment shared by both partitions has one slot, which serves both items
        slot_valid  = in_first || in_second;
        slot_region = RegionMap;
        slot_offset = OffsetWidth'(index) << 4;
      end
      OobCkptBitmap: begin
        slot_valid = (index[MapSegWidth-1:15] == '0) && ({1'b0, bitmap_k} < mcfg_i.bitmap_segs) &&
                     sb_in_part;
        slot_region = RegionBitmap;
        slot_offset = OffsetWidth'(index[14:0]) << 4;
      end
      OobCkptSbt: begin
        slot_valid  = (index < MapSegWidth'(mcfg_i.sbt_segs));
        slot_offset = OffsetWidth'(index[2:0]) << 4;
      end
      OobCkptPart: begin
        slot_valid  = (index == '0);
        slot_offset = OffsetWidth'(DirSlotPart) << 4;
      end
      default: begin
        slot_valid  = (index < MapSegWidth'(mcfg_i.bbt_segs));
        slot_offset = OffsetWidth'(DirSlotBbt + 32'(index[1:0])) << 4;
      end
    endcase
  end

  // Region step
  logic                       region_valid_q;
  logic                       region_journal_q;
  logic                       region_write_q;
  region_e                    region_q;
  logic    [ OffsetWidth-1:0] region_offset_q;
  logic    [AxiDataWidth-1:0] region_value_q;
  logic    [  JrnlKeyMin-1:0] region_first_q;
  logic                       region_free;

  // Address step, which the ring takes from
  logic                       op_valid_q;
  logic                       op_journal_q;
  logic                       op_write_q;
  logic    [   AddrWidth-1:0] op_addr_q;
  logic    [AxiDataWidth-1:0] op_value_q;
  logic    [  JrnlKeyMin-1:0] op_first_q;
  logic                       op_free;
  logic    [   AddrWidth-1:0] region_base;

  // Pop the head whenever the region step can move
  // A unit without a slot still passes the region step as a bubble. Its slot check
  // would otherwise decide the pop, and with it the queue's RAM read, in one cycle.
  assign region_free = !region_valid_q || op_free;
  assign fifo_pop = !fifo_empty && region_free;
  assign slot_take = fifo_pop && slot_valid;

  always_comb begin
    unique case (region_q)
      RegionJournal: region_base = mcfg_i.jrnl_slot_base;
      RegionList: region_base = mcfg_i.list_base;
      RegionMap: region_base = mcfg_i.map_slot_base;
      RegionBitmap: region_base = mcfg_i.bitmap_slot_base;
      default: region_base = mcfg_i.small_base;
    endcase
  end

  // Load the data of each step whenever it may move and qualify it by the valid bits,
  // to keep the slot checks off the enables of a few hundred flops
  always_ff @(posedge clk_i) begin
    if (region_free) begin
      region_journal_q <= slot_journal;
      region_write_q   <= (slot_region == RegionList);
      region_q         <= slot_region;
      region_offset_q  <= slot_offset;
      region_value_q   <= slot_value;
      region_first_q   <= slot_first;
    end
    if (op_free) begin
      op_journal_q <= region_journal_q;
      op_write_q   <= region_write_q;
      op_addr_q    <= region_base + AddrWidth'(region_offset_q);
      op_value_q   <= region_value_q;
      op_first_q   <= region_first_q;
    end
  end

  // Count the list entries and mark the list pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_pass_q  <= 1'b0;
      list_count_q <= '0;
    end else if (start_i) begin
      list_pass_q  <= 1'b0;
      list_count_q <= '0;
    end else if (list_start_i) begin
      list_pass_q <= 1'b1;
    end else if (slot_take && (slot_region == RegionList)) begin
      list_count_q <= list_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_valid_q <= 1'b0;
      op_valid_q     <= 1'b0;
    end else begin
      if (region_free) begin
        region_valid_q <= slot_take;
      end
      if (op_free) begin
        op_valid_q <= region_valid_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write ring
  // ---------------------------------------------------------------------------

  // Entries are allocated with their read, get their merged value from the R
  // beat, write it back in order and free on the B response. Reads and writes
  // use one ID, so both come back in issue order.
  logic [   AddrWidth-1:0] ring_addr_q   [RingDepth];
  logic [  JrnlKeyMin-1:0] ring_first_q  [RingDepth];
  logic                    ring_journal_q[RingDepth];
  logic [   RingDepth-1:0] ring_read_q;
  logic [AxiDataWidth-1:0] ring_data_q   [RingDepth];
  logic [   RingDepth-1:0] ring_live_q;
  logic [  RingPtrWidth:0] alloc_ptr_q;
  logic [  RingPtrWidth:0] r_ptr_q;
  logic [  RingPtrWidth:0] w_ptr_q;
  logic [  RingPtrWidth:0] b_ptr_q;
  logic [RingPtrWidth-1:0] alloc_at;
  logic [RingPtrWidth-1:0] r_at;
  logic [RingPtrWidth-1:0] w_at;
  logic [RingPtrWidth-1:0] b_at;
  logic                    hazard;
  logic                    alloc;
  logic                    ar_valid_q;
  logic [   AddrWidth-1:0] ar_addr_q;
  logic                    ar_fire;
  logic                    r_fire;
  logic                    r_skip;
  logic                    r_ring;
  logic                    list_ar_valid;
  logic                    list_ar_fire;
  logic [   ListWidth-1:0] list_left_q;
  logic [   AddrWidth-1:0] list_addr_q;
  logic [             7:0] list_len_q;
  logic                    list_ar_q;
  logic [   OpenWidth-1:0] list_open_q;
  logic                    order_list;
  logic                    order_empty;
  logic                    order_full;
  logic                    aw_sent_q;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;

  always_comb begin
    hazard = 1'b0;
    for (int e = 0; e < RingDepth; e++) begin
      if (ring_live_q[e] && (ring_addr_q[e][AddrWidth-1:4] == op_addr_q[AddrWidth-1:4])) begin
        hazard = 1'b1;
      end
    end
  end

  assign alloc_at = alloc_ptr_q[RingPtrWidth-1:0];
  assign r_at = r_ptr_q[RingPtrWidth-1:0];
  assign w_at = w_ptr_q[RingPtrWidth-1:0];
  assign b_at = b_ptr_q[RingPtrWidth-1:0];

  // Allocate only while the read address register is empty. Waiting for its
  // handshake here would put ar_ready at the head of the found queue's pop. The ring
  // holds each entry for two DRAM round trips, so the extra cycle does not limit the scan.
  // A list entry is only written, so it passes the read step without a beat.
  assign alloc = op_valid_q && !hazard && !ring_live_q[alloc_at] && !ar_valid_q && !list_ar_valid;
  assign op_free = !op_valid_q || alloc;
  assign ar_fire = ar_valid_q && axi_rsp_i.ar_ready;
  assign r_skip = (r_ptr_q != alloc_ptr_q) && !ring_read_q[r_at];
  assign r_ring = axi_rsp_i.r_valid && !order_empty && !order_list;
  assign r_fire = r_ring && !r_skip;
  assign list_beat = axi_rsp_i.r_valid && !order_empty && order_list;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire = axi_rsp_i.b_valid;

  // Read the entry's value through copies of the read pointer, one per 16-bit slice.
  // A single pointer bit would reach a few hundred mux pins, which the flow leaves
  // unbuffered. Each copy counts from its own value, so synthesis cannot merge them.
  localparam int unsigned ReadSlices = 8;
  localparam int unsigned SliceWidth = AxiDataWidth / ReadSlices;

  logic [RingPtrWidth-1:0] r_slice_at_q[ReadSlices];
  logic [AxiDataWidth-1:0] r_data;

  always_comb begin
    for (int s = 0; s < ReadSlices; s++) begin
      r_data[s*SliceWidth+:SliceWidth] = ring_data_q[r_slice_at_q[s]][s*SliceWidth+:SliceWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_slice_at_q <= '{default: '0};
    end else if (r_fire || r_skip) begin
      for (int s = 0; s < ReadSlices; s++) begin
        r_slice_at_q[s] <= r_slice_at_q[s] + 1'b1;
      end
    end
  end

  // Merge the slot read from DRAM with the found unit
  logic [AxiDataWidth-1:0] merged;

  always_comb begin
    logic                    upper;
    logic                    take;
    logic [JrnlSeqWidth-1:0] old_first;
    logic [JrnlSeqWidth-1:0] new_first;

    old_item = dir_item_t'(axi_rsp_i.r.data);
    new_item = dir_item_t'(r_data);
    upper = ring_addr_q[r_at][3];
    old_jrnl = dir_jrnl_t'(upper ? axi_rsp_i.r.data[127:64] : axi_rsp_i.r.data[63:0]);
    new_jrnl = dir_jrnl_t'(r_data[63:0]);
    // Both units share the slot, so only the kept high bits can differ
    new_first = {new_jrnl.seq_high, ring_first_q[r_at]};
    old_first = {old_jrnl.seq_high, ring_first_q[r_at]};

    if (ring_journal_q[r_at]) begin
      take = !old_jrnl.valid || ((new_first != old_first) && seq_reached(new_first, old_first)) ||
          ((new_first == old_first) && epoch_newer(new_jrnl.epoch, old_jrnl.epoch));
      merged = take ? r_data : {old_jrnl, old_jrnl};
    end else begin
      take = !old_item.valid ||
          ((new_item.label != old_item.label) && seq_reached(new_item.label, old_item.label)) ||
          ((new_item.label == old_item.label) && (new_item.seq > old_item.seq));
      merged = take ? r_data : axi_rsp_i.r.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      ring_addr_q[alloc_at]    <= op_addr_q;
      ring_first_q[alloc_at]   <= op_first_q;
      ring_journal_q[alloc_at] <= op_journal_q;
      ring_data_q[alloc_at]    <= op_value_q;
      ar_addr_q                <= {op_addr_q[AddrWidth-1:4], 4'h0};
    end
    if (r_fire) begin
      ring_data_q[r_at] <= merged;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_live_q <= '0;
      ring_read_q <= '0;
      alloc_ptr_q <= '0;
      r_ptr_q     <= '0;
      w_ptr_q     <= '0;
      b_ptr_q     <= '0;
      ar_valid_q  <= 1'b0;
      aw_sent_q   <= 1'b0;
    end else begin
      if (alloc) begin
        ring_live_q[alloc_at] <= 1'b1;
        ring_read_q[alloc_at] <= !op_write_q;
        alloc_ptr_q           <= alloc_ptr_q + 1'b1;
        ar_valid_q            <= !op_write_q;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      if (r_fire || r_skip) begin
        r_ptr_q <= r_ptr_q + 1'b1;
      end
      if (aw_fire) begin
        aw_sent_q <= 1'b1;
      end else if (w_fire) begin
        aw_sent_q <= 1'b0;
        w_ptr_q   <= w_ptr_q + 1'b1;
      end
      if (b_fire) begin
        ring_live_q[b_at] <= 1'b0;
        b_ptr_q           <= b_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    logic [AxiStrbWidth-1:0] strb;
    strb = '1;
    if (ring_journal_q[w_at]) begin
      strb = ring_addr_q[w_at][3] ? {8'hFF, 8'h00} : {8'h00, 8'hFF};
    end

    axi_req_o          = '0;
    axi_req_o.ar.id    = AxiIdWidth'(MountIdSeq);
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar_valid = ar_valid_q;
    if (list_ar_valid) begin
      axi_req_o.ar.addr  = list_addr_q;
      axi_req_o.ar.len   = list_len_q;
      axi_req_o.ar_valid = 1'b1;
    end
    axi_req_o.r_ready = order_list || !r_skip;
    axi_req_o.aw.id    = AxiIdWidth'(MountIdSeq);
    axi_req_o.aw.addr  = {ring_addr_q[w_at][AddrWidth-1:4], 4'h0};
    axi_req_o.aw.size  = 3'd4;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = (w_ptr_q != r_ptr_q) && !aw_sent_q;
    axi_req_o.w.data   = ring_data_q[w_at];
    axi_req_o.w.strb   = strb;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.w_valid  = aw_sent_q;
    axi_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // List reads of the list pass
  // ---------------------------------------------------------------------------

  // A burst goes out only when all its beats fit in the found queue. Bursts are
  // 8-aligned in the list, so none crosses 4 KiB.
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  assign list_ar_valid = list_ar_q;
  assign list_ar_fire  = list_ar_q && axi_rsp_i.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_left_q <= '0;
      list_addr_q <= '0;
      list_len_q  <= '0;
      list_ar_q   <= 1'b0;
      list_open_q <= '0;
    end else begin
      list_open_q <= list_open_q + (list_ar_fire ? OpenWidth'(list_len_q) + 1'b1 : '0) -
                     OpenWidth'(list_beat);
      if (list_start_i) begin
        list_left_q <= list_count_q;
        list_addr_q <= mcfg_i.list_base;
      end else if (list_ar_fire) begin
        list_ar_q   <= 1'b0;
        list_left_q <= list_left_q - ListWidth'(list_len_q) - 1'b1;
        list_addr_q <= list_addr_q + ((AddrWidth'(list_len_q) + 1'b1) << 4);
      end else if (!list_ar_q && !ar_valid_q && !alloc && (list_left_q != '0) &&
                   ((FifoCountWidth + 1)'(fifo_count) + (FifoCountWidth + 1)'(list_open_q) +
                    (FifoCountWidth + 1)'(ListBurst) <= (FifoCountWidth + 1)'(FifoDepth))) begin
        list_ar_q <= 1'b1;
        list_len_q <= (list_left_q >= ListWidth'(ListBurst)) ? 8'(ListBurst - 1) :
                                                               8'(list_left_q - 1'b1);
      end
    end
  end

  // Issue order of the reads, which come back in that order on the one ID
  logic order_pop;

  assign order_pop = axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last;

  mw_fifo #(
      .Width(1),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_fire || list_ar_fire),
      .data_i (list_ar_fire),
      .pop_i  (order_pop),
      .data_o (order_list),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o(order_count)
  );

  // Reserved and fixed fields of the slots, and the OOB fields a directory does not keep
  logic unused_fields;
  assign unused_fields = ^{order_count, list_entry.reserved, oob.aux[7:0], old_item.epoch, old_item.reserved_0,
                           old_item.ppa, new_item.epoch, new_item.reserved_0,
                           new_item.ppa, new_item.valid, new_jrnl.valid, new_jrnl.ppa};

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------

  logic busy_q;
  logic idle;

  assign idle = !issuing_q && (open_q == '0) && !walk_wait_q && !walk_q && fifo_empty && !region_valid_q &&
                !op_valid_q && (ring_live_q == '0) && !ar_valid_q && !list_ar_q &&
                (list_left_q == '0) && (list_open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= busy_q && idle && !start_i && !list_start_i;
      if (start_i || list_start_i) begin
        busy_q <= 1'b1;
      end else if (idle) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_handshake, rd_valid_o, rd_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_ar_handshake, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_handshake, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `MW_ASSERT(a_done_expected, !(rd_done_valid_i && (open_q == '0)))
  `MW_ASSERT(a_found_room, !((intact || list_beat) && fifo_full))
  `MW_ASSERT(a_found_underflow, !(fifo_pop && fifo_empty))
  `MW_ASSERT(a_found_reserved,
             ({1'b0, open_q} + (OpenWidth + 1)'(fifo_count)) <= (OpenWidth + 1)'(FifoDepth))
  `MW_ASSERT(a_r_expected, !(r_fire && (r_ptr_q == alloc_ptr_q)))
  `MW_ASSERT(a_b_expected, !(b_fire && (b_ptr_q == w_ptr_q)))
  `MW_ASSERT(a_ring_bound, (alloc_ptr_q - b_ptr_q) <= (RingPtrWidth + 1)'(RingDepth))
  `MW_ASSERT(a_r_single, !r_fire || axi_rsp_i.r.last)
  for (genvar s = 0; s < ReadSlices; s++) begin : g_slice_check
    `MW_ASSERT(a_r_slice_at, r_slice_at_q[s] == r_at)
  end
  `MW_ASSERT(a_no_start_busy, !((start_i || list_start_i) && busy_q))
  `MW_ASSERT(a_one_ar, !(ar_valid_q && list_ar_q))
  `MW_ASSERT(a_list_alone, !(intact && list_pass_q))
  `MW_ASSERT(a_order_room, !((ar_fire || list_ar_fire) && order_full))
  `MW_ASSERT(a_r_ordered, !(axi_rsp_i.r_valid && order_empty))
  `MW_ASSERT(a_oldest_settled,
             !(done_o && (oldest_sb_q != cfg_i.meta_sb_first + SbWidth'(oldest_slot))))
  `MW_ASSERT(a_walk_hot, !walk_q || (walk_hot_q == (Slots'(1) << walk_slot_q)))
  `MW_ASSERT(a_no_start_staged, !(start_i && (region_valid_q || op_valid_q)))
  `MW_COVER(c_hazard, op_valid_q && hazard)
  `MW_COVER(c_list_skip, r_skip && axi_rsp_i.r_valid && !order_list)
  `MW_COVER(
      c_shared_segment,
      slot_take && (oob.kind == OobCkptMap) && (oob.index == mcfg_i.seg_last[0]) && (oob.index == mcfg_i.seg_first[1]))
  `MW_COVER(c_stage_stall, region_valid_q && op_valid_q && !alloc)

endmodule
