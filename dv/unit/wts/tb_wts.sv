// Banked store bench
`include "aa_defines.vh"

module tb_wts;

  localparam int ARRAYS = 21;
  localparam int IMAGE_W = 6144;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam longint REPLY_MAX = 8;
  localparam longint UPSET_LATENCY = 5;
  localparam longint BLOCK_CYCLES = `AA_BLOCK_CROSSINGS * `AA_CYCLES;
  localparam int BANK_END = 'h2000;

  typedef struct {
    int base;
    int stride;
    int count;
    int width;
  } layout_t;

  // Constant arrays as listed in the bank space table, a variable because Verilator faults on
  // an unpacked struct array parameter
  layout_t LAYOUT[ARRAYS] = '{
      '{'h000, 2, 48, 12},
      '{'h060, 3, 48, 18},
      '{'h0F0, 3, 1, 18},
      '{'h100, 6, 48, 48},
      '{'h220, 5, 24, 16},
      '{'h222, 5, 24, 12},
      '{'h224, 5, 24, 5},
      '{'h300, 1, 768, 8},
      '{'h600, 5, 32, 16},
      '{'h602, 5, 32, 12},
      '{'h604, 5, 32, 5},
      '{'h700, 1, 512, 8},
      '{'h900, 5, 16, 16},
      '{'h902, 5, 16, 12},
      '{'h904, 5, 16, 5},
      '{'h980, 1, 32, 8},
      '{'h9A0, 5, 2, 16},
      '{'h9A2, 5, 2, 12},
      '{'h9A4, 5, 2, 5},
      '{'h9B0, 2, 1, 10},
      '{'h9B2, 1, 1, 4}
  };

  // Array indices used by the readers
  localparam int A_GAIN = 0, A_THR = 1, A_SEED_THR = 2, A_NBR = 3;
  localparam int A_FOFS = 4, A_FSCALE = 5, A_FSHIFT = 6;
  localparam int A_L1W = 7, A_L1B = 8, A_L1M = 9, A_L1S = 10;
  localparam int A_L2W = 11, A_L2B = 12, A_L2M = 13, A_L2S = 14;
  localparam int A_HW = 15, A_HB = 16, A_HM = 17, A_HS = 18, A_QTHR = 19, A_ESHIFT = 20;

  // Reader windows, in reader order
  localparam int READERS = 12;
  localparam int WINDOW[READERS] = '{4, 8, 28, 49, 63, 67, 75, 79, 87, 89, 111, 117};

  // Clock and cycle count
  logic clk;
  longint cycle;
  longint crossing;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unit ports
  logic [2:0] rst_tree;
  logic [`AA_PHASE_W-1:0] phase;
  logic xs_cmd_swap;
  logic wts_req;
  logic wts_we;
  logic [`AA_REG_ADDR_W-1:0] wts_addr;
  logic [7:0] wts_wdata;
  logic ctl_arm_set;
  logic ctl_arm_clr;
  wire wts_done;
  wire wts_ack;
  wire [7:0] wts_rdata;
  wire wts_armed;
  wire wts_active_bank;
  wire wts_blocked;
  wire wts_unarmed_swap;
  wire wts_refused;
  wire wts_swapped;
  wire wts_upset;
  wire [`AA_NUM_CELLS*`AA_GAIN_W-1:0] cal_gain;
  wire [`AA_NUM_CELLS*`AA_THR_W-1:0] cal_thr;
  wire [`AA_THR_W-1:0] seed_thr;
  wire [`AA_NBR_W-1:0] seed_nbr;
  wire [`AA_NBR_W-1:0] clus_nbr;
  wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset;
  wire [`AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale;
  wire [`AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift;
  wire [`AA_L1W_W-1:0] l1_weight;
  wire [`AA_L1_N*`AA_BIAS_W-1:0] l1_bias;
  wire [`AA_L1_N*`AA_MULT_W-1:0] l1_mult;
  wire [`AA_L1_N*`AA_SHIFT_W-1:0] l1_shift;
  wire [`AA_L2W_W-1:0] l2_weight;
  wire [`AA_L2_N*`AA_BIAS_W-1:0] l2_bias;
  wire [`AA_L2_N*`AA_MULT_W-1:0] l2_mult;
  wire [`AA_L2_N*`AA_SHIFT_W-1:0] l2_shift;
  wire [`AA_HW_W-1:0] head_weight;
  wire [`AA_HEAD_N*`AA_BIAS_W-1:0] head_bias;
  wire [`AA_HEAD_N*`AA_MULT_W-1:0] head_mult;
  wire [`AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift;
  wire [`AA_ESHIFT_W-1:0] out_eshift;
  wire [`AA_QUAL_W-1:0] out_qthr;
  wire out_bank;

  aa_wts u_dut (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .phase           (phase),
      .xs_cmd_swap     (xs_cmd_swap),
      .wts_req         (wts_req),
      .wts_we          (wts_we),
      .wts_addr        (wts_addr),
      .wts_wdata       (wts_wdata),
      .wts_done        (wts_done),
      .wts_ack         (wts_ack),
      .wts_rdata       (wts_rdata),
      .ctl_arm_set     (ctl_arm_set),
      .ctl_arm_clr     (ctl_arm_clr),
      .wts_armed       (wts_armed),
      .wts_active_bank (wts_active_bank),
      .wts_blocked     (wts_blocked),
      .wts_unarmed_swap(wts_unarmed_swap),
      .wts_refused     (wts_refused),
      .wts_swapped     (wts_swapped),
      .wts_upset       (wts_upset),
      .cal_gain        (cal_gain),
      .cal_thr         (cal_thr),
      .seed_thr        (seed_thr),
      .seed_nbr        (seed_nbr),
      .clus_nbr        (clus_nbr),
      .feat_offset     (feat_offset),
      .feat_scale      (feat_scale),
      .feat_shift      (feat_shift),
      .l1_weight       (l1_weight),
      .l1_bias         (l1_bias),
      .l1_mult         (l1_mult),
      .l1_shift        (l1_shift),
      .l2_weight       (l2_weight),
      .l2_bias         (l2_bias),
      .l2_mult         (l2_mult),
      .l2_shift        (l2_shift),
      .head_weight     (head_weight),
      .head_bias       (head_bias),
      .head_mult       (head_mult),
      .head_shift      (head_shift),
      .out_eshift      (out_eshift),
      .out_qthr        (out_qthr),
      .out_bank        (out_bank)
  );

  // Reference state
  bit [IMAGE_W-1:0] image[2][ARRAYS];
  bit [7:0] hold[5];
  bit model_armed;
  bit model_active;
  bit swapped_once;
  int starts_since_swap;
  bit crossing_bank[longint];
  bit expect_swapped;
  bit expect_unarmed;

  // Request in flight
  bit pending;
  bit pending_we;
  bit [15:0] pending_addr;
  bit [7:0] pending_data;
  longint pending_cycle;
  bit reply_due;
  bit reply_ack;
  bit [7:0] reply_data;
  longint reply_cycle;

  // Relock in the next cycle, and the crossing it starts
  bit relock_next;
  longint relock_cycle;
  longint relock_crossing;
  int relock_checks[READERS];
  int relock_skips;

  // Check switches and tallies
  bit checking;
  bit reset_seen;
  bit upset_allowed;
  int upset_pulses;
  longint injected_at;
  longint first_pulse;
  int dones;
  int bus_checks;

  // Report an error, stopping after many
  function automatic void fail(string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors >= 20) $fatal(1, "FAIL: wts bench stopped after %0d errors", errors);
  endfunction

  // Find array, index and byte of a bank offset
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

  function automatic int bytes_of(int array);
    return (LAYOUT[array].width + 7) / 8;
  endfunction

  function automatic int first_of(int array, int index);
    return LAYOUT[array].base + LAYOUT[array].stride * index;
  endfunction

  // Read and write one constant of the reference image
  function automatic bit [47:0] get_const(bit bank, int array, int index);
    bit [47:0] value = '0;
    for (int b = 0; b < LAYOUT[array].width; b++) value[b] = image[bank][array][LAYOUT[array].width*index+b];
    return value;
  endfunction

  function automatic void set_const(bit bank, int array, int index, bit [47:0] value);
    for (int b = 0; b < LAYOUT[array].width; b++) image[bank][array][LAYOUT[array].width*index+b] = value[b];
  endfunction

  // Neighbor row of the hexagonal grid, from the cell numbering of the grid table
  function automatic bit [47:0] hex_row(int center);
    int u[48];
    int v[48];
    int n = 0;
    bit [47:0] row = '0;
    for (int rv = 0; rv < 8; rv++) begin
      for (int ru = (rv > 4 ? rv - 4 : 0); ru <= (rv + 3 < 7 ? rv + 3 : 7); ru++) begin
        u[n] = ru;
        v[n] = rv;
        n++;
      end
    end
    for (int j = 0; j < 48; j++) begin
      int du = u[j] - u[center];
      int dv = v[j] - v[center];
      if ((du * du == 1 && dv == 0) || (du == 0 && dv * dv == 1) || (du == dv && du * du == 1))
        row[j] = 1'b1;
    end
    return row;
  endfunction

  // Reset values of both banks
  function automatic void reset_model();
    for (int bank = 0; bank < 2; bank++) begin
      for (int a = 0; a < ARRAYS; a++) image[bank][a] = '0;
      for (int i = 0; i < 48; i++) begin
        set_const(bank[0], A_GAIN, i, 48'd2048);
        set_const(bank[0], A_NBR, i, hex_row(i));
      end
    end
    foreach (hold[k]) hold[k] = '0;
    model_armed = 1'b0;
    model_active = 1'b0;
    swapped_once = 1'b0;
    starts_since_swap = 0;
    crossing_bank.delete();
    expect_swapped = 1'b0;
    expect_unarmed = 1'b0;
    pending = 1'b0;
    reply_due = 1'b0;
  endfunction

  // Blocked level in the current cycle, counting crossing starts after the swap
  function automatic bit blocked_now();
    return model_armed || (swapped_once && starts_since_swap + int'(phase == 1) < `AA_BLOCK_CROSSINGS);
  endfunction

  // Byte read from the reference
  function automatic bit [7:0] model_read(bit bank, int offset);
    int array;
    int index;
    int byte_index;
    bit [47:0] value;
    if (!locate(offset, array, index, byte_index)) return 8'h00;
    value = get_const(bank, array, index);
    return value[8*byte_index+:8];
  endfunction

  // Accepted byte write into the reference
  function automatic void model_write(bit bank, int offset, bit [7:0] data);
    int array;
    int index;
    int byte_index;
    bit [47:0] value;
    if (!locate(offset, array, index, byte_index)) return;
    if (byte_index < bytes_of(array) - 1) begin
      hold[byte_index] = data;
      return;
    end
    value = '0;
    for (int k = 0; k < byte_index; k++) value[8*k+:8] = hold[k];
    value[8*byte_index+:8] = data;
    set_const(bank, array, index, value);
  endfunction

  // Crossing that a reader serves in the current cycle
  function automatic longint served_crossing(int reader);
    int first = WINDOW[reader] % `AA_CYCLES;
    int served = WINDOW[reader] + (int'(phase) - first + `AA_CYCLES) % `AA_CYCLES;
    int back = (served - int'(phase)) / `AA_CYCLES;
    return crossing - longint'(back);
  endfunction

  // Bank that a reader serves in the current cycle
  function automatic bit served_bank(int reader);
    longint owner = served_crossing(reader);
    return crossing_bank.exists(owner) ? crossing_bank[owner] : 1'b0;
  endfunction

  // Compare one section bus with the reference
  function automatic void check_bus(string name, int reader, int array, bit [IMAGE_W-1:0] bus);
    bit bank = served_bank(reader);
    if (bus !== image[bank][array]) fail($sformatf("%s shows neither the bank %0d image (phase %0d)", name, bank, phase));
  endfunction

  // Compare every section bus, counting the cycles that serve the relocked crossing
  function automatic void check_buses();
    for (int r = 0; r < READERS; r++) begin
      if (relock_crossing >= 0 && served_crossing(r) == relock_crossing) relock_checks[r]++;
    end
    check_bus("cal_gain", 0, A_GAIN, IMAGE_W'(cal_gain));
    check_bus("cal_thr", 0, A_THR, IMAGE_W'(cal_thr));
    check_bus("seed_thr", 1, A_SEED_THR, IMAGE_W'(seed_thr));
    check_bus("seed_nbr", 1, A_NBR, IMAGE_W'(seed_nbr));
    check_bus("clus_nbr", 2, A_NBR, IMAGE_W'(clus_nbr));
    check_bus("feat_offset", 3, A_FOFS, IMAGE_W'(feat_offset));
    check_bus("feat_scale", 3, A_FSCALE, IMAGE_W'(feat_scale));
    check_bus("feat_shift", 3, A_FSHIFT, IMAGE_W'(feat_shift));
    check_bus("l1_weight", 4, A_L1W, IMAGE_W'(l1_weight));
    check_bus("l1_bias", 4, A_L1B, IMAGE_W'(l1_bias));
    check_bus("l1_mult", 5, A_L1M, IMAGE_W'(l1_mult));
    check_bus("l1_shift", 5, A_L1S, IMAGE_W'(l1_shift));
    check_bus("l2_weight", 6, A_L2W, IMAGE_W'(l2_weight));
    check_bus("l2_bias", 6, A_L2B, IMAGE_W'(l2_bias));
    check_bus("l2_mult", 7, A_L2M, IMAGE_W'(l2_mult));
    check_bus("l2_shift", 7, A_L2S, IMAGE_W'(l2_shift));
    check_bus("head_weight", 8, A_HW, IMAGE_W'(head_weight));
    check_bus("head_bias", 8, A_HB, IMAGE_W'(head_bias));
    check_bus("head_mult", 9, A_HM, IMAGE_W'(head_mult));
    check_bus("head_shift", 9, A_HS, IMAGE_W'(head_shift));
    check_bus("out_eshift", 10, A_ESHIFT, IMAGE_W'(out_eshift));
    check_bus("out_qthr", 11, A_QTHR, IMAGE_W'(out_qthr));
    if (out_bank !== served_bank(11)) fail($sformatf("out_bank %0d, expected %0d", out_bank, served_bank(11)));
    bus_checks++;
  endfunction

  // Reference model and checks, sampled at the end of every cycle
  always @(posedge clk) begin
    bit all_reset;
    bit swap_command;
    bit swap_execute;
    bit in_space;
    bit bank;
    int offset;

    all_reset = (rst_tree == 3'b111);

    // Outputs of the ending cycle
    if (checking) begin
      if (wts_armed !== model_armed) fail($sformatf("armed %0d, expected %0d", wts_armed, model_armed));
      if (wts_active_bank !== model_active)
        fail($sformatf("active bank %0d, expected %0d", wts_active_bank, model_active));
      if (wts_blocked !== blocked_now())
        fail($sformatf("blocked %0d, expected %0d", wts_blocked, blocked_now()));
      if (wts_swapped !== expect_swapped) fail("swapped pulse wrong");
      if (wts_unarmed_swap !== expect_unarmed) fail("unarmed swap pulse wrong");
      if (wts_upset && !upset_allowed) fail("upset pulse without an injection");
      // Skip the relock cycle itself, whose selects were set up for the old phase and serve only
      // crossings started before the relock
      if (cycle == relock_cycle) relock_skips++;
      else check_buses();
    end
    if (wts_upset === 1'b1) begin
      upset_pulses++;
      if (first_pulse < 0) first_pulse = cycle;
    end

    // Answer to the request, once a reset edge has replaced the random start state
    if (reset_seen && wts_done === 1'b1) begin
      dones++;
      if (!reply_due) fail("done without a request");
      else begin
        if (cycle - reply_cycle < 1 || cycle - reply_cycle > REPLY_MAX)
          fail($sformatf("done %0d cycles after the request", cycle - reply_cycle));
        if (wts_ack !== reply_ack) fail($sformatf("ack %0d, expected %0d", wts_ack, reply_ack));
        if (wts_refused !== !reply_ack) fail("refused pulse wrong");
        if (wts_rdata !== reply_data)
          fail($sformatf("read %02h at %04h, expected %02h", wts_rdata, pending_addr, reply_data));
        reply_due = 1'b0;
      end
    end else if (reset_seen && wts_refused === 1'b1) begin
      fail("refused pulse without done");
    end
    if (reply_due && cycle - reply_cycle > REPLY_MAX) begin
      fail("no done within eight cycles");
      reply_due = 1'b0;
    end

    // Judge the request in its commit cycle
    if (pending && pending_cycle == cycle) begin
      in_space = pending_addr[15:14] == 2'b10;
      bank = pending_addr[13];
      offset = int'(pending_addr[12:0]);
      reply_data = 8'h00;
      reply_ack = 1'b1;
      if (pending_we) begin
        if (in_space && (bank == model_active || blocked_now())) reply_ack = 1'b0;
        else if (in_space) model_write(bank, offset, pending_data);
      end else if (in_space) begin
        reply_data = model_read(bank, offset);
      end
      pending = 1'b0;
      reply_due = 1'b1;
    end

    // Take a new request
    if (wts_req === 1'b1) begin
      pending = 1'b1;
      pending_we = wts_we;
      pending_addr = wts_addr;
      pending_data = wts_wdata;
      pending_cycle = cycle + 1;
      reply_cycle = cycle;
    end

    // Swap and arm at the end of the cycle
    swap_command = xs_cmd_swap && (phase == 1);
    swap_execute = swap_command && model_armed;
    expect_swapped = swap_execute;
    expect_unarmed = swap_command && !model_armed;
    if (phase == 1 && swapped_once && starts_since_swap < `AA_BLOCK_CROSSINGS) starts_since_swap++;
    if (swap_execute) begin
      model_active = !model_active;
      model_armed = 1'b0;
      swapped_once = 1'b1;
      starts_since_swap = 0;
    end
    if (ctl_arm_set) model_armed = 1'b1;
    else if (ctl_arm_clr) model_armed = 1'b0;
    if (phase == 1) crossing_bank[crossing] = model_active;

    if (all_reset) begin
      reset_model();
      reset_seen = 1'b1;
    end

    // Advance the phase and the crossing, or relock to the start phase as the phase counter does
    if (relock_next) begin
      crossing++;
      phase <= 4'd1;
      relock_cycle = cycle + 1;
      relock_crossing = crossing;
    end else begin
      if (phase == `AA_CYCLES - 1) crossing++;
      phase <= (phase == `AA_CYCLES - 1) ? '0 : phase + 1'b1;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end

  // One access through the port, answered within eight cycles
  task automatic access(input bit we, input int addr, input bit [7:0] data, output bit ack,
                        output bit [7:0] rdata);
    @(negedge clk);
    wts_req = 1'b1;
    wts_we = we;
    wts_addr = 16'(addr);
    wts_wdata = data;
    @(negedge clk);
    wts_req = 1'b0;
    wts_we = 1'($urandom_range(1));
    wts_addr = 16'($urandom);
    wts_wdata = 8'($urandom);
    for (int k = 0; k < int'(REPLY_MAX) + 2; k++) begin
      if (wts_done) break;
      @(negedge clk);
    end
    ack = wts_ack;
    rdata = wts_rdata;
  endtask

  task automatic bank_write(bit bank, int offset, bit [7:0] data, output bit ack);
    bit [7:0] unused;
    access(1'b1, (bank ? 'hA000 : 'h8000) + offset, data, ack, unused);
  endtask

  task automatic bank_read(bit bank, int offset, output bit [7:0] data);
    bit ack;
    access(1'b0, (bank ? 'hA000 : 'h8000) + offset, 8'h00, ack, data);
  endtask

  // Wait for the negedge of a given cycle
  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Wait for the negedge of the next cycle with a given phase
  task automatic wait_phase(int target);
    @(negedge clk);
    while (int'(phase) != target) @(negedge clk);
  endtask

  // Pulse a control input for one cycle
  task automatic arm(bit on);
    @(negedge clk);
    ctl_arm_set = on;
    ctl_arm_clr = !on;
    @(negedge clk);
    ctl_arm_set = 1'b0;
    ctl_arm_clr = 1'b0;
  endtask

  // Send the swap command in the next crossing-start cycle and return that cycle
  task automatic swap(output longint at, input bit set_arm = 1'b0, input bit clear_arm = 1'b0);
    wait_phase(1);
    xs_cmd_swap = 1'b1;
    ctl_arm_set = set_arm;
    ctl_arm_clr = clear_arm;
    at = cycle;
    @(negedge clk);
    xs_cmd_swap = 1'b0;
    ctl_arm_set = 1'b0;
    ctl_arm_clr = 1'b0;
  endtask

  // Expect a number of upset pulses from an injection within a window
  task automatic expect_upsets(int low, int high, string what);
    int start_count = upset_pulses;
    repeat (12) @(negedge clk);
    if (upset_pulses - start_count < low || upset_pulses - start_count > high)
      fail($sformatf("%s: %0d upset pulses, expected %0d to %0d", what, upset_pulses - start_count, low, high));
    else $display("[%0d] %s: %0d upset pulses", cycle, what, upset_pulses - start_count);
    if (injected_at >= 0 && upset_pulses != start_count && first_pulse != injected_at + UPSET_LATENCY)
      fail($sformatf("%s: upset pulse %0d cycles after the flip, expected %0d", what, first_pulse - injected_at,
                     UPSET_LATENCY));
    injected_at = -1;
  endtask

  // Note the cycle of a flip made at this negedge
  function automatic void mark_injection();
    injected_at = cycle;
    first_pulse = -1;
  endfunction

  // Read every offset of a bank and a few beyond the layout
  task automatic read_bank_all(bit bank);
    bit [7:0] data;
    for (int offset = 0; offset < int'(`AA_OFS_END) + 16; offset++) bank_read(bank, offset, data);
    bank_read(bank, BANK_END - 1, data);
  endtask

  // Defaults after reset, both banks and every bus
  task automatic test_defaults();
    $display("[%0d] defaults: reading both banks after reset", cycle);
    read_bank_all(1'b0);
    read_bank_all(1'b1);
  endtask

  // Load the inactive bank through the port, one constant at a time
  task automatic test_port_load();
    bit ack;
    bit [7:0] data;
    int loaded = 0;
    bit target = !model_active;
    $display("[%0d] port load: writing every constant of bank %0d", cycle, target);
    for (int a = 0; a < ARRAYS; a++) begin
      for (int i = 0; i < LAYOUT[a].count; i++) begin
        bit [47:0] value = 48'({$urandom, $urandom});
        bit [47:0] previous = get_const(target, a, i);
        int first = first_of(a, i);
        for (int b = 0; b < bytes_of(a); b++) begin
          bank_write(target, first + b, value[8*b+:8], ack);
          if (!ack) fail($sformatf("write of %04h refused", first + b));
          if (b == 0 && bytes_of(a) > 1) begin
            bank_read(target, first, data);
            if (data !== previous[7:0]) fail($sformatf("constant at %04h changed before its last byte", first));
          end
        end
        loaded++;
      end
    end
    $display("[%0d] port load: %0d constants written", cycle, loaded);

    // Unused offsets take writes and read as zero
    for (int k = 0; k < 8; k++) begin
      int gaps[8] = '{'h0F3, 'h0FF, 'h298, 'h2FF, 'h6A0, 'h950, 'h9AA, 'h9B3};
      bank_write(target, gaps[k], 8'hA5, ack);
      if (!ack) fail($sformatf("write to unused offset %04h refused", gaps[k]));
      bank_read(target, gaps[k], data);
      if (data !== 8'h00) fail($sformatf("unused offset %04h reads %02h", gaps[k], data));
    end

    // The holding register keeps a byte across constants
    bank_write(target, first_of(A_GAIN, 3), 8'h5C, ack);
    bank_write(target, first_of(A_GAIN, 9) + 1, 8'h07, ack);
    bank_read(target, first_of(A_GAIN, 9), data);
    if (data !== 8'h5C) fail("holding register byte not used by the next commit");
    bank_read(target, first_of(A_GAIN, 9) + 1, data);
    if (data !== 8'h07) fail("gain upper byte wrong");
  endtask

  // Read both banks completely
  task automatic test_readback();
    $display("[%0d] readback: both banks", cycle);
    read_bank_all(1'b0);
    read_bank_all(1'b1);
  endtask

  // Writes refused on the active bank and while armed
  task automatic test_refusals();
    bit ack;
    bit [7:0] data;
    bit active = model_active;
    bit [7:0] kept;
    $display("[%0d] refusals: active bank, armed, holding register untouched", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      bank_write(active, first_of(a, 0), 8'h3C, ack);
      if (ack) fail($sformatf("write to the active bank at %04h accepted", first_of(a, 0)));
    end

    // A refused byte leaves the holding register alone
    bank_write(!active, first_of(A_THR, 5), 8'h11, ack);
    bank_write(!active, first_of(A_THR, 5) + 1, 8'h22, ack);
    bank_write(active, first_of(A_THR, 6), 8'h99, ack);
    bank_write(active, first_of(A_THR, 6) + 1, 8'h98, ack);
    if (ack) fail("active-bank write accepted");
    bank_write(!active, first_of(A_THR, 7) + 2, 8'h03, ack);
    bank_read(!active, first_of(A_THR, 7), data);
    if (data !== 8'h11) fail("refused byte reached the holding register");
    bank_read(!active, first_of(A_THR, 7) + 1, data);
    if (data !== 8'h22) fail("refused byte reached the holding register");

    // Armed refuses both banks
    arm(1'b1);
    kept = model_read(!active, first_of(A_L1W, 7));
    bank_write(!active, first_of(A_L1W, 7), ~kept, ack);
    if (ack) fail("write accepted while armed");
    bank_read(!active, first_of(A_L1W, 7), data);
    if (data !== kept) fail("refused write changed the store");
    arm(1'b0);
    bank_write(!active, first_of(A_L1W, 7), ~kept, ack);
    if (!ack) fail("write refused after disarm");
  endtask

  // Swap, blocked window and reader selects
  task automatic test_swaps();
    longint at;
    bit ack;
    bit [7:0] data;
    bit old_bank;
    $display("[%0d] swaps: armed swap, blocked window, reader switchover", cycle);

    // Armed swap, then refuse up to cycle 0 of crossing n + 10
    arm(1'b1);
    old_bank = model_active;
    swap(at);
    if (model_active == old_bank) fail("armed swap did not execute");
    wait_cycle(at + 2 * `AA_CYCLES - 1);
    bank_write(old_bank, 0, 8'h01, ack);
    if (ack) fail("write accepted one crossing after the swap");
    wait_cycle(at + BLOCK_CYCLES - 3);
    bank_write(old_bank, first_of(A_L2W, 1), 8'h42, ack);
    if (ack) fail("write accepted in cycle 0 of crossing n + 10");
    $display("[%0d] swaps: write refused in the last blocked cycle", cycle);

    // Swap back and accept from the crossing-start cycle of crossing n + 10
    repeat (3 * `AA_CYCLES) @(negedge clk);
    arm(1'b1);
    old_bank = model_active;
    swap(at);
    wait_cycle(at + BLOCK_CYCLES - 2);
    bank_write(old_bank, first_of(A_L2W, 2), 8'h43, ack);
    if (!ack) fail("write refused in the crossing-start cycle of crossing n + 10");
    $display("[%0d] swaps: write accepted in the first free cycle", cycle);

    // Unarmed swap changes nothing
    old_bank = model_active;
    swap(at);
    if (model_active != old_bank) fail("unarmed swap executed");

    // Arming in the swap cycle does not count for that command
    swap(at, 1'b1, 1'b0);
    if (model_active != old_bank || !model_armed) fail("arm in the swap cycle mishandled");

    // Disarming in the swap cycle does not stop an armed command
    swap(at, 1'b0, 1'b1);
    if (model_active == old_bank || model_armed) fail("disarm in the swap cycle mishandled");

    // Back-to-back swaps two crossings apart
    arm(1'b1);
    swap(at);
    arm(1'b1);
    swap(at);
    repeat (12 * `AA_CYCLES) @(negedge clk);

    // A command held over a whole crossing acts once
    arm(1'b1);
    old_bank = model_active;
    wait_phase(0);
    xs_cmd_swap = 1'b1;
    repeat (2 * `AA_CYCLES) @(negedge clk);
    xs_cmd_swap = 1'b0;
    if (model_active == old_bank) fail("held command did not swap");
    repeat (12 * `AA_CYCLES) @(negedge clk);
    $display("[%0d] swaps: done, active bank %0d", cycle, model_active);
  endtask

  // Backdoor loads into both banks, checked on the buses and through the port
  task automatic test_backdoor();
    bit [7:0] data;
    bit target = !model_active;
    $display("[%0d] backdoor: whole inactive bank, then bytes of the active bank", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      for (int i = 0; i < LAYOUT[a].count; i++) begin
        bit [47:0] value = 48'({$urandom, $urandom});
        bit [47:0] masked = value & ((48'd1 << LAYOUT[a].width) - 1);
        u_dut.u_backdoor.write_const(target, first_of(a, i), value);
        set_const(target, a, i, masked);
      end
    end
    for (int k = 0; k < 64; k++) begin
      int a = $urandom_range(ARRAYS - 1);
      int i = $urandom_range(LAYOUT[a].count - 1);
      int b = $urandom_range(bytes_of(a) - 1);
      bit [7:0] byte_value = 8'($urandom);
      bit [47:0] value = get_const(model_active, a, i);
      value[8*b+:8] = byte_value;
      value &= (48'd1 << LAYOUT[a].width) - 1;
      u_dut.u_backdoor.write_byte(model_active, first_of(a, i) + b, byte_value);
      set_const(model_active, a, i, value);
    end
    read_bank_all(target);
    for (int offset = 0; offset < int'(`AA_OFS_END); offset += 7) bank_read(model_active, offset, data);
  endtask

  // Relocks from every old phase, each followed by the whole life of the relocked crossing
  task automatic test_relocks();
    $display("[%0d] relocks: every old phase, with and without a swap", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      if (image[0][a] == image[1][a]) fail($sformatf("array %0d is equal in both banks, so a wrong bank would pass", a));
    end
    for (int old = 1; old < `AA_CYCLES; old++) begin
      bit swap_at_relock = (old % 2) == 1;
      bit swap_before = (old % 3) == 0;
      bit new_bank;

      // Swap in the crossing before for some, so that neighbors differ
      if (swap_before) begin
        longint at;
        arm(1'b1);
        swap(at);
      end
      if (swap_at_relock) arm(1'b1);

      // Jump from the old phase to the start phase, with the swap command in the relock cycle
      wait_phase(old);
      relock_next = 1'b1;
      @(negedge clk);
      relock_next = 1'b0;
      if (phase != 1 || cycle != relock_cycle) fail("relock did not move the phase");
      foreach (relock_checks[r]) relock_checks[r] = 0;
      xs_cmd_swap = swap_at_relock;
      @(negedge clk);
      xs_cmd_swap = 1'b0;
      new_bank = crossing_bank[relock_crossing];

      // Every reader must have served the relocked crossing for its whole window
      repeat (11 * `AA_CYCLES) @(negedge clk);
      for (int r = 0; r < READERS; r++) begin
        if (relock_checks[r] != `AA_CYCLES)
          fail($sformatf("reader %0d checked in %0d cycles for the relocked crossing", r, relock_checks[r]));
      end
      $display("[%0d] relocks: from old phase %0d, swap %0d, crossing %0d on bank %0d, all %0d readers checked",
               cycle, old, swap_at_relock, relock_crossing, new_bank, READERS);
    end
    relock_crossing = -1;
  endtask

  // One copy flipped, outvoted at once and repaired at the next edge
  task automatic test_upsets();
    bit ack;
    bit [7:0] old_value;
    bit [`AA_L1W_W-1:0] weights;
    bit [`AA_NBR_W-1:0] rows;
    bit [`AA_BANK_HIST-1:0] history;
    bit [11:0] readers;
    bit [`AA_L1W_W-1:0] copy_a;
    bit [`AA_L1W_W-1:0] copy_b;
    $display("[%0d] upsets: single copies flipped", cycle);
    upset_allowed = 1'b1;

    // Flip one weight in copy 1 of bank A
    @(negedge clk);
    weights = u_dut.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg;
    weights[8*100+:8] = ~weights[8*100+:8];
    force u_dut.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg = weights;
    release u_dut.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg;
    mark_injection();
    @(negedge clk);
    if (u_dut.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg !==
        u_dut.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg)
      fail("weight copy not repaired after one cycle");
    expect_upsets(1, 1, "bank A weight copy");

    // Flip one neighbor bit in copy 2 of bank B
    @(negedge clk);
    rows = u_dut.u_store.u_nbr.u_bank_b.u_copy2.value_reg;
    rows[48*20+7] = ~rows[48*20+7];
    force u_dut.u_store.u_nbr.u_bank_b.u_copy2.value_reg = rows;
    release u_dut.u_store.u_nbr.u_bank_b.u_copy2.value_reg;
    mark_injection();
    @(negedge clk);
    if (u_dut.u_store.u_nbr.u_bank_b.u_copy2.value_reg !== u_dut.u_store.u_nbr.u_bank_b.u_copy0.value_reg)
      fail("neighbor row copy not repaired after one cycle");
    expect_upsets(1, 1, "bank B neighbor copy");

    // Flip control copies of the swap state
    wait_phase(5);
    history = u_dut.u_swap.u_history_reg.u_copy0.value_reg;
    force u_dut.u_swap.u_history_reg.u_copy0.value_reg = ~history;
    release u_dut.u_swap.u_history_reg.u_copy0.value_reg;
    mark_injection();
    expect_upsets(1, 1, "bank history copy");

    readers = u_dut.u_swap.u_reader_reg.u_copy2.value_reg;
    force u_dut.u_swap.u_reader_reg.u_copy2.value_reg = ~readers;
    release u_dut.u_swap.u_reader_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "reader select copy");

    force u_dut.u_swap.u_armed_reg.u_copy1.value_reg = ~u_dut.u_swap.u_armed_reg.u_copy1.value_reg;
    release u_dut.u_swap.u_armed_reg.u_copy1.value_reg;
    force u_dut.u_swap.u_active_reg.u_copy2.value_reg = ~u_dut.u_swap.u_active_reg.u_copy2.value_reg;
    release u_dut.u_swap.u_active_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "armed and active bank copies in one cycle");

    force u_dut.g_hold[1].u_hold_reg.u_copy0.value_reg = ~u_dut.g_hold[1].u_hold_reg.u_copy0.value_reg;
    release u_dut.g_hold[1].u_hold_reg.u_copy0.value_reg;
    mark_injection();
    expect_upsets(1, 1, "holding register copy");

    // An upset of the copy being written in its commit cycle loses to the write
    fork
      bank_write(!model_active, first_of(A_L1W, 200), 8'h6B, ack);
      begin
        @(negedge clk);
        @(negedge clk);
        if (model_active) begin
          weights = u_dut.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg;
          weights[8*200+:8] = 8'h94;
          weights[8*201+:8] = ~weights[8*201+:8];
          force u_dut.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg = weights;
          release u_dut.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg;
        end else begin
          weights = u_dut.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg;
          weights[8*200+:8] = 8'h94;
          weights[8*201+:8] = ~weights[8*201+:8];
          force u_dut.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg = weights;
          release u_dut.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg;
        end
      end
    join
    if (!ack) fail("write during upset refused");
    copy_a = u_dut.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg ^
        u_dut.u_store.u_l1_weight.u_bank_a.u_copy2.value_reg;
    copy_b = u_dut.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg ^
        u_dut.u_store.u_l1_weight.u_bank_b.u_copy2.value_reg;
    if (copy_a != '0 || copy_b != '0) fail("copies disagree after a write met an upset");
    expect_upsets(0, 1, "upset in the commit cycle");
    bank_read(!model_active, first_of(A_L1W, 200), old_value);
    if (old_value !== 8'h6B) fail("write lost to an upset");
    bank_read(!model_active, first_of(A_L1W, 201), old_value);
    if (old_value !== model_read(!model_active, first_of(A_L1W, 201)))
      fail("neighbor of the written weight not repaired");

    upset_allowed = 1'b0;
  endtask

  // One reset tree alone, then a full reset in mid-traffic and an access right after it
  task automatic test_resets();
    bit ack;
    bit [7:0] data;
    longint at;
    $display("[%0d] resets: one tree alone", cycle);
    upset_allowed = 1'b1;
    @(negedge clk);
    rst_tree = 3'b010;
    repeat (2) @(negedge clk);
    rst_tree = 3'b000;
    expect_upsets(2, 2, "reset of tree 1 alone");
    upset_allowed = 1'b0;

    $display("[%0d] resets: full reset with a request in flight", cycle);
    arm(1'b1);
    @(negedge clk);
    wts_req = 1'b1;
    wts_we = 1'b0;
    wts_addr = `AA_BANK_B_BASE + 16'(first_of(A_L1W, 3));
    @(negedge clk);
    wts_req = 1'b0;
    rst_tree = 3'b111;
    repeat (3) @(negedge clk);
    rst_tree = 3'b000;
    wts_req = 1'b1;
    wts_we = 1'b1;
    wts_addr = `AA_BANK_B_BASE + 16'(first_of(A_L1W, 3));
    wts_wdata = 8'h5D;
    @(negedge clk);
    wts_req = 1'b0;
    repeat (int'(REPLY_MAX)) @(negedge clk);
    bank_read(1'b1, first_of(A_L1W, 3), data);
    if (data !== 8'h5D) fail("access in the first cycle after reset lost");
    bank_read(1'b1, first_of(A_L1W, 4), data);
    if (data !== 8'h00) fail("bank B not back at its reset value");
    repeat (12 * `AA_CYCLES) @(negedge clk);
  endtask

  initial begin
    cycle = 0;
    crossing = 0;
    errors = 0;
    phase = '0;
    checking = 1'b0;
    reset_seen = 1'b0;
    upset_allowed = 1'b0;
    upset_pulses = 0;
    injected_at = -1;
    first_pulse = -1;
    dones = 0;
    bus_checks = 0;
    relock_next = 1'b0;
    relock_cycle = -1;
    relock_crossing = -1;
    relock_skips = 0;
    rst_tree = 3'b111;
    xs_cmd_swap = 1'b0;
    wts_req = 1'b0;
    wts_we = 1'b0;
    wts_addr = '0;
    wts_wdata = '0;
    ctl_arm_set = 1'b0;
    ctl_arm_clr = 1'b0;
    reset_model();
    $display("[%0d] wts bench: reset", cycle);
    repeat (6) @(negedge clk);
    rst_tree = 3'b000;
    repeat (8) @(negedge clk);
    checking = 1'b1;

    test_defaults();
    test_port_load();
    test_readback();
    test_refusals();
    test_swaps();
    test_backdoor();
    test_relocks();
    test_upsets();
    test_resets();

    repeat (4) @(negedge clk);
    $display("[%0d] wts bench: %0d answers, %0d bus checks, %0d relock cycles skipped, %0d upset pulses", cycle,
             dones, bus_checks, relock_skips, upset_pulses);
    if (errors != 0) $fatal(1, "FAIL: wts bench, %0d errors", errors);
    $display("PASS: wts bench");
    $finish;
  end

endmodule
