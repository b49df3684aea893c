// Die scheduler

module mw_die
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Reads
    input  rd_req_t  rd_req_i,
    input  logic     rd_req_valid_i,
    output logic     rd_req_ready_o,
    output rd_done_t rd_done_o,
    output logic     rd_done_valid_o,

    // GC reads, served behind host reads
    input  rd_req_t  gc_rd_req_i,
    input  logic     gc_rd_req_valid_i,
    output logic     gc_rd_req_ready_o,
    // Reconstruction: member reads, failed units and rebuilt units. The
    // completions share the rd_done_o payload.
    input  rd_req_t  par_rd_req_i,
    input  logic     par_rd_req_valid_i,
    output logic     par_rd_req_ready_o,
    output logic     par_done_valid_o,
    output logic     fail_valid_o,
    input  logic     fail_ready_i,
    input  rd_done_t rebuilt_i,
    input  logic     rebuilt_valid_i,

    // Programs
    input  prog_req_t  prog_i,
    input  logic       prog_valid_i,
    output logic       prog_ready_o,
    output prog_done_t prog_done_o,
    output logic       prog_done_valid_o,
    output slot_rd_t   slot_rd_o,
    output logic       slot_rd_valid_o,
    input  die_unit_t  slot_rd_data_i,

    // Erases
    input  erase_req_t  erase_i,
    input  logic        erase_valid_i,
    output logic        erase_ready_o,
    output erase_done_t erase_done_o,
    output logic        erase_done_valid_o,

    // Power-fail program
    input  die_req_t                         pf_req_i,
    input  logic      [         ChWidth-1:0] pf_ch_i,
    input  logic                             pf_valid_i,
    output logic                             pf_ready_o,
    output logic      [ProgUnitIdxWidth-1:0] pf_index_o,
    input  die_unit_t                        pf_unit_i,

    // Die-operation ports
    output die_req_t   [MaxChannels-1:0] die_req_o,
    output logic       [MaxChannels-1:0] die_req_valid_o,
    input  logic       [MaxChannels-1:0] die_req_ready_i,
    output die_unit_t  [MaxChannels-1:0] die_unit_o,
    output logic       [MaxChannels-1:0] die_unit_valid_o,
    input  logic       [MaxChannels-1:0] die_unit_ready_i,
    input  die_rsp_t   [MaxChannels-1:0] die_rsp_i,
    input  logic       [MaxChannels-1:0] die_rsp_valid_i,
    output logic       [MaxChannels-1:0] die_rsp_ready_o,
    input  die_runit_t [MaxChannels-1:0] die_runit_i,
    input  logic       [MaxChannels-1:0] die_runit_valid_i,
    output logic       [MaxChannels-1:0] die_runit_ready_o
);

  `include "mw_assert.svh"

  localparam int unsigned Channels = MaxChannels;
  localparam int unsigned FailSlots = 2;
  localparam int unsigned ProgDepth = 4;
  localparam int unsigned MetaDepth = 2;
  localparam int unsigned PeIndexWidth = $clog2(ProgDepth) + 1;
  localparam int unsigned PeAddrWidth = ChWidth + DieWidth + PeIndexWidth;

  typedef struct packed {
    logic [ChWidth-1:0]      ch;
    logic [DieWidth-1:0]     die;
    logic [PeIndexWidth-1:0] index;
  } pe_addr_t;

  // Block of a die whose program failed
  typedef struct packed {
    logic                  valid;
    logic [MaxPlanes-1:0]  planes;
    logic [BlockWidth-1:0] block;
  } failed_block_t;

  function automatic logic failed_match(input failed_block_t failed,
                                        input logic [BlockWidth-1:0] block,
                                        input logic [MaxPlanes-1:0] planes);
    return failed.valid && (failed.block == block) && ((failed.planes & planes) != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue
  // ---------------------------------------------------------------------------

  logic [Channels-1:0][MaxDiesPerCh-1:0] rd_full;
  logic [Channels-1:0][MaxDiesPerCh-1:0] gc_rd_full;
  logic [Channels-1:0] gc_rd_hold;
  logic gc_rd_fire;
  logic [Channels-1:0][MaxDiesPerCh-1:0] pe_full;
  logic [Channels-1:0][MaxDiesPerCh-1:0] meta_full;
  logic [Channels-1:0][MaxDiesPerCh-1:0] meta_held;
  logic rd_fire;
  logic same_die;
  logic erase_older_q;

  rd_req_t rd_push_req;

  // Give member reads of a rebuild the read port ahead of the host
  assign rd_req_ready_o = cfg_i.enable && !par_rd_req_valid_i &&
                          !rd_full[rd_req_i.ppa.ch][rd_req_i.ppa.die];
  assign par_rd_req_ready_o = cfg_i.enable && !rd_full[par_rd_req_i.ppa.ch][par_rd_req_i.ppa.die];
  assign rd_push_req = par_rd_req_valid_i ? par_rd_req_i : rd_req_i;
  assign rd_fire = (rd_req_valid_i && rd_req_ready_o) || (par_rd_req_valid_i && par_rd_req_ready_o);
  // A GC unit waits while its channel holds a GC unit staged beside a host unit
  assign gc_rd_req_ready_o = cfg_i.enable && !gc_rd_full[gc_rd_req_i.ppa.ch][gc_rd_req_i.ppa.die] &&
                             !gc_rd_hold[gc_rd_req_i.ppa.ch];
  assign gc_rd_fire = gc_rd_req_valid_i && gc_rd_req_ready_o;

  // Programs and erases enter through a register each, so that the queue
  // write enables depend on no request field. A full queue holds the register,
  // and the ready of that port, until it has room.
  prog_req_t prog_q;
  erase_req_t erase_q;
  logic prog_valid_q;
  logic erase_valid_q;
  logic prog_meta_q;
  logic erase_meta_q;
  logic prog_full;
  logic erase_full;
  logic prog_room;
  logic erase_room;
  logic prog_push;
  logic erase_push;
  logic prog_take;
  logic erase_take;
  logic prog_cancel_q;
  logic prog_accept_hit;
  logic prog_held_hit;

  assign prog_full = prog_meta_q ? meta_full[prog_q.ch][prog_q.die] :
                                   pe_full[prog_q.ch][prog_q.die];
  assign erase_full = erase_meta_q ? meta_full[erase_q.ch][erase_q.die] :
                                     pe_full[erase_q.ch][erase_q.die];

  // A program and an erase for one die leave their registers in the order they
  // were taken, the program first when taken together. Only a full queue that
  // the other one does not share lets the younger one pass. The program queue
  // RAM takes one entry a cycle, so of two with room the older goes first.
  assign prog_room = prog_valid_q && !prog_full;
  assign erase_room = erase_valid_q && !erase_full;
  assign same_die = prog_valid_q && erase_valid_q && (prog_q.ch == erase_q.ch) &&
                    (prog_q.die == erase_q.die) &&
                    ((prog_meta_q == erase_meta_q) || (prog_room && erase_room));
  assign prog_push = prog_room && !(erase_older_q && (same_die || erase_room));
  assign erase_push = erase_room && !(same_die && !erase_older_q) && !prog_push;

  assign prog_ready_o = cfg_i.enable && (!prog_valid_q || prog_push);
  assign erase_ready_o = cfg_i.enable && (!erase_valid_q || erase_push);
  assign prog_take = prog_valid_i && prog_ready_o;
  assign erase_take = erase_valid_i && erase_ready_o;

  // Hold back a die's data operations while a metadata operation for it waits
  // in an input register with its queue empty, so that an operation taken
  // before the die frees goes first
  always_comb begin
    meta_held = '0;
    if (prog_valid_q && prog_meta_q) begin
      meta_held[prog_q.ch][prog_q.die] = 1'b1;
    end
    if (erase_valid_q && erase_meta_q) begin
      meta_held[erase_q.ch][erase_q.die] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prog_take) begin
      prog_q      <= prog_i;
      prog_meta_q <= (prog_i.block >= cfg_i.meta_sb_first) && (prog_i.block <= cfg_i.meta_sb_last);
    end
    if (erase_take) begin
      erase_q <= erase_i;
      erase_meta_q <= (erase_i.block >= cfg_i.meta_sb_first) &&
                      (erase_i.block <= cfg_i.meta_sb_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Program failures: the last FailSlots data blocks and the last metadata
  // block of each die
  // ---------------------------------------------------------------------------

  // A failed block is never programmed again once its superblock has left the
  // stream, so an entry is only ever replaced, never cleared. Programs already
  // queued are marked in their queues when the failure returns, programs taken
  // later are checked here.
  //
  // Metadata failures keep an entry of their own that data failures never
  // replace. A later metadata failure of the die in another block comes from a
  // later metadata superblock, so every program of the earlier block has passed
  // this scheduler by then, and one entry a die is enough.
  logic [Channels-1:0] fail;
  logic [Channels-1:0][DieWidth-1:0] fail_die;
  logic [Channels-1:0][BlockWidth-1:0] fail_block;
  logic [Channels-1:0][MaxPlanes-1:0] fail_planes;
  logic [Channels-1:0] fail_meta;
  failed_block_t [Channels-1:0][MaxDiesPerCh-1:0][FailSlots-1:0] failed_q;
  logic [Channels-1:0][MaxDiesPerCh-1:0][$clog2(FailSlots)-1:0] failed_next_q;
  failed_block_t [Channels-1:0][MaxDiesPerCh-1:0] meta_failed_q;

  logic [Channels-1:0][MaxPlanes-1:0] meta_planes_kept;

  for (genvar c = 0; c < Channels; c++) begin : g_fail_meta
    assign fail_meta[c] = (fail_block[c] >= cfg_i.meta_sb_first) &&
                          (fail_block[c] <= cfg_i.meta_sb_last);

    // Keep the planes of an earlier failure in the same block
    assign meta_planes_kept[c] = (meta_failed_q[c][fail_die[c]].valid &&
                                  (meta_failed_q[c][fail_die[c]].block == fail_block[c])) ?
                                 meta_failed_q[c][fail_die[c]].planes : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q      <= '0;
      failed_next_q <= '0;
      meta_failed_q <= '0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (fail[c] && fail_meta[c]) begin
          meta_failed_q[c][fail_die[c]] <= '{
              valid: 1'b1,
              planes: fail_planes[c] | meta_planes_kept[c],
              block: fail_block[c]
          };
        end else if (fail[c]) begin
          failed_q[c][fail_die[c]][failed_next_q[c][fail_die[c]]] <= '{
              valid: 1'b1,
              planes: fail_planes[c],
              block: fail_block[c]
          };
          failed_next_q[c][fail_die[c]] <= failed_next_q[c][fail_die[c]] + 1'b1;
        end
      end
    end
  end

  // Match a program as it is taken, and while it waits in its register
  always_comb begin
    prog_accept_hit =
        failed_match(meta_failed_q[prog_i.ch][prog_i.die], prog_i.block, prog_i.plane_mask);
    for (int f = 0; f < FailSlots; f++) begin
      if (failed_match(failed_q[prog_i.ch][prog_i.die][f], prog_i.block, prog_i.plane_mask)) begin
        prog_accept_hit = 1'b1;
      end
    end
    if (fail[prog_i.ch] && (fail_die[prog_i.ch] == prog_i.die) && failed_match(
            '{valid: 1'b1, planes: fail_planes[prog_i.ch], block: fail_block[prog_i.ch]},
            prog_i.block,
            prog_i.plane_mask
        )) begin
      prog_accept_hit = 1'b1;
    end
  end

  assign prog_held_hit = fail[prog_q.ch] && (fail_die[prog_q.ch] == prog_q.die) && failed_match(
      '{valid: 1'b1, planes: fail_planes[prog_q.ch], block: fail_block[prog_q.ch]},
      prog_q.block,
      prog_q.plane_mask
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_cancel_q <= 1'b0;
    end else if (prog_take) begin
      prog_cancel_q <= prog_accept_hit;
    end else if (prog_held_hit) begin
      prog_cancel_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q  <= 1'b0;
      erase_valid_q <= 1'b0;
      erase_older_q <= 1'b0;
    end else begin
      if (prog_take) begin
        prog_valid_q <= 1'b1;
      end else if (prog_push) begin
        prog_valid_q <= 1'b0;
      end
      if (erase_take) begin
        erase_valid_q <= 1'b1;
      end else if (erase_push) begin
        erase_valid_q <= 1'b0;
      end
      if (erase_valid_q && !erase_push) begin
        erase_older_q <= erase_older_q || !prog_valid_q || prog_push;
      end else begin
        erase_older_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Program queue RAM: slot or tag, page, cell mode and count of every queued
  // program and erase, at the index of its key in the channel
  // ---------------------------------------------------------------------------

  logic [Channels-1:0][PeIndexWidth-1:0] prog_index;
  logic [Channels-1:0][PeIndexWidth-1:0] erase_index;
  logic [Channels-1:0] pe_read_req;
  logic [Channels-1:0][DieWidth-1:0] pe_read_die;
  logic [Channels-1:0][PeIndexWidth-1:0] pe_read_index;
  logic [Channels-1:0] pe_read_gnt;
  logic [ChWidth-1:0] pe_read_pick;
  logic pe_read_any;
  logic pe_data_valid_q;
  logic [ChWidth-1:0] pe_data_ch_q;
  logic pe_we;
  pe_addr_t pe_waddr;
  die_pe_payload_t pe_wdata;
  pe_addr_t pe_raddr;
  die_pe_payload_t pe_rdata;

  assign pe_we = prog_push || erase_push;

  always_comb begin
    if (prog_push) begin
      pe_waddr = '{ch: prog_q.ch, die: prog_q.die, index: prog_index[prog_q.ch]};
      pe_wdata = '{
          id: OpTagWidth'(prog_q.slot),
          plane_mask: prog_q.plane_mask,
          block: prog_q.block,
          page: prog_q.page,
          cell_mode: prog_q.cell_mode,
          count: prog_q.count
      };
    end else begin
      pe_waddr = '{ch: erase_q.ch, die: erase_q.die, index: erase_index[erase_q.ch]};
      pe_wdata = '{
          id: erase_q.tag,
          plane_mask: erase_q.plane_mask,
          block: erase_q.block,
          page: '0,
          cell_mode: cfg_i.cell_mode,
          count: '0
      };
    end
  end

  mw_die_rr #(
      .Count(Channels)
  ) u_pe_read_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pe_read_req),
      .advance_i(pe_read_any),
      .any_o    (pe_read_any),
      .pick_o   (pe_read_pick)
  );

  assign pe_raddr = '{
          ch: pe_read_pick,
          die: pe_read_die[pe_read_pick],
          index: pe_read_index[pe_read_pick]
      };

  always_comb begin
    pe_read_gnt = '0;
    pe_read_gnt[pe_read_pick] = pe_read_any;
  end

  mw_ram_1r1w #(
      .Depth(2 ** PeAddrWidth),
      .Width($bits(die_pe_payload_t))
  ) u_pe_ram (
      .clk_i  (clk_i),
      .we_i   (pe_we),
      .waddr_i(pe_waddr),
      .wdata_i(pe_wdata),
      .re_i   (pe_read_any),
      .raddr_i(pe_raddr),
      .rdata_o(pe_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_data_valid_q <= 1'b0;
      pe_data_ch_q    <= '0;
    end else begin
      pe_data_valid_q <= pe_read_any;
      if (pe_read_any) begin
        pe_data_ch_q <= pe_read_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot RAM port, shared round-robin by the channels
  // ---------------------------------------------------------------------------

  logic [Channels-1:0] slot_request;
  slot_rd_t [Channels-1:0] slot_request_rd;
  logic [Channels-1:0] slot_gnt;
  logic [ChWidth-1:0] slot_pick;
  logic slot_data_valid_q;
  logic [ChWidth-1:0] slot_data_ch_q;

  mw_die_rr #(
      .Count(Channels)
  ) u_slot_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(slot_request),
      .advance_i(slot_rd_valid_o),
      .any_o    (slot_rd_valid_o),
      .pick_o   (slot_pick)
  );

  assign slot_rd_o = slot_request_rd[slot_pick];

  always_comb begin
    slot_gnt = '0;
    slot_gnt[slot_pick] = slot_rd_valid_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_data_valid_q <= 1'b0;
      slot_data_ch_q    <= '0;
    end else begin
      slot_data_valid_q <= slot_rd_valid_o;
      if (slot_rd_valid_o) begin
        slot_data_ch_q <= slot_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------

  logic [Channels-1:0] runit_grant;
  logic [Channels-1:0] done_final;
  die_rd_result_t [Channels-1:0] done_result;
  die_rd_unit_t [Channels-1:0] done_payload;
  logic [Channels-1:0] prog_done_valid;
  prog_done_t [Channels-1:0] prog_done;
  logic [Channels-1:0] prog_done_pop;
  logic [Channels-1:0] erase_done_valid;
  erase_done_t [Channels-1:0] erase_done;
  logic [Channels-1:0] erase_done_pop;
  logic [Channels-1:0] pf_ready;
  logic [Channels-1:0][ProgUnitIdxWidth-1:0] pf_index;

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    mw_die_chan #(
        .ProgDepth(ProgDepth),
        .MetaDepth(MetaDepth)
    ) u_chan (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ch_i              (ChWidth'(c)),
        .retry_max_i       (cfg_i.retry_max),
        .cell_mode_i       (cfg_i.cell_mode),
        .pwr_fail_i        (pwr_fail_i),
        .rd_push_i         (rd_fire && (rd_push_req.ppa.ch == ChWidth'(c))),
        .rd_push_req_i     (rd_push_req),
        .rd_full_o         (rd_full[c]),
        .gc_rd_push_i      (gc_rd_fire && (gc_rd_req_i.ppa.ch == ChWidth'(c))),
        .gc_rd_push_req_i  (gc_rd_req_i),
        .gc_rd_full_o      (gc_rd_full[c]),
        .gc_rd_hold_o      (gc_rd_hold[c]),
        .prog_push_i       (prog_push && (prog_q.ch == ChWidth'(c))),
        .prog_push_req_i   (prog_q),
        .prog_push_cancel_i(prog_cancel_q || prog_held_hit),
        .fail_o            (fail[c]),
        .fail_die_o        (fail_die[c]),
        .fail_block_o      (fail_block[c]),
        .fail_planes_o     (fail_planes[c]),
        .erase_push_i      (erase_push && (erase_q.ch == ChWidth'(c))),
        .erase_push_req_i  (erase_q),
        .pe_full_o         (pe_full[c]),
        .prog_meta_i       (prog_meta_q),
        .erase_meta_i      (erase_meta_q),
        .meta_full_o       (meta_full[c]),
        .meta_held_i       (meta_held[c]),
        .prog_index_o      (prog_index[c]),
        .erase_index_o     (erase_index[c]),
        .pe_read_req_o     (pe_read_req[c]),
        .pe_read_die_o     (pe_read_die[c]),
        .pe_read_index_o   (pe_read_index[c]),
        .pe_read_gnt_i     (pe_read_gnt[c]),
        .pe_read_valid_i   (pe_data_valid_q && (pe_data_ch_q == ChWidth'(c))),
        .pe_read_data_i    (pe_rdata),
        .slot_req_valid_o  (slot_request[c]),
        .slot_req_o        (slot_request_rd[c]),
        .slot_gnt_i        (slot_gnt[c]),
        .slot_data_valid_i (slot_data_valid_q && (slot_data_ch_q == ChWidth'(c))),
        .slot_data_i       (slot_rd_data_i),
        .pf_valid_i        (pf_valid_i && (pf_ch_i == ChWidth'(c))),
        .pf_req_i          (pf_req_i),
        .pf_ready_o        (pf_ready[c]),
        .pf_index_o        (pf_index[c]),
        .pf_unit_i         (pf_unit_i),
        .die_req_o         (die_req_o[c]),
        .die_req_valid_o   (die_req_valid_o[c]),
        .die_req_ready_i   (die_req_ready_i[c]),
        .die_unit_o        (die_unit_o[c]),
        .die_unit_valid_o  (die_unit_valid_o[c]),
        .die_unit_ready_i  (die_unit_ready_i[c]),
        .die_rsp_i         (die_rsp_i[c]),
        .die_rsp_valid_i   (die_rsp_valid_i[c]),
        .die_rsp_ready_o   (die_rsp_ready_o[c]),
        .die_runit_i       (die_runit_i[c]),
        .die_runit_valid_i (die_runit_valid_i[c]),
        .die_runit_ready_o (die_runit_ready_o[c]),
        .runit_grant_i     (runit_grant[c]),
        .done_final_o      (done_final[c]),
        .done_result_o     (done_result[c]),
        .done_payload_o    (done_payload[c]),
        .prog_done_valid_o (prog_done_valid[c]),
        .prog_done_o       (prog_done[c]),
        .prog_done_pop_i   (prog_done_pop[c]),
        .erase_done_valid_o(erase_done_valid[c]),
        .erase_done_o      (erase_done[c]),
        .erase_done_pop_i  (erase_done_pop[c])
    );
  end

  // Only the channel streaming the power-fail program drives its index
  always_comb begin
    pf_index_o = '0;
    for (int c = 0; c < Channels; c++) begin
      pf_index_o = pf_index_o | pf_index[c];
    end
  end

  assign pf_ready_o = |pf_ready;

  // ---------------------------------------------------------------------------
  // Read completions: the read units of one channel at a time, each looked up
  // in its channel's payload RAM as it is taken
  // ---------------------------------------------------------------------------

  logic [Channels-1:0] runit_fire;
  logic [ChWidth-1:0] runit_ch_q;
  logic runit_hold;
  logic runit_move;
  logic runit_next_any;
  logic [ChWidth-1:0] runit_next;
  logic result_valid_q;
  logic [ChWidth-1:0] result_ch_q;
  die_rd_result_t result_q;
  rd_done_t result_entry;
  rd_done_t park_q;
  logic park_valid_q;
  logic park_push;
  logic park_pop;

  assign runit_fire = die_runit_valid_i & die_runit_ready_o;

  // Keep the grant on a channel until it gives the unit it offers
  assign runit_hold = die_runit_valid_i[runit_ch_q] && (runit_fire == '0);
  assign runit_move = runit_next_any && !runit_hold;

  mw_die_rr #(
      .Count(Channels)
  ) u_runit_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(die_runit_valid_i & ~runit_fire),
      .advance_i(runit_move),
      .any_o    (runit_next_any),
      .pick_o   (runit_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runit_ch_q <= '0;
    end else if (runit_move) begin
      runit_ch_q <= runit_next;
    end
  end

  // Take a unit only while nothing is parked and the completion in flight
  // does not meet a rebuilt unit. One park register then holds every completion
  // that a rebuilt unit delays.
  always_comb begin
    runit_grant = '0;
    runit_grant[runit_ch_q] = !park_valid_q && !(result_valid_q && rebuilt_valid_i);
  end

  // Capture the granted channel's unit in every cycle. The register is read
  // only behind result_valid_q, and an enable from the grant would drive
  // every bit of it through the read-unit handshakes.
  always_ff @(posedge clk_i) begin
    result_q    <= done_result[runit_ch_q];
    result_ch_q <= runit_ch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= (runit_fire & done_final) != '0;
    end
  end

  always_comb begin
    result_entry = '{
        src: done_payload[result_ch_q].src,
        tag: done_payload[result_ch_q].tag,
        ppa: result_q.ppa,
        err: result_q.err,
        oob: result_q.oob,
        addr: done_payload[result_ch_q].addr
    };
  end

  // Park a completion that meets a rebuilt unit or an older parked one
  assign park_push = result_valid_q && (rebuilt_valid_i || park_valid_q);
  assign park_pop  = !rebuilt_valid_i && park_valid_q;

  always_ff @(posedge clk_i) begin
    if (park_push) begin
      park_q <= result_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
    end else begin
      park_valid_q <= park_push || (park_valid_q && !park_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Program and erase completions, one per cycle and port, round-robin over
  // channels
  // ---------------------------------------------------------------------------

  logic [ChWidth-1:0] prog_done_pick;
  logic [ChWidth-1:0] erase_done_pick;
  logic rd_done_stage_q;
  logic rd_done_rebuilt_q;
  logic rd_done_member;
  logic rd_done_failed;
  logic prog_done_any;
  logic erase_done_any;

  mw_die_rr #(
      .Count(Channels)
  ) u_prog_done_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(prog_done_valid),
      .advance_i(prog_done_any),
      .any_o    (prog_done_any),
      .pick_o   (prog_done_pick)
  );

  mw_die_rr #(
      .Count(Channels)
  ) u_erase_done_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(erase_done_valid),
      .advance_i(erase_done_any),
      .any_o    (erase_done_any),
      .pick_o   (erase_done_pick)
  );

  always_comb begin
    prog_done_pop = '0;
    erase_done_pop = '0;
    prog_done_pop[prog_done_pick] = prog_done_any;
    erase_done_pop[erase_done_pick] = erase_done_any;
  end

  // A rebuilt unit takes the output stage, and read completions wait that cycle
  always_ff @(posedge clk_i) begin
    if (rebuilt_valid_i) begin
      rd_done_o <= rebuilt_i;
    end else if (park_valid_q) begin
      rd_done_o <= park_q;
    end else begin
      rd_done_o <= result_entry;
    end
    prog_done_o  <= prog_done[prog_done_pick];
    erase_done_o <= erase_done[erase_done_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_done_stage_q    <= 1'b0;
      rd_done_rebuilt_q  <= 1'b0;
      prog_done_valid_o  <= 1'b0;
      erase_done_valid_o <= 1'b0;
    end else begin
      rd_done_stage_q    <= rebuilt_valid_i || result_valid_q || park_valid_q;
      rd_done_rebuilt_q  <= rebuilt_valid_i;
      prog_done_valid_o  <= prog_done_any;
      erase_done_valid_o <= erase_done_any;
    end
  end

  // Route the output stage: member reads to parity, failed host and GC units to
  // reconstruction while it has room, everything else to the requester
  assign rd_done_member = !rd_done_rebuilt_q && (rd_done_o.src == RdSrcPar);
  assign rd_done_failed = !rd_done_rebuilt_q && rd_done_o.err &&
                          (rd_done_o.src inside {RdSrcHost, RdSrcGc});
  assign par_done_valid_o = rd_done_stage_q && rd_done_member;
  assign fail_valid_o = rd_done_stage_q && rd_done_failed && fail_ready_i;
  assign rd_done_valid_o = rd_done_stage_q && !rd_done_member && !fail_valid_o;

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_req_handshake, rd_req_valid_i, rd_req_ready_o, rd_req_i)
  `MW_ASSERT_HANDSHAKE(a_gc_rd_req_handshake, gc_rd_req_valid_i, gc_rd_req_ready_o, gc_rd_req_i)
  `MW_ASSERT(a_gc_rd_source, gc_rd_req_valid_i |-> (gc_rd_req_i.src inside {RdSrcGc, RdSrcMount}))
  `MW_ASSERT(a_host_rd_source, rd_req_valid_i |-> (rd_req_i.src != RdSrcGc))
  `MW_ASSERT_HANDSHAKE(a_par_rd_req_handshake, par_rd_req_valid_i, par_rd_req_ready_o, par_rd_req_i)
  `MW_ASSERT(a_par_rd_src, par_rd_req_valid_i |-> (par_rd_req_i.src == RdSrcPar))
  `MW_ASSERT(a_host_rd_src, rd_req_valid_i |-> (rd_req_i.src != RdSrcPar))
  `MW_ASSERT_HANDSHAKE(a_prog_handshake, prog_valid_i, prog_ready_o, prog_i)
  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_i, erase_ready_o, erase_i)
  `MW_ASSERT(
      a_prog_count,
      !(prog_take && ((prog_i.count == '0) || (prog_i.count > ProgUnitCountWidth'(UnitsPerProgram)))))
  `MW_ASSERT(a_slot_one_grant, $onehot0(slot_gnt))
  `MW_ASSERT(a_one_runit, $onehot0(runit_fire))
  `MW_ASSERT(a_park_room, !(park_push && park_valid_q && !park_pop))
  `MW_COVER(c_park, park_push)
  `MW_ASSERT(a_one_queue_write, !(prog_push && erase_push))
  `MW_ASSERT(a_pe_ram_collision, !(pe_we && pe_read_any && (pe_waddr == pe_raddr)))
  `MW_COVER(c_gc_waits_for_host, gc_rd_req_valid_i && gc_rd_hold[gc_rd_req_i.ppa.ch])
  `MW_ASSERT_HANDSHAKE(a_pf_handshake, pf_valid_i, pf_ready_o, pf_req_i)
  `MW_ASSERT_KNOWN(a_rd_done_known, rd_done_valid_o)
  `MW_ASSERT_KNOWN(a_die_req_valid_known, die_req_valid_o)

  // An ERASE header may leave after the warning only if it was already held on
  // its port before the warning
  logic [Channels-1:0] hdr_held_q;
  logic pwr_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_held_q <= '0;
      pwr_fail_q <= 1'b0;
    end else begin
      hdr_held_q <= die_req_valid_o & ~die_req_ready_i;
      pwr_fail_q <= pwr_fail_i;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_port_assert
    logic failed_block;

    always_comb begin
      failed_block = failed_match(meta_failed_q[c][die_req_o[c].die], die_req_o[c].block,
                                  die_req_o[c].plane_mask);
      for (int f = 0; f < FailSlots; f++) begin
        if (failed_match(
                failed_q[c][die_req_o[c].die][f], die_req_o[c].block, die_req_o[c].plane_mask
            )) begin
          failed_block = 1'b1;
        end
      end
    end

    `MW_ASSERT(
        a_no_erase_after_power_fail,
        !(pwr_fail_q && die_req_valid_o[c] && (die_req_o[c].op == DieErase) && !hdr_held_q[c]))
    `MW_ASSERT(a_no_program_to_failed_block,
               !(die_req_valid_o[c] && die_req_ready_i[c] && (die_req_o[c].op == DieProgram) &&
                 !die_req_o[c].pf && failed_block))
  end

endmodule
