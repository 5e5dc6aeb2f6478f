// Triplicated register proof harness
`default_nettype none

module aa_tmr_reg_fm #(
    parameter integer WIDTH = 3,
    parameter integer WE_W = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 3'b101,
    parameter integer COUNT_DELAY = 2
) (
    input wire             clk,
    input wire [ WE_W-1:0] we,
    input wire [WIDTH-1:0] d,
    input wire [WIDTH-1:0] flip,
    input wire [      1:0] flip_copy,
    input wire [      1:0] tree_copy
);

  localparam integer SETTLE = 2;
  localparam integer AGE_W = 5;

  // Reset the whole register for the two cycles of the shortest legal reset, from any state
  reg  [AGE_W-1:0] age_reg = {AGE_W{1'b0}};
  wire             settling;
  wire             running;

  always @(posedge clk) begin
    if (age_reg != {AGE_W{1'b1}}) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  assign settling = (age_reg < SETTLE);
  assign running  = !settling;

  // Drive one upset per cycle at most, a flip of one copy or a pulse on one reset tree.
  // A pulse leaves its copy wrong in the following cycle, so no flip may fall there.
  reg  [      2:0] pulse_reg = 3'b000;
  wire [WIDTH-1:0] flip0;
  wire [WIDTH-1:0] flip1;
  wire [WIDTH-1:0] flip2;
  wire [      2:0] tree_pulse;
  wire [      2:0] rst_tree;
  wire             flipping;

  assign flipping   = running && (pulse_reg == 3'b000) && (flip_copy != 2'd3) &&
                      (flip != {WIDTH{1'b0}});
  assign flip0      = (flipping && (flip_copy == 2'd0)) ? flip : {WIDTH{1'b0}};
  assign flip1      = (flipping && (flip_copy == 2'd1)) ? flip : {WIDTH{1'b0}};
  assign flip2      = (flipping && (flip_copy == 2'd2)) ? flip : {WIDTH{1'b0}};
  assign tree_pulse = (running && !flipping && (tree_copy != 2'd3)) ?
                      (3'b001 << tree_copy) : 3'b000;
  assign rst_tree   = settling ? 3'b111 : tree_pulse;

  always @(posedge clk) begin
    pulse_reg <= tree_pulse;
  end

  // Copy outputs, rewired by the proof script so that each copy is seen as raw ^ flip
  (* keep *) wire [WIDTH-1:0] raw0;
  (* keep *) wire [WIDTH-1:0] raw1;
  (* keep *) wire [WIDTH-1:0] raw2;
  (* keep *) wire [WIDTH-1:0] seen0;
  (* keep *) wire [WIDTH-1:0] seen1;
  (* keep *) wire [WIDTH-1:0] seen2;

  assign seen0 = raw0 ^ flip0;
  assign seen1 = raw1 ^ flip1;
  assign seen2 = raw2 ^ flip2;

  wire [WIDTH-1:0] q;
  wire             mismatch;

  aa_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .WE_W       (WE_W)
  ) u_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (we),
      .d       (d),
      .q       (q),
      .mismatch(mismatch)
  );

  // Reference value, written bit by bit
  wire [WIDTH-1:0] we_bits;
  reg  [WIDTH-1:0] ref_reg;

  assign we_bits = (WE_W == WIDTH) ? we : {WIDTH{we[0]}};

  always @(posedge clk) begin
    if (settling) begin
      ref_reg <= RESET_VALUE;
    end else begin
      ref_reg <= (we_bits & d) | (~we_bits & ref_reg);
    end
  end

  // Delay the disagreement by the two register levels of the comparison, which reset tree 0
  // empties together with copy 0
  wire                   disagree;
  reg  [COUNT_DELAY-1:0] disagree_reg;

  assign disagree = (seen0 != seen1) || (seen1 != seen2);

  always @(posedge clk) begin
    if (rst_tree[0]) begin
      disagree_reg <= {COUNT_DELAY{1'b0}};
    end else begin
      disagree_reg <= {disagree_reg[COUNT_DELAY-2:0], disagree};
    end
  end

  always @(*) begin
    if (running) begin
      // Voted output is the reference at once
      assert (q == ref_reg);

      // One copy at most is wrong, and only in the cycle after its upset
      assert (((seen0 == ref_reg) && (seen1 == ref_reg)) || ((seen1 == ref_reg) &&
              (seen2 == ref_reg)) || ((seen0 == ref_reg) && (seen2 == ref_reg)));
      if (!flipping && (pulse_reg == 3'b000)) begin
        assert ((seen0 == ref_reg) && (seen1 == ref_reg) && (seen2 == ref_reg));
      end

      // Every disagreeing cycle raises exactly one event, a fixed two cycles later, unless a
      // reset of tree 0 came in between
      assert (mismatch == disagree_reg[COUNT_DELAY-1]);
    end
  end

endmodule
