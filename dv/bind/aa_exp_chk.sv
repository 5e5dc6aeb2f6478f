// Exponential stage checker
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_chk (
    input logic                                  clk,
    input logic [               `AA_PHASE_W-1:0] phase,
    input logic [               `AA_EXP_X_W-1:0] factor,
    input logic [`AA_NUM_CLUS*`AA_EOUT_W-1:0]    exp_energy,
    input logic [`AA_NUM_CLUS*`AA_QUAL_W-1:0]    exp_quality,
    input logic [              `AA_NUM_CLUS-1:0] exp_valid,
    input logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0]    exp_flags,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0]     exp_du,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0]     exp_dv,
    input logic                                  l23_valid,
    input logic [                 `AA_POS_W-1:0] l23_du,
    input logic [                 `AA_POS_W-1:0] l23_dv,
    input logic                                  l23_pos_clip,
    input logic [                 `AA_SUM_W-1:0] energy_delayed,
    input logic [              `AA_EXP_EG_W-1:0] scale_energy,
    input logic [`AA_EXP_X_W+`AA_EXP_EG_W-1:0]   scale_product
);

  localparam logic [`AA_EOUT_W-1:0] EOUT_MAX = '1;

  // Factor bounds: K exp(-1) and K exp(1 - 2^-15) at 24 fraction bits, widened
  // by the 2^-14 accuracy limit. The linear factor of AA_NO_EXP spans 0 to 65535.
`ifdef AA_NO_EXP
  localparam int X_MIN = 0;
  localparam int X_MAX = 65535;
`else
  localparam int X_MIN = 5111081;
  localparam int X_MAX = 37769527;
`endif

  // Random power-up state leaves the factor pipeline within two crossings
  localparam int FLUSH_CYCLES = 2 * `AA_CYCLES;

  int age;

  logic started;

  // Skip the first edge, where $past has no history
  initial begin
    started = 1'b0;
    age     = 0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    if (age < FLUSH_CYCLES) age <= age + 1;
  end

  // Every 16-bit correction is legal, so the factor always lies in range
  a_factor_range :
  assert property (@(posedge clk) disable iff (age < FLUSH_CYCLES)
    int'(factor) >= X_MIN && int'(factor) <= X_MAX)
  else $error("exp factor %0d outside %0d to %0d", factor, X_MIN, X_MAX);

  localparam int EG_W = `AA_EXP_EG_W;

`ifndef AA_NO_EXP
  // The energy carries the reciprocal gain
  localparam int GAIN_LATENCY = 3;
  localparam logic [EG_W-1:0] GAIN = EG_W'(`AA_EXP_GAIN);

  a_energy_gain :
  assert property (@(posedge clk) disable iff (age < FLUSH_CYCLES)
    scale_energy == EG_W'($past(energy_delayed, GAIN_LATENCY)) * GAIN)
  else $error("exp energy times gain %0d differs from %0d x %0d", scale_energy,
              $past(energy_delayed, GAIN_LATENCY), GAIN);
`else
  // The energy enters the multiply without the gain
  a_energy_plain :
  assert property (@(posedge clk) scale_energy == EG_W'(energy_delayed))
  else $error("exp energy %0d differs from %0d", scale_energy, energy_delayed);
`endif

  // The partial products of the energy multiply add up to the full product
  localparam int PROD_W = `AA_EXP_X_W + `AA_EXP_EG_W;
  localparam int PROD_LATENCY = 3;

  a_energy_product :
  assert property (@(posedge clk) disable iff (age < FLUSH_CYCLES)
    scale_product == PROD_W'($past(scale_energy, PROD_LATENCY)) *
                     PROD_W'($past(factor, PROD_LATENCY)))
  else $error("exp energy product %0d differs from %0d x %0d", scale_product,
              $past(scale_energy, PROD_LATENCY), $past(factor, PROD_LATENCY));

  // Keep the head results for as many cycles as a cluster spends in the stage,
  // entry 0 holding the values of the current cycle
  localparam int VALID_AGE = `AA_T_EXP + 1 - (`AA_T_L23 + 1);
  localparam int POS_AGE = `AA_T_EXP + 1 - (`AA_T_L23_POS + 1);
  localparam int POS_SIDE_W = 2 * `AA_POS_W + 1;

  logic [VALID_AGE:0] valid_history;
  logic [VALID_AGE:0][POS_SIDE_W-1:0] position_history;
  logic [`AA_POS_W-1:0] past_du;
  logic [`AA_POS_W-1:0] past_dv;
  logic past_clip;

  always_comb begin
    valid_history[0] = l23_valid;
    position_history[0] = {l23_du, l23_dv, l23_pos_clip};
  end

  always @(posedge clk) begin
    valid_history[VALID_AGE:1] <= valid_history[VALID_AGE-1:0];
    position_history[VALID_AGE:1] <= position_history[VALID_AGE-1:0];
  end

  assign {past_du, past_dv, past_clip} = position_history[POS_AGE];

  for (genvar c = 0; c < `AA_NUM_CLUS; c++) begin : g_clus
    localparam logic [`AA_PHASE_W-1:0] LOAD_PHASE = `AA_PHASE_W'((`AA_T_EXP + c * `AA_CLUS_STRIDE) % `AA_CYCLES);

    logic                   loaded;
    logic [`AA_EOUT_W-1:0]  energy;
    logic [`AA_QUAL_W-1:0]  quality;
    logic [`AA_FLAG_W-1:0]  flags;
    logic [ `AA_POS_W-1:0]  du;
    logic [ `AA_POS_W-1:0]  dv;

    assign energy  = exp_energy[c*`AA_EOUT_W+:`AA_EOUT_W];
    assign quality = exp_quality[c*`AA_QUAL_W+:`AA_QUAL_W];
    assign flags   = exp_flags[c*`AA_FLAG_W+:`AA_FLAG_W];
    assign du      = exp_du[c*`AA_POS_W+:`AA_POS_W];
    assign dv      = exp_dv[c*`AA_POS_W+:`AA_POS_W];

    // Note when the cluster's registers have been written once
    initial loaded = 1'b0;

    always @(posedge clk) begin
      if (phase == LOAD_PHASE) loaded <= 1'b1;
    end

    // Results change only at the end of the cluster's own cycle
    a_schedule :
    assert property (@(posedge clk) disable iff (!started)
      $changed({energy, quality, exp_valid[c], flags, du, dv}) |-> $past(phase) == LOAD_PHASE)
    else $error("exp cluster %0d outputs changed after phase %0d", c, $past(phase));

    // Empty slots carry zero energy, zero offsets and no flag
    a_empty :
    assert property (@(posedge clk) disable iff (!loaded)
      !exp_valid[c] |-> energy == '0 && flags == '0 && du == '0 && dv == '0)
    else $error("exp cluster %0d empty with energy %0d flags %b du %0d dv %0d", c, energy, flags,
                int'($signed(du)), int'($signed(dv)));

    // A valid cluster loads the offsets and the position clip of its head beat,
    // one cycle behind its quality
    a_position :
    assert property (@(posedge clk) disable iff (age < FLUSH_CYCLES)
      $past(phase) == LOAD_PHASE && valid_history[VALID_AGE] |->
        du == past_du && dv == past_dv && flags[`AA_FLAG_POS_SAT] == past_clip)
    else $error("exp cluster %0d position du %0d dv %0d flag %b, expected %0d %0d %b", c, int'($signed(du)),
                int'($signed(dv)), flags[`AA_FLAG_POS_SAT], int'($signed(past_du)), int'($signed(past_dv)),
                past_clip);

    // A saturated result sits at full scale
    a_saturated :
    assert property (@(posedge clk) disable iff (!loaded)
      flags[`AA_FLAG_OUT_SAT] |-> energy == EOUT_MAX)
    else $error("exp cluster %0d saturated at %0d", c, energy);
  end

endmodule

bind aa_exp aa_exp_chk u_exp_chk (
    .clk           (clk),
    .phase         (phase),
    .factor        (factor),
    .exp_energy    (exp_energy),
    .exp_quality   (exp_quality),
    .exp_valid     (exp_valid),
    .exp_flags     (exp_flags),
    .exp_du        (exp_du),
    .exp_dv        (exp_dv),
    .l23_valid     (l23_valid),
    .l23_du        (l23_du),
    .l23_dv        (l23_dv),
    .l23_pos_clip  (l23_pos_clip),
    .energy_delayed(energy_delayed),
    .scale_energy  (scale_energy),
    .scale_product (u_scale.product_reg)
);
