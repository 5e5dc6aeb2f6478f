// Pin filter lemma for m04
module lemma_filter (
    input wire clk,
    input wire rst,
    input wire pin
);

  wire       level;
  wire       rise;
  wire       fall;
  wire [2:0] upset;

  aa_ctl_filter u_filter (
      .clk     (clk),
      .rst_tree({3{rst}}),
      .pin     (pin),
      .level   (level),
      .rise    (rise),
      .fall    (fall),
      .upset   (upset)
  );

  // Hold the filter in reset for the cycles that the miter holds aa_ctl_i2c in reset
  localparam integer RESET_CYCLES = 4;
  reg  [2:0] age = 3'd0;
  wire       started;

  always @(posedge clk) begin
    if (!started) begin
      age <= age + 3'd1;
    end
  end

  assign started = (age == RESET_CYCLES[2:0]);

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // Keep the previous cycle's outputs and reset
  reg past_valid = 1'b0;
  reg past_rst = 1'b0;
  reg past_level = 1'b0;
  reg past_rise = 1'b0;
  reg past_fall = 1'b0;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst   <= rst;
    past_level <= level;
    past_rise  <= rise;
    past_fall  <= fall;
  end

  // Check that the stand-in, fed with the next level as its pin, gives the same outputs
  always @(*) begin
    assert (upset == 3'b000);
    if (!past_valid) begin
      assert (!level);
    end else if (past_rst) begin
      assert (level);
      assert (!(past_rise && past_level));
      assert (!(past_fall && !past_level));
    end else begin
      assert (past_rise == (level && !past_level));
      assert (past_fall == (!level && past_level));
    end
  end

endmodule
