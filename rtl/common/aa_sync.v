// Triplicated two-flop synchronizer
module aa_sync #(
    parameter RESET_VALUE = 1'b0
) (
    input  wire       clk,
    input  wire [2:0] rst_tree,
    input  wire       d,
    output wire       q,
    output wire       mismatch
);

  // First stage, one flop per reset tree. Its copies are not compared because
  // they may resolve a pin edge one cycle apart, and each is reloaded from the
  // pin at every edge.
  (* keep *) reg  [2:0] sample_reg;
  wire             sample_voted;

  integer copy;
  always @(posedge clk) begin
    for (copy = 0; copy < 3; copy = copy + 1) begin
      if (rst_tree[copy]) begin
        sample_reg[copy] <= RESET_VALUE;
      end else begin
        sample_reg[copy] <= d;
      end
    end
  end

  assign sample_voted = (sample_reg[0] & sample_reg[1]) | (sample_reg[1] & sample_reg[2]) |
                        (sample_reg[0] & sample_reg[2]);

  // Second stage in three compared copies
  aa_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(RESET_VALUE)
  ) u_stage (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (sample_voted),
      .q       (q),
      .mismatch(mismatch)
  );

endmodule
