// Allocator stripe position

module mw_alloc_stripe
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth
) (
    input logic [ NumStreams-1:0][MaxMembers-1:0] mask_i,
    input logic [ NumStreams-1:0][    KWidth-1:0] k_i,
    input logic [ NumStreams-1:0][    KWidth-1:0] last_i,
    input logic [StreamWidth-1:0]                 select_i,

    output logic [NumStreams-1:0][         MaxPlanes-1:0] planes_o,
    output logic [NumStreams-1:0]                         is_last_o,
    output logic [NumStreams-1:0][ProgUnitCountWidth-1:0] cap_o,
    output logic [    KWidth-1:0]                         next_k_o,
    output logic [ MaxPlanes-1:0]                         next_planes_o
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
      planes_o[s] = planes_at(mask_i[s], k_i[s]);
      is_last_o[s] = (k_i[s] == last_i[s]);
      total = (planes_o[s] == 2'b11) ? ProgUnitCountWidth'(UnitsPerProgram) :
                                       ProgUnitCountWidth'(UnitsPerPlanePage);
      cap_o[s] = is_last_o[s] ? total - ProgUnitCountWidth'(UnitsPerPlanePage) : total;
    end
  end

  // Find the next die program of the selected stream only. It is needed when the
  // stream's cursor moves, which no intake decision waits for.
  logic [MaxMembers-1:0] select_mask;
  logic [    KWidth-1:0] select_k;
  logic [   MaxDies-1:0] dies_above;

  assign select_mask = mask_i[select_i];
  assign select_k = k_i[select_i];

  always_comb begin
    dies_above = dies_of(select_mask) & ({MaxDies{1'b1}} << (select_k + 1'b1));
    next_k_o   = select_k;
    for (int k = MaxDies - 1; k >= 0; k--) begin
      if (dies_above[k]) begin
        next_k_o = KWidth'(k);
      end
    end
    next_planes_o = planes_at(select_mask, next_k_o);
  end

endmodule
