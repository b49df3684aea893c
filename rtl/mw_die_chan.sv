// Die scheduling of one channel

module mw_die_chan
  import mw_pkg::*;
#(
    parameter int unsigned ReadGroups = 4,
    parameter int unsigned GcReadGroups = 2,
    parameter int unsigned ProgDepth = 4,
    parameter int unsigned MetaDepth = 2,
    localparam int unsigned ProgPtrWidth = $clog2(ProgDepth),
    localparam int unsigned PeIndexWidth = ProgPtrWidth + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [   ChWidth-1:0] ch_i,
    input logic       [RetryWidth-1:0] retry_max_i,
    input cell_mode_e                  cell_mode_i,
    input logic                        pwr_fail_i,

    // Enqueue, already routed to this channel
    input  logic                          rd_push_i,
    input  rd_req_t                       rd_push_req_i,
    output logic       [MaxDiesPerCh-1:0] rd_full_o,
    input  logic                          gc_rd_push_i,
    input  rd_req_t                       gc_rd_push_req_i,
    output logic       [MaxDiesPerCh-1:0] gc_rd_full_o,
    output logic                          gc_rd_hold_o,
    input  logic                          prog_push_i,
    input  prog_req_t                     prog_push_req_i,
    input  logic                          prog_push_cancel_i,
    input  logic                          erase_push_i,
    input  erase_req_t                    erase_push_req_i,
    output logic       [MaxDiesPerCh-1:0] pe_full_o,
    input  logic                          prog_meta_i,
    input  logic                          erase_meta_i,
    input  logic       [MaxDiesPerCh-1:0] meta_held_i,
    output logic       [MaxDiesPerCh-1:0] meta_full_o,
    output logic       [PeIndexWidth-1:0] prog_index_o,
    output logic       [PeIndexWidth-1:0] erase_index_o,

    // Program queue RAM share
    output logic                               pe_read_req_o,
    output logic            [    DieWidth-1:0] pe_read_die_o,
    output logic            [PeIndexWidth-1:0] pe_read_index_o,
    input  logic                               pe_read_gnt_i,
    input  logic                               pe_read_valid_i,
    input  die_pe_payload_t                    pe_read_data_i,

    // Program failures of this channel
    output logic                  fail_o,
    output logic [  DieWidth-1:0] fail_die_o,
    output logic [BlockWidth-1:0] fail_block_o,
    output logic [ MaxPlanes-1:0] fail_planes_o,

    // Slot RAM share
    output logic      slot_req_valid_o,
    output slot_rd_t  slot_req_o,
    input  logic      slot_gnt_i,
    input  logic      slot_data_valid_i,
    input  die_unit_t slot_data_i,

    // Power-fail program from the journal
    input  logic                             pf_valid_i,
    input  die_req_t                         pf_req_i,
    output logic                             pf_ready_o,
    output logic      [ProgUnitIdxWidth-1:0] pf_index_o,
    input  die_unit_t                        pf_unit_i,

    // Die-operation port
    output die_req_t   die_req_o,
    output logic       die_req_valid_o,
    input  logic       die_req_ready_i,
    output die_unit_t  die_unit_o,
    output logic       die_unit_valid_o,
    input  logic       die_unit_ready_i,
    input  die_rsp_t   die_rsp_i,
    input  logic       die_rsp_valid_i,
    output logic       die_rsp_ready_o,
    input  die_runit_t die_runit_i,
    input  logic       die_runit_valid_i,
    output logic       die_runit_ready_o,
    input  logic       runit_grant_i,

    // Completions towards the shared ports
    output logic           done_final_o,
    output die_rd_result_t done_result_o,
    output die_rd_unit_t   done_payload_o,
    output logic           prog_done_valid_o,
    output prog_done_t     prog_done_o,
    input  logic           prog_done_pop_i,
    output logic           erase_done_valid_o,
    output erase_done_t    erase_done_o,
    input  logic           erase_done_pop_i
);

  `include "mw_assert.svh"

  localparam int unsigned Dies = MaxDiesPerCh;
  localparam int unsigned MetaPtrWidth = (MetaDepth > 1) ? $clog2(MetaDepth) : 1;

  // Tag = {kind, die}, so a tag is busy exactly while its die holds that kind
  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindProg = 2'd1;
  localparam logic [1:0] KindPf = 2'd2;

  typedef struct packed {
    logic                          erase;
    logic [OpTagWidth-1:0]         id;          // program slot or erase tag
    logic [MaxPlanes-1:0]          plane_mask;
    logic [BlockWidth-1:0]         block;
    logic [PageWidth-1:0]          page;
    cell_mode_e                    cell_mode;
    logic [ProgUnitCountWidth-1:0] count;
  } pe_entry_t;

  // Queue key, compared against a program failure
  typedef struct packed {
    logic                  erase;
    logic [MaxPlanes-1:0]  plane_mask;
    logic [BlockWidth-1:0] block;
  } pe_key_t;

  function automatic logic failed_key(input pe_key_t key, input logic [BlockWidth-1:0] block,
                                      input logic [MaxPlanes-1:0] planes);
    return !key.erase && (key.block == block) && ((key.plane_mask & planes) != '0);
  endfunction

  typedef struct packed {
    logic                  erase;
    logic [OpTagWidth-1:0] id;
    logic [MaxPlanes-1:0]  plane_mask;
    logic [BlockWidth-1:0] block;
  } pe_route_t;

  // First unit of a program without its OOB
  typedef struct packed {
    logic [PlaneWidth-1:0] plane;
    logic [UnitWidth-1:0]  unit;
    logic [AddrWidth-1:0]  addr;
  } first_place_t;

  // The OOB of the first unit is the last field of a header. The header
  // register holds the fields above it, and the OOB sits once per channel in
  // first_oob_q, shared by the staged program and the header.
  localparam int unsigned HdrWidth = $bits(die_req_t) - $bits(oob_t);



  // ---------------------------------------------------------------------------
  // Read queues, payload RAM and read completions
  // ---------------------------------------------------------------------------

  logic read_valid;
  logic read_waiting;
  die_req_t read_hdr;
  die_job_t read_job;
  logic read_load;
  logic beat_read_req;
  logic beat_read_gnt;
  logic [DieWidth-1:0] beat_read_die;
  logic [UnitWidth-1:0] beat_read_unit;
  logic [Dies-1:0][PlaneWidth-1:0] beat_read_plane;
  logic [AddrWidth-1:0] beat_read_addr;
  logic runit_fire;
  logic runit_open;
  logic rsp_fire;
  logic [1:0] rsp_kind;
  logic [DieWidth-1:0] rsp_die;

  mw_die_reads #(
      .ReadGroups  (ReadGroups),
      .GcReadGroups(GcReadGroups)
  ) u_reads (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ch_i            (ch_i),
      .retry_max_i     (retry_max_i),
      .cell_mode_i     (cell_mode_i),
      .rd_push_i       (rd_push_i),
      .rd_push_req_i   (rd_push_req_i),
      .rd_full_o       (rd_full_o),
      .gc_rd_push_i    (gc_rd_push_i),
      .gc_rd_push_req_i(gc_rd_push_req_i),
      .gc_rd_full_o    (gc_rd_full_o),
      .gc_hold_o       (gc_rd_hold_o),
      .read_valid_o    (read_valid),
      .read_waiting_o  (read_waiting),
      .read_hdr_o      (read_hdr),
      .read_job_o      (read_job),
      .read_load_i     (read_load),
      .beat_req_i      (beat_read_req),
      .beat_die_i      (beat_read_die),
      .beat_unit_i     (beat_read_unit),
      .beat_gnt_o      (beat_read_gnt),
      .beat_plane_o    (beat_read_plane),
      .beat_addr_o     (beat_read_addr),
      .runit_fire_i    (runit_fire),
      .runit_i         (die_runit_i),
      .runit_open_o    (runit_open),
      .rsp_fire_i      (rsp_fire && (rsp_kind == KindRead)),
      .rsp_die_i       (rsp_die),
      .done_final_o    (done_final_o),
      .done_result_o   (done_result_o),
      .done_payload_o  (done_payload_o)
  );

  // ---------------------------------------------------------------------------
  // Program and erase queues
  // ---------------------------------------------------------------------------

  pe_key_t prog_key;
  pe_key_t erase_key;
  logic [Dies-1:0] pe_push;
  logic [Dies-1:0] pe_pop;
  logic [Dies-1:0] pe_valid;
  logic [Dies-1:0] pe_empty;
  logic [Dies-1:0] pe_erase;
  logic [Dies-1:0] meta_push;
  logic [Dies-1:0] meta_pop;
  logic [Dies-1:0] meta_empty;
  logic [Dies-1:0] meta_erase;
  logic [Dies-1:0] die_erase;
  logic [Dies-1:0][PeIndexWidth-1:0] pe_tail;
  logic [Dies-1:0][PeIndexWidth-1:0] meta_tail;
  logic [Dies-1:0][PeIndexWidth-1:0] head_index;
  logic [Dies-1:0] die_cancel;
  logic [Dies-1:0] pe_busy_q;

  // Channel bits were used for routing. The rest of a program or erase goes
  // to the program queue RAM from the scheduler's input registers.
  logic unused_route;
  assign unused_route = ^{prog_push_req_i, erase_push_req_i, rd_push_req_i.ppa.ch,
                         gc_rd_push_req_i.ppa.ch};

  assign prog_key = '{
          erase: 1'b0,
          plane_mask: prog_push_req_i.plane_mask,
          block: prog_push_req_i.block
      };
  assign erase_key = '{
          erase: 1'b1,
          plane_mask: erase_push_req_i.plane_mask,
          block: erase_push_req_i.block
      };

  // Operations on the metadata superblocks wait in a queue of their own and go
  // ahead of data programs. A journal program stuck behind a data program would
  // hold every map update for a whole program time. Each queue keeps its order,
  // and the two never share a block.
  pe_key_t [Dies-1:0][ProgDepth-1:0] pe_keys;
  pe_key_t [Dies-1:0][MetaDepth-1:0] meta_keys;
  logic [ProgDepth-1:0] pe_fail_match;
  logic [MetaDepth-1:0] meta_fail_match;

  // Compare a program failure with the queued keys of its own die. A channel
  // returns one response a cycle, so one set of comparators serves all its
  // dies.
  for (genvar i = 0; i < ProgDepth; i++) begin : g_pe_match
    assign pe_fail_match[i] = failed_key(pe_keys[fail_die_o][i], fail_block_o, fail_planes_o);
  end

  for (genvar i = 0; i < MetaDepth; i++) begin : g_meta_match
    assign meta_fail_match[i] = failed_key(meta_keys[fail_die_o][i], fail_block_o, fail_planes_o);
  end

  for (genvar d = 0; d < Dies; d++) begin : g_peq
    logic prog_here;
    logic erase_here;
    logic meta_here;
    logic fail_here;
    logic pe_cancel;
    logic meta_cancel;
    logic [ProgPtrWidth-1:0] pe_read_ptr;
    logic [ProgPtrWidth-1:0] pe_write_ptr;
    logic [MetaPtrWidth-1:0] meta_read_ptr;
    logic [MetaPtrWidth-1:0] meta_write_ptr;

    assign prog_here = prog_push_i && (prog_push_req_i.die == DieWidth'(d));
    assign erase_here = erase_push_i && (erase_push_req_i.die == DieWidth'(d));
    assign meta_here = prog_here ? prog_meta_i : erase_meta_i;
    assign pe_push[d] = (prog_here || erase_here) && !meta_here;
    assign meta_push[d] = (prog_here || erase_here) && meta_here;
    assign fail_here = fail_o && (fail_die_o == DieWidth'(d));

    mw_die_peq #(
        .T    (pe_key_t),
        .Depth(ProgDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (pe_push[d]),
        .data_i      (prog_here ? prog_key : erase_key),
        .cancel_i    (prog_here && prog_push_cancel_i),
        .pop_i       (pe_pop[d]),
        .erase_o     (pe_erase[d]),
        .cancel_o    (pe_cancel),
        .empty_o     (pe_empty[d]),
        .full_o      (pe_full_o[d]),
        .read_ptr_o  (pe_read_ptr),
        .write_ptr_o (pe_write_ptr),
        .keys_o      (pe_keys[d]),
        .fail_i      (fail_here),
        .fail_match_i(pe_fail_match)
    );

    mw_die_peq #(
        .T    (pe_key_t),
        .Depth(MetaDepth)
    ) u_meta_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (meta_push[d]),
        .data_i      (prog_here ? prog_key : erase_key),
        .cancel_i    (prog_here && prog_push_cancel_i),
        .pop_i       (meta_pop[d]),
        .erase_o     (meta_erase[d]),
        .cancel_o    (meta_cancel),
        .empty_o     (meta_empty[d]),
        .full_o      (meta_full_o[d]),
        .read_ptr_o  (meta_read_ptr),
        .write_ptr_o (meta_write_ptr),
        .keys_o      (meta_keys[d]),
        .fail_i      (fail_here),
        .fail_match_i(meta_fail_match)
    );

    assign die_cancel[d] = meta_empty[d] ? pe_cancel : meta_cancel;
    assign die_erase[d] = meta_empty[d] ? pe_erase[d] : meta_erase[d];

    // Place each queue at its own index range of the die: data programs at
    // the low indexes, metadata at the high ones
    assign pe_tail[d] = {1'b0, pe_write_ptr};
    assign meta_tail[d] = {1'b1, ProgPtrWidth'(meta_write_ptr)};
    assign head_index[d] = meta_empty[d] ? {1'b0, pe_read_ptr} :
                                           {1'b1, ProgPtrWidth'(meta_read_ptr)};

    `MW_ASSERT(a_one_push, !(prog_here && erase_here))
  end

  assign pe_valid = ~(pe_empty & meta_empty);

  // Tell the scheduler where in the RAM its held program and erase would go
  assign prog_index_o = prog_meta_i ? meta_tail[prog_push_req_i.die] : pe_tail[prog_push_req_i.die];
  assign erase_index_o = erase_meta_i ? meta_tail[erase_push_req_i.die] :
                                        pe_tail[erase_push_req_i.die];

  // ---------------------------------------------------------------------------
  // Program staging: pop a die's next operation and fetch its first unit
  // ---------------------------------------------------------------------------

  logic stage_valid_q;
  logic stage_ready_q;
  logic stage_fetch_q;
  logic [DieWidth-1:0] stage_die_q;
  logic stage_erase_q;
  die_pe_payload_t stage_payload_q;
  die_pe_payload_t stage_payload;
  pe_entry_t stage_entry;
  first_place_t stage_first_q;
  oob_t first_oob_q;
  logic first_oob_held;
  logic pf_load;
  logic [Dies-1:0] stage_request;
  logic stage_any;
  logic [DieWidth-1:0] stage_pick;
  logic stage_take;
  logic stage_slot_req;
  logic stage_load;
  logic stage_cancel;
  logic stage_failed_q;
  logic stage_answer;
  logic prog_done_full;
  logic slot_for_stage_q;
  logic stream_slot_req;

  assign stage_request = pe_valid & ~pe_busy_q & ~(meta_empty & meta_held_i);

  // Take the head of the picked die when the program queue RAM grants its
  // read. The entry stays queued until then, so that no push can reuse its
  // index before the RAM has been read.
  assign pe_read_req_o = !stage_valid_q && stage_any;
  assign pe_read_die_o = stage_pick;
  assign pe_read_index_o = head_index[stage_pick];
  assign stage_take = pe_read_gnt_i;

  mw_die_rr #(
      .Count(Dies)
  ) u_stage_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(stage_request),
      .advance_i(stage_take),
      .any_o    (stage_any),
      .pick_o   (stage_pick)
  );

  // Drop programs and erases that have not reached the port after power fail
  assign stage_cancel = stage_valid_q && pwr_fail_i;

  // Answer a program of a failed block without sending it. The answer waits
  // for room in the completion FIFO and closes the response port for its cycle.
  assign stage_answer = stage_valid_q && stage_failed_q && !pwr_fail_i && !prog_done_full;

  always_comb begin
    pe_pop   = '0;
    meta_pop = '0;
    if (stage_take) begin
      meta_pop[stage_pick] = !meta_empty[stage_pick];
      pe_pop[stage_pick]   = meta_empty[stage_pick];
    end
  end

  // Fetch the first unit only while no program header holds first_oob_q
  assign stage_slot_req = stage_valid_q && !stage_ready_q && !stage_fetch_q && !stage_cancel &&
                          !stage_failed_q && !first_oob_held;

  // The RAM word arrives in the first cycle of the stage and is used straight
  // from the RAM then, so that staging takes no more cycles than with the
  // entry in flops
  assign stage_payload = pe_read_valid_i ? pe_read_data_i : stage_payload_q;

  always_comb begin
    stage_entry = '{
        erase: stage_erase_q,
        id: stage_payload.id,
        plane_mask: stage_payload.plane_mask,
        block: stage_payload.block,
        page: stage_payload.page,
        cell_mode: stage_payload.cell_mode,
        count: stage_payload.count
    };
  end

  always_ff @(posedge clk_i) begin
    if (stage_take) begin
      stage_die_q   <= stage_pick;
      stage_erase_q <= die_erase[stage_pick];
    end
    if (pe_read_valid_i) begin
      stage_payload_q <= pe_read_data_i;
    end
    if (slot_data_valid_i && slot_for_stage_q) begin
      stage_first_q <= '{
          plane: slot_data_i.plane,
          unit: slot_data_i.unit,
          addr: slot_data_i.addr
      };
    end
    if (pf_load) begin
      first_oob_q <= pf_req_i.first.oob;
    end else if (slot_data_valid_i && slot_for_stage_q) begin
      first_oob_q <= slot_data_i.oob;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_ready_q  <= 1'b0;
      stage_fetch_q  <= 1'b0;
      stage_failed_q <= 1'b0;
    end else begin
      if (stage_take) begin
        stage_failed_q <= die_cancel[stage_pick];
      end
      if (stage_take) begin
        stage_valid_q <= 1'b1;
        stage_ready_q <= die_erase[stage_pick];
        stage_fetch_q <= 1'b0;
      end else if (stage_load || stage_cancel || stage_answer) begin
        stage_valid_q <= 1'b0;
        stage_ready_q <= 1'b0;
        stage_fetch_q <= 1'b0;
      end else begin
        if (stage_slot_req && slot_gnt_i && !stream_slot_req) begin
          stage_fetch_q <= 1'b1;
        end
        if (stage_valid_q && slot_data_valid_i && slot_for_stage_q) begin
          stage_ready_q <= 1'b1;
          stage_fetch_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request channel: READ headers first, then the staged program or erase
  // ---------------------------------------------------------------------------

  logic hdr_valid_q;
  logic hdr_oob_q;
  logic [HdrWidth-1:0] hdr_q;
  die_job_t hdr_job_q;
  logic hdr_job_valid_q;
  logic hdr_free;
  logic hdr_fire;

  assign hdr_free = !hdr_valid_q || die_req_ready_i;
  assign hdr_fire = hdr_valid_q && die_req_ready_i;

  die_req_t  pf_hdr;
  die_job_t  pf_job;
  die_req_t  pe_hdr;
  die_job_t  pe_job;
  pe_route_t pe_route_q[Dies];

  // The power-fail program goes ahead of everything queued here. A program
  // also waits for a staged read unit and for a READ candidate whose first
  // payload is still on its way.
  assign pf_load = hdr_free && pf_valid_i;
  assign pf_ready_o = pf_load;
  assign read_load = hdr_free && !pf_valid_i && read_valid;
  assign stage_load = hdr_free && !pf_valid_i && !read_waiting && stage_valid_q && stage_ready_q &&
                      !stage_cancel && !stage_failed_q;

  always_comb begin
    pf_hdr       = pf_req_i;
    pf_hdr.tag   = {KindPf, pf_req_i.die};
    pf_job       = '0;
    pf_job.pf    = 1'b1;
    pf_job.die   = pf_req_i.die;
    pf_job.count = pf_req_i.count;
  end

  // Build the program or erase header from the staging register
  always_comb begin
    pe_hdr            = '0;
    pe_hdr.op         = stage_entry.erase ? DieErase : DieProgram;
    pe_hdr.die        = stage_die_q;
    pe_hdr.plane_mask = stage_entry.plane_mask;
    pe_hdr.block      = stage_entry.block;
    pe_hdr.page       = stage_entry.page;
    pe_hdr.cell_mode  = stage_entry.cell_mode;
    pe_hdr.tag        = {KindProg, stage_die_q};
    pe_hdr.count      = stage_entry.erase ? '0 : stage_entry.count;
    if (!stage_entry.erase) begin
      pe_hdr.first.plane = stage_first_q.plane;
      pe_hdr.first.unit  = stage_first_q.unit;
      pe_hdr.first.addr  = stage_first_q.addr;
    end
    pe_job       = '0;
    pe_job.read  = 1'b0;
    pe_job.die   = stage_die_q;
    pe_job.slot  = ProgSlotWidth'(stage_entry.id);
    pe_job.count = stage_entry.count;
  end

  always_ff @(posedge clk_i) begin
    if (pf_load) begin
      hdr_q     <= pf_hdr[$bits(die_req_t)-1-:HdrWidth];
      hdr_job_q <= pf_job;
    end else if (read_load) begin
      hdr_q     <= read_hdr[$bits(die_req_t)-1-:HdrWidth];
      hdr_job_q <= read_job;
    end else if (stage_load) begin
      hdr_q     <= pe_hdr[$bits(die_req_t)-1-:HdrWidth];
      hdr_job_q <= pe_job;
    end
    if (stage_load) begin
      pe_route_q[stage_die_q] <= '{
          erase: stage_entry.erase,
          id: stage_entry.id,
          plane_mask: stage_entry.plane_mask,
          block: stage_entry.block
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q     <= 1'b0;
      hdr_oob_q       <= 1'b0;
      hdr_job_valid_q <= 1'b0;
    end else begin
      if (hdr_free) begin
        hdr_valid_q <= pf_load || read_load || stage_load;
        hdr_oob_q   <= pf_load || (stage_load && !stage_entry.erase);
      end
      if (pf_load) begin
        hdr_job_valid_q <= (pf_req_i.count > 1);
      end else if (read_load) begin
        hdr_job_valid_q <= (read_job.mask != '0);
      end else if (stage_load) begin
        hdr_job_valid_q <= !stage_entry.erase && (stage_entry.count > 1);
      end
    end
  end

  // Show the OOB on program headers only, because the next staged program
  // may fetch its first unit while a READ or ERASE header waits
  assign first_oob_held = hdr_valid_q && hdr_oob_q;

  logic unused_hdr_oob;
  assign unused_hdr_oob = ^{read_hdr.first.oob, pf_hdr.first.oob, pe_hdr.first.oob};
  assign die_req_o = {hdr_q, hdr_oob_q ? first_oob_q : oob_t'('0)};
  assign die_req_valid_o = hdr_valid_q;

  // ---------------------------------------------------------------------------
  // Unit channel: jobs in header order, one at a time
  // ---------------------------------------------------------------------------

  logic [ProgSlotWidth-1:0] stream_slot;
  logic [ProgUnitIdxWidth-1:0] stream_index;

  mw_die_beats u_beats (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_push_i       (hdr_fire && hdr_job_valid_q),
      .job_i            (hdr_job_q),
      .read_req_o       (beat_read_req),
      .read_die_o       (beat_read_die),
      .read_unit_o      (beat_read_unit),
      .read_gnt_i       (beat_read_gnt),
      .read_plane_i     (beat_read_plane),
      .read_addr_i      (beat_read_addr),
      .slot_req_o       (stream_slot_req),
      .slot_req_slot_o  (stream_slot),
      .slot_req_index_o (stream_index),
      .slot_gnt_i       (slot_gnt_i),
      .slot_data_valid_i(slot_data_valid_i),
      .slot_for_stage_i (slot_for_stage_q),
      .slot_data_i      (slot_data_i),
      .pf_index_o       (pf_index_o),
      .pf_unit_i        (pf_unit_i),
      .die_unit_o       (die_unit_o),
      .die_unit_valid_o (die_unit_valid_o),
      .die_unit_ready_i (die_unit_ready_i)
  );

  // Slot RAM request: the unit stream goes before the staging fetch
  assign slot_req_valid_o = stream_slot_req || stage_slot_req;
  always_comb begin
    slot_req_o = '0;
    if (stream_slot_req) begin
      slot_req_o.slot  = stream_slot;
      slot_req_o.index = stream_index;
    end else begin
      slot_req_o.slot  = ProgSlotWidth'(stage_entry.id);
      slot_req_o.index = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_for_stage_q <= 1'b0;
    end else begin
      slot_for_stage_q <= slot_gnt_i && !stream_slot_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses routed by tag
  // ---------------------------------------------------------------------------

  logic [1:0] runit_kind;
  logic [DieWidth-1:0] unused_runit_die;
  logic erase_done_full;
  logic prog_done_push;
  logic erase_done_push;
  prog_done_t prog_done_entry;
  erase_done_t erase_done_entry;
  pe_route_t rsp_route;
  logic alive_q;

  assign {rsp_kind, rsp_die} = die_rsp_i.tag;
  assign {runit_kind, unused_runit_die} = die_runit_i.tag;

  // Hold the response ports closed while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // A response waits for a read unit offered beside it, whose payload lookup
  // must come first
  assign die_rsp_ready_o = alive_q && !prog_done_full && !erase_done_full && !die_runit_valid_i &&
                           !stage_answer;

  // The shared completion stage takes the read units of one channel at a time.
  // Ready stays high while no unit is offered, so that it rises after reset as
  // every ready output does.
  assign die_runit_ready_o = alive_q && (!die_runit_valid_i || (runit_open && runit_grant_i));
  assign rsp_fire = die_rsp_valid_i && die_rsp_ready_o;
  assign runit_fire = die_runit_valid_i && die_runit_ready_o;
  assign rsp_route = pe_route_q[rsp_die];

  // Free the die's program slot on its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_busy_q <= '0;
    end else begin
      for (int d = 0; d < Dies; d++) begin
        if (stage_load && (stage_die_q == DieWidth'(d))) begin
          pe_busy_q[d] <= 1'b1;
        end else if (rsp_fire && (rsp_kind == KindProg) && (rsp_die == DieWidth'(d))) begin
          pe_busy_q[d] <= 1'b0;
        end
      end
    end
  end

  assign prog_done_push  = (rsp_fire && (rsp_kind == KindProg) && !rsp_route.erase) || stage_answer;
  assign erase_done_push = rsp_fire && (rsp_kind == KindProg) && rsp_route.erase;

  always_comb begin
    if (stage_answer) begin
      prog_done_entry = '{slot: ProgSlotWidth'(stage_entry.id), status: ProgCancelled};
    end else begin
      prog_done_entry = '{slot: ProgSlotWidth'(rsp_route.id), status: die_rsp_i.status};
    end
  end

  // Report a failed program of this channel
  assign fail_o = rsp_fire && (rsp_kind == KindProg) && !rsp_route.erase &&
                  (die_rsp_i.status == DieProgFail);
  assign fail_die_o = rsp_die;
  assign fail_block_o = rsp_route.block;
  assign fail_planes_o = rsp_route.plane_mask;

  // The response has no per-plane result, so a failed erase marks every plane
  assign erase_done_entry = '{
          tag: rsp_route.id,
          status: die_rsp_i.status,
          fail_mask: (die_rsp_i.status == DieOk) ? '0 : rsp_route.plane_mask
      };

  logic [$clog2(2 + 1)-1:0] unused_prog_count;
  logic [$clog2(2 + 1)-1:0] unused_erase_count;
  logic prog_done_empty;
  logic erase_done_empty;

  mw_fifo #(
      .T    (prog_done_t),
      .Depth(2)
  ) u_prog_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prog_done_push),
      .data_i (prog_done_entry),
      .pop_i  (prog_done_pop_i),
      .data_o (prog_done_o),
      .empty_o(prog_done_empty),
      .full_o (prog_done_full),
      .count_o(unused_prog_count)
  );

  mw_fifo #(
      .T    (erase_done_t),
      .Depth(2)
  ) u_erase_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (erase_done_push),
      .data_i (erase_done_entry),
      .pop_i  (erase_done_pop_i),
      .data_o (erase_done_o),
      .empty_o(erase_done_empty),
      .full_o (erase_done_full),
      .count_o(unused_erase_count)
  );

  assign prog_done_valid_o  = !prog_done_empty;
  assign erase_done_valid_o = !erase_done_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [2**DieTagWidth-1:0] tag_busy_q;
  logic [7:0] beats_owed_q;
  logic unit_pop;
  logic [Dies-1:0][ProgUnitCountWidth-1:0] fetch_owed_q;

  // Count the payload fetches that each die's READ still owes its unit beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_owed_q <= '0;
    end else begin
      for (int d = 0; d < Dies; d++) begin
        fetch_owed_q[d] <= fetch_owed_q[d] +
            ((hdr_fire && hdr_job_valid_q && hdr_job_q.read && (hdr_job_q.die == DieWidth'(d))) ?
             ProgUnitCountWidth'($countones(hdr_job_q.mask)) : '0) -
            ProgUnitCountWidth'(beat_read_gnt && (beat_read_die == DieWidth'(d)));
      end
    end
  end

  assign unit_pop = die_unit_valid_o && die_unit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q   <= '0;
      beats_owed_q <= '0;
    end else begin
      if (hdr_fire) begin
        tag_busy_q[die_req_o.tag] <= 1'b1;
      end
      if (rsp_fire) begin
        tag_busy_q[die_rsp_i.tag] <= 1'b0;
      end
      beats_owed_q <= beats_owed_q +
                      ((hdr_fire && die_req_o.count > 1) ? 8'(die_req_o.count - 1'b1) : 8'd0) -
                      8'(unit_pop);
    end
  end

  `MW_ASSERT_HANDSHAKE(a_req_handshake, die_req_valid_o, die_req_ready_i, die_req_o)
  `MW_ASSERT_HANDSHAKE(a_unit_handshake, die_unit_valid_o, die_unit_ready_i, die_unit_o)
  `MW_ASSERT_HANDSHAKE(a_rsp_handshake, die_rsp_valid_i, die_rsp_ready_o, die_rsp_i)
  `MW_ASSERT_HANDSHAKE(a_runit_handshake, die_runit_valid_i, die_runit_ready_o, die_runit_i)
  `MW_ASSERT(a_tag_no_reuse, !(hdr_fire && tag_busy_q[die_req_o.tag]))
  `MW_ASSERT(a_first_oob_free, !(slot_data_valid_i && slot_for_stage_q && first_oob_held))
  `MW_ASSERT(a_oob_on_programs, die_req_valid_o |-> (hdr_oob_q == (die_req_o.op == DieProgram)))
  `MW_ASSERT(a_rsp_tag_busy, !(rsp_fire && !tag_busy_q[die_rsp_i.tag]))
  `MW_ASSERT(a_pf_after_power_fail, !(pf_load && !pwr_fail_i))
  `MW_ASSERT(a_runit_tag_read,
             !(runit_fire && ((runit_kind != KindRead) || !tag_busy_q[die_runit_i.tag])))
  `MW_ASSERT(a_one_prog_per_die, !(stage_load && pe_busy_q[stage_die_q]))
  `MW_ASSERT(a_units_owed, !(unit_pop && (beats_owed_q == '0)))
  `MW_ASSERT(a_rsp_after_fetches,
             !(rsp_fire && (rsp_kind == KindRead) && (fetch_owed_q[rsp_die] != '0)))
  `MW_ASSERT(a_stage_behind_reads, !(stage_load && read_waiting))
  `MW_ASSERT(a_no_erase_after_power_fail, !(stage_load && stage_entry.erase && pwr_fail_i))
  `MW_ASSERT(a_answer_program, !(stage_answer && stage_entry.erase))
  `MW_ASSERT(a_pe_read_requested, !(pe_read_gnt_i && !pe_read_req_o))
  `MW_ASSERT_PAST(a_pe_payload_in_first_cycle, pe_read_valid_i == $past(stage_take))
  `MW_ASSERT(a_pe_payload_staged, !(pe_read_valid_i && !stage_valid_q))

  `MW_COVER(c_program_answered, stage_answer)
  `MW_COVER(c_read_beside_program, read_load && pe_busy_q[read_hdr.die])
  `MW_COVER(c_fill_blocks_program, stage_valid_q && stage_ready_q && read_waiting && !read_valid)

endmodule
