// Journal space reservation

module mw_jrnl_space
  import mw_pkg::*;
#(
    parameter int unsigned RecordsPerUnit = 256,
    parameter int unsigned MaxUnitsOpen = 3,
    localparam int unsigned FillWidth = $clog2(RecordsPerUnit + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring occupancy
    input logic                 accept_i,
    input logic                 open_valid_i,
    input logic                 padding_i,
    input logic [FillWidth-1:0] fill_i,
    input logic [          2:0] used_units_i,

    // Appends
    input  logic [NumJrnlSources-1:0] valid_i,
    output logic [NumJrnlSources-1:0] valid_o,
    output logic [NumJrnlSources-1:0] offer_o,
    input  logic                      upd_append_i,
    output logic                      pad_ok_o,

    // Credits to the update pipeline
    output logic grant_o
);

  `include "mw_assert.svh"

  localparam int unsigned SpaceWidth = $clog2(RecordsPerUnit * MaxUnitsOpen + 1);
  localparam int unsigned ReservedWidth = $clog2(JrnlCreditMax + 1);

  logic [   SpaceWidth-1:0] space;
  logic [   SpaceWidth-1:0] closed_space;
  logic [ReservedWidth-1:0] reserved_q;
  logic [   SpaceWidth-1:0] reserved;
  logic                     other_ok;

  // Count the records that fit without a unit retiring
  assign closed_space = SpaceWidth'(RecordsPerUnit) * SpaceWidth'(3'(MaxUnitsOpen) - used_units_i);
  assign space = closed_space +
                 ((open_valid_i && !padding_i) ? SpaceWidth'(FillWidth'(RecordsPerUnit) - fill_i) : '0);
  assign reserved = SpaceWidth'(reserved_q);

  // Keep one record for a grant in the same cycle
  assign grant_o = accept_i && (space > reserved) && (reserved_q < ReservedWidth'(JrnlCreditMax));
  assign other_ok = (space > reserved + 1'b1);
  assign pad_ok_o = (closed_space > reserved);

  // Offer the other sources only above the reserved records
  always_comb begin
    offer_o = '1;
    for (int s = 0; s < NumJrnlSources; s++) begin
      if (s != JrnlSrcUpd) begin
        offer_o[s] = other_ok;
      end
    end
  end

  assign valid_o = valid_i & offer_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReservedWidth'(grant_o) - ReservedWidth'(upd_append_i);
    end
  end

  `MW_ASSERT(a_append_reserved, !(upd_append_i && (reserved_q == '0)))
  `MW_ASSERT(a_reserved_fits, accept_i |-> (reserved <= space))
  `MW_ASSERT(a_reserved_bound, reserved_q <= ReservedWidth'(JrnlCreditMax))

endmodule
