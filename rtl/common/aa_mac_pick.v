// One-hot operand select
module aa_mac_pick #(
    parameter integer WIDTH = 8,
    parameter integer WAYS  = 2
) (
    input  wire [      WAYS-1:0] hit,
    input  wire [WAYS*WIDTH-1:0] ways,
    output reg  [     WIDTH-1:0] picked
);

  integer way;

  // OR the ways whose hit is set
  always @(*) begin
    picked = {WIDTH{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      picked = picked | ({WIDTH{hit[way]}} & ways[way*WIDTH+:WIDTH]);
    end
  end

endmodule
