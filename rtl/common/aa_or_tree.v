// Pipelined OR reduction
module aa_or_tree #(
    parameter integer WIDTH = 2,
    parameter integer FANIN = 16,
    parameter integer LEVELS = 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] d,
    output wire             q
);

  localparam integer GROUPS = (WIDTH + FANIN - 1) / FANIN;
  localparam integer PADDED = GROUPS * FANIN;

  wire [PADDED-1:0] padded;
  reg  [GROUPS-1:0] group_reg;

  generate
    if (PADDED > WIDTH) begin : g_pad
      assign padded = {{(PADDED - WIDTH) {1'b0}}, d};
    end else begin : g_full
      assign padded = d;
    end
  endgenerate

  // Reduce each group and register it
  integer g;
  always @(posedge clk) begin
    if (rst) begin
      group_reg <= {GROUPS{1'b0}};
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_reg[g] <= |padded[g*FANIN+:FANIN];
      end
    end
  end

  // Continue until one group is left and at least LEVELS registers have passed
  generate
    if (GROUPS == 1 && LEVELS <= 1) begin : g_last
      assign q = group_reg[0];
    end else begin : g_next
      aa_or_tree #(
          .WIDTH (GROUPS),
          .FANIN (FANIN),
          .LEVELS(LEVELS - 1)
      ) u_next (
          .clk(clk),
          .rst(rst),
          .d  (group_reg),
          .q  (q)
      );
    end
  endgenerate

endmodule
