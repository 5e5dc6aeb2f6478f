// Banked store bench
`include "aa_defines.vh"

module tb_wts;

  import aa_wts_ref_pkg::*;


  localparam int ARRAYS = GROUPS;
  localparam int IMAGE_W = 6144;
  localparam longint WATCHDOG_CYCLES = 700_000;
  localparam longint REPLY_MAX = 8;
  localparam longint REPLY_CYCLES = 3;
  localparam int OFFSET_LAST = 'h09E9;
  localparam int PASS_CYCLES = OFFSET_LAST + 1;
  localparam longint CRC_BOUND = 7617;
  localparam longint UPSET_LATENCY = 5;
  localparam longint BLOCK_CYCLES = `AA_BLOCK_CROSSINGS * `AA_CYCLES;
  localparam int BANK_END = 'h2000;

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
  wire [`AA_CRC_W-1:0] wts_crc_a;
  wire [`AA_CRC_W-1:0] wts_crc_b;
  wire wts_fresh_a;
  wire wts_fresh_b;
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
      .wts_crc_a       (wts_crc_a),
      .wts_crc_b       (wts_crc_b),
      .wts_fresh_a     (wts_fresh_a),
      .wts_fresh_b     (wts_fresh_b),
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

  // Reference model and the images it gives each section bus
  aa_wts_ref ref_model = new();
  bit [IMAGE_W-1:0] image_cache[2][ARRAYS];
  bit image_valid[2][ARRAYS];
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
  int relock_index;
  int flushed_from;
  int relock_checks[READERS];
  int relock_skips;
  int flushed_skips;

  // Check switches and tallies
  bit checking;
  bit reset_seen;
  bit upset_allowed;
  int upset_pulses;
  longint injected_at;
  longint first_pulse;
  int dones;
  int bus_checks;

  // Walker edges, counted from the last reset edge B1
  longint reset_edge;
  longint walk_from;
  longint first_walk_edge;
  longint fresh_rise[2];
  bit fresh_seen[2];
  longint crc_checks;

  // Backdoor commit in progress, which forces the commit nets and the store offset for one edge
  bit backdoor_busy;
  bit backdoor_bank;
  int backdoor_offset;

  // A mutant run stops at the first error, because one failing check decides it
  bit stop_at_first_error = $test$plusargs("stop_at_first_error");

  // Report an error, stopping after many
  function automatic void fail(string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (stop_at_first_error) $fatal(1, "FAIL: wts bench stopped at the first error");
    if (errors >= 20) $fatal(1, "FAIL: wts bench stopped after %0d errors", errors);
  endfunction

  function automatic int bytes_of(int array);
    return bank_map::group(array).bytes;
  endfunction

  function automatic int count_of(int array);
    return bank_map::group(array).count;
  endfunction

  function automatic int first_of(int array, int index);
    return bank_map::first_offset(array, index);
  endfunction

  // Load a whole constant into the model, as the backdoor does into the copies
  function automatic void model_set(bit bank, int array, int index, bit [47:0] value);
    ref_model.set(bank, array, index, value);
    image_valid[bank][array] = 1'b0;
  endfunction

  function automatic void invalidate_images();
    foreach (image_valid[bank, array]) image_valid[bank][array] = 1'b0;
  endfunction

  // Keep the section bus checks in a class. Verilator compiles a class function once, but
  // inlines a module function at every call, and the 22 inlined checks of every cycle
  // took minutes to compile.
  class section_bus;

    // Section bus image of one group, constant k in bits width*k and up
    static function automatic bit [IMAGE_W-1:0] expected_image(bit bank, int array);
      if (!image_valid[bank][array]) begin
        group_t entry = bank_map::group(array);
        bit [IMAGE_W-1:0] image = '0;
        for (int index = 0; index < entry.count; index++) begin
          bit [47:0] value = ref_model.get(bank, array, index);
          for (int b = 0; b < entry.width; b++) image[entry.width*index+b] = value[b];
        end
        image_cache[bank][array] = image;
        image_valid[bank][array] = 1'b1;
      end
      return image_cache[bank][array];
    endfunction

    // Bank of the crossing a reader serves in this cycle, or -1 when nothing observable is served
    static function automatic int served_bank(int reader, output int index);
      int first = WINDOW[reader];
      index = -1;
      for (int k = ref_model.crossing_start.size() - 1; k >= 0; k--) begin
        longint age = cycle - ref_model.crossing_start[k];
        if (age < first) continue;
        if (age >= first + `AA_CYCLES) break;

        // Skip crossings started before the last relock, which the fill counter flushes
        if (k < flushed_from) return -1;
        index = k;
        return int'(ref_model.crossing_bank[k]);
      end

      // Crossings begun before the reset ended read the reset history, which is bank A
      return (flushed_from == 0) ? 0 : -1;
    endfunction

    // Compare one section bus with the model
    static function automatic void check(string name, int reader, int array, bit [IMAGE_W-1:0] bus);
      int index;
      int bank = served_bank(reader, index);
      if (bank < 0) begin
        flushed_skips++;
        return;
      end
      if (bus !== expected_image(bank[0], array))
        fail($sformatf("%s differs from the bank %0d image (phase %0d)", name, bank, phase));
    endfunction

  endclass

  // Compare every section bus, counting the cycles that serve the relocked crossing
  function automatic void check_buses();
    int bank;
    int index;
    for (int r = 0; r < READERS; r++) begin
      void'(section_bus::served_bank(r, index));
      if (relock_index >= 0 && index == relock_index) relock_checks[r]++;
    end
    section_bus::check("cal_gain", 0, G_GAIN, IMAGE_W'(cal_gain));
    section_bus::check("cal_thr", 0, G_THR, IMAGE_W'(cal_thr));
    section_bus::check("seed_thr", 1, G_SEED_THR, IMAGE_W'(seed_thr));
    section_bus::check("seed_nbr", 1, G_NBR, IMAGE_W'(seed_nbr));
    section_bus::check("clus_nbr", 2, G_NBR, IMAGE_W'(clus_nbr));
    section_bus::check("feat_offset", 3, G_FEAT_OFFSET, IMAGE_W'(feat_offset));
    section_bus::check("feat_scale", 3, G_FEAT_SCALE, IMAGE_W'(feat_scale));
    section_bus::check("feat_shift", 3, G_FEAT_SHIFT, IMAGE_W'(feat_shift));
    section_bus::check("l1_weight", 4, G_L1W, IMAGE_W'(l1_weight));
    section_bus::check("l1_bias", 4, G_L1_BIAS, IMAGE_W'(l1_bias));
    section_bus::check("l1_mult", 5, G_L1_MULT, IMAGE_W'(l1_mult));
    section_bus::check("l1_shift", 5, G_L1_SHIFT, IMAGE_W'(l1_shift));
    section_bus::check("l2_weight", 6, G_L2W, IMAGE_W'(l2_weight));
    section_bus::check("l2_bias", 6, G_L2_BIAS, IMAGE_W'(l2_bias));
    section_bus::check("l2_mult", 7, G_L2_MULT, IMAGE_W'(l2_mult));
    section_bus::check("l2_shift", 7, G_L2_SHIFT, IMAGE_W'(l2_shift));
    section_bus::check("head_weight", 8, G_HW, IMAGE_W'(head_weight));
    section_bus::check("head_bias", 8, G_HEAD_BIAS, IMAGE_W'(head_bias));
    section_bus::check("head_mult", 9, G_HEAD_MULT, IMAGE_W'(head_mult));
    section_bus::check("head_shift", 9, G_HEAD_SHIFT, IMAGE_W'(head_shift));
    section_bus::check("out_eshift", 10, G_ESHIFT, IMAGE_W'(out_eshift));
    section_bus::check("out_qthr", 11, G_QTHR, IMAGE_W'(out_qthr));
    bank = section_bus::served_bank(11, index);
    if (bank >= 0 && out_bank !== bank[0])
      fail($sformatf("out_bank %0d, expected %0d", out_bank, bank));
    bus_checks++;
  endfunction

  // Model and checks, sampled at the end of every cycle
  always @(posedge clk) begin
    bit all_reset;
    bit store_edge;
    bit backdoor_edge;
    bit starting;
    bit in_space;
    bit bank;
    int offset;

    all_reset = (rst_tree == 3'b111);

    // The unit sees a crossing start in the cycle after cycle 0, when the phase reads 1
    starting  = (phase == 1);

    // Outputs of the ending cycle
    if (checking) begin
      if (wts_armed !== ref_model.armed)
        fail($sformatf("armed %0d, expected %0d", wts_armed, ref_model.armed));
      if (wts_active_bank !== ref_model.active_bank)
        fail($sformatf("active bank %0d, expected %0d", wts_active_bank, ref_model.active_bank));
      if (wts_blocked !== ref_model.blocked(starting))
        fail($sformatf("blocked %0d, expected %0d", wts_blocked, ref_model.blocked(starting)));
      if (wts_swapped !== expect_swapped) fail("swapped pulse wrong");
      if (wts_unarmed_swap !== expect_unarmed) fail("unarmed swap pulse wrong");
      if (wts_upset && !upset_allowed) fail("upset pulse without an injection");
      // Skip the relock cycle itself, whose selects were set up for the old phase and serve only
      // crossings started before the relock
      if (cycle == relock_cycle) relock_skips++;
      else check_buses();
    end
    // CRC results against the reference, every cycle from the first reset on
    if (reset_seen) begin
      bit [`AA_CRC_W-1:0] crc_seen[2];
      bit fresh_now[2];
      crc_seen = '{wts_crc_a, wts_crc_b};
      fresh_now = '{wts_fresh_a, wts_fresh_b};
      for (int x = 0; x < 2; x++) begin
        if (crc_seen[x] !== ref_model.crc[x] || fresh_now[x] !== ref_model.fresh[x])
          fail($sformatf("CRC_%s %08h FRESH %0d, expected %08h FRESH %0d", x ? "B" : "A",
                         crc_seen[x], fresh_now[x], ref_model.crc[x], ref_model.fresh[x]));
        if (fresh_now[x] === 1'b1 && !fresh_seen[x] && fresh_rise[x] < 0) fresh_rise[x] = cycle - 1;
        fresh_seen[x] = fresh_now[x];
      end
      crc_checks++;
      if (u_dut.request_walk === 1'b1 && first_walk_edge < 0) first_walk_edge = cycle;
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
        if (cycle - reply_cycle != REPLY_CYCLES)
          fail($sformatf("done %0d cycles after the request, expected %0d", cycle - reply_cycle,
                         REPLY_CYCLES));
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
    store_edge = 1'b0;
    if (pending && pending_cycle == cycle) begin
      store_edge = 1'b1;
      in_space = pending_addr[15:14] == 2'b10;
      bank = pending_addr[13];
      offset = int'(pending_addr[12:0]);
      reply_data = 8'h00;
      reply_ack = 1'b1;
      if (pending_we && in_space) begin
        int array;
        int index;
        reply_ack = ref_model.write(bank, offset, pending_data, starting);
        if (reply_ack) ref_model.taken(bank, cycle);
        if (reply_ack && bank_map::locate(offset, array, index)) image_valid[bank][array] = 1'b0;
      end else if (in_space) begin
        reply_data = ref_model.read(bank, offset);
      end
      pending   = 1'b0;
      reply_due = 1'b1;
    end

    // Find the edge of a backdoor commit, at which the walker reads the forced offset and the
    // written bank sees a taken byte
    backdoor_edge = backdoor_busy && (u_dut.write_a === 1'b1 || u_dut.write_b === 1'b1);
    if (backdoor_edge) ref_model.taken(backdoor_bank, cycle);

    // Publish passes, then the walker read of every edge that no request takes
    ref_model.publish(cycle);
    if (reset_seen && !store_edge && cycle >= walk_from)
      ref_model.walk(cycle, backdoor_edge ? backdoor_offset : -1);

    // Take a new request
    if (wts_req === 1'b1) begin
      pending = 1'b1;
      pending_we = wts_we;
      pending_addr = wts_addr;
      pending_data = wts_wdata;
      pending_cycle = cycle + 1;
      reply_cycle = cycle;
    end

    // Crossing start with its swap command, then the arm write of the same cycle
    expect_swapped = 1'b0;
    expect_unarmed = 1'b0;
    if (starting) begin
      ref_model.start(cycle - 1, xs_cmd_swap);
      expect_swapped = ref_model.swapped;
      expect_unarmed = ref_model.unarmed_swap;
      if (cycle == relock_cycle) begin
        relock_index = ref_model.crossing_start.size() - 1;
        flushed_from = relock_index;
      end
    end
    if (ctl_arm_set) ref_model.arm_set();
    else if (ctl_arm_clr) ref_model.arm_clear();

    if (all_reset) begin
      ref_model.reset();
      invalidate_images();
      expect_swapped = 1'b0;
      expect_unarmed = 1'b0;
      pending = 1'b0;
      reply_due = 1'b0;
      flushed_from = 0;
      reset_seen = 1'b1;
      reset_edge = cycle;
      walk_from = cycle + 2;
      first_walk_edge = -1;
      fresh_rise = '{-1, -1};
      fresh_seen = '{1'b0, 1'b0};
    end

    // Advance the phase and the crossing, or relock to the start phase as the phase counter does
    if (relock_next) begin
      crossing++;
      phase <= 4'd1;
      relock_cycle = cycle + 1;
    end else begin
      if (phase == `AA_CYCLES - 1) crossing++;
      phase <= (phase == `AA_CYCLES - 1) ? '0 : phase + 1'b1;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end
  // One access through the port, answered within eight cycles
  task automatic access (input bit we, input int addr, input bit [7:0] data, output bit ack,
                         output bit [7:0] rdata);
    @(negedge clk);
    access_now(we, addr, data, ack, rdata);
  endtask

  // The same access, requested in the cycle of the current negedge
  task automatic access_now (input bit we, input int addr, input bit [7:0] data, output bit ack,
                             output bit [7:0] rdata);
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
    ack   = wts_ack;
    rdata = wts_rdata;
  endtask

  task automatic bank_write(bit bank, int offset, bit [7:0] data, output bit ack);
    bit [7:0] unused;
    access (1'b1, (bank ? 'hA000 : 'h8000) + offset, data, ack, unused);
  endtask

  task automatic bank_read(bit bank, int offset, output bit [7:0] data);
    bit ack;
    access (1'b0, (bank ? 'hA000 : 'h8000) + offset, 8'h00, ack, data);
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
      fail($sformatf(
           "%s: %0d upset pulses, expected %0d to %0d", what, upset_pulses - start_count, low, high
           ));
    else $display("[%0d] %s: %0d upset pulses", cycle, what, upset_pulses - start_count);
    if (injected_at >= 0 && upset_pulses != start_count && first_pulse != injected_at + UPSET_LATENCY)
      fail($sformatf(
           "%s: upset pulse %0d cycles after the flip, expected %0d",
           what,
           first_pulse - injected_at,
           UPSET_LATENCY
           ));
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

  // Head rows and entries at the offsets of the bank map, output o at index o of the buses
  function automatic void check_head_map();
    int group_index;
    int index;
    for (int o = 0; o < `AA_HEAD_N; o++) begin
      int row = (o < 2) ? 'h0980 + 16 * o : 'h09C0 + 16 * (o - 2);
      int entry = (o < 2) ? 'h09A0 + 5 * o : 'h09E0 + 5 * (o - 2);
      for (int i = 0; i < `AA_HEAD_IN; i++) begin
        if (!bank_map::locate(row + i, group_index, index) || group_index != G_HW || index != `AA_HEAD_IN * o + i)
          fail($sformatf("head weight %0d of output %0d not at %04h", i, o, row + i));
      end
      for (int b = 0; b < 5; b++) begin
        int expected_group = (b < 2) ? G_HEAD_BIAS : (b < 4) ? G_HEAD_MULT : G_HEAD_SHIFT;
        if (!bank_map::locate(entry + b, group_index, index) || group_index != expected_group || index != o)
          fail($sformatf("head entry byte %0d of output %0d not at %04h", b, o, entry + b));
      end
    end
    for (int offset = 'h09B3; offset < 'h09C0; offset++) begin
      if (bank_map::locate(offset, group_index, index)) fail($sformatf("unused offset %04h holds a constant", offset));
    end
  endfunction

  // Defaults after reset, both banks and every bus
  task automatic test_defaults();
    $display("[%0d] defaults: reading both banks after reset", cycle);
    check_head_map();
    read_bank_all(1'b0);
    read_bank_all(1'b1);
  endtask

  // Load the inactive bank through the port, one constant at a time
  task automatic test_port_load();
    bit ack;
    bit [7:0] data;
    int loaded = 0;
    bit target = !ref_model.active_bank;
    $display("[%0d] port load: writing every constant of bank %0d", cycle, target);
    for (int a = 0; a < ARRAYS; a++) begin
      for (int i = 0; i < count_of(a); i++) begin
        bit [47:0] value = 48'({$urandom, $urandom});
        bit [47:0] previous = ref_model.get(target, a, i);
        int first = first_of(a, i);
        for (int b = 0; b < bytes_of(a); b++) begin
          bank_write(target, first + b, value[8*b+:8], ack);
          if (!ack) fail($sformatf("write of %04h refused", first + b));
          if (b == 0 && bytes_of(a) > 1) begin
            bank_read(target, first, data);
            if (data !== previous[7:0])
              fail($sformatf("constant at %04h changed before its last byte", first));
          end
        end
        loaded++;
      end
    end
    $display("[%0d] port load: %0d constants written", cycle, loaded);

    // Unused offsets take writes and read as zero
    for (int k = 0; k < 11; k++) begin
      int gaps[11] = '{'h0F3, 'h0FF, 'h298, 'h2FF, 'h6A0, 'h950, 'h9AA, 'h9B3, 'h9B9, 'h9BF, 'h9EA};
      bank_write(target, gaps[k], 8'hA5, ack);
      if (!ack) fail($sformatf("write to unused offset %04h refused", gaps[k]));
      bank_read(target, gaps[k], data);
      if (data !== ref_model.read(target, gaps[k]))
        fail($sformatf("unused offset %04h reads %02h", gaps[k], data));
    end

    // An upper byte after the lower byte of another constant is refused, and its constant kept
    begin
      bit [15:0] kept = 16'(ref_model.get(target, G_GAIN, 9));
      bank_write(target, first_of(G_GAIN, 3), 8'h5C, ack);
      if (!ack) fail("gain lower byte refused");
      bank_write(target, first_of(G_GAIN, 9) + 1, 8'h07, ack);
      if (ack) fail("gain upper byte taken after the lower byte of another gain");
      bank_read(target, first_of(G_GAIN, 9), data);
      if (data !== kept[7:0]) fail("gain lower byte changed by a refused upper byte");
      bank_read(target, first_of(G_GAIN, 9) + 1, data);
      if (data !== kept[15:8]) fail("gain upper byte changed by a refused upper byte");
    end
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
    bit active = ref_model.active_bank;
    bit [7:0] kept;
    $display("[%0d] refusals: active bank, armed, holding register untouched", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      bank_write(active, first_of(a, 0), 8'h3C, ack);
      if (ack) fail($sformatf("write to the active bank at %04h accepted", first_of(a, 0)));
    end

    // End the constant in progress with a refused byte, then commit another from its own bytes
    kept = ref_model.read(!active, first_of(G_THR, 5) + 1);
    bank_write(!active, first_of(G_THR, 5), 8'h11, ack);
    bank_write(!active, first_of(G_THR, 5) + 1, 8'h22, ack);
    bank_write(active, first_of(G_THR, 6), 8'h99, ack);
    bank_write(active, first_of(G_THR, 6) + 1, 8'h98, ack);
    if (ack) fail("active-bank write accepted");
    bank_write(!active, first_of(G_THR, 5) + 2, 8'h03, ack);
    if (ack) fail("last byte taken after a refused byte ended its constant");
    bank_read(!active, first_of(G_THR, 5) + 1, data);
    if (data !== kept) fail("constant committed after a refused byte");
    bank_write(!active, first_of(G_THR, 7), 8'h44, ack);
    bank_write(!active, first_of(G_THR, 7) + 1, 8'h55, ack);
    bank_write(!active, first_of(G_THR, 7) + 2, 8'h02, ack);
    if (!ack) fail("last byte refused after its lower bytes");
    bank_read(!active, first_of(G_THR, 7), data);
    if (data !== 8'h44) fail("refused byte reached the holding register");
    bank_read(!active, first_of(G_THR, 7) + 1, data);
    if (data !== 8'h55) fail("refused byte reached the holding register");

    // Armed refuses both banks
    arm(1'b1);
    kept = ref_model.read(!active, first_of(G_L1W, 7));
    bank_write(!active, first_of(G_L1W, 7), ~kept, ack);
    if (ack) fail("write accepted while armed");
    bank_read(!active, first_of(G_L1W, 7), data);
    if (data !== kept) fail("refused write changed the store");
    arm(1'b0);
    bank_write(!active, first_of(G_L1W, 7), ~kept, ack);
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
    old_bank = ref_model.active_bank;
    swap(at);
    if (ref_model.active_bank == old_bank) fail("armed swap did not execute");
    wait_cycle(at + 2 * `AA_CYCLES - 1);
    bank_write(old_bank, 0, 8'h01, ack);
    if (ack) fail("write accepted one crossing after the swap");
    wait_cycle(at + BLOCK_CYCLES - 3);
    bank_write(old_bank, first_of(G_L2W, 1), 8'h42, ack);
    if (ack) fail("write accepted in cycle 0 of crossing n + 10");
    $display("[%0d] swaps: write refused in the last blocked cycle", cycle);

    // Swap back and accept from the crossing-start cycle of crossing n + 10
    repeat (3 * `AA_CYCLES) @(negedge clk);
    arm(1'b1);
    old_bank = ref_model.active_bank;
    swap(at);
    wait_cycle(at + BLOCK_CYCLES - 2);
    bank_write(old_bank, first_of(G_L2W, 2), 8'h43, ack);
    if (!ack) fail("write refused in the crossing-start cycle of crossing n + 10");
    $display("[%0d] swaps: write accepted in the first free cycle", cycle);

    // Unarmed swap changes nothing
    old_bank = ref_model.active_bank;
    swap(at);
    if (ref_model.active_bank != old_bank) fail("unarmed swap executed");

    // Arming in the swap cycle does not count for that command
    swap(at, 1'b1, 1'b0);
    if (ref_model.active_bank != old_bank || !ref_model.armed)
      fail("arm in the swap cycle mishandled");

    // Disarming in the swap cycle does not stop an armed command
    swap(at, 1'b0, 1'b1);
    if (ref_model.active_bank == old_bank || ref_model.armed)
      fail("disarm in the swap cycle mishandled");

    // Back-to-back swaps two crossings apart
    arm(1'b1);
    swap(at);
    arm(1'b1);
    swap(at);
    repeat (12 * `AA_CYCLES) @(negedge clk);

    // A command held over a whole crossing acts once
    arm(1'b1);
    old_bank = ref_model.active_bank;
    wait_phase(0);
    xs_cmd_swap = 1'b1;
    repeat (2 * `AA_CYCLES) @(negedge clk);
    xs_cmd_swap = 1'b0;
    if (ref_model.active_bank == old_bank) fail("held command did not swap");
    repeat (12 * `AA_CYCLES) @(negedge clk);
    $display("[%0d] swaps: done, active bank %0d", cycle, ref_model.active_bank);
  endtask

  // Note a backdoor commit of one constant, whose last byte offset the store reads at its edge
  function automatic void backdoor_begin(bit bank, int array, int index);
    backdoor_bank = bank;
    backdoor_offset = first_of(array, index) + bytes_of(array) - 1;
    backdoor_busy = 1'b1;
  endfunction

  // Backdoor loads into both banks, checked on the buses and through the port
  task automatic test_backdoor();
    bit [7:0] data;
    bit target = !ref_model.active_bank;
    $display("[%0d] backdoor: whole inactive bank, then bytes of the active bank", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      for (int i = 0; i < count_of(a); i++) begin
        bit [47:0] value = 48'({$urandom, $urandom});
        backdoor_begin(target, a, i);
        u_dut.u_backdoor.write_const(target, first_of(a, i), value);
        backdoor_busy = 1'b0;
        model_set(target, a, i, value);
      end
    end
    for (int k = 0; k < 64; k++) begin
      int a = $urandom_range(ARRAYS - 1);
      int i = $urandom_range(count_of(a) - 1);
      int b = $urandom_range(bytes_of(a) - 1);
      bit [7:0] byte_value = 8'($urandom);
      bit [47:0] value = ref_model.get(ref_model.active_bank, a, i);
      value[8*b+:8] = byte_value;
      backdoor_begin(ref_model.active_bank, a, i);
      u_dut.u_backdoor.write_byte(ref_model.active_bank, first_of(a, i) + b, byte_value);
      backdoor_busy = 1'b0;
      model_set(ref_model.active_bank, a, i, value);
    end
    read_bank_all(target);
    for (int offset = 0; offset < int'(`AA_OFS_END); offset += 7)
      bank_read(ref_model.active_bank, offset, data);
  endtask

  // Relocks from every old phase, each followed by the whole life of the relocked crossing
  task automatic test_relocks();
    $display("[%0d] relocks: every old phase, with and without a swap", cycle);
    for (int a = 0; a < ARRAYS; a++) begin
      if (section_bus::expected_image(0, a) == section_bus::expected_image(1, a))
        fail($sformatf("array %0d is equal in both banks, so a wrong bank would pass", a));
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
      new_bank = ref_model.crossing_bank[relock_index];

      // Every reader must have served the relocked crossing for its whole window
      repeat (11 * `AA_CYCLES) @(negedge clk);
      for (int r = 0; r < READERS; r++) begin
        if (relock_checks[r] != `AA_CYCLES)
          fail($sformatf(
               "reader %0d checked in %0d cycles for the relocked crossing", r, relock_checks[r]));
      end
      $display(
          "[%0d] relocks: from old phase %0d, swap %0d, crossing %0d on bank %0d, all %0d readers checked",
          cycle, old, swap_at_relock, relock_index, new_bank, READERS);
    end
    relock_index = -1;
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

    // Flip one position-row weight and one position multiplier bit, each in one copy
    @(negedge clk);
    begin
      bit [`AA_HW_W-1:0] head_weights;
      bit [`AA_HEAD_N*`AA_MULT_W-1:0] head_mults;
      head_weights = u_dut.u_store.u_head_weight.u_bank_b.u_copy2.value_reg;
      head_weights[8*(3*`AA_HEAD_IN+9)+4] = ~head_weights[8*(3*`AA_HEAD_IN+9)+4];
      force u_dut.u_store.u_head_weight.u_bank_b.u_copy2.value_reg = head_weights;
      release u_dut.u_store.u_head_weight.u_bank_b.u_copy2.value_reg;
      mark_injection();
      @(negedge clk);
      if (u_dut.u_store.u_head_weight.u_bank_b.u_copy2.value_reg !==
          u_dut.u_store.u_head_weight.u_bank_b.u_copy0.value_reg)
        fail("position row copy not repaired after one cycle");
      expect_upsets(1, 1, "bank B position row copy");
      @(negedge clk);
      head_mults = u_dut.u_store.u_head_mult.u_bank_a.u_copy0.value_reg;
      head_mults[`AA_MULT_W*2+11] = ~head_mults[`AA_MULT_W*2+11];
      force u_dut.u_store.u_head_mult.u_bank_a.u_copy0.value_reg = head_mults;
      release u_dut.u_store.u_head_mult.u_bank_a.u_copy0.value_reg;
      mark_injection();
      expect_upsets(1, 1, "bank A position multiplier copy");
    end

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
      bank_write(!ref_model.active_bank, first_of(G_L1W, 200), 8'h6B, ack);
      begin
        @(negedge clk);
        @(negedge clk);
        if (ref_model.active_bank) begin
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
    bank_read(!ref_model.active_bank, first_of(G_L1W, 200), old_value);
    if (old_value !== 8'h6B) fail("write lost to an upset");
    bank_read(!ref_model.active_bank, first_of(G_L1W, 201), old_value);
    if (old_value !== ref_model.read(!ref_model.active_bank, first_of(G_L1W, 201)))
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
    wts_req  = 1'b1;
    wts_we   = 1'b0;
    wts_addr = `AA_BANK_B_BASE + 16'(first_of(G_L1W, 3));
    @(negedge clk);
    wts_req  = 1'b0;
    rst_tree = 3'b111;
    repeat (3) @(negedge clk);
    rst_tree = 3'b000;
    wts_req = 1'b1;
    wts_we = 1'b1;
    wts_addr = `AA_BANK_B_BASE + 16'(first_of(G_L1W, 3));
    wts_wdata = 8'h5D;
    @(negedge clk);
    wts_req = 1'b0;
    repeat (int'(REPLY_MAX)) @(negedge clk);
    bank_read(1'b1, first_of(G_L1W, 3), data);
    if (data !== 8'h5D) fail("access in the first cycle after reset lost");
    bank_read(1'b1, first_of(G_L1W, 4), data);
    if (data !== ref_model.read(1'b1, first_of(G_L1W, 4)))
      fail("bank B not back at its reset value");
    repeat (12 * `AA_CYCLES) @(negedge clk);
  endtask

  // Wait for a negedge after which the next walker read is the given one
  task automatic wait_walker(bit bank, int offset);
    @(negedge clk);
    while (ref_model.walk_bank != bank || ref_model.walk_offset != offset || pending)
      @(negedge clk);
  endtask

  function automatic bit [`AA_CRC_W-1:0] crc_port(bit bank);
    return bank ? wts_crc_b : wts_crc_a;
  endfunction

  function automatic bit fresh_port(bit bank);
    return bank ? wts_fresh_b : wts_fresh_a;
  endfunction

  // Check the first walker read and both first publications against their edges after reset
  task automatic check_first_passes(string what);
    longint limit = reset_edge + 2 * PASS_CYCLES + 8;
    wait_cycle(limit);
    if (first_walk_edge != reset_edge + 2)
      fail($sformatf("%s: first walker read ends at B%0d, expected B3", what,
                     first_walk_edge - reset_edge + 1));
    if (fresh_rise[0] != reset_edge + PASS_CYCLES + 4)
      fail($sformatf("%s: bank A published at B%0d, expected B2543", what,
                     fresh_rise[0] - reset_edge + 1));
    if (fresh_rise[1] != reset_edge + 2 * PASS_CYCLES + 4)
      fail($sformatf("%s: bank B published at B%0d, expected B5081", what,
                     fresh_rise[1] - reset_edge + 1));
    for (int x = 0; x < 2; x++) begin
      if (crc_port(x[0]) !== ref_model.image_crc(x[0]) || fresh_port(x[0]) !== 1'b1)
        fail($sformatf("%s: CRC_%s %08h differs from the image CRC %08h", what, x ? "B" : "A",
                       crc_port(x[0]), ref_model.image_crc(x[0])));
    end
    $display("[%0d] %s: first walker read at B%0d, bank A published at B%0d, bank B at B%0d, CRC %08h %08h",
             cycle, what, first_walk_edge - reset_edge + 1, fresh_rise[0] - reset_edge + 1,
             fresh_rise[1] - reset_edge + 1, wts_crc_a, wts_crc_b);
  endtask

  // Reset values, then the first passes over both banks without traffic
  task automatic test_crc_reset();
    $display("[%0d] crc reset: reset values and the first passes", cycle);
    if (crc32_byte(32'hFFFFFFFF, 8'h31) == '0) fail("reference CRC broken");
    begin
      bit [31:0] check = '1;
      string text = "123456789";
      for (int k = 0; k < text.len(); k++) check = crc32_byte(check, text[k]);
      if (~check != 32'hCBF43926) fail($sformatf("reference CRC of 123456789 is %08h", ~check));
    end
    if (wts_crc_a !== '0 || wts_crc_b !== '0 || wts_fresh_a !== 1'b0 || wts_fresh_b !== 1'b0)
      fail("CRC results not at their reset values");
    check_first_passes("crc reset");
  endtask

  // One commit case: the next walker read to request at, and the outcome of the pass
  typedef struct {
    string name;
    bit walk_other;
    int walk_offset;
    bit fresh_after;
    bit crc_before_write;
    bit crc_after_write;
  } commit_case_t;

  // Commits into the inactive bank at the edges around the start and the end of a pass
  task automatic test_crc_commits();
    commit_case_t cases[7] = '{
        '{"F - 2", 1'b1, OFFSET_LAST - 1, 1'b1, 1'b0, 1'b1},
        '{"F - 1", 1'b1, OFFSET_LAST, 1'b0, 1'b0, 1'b0},
        '{"F + 1", 1'b0, 0, 1'b0, 1'b0, 1'b0},
        '{"L + 1", 1'b0, OFFSET_LAST, 1'b0, 1'b0, 1'b0},
        '{"L + 2", 1'b1, 0, 1'b0, 1'b0, 1'b0},
        '{"L + 3", 1'b1, 1, 1'b0, 1'b0, 1'b0},
        '{"L + 4", 1'b1, 2, 1'b0, 1'b1, 1'b0}
    };
    bit target = !ref_model.active_bank;
    $display("[%0d] crc commits: bank %0d, commit edges around F and L", cycle, target);
    foreach (cases[k]) begin
      bit ack;
      bit [7:0] unused;
      bit [7:0] value;
      bit [`AA_CRC_W-1:0] old_crc;
      bit [`AA_CRC_W-1:0] image_before;
      bit [`AA_CRC_W-1:0] expected;
      int offset = first_of(G_L1W, 20 + k);
      bit walk_bank = cases[k].walk_other ? !target : target;

      // Start from a published CRC of the target, after a whole pass since the last case
      wait_walker(target, 8);
      wait_walker(!target, 4);
      if (fresh_port(target) !== 1'b1) fail($sformatf("commit at %s: no clean pass before", cases[k].name));

      // Request in the cycle that puts the commit on the wanted edge
      wait_walker(walk_bank, cases[k].walk_offset);
      old_crc = crc_port(target);
      image_before = ref_model.image_crc(target);
      value = ~ref_model.read(target, offset);
      access_now(1'b1, (target ? 'hA000 : 'h8000) + offset, value, ack, unused);
      if (!ack) fail($sformatf("commit at %s refused", cases[k].name));

      // Let the pass end and look at its result
      if (cases[k].name.substr(0, 0) == "F") begin
        wait_walker(!target, 8);
      end else begin
        repeat (2) @(negedge clk);
      end
      expected = cases[k].crc_before_write ? image_before :
          cases[k].crc_after_write ? ref_model.image_crc(target) : old_crc;
      if (fresh_port(target) !== cases[k].fresh_after || crc_port(target) !== expected)
        fail($sformatf("commit at %s: CRC %08h FRESH %0d, expected %08h FRESH %0d", cases[k].name,
                       crc_port(target), fresh_port(target), expected, cases[k].fresh_after));
      else
        $display("[%0d] crc commits: commit at %s gives CRC %08h FRESH %0d", cycle, cases[k].name,
                 crc_port(target), fresh_port(target));
    end
  endtask

  // Worst case from a taken byte to its CRC: a commit at edge F - 1 of a pass, without traffic after it
  task automatic test_crc_bound();
    bit ack;
    bit [7:0] unused;
    bit target = !ref_model.active_bank;
    int offset = first_of(G_HW, 2 * `AA_HEAD_IN + 5);
    longint commit_edge;
    longint rise_edge;
    $display("[%0d] crc bound: commit at F - 1 of a pass over bank %0d", cycle, target);
    wait_walker(target, 8);
    wait_walker(!target, 4);
    wait_walker(!target, OFFSET_LAST);
    access_now(1'b1, (target ? 'hA000 : 'h8000) + offset, ~ref_model.read(target, offset), ack, unused);
    if (!ack) fail("crc bound: commit refused");
    commit_edge = ref_model.last_taken[target];
    while (fresh_port(target) !== 1'b1 && cycle < commit_edge + 2 * CRC_BOUND) @(negedge clk);
    rise_edge = cycle - 1;
    if (fresh_port(target) !== 1'b1 || crc_port(target) !== ref_model.image_crc(target))
      fail($sformatf("crc bound: no fresh CRC of the written image within %0d edges", 2 * CRC_BOUND));
    else if (rise_edge - commit_edge != CRC_BOUND)
      fail($sformatf("crc bound: published %0d edges after the commit, expected %0d",
                     rise_edge - commit_edge, CRC_BOUND));
    else
      $display("[%0d] crc bound: commit at edge %0d, CRC %08h published at C + %0d", cycle,
               commit_edge, crc_port(target), rise_edge - commit_edge);
  endtask

  // Commit into the inactive bank at the publishing edge of a clean pass and
  // at edge F - 1 of the next, round after round, then swap and do the same to
  // the other bank
  task automatic crc_spoil_rounds(int rounds);
    bit target = !ref_model.active_bank;
    int base = target ? 'hA000 : 'h8000;
    $display("[%0d] crc spoil rounds: bank %0d, %0d rounds", cycle, target, rounds);
    repeat (2) begin
      wait_walker(target, 8);
      wait_walker(!target, 4);
    end
    for (int round = 0; round < rounds; round++) begin
      bit ack;
      bit [7:0] unused;
      int offset = first_of(G_L1W, 40 + round);

      // Publishing edge of a clean pass
      wait_walker(target, 8);
      wait_walker(!target, 1);
      access_now(1'b1, base + offset, ~ref_model.read(target, offset), ack, unused);
      if (!ack) fail($sformatf("spoil round %0d: commit at L + 3 refused", round));
      repeat (2) @(negedge clk);
      if (fresh_port(target) !== 1'b0) fail($sformatf("spoil round %0d: commit at L + 3 left FRESH set", round));

      // Edge F - 1 of the next pass
      wait_walker(!target, OFFSET_LAST);
      access_now(1'b1, base + offset, ~ref_model.read(target, offset), ack, unused);
      if (!ack) fail($sformatf("spoil round %0d: commit at F - 1 refused", round));
      wait_walker(!target, 4);
      if (fresh_port(target) !== 1'b0) fail($sformatf("spoil round %0d: pass spoiled at F - 1 published", round));
    end
  endtask

  task automatic test_crc_spoil_rounds();
    longint at;
    crc_spoil_rounds(10);
    arm(1'b1);
    swap(at);
    repeat (160) @(negedge clk);
    crc_spoil_rounds(10);
  endtask

  // Requests in every done cycle, so that the walker slips by one read each
  task automatic test_crc_slip();
    longint reads_before = ref_model.walker_reads;
    longint start = cycle;
    int requests = 0;
    bit ack;
    bit [7:0] data;
    $display("[%0d] crc slip: back-to-back requests", cycle);
    @(negedge clk);
    for (int k = 0; k < 600; k++) begin
      int kind = $urandom_range(9);
      bit bank = 1'($urandom);
      int offset = $urandom_range(OFFSET_LAST);
      if (kind < 6) begin
        access_now(1'b0, (bank ? 'hA000 : 'h8000) + offset, 8'h00, ack, data);
        if (data !== ref_model.read(bank, offset)) fail("bank read during the walker wrong");
      end else if (kind < 8) begin
        access_now(1'b1, (!ref_model.active_bank ? 'hA000 : 'h8000) + offset, 8'($urandom), ack, data);
      end else begin
        access_now(1'($urandom), 16'h0080 + $urandom_range(15), 8'($urandom), ack, data);
      end
      requests++;
    end
    if (ref_model.walker_reads - reads_before != cycle - start - requests)
      fail($sformatf("%0d walker reads in %0d cycles with %0d requests",
                     ref_model.walker_reads - reads_before, cycle - start, requests));
    $display("[%0d] crc slip: %0d requests, %0d walker reads in %0d cycles", cycle, requests,
             ref_model.walker_reads - reads_before, cycle - start);

    // Both CRCs catch up within three passes of quiet, the bound without bank traffic
    repeat (3 * PASS_CYCLES + 8) @(negedge clk);
    for (int x = 0; x < 2; x++) begin
      if (crc_port(x[0]) !== ref_model.image_crc(x[0]) || fresh_port(x[0]) !== 1'b1)
        fail($sformatf("crc slip: CRC_%s %08h FRESH %0d after quiet, image CRC %08h", x ? "B" : "A",
                       crc_port(x[0]), fresh_port(x[0]), ref_model.image_crc(x[0])));
    end
  endtask

  // Swap in mid-pass leaves the walker and both results alone
  task automatic test_crc_swap();
    longint at;
    bit fresh_before[2];
    $display("[%0d] crc swap: swap in mid-pass", cycle);
    arm(1'b1);
    wait_walker(1'b0, 700);
    fresh_before = '{wts_fresh_a, wts_fresh_b};
    swap(at);
    if (wts_fresh_a !== fresh_before[0] || wts_fresh_b !== fresh_before[1])
      fail("swap changed a FRESH bit");
    wait_walker(1'b0, 4);
    if (wts_crc_a !== ref_model.image_crc(0) || wts_fresh_a !== 1'b1)
      fail("pass over A across a swap not published");
    $display("[%0d] crc swap: active bank %0d, CRC %08h %08h FRESH %0d %0d", cycle,
             ref_model.active_bank, wts_crc_a, wts_crc_b, wts_fresh_a, wts_fresh_b);
  endtask

  // Reset in mid-pass drops the pass and restarts at bank A offset 0
  task automatic test_crc_reset_mid();
    $display("[%0d] crc reset: full reset in mid-pass over bank B", cycle);
    wait_walker(1'b1, 1200);
    rst_tree = 3'b111;
    repeat (3) @(negedge clk);
    rst_tree = 3'b000;
    @(negedge clk);
    if (wts_crc_a !== '0 || wts_crc_b !== '0 || wts_fresh_a !== 1'b0 || wts_fresh_b !== 1'b0)
      fail("CRC results not cleared by reset");
    check_first_passes("crc reset in mid-pass");
  endtask

  // One copy of each walker register flipped, outvoted without touching a result
  task automatic test_crc_upsets();
    $display("[%0d] crc upsets: single walker copies flipped", cycle);
    upset_allowed = 1'b1;
    @(negedge clk);
    force u_dut.u_crc.u_walk_reg.u_copy1.value_reg = ~u_dut.u_crc.u_walk_reg.u_copy1.value_reg;
    release u_dut.u_crc.u_walk_reg.u_copy1.value_reg;
    mark_injection();
    expect_upsets(1, 1, "walker offset copy");

    force u_dut.u_crc.u_accumulator_reg.u_copy0.value_reg =
        ~u_dut.u_crc.u_accumulator_reg.u_copy0.value_reg;
    release u_dut.u_crc.u_accumulator_reg.u_copy0.value_reg;
    mark_injection();
    expect_upsets(1, 1, "accumulator copy");

    force u_dut.u_crc.u_flag_reg.u_copy2.value_reg = ~u_dut.u_crc.u_flag_reg.u_copy2.value_reg;
    release u_dut.u_crc.u_flag_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "spoiled, pending and FRESH copy");

    force u_dut.u_crc.u_crc_a_reg.u_copy1.value_reg = ~u_dut.u_crc.u_crc_a_reg.u_copy1.value_reg;
    release u_dut.u_crc.u_crc_a_reg.u_copy1.value_reg;
    force u_dut.u_crc.u_crc_b_reg.u_copy0.value_reg = ~u_dut.u_crc.u_crc_b_reg.u_copy0.value_reg;
    release u_dut.u_crc.u_crc_b_reg.u_copy0.value_reg;
    mark_injection();
    expect_upsets(1, 1, "CRC result copies");

    force u_dut.u_response_reg.u_copy2.value_reg = ~u_dut.u_response_reg.u_copy2.value_reg;
    release u_dut.u_response_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "response copy with walker tags");
    upset_allowed = 1'b0;
  endtask

  // Random traffic with quiet stretches, so that some passes publish
  task automatic test_crc_random();
    int published = ref_model.published;
    int spoiled = ref_model.spoiled;
    bit ack;
    bit [7:0] data;
    longint at;
    $display("[%0d] crc random: mixed traffic and quiet stretches", cycle);
    for (int k = 0; k < 600; k++) begin
      int kind = $urandom_range(99);
      bit bank = 1'($urandom);
      int offset = ($urandom_range(7) == 0) ? $urandom_range(BANK_END - 1) : $urandom_range(OFFSET_LAST);
      if (kind < 40) begin
        bank_read(bank, offset, data);
      end else if (kind < 75) begin
        bank_write(($urandom_range(3) == 0) ? bank : !ref_model.active_bank, offset, 8'($urandom), ack);
      end else if (kind < 85) begin
        access (1'($urandom), 16'h0080 + $urandom_range(15), 8'($urandom), ack, data);
      end else if (kind < 88) begin
        arm(1'($urandom));
      end else if (kind < 90) begin
        swap(at);
      end else if (kind < 98) begin
        repeat ($urandom_range(40)) @(negedge clk);
      end else begin
        repeat ($urandom_range(PASS_CYCLES, 3 * PASS_CYCLES)) @(negedge clk);
      end
    end
    $display("[%0d] crc random: %0d passes published, %0d spoiled", cycle,
             ref_model.published - published, ref_model.spoiled - spoiled);
    if (ref_model.published - published < 4 || ref_model.spoiled - spoiled < 4)
      fail("random traffic published or spoiled too few passes");
  endtask

  // Multi-byte constants of the order cases, one of every kind and head entries in both regions
  localparam int ORDER_CASES = 15;
  localparam int ORDER_GROUP[ORDER_CASES] = '{
      G_GAIN,
      G_THR,
      G_SEED_THR,
      G_NBR,
      G_FEAT_OFFSET,
      G_FEAT_SCALE,
      G_L1_BIAS,
      G_L1_MULT,
      G_L2_BIAS,
      G_L2_MULT,
      G_HEAD_BIAS,
      G_HEAD_MULT,
      G_HEAD_BIAS,
      G_HEAD_MULT,
      G_QTHR
  };
  localparam int ORDER_INDEX[ORDER_CASES] = '{5, 7, 0, 11, 3, 3, 9, 9, 4, 4, 1, 1, 3, 3, 0};

  // First constant of each five-byte record among them
  localparam int RECORDS = 5;
  localparam int RECORD_CASE[RECORDS] = '{4, 6, 8, 10, 12};

  // Unused offsets written between two bytes
  localparam int UNUSED_OFFSET[3] = '{'h09B5, 'h09EA, 'h1F00};

  bit [47:0] order_expected[2][ORDER_CASES];
  int order_taken;
  int order_refused;

  function automatic bit [47:0] width_mask(int array);
    return (48'd1 << bank_map::group(array).width) - 48'd1;
  endfunction

  function automatic string case_name(int c);
    int first = first_of(ORDER_GROUP[c], ORDER_INDEX[c]);
    return $sformatf("group %0d index %0d at %04h", ORDER_GROUP[c], ORDER_INDEX[c], first);
  endfunction

  // Value of one constant on its section bus, constant k at bits width*k and up
  function automatic bit [47:0] bus_field(int array, int index);
    bit [IMAGE_W-1:0] bus;
    int width = bank_map::group(array).width;
    case (array)
      G_GAIN:        bus = IMAGE_W'(cal_gain);
      G_THR:         bus = IMAGE_W'(cal_thr);
      G_SEED_THR:    bus = IMAGE_W'(seed_thr);
      G_NBR:         bus = IMAGE_W'(seed_nbr);
      G_FEAT_OFFSET: bus = IMAGE_W'(feat_offset);
      G_FEAT_SCALE:  bus = IMAGE_W'(feat_scale);
      G_L1_BIAS:     bus = IMAGE_W'(l1_bias);
      G_L1_MULT:     bus = IMAGE_W'(l1_mult);
      G_L2_BIAS:     bus = IMAGE_W'(l2_bias);
      G_L2_MULT:     bus = IMAGE_W'(l2_mult);
      G_HEAD_BIAS:   bus = IMAGE_W'(head_bias);
      G_HEAD_MULT:   bus = IMAGE_W'(head_mult);
      default:       bus = IMAGE_W'(out_qthr);
    endcase
    return 48'(bus >> (width * index)) & width_mask(array);
  endfunction

  // Take the expected values of the order constants from the model's present state
  function automatic void order_baseline();
    for (int c = 0; c < ORDER_CASES; c++) begin
      order_expected[0][c] = ref_model.get(1'b0, ORDER_GROUP[c], ORDER_INDEX[c]);
      order_expected[1][c] = ref_model.get(1'b1, ORDER_GROUP[c], ORDER_INDEX[c]);
    end
  endfunction

  // Keep the byte tasks of the order cases in a class, because Verilator inlines a module
  // task at every call and the order cases call them from about two hundred places
  class order_io;

    // One bank byte whose acknowledge must be as given
    static task automatic write(bit bank, int offset, bit [7:0] data, bit expected, string what);
      bit ack;
      bank_write(bank, offset, data, ack);
      if (ack !== expected)
        fail($sformatf("%s: byte at %04h of bank %0d %s, expected %s", what, offset, bank,
                       ack ? "taken" : "refused", expected ? "taken" : "refused"));
      if (expected) order_taken++;
      else order_refused++;
    endtask

    // Bytes from one position to another of an order constant, all taken or all refused
    static task automatic write_range(bit bank, int c, int from, int to, bit [47:0] value,
                                      bit expected, string what);
      int first = first_of(ORDER_GROUP[c], ORDER_INDEX[c]);
      for (int b = from; b <= to; b++) write(bank, first + b, value[8*b+:8], expected, what);
    endtask

    // A whole order constant written in order, which must commit
    static task automatic write_whole(bit bank, int c, bit [47:0] value, string what);
      write_range(bank, c, 0, bytes_of(ORDER_GROUP[c]) - 1, value, 1'b1, what);
      order_expected[bank][c] = value & width_mask(ORDER_GROUP[c]);
    endtask

    // Read an order constant back byte by byte and compare it with the expected value and the model
    static task automatic readback(bit bank, int c, string what);
      int array = ORDER_GROUP[c];
      int first = first_of(array, ORDER_INDEX[c]);
      bit [47:0] expected = order_expected[bank][c];
      if (ref_model.get(bank, array, ORDER_INDEX[c]) !== expected)
        fail($sformatf("%s: model holds %012h for %s in bank %0d, the case expects %012h", what,
                       ref_model.get(bank, array, ORDER_INDEX[c]), case_name(c), bank, expected));
      for (int b = 0; b < bytes_of(array); b++) begin
        bit [7:0] data;
        bank_read(bank, first + b, data);
        if (data !== expected[8*b+:8])
          fail($sformatf("%s: byte %0d of %s in bank %0d reads %02h, expected %02h", what, b,
                         case_name(c), bank, data, expected[8*b+:8]));
      end
    endtask

  endclass

  // Compare every order constant of the active bank on its section bus, once all readers serve it
  task automatic order_check_buses(string what);
    bit bank = ref_model.active_bank;
    for (int c = 0; c < ORDER_CASES; c++) begin
      bit [47:0] seen = bus_field(ORDER_GROUP[c], ORDER_INDEX[c]);
      if (seen !== order_expected[bank][c])
        fail($sformatf("%s: %s of bank %0d on its bus %012h, expected %012h", what, case_name(c),
                       bank, seen, order_expected[bank][c]));
    end
  endtask

  // Swap, and wait for the first cycle in which the new inactive bank takes bytes again
  task automatic order_swap(output longint at);
    arm(1'b1);
    swap(at);
    wait_cycle(at + BLOCK_CYCLES - 2);
  endtask

  // Random value of an order constant, bits above its width included
  function automatic bit [47:0] order_value();
    return 48'({$urandom, $urandom});
  endfunction

  // Order cases in the inactive bank without a swap
  task automatic order_in_bank(int c);
    bit target = !ref_model.active_bank;
    int array = ORDER_GROUP[c];
    int index = ORDER_INDEX[c];
    int first = first_of(array, index);
    int bytes = bytes_of(array);
    int other = (c + 5) % ORDER_CASES;
    bit [47:0] value;
    string name = case_name(c);

    // Write in order, every byte taken
    order_io::write_whole(target, c, order_value(), {name, " in order"});
    order_io::readback(target, c, {name, " in order"});

    // Write the last byte alone after a whole constant
    order_io::write_range(target, c, bytes - 1, bytes - 1, ~order_expected[target][c], 1'b0,
                          {name, " last byte alone"});

    // Skip a lower byte, after a taken byte below that is unused or of another constant
    begin
      int below_group;
      int below_index;
      if (bank_map::locate(first - 1, below_group, below_index)) begin
        int below_first = first_of(below_group, below_index);
        bit [47:0] below_value = order_value();
        for (int b = 0; b < bytes_of(below_group); b++) begin
          order_io::write(target, below_first + b, below_value[8*b+:8], 1'b1,
                          {name, " constant below"});
        end
        for (int k = 0; k < ORDER_CASES; k++) begin
          if (ORDER_GROUP[k] == below_group && ORDER_INDEX[k] == below_index)
            order_expected[target][k] = below_value & width_mask(below_group);
        end
      end else begin
        order_io::write(target, first - 1, 8'($urandom), 1'b1, {name, " unused offset below"});
      end
      value = order_value();
      order_io::write_range(target, c, 1, 1, value, 1'b0, {name, " byte 1 after the byte below"});
      if (bytes > 2) begin
        order_io::write_range(target, c, 0, 0, value, 1'b1, {name, " byte 0 before a skip"});
        order_io::write_range(target, c, 2, 2, value, 1'b0, {name, " byte 2 with byte 1 skipped"});
        order_io::write_range(target, c, 1, bytes - 1, value, 1'b0, {name, " bytes after a skip"});
      end
    end
    order_io::readback(target, c, {name, " skipped lower byte"});

    // Put a byte of another constant, an unused offset or a one-byte weight between two bytes
    for (int kind = 0; kind < 3; kind++) begin
      int split = (kind == 0 || bytes == 2) ? 1 : bytes - 1 - kind % (bytes - 1);
      value = order_value();
      order_io::write_range(target, c, 0, split - 1, value, 1'b1,
                            {name, " bytes before another write"});
      if (kind == 0)
        order_io::write_range(target, other, 0, 0, order_value(), 1'b1,
                              {name, " byte 0 of another constant"});
      else if (kind == 1)
        order_io::write(target, UNUSED_OFFSET[c % 3], 8'($urandom), 1'b1, {name, " unused offset"});
      else
        order_io::write(target, first_of(G_L1W, 300 + c), 8'($urandom), 1'b1,
                        {name, " one-byte constant"});
      order_io::write_range(target, c, split, bytes - 1, value, 1'b0,
                            {name, " bytes after another write"});
      if (kind == 0)
        order_io::write_range(target, other, 1, 1, value, 1'b0,
                              {name, " byte 1 of the other constant"});
      order_io::readback(target, c, {name, " interrupted"});
    end

    // Write the same offsets in the other bank between two bytes
    value = order_value();
    order_io::write_range(target, c, 0, 0, value, 1'b1, {name, " byte 0 before the other bank"});
    order_io::write_range(!target, c, 0, 0, value, 1'b0, {name, " byte 0 in the active bank"});
    order_io::write_range(target, c, 1, bytes - 1, value, 1'b0,
                          {name, " bytes after the other bank"});
    order_io::write_range(target, c, 0, 0, value, 1'b1, {name, " byte 0 again"});
    order_io::write_range(!target, c, 1, 1, value, 1'b0, {name, " byte 1 in the active bank"});
    order_io::write_range(target, c, 1, 1, value, 1'b0, {name, " byte 1 after the other bank"});
    order_io::readback(target, c, {name, " other bank between"});

    // Refuse a lower byte while armed over filled lanes, then write the last byte disarmed
    value = order_value();
    if (bytes == 2)
      order_io::write_range(target, other, 0, 0, ~value, 1'b1, {name, " lane filled by another"});
    else
      order_io::write_range(target, c, 0, bytes - 3, value, 1'b1, {name, " bytes before the arm"});
    arm(1'b1);
    order_io::write_range(target, c, bytes - 2, bytes - 2, value, 1'b0,
                          {name, " byte refused while armed"});
    arm(1'b0);
    order_io::write_range(target, c, bytes - 1, bytes - 1, value, 1'b0,
                          {name, " last byte after the disarm"});
    order_io::readback(target, c, {name, " armed lower byte"});

    // Read both banks between the bytes
    value = order_value();
    for (int b = 0; b < bytes; b++) begin
      bit [7:0] data;
      order_io::write_range(target, c, b, b, value, 1'b1, {name, " byte with reads between"});
      bank_read(target, first + b, data);
      if (b < bytes - 1 && data !== order_expected[target][c][8*b+:8])
        fail($sformatf("%s: byte %0d reads %02h before the last byte, expected %02h", name, b, data,
                       order_expected[target][c][8*b+:8]));
      bank_read(!target, first + b + 1, data);
    end
    order_expected[target][c] = value & width_mask(array);
    order_io::readback(target, c, {name, " reads between"});

    // Start over from byte 0 and write the constant whole
    value = order_value();
    order_io::write_range(target, c, 0, 0, ~value, 1'b1, {name, " byte 0 started over"});
    order_io::write_whole(target, c, value, {name, " whole again"});
    order_io::readback(target, c, {name, " whole again"});
  endtask

  // Write whole records in order, and a one-byte shift after a refused byte
  task automatic order_records();
    bit target = !ref_model.active_bank;
    for (int r = 0; r < RECORDS; r++) begin
      int bias = RECORD_CASE[r];
      int mult = bias + 1;
      int first = first_of(ORDER_GROUP[bias], ORDER_INDEX[bias]);
      bit [47:0] value = order_value();
      string name = $sformatf("record at %04h", first);
      for (int b = 0; b < 5; b++) order_io::write(target, first + b, value[8*b+:8], 1'b1, name);
      order_expected[target][bias] = 48'(value[15:0]) & width_mask(ORDER_GROUP[bias]);
      order_expected[target][mult] = 48'(value[31:16]) & width_mask(ORDER_GROUP[mult]);
      if (ref_model.read(target, first + 4) !== (value[39:32] & 8'h1F))
        fail($sformatf("%s: shift not committed in the model", name));
      order_io::readback(target, bias, name);
      order_io::readback(target, mult, name);

      // Refuse multiplier byte 1 after bias byte 1, then take the one-byte shift
      value = order_value();
      order_io::write(target, first, value[7:0], 1'b1, {name, " bias byte 0"});
      order_io::write(target, first + 1, value[15:8], 1'b1, {name, " bias byte 1"});
      order_io::write(target, first + 3, value[31:24], 1'b0,
                      {name, " multiplier byte 1 after the bias"});
      order_io::write(target, first + 4, value[39:32], 1'b1, {name, " shift after a refused byte"});
      order_expected[target][bias] = 48'(value[15:0]) & width_mask(ORDER_GROUP[bias]);
      order_io::readback(target, bias, name);
      order_io::readback(target, mult, name);
    end
  endtask

  // Refuse a lower byte in the active bank, and the later bytes once a swap made it inactive
  task automatic order_active(int c);
    longint at;
    bit bank = ref_model.active_bank;
    bit [47:0] value = order_value();
    string name = case_name(c);
    order_io::write_range(bank, c, 0, 0, value, 1'b0, {name, " byte 0 in the active bank"});
    order_swap(at);
    order_check_buses({name, " active case"});
    order_io::write_range(bank, c, 1, bytes_of(ORDER_GROUP[c]) - 1, value, 1'b0,
                          {name, " bytes after the swap"});
    order_io::readback(bank, c, {name, " active bank lower byte"});
    order_io::write_whole(bank, c, order_value(), {name, " whole after the swap"});
    order_io::readback(bank, c, {name, " whole after the swap"});
  endtask

  // Refuse a lower byte inside the blocked window, and the last byte after it
  task automatic order_blocked(int c);
    longint at;
    bit bank;
    bit [47:0] value = order_value();
    string name = case_name(c);
    int bytes = bytes_of(ORDER_GROUP[c]);
    arm(1'b1);
    swap(at);
    bank = !ref_model.active_bank;
    wait_cycle(at + 20 + 7 * c);
    if (bytes > 2)
      order_io::write_range(bank, c, 0, 0, value, 1'b0, {name, " byte 0 in the window"});
    order_io::write_range(bank, c, bytes - 2, bytes - 2, value, 1'b0,
                          {name, " lower byte in the window"});
    wait_cycle(at + BLOCK_CYCLES - 2);
    order_check_buses({name, " blocked case"});
    order_io::write_range(bank, c, bytes - 1, bytes - 1, value, 1'b0,
                          {name, " last byte after the window"});
    order_io::readback(bank, c, {name, " lower byte in the window"});
    order_io::write_whole(bank, c, order_value(), {name, " whole after the window"});
    order_io::readback(bank, c, {name, " whole after the window"});
  endtask

  // Reset between two bytes, with the later byte in the first cycle after reset or later
  task automatic order_reset(int c);
    bit ack;
    bit [7:0] data;
    bit [47:0] value = order_value();
    string name = case_name(c);
    int first = first_of(ORDER_GROUP[c], ORDER_INDEX[c]);
    order_io::write_range(!ref_model.active_bank, c, 0, 0, value, 1'b1,
                          {name, " byte 0 before reset"});
    @(negedge clk);
    rst_tree = 3'b111;
    repeat (3) @(negedge clk);
    rst_tree = 3'b000;
    order_baseline();
    repeat (c % 3) @(negedge clk);
    access_now(1'b1, int'(`AA_BANK_B_BASE) + first + 1, value[15:8], ack, data);
    if (ack) fail($sformatf("%s: byte 1 taken after a reset", name));
    order_refused++;
    order_io::readback(1'b1, c, {name, " reset between bytes"});
    order_io::write_whole(1'b1, c, order_value(), {name, " whole after reset"});
    order_io::readback(1'b1, c, {name, " whole after reset"});
  endtask

  // Refuse bytes around and inside a pass, which must publish with FRESH set
  task automatic order_crc();
    bit ack;
    bit [7:0] data;
    bit target = !ref_model.active_bank;
    int base = target ? 'hA000 : 'h8000;
    int first = first_of(G_THR, 20);
    $display("[%0d] order crc: refused bytes around a pass over bank %0d", cycle, target);

    // Clear FRESH with a taken byte, so that only a clean pass can set it again
    wait_walker(!target, 200);
    order_io::write(target, first_of(G_L1W, 500), 8'($urandom), 1'b1,
                    "order crc: byte before the pass");
    if (fresh_port(target) !== 1'b0) fail("order crc: FRESH set after a taken byte");

    // Refuse bytes at edge F - 1, inside the pass and at the publishing edge
    wait_walker(!target, OFFSET_LAST);
    access_now(1'b1, base + first + 2, 8'h01, ack, data);
    if (ack) fail("order crc: last byte alone taken at edge F - 1");
    order_refused++;
    wait_walker(target, 900);
    order_io::write(target, first + 1, 8'h22, 1'b0, "order crc: byte 1 alone inside the pass");
    order_io::write(!target, first, 8'h33, 1'b0,
                    "order crc: byte 0 in the active bank inside the pass");
    order_io::write(target, first + 2, 8'h03, 1'b0,
                    "order crc: byte 2 after a refused byte inside the pass");
    wait_walker(!target, 1);
    access_now(1'b1, base + first + 1, 8'h44, ack, data);
    if (ack) fail("order crc: byte 1 alone taken at the publishing edge");
    order_refused++;
    repeat (2) @(negedge clk);
    if (fresh_port(target) !== 1'b1 || crc_port(target) !== ref_model.image_crc(target))
      fail($sformatf("order crc: CRC %08h FRESH %0d after refused bytes, image CRC %08h",
                     crc_port(target), fresh_port(target), ref_model.image_crc(target)));
    else
      $display("[%0d] order crc: pass with refused bytes published CRC %08h", cycle,
               crc_port(target));

    // Refuse more bytes with FRESH set
    order_io::write(target, first + 2, 8'h05, 1'b0, "order crc: last byte alone with FRESH set");
    order_io::write(target, first + 1, 8'h06, 1'b0, "order crc: byte 1 alone with FRESH set");
    if (fresh_port(target) !== 1'b1) fail("order crc: a refused byte cleared FRESH");
  endtask

  // Flip masks that spread the bits of a register over the three copies
  localparam bit [63:0] SPREAD_MASK[3] = '{
      64'h9249249249249249,
      64'h2492492492492492,
      64'h4924924924924924
  };

  // Flip copies of the register that follows the constant in progress, and reset one tree
  task automatic order_upsets();
    bit target = !ref_model.active_bank;
    bit [47:0] value;
    $display("[%0d] order upsets: chain register copies flipped between bytes, width %0d", cycle,
             $bits(u_dut.u_chain_reg.u_copy0.value_reg));
    upset_allowed = 1'b1;

    // Flip every bit of copy 0 in the middle of a neighbor row
    value = order_value();
    order_io::write_range(target, 3, 0, 2, value, 1'b1, "chain upset: row bytes before");
    @(negedge clk);
    force u_dut.u_chain_reg.u_copy0.value_reg = ~u_dut.u_chain_reg.u_copy0.value_reg;
    release u_dut.u_chain_reg.u_copy0.value_reg;
    mark_injection();
    @(negedge clk);
    if (u_dut.u_chain_reg.u_copy0.value_reg !== u_dut.u_chain_reg.u_copy1.value_reg ||
        u_dut.u_chain_reg.u_copy2.value_reg !== u_dut.u_chain_reg.u_copy1.value_reg)
      fail("chain copy not repaired after one cycle");
    expect_upsets(1, 1, "chain copy 0 in a neighbor row");
    order_io::write_range(target, 3, 3, 5, value, 1'b1, "chain upset: row bytes after");
    order_expected[target][3] = value & width_mask(G_NBR);
    order_io::readback(target, 3, "chain upset in a neighbor row");

    // Flip each bit in one of the three copies between the bytes of a gain
    value = order_value();
    order_io::write_range(target, 0, 0, 0, value, 1'b1, "chain upset: gain byte 0");
    @(negedge clk);
    /* verilator lint_off WIDTH */
    force u_dut.u_chain_reg.u_copy0.value_reg =
        u_dut.u_chain_reg.u_copy0.value_reg ^ SPREAD_MASK[0];
    force u_dut.u_chain_reg.u_copy1.value_reg =
        u_dut.u_chain_reg.u_copy1.value_reg ^ SPREAD_MASK[1];
    force u_dut.u_chain_reg.u_copy2.value_reg =
        u_dut.u_chain_reg.u_copy2.value_reg ^ SPREAD_MASK[2];
    /* verilator lint_on WIDTH */
    release u_dut.u_chain_reg.u_copy0.value_reg;
    release u_dut.u_chain_reg.u_copy1.value_reg;
    release u_dut.u_chain_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "chain bits spread over the three copies in a gain");
    order_io::write_range(target, 0, 1, 1, value, 1'b1, "chain upset: gain byte 1");
    order_expected[target][0] = value & width_mask(G_GAIN);
    order_io::readback(target, 0, "chain upset in a gain");

    // Flip a copy after a refused byte, which must not let the later bytes through
    value = order_value();
    arm(1'b1);
    order_io::write_range(target, 1, 0, 0, value, 1'b0,
                          "chain upset: threshold byte 0 while armed");
    arm(1'b0);
    @(negedge clk);
    force u_dut.u_chain_reg.u_copy2.value_reg = ~u_dut.u_chain_reg.u_copy2.value_reg;
    release u_dut.u_chain_reg.u_copy2.value_reg;
    mark_injection();
    expect_upsets(1, 1, "chain copy 2 after a refused byte");
    order_io::write_range(target, 1, 1, 2, value, 1'b0,
                          "chain upset: threshold bytes after a refused byte");
    order_io::readback(target, 1, "chain upset after a refused byte");

    // Flip a copy in the cycle that judges the next byte, which that byte overwrites
    value = order_value();
    order_io::write_range(target, 1, 0, 0, value, 1'b1, "chain upset: threshold byte 0");
    fork
      order_io::write_range(target, 1, 1, 1, value, 1'b1,
                            "chain upset: threshold byte 1 judged with a flip");
      begin
        @(negedge clk);
        @(negedge clk);
        force u_dut.u_chain_reg.u_copy1.value_reg = ~u_dut.u_chain_reg.u_copy1.value_reg;
        release u_dut.u_chain_reg.u_copy1.value_reg;
      end
    join
    expect_upsets(0, 1, "chain copy 1 in the judge cycle");
    order_io::write_range(target, 1, 2, 2, value, 1'b1, "chain upset: threshold byte 2");
    order_expected[target][1] = value & width_mask(G_THR);
    order_io::readback(target, 1, "chain upset in the judge cycle");

    // Reset one tree alone between two bytes
    value = order_value();
    order_io::write_range(target, 7, 0, 0, value, 1'b1, "tree reset: multiplier byte 0");
    @(negedge clk);
    rst_tree = 3'b100;
    repeat (2) @(negedge clk);
    rst_tree = 3'b000;
    expect_upsets(2, 2, "reset of tree 2 between two bytes");
    order_io::write_range(target, 7, 1, 1, value, 1'b1, "tree reset: multiplier byte 1");
    order_expected[target][7] = value & width_mask(G_L1_MULT);
    order_io::readback(target, 7, "reset of one tree between two bytes");
    upset_allowed = 1'b0;
  endtask

  // Bytes of multi-byte constants in order and out of it, in both banks
  task automatic test_order();
    longint at;
    $display("[%0d] order: bytes of %0d multi-byte constants in and out of order", cycle,
             ORDER_CASES);
    order_baseline();
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < ORDER_CASES; c++) order_in_bank(c);
      order_records();
      $display("[%0d] order: cases in bank %0d done, %0d bytes taken, %0d refused", cycle,
               !ref_model.active_bank, order_taken, order_refused);
      order_swap(at);
      order_check_buses("order cases");
    end

    $display("[%0d] order: lower bytes refused in the active bank and inside the blocked window",
             cycle);
    for (int c = 0; c < ORDER_CASES; c++) begin
      order_active(c);
      order_blocked(c);
    end

    $display("[%0d] order: reset between two bytes", cycle);
    for (int c = 0; c < ORDER_CASES; c++) order_reset(c);
    order_crc();
    order_upsets();
    order_swap(at);
    order_check_buses("order upsets");
    $display("[%0d] order: %0d bytes taken, %0d refused, %0d refused by order in the model", cycle,
             order_taken, order_refused, ref_model.order_refusals);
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
    reset_edge = -1;
    walk_from = 0;
    first_walk_edge = -1;
    fresh_rise = '{-1, -1};
    fresh_seen = '{1'b0, 1'b0};
    crc_checks = 0;
    order_taken = 0;
    order_refused = 0;
    backdoor_busy = 1'b0;
    relock_next = 1'b0;
    relock_cycle = -1;
    relock_index = -1;
    flushed_from = 0;
    relock_skips = 0;
    flushed_skips = 0;
    rst_tree = 3'b111;
    xs_cmd_swap = 1'b0;
    wts_req = 1'b0;
    wts_we = 1'b0;
    wts_addr = '0;
    wts_wdata = '0;
    ctl_arm_set = 1'b0;
    ctl_arm_clr = 1'b0;
    ref_model.reset();
    invalidate_images();
    $display("[%0d] wts bench: reset", cycle);
    repeat (6) @(negedge clk);
    rst_tree = 3'b000;
    repeat (8) @(negedge clk);
    checking = 1'b1;

    test_crc_reset();
    test_defaults();
    test_port_load();
    test_crc_commits();
    test_crc_bound();
    test_crc_slip();
    test_readback();
    test_refusals();
    test_swaps();
    test_order();
    test_backdoor();
    test_relocks();
    test_upsets();
    test_resets();
    test_crc_swap();
    test_crc_upsets();
    test_crc_reset_mid();
    test_crc_random();
    test_crc_spoil_rounds();

    repeat (4) @(negedge clk);
    $display(
        "[%0d] wts bench: %0d answers, %0d bus checks, %0d relock cycles skipped, %0d bus checks of flushed crossings skipped, %0d upset pulses",
        cycle, dones, bus_checks, relock_skips, flushed_skips, upset_pulses);
    $display("[%0d] wts bench: %0d CRC checks, %0d walker reads, %0d passes published, %0d spoiled",
             cycle, crc_checks, ref_model.walker_reads, ref_model.published, ref_model.spoiled);
    if (errors != 0) $fatal(1, "FAIL: wts bench, %0d errors", errors);
    $display("PASS: wts bench");
    $finish;
  end

endmodule
