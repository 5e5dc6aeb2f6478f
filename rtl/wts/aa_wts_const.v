// One banked constant
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_const #(
    parameter integer WIDTH = 8,
    parameter [`AA_BANK_OFFSET_W-1:0] OFFSET = 0,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                          clk,
    input  wire [                   2:0] rst_tree,
    input  wire [ `AA_BANK_OFFSET_W-1:0] offset,
    input  wire [             WIDTH-1:0] commit_value,
    input  wire                          write_a,
    input  wire                          write_b,
    input  wire                          read_bank,
    output wire [             WIDTH-1:0] value_a,
    output wire [             WIDTH-1:0] value_b,
    output wire [                   1:0] mismatch,
    output wire [`AA_WTS_HOLD_BYTES-1:0] hold_hit,
    output wire [                   7:0] read_byte
);

  localparam integer BYTES = (WIDTH + 7) / 8;
  localparam integer PADDED_W = 8 * BYTES;

  wire [BYTES-1:0] byte_hit;
  wire [WIDTH-1:0] read_value;
  wire [PADDED_W-1:0] read_padded;
  wire [PADDED_W-1:0] read_masked;

  // Decode the byte addresses
  genvar b;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      localparam [`AA_BANK_OFFSET_W-1:0] BYTE_INDEX = b;
      assign byte_hit[b] = (offset == OFFSET + BYTE_INDEX);
    end
  endgenerate

  // Report hits on bytes that go to the holding register
  generate
    if (BYTES > 1) begin : g_hold_hit
      assign hold_hit[BYTES-2:0] = byte_hit[BYTES-2:0];
    end
    if (BYTES - 1 < `AA_WTS_HOLD_BYTES) begin : g_hold_pad
      assign hold_hit[`AA_WTS_HOLD_BYTES-1:BYTES-1] = {(`AA_WTS_HOLD_BYTES - BYTES + 1) {1'b0}};
    end
  endgenerate

  // Store both banks
  aa_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_bank_a (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (write_a && byte_hit[BYTES-1]),
      .d       (commit_value),
      .q       (value_a),
      .mismatch(mismatch[0])
  );

  aa_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_bank_b (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (write_b && byte_hit[BYTES-1]),
      .d       (commit_value),
      .q       (value_b),
      .mismatch(mismatch[1])
  );

  // Select the addressed byte for a read
  assign read_value = read_bank ? value_b : value_a;

  generate
    if (PADDED_W > WIDTH) begin : g_read_pad
      assign read_padded = {{(PADDED_W - WIDTH) {1'b0}}, read_value};
    end else begin : g_read_full
      assign read_padded = read_value;
    end
  endgenerate

  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_lane
      assign read_masked[8*b+:8] = read_padded[8*b+:8] & {8{byte_hit[b]}};
    end
  endgenerate

  aa_wts_or_bytes #(
      .COUNT(BYTES)
  ) u_read_or (
      .lanes(read_masked),
      .q    (read_byte)
  );

endmodule
