// I2C target against its mutant, compared where the outputs are used
`default_nettype none
`include "aa_defines.vh"

module aa_ctl_i2c_miter (
    input wire clk,
    input wire enable,
    input wire i2c_scl,
    input wire i2c_sda,
    input wire [7:0] reg_rdata,
    input wire wts_done,
    input wire wts_ack,
    input wire [7:0] wts_rdata
);

  // Reset both for the first cycles
  reg [1:0] age = 2'd0;
  wire [2:0] rst_tree = (age < 2'd3) ? 3'b111 : 3'b000;

  always @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  wire gold_sda_oe;
  wire gold_reg_wr;
  wire gold_reg_rd;
  wire [`AA_REG_ADDR_W-1:0] gold_reg_addr;
  wire [7:0] gold_reg_wdata;
  wire gold_wts_req;
  wire gold_wts_we;
  wire [`AA_REG_ADDR_W-1:0] gold_wts_addr;
  wire [7:0] gold_wts_wdata;
  wire [10:0] gold_upset_ctl;
  wire [2:0] gold_upset_reg;
  wire gate_sda_oe;
  wire gate_reg_wr;
  wire gate_reg_rd;
  wire [`AA_REG_ADDR_W-1:0] gate_reg_addr;
  wire [7:0] gate_reg_wdata;
  wire gate_wts_req;
  wire gate_wts_we;
  wire [`AA_REG_ADDR_W-1:0] gate_wts_addr;
  wire [7:0] gate_wts_wdata;
  wire [10:0] gate_upset_ctl;
  wire [2:0] gate_upset_reg;

  aa_ctl_i2c u_gold (
      .clk       (clk),
      .rst_tree  (rst_tree),
      .enable    (enable),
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
      .rst_tree  (rst_tree),
      .enable    (enable),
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

  // Write data counts only with its write strobe, every other output always
  always @(*) begin
    if (rst_tree == 3'b000) begin
      assert (gold_sda_oe == gate_sda_oe);
      assert ((gold_reg_wr == gate_reg_wr) && (gold_reg_rd == gate_reg_rd));
      assert (gold_reg_addr == gate_reg_addr);
      assert (!gold_reg_wr || (gold_reg_wdata == gate_reg_wdata));
      assert ((gold_wts_req == gate_wts_req) && (gold_wts_we == gate_wts_we));
      assert (gold_wts_addr == gate_wts_addr);
      assert (!(gold_wts_req && gold_wts_we) || (gold_wts_wdata == gate_wts_wdata));
      assert ((gold_upset_ctl == gate_upset_ctl) && (gold_upset_reg == gate_upset_reg));
    end
  end

endmodule
