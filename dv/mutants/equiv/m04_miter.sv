// I2C target miter for m04
`include "aa_defines.vh"

module miter_m04 (
    input wire       clk,
    input wire       rst,
    input wire       i2c_scl,
    input wire       i2c_sda,
    input wire [7:0] reg_rdata,
    input wire       wts_done,
    input wire       wts_ack,
    input wire [7:0] wts_rdata
);

  wire                      gold_sda_oe;
  wire                      gold_reg_wr;
  wire                      gold_reg_rd;
  wire [`AA_REG_ADDR_W-1:0] gold_reg_addr;
  wire [               7:0] gold_reg_wdata;
  wire                      gold_wts_req;
  wire                      gold_wts_we;
  wire [`AA_REG_ADDR_W-1:0] gold_wts_addr;
  wire [               7:0] gold_wts_wdata;
  wire [              12:0] gold_upset_ctl;
  wire [               2:0] gold_upset_reg;
  wire                      gate_sda_oe;
  wire                      gate_reg_wr;
  wire                      gate_reg_rd;
  wire [`AA_REG_ADDR_W-1:0] gate_reg_addr;
  wire [               7:0] gate_reg_wdata;
  wire                      gate_wts_req;
  wire                      gate_wts_we;
  wire [`AA_REG_ADDR_W-1:0] gate_wts_addr;
  wire [               7:0] gate_wts_wdata;
  wire [              12:0] gate_upset_ctl;
  wire [               2:0] gate_upset_reg;

  aa_ctl_i2c u_gold (
      .clk       (clk),
      .rst_tree  ({3{rst}}),
      .i2c_scl   (i2c_scl),
      .i2c_sda   (i2c_sda),
      .i2c_sda_oe(gold_sda_oe),
      .reg_wr    (gold_reg_wr),
      .reg_rd    (gold_reg_rd),
      .reg_addr  (gold_reg_addr),
      .reg_wdata (gold_reg_wdata),
      .reg_rdata (reg_rdata),
      .wts_req   (gold_wts_req),
      .wts_we    (gold_wts_we),
      .wts_addr  (gold_wts_addr),
      .wts_wdata (gold_wts_wdata),
      .wts_done  (wts_done),
      .wts_ack   (wts_ack),
      .wts_rdata (wts_rdata),
      .upset_ctl (gold_upset_ctl),
      .upset_reg (gold_upset_reg)
  );

  aa_ctl_i2c_gate u_gate (
      .clk       (clk),
      .rst_tree  ({3{rst}}),
      .i2c_scl   (i2c_scl),
      .i2c_sda   (i2c_sda),
      .i2c_sda_oe(gate_sda_oe),
      .reg_wr    (gate_reg_wr),
      .reg_rd    (gate_reg_rd),
      .reg_addr  (gate_reg_addr),
      .reg_wdata (gate_reg_wdata),
      .reg_rdata (reg_rdata),
      .wts_req   (gate_wts_req),
      .wts_we    (gate_wts_we),
      .wts_addr  (gate_wts_addr),
      .wts_wdata (gate_wts_wdata),
      .wts_done  (wts_done),
      .wts_ack   (wts_ack),
      .wts_rdata (wts_rdata),
      .upset_ctl (gate_upset_ctl),
      .upset_reg (gate_upset_reg)
  );

  // Hold both sides in reset long enough to flush the copy comparison trees
  localparam integer RESET_CYCLES = 4;
  reg  [2:0] age = 3'd0;
  wire       started;

  always @(posedge clk) begin
    if (!started) begin
      age <= age + 3'd1;
    end
  end

  assign started = (age == RESET_CYCLES[2:0]);

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // Compare every port, and the write data only while a write is strobed
  always @(*) begin
    if (started) begin
      assert (gold_sda_oe == gate_sda_oe);
      assert (gold_reg_wr == gate_reg_wr);
      assert (gold_reg_rd == gate_reg_rd);
      assert (gold_reg_addr == gate_reg_addr);
      assert (gold_wts_req == gate_wts_req);
      assert (gold_wts_we == gate_wts_we);
      assert (gold_wts_addr == gate_wts_addr);
      assert (gold_upset_ctl == gate_upset_ctl);
      assert (gold_upset_reg == gate_upset_reg);
      assert (!gold_reg_wr || (gold_reg_wdata == gate_reg_wdata));
      assert (!(gold_wts_req && gold_wts_we) || (gold_wts_wdata == gate_wts_wdata));
    end
  end

endmodule
