// Reset synchronizers and tree votes
// Kept as its own cell so that synthesis cannot merge the chains, which share
// one input.
(* keep_hierarchy *)
module aa_reset_sync (
    input  wire       clk,
    input  wire       rst_in,
    output wire [2:0] rst_tree
);

  localparam integer COPIES = 3;

  wire [COPIES-1:0] chain_reset;

  // Sample the pin in three separate chains
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_chain
      aa_reset_chain u_chain (
          .clk    (clk),
          .rst_in (rst_in),
          .rst_out(chain_reset[copy])
      );
    end
  endgenerate

  // Drive every tree from the majority of the three chains, so that a chain
  // that resolves a cycle late moves all trees together, and an upset in one
  // chain stage neither asserts nor releases a tree.
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_tree
      aa_vote #(
          .WIDTH(1)
      ) u_vote (
          .own    (chain_reset[copy]),
          .other_a(chain_reset[(copy+1)%COPIES]),
          .other_b(chain_reset[(copy+2)%COPIES]),
          .q      (rst_tree[copy])
      );
    end
  endgenerate

endmodule
