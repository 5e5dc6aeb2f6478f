// Upset and glitch campaign helpers

longint upsets_copy;
longint upsets_copy_wts;
longint upsets_sync;
longint glitches;
int upset_copies;

import "DPI-C" function int aa_tb_upset_scan();
import "DPI-C" function int aa_tb_upset_width(input int index);
import "DPI-C" function string aa_tb_upset_path(input int index);
import "DPI-C" function int aa_tb_upset_flip(input int index, input int bit_index);

// Flip one stage of one reset synchronizer
task automatic flip_reset_sync(int tree, int position);
  logic [1:0] value;
  case (tree)
    0: begin
      value = dut.g_reset[0].u_reset_sync.stage_reg;
      value[position] = ~value[position];
      force dut.g_reset[0].u_reset_sync.stage_reg = value;
      release dut.g_reset[0].u_reset_sync.stage_reg;
    end
    1: begin
      value = dut.g_reset[1].u_reset_sync.stage_reg;
      value[position] = ~value[position];
      force dut.g_reset[1].u_reset_sync.stage_reg = value;
      release dut.g_reset[1].u_reset_sync.stage_reg;
    end
    default: begin
      value = dut.g_reset[2].u_reset_sync.stage_reg;
      value[position] = ~value[position];
      force dut.g_reset[2].u_reset_sync.stage_reg = value;
      release dut.g_reset[2].u_reset_sync.stage_reg;
    end
  endcase
endtask

// Flip one random protected bit: mostly register copies, sometimes a reset synchronizer
task automatic inject_upset();
  if (upset_copies == 0 || $urandom_range(15) == 0) begin
    flip_reset_sync($urandom_range(2), $urandom_range(1));
    upsets_sync++;
  end else begin
    int target = $urandom_range(upset_copies - 1);
    int width = aa_tb_upset_width(target);
    string path = aa_tb_upset_path(target);
    if (aa_tb_upset_flip(target, $urandom_range(width - 1)) == 0) begin
      tb_error($sformatf("upset into %s was not applied", path));
    end
    upsets_copy++;
    if (path_has(path, ".u_wts.")) upsets_copy_wts++;
  end
endtask

// Glitch one bit of one net of the output path for one cycle
task automatic inject_glitch();
  int applied_before = aa_tb_inject_pkg::glitch_done;
  if (aa_tb_inject_pkg::glitch_points == 0) return;
  while (aa_tb_inject_pkg::glitch_busy != 0) begin
    @(posedge clk);
    #900;
  end
  aa_tb_inject_pkg::glitch_kind = $urandom_range(aa_tb_inject_pkg::glitch_points - 1);
  aa_tb_inject_pkg::glitch_copy = $urandom_range(2);
  aa_tb_inject_pkg::glitch_bit = $urandom_range(`AA_OUT_W - 1);

  // Captured faults land just after the copy's own load edge in this crossing
  begin
    int phase = int'((cyc - grid_origin) % XC);
    int load_phase = (aa_tb_inject_pkg::glitch_kind == 3) ?
        (`AA_T_STAGE0 + aa_tb_inject_pkg::glitch_copy) % XC : `AA_T_OUTREG % XC;
    aa_tb_inject_pkg::glitch_wait = ((load_phase - phase + XC) % XC) + 1;
  end
  ->aa_tb_inject_pkg::glitch_fire;
  #0;
  #0;
  if (aa_tb_inject_pkg::glitch_done != applied_before + 1) tb_error("glitch was not applied");
  glitches++;
endtask

function automatic bit path_has(string path, string part);
  for (int k = 0; k + part.len() <= path.len(); k++) begin
    if (path.substr(k, k + part.len() - 1) == part) return 1;
  end
  return 0;
endfunction
