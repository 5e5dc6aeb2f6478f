// Carry-save sum of several operands
module aa_mac_sum #(
    parameter integer TERMS = 6,
    parameter integer WIDTH = 21
) (
    input  wire [TERMS*WIDTH-1:0] terms,
    output wire [      WIDTH-1:0] sum
);

  localparam integer TRIPLES = TERMS / 3;
  localparam integer REST = TERMS - 3 * TRIPLES;
  localparam integer NEXT_TERMS = 2 * TRIPLES + REST;

  genvar triple;
  generate
    if (TERMS == 1) begin : g_one
      assign sum = terms;
    end else if (TERMS == 2) begin : g_add
      assign sum = terms[0+:WIDTH] + terms[WIDTH+:WIDTH];
    end else begin : g_reduce
      wire [NEXT_TERMS*WIDTH-1:0] reduced;

      // Compress each triple into a sum word and a carry word
      for (triple = 0; triple < TRIPLES; triple = triple + 1) begin : g_triple
        wire [WIDTH-1:0] a;
        wire [WIDTH-1:0] b;
        wire [WIDTH-1:0] c;
        wire [WIDTH-2:0] carry;

        assign a = terms[(3*triple)*WIDTH+:WIDTH];
        assign b = terms[(3*triple+1)*WIDTH+:WIDTH];
        assign c = terms[(3*triple+2)*WIDTH+:WIDTH];
        assign carry = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign reduced[(2*triple)*WIDTH+:WIDTH] = a ^ b ^ c;
        assign reduced[(2*triple+1)*WIDTH+:WIDTH] = {carry, 1'b0};
      end

      // Pass the leftover operands to the next level
      if (REST > 0) begin : g_rest
        assign reduced[2*TRIPLES*WIDTH+:REST*WIDTH] = terms[3*TRIPLES*WIDTH+:REST*WIDTH];
      end

      aa_mac_sum #(
          .TERMS(NEXT_TERMS),
          .WIDTH(WIDTH)
      ) u_next (
          .terms(reduced),
          .sum  (sum)
      );
    end
  endgenerate

endmodule
