// Program slots of the write allocator

module mw_alloc_slots
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth,
    localparam int unsigned SlotUnitWidth = ProgSlotWidth + ProgUnitIdxWidth
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic       [AddrWidth-1:0] scratch_base_i,
    input cell_mode_e                 cell_mode_i,

    // Free slot
    output logic                     avail_o,
    output logic                     avail_host_o,
    output logic [ProgSlotWidth-1:0] free_slot_o,

    // Claim a slot for a program or push it to issue
    input logic                     claim_i,
    input logic                     push_i,
    input logic [ProgSlotWidth-1:0] slot_i,
    input logic [  StreamWidth-1:0] claim_stream_i,
    input logic [     AccWidth-1:0] claim_acc_i,
    input logic                     claim_parity_i,
    input logic                     claim_discard_i,
    input logic [       KWidth-1:0] claim_k_i,
    input logic [    MaxPlanes-1:0] claim_planes_i,
    input logic [   BlockWidth-1:0] claim_block_i,
    input logic [    PageWidth-1:0] claim_page_i,

    // Units placed by the intake
    input  logic                                       place_i,
    input  logic              [     ProgSlotWidth-1:0] place_slot_i,
    input  logic              [ProgUnitCountWidth-1:0] place_count_i,
    input  logic                                       unit_write_i,
    input  logic              [     SlotUnitWidth-1:0] unit_addr_i,
    input  alloc_slot_entry_t                          unit_entry_i,
    output logic                                       fill_write_o,

    // Data superblock that still has a program in a slot
    input  logic [BlockWidth-1:0] probe_block_i,
    output logic                  probe_busy_o,

    // Program still assembling when its superblock is abandoned
    input logic                     fail_i,
    input logic [ProgSlotWidth-1:0] fail_slot_i,

    // Die scheduler
    output prog_req_t  prog_o,
    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    input  prog_done_t prog_done_i,
    input  logic       prog_done_valid_i,
    input  slot_rd_t   slot_rd_i,
    input  logic       slot_rd_valid_i,
    output die_unit_t  slot_rd_data_o,

    // Parity unit
    output par_src_t                            par_src_o,
    output logic                                par_src_valid_o,
    input  logic                                par_src_ready_i,
    input  logic                                par_src_done_valid_i,
    input  logic            [ProgSlotWidth-1:0] par_src_done_slot_i,
    output par_close_t                          par_close_o,
    output logic                                par_close_valid_o,
    input  logic                                par_close_ready_i,
    input  par_close_done_t                     par_close_done_i,
    input  logic                                par_close_done_valid_i,

    // Failed blocks, reported ahead of the retirement
    output alloc_bad_t meta_bad_o,
    output logic       meta_bad_valid_o,
    input  logic       meta_bad_ready_i,
    output alloc_bad_t host_bad_o,
    output logic       host_bad_valid_o,
    input  logic       host_bad_ready_i,

    // Superblock retirement through the stream
    input  logic [ NumStreams-1:0] abandon_i,
    output logic                   retire_o,
    output logic [StreamWidth-1:0] retire_stream_o,
    output logic [    SbWidth-1:0] retire_sb_o,

    // Units of failed programs offered to the intake again
    output alloc_unit_t                             rq_head_o,
    output logic                                    rq_valid_o,
    output logic                                    rq_meta_o,
    input  logic                                    rq_pop_i,
    output logic        [1:0][ProgUnitCountWidth:0] rq_units_o,

    // Completions
    output upd_req_t   upd_req_o,
    output logic       upd_req_valid_o,
    input  logic       upd_req_ready_i,
    output meta_done_t meta_done_o,
    output logic       meta_done_valid_o
);

  `include "mw_assert.svh"

  localparam int unsigned SlotUnits = NumProgSlots * UnitsPerProgram;
  localparam int unsigned FreeCountWidth = ProgSlotWidth + 1;
  localparam int unsigned MetaReserve = 2;
  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);

  // ---------------------------------------------------------------------------
  // Slot table and free set
  // ---------------------------------------------------------------------------

  logic [  NumProgSlots-1:0]                         slot_free_q;
  logic [  NumProgSlots-1:0][       StreamWidth-1:0] st_stream_q;
  logic [  NumProgSlots-1:0][          AccWidth-1:0] st_acc_q;
  logic [  NumProgSlots-1:0]                         st_parity_q;
  logic [  NumProgSlots-1:0]                         st_discard_q;
  logic [  NumProgSlots-1:0][ProgUnitCountWidth-1:0] st_ndata_q;
  logic [  NumProgSlots-1:0][            KWidth-1:0] st_k_q;
  logic [  NumProgSlots-1:0][         MaxPlanes-1:0] st_planes_q;
  logic [  NumProgSlots-1:0][        BlockWidth-1:0] st_block_q;
  logic [  NumProgSlots-1:0][         PageWidth-1:0] st_page_q;
  logic [  NumProgSlots-1:0]                         st_done_q;
  logic [  NumProgSlots-1:0]                         st_fail_q;
  logic [  NumProgSlots-1:0]                         st_retire_q;
  logic [  NumProgSlots-1:0]                         st_src_done_q;
  logic [  NumProgSlots-1:0]                         st_busy_q;
  logic [  NumProgSlots-1:0]                         st_requeue_q;
  logic [FreeCountWidth-1:0]                         free_count_q;
  logic [  NumProgSlots-1:0]                         meta_own;

  // Host streams leave the last two free slots to the metadata stream, whose
  // completions must never wait for host map updates
  always_comb begin
    avail_o = |slot_free_q;
    avail_host_o = (free_count_q > FreeCountWidth'(MetaReserve));
    free_slot_o = '0;
    for (int i = NumProgSlots - 1; i >= 0; i--) begin
      if (slot_free_q[i]) begin
        free_slot_o = ProgSlotWidth'(i);
      end
    end
  end

  // A superblock closes only once the last slot holding one of its programs is
  // free. A failed program waiting in the requeue owes no update.
  always_comb begin
    probe_busy_o = 1'b0;
    for (int i = 0; i < NumProgSlots; i++) begin
      if (!slot_free_q[i] && !meta_own[i] && !st_requeue_q[i] && (st_block_q[i] == probe_block_i))
      begin
        probe_busy_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit RAMs
  // ---------------------------------------------------------------------------

  logic                                  ram_we;
  logic              [SlotUnitWidth-1:0] ram_waddr;
  alloc_slot_entry_t                     ram_wdata;
  logic                                  ram_re;
  logic              [SlotUnitWidth-1:0] ram_raddr;
  alloc_slot_entry_t                     ram_rdata;

  mw_ram_1r1w #(
      .Depth(SlotUnits),
      .Width($bits(alloc_slot_entry_t))
  ) u_unit_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Program issue and parity fill
  // ---------------------------------------------------------------------------

  logic                          issue_read;
  logic      [SlotUnitWidth-1:0] issue_read_addr;
  logic                          issue_grant;
  logic                          nosrc;
  logic      [ProgSlotWidth-1:0] nosrc_slot;
  logic                          fill_discard;
  logic      [ProgSlotWidth-1:0] fill_discard_slot;
  logic      [SlotUnitWidth-1:0] fill_addr;
  die_unit_t                     fill_unit;

  mw_alloc_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .scratch_base_i    (scratch_base_i),
      .cell_mode_i       (cell_mode_i),
      .push_i            (push_i),
      .push_slot_i       (slot_i),
      .ndata_i           (st_ndata_q),
      .parity_i          (st_parity_q),
      .discard_i         (st_discard_q),
      .acc_i             (st_acc_q),
      .k_i               (st_k_q),
      .planes_i          (st_planes_q),
      .block_i           (st_block_q),
      .page_i            (st_page_q),
      .nosrc_o           (nosrc),
      .nosrc_slot_o      (nosrc_slot),
      .discard_o         (fill_discard),
      .discard_slot_o    (fill_discard_slot),
      .read_o            (issue_read),
      .read_addr_o       (issue_read_addr),
      .read_grant_i      (issue_grant),
      .read_unit_i       (ram_rdata.unit),
      .fill_write_o      (fill_write_o),
      .fill_addr_o       (fill_addr),
      .fill_unit_o       (fill_unit),
      .par_src_o         (par_src_o),
      .par_src_valid_o   (par_src_valid_o),
      .par_src_ready_i   (par_src_ready_i),
      .par_close_o       (par_close_o),
      .par_close_valid_o (par_close_valid_o),
      .par_close_ready_i (par_close_ready_i),
      .close_done_i      (par_close_done_i),
      .close_done_valid_i(par_close_done_valid_i),
      .prog_o            (prog_o),
      .prog_valid_o      (prog_valid_o),
      .prog_ready_i      (prog_ready_i)
  );

  // Unit RAM write port: parity fill first, then the intake
  always_comb begin
    ram_we = fill_write_o || unit_write_i;
    if (fill_write_o) begin
      ram_waddr = fill_addr;
      ram_wdata.unit = fill_unit;
      ram_wdata.tag = '0;
      ram_wdata.expected = '0;
    end else begin
      ram_waddr = unit_addr_i;
      ram_wdata = unit_entry_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion: map updates, metadata completions, requeue after a failure
  // ---------------------------------------------------------------------------

  // One engine drains metadata programs, the other host programs. The metadata
  // engine wins the read port, the requeue and the retire path, so a map update
  // held back by the host side never delays a metadata completion.
  logic                                meta_read;
  logic       [     SlotUnitWidth-1:0] meta_read_addr;
  logic                                meta_pick;
  logic       [     ProgSlotWidth-1:0] meta_pick_slot;
  logic                                meta_free;
  logic       [     ProgSlotWidth-1:0] meta_free_slot;
  logic                                meta_retire;
  logic       [       StreamWidth-1:0] meta_retire_stream;
  logic       [           SbWidth-1:0] meta_retire_sb;
  alloc_bad_t                          meta_bad;
  logic                                meta_bad_valid;
  logic                                meta_rq_push;
  logic       [     ProgSlotWidth-1:0] meta_rq_slot;
  logic       [       StreamWidth-1:0] meta_rq_stream;
  upd_req_t                            meta_upd;
  logic                                meta_upd_valid;
  meta_done_t                          meta_meta_done;
  logic                                meta_meta_done_valid;

  logic                                host_read;
  logic       [     SlotUnitWidth-1:0] host_read_addr;
  logic                                host_pick;
  logic       [     ProgSlotWidth-1:0] host_pick_slot;
  logic                                host_free;
  logic       [     ProgSlotWidth-1:0] host_free_slot;
  logic                                host_retire;
  logic       [       StreamWidth-1:0] host_retire_stream;
  logic       [           SbWidth-1:0] host_retire_sb;
  alloc_bad_t                          host_bad;
  logic                                host_bad_valid;
  logic                                host_rq_push;
  logic       [     ProgSlotWidth-1:0] host_rq_slot;
  logic       [       StreamWidth-1:0] host_rq_stream;
  upd_req_t                            host_upd;
  logic                                host_upd_valid;
  meta_done_t                          host_meta_done;
  logic                                host_meta_done_valid;

  // Requeue hand-over and reads
  logic       [ProgUnitCountWidth-1:0] meta_rq_count;
  logic       [ProgUnitCountWidth-1:0] host_rq_count;
  logic                                rq_full;
  logic                                rq_meta_full;
  logic                                rq_read;
  logic       [     SlotUnitWidth-1:0] rq_read_addr;
  logic                                rq_free;
  logic       [     ProgSlotWidth-1:0] rq_free_slot;

  always_comb begin
    for (int i = 0; i < NumProgSlots; i++) begin
      meta_own[i] = (st_stream_q[i] == MetaStream);
    end
  end

  mw_alloc_drain u_meta_drain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .own_i            (meta_own),
      .free_i           (slot_free_q),
      .done_i           (st_done_q),
      .src_done_i       (st_src_done_q),
      .busy_i           (st_busy_q),
      .fail_i           (st_fail_q),
      .retire_i         (st_retire_q),
      .ndata_i          (st_ndata_q),
      .stream_i         (st_stream_q),
      .block_i          (st_block_q),
      .page_i           (st_page_q),
      .k_i              (st_k_q),
      .planes_i         (st_planes_q),
      .pick_o           (meta_pick),
      .pick_slot_o      (meta_pick_slot),
      .free_o           (meta_free),
      .free_slot_o      (meta_free_slot),
      .bad_o            (meta_bad),
      .bad_valid_o      (meta_bad_valid),
      .bad_ready_i      (meta_bad_ready_i),
      .abandon_i        (abandon_i),
      .retire_grant_i   (1'b1),
      .retire_o         (meta_retire),
      .retire_stream_o  (meta_retire_stream),
      .retire_sb_o      (meta_retire_sb),
      .read_o           (meta_read),
      .read_grant_i     (!slot_rd_valid_i && !rq_read),
      .read_addr_o      (meta_read_addr),
      .read_unit_i      (ram_rdata.unit),
      .read_tag_i       (ram_rdata.tag),
      .read_expected_i  (ram_rdata.expected),
      .rq_grant_i       (1'b1),
      .rq_push_o        (meta_rq_push),
      .rq_slot_o        (meta_rq_slot),
      .rq_stream_o      (meta_rq_stream),
      .rq_count_o       (meta_rq_count),
      .rq_full_i        (rq_meta_full),
      .upd_req_o        (meta_upd),
      .upd_req_valid_o  (meta_upd_valid),
      .upd_req_ready_i  (upd_req_ready_i),
      .meta_done_o      (meta_meta_done),
      .meta_done_valid_o(meta_meta_done_valid)
  );

  mw_alloc_drain u_host_drain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .own_i            (~meta_own),
      .free_i           (slot_free_q),
      .done_i           (st_done_q),
      .src_done_i       (st_src_done_q),
      .busy_i           (st_busy_q),
      .fail_i           (st_fail_q),
      .retire_i         (st_retire_q),
      .ndata_i          (st_ndata_q),
      .stream_i         (st_stream_q),
      .block_i          (st_block_q),
      .page_i           (st_page_q),
      .k_i              (st_k_q),
      .planes_i         (st_planes_q),
      .pick_o           (host_pick),
      .pick_slot_o      (host_pick_slot),
      .free_o           (host_free),
      .free_slot_o      (host_free_slot),
      .bad_o            (host_bad),
      .bad_valid_o      (host_bad_valid),
      .bad_ready_i      (host_bad_ready_i),
      .abandon_i        (abandon_i),
      .retire_grant_i   (!meta_retire),
      .retire_o         (host_retire),
      .retire_stream_o  (host_retire_stream),
      .retire_sb_o      (host_retire_sb),
      .read_o           (host_read),
      .read_grant_i     (!slot_rd_valid_i && !rq_read && !meta_read),
      .read_addr_o      (host_read_addr),
      .read_unit_i      (ram_rdata.unit),
      .read_tag_i       (ram_rdata.tag),
      .read_expected_i  (ram_rdata.expected),
      .rq_grant_i       (!meta_rq_push),
      .rq_push_o        (host_rq_push),
      .rq_slot_o        (host_rq_slot),
      .rq_stream_o      (host_rq_stream),
      .rq_count_o       (host_rq_count),
      .rq_full_i        (rq_full),
      .upd_req_o        (host_upd),
      .upd_req_valid_o  (host_upd_valid),
      .upd_req_ready_i  (upd_req_ready_i),
      .meta_done_o      (host_meta_done),
      .meta_done_valid_o(host_meta_done_valid)
  );

  // Merge the engines: each slot holds units of one kind only
  assign meta_bad_valid_o = meta_bad_valid;
  assign meta_bad_o = meta_bad;
  assign host_bad_valid_o = host_bad_valid;
  assign host_bad_o = host_bad;
  assign retire_o = meta_retire || host_retire;
  assign retire_stream_o = meta_retire ? meta_retire_stream : host_retire_stream;
  assign retire_sb_o = meta_retire ? meta_retire_sb : host_retire_sb;
  assign upd_req_valid_o = host_upd_valid || meta_upd_valid;
  assign upd_req_o = meta_upd_valid ? meta_upd : host_upd;
  assign meta_done_valid_o = meta_meta_done_valid || host_meta_done_valid;
  assign meta_done_o = host_meta_done_valid ? host_meta_done : meta_meta_done;

  // ---------------------------------------------------------------------------
  // Requeue of failed programs
  // ---------------------------------------------------------------------------

  // The units stay in the slot until the intake has taken the last one
  mw_alloc_requeue u_requeue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (meta_rq_push || host_rq_push),
      .push_meta_i  (meta_rq_push),
      .push_slot_i  (meta_rq_push ? meta_rq_slot : host_rq_slot),
      .push_stream_i(meta_rq_push ? meta_rq_stream : host_rq_stream),
      .push_count_i (meta_rq_push ? meta_rq_count : host_rq_count),
      .full_o       (rq_full),
      .meta_full_o  (rq_meta_full),
      .read_o       (rq_read),
      .read_grant_i (!slot_rd_valid_i),
      .read_addr_o  (rq_read_addr),
      .read_entry_i (ram_rdata),
      .head_o       (rq_head_o),
      .head_valid_o (rq_valid_o),
      .head_meta_o  (rq_meta_o),
      .pop_i        (rq_pop_i),
      .free_o       (rq_free),
      .free_slot_o  (rq_free_slot),
      .units_o      (rq_units_o)
  );

  // Unit RAM read port: die scheduler, requeue, metadata completion, host completion,
  // then issue. The die scheduler expects its data in the next cycle, so it is never
  // refused.
  assign issue_grant = !slot_rd_valid_i && !rq_read && !meta_read && !host_read;
  assign ram_re = slot_rd_valid_i || rq_read || meta_read || host_read || issue_read;
  always_comb begin
    if (slot_rd_valid_i) begin
      ram_raddr = {slot_rd_i.slot, slot_rd_i.index};
    end else if (rq_read) begin
      ram_raddr = rq_read_addr;
    end else if (meta_read) begin
      ram_raddr = meta_read_addr;
    end else if (host_read) begin
      ram_raddr = host_read_addr;
    end else begin
      ram_raddr = issue_read_addr;
    end
  end
  assign slot_rd_data_o = ram_rdata.unit;

  // ---------------------------------------------------------------------------
  // Slot table updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q   <= '1;
      free_count_q  <= FreeCountWidth'(NumProgSlots);
      st_stream_q   <= '0;
      st_acc_q      <= '0;
      st_parity_q   <= '0;
      st_discard_q  <= '0;
      st_ndata_q    <= '0;
      st_k_q        <= '0;
      st_planes_q   <= '0;
      st_block_q    <= '0;
      st_page_q     <= '0;
      st_done_q     <= '0;
      st_fail_q     <= '0;
      st_retire_q   <= '0;
      st_src_done_q <= '0;
      st_busy_q     <= '0;
      st_requeue_q  <= '0;
    end else begin
      free_count_q <= free_count_q - FreeCountWidth'(claim_i) + FreeCountWidth'(meta_free) +
                      FreeCountWidth'(host_free) + FreeCountWidth'(fill_discard) +
                      FreeCountWidth'(rq_free);

      // Open a program, a parity-only program or a dummy close
      if (claim_i) begin
        slot_free_q[slot_i]   <= 1'b0;
        st_stream_q[slot_i]   <= claim_stream_i;
        st_acc_q[slot_i]      <= claim_acc_i;
        st_parity_q[slot_i]   <= claim_parity_i;
        st_discard_q[slot_i]  <= claim_discard_i;
        st_ndata_q[slot_i]    <= '0;
        st_k_q[slot_i]        <= claim_k_i;
        st_planes_q[slot_i]   <= claim_planes_i;
        st_block_q[slot_i]    <= claim_block_i;
        st_page_q[slot_i]     <= claim_page_i;
        st_done_q[slot_i]     <= 1'b0;
        st_fail_q[slot_i]     <= 1'b0;
        st_retire_q[slot_i]   <= 1'b0;
        st_src_done_q[slot_i] <= 1'b0;
        st_busy_q[slot_i]     <= 1'b0;
        st_requeue_q[slot_i]  <= 1'b0;
      end
      if (place_i) begin
        st_ndata_q[place_slot_i] <= place_count_i;
      end

      // Units of a program still assembling go back to the stream
      if (fail_i) begin
        st_done_q[fail_slot_i]     <= 1'b1;
        st_fail_q[fail_slot_i]     <= 1'b1;
        st_src_done_q[fail_slot_i] <= 1'b1;
      end

      // Programs without sources complete their parity step at once
      if (nosrc) begin
        st_src_done_q[nosrc_slot] <= 1'b1;
      end
      if (par_src_done_valid_i) begin
        st_src_done_q[par_src_done_slot_i] <= 1'b1;
      end
      if (prog_done_valid_i) begin
        st_done_q[prog_done_i.slot]   <= 1'b1;
        st_fail_q[prog_done_i.slot]   <= (prog_done_i.status != DieOk);
        // A cancelled program only rewrites its units, its block already retires
        st_retire_q[prog_done_i.slot] <= (prog_done_i.status == DieProgFail);
      end

      if (meta_pick) begin
        st_busy_q[meta_pick_slot] <= 1'b1;
      end
      if (host_pick) begin
        st_busy_q[host_pick_slot] <= 1'b1;
      end
      if (meta_free) begin
        slot_free_q[meta_free_slot] <= 1'b1;
      end
      if (host_free) begin
        slot_free_q[host_free_slot] <= 1'b1;
      end
      if (fill_discard) begin
        slot_free_q[fill_discard_slot] <= 1'b1;
      end

      // Failed programs wait in the requeue until their last unit is taken
      if (meta_rq_push) begin
        st_requeue_q[meta_rq_slot] <= 1'b1;
      end
      if (host_rq_push) begin
        st_requeue_q[host_rq_slot] <= 1'b1;
      end
      if (rq_free) begin
        slot_free_q[rq_free_slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_slot_alloc_free, claim_i |-> slot_free_q[slot_i])
  `MW_ASSERT(a_free_count, free_count_q == FreeCountWidth'($countones(slot_free_q)))
  `MW_ASSERT(
      a_meta_reserve,
      (claim_i && (claim_stream_i != MetaStream)) |-> (free_count_q > FreeCountWidth'(MetaReserve)))
  `MW_ASSERT(a_meta_no_update, !meta_upd_valid)
  `MW_ASSERT(a_host_no_meta_done, !host_meta_done_valid)
  `MW_ASSERT(a_free_distinct, !(meta_free && host_free && (meta_free_slot == host_free_slot)))
  `MW_ASSERT(a_rq_one_push, !(meta_rq_push && host_rq_push))
  `MW_ASSERT(a_rq_free_held, rq_free |-> (st_requeue_q[rq_free_slot] && !slot_free_q[rq_free_slot]))
  `MW_ASSERT(
      a_rq_free_distinct,
      rq_free |-> !((meta_free && (meta_free_slot == rq_free_slot)) || (host_free && (host_free_slot == rq_free_slot))))
  `MW_ASSERT(a_prog_done_busy, prog_done_valid_i |-> !slot_free_q[prog_done_i.slot])
  `MW_ASSERT(a_src_done_busy, par_src_done_valid_i |-> !slot_free_q[par_src_done_slot_i])
  // The unit RAMs leave a read of the word being written undefined
  `MW_ASSERT(a_unit_read_not_written, !(ram_we && ram_re && (ram_waddr == ram_raddr)))
  `MW_ASSERT(a_die_read_not_written,
             !(ram_we && slot_rd_valid_i && (ram_waddr == {slot_rd_i.slot, slot_rd_i.index})))

endmodule
