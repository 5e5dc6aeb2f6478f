// Byte-wise OR reduction
module aa_wts_or_bytes #(
    parameter integer COUNT = 1
) (
    input  wire [8*COUNT-1:0] lanes,
    output wire [        7:0] q
);

  // Reduce each bit position across the lanes
  genvar k;
  genvar i;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_bit
      wire [COUNT-1:0] column;
      for (i = 0; i < COUNT; i = i + 1) begin : g_lane
        assign column[i] = lanes[8*i+k];
      end
      assign q[k] = |column;
    end
  endgenerate

endmodule
