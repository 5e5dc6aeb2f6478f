// I2C target
`include "aa_defines.vh"

module aa_ctl_i2c #(
    parameter [6:0] I2C_ADDR = 7'h2C
) (
    input  wire                      clk,
    input  wire [               2:0] rst_tree,
    input  wire                      i2c_scl,
    input  wire                      i2c_sda,
    output wire                      i2c_sda_oe,
    output wire                      reg_wr,
    output wire                      reg_rd,
    output wire [`AA_REG_ADDR_W-1:0] reg_addr,
    output wire [               7:0] reg_wdata,
    input  wire [               7:0] reg_rdata,
    output wire                      wts_req,
    output wire                      wts_we,
    output wire [`AA_REG_ADDR_W-1:0] wts_addr,
    output wire [               7:0] wts_wdata,
    input  wire                      wts_done,
    input  wire                      wts_ack,
    input  wire [               7:0] wts_rdata,
    output wire [              12:0] upset_ctl,
    output wire [               2:0] upset_reg
);

  // Transfer states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ADDR = 3'd1;
  localparam [STATE_W-1:0] ST_PTR_HI = 3'd2;
  localparam [STATE_W-1:0] ST_PTR_LO = 3'd3;
  localparam [STATE_W-1:0] ST_WRITE = 3'd4;
  localparam [STATE_W-1:0] ST_READ = 3'd5;
  localparam [STATE_W-1:0] ST_IGNORE = 3'd6;

  localparam integer BIT_W = 4;
  localparam [BIT_W-1:0] BIT_LAST_DATA = 4'd7;
  localparam [BIT_W-1:0] BIT_ACK = 4'd8;
  localparam [BIT_W-1:0] BIT_DONE = 4'd9;

  // The pin reaches the FSM one edge after the synchronizer and filter have
  // settled, so the rest of the fixed commit latency is spent in this timer.
  localparam integer TIMER_W = 3;
  localparam integer COMMIT_WAIT_CYCLES = `AA_I2C_COMMIT - `AA_I2C_FILTER - 1;
  localparam [TIMER_W-1:0] COMMIT_WAIT = COMMIT_WAIT_CYCLES[TIMER_W-1:0];
  localparam [TIMER_W-1:0] FETCH_WAIT = 3'd1;

  // Filtered bus
  wire                      scl_level;
  wire                      scl_rise;
  wire                      scl_fall;
  wire                      sda_level;
  wire                      sda_rise;
  wire                      sda_fall;
  wire                      start_cond;
  wire                      stop_cond;

  // Protected state
  wire [       STATE_W-1:0] state_reg;
  reg  [       STATE_W-1:0] state_next;
  wire [         BIT_W-1:0] bit_reg;
  reg  [         BIT_W-1:0] bit_next;
  wire                      sda_oe_reg;
  reg                       sda_oe_next;
  wire                      ack_reg;
  reg                       ack_next;
  wire                      read_mode_reg;
  reg                       read_mode_next;
  wire [       TIMER_W-1:0] timer_reg;
  reg  [       TIMER_W-1:0] timer_next;
  wire                      wait_reg;
  wire                      wait_next;
  wire [`AA_REG_ADDR_W-1:0] pointer_reg;
  reg  [`AA_REG_ADDR_W-1:0] pointer_next;
  wire [               7:0] shift_reg;
  reg  [               7:0] shift_next;
  wire [               7:0] rdata_reg;
  reg  [               7:0] rdata_next;

  // Byte access
  wire                      reset_voted;
  wire [               7:0] byte_in;
  wire                      access;
  wire                      access_write;
  wire                      bank_space;
  wire                      bank_done;
  wire                      ack_update;
  wire                      ack_value;

  // Filter both pins
  aa_ctl_filter u_scl (
      .clk      (clk),
      .rst_tree (rst_tree),
      .pin      (i2c_scl),
      .level    (scl_level),
      .rise     (scl_rise),
      .fall     (scl_fall),
      .upset    (upset_ctl[2:0])
  );

  aa_ctl_filter u_sda (
      .clk      (clk),
      .rst_tree (rst_tree),
      .pin      (i2c_sda),
      .level    (sda_level),
      .rise     (sda_rise),
      .fall     (sda_fall),
      .upset    (upset_ctl[5:3])
  );

  // Detect bus conditions while SCL stays high
  assign start_cond   = sda_fall && scl_level && !scl_fall;
  assign stop_cond    = sda_rise && scl_level && !scl_fall;

  // Classify the pending byte access
  assign byte_in      = {shift_reg[6:0], sda_level};
  assign access       = (timer_reg == 3'd1);
  assign access_write = !read_mode_reg;
  assign bank_space   = (pointer_reg[15:14] == 2'b10);
  assign bank_done    = wait_reg && wts_done;
  assign wait_next    = (access && bank_space) ? 1'b1 : bank_done ? 1'b0 : wait_reg;

  // Answer a control write at once and a bank write when the store replies
  assign ack_update   = (access && access_write && !bank_space) || (bank_done && !read_mode_reg);
  assign ack_value    = bank_done ? wts_ack : 1'b1;

  // Transfer FSM
  always @(*) begin
    state_next     = state_reg;
    bit_next       = bit_reg;
    sda_oe_next    = sda_oe_reg;
    ack_next       = ack_reg;
    read_mode_next = read_mode_reg;
    shift_next     = shift_reg;
    timer_next     = (timer_reg != 3'd0) ? timer_reg - 3'd1 : timer_reg;

    if (start_cond) begin
      state_next  = ST_ADDR;
      bit_next    = 4'd0;
      sda_oe_next = 1'b0;
    end else if (stop_cond) begin
      state_next  = ST_IDLE;
      bit_next    = 4'd0;
      sda_oe_next = 1'b0;
    end else if ((state_reg != ST_IDLE) && (state_reg != ST_IGNORE)) begin
      if (scl_rise) begin
        // Take a bit on the rising edge
        if (bit_reg <= BIT_LAST_DATA) begin
          bit_next = bit_reg + 4'd1;
          if (state_reg != ST_READ) begin
            shift_next = byte_in;
          end
          if (bit_reg == BIT_LAST_DATA) begin
            case (state_reg)
              ST_ADDR: begin
                if (byte_in[7:1] == I2C_ADDR) begin
                  ack_next       = 1'b1;
                  read_mode_next = byte_in[0];
                end else begin
                  state_next = ST_IGNORE;
                  bit_next   = 4'd0;
                end
              end
              ST_WRITE: begin
                ack_next   = 1'b0;
                timer_next = COMMIT_WAIT;
              end
              ST_PTR_HI, ST_PTR_LO: begin
                ack_next = 1'b1;
              end
              default: begin
              end
            endcase
          end
        end else begin
          // Sample the acknowledge slot and prefetch read data. The bit count
          // is BIT_ACK here, because BIT_DONE always meets an SCL fall first.
          bit_next = BIT_DONE;
          if (state_reg == ST_READ) begin
            if (sda_level) begin
              state_next = ST_IGNORE;
              bit_next   = 4'd0;
            end else begin
              timer_next = FETCH_WAIT;
            end
          end else if ((state_reg == ST_ADDR) && read_mode_reg) begin
            timer_next = FETCH_WAIT;
          end
        end
      end else if (scl_fall) begin
        // Change SDA only after SCL has fallen
        if (bit_reg == BIT_ACK) begin
          sda_oe_next = (state_reg != ST_READ) && ack_reg;
        end else if (bit_reg == BIT_DONE) begin
          bit_next = 4'd0;
          case (state_reg)
            ST_ADDR:   state_next = read_mode_reg ? ST_READ : ST_PTR_HI;
            ST_PTR_HI: state_next = ST_PTR_LO;
            ST_PTR_LO: state_next = ST_WRITE;
            default:   state_next = state_reg;
          endcase
          if ((state_reg == ST_READ) || ((state_reg == ST_ADDR) && read_mode_reg)) begin
            shift_next  = rdata_reg;
            sda_oe_next = !rdata_reg[7];
          end else begin
            sda_oe_next = 1'b0;
          end
        end else if ((state_reg == ST_READ) && (bit_reg != 4'd0)) begin
          shift_next  = {shift_reg[6:0], 1'b0};
          sda_oe_next = !shift_reg[6];
        end
      end
    end

    if (ack_update) begin
      ack_next = ack_value;
    end
  end

  // Pointer and read data follow the byte accesses
  always @(*) begin
    pointer_next = pointer_reg;
    rdata_next   = rdata_reg;
    if (!start_cond && !stop_cond && scl_rise && (bit_reg == BIT_LAST_DATA)) begin
      if (state_reg == ST_PTR_HI) begin
        pointer_next[15:8] = byte_in;
      end else if (state_reg == ST_PTR_LO) begin
        pointer_next[7:0] = byte_in;
      end
    end
    if (access && !bank_space) begin
      pointer_next = pointer_reg + 16'd1;
      if (!access_write) begin
        rdata_next = reg_rdata;
      end
    end else if (bank_done) begin
      pointer_next = pointer_reg + 16'd1;
      if (read_mode_reg) begin
        rdata_next = wts_rdata;
      end
    end
  end

  aa_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (state_next),
      .q       (state_reg),
      .mismatch(upset_ctl[6])
  );

  aa_tmr_reg #(
      .WIDTH(BIT_W)
  ) u_bit (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (bit_next),
      .q       (bit_reg),
      .mismatch(upset_ctl[7])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_sda_oe (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (sda_oe_next),
      .q       (sda_oe_reg),
      .mismatch(upset_ctl[8])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_ack (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (ack_next),
      .q       (ack_reg),
      .mismatch(upset_ctl[9])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_read_mode (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (read_mode_next),
      .q       (read_mode_reg),
      .mismatch(upset_ctl[10])
  );

  aa_tmr_reg #(
      .WIDTH(TIMER_W)
  ) u_timer (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (timer_next),
      .q       (timer_reg),
      .mismatch(upset_ctl[11])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_wait (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (wait_next),
      .q       (wait_reg),
      .mismatch(upset_ctl[12])
  );

  aa_tmr_reg #(
      .WIDTH(`AA_REG_ADDR_W)
  ) u_pointer (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (pointer_next),
      .q       (pointer_reg),
      .mismatch(upset_reg[0])
  );

  aa_tmr_reg #(
      .WIDTH(8)
  ) u_shift (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (shift_next),
      .q       (shift_reg),
      .mismatch(upset_reg[1])
  );

  aa_tmr_reg #(
      .WIDTH(8)
  ) u_rdata (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (rdata_next),
      .q       (rdata_reg),
      .mismatch(upset_reg[2])
  );

  // Release SDA from the first cycle of reset, one cycle before the FSM clears
  assign reset_voted = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                       (rst_tree[0] & rst_tree[2]);
  assign i2c_sda_oe = sda_oe_reg && !reset_voted;

  // Drive the register and bank requests
  assign reg_wr     = access && access_write && !bank_space;
  assign reg_rd     = access && !access_write && !bank_space;
  assign reg_addr   = pointer_reg;
  assign reg_wdata  = shift_reg;
  assign wts_req    = access && bank_space;
  assign wts_we     = access_write;
  assign wts_addr   = pointer_reg;
  assign wts_wdata  = shift_reg;

endmodule
