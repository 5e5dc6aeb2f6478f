// Triple-redundant register
module aa_tmr_reg #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter integer WE_W = 1
) (
    input  wire             clk,
    input  wire [      2:0] rst_tree,
    input  wire [ WE_W-1:0] we,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q,
    output wire             mismatch
);

  wire [WIDTH-1:0] copy0;
  wire [WIDTH-1:0] copy1;
  wire [WIDTH-1:0] copy2;
  wire [WIDTH-1:0] we_bits;
  wire [WIDTH-1:0] disagree;

  // Square root of the width, the fan-in of a two-level comparison tree
  function integer root_fanin;
    input integer value;
    integer f;
    begin
      root_fanin = 1;
      for (f = 1; f * f < value; f = f + 1) begin
        root_fanin = f + 1;
      end
    end
  endfunction

  localparam integer COMPARE_FANIN = root_fanin(WIDTH);

  // Write one enable for the whole register or one per bit
  generate
    if (WE_W == WIDTH) begin : g_we_bits
      assign we_bits = we;
    end else begin : g_we_all
      assign we_bits = {WIDTH{we[0]}};
    end
  endgenerate

  // Three copies, each with its own voter and reset tree
  aa_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy0 (
      .clk   (clk),
      .rst   (rst_tree[0]),
      .we    (we_bits),
      .d     (d),
      .copy_a(copy0),
      .copy_b(copy1),
      .copy_c(copy2),
      .q     (copy0)
  );

  aa_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy1 (
      .clk   (clk),
      .rst   (rst_tree[1]),
      .we    (we_bits),
      .d     (d),
      .copy_a(copy1),
      .copy_b(copy2),
      .copy_c(copy0),
      .q     (copy1)
  );

  aa_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy2 (
      .clk   (clk),
      .rst   (rst_tree[2]),
      .we    (we_bits),
      .d     (d),
      .copy_a(copy2),
      .copy_b(copy0),
      .copy_c(copy1),
      .q     (copy2)
  );

  // Compare the copies bit by bit
  assign disagree = (copy0 ^ copy1) | (copy1 ^ copy2);

  // Reduce the comparison in two registered levels of about the square root of the width each
  // The latency is two cycles for every width: a disagreement in cycle t raises mismatch in cycle
  // t + 2, once per cycle of disagreement. The stages are held once and reset from tree 0
  // directly, so a reset drops the events in flight together with the counters.
  aa_or_tree #(
      .WIDTH (WIDTH),
      .FANIN (COMPARE_FANIN),
      .LEVELS(2)
  ) u_compare (
      .clk(clk),
      .rst(rst_tree[0]),
      .d  (disagree),
      .q  (mismatch)
  );

  // Vote the output
  assign q = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);

endmodule
