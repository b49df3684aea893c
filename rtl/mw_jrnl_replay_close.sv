// Open superblock close of a mount

module mw_jrnl_replay_close
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the geometry and the metadata range are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Replay buffer in DRAM, registered by the replay
    input logic [AddrWidth-1:0] buffer_base_i,

    // Replay
    input  logic                     start_i,
    output logic                     scanned_o,
    output logic [WriteSeqWidth-1:0] write_seq_o,
    input  logic                     go_i,
    input  logic [WriteSeqWidth-1:0] close_seq_i,
    output logic                     done_o,

    // Superblock table scan
    output logic                   scan_req_valid_o,
    output logic     [SbWidth-1:0] scan_req_start_o,
    input  logic                   scan_req_ready_i,
    input  sb_scan_t               scan_i,
    input  logic                   scan_valid_i,

    // Member masks
    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    // OOB reads, completions already filtered to this unit. Only the PPA, error and OOB
    // kind and sequence of a completion are read.
    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_done_t rd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     rd_done_valid_i,

    // Close
    output sb_set_t set_o,
    output logic    set_valid_o,
    input  logic    set_ready_i,
    output jrec_t   jrec_o,
    output logic    jrec_valid_o,
    input  logic    jrec_ready_i,
    output logic    event_owed_o,

    // Relocation of unfinished rows through GC
    output logic [        1:0] collect_o,
    input  logic               zero_valid_i,
    input  logic [SbWidth-1:0] zero_sb_i
);

  `include "mw_assert.svh"

  // At most 16 OPEN superblocks, and RETIRING ones with valid units in the slots left
  localparam int unsigned ListMax = 32;
  localparam int unsigned ListWidth = $clog2(ListMax);
  localparam int unsigned ListCountWidth = $clog2(ListMax + 1);
  localparam int unsigned PendingWidth = MemberWidth + UnitWidth + 1;

  typedef struct packed {
    logic [SbWidth-1:0]         sb;
    logic                       part;
    logic [StreamWidth-1:0]     owner;
    logic [ValidCountWidth-1:0] capacity;
    logic                       unfinished;  // a row without its parity page
    logic                       live;        // holds valid units
    logic                       closed;      // RETIRING before the mount
  } open_sb_t;

  typedef enum logic [3:0] {
    CIdle,
    CScanReq,
    CScan,
    CNext,
    CMaskReq,
    CMaskWait,
    CPageIssue,
    CPageWait,
    CScanned,
    CWaitGo,
    CClose,
    CJrec,
    CSet,
    CCollect
  } state_e;

  state_e                        state_q;
  open_sb_t [       ListMax-1:0] list_q;
  logic     [ListCountWidth-1:0] count_q;
  logic     [ListCountWidth-1:0] index_q;
  logic                          overflow_q;
  logic                          retiring_pass_q;
  logic     [    MaxMembers-1:0] exist_mask;
  logic     [    MaxMembers-1:0] good_q;
  logic     [    MaxMembers-1:0] left_q;
  logic     [   MemberWidth-1:0] parity_member_q;
  logic     [     PageWidth-1:0] page_q;
  logic     [     UnitWidth-1:0] unit_q;
  logic     [  PendingWidth-1:0] pending_q;
  logic                          programmed_q;
  logic     [       UnitWidth:0] parity_units_q;
  logic     [ WriteSeqWidth-1:0] max_seq_q;
  logic                          seq_seen_q;
  logic     [         SbWidth:0] scan_end;
  // The live bit is read from the list itself while GC collects
  /* verilator lint_off UNUSEDSIGNAL */
  open_sb_t                      current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [               1:0] collecting;
  logic     [   MemberWidth-1:0] member;
  logic                          rd_fire;

  assign current = list_q[index_q[ListWidth-1:0]];
  assign scan_end = (cfg_i.blocks == '0) ? (SbWidth + 1)'(MaxSuperblocks) : cfg_i.blocks;
  assign rd_fire = rd_req_valid_o && rd_req_ready_i;

  // Members of the geometry
  assign exist_mask = geometry_members(cfg_i);

  // Next member to read, the lowest one left
  always_comb begin
    member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (left_q[m]) begin
        member = MemberWidth'(m);
      end
    end
  end

  // Parity member: the last good member in stripe order {die, ch, plane}
  function automatic logic [MemberWidth-1:0] parity_of(input logic [MaxMembers-1:0] good);
    logic [MemberWidth-1:0] found;
    found = '0;
    for (int k = 0; k < MaxMembers; k++) begin
      logic [MemberWidth-1:0] stripe;
      logic [MemberWidth-1:0] index;
      stripe = MemberWidth'(k);
      index  = {stripe[3:1], stripe[5:4], stripe[0]};
      if (good[index]) begin
        found = index;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Collect the OPEN data superblocks from the table scan
  // ---------------------------------------------------------------------------

  // A second scan lists the RETIRING superblocks that still hold valid units.
  // An earlier mount that was cut before its collection ended leaves them, and
  // their unfinished rows must be relocated before READY as well.

  logic [   ScanWidth-1:0] scan_open;
  logic [ListCountWidth:0] scan_slot [ScanWidth];
  logic                    scan_last;

  always_comb begin
    logic [ListCountWidth:0] slot;
    slot = {1'b0, count_q};
    for (int j = 0; j < ScanWidth; j++) begin
      logic [SbWidth:0] index;
      logic             wanted;
      index = {1'b0, scan_i.base} + (SbWidth + 1)'(j);
      wanted = retiring_pass_q ?
               ((scan_i.entry[j].state == SbRetiring) && (scan_i.entry[j].count != '0)) :
               (scan_i.entry[j].state == SbOpen);
      scan_open[j] = (index < scan_end) && wanted &&
                     !((index[SbWidth-1:0] >= cfg_i.meta_sb_first) &&
                       (index[SbWidth-1:0] <= cfg_i.meta_sb_last));
      scan_slot[j] = slot;
      slot = slot + (ListCountWidth + 1)'(scan_open[j]);
    end
  end

  assign scan_last = ({1'b0, scan_i.base} + (SbWidth + 1)'(ScanWidth)) >= scan_end;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CIdle;
      list_q          <= '0;
      count_q         <= '0;
      index_q         <= '0;
      overflow_q      <= 1'b0;
      retiring_pass_q <= 1'b0;
      good_q          <= '0;
      left_q          <= '0;
      parity_member_q <= '0;
      page_q          <= '0;
      unit_q          <= '0;
      pending_q       <= '0;
      programmed_q    <= 1'b0;
      parity_units_q  <= '0;
      max_seq_q       <= '0;
      seq_seen_q      <= 1'b0;
    end else begin
      pending_q <= pending_q + PendingWidth'(rd_fire) - PendingWidth'(rd_done_valid_i);

      // Take what each OOB shows about its row
      if (rd_done_valid_i) begin
        if (rd_done_i.err || (rd_done_i.oob.kind != OobBlank)) begin
          programmed_q <= 1'b1;
        end
        if (!rd_done_i.err && (rd_done_i.oob.kind == OobParity) && (member_of(
                rd_done_i.ppa
            ) == parity_member_q)) begin
          parity_units_q <= parity_units_q + 1'b1;
        end
        if (!rd_done_i.err && ((rd_done_i.oob.kind == OobHost) || (rd_done_i.oob.kind == OobGc) ||
                               (rd_done_i.oob.kind == OobPad)) &&
            (!seq_seen_q || (rd_done_i.oob.seq > max_seq_q))) begin
          max_seq_q  <= rd_done_i.oob.seq;
          seq_seen_q <= 1'b1;
        end
      end

      unique case (state_q)
        CIdle: begin
          if (start_i) begin
            count_q         <= '0;
            overflow_q      <= 1'b0;
            retiring_pass_q <= 1'b0;
            max_seq_q       <= '0;
            seq_seen_q      <= 1'b0;
            state_q         <= CScanReq;
          end
        end

        CScanReq: begin
          if (scan_req_ready_i) begin
            state_q <= CScan;
          end
        end

        CScan: begin
          if (scan_valid_i) begin
            for (int j = 0; j < ScanWidth; j++) begin
              if (scan_open[j]) begin
                if (scan_slot[j] < (ListCountWidth + 1)'(ListMax)) begin
                  list_q[scan_slot[j][ListWidth-1:0]] <= '{
                      sb: scan_i.base + SbWidth'(j),
                      part: scan_i.entry[j].part,
                      owner: scan_i.entry[j].owner,
                      capacity: scan_i.entry[j].capacity,
                      unfinished: retiring_pass_q,
                      live: (scan_i.entry[j].count != '0),
                      closed: retiring_pass_q
                  };
                end else if (!retiring_pass_q) begin
                  overflow_q <= 1'b1;
                end
              end
            end
            count_q <= (scan_slot[ScanWidth-1] + (ListCountWidth + 1)'(scan_open[ScanWidth-1]) >
                        (ListCountWidth + 1)'(ListMax)) ? ListCountWidth'(ListMax) :
                       ListCountWidth'(scan_slot[ScanWidth-1] + (ListCountWidth + 1)'(scan_open[ScanWidth-1]));
            if (scan_last && !retiring_pass_q) begin
              retiring_pass_q <= 1'b1;
              state_q         <= CScanReq;
            end else if (scan_last) begin
              index_q <= '0;
              state_q <= CNext;
            end
          end
        end

        CNext: begin
          if (index_q == count_q) begin
            state_q <= CScanned;
          end else if (current.closed) begin
            index_q <= index_q + 1'b1;
          end else begin
            state_q <= CMaskReq;
          end
        end

        CMaskReq: begin
          if (mask_req_ready_i) begin
            state_q <= CMaskWait;
          end
        end

        CMaskWait: begin
          if (mask_rsp_valid_i) begin
            good_q          <= mask_rsp_i & exist_mask;
            left_q          <= mask_rsp_i & exist_mask;
            parity_member_q <= parity_of(mask_rsp_i & exist_mask);
            page_q          <= '0;
            unit_q          <= '0;
            programmed_q    <= 1'b0;
            parity_units_q  <= '0;
            state_q         <= ((mask_rsp_i & exist_mask) == '0) ? CNext : CPageIssue;
            if ((mask_rsp_i & exist_mask) == '0) begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        // Read the OOB of every unit of the page on every good member
        CPageIssue: begin
          if (rd_fire) begin
            unit_q <= unit_q + 1'b1;
            if (unit_q == '1) begin
              left_q[member] <= 1'b0;
              if ((left_q & ~(MaxMembers'(1) << member)) == '0) begin
                state_q <= CPageWait;
              end
            end
          end
        end

        // A blank page ends the superblock, because every die programs its pages in order
        CPageWait: begin
          if ((pending_q == '0) && !rd_done_valid_i) begin
            programmed_q   <= 1'b0;
            parity_units_q <= '0;
            left_q         <= good_q;
            page_q         <= page_q + 1'b1;
            if (programmed_q && (parity_units_q != (UnitWidth + 1)'(UnitsPerPlanePage))) begin
              list_q[index_q[ListWidth-1:0]].unfinished <= 1'b1;
            end
            if (!programmed_q || ({1'b0, page_q} == cfg_i.pages - 1'b1)) begin
              index_q <= index_q + 1'b1;
              state_q <= CNext;
            end else begin
              state_q <= CPageIssue;
            end
          end
        end

        CScanned: begin
          state_q <= CWaitGo;
        end

        CWaitGo: begin
          if (go_i) begin
            index_q <= '0;
            state_q <= CClose;
          end
        end

        // Journal each close before its table write, as every superblock
        // event is, so that a table segment's checkpoint can wait for the write
        CClose: begin
          if (index_q == count_q) begin
            state_q <= CCollect;
          end else if (current.closed) begin
            index_q <= index_q + 1'b1;
          end else begin
            state_q <= CJrec;
          end
        end

        CJrec: begin
          if (jrec_ready_i) begin
            state_q <= CSet;
          end
        end

        CSet: begin
          if (set_ready_i) begin
            index_q <= index_q + 1'b1;
            state_q <= CClose;
          end
        end

        // Wait until GC has moved every valid unit out of the RETIRING superblocks
        default: begin
          if (collecting == '0) begin
            state_q <= CIdle;
          end
        end
      endcase

      // A count that reaches zero ends the relocation of that superblock
      if (zero_valid_i) begin
        for (int i = 0; i < ListMax; i++) begin
          if (list_q[i].sb == zero_sb_i) begin
            list_q[i].live <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign scan_req_valid_o = (state_q == CScanReq);
  assign scan_req_start_o = '0;
  assign mask_req_valid_o = (state_q == CMaskReq);
  assign mask_req_sb_o    = current.sb;

  always_comb begin
    rd_req_o = '0;
    rd_req_o.src = RdSrcMount;
    rd_req_o.tag = OpTagWidth'(1) << MountTagReplayBit;
    rd_req_o.ppa = '{
        block: current.sb,
        page: page_q,
        ch: member[5:3],
        die: member[2:1],
        plane: member[0],
        unit: unit_q
    };
    rd_req_o.addr = buffer_base_i;
    rd_req_o.oob_only = 1'b1;
  end

  assign rd_req_valid_o = (state_q == CPageIssue);

  // A superblock with an unfinished row is closed RETIRING, so GC takes it first
  always_comb begin
    set_o           = '0;
    set_o.sb        = current.sb;
    set_o.state     = current.unfinished ? SbRetiring : SbClosed;
    set_o.part      = current.part;
    set_o.owner     = current.owner;
    set_o.capacity  = current.capacity;
    set_o.close_seq = close_seq_i;
  end

  assign set_valid_o  = (state_q == CSet);
  assign event_owed_o = (state_q == CSet);

  always_comb begin
    jrec_o = '0;
    jrec_o.typ = JrSbClose;
    jrec_o.map_idx = MapIdxWidth'({current.unfinished, current.part, current.owner, current.sb});
    {jrec_o.old_loc.ppa, jrec_o.new_loc.ppa} = (2 * PpaWidth)'(close_seq_i);
  end

  assign jrec_valid_o = (state_q == CJrec);

  assign scanned_o    = (state_q == CScanned);
  assign write_seq_o  = seq_seen_q ? max_seq_q + 1'b1 : '0;
  assign done_o       = (state_q == CCollect) && (collecting == '0);

  // Partitions with a RETIRING superblock that still holds valid units
  always_comb begin
    collecting = '0;
    for (int i = 0; i < ListMax; i++) begin
      if ((ListCountWidth'(i) < count_q) && list_q[i].unfinished && list_q[i].live) begin
        collecting[list_q[i].part] = 1'b1;
      end
    end
  end

  assign collect_o = (state_q == CCollect) ? collecting : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_jrec_hs, jrec_valid_o, jrec_ready_i, jrec_o)
  `MW_ASSERT_HANDSHAKE(a_mask_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_done_expected, rd_done_valid_i |-> (pending_q != '0))
  `MW_ASSERT(a_issue_member, rd_req_valid_o |-> good_q[member] && left_q[member])
  `MW_ASSERT(a_list_fits, !overflow_q)
  `MW_ASSERT_KNOWN(a_scanned_known, scanned_o)
  `MW_COVER(
      c_unfinished_row,
      (state_q == CPageWait) && (pending_q == '0) && programmed_q && (parity_units_q != (UnitWidth + 1)'(UnitsPerPlanePage)))
  `MW_COVER(c_two_open, (state_q == CWaitGo) && (count_q > 1))
  `MW_COVER(c_retiring_listed,
            (state_q == CScan) && scan_valid_i && retiring_pass_q && (scan_open != '0))

endmodule
