// Two-flop synchronizer
module aa_sync #(
    parameter RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst,
    input  wire d,
    output wire q
);

  (* keep *) reg [1:0] sync_reg;

  always @(posedge clk) begin
    if (rst) begin
      sync_reg <= {2{RESET_VALUE}};
    end else begin
      sync_reg <= {sync_reg[0], d};
    end
  end

  assign q = sync_reg[1];

endmodule
