// Journal power-fail flush

module mw_jrnl_pf
  import mw_pkg::*;
#(
    parameter int unsigned RingUnits = 4,
    localparam int unsigned RingUnitWidth = $clog2(RingUnits),
    localparam int unsigned KWidth = DieIdWidth
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Reads the cell mode only
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic pwr_fail_i,
    output logic active_o,
    output logic done_o,

    // Journal ring
    input logic [    AddrWidth-1:0] ring_base_i,
    input logic                     ring_idle_i,
    input logic [RingUnitWidth-1:0] ring_tail_i,
    input logic [              2:0] ring_units_i,
    input logic [ JrnlSeqWidth-1:0] unit_first_i[RingUnits],

    // Spare superblock of the metadata stream and the write sequence
    input logic                     spare_valid_i,
    input logic [      SbWidth-1:0] spare_sb_i,
    input logic [   MaxMembers-1:0] spare_mask_i,
    input logic [WriteSeqWidth-1:0] write_seq_i,

    // Power-fail program towards the die scheduler
    output die_req_t                         req_o,
    output logic      [         ChWidth-1:0] req_ch_o,
    output logic                             req_valid_o,
    input  logic                             req_ready_i,
    input  logic      [ProgUnitIdxWidth-1:0] unit_index_i,
    output die_unit_t                        unit_o
);

  `include "mw_assert.svh"

  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);
  localparam int unsigned SeqUpperWidth = WriteSeqWidth - ProgUnitIdxWidth;

  typedef enum logic [2:0] {
    PfIdle,
    PfDrain,
    PfPick,
    PfSend,
    PfDone
  } pf_state_e;

  pf_state_e                     state_q;
  logic      [RingUnitWidth-1:0] tail_q;
  logic      [              2:0] units_q;
  logic      [      SbWidth-1:0] block_q;
  logic      [   MaxMembers-1:0] mask_q;
  logic      [       KWidth-1:0] k_q;
  logic      [    MaxPlanes-1:0] planes_q;
  logic      [WriteSeqWidth-1:0] seq_q;
  logic      [    AddrWidth-1:0] base_q;
  logic      [    AddrWidth-1:0] slot_addr        [RingUnits];
  logic      [SeqUpperWidth-1:0] seq_upper_next_q;

  logic      [       KWidth-1:0] first_k;
  logic      [    MaxPlanes-1:0] first_planes;
  logic                          launch;

  // Take the first good die of the spare superblock in stripe order, k = {die, ch}
  always_comb begin
    first_k = '0;
    for (int k = MaxDies - 1; k >= 0; k--) begin
      if (mask_q[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b0}] ||
          mask_q[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b1}]) begin
        first_k = KWidth'(k);
      end
    end
    first_planes = {
      mask_q[{first_k[ChWidth-1:0], first_k[KWidth-1:ChWidth], 1'b1}],
      mask_q[{first_k[ChWidth-1:0], first_k[KWidth-1:ChWidth], 1'b0}]
    };
  end

  // Start once every appended record sits in the DRAM ring and a spare superblock is known
  assign launch = (state_q == PfDrain) && ring_idle_i && ((ring_units_i == '0) || spare_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PfIdle;
    end else begin
      unique case (state_q)
        PfIdle: begin
          if (pwr_fail_i) begin
            state_q <= PfDrain;
          end
        end
        PfDrain: begin
          if (launch) begin
            state_q <= (ring_units_i == '0) ? PfDone : PfPick;
          end
        end
        PfPick: begin
          state_q <= PfSend;
        end
        PfSend: begin
          if (req_ready_i) begin
            state_q <= PfDone;
          end
        end
        default: state_q <= PfDone;
      endcase
    end
  end

  // Capture the program fields in every drain cycle
  // Only the state register waits for launch, which cfg_i reaches through the metadata
  // log's spare check. The fields keep the values of the last drain cycle, which are those
  // at launch. The die pick follows a cycle later from the captured mask, because behind
  // the spare check it misses the input budget.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q           <= '0;
      units_q          <= '0;
      block_q          <= '0;
      mask_q           <= '0;
      seq_q            <= '0;
      seq_upper_next_q <= '0;
      base_q           <= '0;
    end else if (state_q == PfDrain) begin
      tail_q           <= ring_tail_i;
      units_q          <= ring_units_i;
      block_q          <= spare_sb_i;
      mask_q           <= spare_mask_i;
      seq_q            <= write_seq_i;
      base_q           <= ring_base_i;

      // Add ahead of the program so the unit index meets only a mux
      seq_upper_next_q <= write_seq_i[WriteSeqWidth-1:ProgUnitIdxWidth] + 1'b1;
    end
  end

  // Pick the die and planes of the program
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q      <= '0;
      planes_q <= '0;
    end else if (state_q == PfPick) begin
      k_q      <= first_k;
      planes_q <= first_planes;
    end
  end

  // Place the ring units 4 KiB apart from the captured base
  // The adds follow base_q, so unit_index_i still meets only a mux.
  always_comb begin
    for (int r = 0; r < RingUnits; r++) begin
      slot_addr[r] = base_q + (AddrWidth'(r) << 12);
    end
  end

  assign active_o = pwr_fail_i || (state_q != PfIdle);
  assign done_o   = (state_q == PfDone);

  // ---------------------------------------------------------------------------
  // Program units: journal units in ring order, then pads
  // ---------------------------------------------------------------------------

  function automatic die_unit_t unit_at(input logic [ProgUnitIdxWidth-1:0] index);
    die_unit_t                      unit;
    logic      [ RingUnitWidth-1:0] slot;
    logic      [ProgUnitIdxWidth:0] seq_lower;
    logic      [ SeqUpperWidth-1:0] seq_upper;
    slot = tail_q + RingUnitWidth'(index);
    seq_lower = {1'b0, seq_q[ProgUnitIdxWidth-1:0]} + {1'b0, index};
    seq_upper = seq_lower[ProgUnitIdxWidth] ? seq_upper_next_q : seq_q[WriteSeqWidth-1:ProgUnitIdxWidth];
    unit = '0;
    unit.plane = (planes_q == 2'b11) ? index[UnitWidth] : planes_q[1];
    unit.unit = index[UnitWidth-1:0];
    unit.oob.seq = {seq_upper, seq_lower[ProgUnitIdxWidth-1:0]};
    if (3'(index) < units_q) begin
      unit.addr      = slot_addr[slot];
      unit.oob.kind  = OobJournal;
      unit.oob.index = 20'(slot);
      unit.oob.word  = unit_first_i[slot];
    end else begin
      // Pad units read the ring base; their data is never used
      unit.addr     = slot_addr[0];
      unit.oob.kind = OobPad;
      unit.oob.aux  = 16'(MetaStream);
    end
    return unit;
  endfunction

  always_comb begin
    req_o = '0;
    req_o.op = DieProgram;
    req_o.die = k_q[KWidth-1:ChWidth];
    req_o.plane_mask = planes_q;
    req_o.block = block_q;
    req_o.page = '0;
    req_o.cell_mode = cfg_i.cell_mode;
    req_o.pf = 1'b1;
    req_o.count      = (planes_q == 2'b11) ? ProgUnitCountWidth'(UnitsPerProgram) :
                                            ProgUnitCountWidth'(UnitsPerPlanePage);
    req_o.first = unit_at('0);
  end

  assign req_ch_o    = k_q[ChWidth-1:0];
  assign req_valid_o = (state_q == PfSend);
  assign unit_o      = unit_at(unit_index_i);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_req_handshake, req_valid_o, req_ready_i, req_o)
  `MW_ASSERT(a_units_fit, (state_q == PfSend) |-> (units_q <= 3'(UnitsPerPlanePage)))
  `MW_ASSERT(a_planes_known, (state_q == PfSend) |-> (planes_q != '0))
  `MW_ASSERT_PAST(a_sticky, $past(state_q != PfIdle) |-> (state_q != PfIdle))
  `MW_ASSERT(a_write_seq_frozen, (state_q == PfSend) |-> (write_seq_i == seq_q))

endmodule
