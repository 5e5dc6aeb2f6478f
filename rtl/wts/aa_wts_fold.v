// Field-wise OR tree
module aa_wts_fold #(
    parameter integer COUNT = 1,
    parameter integer WIDTH = 8
) (
    input  wire [COUNT*WIDTH-1:0] fields,
    output wire [      WIDTH-1:0] q
);

  // Levels of a balanced tree over the fields
  function integer ceil_log2;
    input integer value;
    integer remaining;
    begin
      ceil_log2 = 0;
      remaining = value - 1;
      while (remaining > 0) begin
        ceil_log2 = ceil_log2 + 1;
        remaining = remaining >> 1;
      end
    end
  endfunction

  localparam integer LEVELS = ceil_log2(COUNT);
  localparam integer LEAVES = 1 << LEVELS;

  // Halve the field count at every level
  genvar k;
  generate
    for (k = 0; k <= LEVELS; k = k + 1) begin : g_level
      localparam integer SIZE = LEAVES >> k;
      wire [SIZE*WIDTH-1:0] folded;
      if (k == 0) begin : g_leaves
        if (LEAVES > COUNT) begin : g_pad
          assign folded = {{((LEAVES - COUNT) * WIDTH) {1'b0}}, fields};
        end else begin : g_full
          assign folded = fields;
        end
      end else begin : g_pair
        assign folded = g_level[k-1].folded[SIZE*WIDTH-1:0] |
            g_level[k-1].folded[2*SIZE*WIDTH-1:SIZE*WIDTH];
      end
    end
  endgenerate

  assign q = g_level[LEVELS].folded;

endmodule
