// Banked store backdoor loader
`include "aa_defines.vh"

module aa_wts_backdoor (
    input logic clk
);

  // Each layout entry holds count constants of store array store from its index first on
  typedef struct {
    int base;
    int stride;
    int count;
    int width;
    int store;
    int first;
  } layout_t;

  // Constant arrays of the bank space, then the position rows and entries of the head arrays, a
  // variable because Verilator faults on an unpacked struct array parameter
  localparam int ARRAYS = 25;
  layout_t LAYOUT[ARRAYS] = '{
      '{int'(`AA_OFS_GAIN), 2, `AA_NUM_CELLS, `AA_GAIN_W, 0, 0},
      '{int'(`AA_OFS_THR), 3, `AA_NUM_CELLS, `AA_THR_W, 1, 0},
      '{int'(`AA_OFS_SEED_THR), 3, 1, `AA_THR_W, 2, 0},
      '{int'(`AA_OFS_NBR), 6, `AA_NUM_CELLS, `AA_NUM_CELLS, 3, 0},
      '{int'(`AA_OFS_FEAT), 5, `AA_NUM_FEAT, `AA_FEAT_OFFSET_W, 4, 0},
      '{int'(`AA_OFS_FEAT) + 2, 5, `AA_NUM_FEAT, `AA_FEAT_SCALE_W, 5, 0},
      '{int'(`AA_OFS_FEAT) + 4, 5, `AA_NUM_FEAT, `AA_SHIFT_W, 6, 0},
      '{int'(`AA_OFS_L1W), 1, `AA_L1_N * `AA_L1_IN, `AA_WGT_W, 7, 0},
      '{int'(`AA_OFS_L1R), 5, `AA_L1_N, `AA_BIAS_W, 8, 0},
      '{int'(`AA_OFS_L1R) + 2, 5, `AA_L1_N, `AA_MULT_W, 9, 0},
      '{int'(`AA_OFS_L1R) + 4, 5, `AA_L1_N, `AA_SHIFT_W, 10, 0},
      '{int'(`AA_OFS_L2W), 1, `AA_L2_N * `AA_L2_IN, `AA_WGT_W, 11, 0},
      '{int'(`AA_OFS_L2R), 5, `AA_L2_N, `AA_BIAS_W, 12, 0},
      '{int'(`AA_OFS_L2R) + 2, 5, `AA_L2_N, `AA_MULT_W, 13, 0},
      '{int'(`AA_OFS_L2R) + 4, 5, `AA_L2_N, `AA_SHIFT_W, 14, 0},
      '{int'(`AA_OFS_HW), 1, `AA_HEAD_PAIR * `AA_HEAD_IN, `AA_WGT_W, 15, 0},
      '{int'(`AA_OFS_HR), 5, `AA_HEAD_PAIR, `AA_BIAS_W, 16, 0},
      '{int'(`AA_OFS_HR) + 2, 5, `AA_HEAD_PAIR, `AA_MULT_W, 17, 0},
      '{int'(`AA_OFS_HR) + 4, 5, `AA_HEAD_PAIR, `AA_SHIFT_W, 18, 0},
      '{int'(`AA_OFS_QTHR), 2, 1, `AA_QUAL_W, 19, 0},
      '{int'(`AA_OFS_ESHIFT), 1, 1, `AA_ESHIFT_W, 20, 0},
      '{int'(`AA_OFS_HWP), 1, (`AA_HEAD_N - `AA_HEAD_PAIR) * `AA_HEAD_IN, `AA_WGT_W, 15,
        `AA_HEAD_PAIR * `AA_HEAD_IN},
      '{int'(`AA_OFS_HRP), 5, `AA_HEAD_N - `AA_HEAD_PAIR, `AA_BIAS_W, 16, `AA_HEAD_PAIR},
      '{int'(`AA_OFS_HRP) + 2, 5, `AA_HEAD_N - `AA_HEAD_PAIR, `AA_MULT_W, 17, `AA_HEAD_PAIR},
      '{int'(`AA_OFS_HRP) + 4, 5, `AA_HEAD_N - `AA_HEAD_PAIR, `AA_SHIFT_W, 18, `AA_HEAD_PAIR}
  };

  // Find the array, index and byte of a bank offset
  function automatic bit locate(input int offset, output int array, output int index,
                                output int byte_index);
    for (int a = 0; a < ARRAYS; a++) begin
      int rel = offset - LAYOUT[a].base;
      if (rel >= 0 && rel < LAYOUT[a].stride * LAYOUT[a].count &&
          rel % LAYOUT[a].stride < (LAYOUT[a].width + 7) / 8) begin
        array = a;
        index = rel / LAYOUT[a].stride;
        byte_index = rel % LAYOUT[a].stride;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Committed value of the constant holding a bank offset
  function automatic logic [47:0] read_const(input bit bank, input int offset);
    int array;
    int index;
    int byte_index;
    int w;
    logic [47:0] value = '0;
    if (!locate(offset, array, index, byte_index)) return '0;
    w = LAYOUT[array].width;
    index += LAYOUT[array].first;
    for (int b = 0; b < w; b++) begin
      case (LAYOUT[array].store)
        0: value[b] = bank ? aa_wts.u_store.gain_b[w*index+b] : aa_wts.u_store.gain_a[w*index+b];
        1: value[b] = bank ? aa_wts.u_store.thr_b[w*index+b] : aa_wts.u_store.thr_a[w*index+b];
        2: value[b] = bank ? aa_wts.u_store.seed_thr_b[w*index+b] : aa_wts.u_store.seed_thr_a[w*index+b];
        3: value[b] = bank ? aa_wts.u_store.nbr_b[w*index+b] : aa_wts.u_store.nbr_a[w*index+b];
        4: value[b] = bank ? aa_wts.u_store.feat_offset_b[w*index+b] : aa_wts.u_store.feat_offset_a[w*index+b];
        5: value[b] = bank ? aa_wts.u_store.feat_scale_b[w*index+b] : aa_wts.u_store.feat_scale_a[w*index+b];
        6: value[b] = bank ? aa_wts.u_store.feat_shift_b[w*index+b] : aa_wts.u_store.feat_shift_a[w*index+b];
        7: value[b] = bank ? aa_wts.u_store.l1_weight_b[w*index+b] : aa_wts.u_store.l1_weight_a[w*index+b];
        8: value[b] = bank ? aa_wts.u_store.l1_bias_b[w*index+b] : aa_wts.u_store.l1_bias_a[w*index+b];
        9: value[b] = bank ? aa_wts.u_store.l1_mult_b[w*index+b] : aa_wts.u_store.l1_mult_a[w*index+b];
        10: value[b] = bank ? aa_wts.u_store.l1_shift_b[w*index+b] : aa_wts.u_store.l1_shift_a[w*index+b];
        11: value[b] = bank ? aa_wts.u_store.l2_weight_b[w*index+b] : aa_wts.u_store.l2_weight_a[w*index+b];
        12: value[b] = bank ? aa_wts.u_store.l2_bias_b[w*index+b] : aa_wts.u_store.l2_bias_a[w*index+b];
        13: value[b] = bank ? aa_wts.u_store.l2_mult_b[w*index+b] : aa_wts.u_store.l2_mult_a[w*index+b];
        14: value[b] = bank ? aa_wts.u_store.l2_shift_b[w*index+b] : aa_wts.u_store.l2_shift_a[w*index+b];
        15: value[b] = bank ? aa_wts.u_store.head_weight_b[w*index+b] : aa_wts.u_store.head_weight_a[w*index+b];
        16: value[b] = bank ? aa_wts.u_store.head_bias_b[w*index+b] : aa_wts.u_store.head_bias_a[w*index+b];
        17: value[b] = bank ? aa_wts.u_store.head_mult_b[w*index+b] : aa_wts.u_store.head_mult_a[w*index+b];
        18: value[b] = bank ? aa_wts.u_store.head_shift_b[w*index+b] : aa_wts.u_store.head_shift_a[w*index+b];
        19: value[b] = bank ? aa_wts.u_store.qthr_b[w*index+b] : aa_wts.u_store.qthr_a[w*index+b];
        default: value[b] = bank ? aa_wts.u_store.eshift_b[w*index+b] : aa_wts.u_store.eshift_a[w*index+b];
      endcase
    end
    return value;
  endfunction

  // Track the rising edges, so the forces below go on and off in the middle of a
  // cycle. The testbench clock falls just after it rises, so its falling edge
  // cannot mark the middle. The times are real, because in a netlist build this
  // module takes the time unit of the cell models, in which a cycle is not a
  // whole number.
  realtime rise_last;
  realtime rise_period;

  always @(posedge clk) begin
    rise_period <= $realtime - rise_last;
    rise_last <= $realtime;
  end

  // Wait for the next middle of a cycle
  task automatic wait_mid_cycle();
    realtime middle;
    while (rise_period <= 0.0) @(posedge clk);
    middle = rise_last + rise_period / 2;
    while (middle <= $realtime) middle += rise_period;
    #(middle - $realtime);
  endtask

  // Commit a whole constant through the write strobes of the store
  // Call it only while the access port is idle, because it drives the commit nets of the port for one
  // cycle. It ignores the bank rules and the order of the bytes, and writes all three copies.
  task automatic write_const(input bit bank, input int offset, input logic [47:0] value);
    int array;
    int index;
    int byte_index;
    int bytes;
    int last;
    if (!locate(offset, array, index, byte_index)) begin
      $error("backdoor: offset %04h holds no constant", offset);
      return;
    end
    bytes = (LAYOUT[array].width + 7) / 8;
    last = LAYOUT[array].base + LAYOUT[array].stride * index + bytes - 1;
    wait_mid_cycle();
    force aa_wts.write_offset = `AA_BANK_OFFSET_W'(last);
    force aa_wts.write_data = value[8*(bytes-1)+:8];
    force aa_wts.hold_value = value[39:0];
    force aa_wts.hold_we = '0;
    force aa_wts.write_a = !bank;
    force aa_wts.write_b = bank;
    force aa_wts.store_a = !bank;
    force aa_wts.store_b = bank;
    force aa_wts.request_chain = 1'b1;
    wait_mid_cycle();
    release aa_wts.write_offset;
    release aa_wts.write_data;
    release aa_wts.hold_value;
    release aa_wts.hold_we;
    release aa_wts.write_a;
    release aa_wts.write_b;
    release aa_wts.store_a;
    release aa_wts.store_b;
    release aa_wts.request_chain;
  endtask

  // Replace one byte of a constant and keep the others
  task automatic write_byte(input bit bank, input int offset, input logic [7:0] data);
    int array;
    int index;
    int byte_index;
    logic [47:0] value;
    if (!locate(offset, array, index, byte_index)) begin
      $error("backdoor: offset %04h holds no constant", offset);
      return;
    end
    value = read_const(bank, offset);
    value[8*byte_index+:8] = data;
    write_const(bank, offset, value);
  endtask

endmodule

bind aa_wts aa_wts_backdoor u_backdoor (.clk(clk));
