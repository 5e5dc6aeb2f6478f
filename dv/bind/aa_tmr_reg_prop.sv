// Triplicated register properties
module aa_tmr_reg_prop #(
    parameter int WIDTH = 1,
    parameter int WE_W = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic [      2:0] rst_tree,
    input logic [ WE_W-1:0] we,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] copy0,
    input logic [WIDTH-1:0] copy1,
    input logic [WIDTH-1:0] copy2,
    input logic [WIDTH-1:0] q,
    input logic             compare_any,
    input logic             mismatch
);

  // Register levels of the copy comparison, the first stage and mismatch
  localparam int LAG = 2;

  logic [WIDTH-1:0] we_bits;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] refreshed;
  logic             disagree;
  logic             written;
  logic             partial_reset;
  logic             full_reset;
  logic             compare_reset;

  assign we_bits       = (WE_W == WIDTH) ? WIDTH'(we) : {WIDTH{we[0]}};
  assign voted         = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign refreshed     = (we_bits & d) | (~we_bits & voted);
  assign disagree      = (copy0 != copy1) || (copy1 != copy2);
  assign written       = |we;
  assign full_reset    = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                         (rst_tree[0] & rst_tree[2]);
  assign partial_reset = (rst_tree != 3'b000) && (rst_tree != 3'b111);
  assign compare_reset = rst_tree[0];

  // Take every stored value one picosecond after the edge. A testbench upset lands later
  // in the cycle, so the difference to the value seen at the next edge is exactly the upset.
  logic [WIDTH-1:0] loaded0;
  logic [WIDTH-1:0] loaded1;
  logic [WIDTH-1:0] loaded2;
  logic             compare_loaded;
  logic             mismatch_loaded;

  always @(posedge clk) begin
    #1ps;
    loaded0         <= copy0;
    loaded1         <= copy1;
    loaded2         <= copy2;
    compare_loaded  <= compare_any;
    mismatch_loaded <= mismatch;
  end

  // Record what each copy must load at the edge, and the comparison history
  logic [      WIDTH-1:0] expect0;
  logic [      WIDTH-1:0] expect1;
  logic [      WIDTH-1:0] expect2;
  logic                   partial_reset_reg;
  logic [        LAG-1:0] disagree_history;
  logic [        LAG-1:0] written_history;
  logic [        LAG-1:0] reset_history;
  logic                   compare_upset_reg;
  logic                   reset_seen;
  logic [            2:0] edges;

  initial begin
    reset_seen = 1'b0;
    edges = 3'd0;
  end

  always @(posedge clk) begin
    expect0           <= rst_tree[0] ? RESET_VALUE : refreshed;
    expect1           <= rst_tree[1] ? RESET_VALUE : refreshed;
    expect2           <= rst_tree[2] ? RESET_VALUE : refreshed;
    partial_reset_reg <= partial_reset;
    disagree_history  <= {disagree_history[LAG-2:0], disagree};
    written_history   <= {written_history[LAG-2:0], written};
    reset_history     <= {reset_history[LAG-2:0], compare_reset};
    compare_upset_reg <= compare_any != compare_loaded;
    if (full_reset) reset_seen <= 1'b1;
    if (edges != 3'd7) edges <= edges + 3'd1;
  end

  // Check from the first full reset on, once the comparison history is filled
  logic checking;
  logic event_owed;
  logic event_optional;
  logic event_cleared;
  logic event_upset;

  assign checking       = reset_seen && (edges > 3'(LAG));
  assign event_owed     = disagree_history[LAG-1];
  assign event_optional = disagree_history[LAG-1] && written_history[LAG-1];
  assign event_cleared  = |reset_history;
  assign event_upset    = compare_upset_reg || (mismatch != mismatch_loaded);

  // Two agreeing copies decide the output at once
  p_vote :
  assert property (@(posedge clk) disable iff (!checking)
      ((copy0 == copy1) -> (q == copy0)) && ((copy1 == copy2) -> (q == copy1)) &&
      ((copy0 == copy2) -> (q == copy0)));

  // Every copy takes its own vote, the written bits or its reset value at every edge
  p_repair :
  assert property (@(posedge clk) disable iff (!checking)
      (loaded0 == expect0) && (loaded1 == expect1) && (loaded2 == expect2));

  // Copies agree again in the cycle after a disagreement, unless one reset tree acted alone
  p_agree :
  assert property (@(posedge clk) disable iff (!checking)
      partial_reset_reg || ((loaded0 == loaded1) && (loaded1 == loaded2)));

  // Every disagreeing cycle raises exactly one event LAG cycles later. A write in that cycle
  // may hide the event, and an upset of the comparison path may add or drop the one event it
  // carries. A reset of tree 0 since that cycle drops the event, because it clears the
  // comparison stages.
  p_counted :
  assert property (@(posedge clk) disable iff (!checking)
      event_upset || (event_cleared ? !mismatch : (mismatch == event_owed) ||
                                                 (event_optional && !mismatch)));

  // A reset of tree 0 leaves both comparison stages empty, unless an upset lands there
  p_cleared :
  assert property (@(posedge clk) disable iff (!checking)
      compare_reset |=> (!compare_any || (compare_any != compare_loaded)) &&
                        (!mismatch || (mismatch != mismatch_loaded)));

endmodule

bind aa_tmr_reg aa_tmr_reg_prop #(
    .WIDTH      (WIDTH),
    .WE_W       (WE_W),
    .RESET_VALUE(RESET_VALUE)
) u_tmr_prop (
    .clk        (clk),
    .rst_tree   (rst_tree),
    .we         (we),
    .d          (d),
    .copy0      (copy0),
    .copy1      (copy1),
    .copy2      (copy2),
    .q          (q),
    .compare_any(|u_compare.group_reg),
    .mismatch   (mismatch)
);
