// Piecewise-linear log2
`include "aa_defines.vh"

module aa_feat_log #(
    parameter integer POS_W  = 5,
    parameter integer MANT_W = 4
) (
    input  wire [   `AA_SUM_W-1:0] value,
    output wire [POS_W+MANT_W-1:0] log_value
);

  localparam [POS_W-1:0] TOP_BIT = `AA_SUM_W - 1;

  wire [           POS_W-1:0] position;
  wire                        unused_lead;
  wire [          MANT_W-1:0] mantissa;
  wire [`AA_SUM_W-MANT_W-2:0] unused_tail;
  wire [           POS_W-1:0] exponent;

  aa_feat_lead #(
      .WIDTH(`AA_SUM_W),
      .POS_W(POS_W)
  ) u_lead (
      .value   (value),
      .position(position)
  );

  // Move the leading one to the top, zero-filling below
  assign {unused_lead, mantissa, unused_tail} = value << (TOP_BIT - position);
  assign exponent = position + 1'b1;

  assign log_value = (value == {`AA_SUM_W{1'b0}}) ? {(POS_W + MANT_W) {1'b0}} : {exponent, mantissa};

endmodule
