// I2C pin synchronizer and spike filter
`include "aa_defines.vh"

module aa_ctl_filter (
    input  wire       clk,
    input  wire [2:0] rst_tree,
    input  wire       pin,
    output wire       level,
    output wire       rise,
    output wire       fall,
    output wire [2:0] upset
);

  localparam integer COUNT_W = 5;
  localparam integer FILTER_LAST = `AA_I2C_FILTER - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = FILTER_LAST[COUNT_W-1:0];

  wire               pin_sync;
  wire               level_reg;
  wire               level_next;
  wire [COUNT_W-1:0] count_reg;
  wire [COUNT_W-1:0] count_next;
  wire               differs;
  wire               accept;

  // Bring the pin into the clock domain, idle high
  aa_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk     (clk),
      .rst_tree(rst_tree),
      .d       (pin),
      .q       (pin_sync),
      .mismatch(upset[2])
  );

  // Accept a new level once it has been stable long enough
  assign differs    = (pin_sync != level_reg);
  assign accept     = differs && (count_reg == COUNT_LAST);
  assign count_next = (!differs || accept) ? {COUNT_W{1'b0}} : count_reg + 5'd1;
  assign level_next = accept ? pin_sync : level_reg;

  aa_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_level (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (level_next),
      .q       (level_reg),
      .mismatch(upset[0])
  );

  aa_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (count_next),
      .q       (count_reg),
      .mismatch(upset[1])
  );

  assign level = level_reg;
  assign rise  = accept && pin_sync;
  assign fall  = accept && !pin_sync;

endmodule
