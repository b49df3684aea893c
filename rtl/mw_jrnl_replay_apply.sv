// Record effects of the journal replay

module mw_jrnl_replay_apply
  import mw_pkg::*;
#(
    parameter  int unsigned RecDepth    = 16,
    localparam int unsigned SbtSegments = MaxSuperblocks / 256,
    localparam int unsigned CountWidth  = $clog2(RecDepth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Only the geometry, the metadata range and the partitions are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic idle_o,

    // Records of the walk
    input  logic                   rec_push_i,
    input  jrec_t                  rec_i,
    output logic  [CountWidth-1:0] rec_count_o,
    output logic                   rec_full_o,

    // Labels of the table segments and the partition state
    input logic [ SbtSegments-1:0]                   sbt_found_i,
    input logic [ SbtSegments-1:0][JrnlSeqWidth-1:0] sbt_label_i,
    input logic                                      part_found_i,
    input logic [JrnlSeqWidth-1:0]                   part_label_i,

    // Directory lookups and their answers in order
    output dir_req_t dir_req_o,
    output logic     dir_want_o,
    input  logic     dir_fire_i,
    // Only the found bit and the label of an answer are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dir_rsp_t answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     answer_valid_i,
    output logic     answer_pop_o,

    // Update pipeline
    output upd_req_t  upd_req_o,
    output logic      upd_valid_o,
    input  logic      upd_ready_i,
    // Only the source of a completion is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_done_t upd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      upd_done_valid_i,
    input  logic      upd_idle_i,

    // Superblock table, bad-block table and member masks
    output sb_set_t                  set_o,
    output logic                     set_valid_o,
    input  logic                     set_ready_i,
    output bbt_wr_t                  bbt_wr_o,
    output logic                     bbt_wr_valid_o,
    input  logic                     bbt_ready_i,
    output logic                     mask_req_valid_o,
    output logic    [   SbWidth-1:0] mask_req_sb_o,
    input  logic                     mask_req_ready_i,
    input  logic                     mask_rsp_valid_i,
    input  logic    [MaxMembers-1:0] mask_rsp_i,

    // Sequential-append write pointers
    output logic              wptr_valid_o,
    output logic              wptr_part_o,
    output logic [LbaWidth:0] wptr_o
);

  `include "mw_assert.svh"

  // Thirty-two records is the smallest depth at which the join queue leaves flops
  // for SRAM macros
  localparam int unsigned JoinDepth = 32;
  localparam int unsigned OutstandingWidth = 6;
  localparam int unsigned MaxOutstanding = 32;
  // Map index bit 15 sets RETIRING in an SB_CLOSE record and marks a program failure in
  // an SB_BAD record
  localparam int unsigned RetiringBit = 15;
  localparam int unsigned ProgFailBit = 15;

  // Lookups of one record: 0 map or bad-block item, 1 old bitmap, 2 new bitmap
  typedef struct packed {
    jrec_t      record;
    logic [2:0] need;
  } join_t;

  typedef struct packed {
    logic                    found;
    logic [JrnlSeqWidth-1:0] label;
  } item_j_t;

  // ---------------------------------------------------------------------------
  // Record lookups
  // ---------------------------------------------------------------------------

  jrec_t                           rec_head;
  logic  [$clog2(JoinDepth+1)-1:0] join_count;
  logic                            rec_empty;
  logic                            rec_pop;
  logic  [                    2:0] rec_need;
  logic  [                    2:0] rec_sent_q;
  logic  [                    2:0] rec_left;
  logic  [                    1:0] rec_slot;
  join_t                           join_head;
  logic                            join_empty;
  logic                            join_full;
  logic                            join_pop;
  logic                            is_data;

  mw_fifo_ram #(
      .T    (jrec_t),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_push_i),
      .data_i (rec_i),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .full_o (rec_full_o),
      .count_o(rec_count_o)
  );

  function automatic logic data_record(input jr_type_e typ);
    return (typ == JrHost) || (typ == JrReloc) || (typ == JrTrim) || (typ == JrLost);
  endfunction

  assign is_data = data_record(rec_head.typ);

  always_comb begin
    rec_need = '0;
    if (is_data) begin
      rec_need = {rec_head.new_loc.valid, rec_head.old_loc.valid, 1'b1};
    end else if (rec_head.typ == JrSbBad) begin
      rec_need = 3'b001;
    end
  end

  // Lowest lookup still to send
  assign rec_left = rec_need & ~rec_sent_q;
  assign rec_slot = rec_left[0] ? 2'd0 : rec_left[1] ? 2'd1 : 2'd2;

  always_comb begin
    dir_req_o = '0;
    unique case (rec_slot)
      2'd0: begin
        dir_req_o.kind = is_data ? OobCkptMap : OobCkptBbt;
        dir_req_o.key  = is_data ? JrnlSeqWidth'(rec_head.map_idx) :
                           JrnlSeqWidth'(rec_head.new_loc.ppa.block);
      end
      2'd1: begin
        dir_req_o.kind = OobCkptBitmap;
        dir_req_o.key  = JrnlSeqWidth'(rec_head.old_loc.ppa);
      end
      default: begin
        dir_req_o.kind = OobCkptBitmap;
        dir_req_o.key  = JrnlSeqWidth'(rec_head.new_loc.ppa);
      end
    endcase
  end

  assign dir_want_o = !rec_empty && (rec_left != '0);

  // The record joins its answers once every lookup has gone out
  assign rec_pop = !rec_empty && !join_full &&
                   ((rec_left == '0) ||
                    (dir_fire_i && ((rec_left & ~(3'b001 << rec_slot)) == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_sent_q <= '0;
    end else if (rec_pop) begin
      rec_sent_q <= '0;
    end else if (dir_fire_i) begin
      rec_sent_q <= rec_sent_q | (3'b001 << rec_slot);
    end
  end

  mw_fifo_ram #(
      .T    (join_t),
      .Depth(JoinDepth)
  ) u_join_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_pop),
      .data_i ('{record: rec_head, need: rec_need}),
      .pop_i  (join_pop),
      .data_o (join_head),
      .empty_o(join_empty),
      .full_o (join_full),
      .count_o(join_count)
  );

  // ---------------------------------------------------------------------------
  // Join answers and decide each effect
  // ---------------------------------------------------------------------------

  item_j_t [2:0] got_j_q;
  logic    [2:0] got_q;
  logic    [2:0] join_left;
  logic    [1:0] join_slot;
  logic          join_take;
  logic          join_ready;

  assign join_left = join_head.need & ~got_q;
  assign join_slot = join_left[0] ? 2'd0 : join_left[1] ? 2'd1 : 2'd2;
  assign join_take    = !join_empty && (join_left != '0) && answer_valid_i;
  assign answer_pop_o = join_take;

  assign join_ready = !join_empty && (join_left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q   <= '0;
      got_j_q <= '0;
    end else if (join_pop) begin
      got_q <= '0;
    end else if (join_take) begin
      got_q[join_slot]   <= 1'b1;
      got_j_q[join_slot] <= '{found: answer_i.found, label: answer_i.label};
    end
  end

  // A record applies to an item whose label it has reached
  function automatic logic passes(input item_j_t item, input logic [JrnlSeqWidth-1:0] seq);
    return item.found && seq_reached(seq, item.label);
  endfunction

  function automatic item_j_t sbt_item(input logic [SbWidth-9:0] segment);
    return '{found: sbt_found_i[segment], label: sbt_label_i[segment]};
  endfunction

  typedef enum logic [2:0] {
    DoNothing,
    DoUpdate,
    DoOpen,
    DoClose,
    DoErase,
    DoBad,
    DoBadCheck
  } action_e;

  typedef struct packed {
    action_e           action;
    logic              bad_check;
    jrec_t             record;
    replay_apply_t     apply;
    logic              wptr;
    logic              wptr_part;
    logic [LbaWidth:0] wptr_value;
  } dispatch_t;

  dispatch_t decided;
  logic      in_meta;

  assign in_meta = (join_head.record.map_idx[SbWidth-1:0] >= cfg_i.meta_sb_first) &&
                   (join_head.record.map_idx[SbWidth-1:0] <= cfg_i.meta_sb_last);

  always_comb begin
    jrec_t                   record;
    logic  [MapIdxWidth-1:0] offset;
    logic                    sb_passes;
    record = join_head.record;
    decided = '0;
    decided.record = record;
    sb_passes = passes(sbt_item(record.map_idx[SbWidth-1:8]), record.seq) && !in_meta;

    decided.apply.map = passes(got_j_q[0], record.seq);
    decided.apply.old_cnt = record.old_loc.valid &&
        passes(sbt_item(record.old_loc.ppa.block[SbWidth-1:8]), record.seq);
    decided.apply.new_cnt = record.new_loc.valid &&
        passes(sbt_item(record.new_loc.ppa.block[SbWidth-1:8]), record.seq);
    decided.apply.old_bit = record.old_loc.valid && passes(got_j_q[1], record.seq);
    decided.apply.new_bit = record.new_loc.valid && passes(got_j_q[2], record.seq);

    // Move a sequential-append pointer past the index of a host record
    decided.wptr_part = cfg_i.part[1].enable && (record.map_idx >= cfg_i.part[1].map_base);
    offset = record.map_idx - cfg_i.part[decided.wptr_part].map_base;
    decided.wptr_value = (LbaWidth + 1)'(offset) + 1'b1;
    decided.wptr = (record.typ == JrHost) && cfg_i.part[decided.wptr_part].enable &&
                   (cfg_i.part[decided.wptr_part].mode == ModeSeqAppend) &&
                   (record.map_idx >= cfg_i.part[decided.wptr_part].map_base) &&
                   ({1'b0, offset} < (MapIdxWidth + 1)'(cfg_i.part[decided.wptr_part].capacity)) &&
                   passes('{found: part_found_i, label: part_label_i}, record.seq);

    unique case (record.typ)
      JrHost, JrReloc, JrTrim, JrLost: begin
        decided.action = (decided.apply != '0) || decided.wptr ? DoUpdate : DoNothing;
      end
      JrSbOpen:  decided.action = sb_passes ? DoOpen : DoNothing;
      JrSbClose: decided.action = sb_passes ? DoClose : DoNothing;
      JrSbErase: decided.action = sb_passes ? DoErase : DoNothing;
      JrSbBad: begin
        decided.bad_check = sb_passes && !record.map_idx[ProgFailBit];
        decided.action = passes(got_j_q[0], record.seq) ? DoBad :
            decided.bad_check ? DoBadCheck : DoNothing;
      end
      default:   decided.action = DoNothing;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Dispatch, one record at a time in sequence order
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DsIdle,
    DsUpdate,
    DsQuiet,
    DsMaskReq,
    DsMaskWait,
    DsCapacity,
    DsSet,
    DsBad
  } dispatch_state_e;

  dispatch_state_e                        ds_q;
  dispatch_t                              disp_q;
  logic            [ ValidCountWidth-1:0] capacity_q;
  logic            [OutstandingWidth-1:0] outstanding_q;
  logic            [      MaxMembers-1:0] exist_q;
  logic            [       MemberWidth:0] good;
  logic            [       MemberWidth:0] good_q;
  logic            [ ValidCountWidth-1:0] member_units_q;
  logic                                   upd_fire;
  logic                                   upd_back;

  assign join_pop = join_ready && (ds_q == DsIdle);
  assign upd_fire = upd_valid_o && upd_ready_i;
  assign upd_back = upd_done_valid_i && (upd_done_i.src == UpdSrcWidth'(UpdSrcJrnl));

  // Register the members of the geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exist_q <= '0;
    end else begin
      exist_q <= geometry_members(cfg_i);
    end
  end

  always_comb begin
    good = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      good = good + (MemberWidth + 1)'(mask_rsp_i[m] && exist_q[m]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_q           <= DsIdle;
      disp_q         <= '0;
      capacity_q     <= '0;
      good_q         <= '0;
      outstanding_q  <= '0;
      member_units_q <= '0;
    end else begin
      member_units_q <= ValidCountWidth'(cfg_i.pages) * ValidCountWidth'(UnitsPerPlanePage);
      outstanding_q  <= outstanding_q + OutstandingWidth'(upd_fire) - OutstandingWidth'(upd_back);

      unique case (ds_q)
        DsIdle: begin
          if (join_pop) begin
            disp_q <= decided;
            unique case (decided.action)
              DoUpdate: ds_q <= DsUpdate;
              DoOpen, DoClose, DoErase, DoBadCheck: ds_q <= DsQuiet;
              DoBad: ds_q <= DsBad;
              default: ds_q <= DsIdle;
            endcase
          end
        end
        DsUpdate: begin
          if (upd_ready_i) begin
            ds_q <= DsIdle;
          end
        end
        DsQuiet: begin
          if ((outstanding_q == '0) && upd_idle_i) begin
            ds_q <= (disp_q.action == DoErase) ? DsSet : DsMaskReq;
          end
        end
        DsMaskReq: begin
          if (mask_req_ready_i) begin
            ds_q <= DsMaskWait;
          end
        end
        // Count the good members in one cycle and multiply in the next
        DsMaskWait: begin
          if (mask_rsp_valid_i) begin
            good_q <= good;
            ds_q   <= DsCapacity;
          end
        end
        // An erase failure that left too few members turns the superblock BAD
        DsCapacity: begin
          capacity_q <= (good_q > (MemberWidth + 1)'(1)) ?
                        ValidCountWidth'(good_q - 1'b1) * member_units_q : '0;
          ds_q <= (!disp_q.bad_check || (good_q < cfg_i.min_members)) ? DsSet : DsIdle;
        end
        DsSet: begin
          if (set_ready_i) begin
            ds_q <= DsIdle;
          end
        end
        default: begin
          if (bbt_ready_i) begin
            ds_q <= disp_q.bad_check ? DsQuiet : DsIdle;
          end
        end
      endcase
    end
  end

  // Replay operations of the update pipeline
  always_comb begin
    upd_req_o        = '0;
    upd_req_o.op     = UpdReplay;
    upd_req_o.record = disp_q.record;
    upd_req_o.apply  = disp_q.apply;
  end

  assign upd_valid_o  = (ds_q == DsUpdate);
  assign wptr_valid_o = upd_fire && disp_q.wptr;
  assign wptr_part_o  = disp_q.wptr_part;
  assign wptr_o       = disp_q.wptr_value;

  // Superblock events: {part, stream, sb} in the low map index bits
  always_comb begin
    set_o       = '0;
    set_o.sb    = disp_q.record.map_idx[SbWidth-1:0];
    set_o.part  = disp_q.record.map_idx[SbWidth+StreamWidth];
    set_o.owner = disp_q.record.map_idx[SbWidth+:StreamWidth];
    unique case (disp_q.action)
      DoOpen: begin
        set_o.state    = SbOpen;
        set_o.capacity = capacity_q;
      end
      DoClose: begin
        set_o.state     = disp_q.record.map_idx[RetiringBit] ? SbRetiring : SbClosed;
        set_o.capacity  = capacity_q;
        set_o.close_seq = WriteSeqWidth'({disp_q.record.old_loc.ppa, disp_q.record.new_loc.ppa});
      end
      DoBad, DoBadCheck: begin
        set_o.state = SbBad;
        set_o.owner = '0;
      end
      default: begin
        set_o.state       = SbFree;
        set_o.owner       = '0;
        set_o.load        = 1'b1;
        set_o.erase_count = disp_q.record.new_loc.ppa[EraseCountWidth-1:0];
      end
    endcase
  end

  assign set_valid_o = (ds_q == DsSet);
  assign mask_req_valid_o = (ds_q == DsMaskReq);

  assign bbt_wr_o.block = disp_q.record.new_loc.ppa.block;
  assign bbt_wr_o.member = member_of(disp_q.record.new_loc.ppa);
  assign bbt_wr_o.bad = 1'b1;
  assign bbt_wr_valid_o = (ds_q == DsBad);

  assign idle_o = rec_empty && join_empty && (ds_q == DsIdle) && (outstanding_q == '0) && upd_idle_i;
  assign mask_req_sb_o = set_o.sb;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_upd_hs, upd_valid_o, upd_ready_i, upd_req_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_hs, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mask_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_fifo_bounds, (int'(rec_count_o) <= RecDepth) && (int'(join_count) <= JoinDepth))
  `MW_ASSERT(a_push_room, rec_push_i |-> !rec_full_o)
  `MW_ASSERT(a_answer_wanted, answer_pop_o |-> answer_valid_i)
  `MW_ASSERT(a_outstanding_bound, outstanding_q <= OutstandingWidth'(MaxOutstanding))
  `MW_ASSERT(a_no_done_unasked, upd_back |-> (outstanding_q != '0) || upd_fire)
  `MW_ASSERT(a_quiet_before_set, (ds_q == DsSet) |-> (outstanding_q == '0))
  `MW_ASSERT_KNOWN(a_upd_valid_known, upd_valid_o)
  `MW_COVER(c_bad_after_erase_fail, set_valid_o && set_ready_i && (set_o.state == SbBad))
  `MW_COVER(
      c_split_effects,
      join_pop && (decided.action == DoUpdate) && !decided.apply.map && (decided.apply.new_cnt || decided.apply.old_cnt))

endmodule
