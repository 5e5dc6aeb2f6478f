// Weighted sum of group sums by constant weights
module aa_feat_wsum #(
    parameter integer                  IN_W     = 21,
    parameter integer                  WEIGHT_W = 3,
    parameter         [8*WEIGHT_W-1:0] WEIGHTS  = {8{3'd0}}
) (
    input  wire                       clk,
    input  wire [         8*IN_W-1:0] group_sum,
    output wire [IN_W+WEIGHT_W+3-1:0] total
);

  localparam integer TERMS = 8;
  localparam integer PROD_W = IN_W + WEIGHT_W;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer QUAD_W = PROD_W + 2;
  localparam integer SUM_W = PROD_W + 3;

  reg [TERMS*PROD_W-1:0] product_reg;
  reg [4*PAIR_W-1:0] pair_reg;
  reg [2*QUAD_W-1:0] quad_reg;
  reg [SUM_W-1:0] sum_reg;

  // Multiply each group by its constant weight
  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_term
      localparam [WEIGHT_W-1:0] WEIGHT = WEIGHTS[WEIGHT_W*t+:WEIGHT_W];

      always @(posedge clk) begin
        product_reg[PROD_W*t+:PROD_W] <= {{WEIGHT_W{1'b0}}, group_sum[IN_W*t+:IN_W]} *
                                         {{IN_W{1'b0}}, WEIGHT};
      end
    end

    for (t = 0; t < TERMS / 2; t = t + 1) begin : g_pair
      always @(posedge clk) begin
        pair_reg[PAIR_W*t+:PAIR_W] <= {1'b0, product_reg[PROD_W*2*t+:PROD_W]} +
                                      {1'b0, product_reg[PROD_W*(2*t+1)+:PROD_W]};
      end
    end
  endgenerate

  // Reduce the pairs
  always @(posedge clk) begin
    quad_reg[0+:QUAD_W] <= {1'b0, pair_reg[0+:PAIR_W]} + {1'b0, pair_reg[PAIR_W+:PAIR_W]};
    quad_reg[QUAD_W+:QUAD_W] <= {1'b0, pair_reg[2*PAIR_W+:PAIR_W]} +
                                {1'b0, pair_reg[3*PAIR_W+:PAIR_W]};
    sum_reg <= {1'b0, quad_reg[0+:QUAD_W]} + {1'b0, quad_reg[QUAD_W+:QUAD_W]};
  end

  assign total = sum_reg;

endmodule
