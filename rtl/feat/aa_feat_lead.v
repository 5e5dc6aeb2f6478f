// Leading-one position
module aa_feat_lead #(
    parameter integer WIDTH = 24,
    parameter integer POS_W = 5
) (
    input  wire [WIDTH-1:0] value,
    output reg  [POS_W-1:0] position
);

  integer i;

  // Take the highest set bit, zero for a zero value
  always @(*) begin
    position = {POS_W{1'b0}};
    for (i = 0; i < WIDTH; i = i + 1) begin
      if (value[i]) begin
        position = i[POS_W-1:0];
      end
    end
  end

endmodule
