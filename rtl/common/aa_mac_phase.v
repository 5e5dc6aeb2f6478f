// Phase decode of a cluster schedule
`include "aa_defines.vh"

module aa_mac_phase #(
    parameter integer FIRST  = 0,
    parameter integer RUN    = 1,
    parameter integer COUNT  = `AA_NUM_CLUS,
    parameter integer STRIDE = `AA_CLUS_STRIDE
) (
    input  wire [`AA_PHASE_W-1:0] phase,
    output wire                   hit
);

  localparam integer PHASES = 1 << `AA_PHASE_W;

  // Mark the phases of cycles FIRST + STRIDE * slot + step
  function [PHASES-1:0] hit_phases;
    input integer first;
    integer slot;
    integer step;
    begin
      hit_phases = {PHASES{1'b0}};
      for (slot = 0; slot < COUNT; slot = slot + 1) begin
        for (step = 0; step < RUN; step = step + 1) begin
          hit_phases[(first+slot*STRIDE+step)%`AA_CYCLES] = 1'b1;
        end
      end
    end
  endfunction

  localparam [PHASES-1:0] HIT_PHASES = hit_phases(FIRST);

  assign hit = HIT_PHASES[phase];

endmodule
