// Glitch injector for the output path
`timescale 1ps / 1ps
`include "aa_defines.vh"

module aa_glitch_inject ();

  localparam int POINTS = 5;
  localparam int HALF_PERIOD = 893;
  localparam int SETTLE = 50;

  logic [`AA_OUT_W-1:0] original;
  logic [`AA_OUT_W-1:0] glitched;
  logic [`AA_OUT_W-1:0] mask;
  int copy;

  // Flip the bit held by one staging copy
  task automatic flip_stage(int index, bit restore);
    case (index)
      0: begin
        original = aa_out.g_copy[0].stage_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[0].stage_reg = glitched;
        release aa_out.g_copy[0].stage_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[0].stage_reg = original;
          release aa_out.g_copy[0].stage_reg;
        end
      end
      1: begin
        original = aa_out.g_copy[1].stage_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[1].stage_reg = glitched;
        release aa_out.g_copy[1].stage_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[1].stage_reg = original;
          release aa_out.g_copy[1].stage_reg;
        end
      end
      default: begin
        original = aa_out.g_copy[2].stage_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[2].stage_reg = glitched;
        release aa_out.g_copy[2].stage_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[2].stage_reg = original;
          release aa_out.g_copy[2].stage_reg;
        end
      end
    endcase
  endtask

  // Flip the bit held by one output register copy
  task automatic flip_word(int index, bit restore);
    case (index)
      0: begin
        original = aa_out.g_copy[0].word_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[0].word_reg = glitched;
        release aa_out.g_copy[0].word_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[0].word_reg = original;
          release aa_out.g_copy[0].word_reg;
        end
      end
      1: begin
        original = aa_out.g_copy[1].word_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[1].word_reg = glitched;
        release aa_out.g_copy[1].word_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[1].word_reg = original;
          release aa_out.g_copy[1].word_reg;
        end
      end
      default: begin
        original = aa_out.g_copy[2].word_reg;
        glitched = original ^ mask;
        force aa_out.g_copy[2].word_reg = glitched;
        release aa_out.g_copy[2].word_reg;
        if (restore) begin
          #(2 * HALF_PERIOD - 2 * SETTLE);
          force aa_out.g_copy[2].word_reg = original;
          release aa_out.g_copy[2].word_reg;
        end
      end
    endcase
  endtask

  // Serve the requests of the testbench. Point 0 holds the packed words wrong
  // for one clock period across an edge, points 1 and 2 disturb a register
  // output between two edges, and points 3 and 4 plant the bit that a glitch
  // on the register input would have loaded at its load edge.
  initial begin
    aa_tb_inject_pkg::glitch_points = POINTS;
    forever begin
      @(aa_tb_inject_pkg::glitch_fire);
      aa_tb_inject_pkg::glitch_done++;
      aa_tb_inject_pkg::glitch_busy = 1;
      mask = '0;
      mask[aa_tb_inject_pkg::glitch_bit] = 1'b1;
      copy = aa_tb_inject_pkg::glitch_copy;
      case (aa_tb_inject_pkg::glitch_kind)
        0: begin
          glitched = aa_out.packed_words ^ mask;
          force aa_out.packed_words = glitched;
          #(2 * HALF_PERIOD);
          release aa_out.packed_words;
        end
        1: begin
          @(posedge aa_out.clk);
          #SETTLE;
          flip_stage(copy, 1);
        end
        2: begin
          @(posedge aa_out.clk);
          #SETTLE;
          flip_word(copy, 1);
        end
        3: begin
          repeat (aa_tb_inject_pkg::glitch_wait) @(posedge aa_out.clk);
          #SETTLE;
          flip_stage(copy, 0);
        end
        default: begin
          repeat (aa_tb_inject_pkg::glitch_wait) @(posedge aa_out.clk);
          #SETTLE;
          flip_word(copy, 0);
        end
      endcase
      aa_tb_inject_pkg::glitch_busy = 0;
    end
  end

endmodule

bind aa_out aa_glitch_inject u_glitch_inject ();
