// Reachability of the SCL-rise else branch of the I2C target
module aa_ctl_i2c_reach (
    input wire       clk,
    input wire       i2c_scl,
    input wire       i2c_sda,
    input wire       enable,
    input wire [7:0] reg_rdata,
    input wire       wts_done,
    input wire       wts_ack,
    input wire [7:0] wts_rdata
);
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_IGNORE = 3'd6;
  localparam [3:0] BIT_ACK = 4'd8;

  wire        i2c_sda_oe;
  wire        reg_wr;
  wire        reg_rd;
  wire [15:0] reg_addr;
  wire [ 7:0] reg_wdata;
  wire        wts_req;
  wire        wts_we;
  wire [15:0] wts_addr;
  wire [ 7:0] wts_wdata;
  wire [12:0] upset_ctl;
  wire [ 2:0] upset_reg;
  wire        branch_taken;

  // Reset every copy in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Drive the pins freely, SDA wired with the target's pull-down
  aa_ctl_i2c dut (
      .clk       (clk),
      .rst_tree  (started ? 3'b000 : 3'b111),
      .enable    (enable),
      .i2c_scl   (i2c_scl),
      .i2c_sda   (i2c_sda & ~i2c_sda_oe),
      .i2c_sda_oe(i2c_sda_oe),
      .reg_wr    (reg_wr),
      .reg_rd    (reg_rd),
      .reg_addr  (reg_addr),
      .reg_wdata (reg_wdata),
      .reg_rdata (reg_rdata),
      .wts_req   (wts_req),
      .wts_we    (wts_we),
      .wts_addr  (wts_addr),
      .wts_wdata (wts_wdata),
      .wts_done  (wts_done),
      .wts_ack   (wts_ack),
      .wts_rdata (wts_rdata),
      .upset_ctl (upset_ctl),
      .upset_reg (upset_reg)
  );

  // Decode the path to the empty else of the SCL-rise test
  assign branch_taken = enable && !dut.start_cond && !dut.stop_cond &&
                        (dut.state_reg != ST_IDLE) && (dut.state_reg != ST_IGNORE) &&
                        dut.scl_rise && (dut.bit_reg > BIT_ACK);

  always @(posedge clk) begin
    if (started) begin
      assert (!branch_taken);
    end
  end
endmodule
