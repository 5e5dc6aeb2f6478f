// Pipelined reciprocal of the cluster energy
`include "aa_defines.vh"

module aa_feat_recip #(
    parameter integer POS_W = 5
) (
    input  wire                   clk,
    input  wire [  `AA_SUM_W-1:0] energy,
    output wire [`AA_RECIP_W-1:0] recip,
    output wire [      POS_W-1:0] lead
);

  localparam integer DIV_W = `AA_SUM_W;
  localparam integer DIGITS = (`AA_RECIP_W - 1) / 2;
  localparam integer DIFF_W = DIV_W + 3;
  localparam integer TOP_INDEX = DIV_W - 1;
  localparam [POS_W-1:0] TOP_BIT = TOP_INDEX[POS_W-1:0];
  localparam [DIV_W-1:0] HALF_SCALE = {1'b1, {(DIV_W - 1) {1'b0}}};

  // Normalize stage
  wire [POS_W-1:0] norm_lead;
  wire             unused_norm_top;
  wire [DIV_W-2:0] norm_fraction;

  reg  [POS_W-1:0] norm_lead_reg;
  reg  [DIV_W-1:0] norm_divisor_reg;

  aa_feat_lead #(
      .WIDTH(DIV_W),
      .POS_W(POS_W)
  ) u_lead (
      .value   (energy),
      .position(norm_lead)
  );

  assign {unused_norm_top, norm_fraction} = energy << (TOP_BIT - norm_lead);

  // Force the leading one so that a zero energy divides as 1 and R stays in range
  always @(posedge clk) begin
    norm_lead_reg    <= norm_lead;
    norm_divisor_reg <= {1'b1, norm_fraction};
  end

  // Divisor multiples and the top quotient bit
  wire [      DIV_W-1:0] stage_divisor     [0:DIGITS-1];
  wire [      DIV_W+1:0] stage_triple      [0:DIGITS-1];
  wire [      DIV_W-1:0] stage_rem         [0:DIGITS-1];
  wire [`AA_RECIP_W-1:0] stage_quot        [  0:DIGITS];
  wire [      POS_W-1:0] stage_lead        [  0:DIGITS];

  reg  [      DIV_W-1:0] setup_divisor_reg;
  reg  [      DIV_W+1:0] setup_triple_reg;
  reg  [      DIV_W-1:0] setup_rem_reg;
  reg                    setup_top_reg;
  reg  [      POS_W-1:0] setup_lead_reg;

  wire                   setup_exact;

  assign setup_exact = (norm_divisor_reg == HALF_SCALE);

  always @(posedge clk) begin
    setup_divisor_reg <= norm_divisor_reg;
    setup_triple_reg  <= {2'b00, norm_divisor_reg} + {1'b0, norm_divisor_reg, 1'b0};
    setup_rem_reg     <= setup_exact ? {DIV_W{1'b0}} : HALF_SCALE;
    setup_top_reg     <= setup_exact;
    setup_lead_reg    <= norm_lead_reg;
  end

  assign stage_divisor[0] = setup_divisor_reg;
  assign stage_triple[0]  = setup_triple_reg;
  assign stage_rem[0]     = setup_rem_reg;
  assign stage_quot[0]    = {{(`AA_RECIP_W - 1) {1'b0}}, setup_top_reg};
  assign stage_lead[0]    = setup_lead_reg;

  // Radix-4 restoring stages, two quotient bits each
  genvar k;
  generate
    for (k = 0; k < DIGITS; k = k + 1) begin : g_digit
      wire [     DIFF_W-1:0] shifted;
      wire                   sign_one;
      wire                   sign_two;
      wire                   sign_three;
      wire [            1:0] unused_high_one;
      wire [            1:0] unused_high_two;
      wire [            1:0] unused_high_three;
      wire [      DIV_W-1:0] rem_one;
      wire [      DIV_W-1:0] rem_two;
      wire [      DIV_W-1:0] rem_three;

      wire [      DIV_W-1:0] rem_next;
      wire [            1:0] digit;

      reg  [`AA_RECIP_W-1:0] quot_reg;
      reg  [      POS_W-1:0] lead_reg;

      assign shifted = {1'b0, stage_rem[k], 2'b00};

      // Try one, two and three divisors in parallel
      assign {sign_one, unused_high_one, rem_one} = shifted - {3'b000, stage_divisor[k]};
      assign {sign_two, unused_high_two, rem_two} = shifted - {2'b00, stage_divisor[k], 1'b0};
      assign {sign_three, unused_high_three, rem_three} = shifted - {1'b0, stage_triple[k]};

      assign digit = !sign_three ? 2'd3 : !sign_two ? 2'd2 : !sign_one ? 2'd1 : 2'd0;
      assign rem_next = !sign_three ? rem_three : !sign_two ? rem_two : !sign_one ? rem_one :
          shifted[DIV_W-1:0];

      always @(posedge clk) begin
        quot_reg <= {stage_quot[k][`AA_RECIP_W-3:0], digit};
        lead_reg <= stage_lead[k];
      end

      assign stage_quot[k+1] = quot_reg;
      assign stage_lead[k+1] = lead_reg;

      // The last digit needs no remainder
      if (k < DIGITS - 1) begin : g_carry
        reg [DIV_W-1:0] divisor_reg;
        reg [DIV_W+1:0] triple_reg;
        reg [DIV_W-1:0] rem_reg;

        always @(posedge clk) begin
          divisor_reg <= stage_divisor[k];
          triple_reg  <= stage_triple[k];
          rem_reg     <= rem_next;
        end

        assign stage_divisor[k+1] = divisor_reg;
        assign stage_triple[k+1]  = triple_reg;
        assign stage_rem[k+1]     = rem_reg;
      end else begin : g_last
        wire [DIV_W-1:0] unused_rem;

        assign unused_rem = rem_next;
      end
    end
  endgenerate

  assign recip = stage_quot[DIGITS];
  assign lead  = stage_lead[DIGITS];

endmodule
