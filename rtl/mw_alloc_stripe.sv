// Allocator stripe position

module mw_alloc_stripe
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth
) (
    input logic [NumStreams-1:0][MaxMembers-1:0] mask_i,
    input logic [NumStreams-1:0][    KWidth-1:0] k_i,
    input logic [NumStreams-1:0][    KWidth-1:0] last_i,

    output logic [NumStreams-1:0][         MaxPlanes-1:0] planes_o,
    output logic [NumStreams-1:0]                         is_last_o,
    output logic [NumStreams-1:0][ProgUnitCountWidth-1:0] cap_o,
    output logic [NumStreams-1:0][            KWidth-1:0] next_k_o,
    output logic [NumStreams-1:0][         MaxPlanes-1:0] next_planes_o
);

  function automatic logic [MaxPlanes-1:0] planes_at(input logic [MaxMembers-1:0] mask,
                                                     input logic [KWidth-1:0] k);
    return {
      mask[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b1}],
      mask[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'b0}]
    };
  endfunction

  function automatic logic [MaxDies-1:0] dies_of(input logic [MaxMembers-1:0] mask);
    logic [MaxDies-1:0] dies;
    for (int k = 0; k < MaxDies; k++) begin
      dies[k] = |planes_at(mask, KWidth'(k));
    end
    return dies;
  endfunction

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      logic [ProgUnitCountWidth-1:0] total;
      logic [MaxDies-1:0] dies_above;
      planes_o[s] = planes_at(mask_i[s], k_i[s]);
      is_last_o[s] = (k_i[s] == last_i[s]);
      total = (planes_o[s] == 2'b11) ? ProgUnitCountWidth'(UnitsPerProgram) :
                                       ProgUnitCountWidth'(UnitsPerPlanePage);
      cap_o[s] = is_last_o[s] ? total - ProgUnitCountWidth'(UnitsPerPlanePage) : total;

      // Next die program of the stripe
      dies_above = dies_of(mask_i[s]) & ({MaxDies{1'b1}} << (k_i[s] + 1'b1));
      next_k_o[s] = k_i[s];
      for (int k = MaxDies - 1; k >= 0; k--) begin
        if (dies_above[k]) begin
          next_k_o[s] = KWidth'(k);
        end
      end
      next_planes_o[s] = planes_at(mask_i[s], next_k_o[s]);
    end
  end

endmodule
