// Superblock open and close sequencer

module mw_alloc_open
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth,
    localparam int unsigned UpdCountWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pwr_fail_i,
    // Reads the enable, page count, GC reserve and metadata range
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Open requests and results
    input  logic [     NumStreams-1:0] want_i,
    input  logic [     NumStreams-1:0] last_free_i,
    input  logic [     NumStreams-1:0] cur_valid_i,
    input  logic [     NumStreams-1:0] next_valid_i,
    output logic                       busy_o,
    output logic [    StreamWidth-1:0] busy_stream_o,
    output logic                       done_o,
    output logic [    StreamWidth-1:0] done_stream_o,
    output logic [        SbWidth-1:0] done_sb_o,
    output logic [     MaxMembers-1:0] done_mask_o,
    output logic [   JrnlSeqWidth-1:0] done_seq_o,
    output logic [ValidCountWidth-1:0] done_capacity_o,
    output logic [         KWidth-1:0] done_first_o,
    output logic [         KWidth-1:0] done_last_o,

    // Close and retire events
    input  sb_set_t close_i,
    input  logic    close_current_i,
    input  logic    close_valid_i,
    output logic    close_ready_o,

    // Failed program: retire its members and journal them
    input  alloc_bad_t                  bad_i,
    input  logic                        bad_valid_i,
    output logic                        bad_ready_o,
    output logic                        retire_valid_o,
    output logic       [BlockWidth-1:0] retire_block_o,
    output logic       [MaxMembers-1:0] retire_members_o,
    input  logic                        retire_ready_i,

    // Updates of the superblock at the head of the close queue
    output logic [   BlockWidth-1:0] close_sb_o,
    input  logic                     close_slot_busy_i,
    input  logic [UpdCountWidth-1:0] upd_owed_i,
    input  logic                     upd_ack_i,

    // Free lists
    output logic                          free_req_valid_o,
    output logic                          free_req_part_o,
    input  logic                          free_req_ready_i,
    input  logic                          free_rsp_valid_i,
    input  logic [SbWidth-1:0]            free_rsp_sb_i,
    input  logic                          free_rsp_empty_i,
    input  logic [        1:0][SbWidth:0] free_count_i,

    // Member masks
    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    // Superblock table and journal
    output sb_set_t                    set_o,
    output logic                       set_valid_o,
    input  logic                       set_ready_i,
    output jrec_t                      jrec_o,
    output logic                       jrec_valid_o,
    input  logic                       jrec_ready_i,
    input  logic    [JrnlSeqWidth-1:0] jrnl_head_i,
    output logic                       event_owed_o,

    // Oldest metadata superblock the log has not reclaimed
    input logic               meta_block_valid_i,
    input logic [SbWidth-1:0] meta_block_i,

    // Next metadata superblock after a mount
    input logic               meta_restart_valid_i,
    input logic [SbWidth-1:0] meta_restart_sb_i
);

  `include "mw_assert.svh"

  localparam int unsigned CloseDepth = 8;
  localparam int unsigned ClosePtrWidth = $clog2(CloseDepth);
  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);
  localparam int unsigned CountWidth = MemberWidth + 1;
  localparam logic [ClosePtrWidth+3:0] PartOpenLimit = 4;

  typedef enum logic [3:0] {
    OpenIdle,
    OpenPopReq,
    OpenPopRsp,
    OpenMaskReq,
    OpenMaskRsp,
    OpenCapacity,
    OpenJrec,
    OpenSet,
    OpenDone,
    CloseJrec,
    CloseSet,
    BadRetire,
    BadJrec
  } open_state_e;

  open_state_e                       state_q;
  logic        [    StreamWidth-1:0] stream_q;
  logic                              part_q;
  logic        [        SbWidth-1:0] sb_q;
  logic        [     MaxMembers-1:0] mask_q;
  logic        [     CountWidth-1:0] members_q;
  logic        [ValidCountWidth-1:0] capacity;
  logic        [ValidCountWidth-1:0] member_units_q;
  logic        [   JrnlSeqWidth-1:0] seq_q;
  logic        [        SbWidth-1:0] meta_next_q;
  logic                              meta_started_q;

  // ---------------------------------------------------------------------------
  // Close event queue
  // ---------------------------------------------------------------------------

  sb_set_t     [     CloseDepth-1:0] close_mem_q;
  logic        [  ClosePtrWidth-1:0] close_wr_q;
  logic        [  ClosePtrWidth-1:0] close_rd_q;
  logic        [    ClosePtrWidth:0] close_count_q;
  logic                              close_take;
  logic                              close_push;
  logic                              close_pop;
  sb_set_t                           close_head;
  sb_set_t                           close_entry;

  assign close_ready_o = (close_count_q != (ClosePtrWidth + 1)'(CloseDepth));
  assign close_take = close_valid_i && close_ready_o;
  assign close_head = close_mem_q[close_rd_q];

  // Last close of each data stream that has left the queue
  typedef struct packed {
    logic                       valid;
    logic [SbWidth-1:0]         sb;
    logic                       retiring;
    logic                       part;
    logic [ValidCountWidth-1:0] capacity;
    logic [WriteSeqWidth-1:0]   close_seq;
  } left_close_t;

  left_close_t [NumStreams-2:0] left_q;
  left_close_t                  left_hit;
  logic                         left_found;

  // A program can fail after its superblock has entered the queue as CLOSED. The
  // RETIRING close of that superblock needs an SB_CLOSE record of its own, or a table
  // copy could show RETIRING where a mount gives CLOSED. It turns a waiting CLOSED
  // entry, or else goes in as a RETIRING copy of the head or of the stream's last
  // close, and is dropped where that copy would change nothing.
  logic        [CloseDepth-1:0] close_waiting;
  logic        [CloseDepth-1:0] close_turn;
  logic                         head_hit;
  logic                         close_left;
  logic                         close_drop;

  always_comb begin
    for (int e = 0; e < CloseDepth; e++) begin
      logic [ClosePtrWidth-1:0] offset;
      offset = ClosePtrWidth'(e) - close_rd_q;
      close_waiting[e] = ((ClosePtrWidth + 1)'(offset) < close_count_q) &&
                         (close_mem_q[e].sb == close_i.sb) &&
                         !((offset == '0) && ((state_q == CloseSet) || (state_q == CloseJrec)));
      close_turn[e] = close_take && close_left && close_waiting[e] &&
                      (close_mem_q[e].state == SbClosed);
    end
  end

  assign close_left = !close_current_i;
  assign head_hit = ((state_q == CloseSet) || (state_q == CloseJrec)) &&
                    (close_head.sb == close_i.sb);

  // Find the stream's last close
  always_comb begin
    left_hit = left_q[0];
    for (int s = 0; s < NumStreams - 1; s++) begin
      if (close_i.owner == StreamWidth'(s)) begin
        left_hit = left_q[s];
      end
    end
    left_found = left_hit.valid && (left_hit.sb == close_i.sb);
  end

  // Choose the entry to push
  always_comb begin
    close_drop  = 1'b0;
    close_entry = close_i;
    if (close_left) begin
      if (close_waiting != '0) begin
        close_drop = 1'b1;
      end else if (head_hit) begin
        close_drop        = (close_head.state == SbRetiring);
        close_entry       = close_head;
        close_entry.state = SbRetiring;
      end else if (left_found) begin
        close_drop            = left_hit.retiring;
        close_entry.part      = left_hit.part;
        close_entry.capacity  = left_hit.capacity;
        close_entry.close_seq = left_hit.close_seq;
      end
    end
  end

  assign close_push = close_take && !close_drop;

  // Count the full superblocks of each stream that wait in the queue. They stay
  // OPEN until they leave it, so they count against the stream's open limit.
  // A turned close no longer counts, because the limit leaves out superblocks of
  // failed programs.
  logic [NumStreams-1:0][ClosePtrWidth:0] closing_q;
  logic [NumStreams-1:0]                  turned;

  always_comb begin
    turned = '0;
    for (int e = 0; e < CloseDepth; e++) begin
      if (close_turn[e]) begin
        turned[close_mem_q[e].owner] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        closing_q[s] <= closing_q[s]
            + (ClosePtrWidth + 1)'(close_push && (close_entry.state == SbClosed) &&
                                  (close_entry.owner == StreamWidth'(s)))
            - (ClosePtrWidth + 1)'(close_pop && (close_head.state == SbClosed) &&
                                  (close_head.owner == StreamWidth'(s)))
            - (ClosePtrWidth + 1)'(turned[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < CloseDepth; e++) begin
      if (close_turn[e]) begin
        close_mem_q[e].state <= SbRetiring;
      end
    end
    if (close_push) begin
      close_mem_q[close_wr_q] <= close_entry;
    end
  end

  // Keep each stream's last close, and forget it once the superblock opens again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams - 1; s++) begin
        if ((state_q == OpenSet) && set_ready_i && (left_q[s].sb == sb_q)) begin
          left_q[s].valid <= 1'b0;
        end
        if (close_pop && (close_head.owner == StreamWidth'(s))) begin
          left_q[s] <= '{
              valid: 1'b1,
              sb: close_head.sb,
              retiring: (close_head.state == SbRetiring),
              part: close_head.part,
              capacity: close_head.capacity,
              close_seq: close_head.close_seq
          };
        end
      end
    end
  end

  // Hold the head until every unit programmed into its superblock has had its
  // update appended. Once no slot holds a program of it, its updates are among
  // those owed at that moment, and mw_upd answers each source in order, so the
  // head waits for exactly that many answers. A count, not a sequence compare,
  // because the sequencer can stay busy for any number of later updates.
  logic                     close_armed_q;
  logic [UpdCountWidth-1:0] close_wait_q;
  logic                     close_arm;
  logic                     close_go;

  assign close_sb_o = close_head.sb;
  assign close_arm  = (close_count_q != '0) && !close_armed_q && !close_slot_busy_i;
  assign close_go   = close_armed_q && (close_wait_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_armed_q <= 1'b0;
      close_wait_q  <= '0;
    end else if (close_pop) begin
      close_armed_q <= 1'b0;
    end else if (close_arm) begin
      close_armed_q <= 1'b1;
      close_wait_q  <= upd_owed_i - UpdCountWidth'(upd_ack_i);
    end else if (upd_ack_i && (close_wait_q != '0)) begin
      close_wait_q <= close_wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Failed program held for its retire write and records
  // ---------------------------------------------------------------------------

  alloc_bad_t                  bad_q;
  logic                        bad_pend_q;
  logic       [ MaxPlanes-1:0] bad_left_q;
  logic                        bad_plane;
  logic                        bad_part;
  ppa_t                        bad_ppa;
  logic       [MaxMembers-1:0] bad_members;

  assign bad_ready_o = !bad_pend_q;

  // Member index = {ch, die, plane}, die program k = {die, ch}
  always_comb begin
    bad_members = '0;
    for (int p = 0; p < MaxPlanes; p++) begin
      bad_members[{bad_q.k[ChWidth-1:0], bad_q.k[KWidth-1:ChWidth], 1'(p)}] = bad_q.planes[p];
    end
  end

  // Journal the lower plane first
  assign bad_plane = !bad_left_q[0];
  assign bad_part  = (bad_q.stream >= StreamWidth'(3)) && (bad_q.stream != MetaStream);

  always_comb begin
    bad_ppa       = '0;
    bad_ppa.block = bad_q.block;
    bad_ppa.page  = bad_q.page;
    bad_ppa.ch    = bad_q.k[ChWidth-1:0];
    bad_ppa.die   = bad_q.k[KWidth-1:ChWidth];
    bad_ppa.plane = bad_plane;
  end

  assign retire_valid_o   = (state_q == BadRetire);
  assign retire_block_o   = bad_q.block;
  assign retire_members_o = bad_members;

  // ---------------------------------------------------------------------------
  // Stream selection
  // ---------------------------------------------------------------------------

  // The metadata range is a circular log, and the stream waits while its next
  // superblock has not been reclaimed
  logic [SbWidth-1:0] meta_sb;
  logic [SbWidth-1:0] meta_after;

  assign meta_sb = meta_started_q ? meta_next_q : cfg_i.meta_sb_first;
  assign meta_after = (sb_q == cfg_i.meta_sb_last) ? cfg_i.meta_sb_first : sb_q + 1'b1;

  logic [ NumStreams-1:0]                    eligible;
  logic                                      pick_valid;
  logic [StreamWidth-1:0]                    pick;

  // Superblocks held OPEN by each data stream, and partitions where one stream
  // already holds two
  logic [ NumStreams-2:0][ClosePtrWidth+1:0] held;
  logic [            1:0]                    second_taken;
  logic [            1:0][ClosePtrWidth+3:0] part_held;
  logic [ NumStreams-2:0]                    open_limited;

  always_comb begin
    second_taken = '0;
    part_held = '0;
    for (int s = 0; s < NumStreams - 1; s++) begin
      held[s] = {1'b0, closing_q[s]} + (ClosePtrWidth + 2)'(cur_valid_i[s]) +
                (ClosePtrWidth + 2)'(next_valid_i[s]);
      part_held[s/3] = part_held[s/3] + (ClosePtrWidth + 4)'(held[s]);
      if (held[s] >= (ClosePtrWidth + 2)'(2)) begin
        second_taken[s/3] = 1'b1;
      end
    end
  end

  // Host streams pop only above the GC reserve. GC streams leave the last free
  // superblock to the claims of last_free_i.
  // A data stream opens a second superblock only while no other stream of its
  // partition holds two, which keeps a partition at four OPEN superblocks.
  always_comb begin
    eligible[MetaStream] = want_i[MetaStream] && !(meta_block_valid_i && (meta_sb == meta_block_i));
    for (int s = 0; s < NumStreams - 1; s++) begin
      logic room;
      room = (held[s] == '0) || ((held[s] == (ClosePtrWidth + 2)'(1)) && !second_taken[s/3]);
      open_limited[s] = want_i[s] && !room;
      if (s % 3 == 2) begin
        eligible[s] = want_i[s] && room &&
                      (last_free_i[s] ? (free_count_i[s/3] != '0) :
                                        (free_count_i[s/3] > (SbWidth + 1)'(1)));
      end else begin
        eligible[s] = want_i[s] && room && (free_count_i[s/3] > host_open_floor(cfg_i));
      end
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (eligible[s]) begin
        pick_valid = 1'b1;
        pick = StreamWidth'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stripe extent of the mask
  // ---------------------------------------------------------------------------

  logic [KWidth-1:0] first_k;
  logic [KWidth-1:0] last_k;
  logic [CountWidth-1:0] members;

  always_comb begin
    members = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      members = members + CountWidth'(mask_q[m]);
    end
  end

  mw_alloc_extent u_extent (
      .mask_i (mask_q),
      .first_o(first_k),
      .last_o (last_k)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic [CountWidth-1:0] meta_min;
  logic                  meta_skip;
  logic                  meta_offer_q;

  // A metadata superblock needs a parity member and at least one data member
  assign meta_min  = (cfg_i.min_members > CountWidth'(2)) ? cfg_i.min_members : CountWidth'(2);
  assign meta_skip = (members < meta_min);

  // Leave the close queue once the table is written
  logic closing;
  logic close_clear;

  assign closing     = (state_q == CloseJrec) || (state_q == CloseSet);
  assign close_clear = close_armed_q && !close_slot_busy_i;
  assign close_pop   = (state_q == CloseSet) && set_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= OpenIdle;
      stream_q       <= '0;
      part_q         <= 1'b0;
      sb_q           <= '0;
      mask_q         <= '0;
      members_q      <= '0;
      seq_q          <= '0;
      meta_next_q    <= '0;
      meta_started_q <= 1'b0;
      close_wr_q     <= '0;
      close_rd_q     <= '0;
      close_count_q  <= '0;
      bad_q          <= '0;
      bad_pend_q     <= 1'b0;
      bad_left_q     <= '0;
      meta_offer_q   <= 1'b0;
    end else begin
      if (bad_valid_i && bad_ready_o) begin
        bad_q      <= bad_i;
        bad_pend_q <= 1'b1;
        bad_left_q <= bad_i.planes;
      end
      if (close_push) begin
        close_wr_q <= close_wr_q + 1'b1;
      end
      if (close_pop) begin
        close_rd_q <= close_rd_q + 1'b1;
      end
      close_count_q <= close_count_q + (ClosePtrWidth + 1)'(close_push) -
                       (ClosePtrWidth + 1)'(close_pop);

      unique case (state_q)
        OpenIdle: begin
          // The metadata stream goes first: it needs no table update and no record
          if (eligible[MetaStream] && cfg_i.enable) begin
            stream_q <= MetaStream;
            part_q   <= 1'b0;
            sb_q     <= meta_sb;
            state_q  <= OpenMaskReq;
          end else if (meta_offer_q) begin
            // Only metadata opens go ahead of a metadata block's record
          end else if (bad_pend_q && (bad_q.stream == MetaStream)) begin
            meta_offer_q <= 1'b1;
          end else if (bad_pend_q) begin
            // Mark the failed block before its superblock can turn RETIRING
            state_q <= BadRetire;
          end else if (close_go) begin
            state_q <= CloseJrec;
          end else if (pick_valid && cfg_i.enable) begin
            stream_q <= pick;
            part_q   <= (pick >= StreamWidth'(3));
            state_q  <= OpenPopReq;
          end
        end
        OpenPopReq: begin
          if (free_req_ready_i) begin
            state_q <= OpenPopRsp;
          end
        end
        OpenPopRsp: begin
          if (free_rsp_valid_i) begin
            sb_q    <= free_rsp_sb_i;
            state_q <= free_rsp_empty_i ? OpenIdle : OpenMaskReq;
          end
        end
        OpenMaskReq: begin
          if (mask_req_ready_i) begin
            state_q <= OpenMaskRsp;
          end
        end
        OpenMaskRsp: begin
          if (mask_rsp_valid_i) begin
            mask_q  <= mask_rsp_i;
            state_q <= OpenCapacity;
          end
        end
        OpenCapacity: begin
          members_q <= members;
          state_q   <= OpenJrec;
          // Go back through the idle state after a skipped superblock so the
          // next one is checked against the log again
          if (stream_q == MetaStream) begin
            meta_started_q <= 1'b1;
            meta_next_q    <= meta_after;
            if (meta_skip) begin
              state_q <= OpenIdle;
            end
          end
        end
        // Journal every superblock event before its table write. A table
        // segment's checkpoint waits for the writes of records already taken,
        // so the copy and its label agree. After a power fail the journal takes
        // no record, so a pending event record is dropped.
        OpenJrec: begin
          // The metadata range stays out of the table and the journal
          if (stream_q == MetaStream) begin
            state_q <= OpenDone;
          end else if (jrec_ready_i || pwr_fail_i) begin
            seq_q   <= jrnl_head_i;
            state_q <= OpenSet;
          end
        end
        OpenSet: begin
          if (set_ready_i) begin
            state_q <= OpenDone;
          end
        end
        OpenDone: begin
          state_q <= OpenIdle;
        end
        CloseJrec: begin
          if (jrec_ready_i || pwr_fail_i) begin
            state_q <= CloseSet;
          end
        end
        CloseSet: begin
          if (set_ready_i) begin
            state_q <= OpenIdle;
          end
        end
        BadRetire: begin
          if (retire_ready_i) begin
            state_q <= BadJrec;
          end
        end
        BadJrec: begin
          if (jrec_ready_i || pwr_fail_i) begin
            bad_left_q[bad_plane] <= 1'b0;
            if (bad_left_q == (MaxPlanes'(1) << bad_plane)) begin
              bad_pend_q <= 1'b0;
              state_q    <= OpenIdle;
            end
          end
        end
        default: state_q <= OpenIdle;
      endcase

      // Offer a metadata block's record while the sequencer goes on opening
      // metadata superblocks. The journal takes it only once metadata programs
      // have freed space, and those may need the next metadata superblock.
      if (meta_offer_q && (jrec_ready_i || pwr_fail_i)) begin
        bad_left_q[bad_plane] <= 1'b0;
        if (bad_left_q == (MaxPlanes'(1) << bad_plane)) begin
          bad_pend_q   <= 1'b0;
          meta_offer_q <= 1'b0;
        end
      end

      if (meta_restart_valid_i) begin
        meta_started_q <= 1'b1;
        meta_next_q    <= meta_restart_sb_i;
      end
    end
  end

  // Keep the units per member in a register, so the page count from cfg_i does not
  // reach set_o in the same cycle. PAGES changes only while the block is disabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_units_q <= '0;
    end else begin
      member_units_q <= ValidCountWidth'(cfg_i.pages) * ValidCountWidth'(UnitsPerPlanePage);
    end
  end

  // Capacity in data units: one member of every row carries parity
  always_comb begin
    capacity = ValidCountWidth'(members_q - 1'b1) * member_units_q;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign busy_o = (state_q != OpenIdle) && (state_q != CloseSet) && (state_q != CloseJrec) &&
                  (state_q != BadRetire) && (state_q != BadJrec);
  assign busy_stream_o = stream_q;

  assign free_req_valid_o = (state_q == OpenPopReq);
  assign free_req_part_o = part_q;
  assign mask_req_valid_o = (state_q == OpenMaskReq);
  assign mask_req_sb_o = sb_q;

  always_comb begin
    set_o = '0;
    jrec_o = '0;
    set_valid_o = 1'b0;
    jrec_valid_o = 1'b0;
    if (state_q == OpenSet && stream_q != MetaStream) begin
      set_valid_o    = 1'b1;
      set_o.sb       = sb_q;
      set_o.state    = SbOpen;
      set_o.part     = part_q;
      set_o.owner    = stream_q;
      set_o.capacity = capacity;
    end else if (state_q == CloseSet) begin
      set_valid_o = 1'b1;
      set_o       = close_head;
    end
    // Superblock events carry {part, stream, sb} in the low map index bits
    if ((state_q == OpenJrec) && (stream_q != MetaStream)) begin
      jrec_valid_o   = !pwr_fail_i;
      jrec_o.typ     = JrSbOpen;
      jrec_o.map_idx = MapIdxWidth'({part_q, stream_q, sb_q});
    end else if (state_q == CloseJrec) begin
      jrec_valid_o = !pwr_fail_i;
      jrec_o.typ = JrSbClose;
      jrec_o.map_idx = MapIdxWidth'({
        (close_head.state == SbRetiring), close_head.part, close_head.owner, close_head.sb
      });
      {jrec_o.old_loc.ppa, jrec_o.new_loc.ppa} = (2 * PpaWidth)'(close_head.close_seq);
    end else if ((state_q == BadJrec) || meta_offer_q) begin
      // Bit 15 tells a program failure from an erase failure
      jrec_valid_o         = !pwr_fail_i;
      jrec_o.typ           = JrSbBad;
      jrec_o.map_idx       = MapIdxWidth'({1'b1, bad_part, bad_q.stream, bad_q.block});
      jrec_o.new_loc.valid = 1'b1;
      jrec_o.new_loc.ppa   = bad_ppa;
    end
  end

  // Journaled table writes still to land
  assign event_owed_o = (state_q == OpenSet) || (state_q == CloseSet);

  assign done_o = (state_q == OpenDone);
  assign done_stream_o = stream_q;
  assign done_sb_o = sb_q;
  assign done_mask_o = mask_q;
  assign done_seq_o = seq_q;
  assign done_capacity_o = capacity;
  assign done_first_o = first_k;
  assign done_last_o = last_k;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_free_req_hs, free_req_valid_o, free_req_ready_i, free_req_part_o)
  `MW_ASSERT_HANDSHAKE(a_mask_req_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_PAST(a_jrec_hs, $past(jrec_valid_o && !jrec_ready_i && !pwr_fail_i)
                             |-> (jrec_valid_o || pwr_fail_i))
  `MW_ASSERT_PAST(a_close_after_updates, $rose(closing) |-> $past(close_clear))
  `MW_ASSERT_PAST(a_set_after_record, $rose(event_owed_o) |-> $past(jrec_ready_i || pwr_fail_i))
  `MW_ASSERT(a_part_open_limit, (part_held[0] <= PartOpenLimit) && (part_held[1] <= PartOpenLimit))
  `MW_COVER(c_open_limited, |open_limited)
  `MW_ASSERT(a_free_rsp_expected, free_rsp_valid_i |-> (state_q == OpenPopRsp))
  `MW_ASSERT(a_mask_rsp_expected, mask_rsp_valid_i |-> (state_q == OpenMaskRsp))
  `MW_ASSERT_HANDSHAKE(a_retire_hs, retire_valid_o, retire_ready_i, {retire_block_o,
                                                                     retire_members_o})
  `MW_ASSERT(a_bad_planes_left, (state_q == BadJrec) |-> (bad_left_q != '0))
  `MW_COVER(c_close_turned, |close_turn)
  `MW_ASSERT(a_left_close_retiring, (close_valid_i && close_left) |-> (close_i.state == SbRetiring))
  `MW_COVER(c_close_after_head, close_push && close_left && head_hit)
  `MW_COVER(c_close_after_left, close_push && close_left && !head_hit && left_found)
  `MW_COVER(c_close_unknown,
            close_push && close_left && (close_waiting == '0) && !head_hit && !left_found)
  `MW_COVER(c_close_dropped, close_take && close_drop)
  `MW_ASSERT(a_meta_bad_marked, (state_q == BadRetire) |-> (bad_q.stream != MetaStream))
  `MW_ASSERT(a_meta_offer_left, meta_offer_q |-> (bad_pend_q && (bad_left_q != '0)))
  `MW_ASSERT(a_meta_offer_alone,
             meta_offer_q |-> ((state_q == OpenIdle) || (stream_q == MetaStream)))
  `MW_ASSERT(a_bad_in_geometry, bad_pend_q |-> (bad_q.planes != '0))
  `MW_ASSERT(a_two_members, (state_q == OpenSet) |-> (members_q >= CountWidth'(2)))
  `MW_ASSERT(
      a_meta_in_range,
      ((state_q == OpenMaskReq) && (stream_q == MetaStream)) |-> ((sb_q >= cfg_i.meta_sb_first) && (sb_q <= cfg_i.meta_sb_last)))

endmodule
