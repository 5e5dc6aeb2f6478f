// Array of banked constants
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_array #(
    parameter integer COUNT = 1,
    parameter integer WIDTH = 8,
    parameter [`AA_BANK_OFFSET_W-1:0] BASE = 0,
    parameter [`AA_BANK_OFFSET_W-1:0] STRIDE = 1,
    parameter [COUNT*WIDTH-1:0] RESET_VALUE = {(COUNT * WIDTH) {1'b0}}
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
    output wire [                   1:0] mismatch,
    output wire [`AA_WTS_HOLD_BYTES-1:0] hold_hit,
    output wire [                   7:0] read_byte
);

  // Address bits of a dense array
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

  // Offsets of one byte position in every constant
  function [STRIDE*COUNT-1:0] position_mask;
    input integer position;
    integer element;
    begin
      position_mask = {(STRIDE * COUNT) {1'b0}};
      for (element = 0; element < COUNT; element = element + 1) begin
        position_mask[STRIDE*element+position] = 1'b1;
      end
    end
  endfunction

  localparam integer BYTES = (WIDTH + 7) / 8;
  localparam integer PADDED_W = 8 * BYTES;
  localparam integer ARRAY_W = COUNT * WIDTH;

  wire [   BYTES-1:0] position_hit;
  wire [ ARRAY_W-1:0] write_mask;
  wire [ ARRAY_W-1:0] read_image;
  wire [   WIDTH-1:0] read_value;
  wire [PADDED_W-1:0] read_padded;
  wire [PADDED_W-1:0] read_lanes;

  assign read_image = read_bank ? value_b : value_a;

  genvar b;
  genvar i;
  generate
    if (STRIDE == 1 && WIDTH == 8 && COUNT > 1) begin : g_dense
      localparam integer INDEX_W = ceil_log2(COUNT);
      localparam integer LAST_INDEX = COUNT - 1;
      localparam [`AA_BANK_OFFSET_W-1:0] LAST = BASE + LAST_INDEX[`AA_BANK_OFFSET_W-1:0];
      wire [INDEX_W-1:0] index;
      wire [INDEX_W+2:0] first_bit;
      wire in_range;

      // Locate the weight from the offset
      assign in_range = (offset >= BASE) && (offset <= LAST);
      assign index = offset[INDEX_W-1:0] - BASE[INDEX_W-1:0];
      assign first_bit = {index, 3'b000};
      assign position_hit = in_range;

      // Decode the write mask and select the read with shifts
      assign write_mask = {{(ARRAY_W - WIDTH) {1'b0}}, {WIDTH{in_range}}} << first_bit;
      assign read_value = read_image[first_bit+:WIDTH] & {WIDTH{in_range}};
    end else begin : g_sparse
      localparam integer SPAN = STRIDE * COUNT;
      localparam [SPAN-1:0] FIRST_HIT = 1;
      wire [`AA_BANK_OFFSET_W-1:0] relative;
      wire [             SPAN-1:0] offset_hit;
      wire [            COUNT-1:0] last_hit;
      wire [            COUNT-1:0] element_hit;
      wire [          ARRAY_W-1:0] read_mask;

      // Decode the offset inside the array, where a lower offset wraps beyond the span
      assign relative   = offset - BASE;
      assign offset_hit = FIRST_HIT << relative;

      // Collect the hits of each byte position over all constants
      for (b = 0; b < BYTES; b = b + 1) begin : g_position
        localparam [SPAN-1:0] POSITIONS = position_mask(b);
        assign position_hit[b] = |(offset_hit & POSITIONS);
      end

      // Collect the hits of each constant
      for (i = 0; i < COUNT; i = i + 1) begin : g_elem
        assign last_hit[i]    = offset_hit[STRIDE*i+BYTES-1];
        assign element_hit[i] = |offset_hit[STRIDE*i+:BYTES];
      end

      // Spread the hits over the bits of each constant
      for (i = 0; i < COUNT; i = i + 1) begin : g_mask
        assign write_mask[WIDTH*i+:WIDTH] = {WIDTH{last_hit[i]}};
        assign read_mask[WIDTH*i+:WIDTH]  = {WIDTH{element_hit[i]}};
      end

      // Merge the masked constants into the addressed one
      aa_wts_fold #(
          .COUNT(COUNT),
          .WIDTH(WIDTH)
      ) u_read_fold (
          .fields(read_image & read_mask),
          .q     (read_value)
      );
    end
  endgenerate

  // Report hits on bytes that go to the holding register
  generate
    if (BYTES > 1) begin : g_hold_hit
      assign hold_hit[BYTES-2:0] = position_hit[BYTES-2:0];
    end
    if (BYTES - 1 < `AA_WTS_HOLD_BYTES) begin : g_hold_pad
      assign hold_hit[`AA_WTS_HOLD_BYTES-1:BYTES-1] = {(`AA_WTS_HOLD_BYTES - BYTES + 1) {1'b0}};
    end
  endgenerate

  // Store both banks, each bit written only when its constant commits
  aa_tmr_reg #(
      .WIDTH      (ARRAY_W),
      .RESET_VALUE(RESET_VALUE),
      .WE_W       (ARRAY_W)
  ) u_bank_a (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (write_mask & {ARRAY_W{write_a}}),
      .d       ({COUNT{commit_value}}),
      .q       (value_a),
      .mismatch(mismatch[0])
  );

  aa_tmr_reg #(
      .WIDTH      (ARRAY_W),
      .RESET_VALUE(RESET_VALUE),
      .WE_W       (ARRAY_W)
  ) u_bank_b (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (write_mask & {ARRAY_W{write_b}}),
      .d       ({COUNT{commit_value}}),
      .q       (value_b),
      .mismatch(mismatch[1])
  );

  // Pick the addressed byte of the constant
  generate
    if (PADDED_W > WIDTH) begin : g_read_pad
      assign read_padded = {{(PADDED_W - WIDTH) {1'b0}}, read_value};
    end else begin : g_read_full
      assign read_padded = read_value;
    end
    for (b = 0; b < BYTES; b = b + 1) begin : g_lane
      assign read_lanes[8*b+:8] = read_padded[8*b+:8] & {8{position_hit[b]}};
    end
  endgenerate

  aa_wts_fold #(
      .COUNT(BYTES),
      .WIDTH(8)
  ) u_byte_fold (
      .fields(read_lanes),
      .q     (read_byte)
  );

endmodule
