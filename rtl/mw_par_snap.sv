// Open-row snapshot for a rebuild

module mw_par_snap
  import mw_pkg::*;
#(
    localparam int unsigned BeatsPerUnit = UnitBytes / (ParDataWidth / 8),
    localparam int unsigned BeatWidth = $clog2(BeatsPerUnit),
    localparam int unsigned AccAddrWidth = AccWidth + UnitWidth + BeatWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Request of the reconstruction and its answer
    input  logic                    req_i,
    input  logic [  BlockWidth-1:0] block_i,
    input  logic [   PageWidth-1:0] page_i,
    input  logic [   UnitWidth-1:0] position_i,
    output logic                    done_o,
    output logic                    found_o,
    output logic [  MaxMembers-1:0] members_o,
    output oob_t                    oob_o,
    output logic                    beat_valid_o,
    output logic [   BeatWidth-1:0] beat_o,
    output logic [ParDataWidth-1:0] data_o,

    // Sources and closes of the accumulator engine
    input logic                   add_i,
    input logic [   AccWidth-1:0] add_acc_i,
    input logic [ BlockWidth-1:0] add_block_i,
    input logic [  PageWidth-1:0] add_page_i,
    input logic [MemberWidth-1:0] add_member_i,
    input logic [  UnitWidth-1:0] add_position_i,
    input logic                   close_i,
    input logic [   AccWidth-1:0] close_acc_i,

    // Accumulator activity the copy must wait for
    input logic source_idle_i,
    input logic merge_valid_i,
    input logic oob_write_i,
    input logic readout_read_i,
    input logic source_beat_i,
    input logic oob_read_i,

    // Accumulator and OOB sum reads
    output logic                          hold_o,
    output logic                          block_close_o,
    output logic                          read_o,
    output logic [      AccAddrWidth-1:0] read_addr_o,
    input  logic [      ParDataWidth-1:0] read_data_i,
    output logic                          oob_read_o,
    output logic [AccWidth+UnitWidth-1:0] oob_addr_o,
    input  oob_t                          oob_data_i
);

  `include "mw_assert.svh"

  typedef enum logic [2:0] {
    SnapIdle,
    SnapFind,
    SnapDrain,
    SnapRead,
    SnapFlush,
    SnapDone
  } snap_state_e;

  snap_state_e                         state_q;
  logic                                rows_found;
  logic        [         AccWidth-1:0] rows_acc;
  logic        [       MaxMembers-1:0] rows_members;
  logic        [UnitsPerPlanePage-1:0] rows_positions;
  logic        [         AccWidth-1:0] acc_q;
  logic        [          BeatWidth:0] count_q;
  logic                                oob_done_q;
  logic                                oob_inflight_q;
  logic                                empty_q;
  logic                                inflight_q;
  logic        [        BeatWidth-1:0] inflight_beat_q;

  mw_par_rows u_rows (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .add_i            (add_i),
      .add_acc_i        (add_acc_i),
      .add_block_i      (add_block_i),
      .add_page_i       (add_page_i),
      .add_member_i     (add_member_i),
      .add_position_i   (add_position_i),
      .close_i          (close_i),
      .close_acc_i      (close_acc_i),
      .find_block_i     (block_i),
      .find_page_i      (page_i),
      .found_o          (rows_found),
      .found_acc_o      (rows_acc),
      .found_members_o  (rows_members),
      .found_positions_o(rows_positions)
  );

  // No close starts from the request until the copy is done, so a found row stays put
  assign block_close_o = req_i || (state_q != SnapIdle);
  assign hold_o = (state_q == SnapDrain) || (state_q == SnapRead);

  // Copy the position beat by beat in cycles that the close readout leaves free
  assign read_o = (state_q == SnapRead) && (count_q != (BeatWidth + 1)'(BeatsPerUnit)) &&
                  !readout_read_i && !source_beat_i;
  assign read_addr_o = {acc_q, position_i, count_q[BeatWidth-1:0]};
  assign oob_read_o = (state_q == SnapRead) && !oob_done_q && !oob_read_i;
  assign oob_addr_o = {acc_q, position_i};
  assign done_o = (state_q == SnapDone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SnapIdle;
      acc_q           <= '0;
      count_q         <= '0;
      found_o         <= 1'b0;
      members_o       <= '0;
      oob_o           <= '0;
      oob_done_q      <= 1'b0;
      oob_inflight_q  <= 1'b0;
      empty_q         <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_beat_q <= '0;
      beat_valid_o    <= 1'b0;
      beat_o          <= '0;
      data_o          <= '0;
    end else begin
      inflight_q     <= read_o;
      oob_inflight_q <= oob_read_o;
      beat_valid_o   <= inflight_q;
      if (read_o) begin
        inflight_beat_q <= count_q[BeatWidth-1:0];
        count_q         <= count_q + 1'b1;
      end
      if (inflight_q) begin
        beat_o <= inflight_beat_q;
        data_o <= empty_q ? '0 : read_data_i;
      end
      if (oob_read_o) begin
        oob_done_q <= 1'b1;
      end
      if (oob_inflight_q) begin
        oob_o <= empty_q ? '0 : oob_data_i;
      end

      unique case (state_q)
        SnapIdle: begin
          if (req_i) begin
            state_q <= SnapFind;
          end
        end
        SnapFind: begin
          found_o <= rows_found;
          state_q <= rows_found ? SnapDrain : SnapDone;
        end
        SnapDrain: begin
          // Wait for the source in flight and its merge writes, then look again,
          // because a source that started meanwhile can have begun a new row there
          if (source_idle_i && !merge_valid_i && !oob_write_i) begin
            acc_q      <= rows_acc;
            found_o    <= rows_found;
            members_o  <= rows_members;
            empty_q    <= !rows_positions[position_i];
            count_q    <= '0;
            oob_done_q <= 1'b0;
            state_q    <= rows_found ? SnapRead : SnapDone;
          end
        end
        SnapRead: begin
          if ((count_q == (BeatWidth + 1)'(BeatsPerUnit)) && oob_done_q) begin
            state_q <= SnapFlush;
          end
        end
        SnapFlush: begin
          // Let the last beat and the OOB land before the answer
          if (!inflight_q && !beat_valid_o && !oob_inflight_q) begin
            state_q <= SnapDone;
          end
        end
        default: state_q <= SnapIdle;
      endcase
    end
  end

  `MW_ASSERT(a_snap_no_merge, (state_q == SnapRead) |-> !source_beat_i && !merge_valid_i)
  `MW_ASSERT(a_snap_row_kept, (state_q == SnapRead) |-> rows_found && (rows_acc == acc_q))
  `MW_ASSERT(a_snap_request_held, (state_q != SnapIdle) |-> req_i)
  `MW_COVER(c_snap_found, done_o && found_o)
  `MW_COVER(c_snap_waits_source, (state_q == SnapDrain) && !source_idle_i)
  `MW_COVER(c_snap_beside_readout, (state_q == SnapRead) && readout_read_i)

endmodule
