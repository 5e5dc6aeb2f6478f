// Triplicated register copy
(* keep_hierarchy *)
module aa_tmr_copy #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] we,
    input  wire [WIDTH-1:0] d,
    input  wire [WIDTH-1:0] copy_a,
    input  wire [WIDTH-1:0] copy_b,
    input  wire [WIDTH-1:0] copy_c,
    output wire [WIDTH-1:0] q
);

  (* keep *) reg [WIDTH-1:0] value_reg;
  wire [WIDTH-1:0] voted;
  wire [WIDTH-1:0] value_next;

  // Vote the three copies
  assign voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);

  // Refresh from the own voter except the written bits
  assign value_next = (we & d) | (~we & voted);

  always @(posedge clk) begin
    if (rst) begin
      value_reg <= RESET_VALUE;
    end else begin
      value_reg <= value_next;
    end
  end

  assign q = value_reg;

endmodule
