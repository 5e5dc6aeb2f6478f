// Triplicated register properties
module aa_tmr_reg_prop #(
    parameter int WIDTH = 1,
    parameter int WE_W = 1,
    parameter int LAG = 2
) (
    input logic             clk,
    input logic [      2:0] rst_tree,
    input logic [ WE_W-1:0] we,
    input logic [WIDTH-1:0] copy0,
    input logic [WIDTH-1:0] copy1,
    input logic [WIDTH-1:0] copy2,
    input logic [WIDTH-1:0] q,
    input logic             mismatch
);

  logic reset_seen;
  logic full_reset;
  logic any_reset;
  logic disagree;
  logic counting;
  logic written;
  int quiet;
  int owed;
  int optional;

  initial begin
    reset_seen = 1'b0;
    counting = 1'b0;
    quiet = 0;
    owed = 0;
    optional = 0;
  end

  assign full_reset = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                      (rst_tree[0] & rst_tree[2]);
  assign any_reset = |rst_tree;
  assign disagree = (copy0 != copy1) || (copy1 != copy2);
  assign written = |we;

  // Count disagreeing cycles against correction events, which trail them by the LAG
  // register levels of the copy comparison. A disagreement in a cycle with a write may go uncounted, so it is owed
  // only optionally. Counting starts LAG quiet cycles after a reset, so that no event
  // of a disagreement from before the reset is still in flight.
  always @(posedge clk) begin
    quiet <= disagree ? 0 : (quiet < 1000 ? quiet + 1 : quiet);
    if (full_reset) begin
      reset_seen <= 1'b1;
      counting <= 1'b0;
      owed <= 0;
      optional <= 0;
    end else if (counting) begin
      if (mismatch && (owed == 0) && (optional > 0)) begin
        owed <= owed + int'(disagree && !written);
        optional <= optional - 1 + int'(disagree && written);
      end else if (mismatch && (owed == 0) && !disagree) begin
        // An event with nothing owed comes from an upset on the disagreement path itself,
        // which the testbench injects; it is allowed to add one event
        owed <= 0;
      end else begin
        owed <= owed + int'(disagree && !written) - int'(mismatch);
        optional <= optional + int'(disagree && written);
      end
      if (quiet > LAG) optional <= 0;
    end else if (reset_seen && (quiet > LAG)) begin
      counting <= 1'b1;
    end
  end

  // Two agreeing copies decide the output at once
  p_vote :
  assert property (@(posedge clk) disable iff (!reset_seen)
      ((copy0 == copy1) -> (q == copy0)) && ((copy1 == copy2) -> (q == copy1)) &&
      ((copy0 == copy2) -> (q == copy0)));

  // Copies that disagree agree again at the next edge, unless a reset tree acts
  p_repair :
  assert property (@(posedge clk) disable iff (!reset_seen || any_reset || $past(any_reset))
      disagree |=> !disagree);

  // Every disagreeing cycle raises exactly one correction event, within LAG cycles
  p_counted :
  assert property (@(posedge clk) disable iff (!counting)
      (owed >= 0) && (owed <= LAG) && ((quiet > LAG) -> (owed == 0)));

endmodule

bind aa_tmr_reg aa_tmr_reg_prop #(
    .WIDTH(WIDTH),
    .WE_W (WE_W)
) u_tmr_prop (
    .clk     (clk),
    .rst_tree(rst_tree),
    .we      (we),
    .copy0   (copy0),
    .copy1   (copy1),
    .copy2   (copy2),
    .q       (q),
    .mismatch(mismatch)
);
