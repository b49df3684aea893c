// Superblock table

module mw_blk
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the partition ranges, table size and bucket shift are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  cnt_upd_t cnt_i,
    input  logic     cnt_valid_i,
    output logic     cnt_ready_o,

    input  sb_set_t [NumSetSources-1:0] set_i,
    input  logic    [NumSetSources-1:0] set_valid_i,
    output logic    [NumSetSources-1:0] set_ready_o,

    input  logic                          free_req_valid_i,
    input  logic                          free_req_part_i,
    output logic                          free_req_ready_o,
    output logic                          free_rsp_valid_o,
    output logic [SbWidth-1:0]            free_rsp_sb_o,
    output logic                          free_rsp_empty_o,
    output logic [        1:0][SbWidth:0] free_count_o,
    output logic [        1:0][SbWidth:0] usable_count_o,

    input  logic               victim_req_valid_i,
    input  logic               victim_req_part_i,
    output logic               victim_req_ready_o,
    output logic               victim_rsp_valid_o,
    output logic [SbWidth-1:0] victim_rsp_sb_o,
    output logic               victim_rsp_empty_o,

    input  logic                   scan_req_valid_i,
    input  logic     [SbWidth-1:0] scan_req_start_i,
    output logic                   scan_req_ready_o,
    output sb_scan_t               scan_o,
    output logic                   scan_valid_o,

    output logic               zero_valid_o,
    output logic [SbWidth-1:0] zero_sb_o,

    input  logic                    info_req_valid_i,
    input  logic      [SbWidth-1:0] info_req_sb_i,
    output logic                    info_rsp_valid_o,
    output sb_entry_t               info_rsp_o
);

  `include "mw_assert.svh"

  localparam int unsigned Banks = ScanWidth;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned Rows = MaxSuperblocks / Banks;
  localparam int unsigned RowWidth = SbWidth - BankWidth;
  localparam int unsigned ListDepth = 4;
  localparam int unsigned ListCountWidth = $clog2(ListDepth + 1);
  localparam int unsigned SetIdxWidth = $clog2(NumSetSources);
  localparam int unsigned NumSerial = NumSetSources + 2;
  localparam int unsigned SerialWidth = $clog2(NumSerial);
  localparam int unsigned SerialPop = NumSetSources;
  localparam int unsigned SerialVictim = NumSetSources + 1;

  // Fields touched by every count update
  typedef struct packed {
    logic [ValidCountWidth-1:0] count;
    sb_state_e                  state;
    logic                       part;
    logic                       listed;
  } hot_t;

  // Fields written by set only
  typedef struct packed {
    logic                       was_retiring;
    logic [ValidCountWidth-1:0] capacity;
    logic [EraseCountWidth-1:0] erase_count;
    logic [StreamWidth-1:0]     owner;
    logic [WriteSeqWidth-1:0]   close_seq;
  } cold_t;

  // Scan copy of the hot word
  typedef struct packed {
    logic [ValidCountWidth-1:0] count;
    sb_state_e                  state;
    logic                       part;
  } scan_t;

  localparam int unsigned HotWidth = $bits(hot_t);
  localparam int unsigned ScanCopyWidth = $bits(scan_t);
  localparam int unsigned ColdWidth = $bits(cold_t);

  function automatic logic [BucketWidth-1:0] bucket_of(input logic [ValidCountWidth-1:0] count,
                                                       input logic [4:0] shift);
    logic [ValidCountWidth-1:0] scaled;
    scaled = count >> shift;
    return (|scaled[ValidCountWidth-1:BucketWidth]) ? '1 : scaled[BucketWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Clear sweep after reset
  // ---------------------------------------------------------------------------

  // Every entry starts as BAD with no count and no list, so a set never
  // unlinks an entry that holds stale RAM contents.
  logic                sweep_q;
  logic [RowWidth-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == RowWidth'(Rows - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table RAMs
  // ---------------------------------------------------------------------------

  // Hot words have two copies: one for the count pipeline and set, one for
  // scan and info, so the scan never steals a count read.
  logic  [   Banks-1:0]               hot_we;
  logic  [RowWidth-1:0]               hot_waddr;
  hot_t                               hot_wdata;
  logic  [   Banks-1:0]               hot_r_re;
  logic  [RowWidth-1:0]               hot_r_raddr;
  hot_t  [   Banks-1:0]               hot_r_rdata;
  logic  [   Banks-1:0]               hot_s_re;
  logic  [   Banks-1:0][RowWidth-1:0] hot_s_raddr;
  scan_t [   Banks-1:0]               hot_s_rdata;
  logic  [   Banks-1:0]               cold_req;
  logic                               cold_we;
  logic  [   Banks-1:0][RowWidth-1:0] cold_addr;
  cold_t                              cold_wdata;
  cold_t [   Banks-1:0]               cold_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mw_ram_1r1w #(
        .Depth(Rows),
        .Width(HotWidth)
    ) u_hot_r (
        .clk_i  (clk_i),
        .we_i   (hot_we[b]),
        .waddr_i(hot_waddr),
        .wdata_i(hot_wdata),
        .re_i   (hot_r_re[b]),
        .raddr_i(hot_r_raddr),
        .rdata_o(hot_r_rdata[b])
    );

    mw_ram_1r1w #(
        .Depth(Rows),
        .Width(ScanCopyWidth)
    ) u_hot_s (
        .clk_i  (clk_i),
        .we_i   (hot_we[b]),
        .waddr_i(hot_waddr),
        .wdata_i(hot_wdata[HotWidth-1:1]),
        .re_i   (hot_s_re[b]),
        .raddr_i(hot_s_raddr[b]),
        .rdata_o(hot_s_rdata[b])
    );

    mw_ram_1p #(
        .Depth(Rows),
        .Width(ColdWidth)
    ) u_cold (
        .clk_i  (clk_i),
        .req_i  (cold_req[b]),
        .we_i   (cold_we),
        .addr_i (cold_addr[b]),
        .wdata_i(cold_wdata),
        .wmask_i({ColdWidth{1'b1}}),
        .rdata_o(cold_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Serialized operations: set, free pop, victim query
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OpIdle,
    OpDrain,
    OpRead,
    OpApply
  } op_state_e;

  op_state_e                   op_state_q;
  logic      [SerialWidth-1:0] op_sel_q;
  logic      [SerialWidth-1:0] op_rr_q;
  logic                        pend_q;
  logic      [  NumSerial-1:0] serial_valid;
  logic      [SerialWidth-1:0] serial_pick;
  logic                        serial_any;
  logic                        drained;
  logic                        op_is_set;
  logic      [SetIdxWidth-1:0] op_set_idx;
  sb_set_t                     op_set;

  assign serial_valid = {victim_req_valid_i, free_req_valid_i, set_valid_i};
  assign op_is_set    = (op_sel_q < SerialWidth'(NumSetSources));
  assign op_set_idx   = op_is_set ? op_sel_q[SetIdxWidth-1:0] : '0;
  assign op_set       = set_i[op_set_idx];

  // Pick the next requester round-robin
  always_comb begin
    serial_pick = op_rr_q;
    serial_any  = 1'b0;
    for (int k = NumSerial - 1; k >= 0; k--) begin
      logic [SerialWidth:0] candidate;
      candidate = {1'b0, op_rr_q} + (SerialWidth + 1)'(k);
      if (candidate >= (SerialWidth + 1)'(NumSerial)) begin
        candidate = candidate - (SerialWidth + 1)'(NumSerial);
      end
      if (serial_valid[candidate[SerialWidth-1:0]]) begin
        serial_pick = candidate[SerialWidth-1:0];
        serial_any  = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count pipeline
  // ---------------------------------------------------------------------------

  logic                               c1_valid_q;
  cnt_upd_t                           c1_q;
  logic                               c2_valid_q;
  logic         [        SbWidth-1:0] c2_sb_q;
  hot_t                               c2_old_q;
  logic         [ValidCountWidth-1:0] c2_count_q;
  logic                               c2_zero_q;
  logic                               last_valid_q;
  logic         [        SbWidth-1:0] last_sb_q;
  hot_t                               last_word_q;
  logic                               cnt_accept;
  hot_t                               c1_old;
  hot_t                               c1_new;
  logic                               c2_move;

  logic         [ ListCountWidth-1:0] list_count;
  logic                               list_push;
  blk_list_op_t                       list_push_op;
  logic                               list_busy;

  assign cnt_ready_o = !sweep_q && (op_state_q == OpIdle) && !pend_q &&
                       ({1'b0, list_count} + (ListCountWidth + 1)'(c1_valid_q) +
                        (ListCountWidth + 1)'(c2_valid_q) < (ListCountWidth + 1)'(ListDepth));
  assign cnt_accept = cnt_valid_i && cnt_ready_o;

  // Forward the word written last cycle, which the RAM read does not see yet
  always_comb begin
    c1_old = hot_r_rdata[c1_q.sb[BankWidth-1:0]];
    if (last_valid_q && (last_sb_q == c1_q.sb)) begin
      c1_old = last_word_q;
    end
    c1_new = c1_old;
    c1_new.count = c1_q.inc ? c1_old.count + 1'b1 : c1_old.count - 1'b1;
  end

  // Move a closed entry when its count crosses a bucket edge
  assign c2_move = c2_valid_q && (c2_old_q.state == SbClosed) && c2_old_q.listed && (bucket_of(
      c2_old_q.count, cfg_i.bucket_shift
  ) != bucket_of(
      c2_count_q, cfg_i.bucket_shift
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_q       <= '0;
      c2_valid_q <= 1'b0;
      c2_sb_q    <= '0;
      c2_old_q   <= '0;
      c2_count_q <= '0;
      c2_zero_q  <= 1'b0;
    end else begin
      c1_valid_q <= cnt_accept;
      if (cnt_accept) begin
        c1_q <= cnt_i;
      end
      c2_valid_q <= c1_valid_q;
      c2_zero_q  <= c1_valid_q && !c1_q.inc && (c1_old.count == ValidCountWidth'(1));
      if (c1_valid_q) begin
        c2_sb_q    <= c1_q.sb;
        c2_old_q   <= c1_old;
        c2_count_q <= c1_new.count;
      end
    end
  end

  assign zero_valid_o = c2_zero_q;
  assign zero_sb_o    = c2_sb_q;

  // ---------------------------------------------------------------------------
  // Set decode
  // ---------------------------------------------------------------------------

  hot_t set_old_hot;
  logic [EraseCountWidth-1:0] set_old_erase;
  hot_t set_new_hot;
  cold_t set_new_cold;
  logic set_remove;
  logic set_insert;
  blk_list_t set_target;

  always_comb begin
    logic in_meta;
    logic in_first;
    logic in_second;
    logic eligible;
    logic list_part;
    logic keeps_place;
    logic wants_list;

    set_old_hot = hot_r_rdata[op_set.sb[BankWidth-1:0]];
    if (last_valid_q && (last_sb_q == op_set.sb)) begin
      set_old_hot = last_word_q;
    end
    set_old_erase = cold_rdata[op_set.sb[BankWidth-1:0]].erase_count;

    // Take the partition from the ranges and keep the metadata range out of every list
    in_meta = (op_set.sb >= cfg_i.meta_sb_first) && (op_set.sb <= cfg_i.meta_sb_last);
    in_first  = cfg_i.part[0].enable && (op_set.sb >= cfg_i.part[0].sb_first) &&
                (op_set.sb <= cfg_i.part[0].sb_last);
    in_second = cfg_i.part[1].enable && (op_set.sb >= cfg_i.part[1].sb_first) &&
                (op_set.sb <= cfg_i.part[1].sb_last);
    eligible = !in_meta && (in_first || in_second);
    list_part = in_first ? 1'b0 : in_second ? 1'b1 : op_set.part;

    set_new_hot.state = op_set.state;
    set_new_hot.part = list_part;
    set_new_hot.count  = ((op_set.state == SbFree) || (op_set.state == SbBad)) ? '0 :
                         op_set.load ? op_set.count : set_old_hot.count;
    wants_list = eligible && ((op_set.state == SbFree) || (op_set.state == SbClosed));
    set_new_hot.listed = wants_list;

    keeps_place = set_old_hot.listed && wants_list && (set_old_hot.state == op_set.state) &&
                  (set_old_hot.part == list_part) && !op_set.load;
    set_remove = set_old_hot.listed && !keeps_place;
    set_insert = wants_list && !keeps_place;

    set_target.bucket_list = (op_set.state == SbClosed);
    set_target.part = list_part;
    set_target.bucket = bucket_of(set_new_hot.count, cfg_i.bucket_shift);

    // Mark VICTIM set over RETIRING. GC sets VICTIM without a record, so a table copy
    // must carry the RETIRING state for a mount to load.
    set_new_cold.was_retiring = (op_set.state == SbVictim) && (set_old_hot.state == SbRetiring);
    set_new_cold.capacity = op_set.capacity;
    set_new_cold.erase_count = op_set.load ? op_set.erase_count :
                               set_old_erase + EraseCountWidth'(op_set.bump_erase);
    set_new_cold.owner = op_set.owner;
    set_new_cold.close_seq = op_set.close_seq;
  end

  // ---------------------------------------------------------------------------
  // Serialized operation sequencer
  // ---------------------------------------------------------------------------

  logic               op_apply;
  logic               pop_apply;
  logic               victim_apply;
  logic               set_apply;
  logic               pop_part;
  logic               pop_empty;
  logic               victim_part;
  logic               victim_empty;
  logic [SbWidth-1:0] pop_head;
  logic [SbWidth-1:0] victim_head;

  assign drained      = !c1_valid_q && !c2_valid_q && (list_count == '0) && !list_busy;
  assign op_apply     = (op_state_q == OpApply);
  assign set_apply    = op_apply && op_is_set;
  assign pop_apply    = op_apply && (op_sel_q == SerialWidth'(SerialPop));
  assign victim_apply = op_apply && (op_sel_q == SerialWidth'(SerialVictim));
  assign pop_part     = free_req_part_i;
  assign victim_part  = victim_req_part_i;

  for (genvar s = 0; s < NumSetSources; s++) begin : g_set_ready
    assign set_ready_o[s] = set_apply && (op_sel_q == SerialWidth'(s));
  end
  assign free_req_ready_o   = pop_apply;
  assign victim_req_ready_o = victim_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_state_q         <= OpIdle;
      op_sel_q           <= '0;
      op_rr_q            <= '0;
      pend_q             <= 1'b0;
      free_rsp_valid_o   <= 1'b0;
      free_rsp_sb_o      <= '0;
      free_rsp_empty_o   <= 1'b0;
      victim_rsp_valid_o <= 1'b0;
      victim_rsp_sb_o    <= '0;
      victim_rsp_empty_o <= 1'b0;
    end else begin
      pend_q <= |serial_valid;

      unique case (op_state_q)
        OpIdle: begin
          if (!sweep_q && serial_any) begin
            op_sel_q   <= serial_pick;
            op_state_q <= OpDrain;
          end
        end
        OpDrain: begin
          if (drained) begin
            op_state_q <= op_is_set ? OpRead : OpApply;
          end
        end
        OpRead: begin
          op_state_q <= OpApply;
        end
        default: begin
          op_state_q <= OpIdle;
          op_rr_q    <= (op_sel_q == SerialWidth'(NumSerial - 1)) ? '0 : op_sel_q + 1'b1;
        end
      endcase

      free_rsp_valid_o <= pop_apply;
      if (pop_apply) begin
        free_rsp_sb_o    <= pop_head;
        free_rsp_empty_o <= pop_empty;
      end

      victim_rsp_valid_o <= victim_apply;
      if (victim_apply) begin
        victim_rsp_sb_o    <= victim_head;
        victim_rsp_empty_o <= victim_empty;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hot word writes and forwarding register
  // ---------------------------------------------------------------------------

  logic pop_write;

  assign pop_write = pop_apply && !pop_empty;

  always_comb begin
    hot_we    = '0;
    hot_waddr = c1_q.sb[SbWidth-1:BankWidth];
    hot_wdata = c1_new;
    if (sweep_q) begin
      hot_we    = '1;
      hot_waddr = sweep_row_q;
      hot_wdata = '{count: '0, state: SbBad, part: 1'b0, listed: 1'b0};
    end else if (c1_valid_q) begin
      hot_we[c1_q.sb[BankWidth-1:0]] = 1'b1;
    end else if (set_apply) begin
      hot_we[op_set.sb[BankWidth-1:0]] = 1'b1;
      hot_waddr = op_set.sb[SbWidth-1:BankWidth];
      hot_wdata = set_new_hot;
    end else if (pop_write) begin
      hot_we[pop_head[BankWidth-1:0]] = 1'b1;
      hot_waddr = pop_head[SbWidth-1:BankWidth];
      hot_wdata = '{count: '0, state: SbFree, part: pop_part, listed: 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_sb_q    <= '0;
      last_word_q  <= '0;
    end else begin
      last_valid_q <= !sweep_q && |hot_we;
      last_word_q  <= hot_wdata;
      last_sb_q    <= {hot_waddr, 2'b00};
      for (int b = 0; b < Banks; b++) begin
        if (hot_we[b]) begin
          last_sb_q <= {hot_waddr, BankWidth'(b)};
        end
      end
    end
  end

  // Read hot words for the count pipeline and for set
  always_comb begin
    hot_r_re    = '0;
    hot_r_raddr = cnt_i.sb[SbWidth-1:BankWidth];
    if (cnt_accept) begin
      hot_r_re[cnt_i.sb[BankWidth-1:0]] = 1'b1;
    end else if ((op_state_q == OpRead) && op_is_set) begin
      hot_r_re[op_set.sb[BankWidth-1:0]] = 1'b1;
      hot_r_raddr = op_set.sb[SbWidth-1:BankWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // List operations
  // ---------------------------------------------------------------------------

  assign list_push = c2_move || (set_apply && (set_remove || set_insert)) || pop_write;

  always_comb begin
    list_push_op = '0;
    if (c2_move) begin
      list_push_op.remove             = 1'b1;
      list_push_op.insert             = 1'b1;
      list_push_op.target.bucket_list = 1'b1;
      list_push_op.target.part        = c2_old_q.part;
      list_push_op.target.bucket      = bucket_of(c2_count_q, cfg_i.bucket_shift);
      list_push_op.from_bucket        = 1'b1;
      list_push_op.sb                 = c2_sb_q;
    end else if (set_apply) begin
      list_push_op.remove      = set_remove;
      list_push_op.insert      = set_insert;
      list_push_op.target      = set_target;
      list_push_op.from_bucket = (set_old_hot.state == SbClosed);
      list_push_op.sb          = op_set.sb;
    end else begin
      list_push_op.remove = 1'b1;
      list_push_op.sb     = pop_head;
    end
  end

  mw_blk_lists #(
      .Depth(ListDepth)
  ) u_lists (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_valid_i    (list_push),
      .op_i          (list_push_op),
      .count_o       (list_count),
      .busy_o        (list_busy),
      .free_part_i   (pop_part),
      .free_head_o   (pop_head),
      .free_empty_o  (pop_empty),
      .free_count_o  (free_count_o),
      .victim_part_i (victim_part),
      .victim_head_o (victim_head),
      .victim_empty_o(victim_empty)
  );

  // Usable superblocks of each partition
  // Count every entry that is neither BAD nor SET_ASIDE, by its partition field. The
  // sweep leaves every entry BAD, so the count restarts at zero with it, and format
  // and mount loads come through the set path like any other change.
  logic [1:0][SbWidth:0] usable_q;
  logic                  set_old_usable;
  logic                  set_new_usable;

  assign set_old_usable = (set_old_hot.state != SbBad) && (set_old_hot.state != SbSetAside);
  assign set_new_usable = (set_new_hot.state != SbBad) && (set_new_hot.state != SbSetAside);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q <= '0;
    end else if (sweep_q) begin
      usable_q <= '0;
    end else if (set_apply) begin
      for (int p = 0; p < 2; p++) begin
        usable_q[p] <= usable_q[p] +
                       (SbWidth + 1)'(set_new_usable && (set_new_hot.part == 1'(p))) -
                       (SbWidth + 1)'(set_old_usable && (set_old_hot.part == 1'(p)));
      end
    end
  end

  assign usable_count_o = usable_q;

  // ---------------------------------------------------------------------------
  // Scan and info reads
  // ---------------------------------------------------------------------------

  logic                             scan_active_q;
  logic [  SbWidth:0]               scan_base_q;
  logic [  SbWidth:0]               scan_end;
  logic                             scan_go;
  logic                             info_pend_q;
  logic [SbWidth-1:0]               info_sb_q;
  logic                             info_go;
  logic                             set_cold;
  logic                             read_scan_q;
  logic                             read_info_q;
  logic [SbWidth-1:0]               read_base_q;
  logic [  Banks-1:0][RowWidth-1:0] read_row_q;

  assign scan_end         = (cfg_i.blocks == '0) ? (SbWidth + 1)'(MaxSuperblocks) : cfg_i.blocks;

  // Set owns the cold RAM while it reads and writes it
  assign set_cold         = op_is_set && ((op_state_q == OpRead) || (op_state_q == OpApply));
  assign info_go          = !sweep_q && info_pend_q && !set_cold;
  assign scan_go          = !sweep_q && scan_active_q && !set_cold && !info_go;
  assign scan_req_ready_o = !sweep_q && !scan_active_q;

  always_comb begin
    hot_s_re    = '0;
    hot_s_raddr = '0;
    cold_req    = '0;
    cold_we     = 1'b0;
    cold_addr   = '0;
    cold_wdata  = set_new_cold;
    for (int b = 0; b < Banks; b++) begin
      logic [BankWidth-1:0] bank;
      bank = BankWidth'(b);
      // Entry base + j sits in bank (base + j) mod 4, one row further below the offset
      hot_s_raddr[b] = scan_base_q[SbWidth-1:BankWidth] +
                       RowWidth'(bank < scan_base_q[BankWidth-1:0]);
      cold_addr[b] = hot_s_raddr[b];
      if (sweep_q) begin
        cold_req[b]  = 1'b1;
        cold_addr[b] = sweep_row_q;
      end else if (set_cold) begin
        cold_req[b]  = (bank == op_set.sb[BankWidth-1:0]);
        cold_addr[b] = op_set.sb[SbWidth-1:BankWidth];
      end else if (info_go) begin
        hot_s_re[b]    = (bank == info_sb_q[BankWidth-1:0]);
        hot_s_raddr[b] = info_sb_q[SbWidth-1:BankWidth];
        cold_req[b]    = hot_s_re[b];
        cold_addr[b]   = info_sb_q[SbWidth-1:BankWidth];
      end else if (scan_go) begin
        hot_s_re[b] = 1'b1;
        cold_req[b] = 1'b1;
      end
    end
    if (sweep_q) begin
      cold_we    = 1'b1;
      cold_wdata = '0;
    end else if (set_apply) begin
      cold_we = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_base_q   <= '0;
      info_pend_q   <= 1'b0;
      info_sb_q     <= '0;
      read_scan_q   <= 1'b0;
      read_info_q   <= 1'b0;
      read_base_q   <= '0;
      read_row_q    <= '0;
    end else begin
      if (scan_req_valid_i && scan_req_ready_o) begin
        scan_base_q   <= {1'b0, scan_req_start_i};
        scan_active_q <= ({1'b0, scan_req_start_i} < scan_end);
      end else if (scan_go) begin
        scan_base_q <= scan_base_q + (SbWidth + 1)'(Banks);
        if (scan_base_q + (SbWidth + 1)'(Banks) >= scan_end) begin
          scan_active_q <= 1'b0;
        end
      end

      if (info_req_valid_i) begin
        info_pend_q <= 1'b1;
        info_sb_q   <= info_req_sb_i;
      end else if (info_go) begin
        info_pend_q <= 1'b0;
      end

      read_scan_q <= scan_go;
      read_info_q <= info_go;
      read_row_q  <= hot_s_raddr;
      if (scan_go) begin
        read_base_q <= scan_base_q[SbWidth-1:0];
      end else if (info_go) begin
        read_base_q <= info_sb_q;
      end
    end
  end

  // Assemble entries from both words
  function automatic sb_entry_t entry_of(input scan_t hot, input cold_t cold);
    sb_entry_t entry;
    entry.was_retiring = cold.was_retiring;
    entry.count        = hot.count;
    entry.capacity     = cold.capacity;
    entry.erase_count  = cold.erase_count;
    entry.state        = hot.state;
    entry.part         = hot.part;
    entry.owner        = cold.owner;
    entry.close_seq    = cold.close_seq;
    return entry;
  endfunction

  // A count or set may write the word in the cycle the scan or info read it, and
  // the RAM leaves that read undefined. Take the word from the forwarding register.
  scan_t [Banks-1:0] hot_s_word;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      hot_s_word[b] = hot_s_rdata[b];
      if (last_valid_q && (last_sb_q == {read_row_q[b], BankWidth'(b)})) begin
        hot_s_word[b] = last_word_q[HotWidth-1:1];
      end
    end
  end

  // Rotate the banks so entry j is base + j
  sb_scan_t scan_next;

  always_comb begin
    scan_next.base = read_base_q;
    for (int j = 0; j < Banks; j++) begin
      logic [BankWidth-1:0] bank;
      bank = read_base_q[BankWidth-1:0] + BankWidth'(j);
      scan_next.entry[j] = entry_of(hot_s_word[bank], cold_rdata[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_o     <= 1'b0;
      scan_o           <= '0;
      info_rsp_valid_o <= 1'b0;
      info_rsp_o       <= '0;
    end else begin
      scan_valid_o     <= read_scan_q;
      info_rsp_valid_o <= read_info_q;
      if (read_scan_q) begin
        scan_o <= scan_next;
      end
      if (read_info_q) begin
        info_rsp_o <= entry_of(hot_s_word[read_base_q[BankWidth-1:0]],
                               cold_rdata[read_base_q[BankWidth-1:0]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_count_no_underflow, c1_valid_q && !c1_q.inc |-> (c1_old.count != '0))
  `MW_ASSERT(a_count_no_overflow, c1_valid_q && c1_q.inc |-> (c1_old.count != '1))
  `MW_ASSERT(a_usable_bound, (usable_q[0] + usable_q[1]) <= (SbWidth + 1)'(MaxSuperblocks))
  `MW_ASSERT(a_count_live_state, c1_valid_q |-> (c1_old.state != SbFree) && (c1_old.state != SbBad))
  `MW_ASSERT(a_one_hot_writer, $onehot0({c1_valid_q, set_apply, pop_write}))
  `MW_ASSERT(a_info_single, info_req_valid_i |-> !info_pend_q || info_go)
  // A set holds the info read for two cycles at most, so the window always answers
  `MW_ASSERT_PAST(a_set_cold_short, set_cold |-> !$past(set_cold, 2), 2)
  `MW_ASSERT(a_serial_stable, (op_state_q != OpIdle) |-> serial_valid[op_sel_q])
  `MW_ASSERT_KNOWN(a_cnt_ready_known, cnt_ready_o)
  `MW_ASSERT_KNOWN(a_zero_known, zero_valid_o)
  `MW_ASSERT_KNOWN(a_scan_valid_known, scan_valid_o)
  `MW_COVER(c_bucket_move, c2_move)
  `MW_COVER(c_same_sb_back_to_back, c1_valid_q && last_valid_q && (last_sb_q == c1_q.sb))

endmodule
