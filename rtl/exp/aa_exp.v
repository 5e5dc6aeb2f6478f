// Energy correction
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp (
    input  wire                               clk,
    input  wire [                        2:0] rst_tree,
    input  wire [            `AA_PHASE_W-1:0] phase,
    input  wire [             `AA_CORR_W-1:0] l23_corr,
    input  wire [             `AA_QUAL_W-1:0] l23_quality,
    input  wire                               l23_valid,
    input  wire [             `AA_FLAG_W-1:0] l23_flags,
    input  wire [              `AA_POS_W-1:0] l23_du,
    input  wire [              `AA_POS_W-1:0] l23_dv,
    input  wire                               l23_pos_clip,
    input  wire [ `AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy,
    input  wire [           `AA_ESHIFT_W-1:0] out_eshift,
    output wire [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy,
    output wire [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality,
    output wire [           `AA_NUM_CLUS-1:0] exp_valid,
    output wire [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags,
    output wire [ `AA_NUM_CLUS*`AA_POS_W-1:0] exp_du,
    output wire [ `AA_NUM_CLUS*`AA_POS_W-1:0] exp_dv,
    output wire                               upset
);

  localparam integer SUM_W = `AA_SUM_W;
  localparam integer EOUT_W = `AA_EOUT_W;
  localparam integer QUAL_W = `AA_QUAL_W;
  localparam integer FLAG_W = `AA_FLAG_W;
  localparam integer X_W = `AA_EXP_X_W;
  localparam integer EG_W = `AA_EXP_EG_W;
  localparam integer PHASE_W = `AA_PHASE_W;

  // Take cluster c in cycle ENTRY + 4c and register it at the end of EXIT + 4c
  localparam integer ENTRY = `AA_T_L23 + 1;
  localparam integer EXIT = `AA_T_EXP;
  localparam integer STRIDE = `AA_CLUS_STRIDE;
  // The CORDIC has x ready 16 cycles after it takes z, and the scale path
  // needs five more, which together fill the 21 cycles from ENTRY to EXIT.
  // The energy meets x after its own three-cycle gain multiply.
  localparam integer CORDIC_LATENCY = 16;
  localparam integer SIDE_DELAY = EXIT - ENTRY;
  localparam integer ENTRY_CYCLE_0 = ENTRY % `AA_CYCLES;
  localparam integer ENTRY_CYCLE_1 = (ENTRY + STRIDE) % `AA_CYCLES;
  localparam [PHASE_W-1:0] ENTRY_PHASE_0 = ENTRY_CYCLE_0[PHASE_W-1:0];
  localparam [PHASE_W-1:0] ENTRY_PHASE_1 = ENTRY_CYCLE_1[PHASE_W-1:0];
  localparam integer SIDE_W = QUAL_W + 1 + FLAG_W;
  localparam [FLAG_W-1:0] OUT_SAT_BIT = {{(FLAG_W - 1) {1'b0}}, 1'b1} << `AA_FLAG_OUT_SAT;
  localparam [FLAG_W-1:0] POS_SAT_BIT = {{(FLAG_W - 1) {1'b0}}, 1'b1} << `AA_FLAG_POS_SAT;
  localparam integer POS_W = `AA_POS_W;
  // du, dv and their clip are registered one cycle after z and q
  localparam integer POS_DELAY = SIDE_DELAY - (`AA_T_L23_POS - `AA_T_L23);
  localparam integer POS_SIDE_W = 2 * POS_W + 1;

`ifdef AA_NO_EXP
  localparam integer CORR_W = `AA_CORR_W;
  localparam integer FRAC = `AA_CORR_FRAC;
  localparam integer ENERGY_DELAY = CORDIC_LATENCY;
`else
  localparam integer GAIN_LATENCY = 3;
  localparam integer FRAC = `AA_EXP_P_FRAC;
  localparam integer ENERGY_DELAY = CORDIC_LATENCY - GAIN_LATENCY;
`endif

  reg  [               SUM_W-1:0] entry_energy;
  wire [               SUM_W-1:0] energy_delayed;
  wire [  ENERGY_DELAY*SUM_W-1:0] unused_energy_taps;
  wire [   SIDE_DELAY*SIDE_W-1:0] unused_side_taps;
  wire [                 X_W-1:0] factor;
  wire [                EG_W-1:0] scale_energy;
  wire [              SIDE_W-1:0] side_in;
  wire [              SIDE_W-1:0] side_out;
  wire [              QUAL_W-1:0] side_quality;
  wire                            side_valid;
  wire [              FLAG_W-1:0] side_flags;
  wire [              EOUT_W-1:0] scaled_energy;
  wire                            scaled_clip;
  wire [          POS_SIDE_W-1:0] pos_in;
  wire [          POS_SIDE_W-1:0] pos_out;
  wire [POS_DELAY*POS_SIDE_W-1:0] unused_pos_taps;
  wire [               POS_W-1:0] side_du;
  wire [               POS_W-1:0] side_dv;
  wire                            side_pos_clip;

  // Pick the raw energy of the cluster entering this cycle
  always @(*) begin
    case (phase)
      ENTRY_PHASE_0: entry_energy = sb_energy[0*SUM_W+:SUM_W];
      ENTRY_PHASE_1: entry_energy = sb_energy[1*SUM_W+:SUM_W];
      default:       entry_energy = sb_energy[2*SUM_W+:SUM_W];
    endcase
  end

  // Hold the energy while the CORDIC runs
  aa_delay #(
      .WIDTH(SUM_W),
      .DEPTH(ENERGY_DELAY)
  ) u_energy_delay (
      .clk (clk),
      .en  (1'b1),
      .d   (entry_energy),
      .taps(unused_energy_taps),
      .q   (energy_delayed)
  );

  // Carry quality, valid and flags alongside
  assign side_in = {l23_quality, l23_valid, l23_flags};

  aa_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_DELAY)
  ) u_side_delay (
      .clk (clk),
      .en  (1'b1),
      .d   (side_in),
      .taps(unused_side_taps),
      .q   (side_out)
  );

  assign {side_quality, side_valid, side_flags} = side_out;

  // Carry the position corrections and their clip one cycle behind
  assign pos_in = {l23_du, l23_dv, l23_pos_clip};

  aa_delay #(
      .WIDTH(POS_SIDE_W),
      .DEPTH(POS_DELAY)
  ) u_pos_delay (
      .clk (clk),
      .en  (1'b1),
      .d   (pos_in),
      .taps(unused_pos_taps),
      .q   (pos_out)
  );

  assign {side_du, side_dv, side_pos_clip} = pos_out;

`ifdef AA_NO_EXP
  // Form the linear factor 1 + z and match the CORDIC latency
  wire [               CORR_W-1:0] linear_y;
  wire [               CORR_W-1:0] linear_delayed;
  wire [CORDIC_LATENCY*CORR_W-1:0] unused_linear_taps;

  assign linear_y = {~l23_corr[CORR_W-1], l23_corr[CORR_W-2:0]};

  aa_delay #(
      .WIDTH(CORR_W),
      .DEPTH(CORDIC_LATENCY)
  ) u_linear_delay (
      .clk (clk),
      .en  (1'b1),
      .d   (linear_y),
      .taps(unused_linear_taps),
      .q   (linear_delayed)
  );

  // Take the energy without the gain
  assign factor       = {{(X_W - CORR_W) {1'b0}}, linear_delayed};
  assign scale_energy = {{(EG_W - SUM_W) {1'b0}}, energy_delayed};
`else
  // Compute K exp(z)
  aa_exp_cordic u_cordic (
      .clk(clk),
      .s_z(l23_corr),
      .m_x(factor)
  );

  // Multiply the energy by the reciprocal gain while the CORDIC runs
  aa_exp_energy u_energy (
      .clk     (clk),
      .s_energy(energy_delayed),
      .m_energy(scale_energy)
  );
`endif

  // Multiply, shift by k, round and saturate
  aa_exp_scale #(
      .FRAC(FRAC)
  ) u_scale (
      .clk     (clk),
      .s_factor(factor),
      .s_energy(scale_energy),
      .s_shift (out_eshift),
      .m_energy(scaled_energy),
      .m_clip  (scaled_clip)
  );

  // Keep one set of result registers per cluster
  genvar clus;
  generate
    for (clus = 0; clus < `AA_NUM_CLUS; clus = clus + 1) begin : g_clus
      localparam integer LOAD_CYCLE = (EXIT + STRIDE * clus) % `AA_CYCLES;
      localparam [PHASE_W-1:0] LOAD_PHASE = LOAD_CYCLE[PHASE_W-1:0];

      reg [EOUT_W-1:0] energy_reg;
      reg [QUAL_W-1:0] quality_reg;
      reg              valid_reg;
      reg [FLAG_W-1:0] flags_reg;
      reg [ POS_W-1:0] du_reg;
      reg [ POS_W-1:0] dv_reg;

      // Load the cluster's result, zero for an empty slot. The OUT saturation
      // flag belongs to this stage and the position flag to the position clip,
      // so incoming copies of them are dropped.
      always @(posedge clk) begin
        if (phase == LOAD_PHASE) begin
          quality_reg <= side_quality;
          valid_reg   <= side_valid;
          if (side_valid) begin
            energy_reg <= scaled_energy;
            flags_reg <= (side_flags & ~(OUT_SAT_BIT | POS_SAT_BIT)) |
                (scaled_clip ? OUT_SAT_BIT : {FLAG_W{1'b0}}) |
                (side_pos_clip ? POS_SAT_BIT : {FLAG_W{1'b0}});
            du_reg <= side_du;
            dv_reg <= side_dv;
          end else begin
            energy_reg <= {EOUT_W{1'b0}};
            flags_reg  <= {FLAG_W{1'b0}};
            du_reg     <= {POS_W{1'b0}};
            dv_reg     <= {POS_W{1'b0}};
          end
        end
      end

      assign exp_energy[clus*EOUT_W+:EOUT_W]  = energy_reg;
      assign exp_quality[clus*QUAL_W+:QUAL_W] = quality_reg;
      assign exp_valid[clus]                  = valid_reg;
      assign exp_flags[clus*FLAG_W+:FLAG_W]   = flags_reg;
      assign exp_du[clus*POS_W+:POS_W]        = du_reg;
      assign exp_dv[clus*POS_W+:POS_W]        = dv_reg;
    end
  endgenerate

  // Hold no control state, every enable decodes the voted phase
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
