// Glitch injector for the output path
`timescale 1ps / 1ps
`include "aa_defines.vh"

module aa_glitch_inject ();

  // Points drawn by the campaign
  localparam int POINTS = 10;
  localparam int KIND_PACKED = 0;
  localparam int KIND_STAGE = 1;
  localparam int KIND_WORD = 2;
  localparam int KIND_STAGE_LOAD = 3;
  localparam int KIND_WORD_LOAD = 4;
  localparam int KIND_STAGE_ENABLE = 5;
  localparam int KIND_WORD_ENABLE = 6;
  localparam int KIND_PACK_LOGIC = 7;
  localparam int KIND_VALID = 8;
  localparam int KIND_COPY_RESET = 9;
  localparam int SETTLE = 1;

  logic [`AA_OUT_W-1:0] glitched;
  logic [`AA_OUT_W-1:0] mask;
  logic enable_value;
  int copy;
  bit trace;

  // Keep a forced net through the next edge only. The force ends just after
  // that edge, so the next crossing's glitch never waits for this one.
  task automatic hold_across_edge();
    @(posedge aa_out.clk);
    #SETTLE;
  endtask

  // Spoil the value one staging copy took at the edge just passed
  task automatic flip_stage(int index);
    case (index)
      0: begin
        glitched = aa_out.g_copy[0].stage_reg ^ mask;
        force aa_out.g_copy[0].stage_reg = glitched;
        release aa_out.g_copy[0].stage_reg;
      end
      1: begin
        glitched = aa_out.g_copy[1].stage_reg ^ mask;
        force aa_out.g_copy[1].stage_reg = glitched;
        release aa_out.g_copy[1].stage_reg;
      end
      default: begin
        glitched = aa_out.g_copy[2].stage_reg ^ mask;
        force aa_out.g_copy[2].stage_reg = glitched;
        release aa_out.g_copy[2].stage_reg;
      end
    endcase
  endtask

  // Spoil the value one output copy took at the edge just passed
  task automatic flip_word(int index);
    case (index)
      0: begin
        glitched = aa_out.g_copy[0].word_reg ^ mask;
        force aa_out.g_copy[0].word_reg = glitched;
        release aa_out.g_copy[0].word_reg;
      end
      1: begin
        glitched = aa_out.g_copy[1].word_reg ^ mask;
        force aa_out.g_copy[1].word_reg = glitched;
        release aa_out.g_copy[1].word_reg;
      end
      default: begin
        glitched = aa_out.g_copy[2].word_reg ^ mask;
        force aa_out.g_copy[2].word_reg = glitched;
        release aa_out.g_copy[2].word_reg;
      end
    endcase
  endtask

  // Invert one staging enable across the next edge
  task automatic invert_stage_enable(int index);
    case (index)
      0: begin
        enable_value = !aa_out.g_copy[0].stage_load;
        force aa_out.g_copy[0].stage_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[0].stage_load;
      end
      1: begin
        enable_value = !aa_out.g_copy[1].stage_load;
        force aa_out.g_copy[1].stage_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[1].stage_load;
      end
      default: begin
        enable_value = !aa_out.g_copy[2].stage_load;
        force aa_out.g_copy[2].stage_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[2].stage_load;
      end
    endcase
  endtask

  // Invert one output register enable across the next edge
  task automatic invert_word_enable(int index);
    case (index)
      0: begin
        enable_value = !aa_out.g_copy[0].word_load;
        force aa_out.g_copy[0].word_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[0].word_load;
      end
      1: begin
        enable_value = !aa_out.g_copy[1].word_load;
        force aa_out.g_copy[1].word_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[1].word_load;
      end
      default: begin
        enable_value = !aa_out.g_copy[2].word_load;
        force aa_out.g_copy[2].word_load = enable_value;
        hold_across_edge();
        release aa_out.g_copy[2].word_load;
      end
    endcase
  endtask

  // Invert one copy of the m_valid term across the next edge
  task automatic invert_valid(int index);
    case (index)
      0: begin
        enable_value = !aa_out.g_copy[0].valid_term;
        force aa_out.g_copy[0].valid_term = enable_value;
        hold_across_edge();
        release aa_out.g_copy[0].valid_term;
      end
      1: begin
        enable_value = !aa_out.g_copy[1].valid_term;
        force aa_out.g_copy[1].valid_term = enable_value;
        hold_across_edge();
        release aa_out.g_copy[1].valid_term;
      end
      default: begin
        enable_value = !aa_out.g_copy[2].valid_term;
        force aa_out.g_copy[2].valid_term = enable_value;
        hold_across_edge();
        release aa_out.g_copy[2].valid_term;
      end
    endcase
  endtask

  // Invert one copy's own reset of its staging and output registers across
  // the next edge
  task automatic invert_copy_reset(int index);
    case (index)
      0: begin
        enable_value = !aa_out.g_copy[0].copy_reset;
        force aa_out.g_copy[0].copy_reset = enable_value;
        hold_across_edge();
        release aa_out.g_copy[0].copy_reset;
      end
      1: begin
        enable_value = !aa_out.g_copy[1].copy_reset;
        force aa_out.g_copy[1].copy_reset = enable_value;
        hold_across_edge();
        release aa_out.g_copy[1].copy_reset;
      end
      default: begin
        enable_value = !aa_out.g_copy[2].copy_reset;
        force aa_out.g_copy[2].copy_reset = enable_value;
        hold_across_edge();
        release aa_out.g_copy[2].copy_reset;
      end
    endcase
  endtask

  // Serve the requests of the testbench. Every glitch changes what exactly one
  // edge samples. Nets are held wrong across the next edge. Register copies
  // are flipped just after an edge, as if the edge had loaded a glitched
  // input, and keep the wrong bit until their own logic rewrites it. A copy is
  // never forced across an edge, because releasing it after a load would put
  // back the stale value for a whole crossing. Points 3 and 4 wait for the
  // copy's own load edge.
  initial begin
    aa_tb_inject_pkg::glitch_points = POINTS;
    trace = $test$plusargs("glitch_trace");
    forever begin
      @(aa_tb_inject_pkg::glitch_fire);
      aa_tb_inject_pkg::glitch_done++;
      aa_tb_inject_pkg::glitch_busy = 1;
      mask = '0;
      mask[aa_tb_inject_pkg::glitch_bit] = 1'b1;
      copy = aa_tb_inject_pkg::glitch_copy;
      if (trace) begin
        $display("[%0t] glitch kind %0d copy %0d bit %0d wait %0d phase %0d", $time,
                 aa_tb_inject_pkg::glitch_kind, copy, aa_tb_inject_pkg::glitch_bit,
                 aa_tb_inject_pkg::glitch_wait, aa_out.phase);
      end
      case (aa_tb_inject_pkg::glitch_kind)
        KIND_PACKED: begin
          glitched = aa_out.packed_words ^ mask;
          force aa_out.packed_words = glitched;
          hold_across_edge();
          release aa_out.packed_words;
        end
        KIND_STAGE: begin
          @(posedge aa_out.clk);
          #SETTLE;
          flip_stage(copy);
        end
        KIND_WORD: begin
          @(posedge aa_out.clk);
          #SETTLE;
          flip_word(copy);
        end
        KIND_STAGE_LOAD: begin
          repeat (aa_tb_inject_pkg::glitch_wait) @(posedge aa_out.clk);
          #SETTLE;
          flip_stage(copy);
        end
        KIND_WORD_LOAD: begin
          repeat (aa_tb_inject_pkg::glitch_wait) @(posedge aa_out.clk);
          #SETTLE;
          flip_word(copy);
        end
        KIND_STAGE_ENABLE: invert_stage_enable(copy);
        KIND_WORD_ENABLE: invert_word_enable(copy);
        KIND_PACK_LOGIC: begin
          glitched = aa_out.pack_next ^ mask;
          force aa_out.pack_next = glitched;
          hold_across_edge();
          release aa_out.pack_next;
        end
        KIND_VALID: invert_valid(copy);
        KIND_COPY_RESET: invert_copy_reset(copy);
        default: $error("unknown glitch kind %0d", aa_tb_inject_pkg::glitch_kind);
      endcase
      aa_tb_inject_pkg::glitch_busy = 0;
    end
  end

endmodule

bind aa_out aa_glitch_inject u_glitch_inject ();
