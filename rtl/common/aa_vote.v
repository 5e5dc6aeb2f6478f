// Kept majority voter
(* keep_hierarchy *)
module aa_vote #(
    parameter integer WIDTH = 1
) (
    input  wire [WIDTH-1:0] own,
    input  wire [WIDTH-1:0] other_a,
    input  wire [WIDTH-1:0] other_b,
    output wire [WIDTH-1:0] q
);

  assign q = (own & (other_a | other_b)) | (other_a & other_b);

endmodule
