// Plain delay line with shift enable
module aa_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    input  wire                   clk,
    input  wire                   en,
    input  wire [      WIDTH-1:0] d,
    output wire [WIDTH*DEPTH-1:0] taps,
    output wire [      WIDTH-1:0] q
);

  reg [WIDTH*DEPTH-1:0] line_reg;

  generate
    if (DEPTH == 1) begin : g_single
      always @(posedge clk) begin
        if (en) begin
          line_reg <= d;
        end
      end
    end else begin : g_multi
      always @(posedge clk) begin
        if (en) begin
          line_reg <= {line_reg[WIDTH*(DEPTH-1)-1:0], d};
        end
      end
    end
  endgenerate

  assign taps = line_reg;
  assign q    = line_reg[WIDTH*DEPTH-1-:WIDTH];

endmodule
