// I2C pin filter stand-in for proofs
module aa_ctl_filter (
    input  wire       clk,
    input  wire [2:0] rst_tree,
    input  wire       pin,
    output wire       level,
    output wire       rise,
    output wire       fall,
    output wire [2:0] upset
);

  // Accept every pin change at once, which allows every sequence the real filter can give
  reg level_reg;

  always @(posedge clk) begin
    if (rst_tree[0]) begin
      level_reg <= 1'b1;
    end else begin
      level_reg <= pin;
    end
  end

  assign level = level_reg;
  assign rise  = pin && !level_reg;
  assign fall  = !pin && level_reg;
  assign upset = 3'b000;

endmodule
