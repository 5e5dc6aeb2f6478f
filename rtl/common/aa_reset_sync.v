// Reset synchronizer for one reset tree
// Kept as its own cell so that synthesis cannot merge the three trees, which
// share one input.
(* keep_hierarchy *)
module aa_reset_sync (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  localparam integer CHAINS = 2;

  wire [CHAINS-1:0] chain_reset;

  // Sample the pin in two separate chains
  genvar chain;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      aa_reset_chain u_chain (
          .clk    (clk),
          .rst_in (rst_in),
          .rst_out(chain_reset[chain])
      );
    end
  endgenerate

  // Assert the tree only while both chains are set, so that an upset in one
  // stage never resets a copy. A real reset sets both in the same edge.
  assign rst_out = &chain_reset;

endmodule
