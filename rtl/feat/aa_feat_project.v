// Cell energy sums along one grid axis
`include "aa_defines.vh"

module aa_feat_project #(
    parameter integer AXIS = 0
) (
    input  wire                     clk,
    input  wire [     `AA_ES_W-1:0] energy,
    output wire [8*(`AA_E_W+3)-1:0] group_sum
);

  `include "aa_grid.vh"

  localparam integer GROUPS = 8;
  localparam integer SLOTS = 8;
  localparam integer PAIR_W = `AA_E_W + 1;
  localparam integer QUAD_W = `AA_E_W + 2;
  localparam integer GROUP_W = `AA_E_W + 3;
  localparam integer AXIS_U = 0;
  localparam integer AXIS_V = 1;
  localparam integer DIAG_BIAS = 4;

  // Group of a cell along the axis
  function automatic integer cell_group;
    input integer cell_index;
    begin
      if (AXIS == AXIS_U) begin
        cell_group = aa_cell_u(cell_index);
      end else if (AXIS == AXIS_V) begin
        cell_group = aa_cell_v(cell_index);
      end else begin
        cell_group = aa_cell_u(cell_index) - aa_cell_v(cell_index) + DIAG_BIAS;
      end
    end
  endfunction

  // Cell in a slot of a group, or the zero entry past the last cell
  function automatic integer group_member;
    input integer group;
    input integer slot;
    integer cell_index;
    integer count;
    begin
      group_member = `AA_NUM_CELLS;
      count = 0;
      for (cell_index = 0; cell_index < `AA_NUM_CELLS; cell_index = cell_index + 1) begin
        if (cell_group(cell_index) == group) begin
          if (count == slot) begin
            group_member = cell_index;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  wire [`AA_ES_W+`AA_E_W-1:0] energy_ext;

  assign energy_ext = {{`AA_E_W{1'b0}}, energy};

  // Three adder levels per group
  genvar g;
  genvar j;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      reg [4*PAIR_W-1:0] pair_reg;
      reg [2*QUAD_W-1:0] quad_reg;
      reg [ GROUP_W-1:0] sum_reg;

      for (j = 0; j < SLOTS / 2; j = j + 1) begin : g_pair
        localparam integer FIRST = group_member(g, 2 * j);
        localparam integer SECOND = group_member(g, 2 * j + 1);

        always @(posedge clk) begin
          pair_reg[PAIR_W*j+:PAIR_W] <= {1'b0, energy_ext[`AA_E_W*FIRST+:`AA_E_W]} +
                                        {1'b0, energy_ext[`AA_E_W*SECOND+:`AA_E_W]};
        end
      end

      always @(posedge clk) begin
        quad_reg[0+:QUAD_W] <= {1'b0, pair_reg[0+:PAIR_W]} + {1'b0, pair_reg[PAIR_W+:PAIR_W]};
        quad_reg[QUAD_W+:QUAD_W] <= {1'b0, pair_reg[2*PAIR_W+:PAIR_W]} +
                                    {1'b0, pair_reg[3*PAIR_W+:PAIR_W]};
        sum_reg <= {1'b0, quad_reg[0+:QUAD_W]} + {1'b0, quad_reg[QUAD_W+:QUAD_W]};
      end

      assign group_sum[GROUP_W*g+:GROUP_W] = sum_reg;
    end
  endgenerate

endmodule
