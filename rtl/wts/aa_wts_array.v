// Array of banked constants
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_array #(
    parameter integer COUNT = 1,
    parameter integer WIDTH = 8,
    parameter [`AA_BANK_OFFSET_W-1:0] BASE = 0,
    parameter [`AA_BANK_OFFSET_W-1:0] STRIDE = 1,
    parameter integer SPLIT = COUNT,
    parameter [`AA_BANK_OFFSET_W-1:0] UPPER_BASE = 0,
    parameter [COUNT*WIDTH-1:0] RESET_VALUE = {(COUNT * WIDTH) {1'b0}}
) (
    input  wire                          clk,
    input  wire [                   2:0] rst_tree,
    input  wire [ `AA_BANK_OFFSET_W-1:0] offset,
    input  wire [             WIDTH-1:0] commit_value,
    input  wire                          write_a,
    input  wire                          write_b,
    input  wire                          chain_ok,
    input  wire                          read_bank,
    output wire [       COUNT*WIDTH-1:0] value_a,
    output wire [       COUNT*WIDTH-1:0] value_b,
    output wire [                   1:0] mismatch,
    output wire [`AA_WTS_HOLD_BYTES-1:0] hold_hit,
    output wire                          follow_hit,
    output wire [                   7:0] read_byte
);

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

  localparam integer OFFSET_W = `AA_BANK_OFFSET_W;
  localparam integer BYTES = (WIDTH + 7) / 8;
  localparam integer PADDED_W = 8 * BYTES;
  localparam integer ARRAY_W = COUNT * WIDTH;
  localparam integer SPAN = STRIDE * COUNT;
  localparam integer LOW_W = 5;
  localparam integer LOW_SPAN = 1 << LOW_W;
  localparam integer LOWER_SPAN = STRIDE * SPLIT;

  wire [    SPAN-1:0] offset_hit;
  wire [   BYTES-1:0] position_hit;
  wire [   COUNT-1:0] last_hit;
  wire [   COUNT-1:0] element_hit;
  wire [ ARRAY_W-1:0] write_mask;
  wire [ ARRAY_W-1:0] read_mask_a;
  wire [ ARRAY_W-1:0] read_mask_b;
  wire [   WIDTH-1:0] read_value;
  wire [PADDED_W-1:0] read_padded;
  wire [PADDED_W-1:0] read_lanes;
  wire                commit_a;
  wire                commit_b;

  // Decode the offset one-hot in each region
  // Elements from SPLIT on sit at UPPER_BASE, and their hits follow those of the lower region.
  // A shift of a one-hot vector by the offset would build a barrel shifter as wide as the array.
  genvar r;
  genvar b;
  genvar i;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_region
      localparam [OFFSET_W-1:0] REGION_BASE = (r == 0) ? BASE : UPPER_BASE;
      localparam integer REGION_FIRST = (r == 0) ? 0 : LOWER_SPAN;
      localparam integer REGION_SPAN = (r == 0) ? LOWER_SPAN : SPAN - LOWER_SPAN;
      localparam integer HIGH_SPAN = (REGION_SPAN + LOW_SPAN - 1) / LOW_SPAN;
      if (REGION_SPAN > 0) begin : g_decode
        wire [ OFFSET_W-1:0] relative;
        wire [ LOW_SPAN-1:0] low_hit;
        wire [HIGH_SPAN-1:0] high_hit;

        // Locate the offset inside the region, where a lower offset wraps beyond the span
        assign relative = offset - REGION_BASE;

        // Predecode the low and high bits
        for (i = 0; i < LOW_SPAN; i = i + 1) begin : g_low
          localparam [LOW_W-1:0] LOW = i;
          assign low_hit[i] = (relative[LOW_W-1:0] == LOW);
        end
        for (i = 0; i < HIGH_SPAN; i = i + 1) begin : g_high
          localparam [OFFSET_W-LOW_W-1:0] HIGH = i;
          assign high_hit[i] = (relative[OFFSET_W-1:LOW_W] == HIGH);
        end
        for (i = 0; i < REGION_SPAN; i = i + 1) begin : g_offset
          assign offset_hit[REGION_FIRST+i] = high_hit[i/LOW_SPAN] & low_hit[i%LOW_SPAN];
        end
      end
    end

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

    // Spread the hits over the bits of each constant and the read bank
    for (i = 0; i < COUNT; i = i + 1) begin : g_mask
      assign write_mask[WIDTH*i+:WIDTH]  = {WIDTH{last_hit[i]}};
      assign read_mask_a[WIDTH*i+:WIDTH] = {WIDTH{element_hit[i] && !read_bank}};
      assign read_mask_b[WIDTH*i+:WIDTH] = {WIDTH{element_hit[i] && read_bank}};
    end
  endgenerate

  // Merge the masked constants of both banks into the addressed one
  aa_wts_fold #(
      .COUNT(COUNT),
      .WIDTH(WIDTH)
  ) u_read_fold (
      .fields((value_a & read_mask_a) | (value_b & read_mask_b)),
      .q     (read_value)
  );

  // Report hits on bytes that go to the holding register, and on bytes after the first
  // Commit a multi-byte constant only when its lower bytes were taken just before, in order.
  generate
    if (BYTES > 1) begin : g_hold_hit
      assign hold_hit[BYTES-2:0] = position_hit[BYTES-2:0];
      assign follow_hit = |position_hit[BYTES-1:1];
      assign commit_a = write_a && chain_ok;
      assign commit_b = write_b && chain_ok;
    end else begin : g_single
      wire unused_chain_ok;
      assign unused_chain_ok = chain_ok;
      assign follow_hit = 1'b0;
      assign commit_a = write_a;
      assign commit_b = write_b;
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
      .we      (write_mask & {ARRAY_W{commit_a}}),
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
      .we      (write_mask & {ARRAY_W{commit_b}}),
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
