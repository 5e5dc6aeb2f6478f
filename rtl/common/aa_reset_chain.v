// Reset synchronizer chain
// Kept as its own cell so that synthesis cannot merge the chains, which share
// one input.
(* keep_hierarchy *)
module aa_reset_chain (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  // The stages carry no reset of their own: they are the reset, and a
  // held rst_in flushes them within two edges.
  (* keep *) reg [1:0] stage_reg;

  always @(posedge clk) begin
    stage_reg <= {stage_reg[0], rst_in};
  end

  assign rst_out = stage_reg[1];

endmodule
