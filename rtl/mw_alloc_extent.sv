// Stripe extent of a member mask
module mw_alloc_extent
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth
) (
    input  logic [MaxMembers-1:0] mask_i,
    output logic [    KWidth-1:0] first_o,
    output logic [    KWidth-1:0] last_o
);

  logic [MaxDies-1:0] die_good;

  // Die program k = {die, ch}; member index = {ch, die, plane}
  always_comb begin
    for (int k = 0; k < MaxDies; k++) begin
      die_good[k] = mask_i[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b0}] ||
                    mask_i[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b1}];
    end
    first_o = '0;
    last_o  = '0;
    for (int k = MaxDies - 1; k >= 0; k--) begin
      if (die_good[k]) begin
        first_o = KWidth'(k);
      end
    end
    for (int k = 0; k < MaxDies; k++) begin
      if (die_good[k]) begin
        last_o = KWidth'(k);
      end
    end
  end

endmodule
