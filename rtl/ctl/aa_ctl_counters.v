// Event counters
`include "aa_defines.vh"

module aa_ctl_counters (
    input  wire                                  clk,
    input  wire [                           2:0] rst_tree,
    input  wire [        2*`AA_NUM_COUNTERS-1:0] increment,
    input  wire                                  clear_all,
    input  wire                                  clear_links,
    output wire [`AA_NUM_COUNTERS*`AA_CNT_W-1:0] counters,
    output wire [          `AA_NUM_COUNTERS-1:0] upset
);

  localparam [`AA_CNT_W-1:0] COUNT_MAX = {`AA_CNT_W{1'b1}};

  genvar index;
  generate
    for (index = 0; index < `AA_NUM_COUNTERS; index = index + 1) begin : g_counter
      wire [`AA_CNT_W-1:0] count_reg;
      wire [  `AA_CNT_W:0] sum;
      wire [`AA_CNT_W-1:0] count_next;
      wire                 clear;
      wire                 step;

      // Saturate, and let a clear drop a same-cycle increment
      assign clear = clear_all || (clear_links && (index < `AA_CNT_STROBE));
      assign step = (increment[2*index+:2] != 2'd0);
      assign sum = {1'b0, count_reg} + {{(`AA_CNT_W - 1) {1'b0}}, increment[2*index+:2]};
      assign count_next = clear ? {`AA_CNT_W{1'b0}} : sum[`AA_CNT_W] ? COUNT_MAX :
                          sum[`AA_CNT_W-1:0];

      aa_tmr_reg #(
          .WIDTH(`AA_CNT_W)
      ) u_count (
          .clk     (clk),
          .rst_tree(rst_tree),
          .we      (clear || step),
          .d       (count_next),
          .q       (count_reg),
          .mismatch(upset[index])
      );

      assign counters[`AA_CNT_W*index+:`AA_CNT_W] = count_reg;
    end
  endgenerate

endmodule
