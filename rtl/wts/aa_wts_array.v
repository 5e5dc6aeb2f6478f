// Array of banked constants
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_array #(
    parameter integer COUNT = 1,
    parameter integer WIDTH = 8,
    parameter [`AA_BANK_OFFSET_W-1:0] BASE = 0,
    parameter [`AA_BANK_OFFSET_W-1:0] STRIDE = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter integer HEX_TABLE = 0
) (
    input  wire                          clk,
    input  wire [                   2:0] rst_tree,
    input  wire [ `AA_BANK_OFFSET_W-1:0] offset,
    input  wire [             WIDTH-1:0] commit_value,
    input  wire                          write_a,
    input  wire                          write_b,
    input  wire                          read_bank,
    output wire [       COUNT*WIDTH-1:0] value_a,
    output wire [       COUNT*WIDTH-1:0] value_b,
    output wire [           2*COUNT-1:0] mismatch,
    output wire [`AA_WTS_HOLD_BYTES-1:0] hold_hit,
    output wire [                   7:0] read_byte
);

  `include "aa_grid.vh"

  wire [`AA_WTS_HOLD_BYTES*COUNT-1:0] element_hold_hit;
  wire [8*COUNT-1:0] element_read;

  // Place the constants
  genvar i;
  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_elem
      localparam [`AA_BANK_OFFSET_W-1:0] INDEX = i;
      if (HEX_TABLE != 0) begin : g_hex
        localparam [47:0] ROW = aa_hex_row(i);
        aa_wts_const #(
            .WIDTH      (WIDTH),
            .OFFSET     (BASE + STRIDE * INDEX),
            .RESET_VALUE(ROW[WIDTH-1:0])
        ) u_const (
            .clk         (clk),
            .rst_tree    (rst_tree),
            .offset      (offset),
            .commit_value(commit_value),
            .write_a     (write_a),
            .write_b     (write_b),
            .read_bank   (read_bank),
            .value_a     (value_a[WIDTH*i+:WIDTH]),
            .value_b     (value_b[WIDTH*i+:WIDTH]),
            .mismatch    (mismatch[2*i+:2]),
            .hold_hit    (element_hold_hit[`AA_WTS_HOLD_BYTES*i+:`AA_WTS_HOLD_BYTES]),
            .read_byte   (element_read[8*i+:8])
        );
      end else begin : g_plain
        aa_wts_const #(
            .WIDTH      (WIDTH),
            .OFFSET     (BASE + STRIDE * INDEX),
            .RESET_VALUE(RESET_VALUE)
        ) u_const (
            .clk         (clk),
            .rst_tree    (rst_tree),
            .offset      (offset),
            .commit_value(commit_value),
            .write_a     (write_a),
            .write_b     (write_b),
            .read_bank   (read_bank),
            .value_a     (value_a[WIDTH*i+:WIDTH]),
            .value_b     (value_b[WIDTH*i+:WIDTH]),
            .mismatch    (mismatch[2*i+:2]),
            .hold_hit    (element_hold_hit[`AA_WTS_HOLD_BYTES*i+:`AA_WTS_HOLD_BYTES]),
            .read_byte   (element_read[8*i+:8])
        );
      end
    end
  endgenerate

  // Merge the holding-register hits
  genvar p;
  generate
    for (p = 0; p < `AA_WTS_HOLD_BYTES; p = p + 1) begin : g_hold
      wire [COUNT-1:0] column;
      for (i = 0; i < COUNT; i = i + 1) begin : g_elem
        assign column[i] = element_hold_hit[`AA_WTS_HOLD_BYTES*i+p];
      end
      assign hold_hit[p] = |column;
    end
  endgenerate

  // Merge the read bytes
  aa_wts_or_bytes #(
      .COUNT(COUNT)
  ) u_read_or (
      .lanes(element_read),
      .q    (read_byte)
  );

endmodule
