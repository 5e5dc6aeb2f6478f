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
  reg              mismatch_reg;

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

  // Compare the copies, one event per cycle of disagreement
  always @(posedge clk) begin
    mismatch_reg <= (copy0 != copy1) || (copy1 != copy2);
  end

  // Vote the output
  assign q        = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign mismatch = mismatch_reg;

endmodule
