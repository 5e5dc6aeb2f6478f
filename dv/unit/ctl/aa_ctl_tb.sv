// Control unit and output packing bench
`include "aa_defines.vh"
`include "aa_chk_pkg.svh"

module aa_ctl_tb;

  import aa_ctl_ref_pkg::*;

  localparam int PERIOD = 10;
  localparam int HALF = 100;
  // The stimulus takes about 2.3 million cycles, nearly all of them in I2C bytes at the
  // shortest bus timing, and the watchdog allows half as many again
  localparam int WATCHDOG_CYCLES = 3_400_000;
  localparam int COMMIT_CYCLES = `AA_I2C_COMMIT;
  localparam int FILL_CYCLE = 128;
  localparam bit [6:0] DEVICE = 7'h2C;
  localparam bit [7:0] FCMD_NOP = 8'h80;
  localparam int SNAPSHOT_LOW = 'hF0;
  localparam int SNAPSHOT_STEP = 300;
  localparam int UPSET_COUNT_CYCLES = 6;
  localparam int REGISTER_MAP_BYTES = 'h90;

  // Control-space read fetch, in edges after the acknowledge SCL rise is first sampled
  localparam int FETCH_EDGE = 34;
  localparam int CRC_CHURN_GAP = 40;

  // Fast-command words with odd parity, and two bad ones
  localparam bit [7:0] FCMD_BC0 = 8'h01;
  localparam bit [7:0] FCMD_RESYNC = 8'h02;
  localparam bit [7:0] FCMD_LINK_RESET = 8'h04;
  localparam bit [7:0] FCMD_BC0_RESYNC = 8'h83;
  localparam bit [7:0] FCMD_BAD_PARITY = 8'h00;
  localparam bit [7:0] FCMD_BAD_RESYNC = 8'h82;
  localparam bit [7:0] FCMD_RESERVED = 8'h10;
  localparam bit [7:0] FCMD_SWAP = 8'h08;

  typedef struct {
    int addr;
    bit [7:0] data;
    int cycle;
  } commit_t;

  // Clock and cycle count
  logic clk = 1'b0;
  int   cyc = 0;
  int   errors = 0;

  always #(PERIOD / 2) clk = ~clk;

  initial begin
    forever begin
      @(posedge clk);
      cyc++;
    end
  end

  // Stimulus
  logic rst = 1'b1;

  // The bench drives the reset trees directly, so the checkers see rst itself
  always_comb aa_chk_pkg::tb_reset = rst;
  logic s_strobe = 1'b0;
  logic [`AA_FCMD_W-1:0] s_fcmd = FCMD_NOP;
  logic scl_low = 1'b0;
  logic sda_low = 1'b0;
  logic [`AA_NUM_LINKS-1:0] rx_link_err = '0;
  logic [`AA_NUM_LINKS-1:0] rx_misaligned = '0;
  logic [`AA_DELAYS_W-1:0] rx_offset = '0;
  logic rx_upset = 1'b0;
  logic wts_done = 1'b0;
  logic wts_ack = 1'b0;
  logic [7:0] wts_rdata = '0;
  logic wts_armed = 1'b0;
  logic wts_active_bank = 1'b0;
  logic wts_blocked = 1'b0;
  logic wts_unarmed_swap = 1'b0;
  logic wts_refused = 1'b0;
  logic wts_swapped = 1'b0;
  logic wts_upset = 1'b0;
  logic out_evt_valid_in = 1'b0;
  logic [1:0] out_evt_crossing_in = '0;
  logic [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters_in = '0;
  logic [`AA_PIPE_UNITS-1:0] pipe_upset_in = '0;
  logic [`AA_CRC_W-1:0] wts_crc_a = '0;
  logic [`AA_CRC_W-1:0] wts_crc_b = '0;
  logic wts_fresh_a = 1'b0;
  logic wts_fresh_b = 1'b0;

  // Output-packing stimulus
  logic [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy = '0;
  logic [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality = '0;
  logic [`AA_NUM_CLUS-1:0] exp_valid = '0;
  logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags = '0;
  logic [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_du = '0;
  logic [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_dv = '0;
  logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u = '0;
  logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v = '0;
  logic [`AA_NUM_CLUS-1:0] sb_link_err = '0;
  logic [`AA_BC_W-1:0] sb_bc = '0;
  logic [`AA_XST_W-1:0] sb_status = '0;
  logic [`AA_QUAL_W-1:0] out_qthr = '0;
  logic out_bank = 1'b0;

  // Open-drain bus
  wire i2c_scl;
  wire i2c_sda;
  wire i2c_sda_oe;

  assign i2c_scl = !scl_low;
  assign i2c_sda = !(sda_low || i2c_sda_oe);

  // Observed outputs
  wire [`AA_PHASE_W-1:0] phase;
  wire [3*`AA_PHASE_W-1:0] phase_copy;
  wire locked;
  wire [2:0] locked_copy;
  wire [2:0] late_slot_copy;
  wire fill_done;
  wire [`AA_BC_W-1:0] xs_bc;
  wire xs_bc_synced;
  wire xs_cmd_bc0;
  wire xs_cmd_resync;
  wire xs_cmd_link_reset;
  wire xs_cmd_swap;
  wire [`AA_DELAYS_W-1:0] cfg_link_delay;
  wire [`AA_NUM_LINKS-1:0] cfg_link_mask;
  wire cfg_tp_enable;
  wire [`AA_NUM_LINKS-1:0] cfg_tp_links;
  wire [`AA_TP_CELLS_W-1:0] cfg_tp_cells;
  wire wts_req;
  wire wts_we;
  wire [`AA_REG_ADDR_W-1:0] wts_addr;
  wire [7:0] wts_wdata;
  wire ctl_arm_set;
  wire ctl_arm_clr;
  wire [`AA_OUT_W-1:0] m_data;
  wire m_valid;
  wire out_evt_valid;
  wire [1:0] out_evt_crossing;
  wire [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters;

  aa_ctl #(
      .I2C_ADDR(DEVICE)
  ) u_dut (
      .clk              (clk),
      .rst_tree         ({3{rst}}),
      .s_strobe         (s_strobe),
      .s_fcmd           (s_fcmd),
      .i2c_scl          (i2c_scl),
      .i2c_sda          (i2c_sda),
      .i2c_sda_oe       (i2c_sda_oe),
      .phase            (phase),
      .phase_copy       (phase_copy),
      .locked_copy      (locked_copy),
      .late_slot_copy   (late_slot_copy),
      .fill_done        (fill_done),
      .xs_bc            (xs_bc),
      .xs_bc_synced     (xs_bc_synced),
      .xs_cmd_bc0       (xs_cmd_bc0),
      .xs_cmd_resync    (xs_cmd_resync),
      .xs_cmd_link_reset(xs_cmd_link_reset),
      .xs_cmd_swap      (xs_cmd_swap),
      .cfg_link_delay   (cfg_link_delay),
      .cfg_link_mask    (cfg_link_mask),
      .cfg_tp_enable    (cfg_tp_enable),
      .cfg_tp_links     (cfg_tp_links),
      .cfg_tp_cells     (cfg_tp_cells),
      .rx_link_err      (rx_link_err),
      .rx_misaligned    (rx_misaligned),
      .rx_offset        (rx_offset),
      .rx_upset         (rx_upset),
      .wts_req          (wts_req),
      .wts_we           (wts_we),
      .wts_addr         (wts_addr),
      .wts_wdata        (wts_wdata),
      .wts_done         (wts_done),
      .wts_ack          (wts_ack),
      .wts_rdata        (wts_rdata),
      .ctl_arm_set      (ctl_arm_set),
      .ctl_arm_clr      (ctl_arm_clr),
      .wts_armed        (wts_armed),
      .wts_active_bank  (wts_active_bank),
      .wts_blocked      (wts_blocked),
      .wts_unarmed_swap (wts_unarmed_swap),
      .wts_refused      (wts_refused),
      .wts_swapped      (wts_swapped),
      .wts_upset        (wts_upset),
      .wts_crc_a        (wts_crc_a),
      .wts_crc_b        (wts_crc_b),
      .wts_fresh_a      (wts_fresh_a),
      .wts_fresh_b      (wts_fresh_b),
      .out_evt_valid    (out_evt_valid_in),
      .out_evt_crossing (out_evt_crossing_in),
      .out_evt_clusters (out_evt_clusters_in),
      .pipe_upset       (pipe_upset_in)
  );

  aa_out u_out (
      .clk             (clk),
      .rst_tree        ({3{rst}}),
      .phase           (phase),
      .phase_copy      (phase_copy),
      .locked_copy     (locked_copy),
      .late_slot_copy  (late_slot_copy),
      .fill_done       (fill_done),
      .exp_energy      (exp_energy),
      .exp_quality     (exp_quality),
      .exp_valid       (exp_valid),
      .exp_flags       (exp_flags),
      .exp_du          (exp_du),
      .exp_dv          (exp_dv),
      .sb_u            (sb_u),
      .sb_v            (sb_v),
      .sb_link_err     (sb_link_err),
      .sb_bc           (sb_bc),
      .sb_status       (sb_status),
      .out_qthr        (out_qthr),
      .out_bank        (out_bank),
      .m_data          (m_data),
      .m_valid         (m_valid),
      .out_evt_valid   (out_evt_valid),
      .out_evt_crossing(out_evt_crossing),
      .out_evt_clusters(out_evt_clusters)
  );

  assign locked = (locked_copy[0] & locked_copy[1]) | (locked_copy[1] & locked_copy[2]) |
                  (locked_copy[0] & locked_copy[2]);

  // Reference model and the bench's crossing grid

  aa_ctl_ref ref_model = new();

  int origin = 0;
  int lock_cycle = -1;
  int crossings = 0;
  int checked_cycles = 0;
  decision_t last_decision = '{default: 1'b0};
  commit_t pending[$];
  int arm_set_count = 0;
  int arm_clr_count = 0;
  int arm_set_expected = 0;
  int arm_clr_expected = 0;

  function automatic int phase_of(int c);
    int d;
    d = (c - origin) % `AA_CYCLES;
    if (d < 0) d += `AA_CYCLES;
    return d;
  endfunction

  // A mutant run stops at the first error, because one failing check decides it
  bit stop_at_first_error = $test$plusargs("stop_at_first_error");

  task automatic fail(string what);
    errors++;
    $display("[%0d] ERROR %s", cyc, what);
    if (stop_at_first_error) $fatal(1, "FAIL: stopped at the first error");
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endtask

  // CRC results as the stand-in store drove them in the last fetch cycle
  bit [31:0] fetched_crc[2] = '{32'd0, 32'd0};
  bit fetched_fresh[2] = '{1'b0, 1'b0};

  function automatic wts_status_t wts_status();
    wts_status_t status;
    status.armed = wts_armed;
    status.active_bank = wts_active_bank;
    status.blocked = wts_blocked;
    status.crc = fetched_crc;
    status.fresh = fetched_fresh;
    return status;
  endfunction

  // Expected read of one byte at the moment the target loads it
  function automatic bit [7:0] expected_read(int addr);
    return ref_model.read(addr, wts_status(), rx_misaligned, rx_offset);
  endfunction

  // Apply a committed control-space byte to the model
  function automatic void commit_write(int addr, bit [7:0] data);
    void'(ref_model.write(addr, data));
    if (ref_model.arm_set) arm_set_expected++;
    if (ref_model.arm_clear) arm_clr_expected++;
  endfunction

  // Check the cycle just ended, then take its inputs
  always @(negedge clk) begin
    int c;
    int fill_expected;
    bit [35:0] delays;
    c = cyc;
    if (rst) begin
      origin = c + 1;
      lock_cycle = -1;
      last_decision = '{default: 1'b0};
      pending.delete();
      ref_model.reset();
      if (i2c_sda_oe !== 1'b0) fail("SDA driven during reset");
      if (m_valid !== 1'b0 || m_data !== '0) fail("output port not quiet during reset");
    end else begin
      checked_cycles++;

      // Phase, lock and fill
      if (int'(phase) != ref_model.phase)
        fail($sformatf("phase %0d, expected %0d", phase, ref_model.phase));
      if (lock_cycle < 0 || c == lock_cycle) begin
        if (locked !== 1'b0) fail("locked before the first strobe was taken");
      end else if (c >= lock_cycle + 2 && locked !== 1'b1) begin
        fail("not locked one cycle after the phase locked");
      end
      fill_expected = ref_model.fill_expect();
      if (fill_expected != FILL_EITHER && fill_done !== 1'(fill_expected))
        fail($sformatf("fill_done %0d, expected %0d", fill_done, fill_expected));

      // Commands and crossing fields in the cycle after a crossing starts
      if ({xs_cmd_swap, xs_cmd_link_reset, xs_cmd_resync, xs_cmd_bc0} !==
          {last_decision.swap, last_decision.link_reset, last_decision.resync, last_decision.bc0})
        fail($sformatf(
             "commands %b, expected %b",
             {
               xs_cmd_swap, xs_cmd_link_reset, xs_cmd_resync, xs_cmd_bc0
             },
             {
               last_decision.swap, last_decision.link_reset, last_decision.resync, last_decision.bc0
             }
             ));
      if (last_decision.start) begin
        crossings++;
        if (xs_bc !== 12'(ref_model.bc))
          fail($sformatf("BC %0d, expected %0d", xs_bc, ref_model.bc));
        if (xs_bc_synced !== ref_model.bc_synced) fail("BC synchronized flag wrong");
      end

      // Configuration outputs follow the committed writes
      foreach (ref_model.link_delay[i]) delays[3*i+:3] = ref_model.link_delay[i];
      if (cfg_link_delay !== delays) fail("LINK_DELAY output differs");
      if (cfg_link_mask !== ref_model.link_mask) fail("LINK_MASK output differs");
      if (cfg_tp_links !== ref_model.tp_links) fail("TP_LINKS output differs");
      if (cfg_tp_cells !== ref_model.tp_cells) fail("TP_CELLS output differs");
      if (cfg_tp_enable !== ref_model.tp_enable) fail("TP_EN output differs");
      if (ctl_arm_set) arm_set_count++;
      if (ctl_arm_clr) arm_clr_count++;

      // Events from the other units
      ref_model.link_errors(rx_link_err);
      if (wts_unarmed_swap) ref_model.wts_unarmed_swap();
      if (wts_refused) ref_model.wts_refused();
      if (wts_swapped) ref_model.wts_swapped();
      if (out_evt_valid_in) ref_model.out_event(out_evt_crossing_in, out_evt_clusters_in);
      if (wts_upset) ref_model.upset(0);
      if (rx_upset || (|pipe_upset_in)) ref_model.upset(2);

      // Writes that commit at the next edge, after its events so that a clear wins
      while (pending.size() > 0 && pending[0].cycle <= c + 1) begin
        commit_write(pending[0].addr, pending[0].data);
        void'(pending.pop_front());
      end

      // Strobe and command word of this cycle
      begin
        bit was_locked;
        was_locked = ref_model.locked;
        last_decision = ref_model.cycle(s_strobe, s_fcmd);
        if (last_decision.moved) begin
          origin = c;
          if (!was_locked) lock_cycle = c;
        end
      end
    end
  end
  // Crossing strobes

  bit auto_strobe = 1'b0;
  bit skip_strobe = 1'b0;
  bit [7:0] next_fcmd = FCMD_NOP;
  bit manual_strobe = 1'b0;
  bit [7:0] manual_fcmd = FCMD_NOP;
  int strobe_at = -1;

  always @(posedge clk) begin
    #1;
    s_strobe = 1'b0;
    s_fcmd   = FCMD_NOP;
    if (cyc == strobe_at) begin
      s_strobe = 1'b1;
      s_fcmd   = manual_fcmd;
    end else if (manual_strobe) begin
      s_strobe = 1'b1;
      s_fcmd = manual_fcmd;
      manual_strobe = 1'b0;
    end else if (!rst && auto_strobe && lock_cycle >= 0 && phase_of(cyc) == 0) begin
      if (skip_strobe) begin
        skip_strobe = 1'b0;
      end else begin
        s_strobe  = 1'b1;
        s_fcmd    = next_fcmd;
        next_fcmd = FCMD_NOP;
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  // Wait until the given phase of the bench grid is the current cycle
  task automatic wait_phase(int p);
    do wait_cycles(1); while (phase_of(cyc) != p);
  endtask

  task automatic strobe_now(bit [7:0] word);
    manual_fcmd   = word;
    manual_strobe = 1'b1;
    wait_cycles(1);
  endtask

  task automatic send_fcmd(bit [7:0] word);
    next_fcmd = word;
    wait_phase(1);
  endtask

  // Banked store stand-in

  bit wts_refuse = 1'b0;
  int wts_latency = 3;
  int wts_requests = 0;
  int last_req_cycle = -1;
  bit last_req_we = 1'b0;
  bit [15:0] last_req_addr = '0;
  bit [7:0] last_req_data = '0;

  always @(negedge clk) begin
    if (!rst && wts_req) begin
      wts_requests++;
      last_req_cycle = cyc;
      last_req_we = wts_we;
      last_req_addr = wts_addr;
      last_req_data = wts_wdata;
      fork
        begin
          bit refuse;
          refuse = wts_we && wts_refuse;
          repeat (wts_latency) @(posedge clk);
          #1;
          wts_done = 1'b1;
          wts_ack = !refuse;
          wts_rdata = 8'h5A ^ last_req_addr[7:0];
          wts_refused = refuse;
          @(posedge clk);
          #1;
          wts_done = 1'b0;
          wts_ack = 1'b0;
          wts_refused = 1'b0;
        end
      join_none
    end
  end

  // CRC results of the stand-in store. They change at random while churn is on, and once
  // around the fetch of an armed read: a delta of -1 publishes one cycle before the fetch
  // cycle, 0 in it and 1 in the cycle after it.
  bit crc_churn = 1'b0;
  bit crc_publish_pending = 1'b0;
  int crc_publish_bank = 0;
  int crc_publish_delta = 0;
  int crc_publish_rise = -1;
  int crc_publications = 0;
  bit [31:0] crc_old[2];
  bit [31:0] crc_new[2];
  bit scl_sampled = 1'b1;
  int scl_rises = 0;
  int scl_rise_edge = -1000;

  function automatic void crc_publish(int bank);
    bit [31:0] value;
    value = $urandom;
    if (bank == 0) begin
      crc_old[0] = wts_crc_a;
      wts_crc_a = value;
      wts_fresh_a = !wts_fresh_a;
    end else begin
      crc_old[1] = wts_crc_b;
      wts_crc_b = value;
      wts_fresh_b = !wts_fresh_b;
    end
    crc_new[bank] = value;
    crc_publications++;
  endfunction

  always @(posedge clk) begin
    #1;

    // Number the edges at which SCL is first sampled high
    if (i2c_scl && !scl_sampled) begin
      scl_rises++;
      scl_rise_edge = cyc;
    end
    scl_sampled = i2c_scl;

    if (rst) begin
      wts_crc_a = '0;
      wts_crc_b = '0;
      wts_fresh_a = 1'b0;
      wts_fresh_b = 1'b0;
      crc_publish_rise = -1;
    end else begin
      if (crc_publish_rise == scl_rises &&
          cyc == scl_rise_edge + FETCH_EDGE - 1 + crc_publish_delta) begin
        crc_publish(crc_publish_bank);
        crc_publish_rise = -1;
      end else if (crc_churn && $urandom_range(CRC_CHURN_GAP - 1) == 0) begin
        crc_publish($urandom_range(1));
      end
    end
  end

  // Keep the store's CRC results of each fetch cycle for the reference
  always @(negedge clk) begin
    if (cyc == scl_rise_edge + FETCH_EDGE - 1) begin
      fetched_crc = '{wts_crc_a, wts_crc_b};
      fetched_fresh = '{wts_fresh_a, wts_fresh_b};
    end
  end

  // I2C controller

  int eighth_rise = -1;
  int bytes_out = 0;
  int data_pointer = 0;

  bit [7:0] read_expected[$];

  // Keep the bus and register tasks in a class. Verilator compiles a class task once, but
  // inlines a module task at every call, and the inlined I2C bytes took minutes to compile.
  class i2c;

    static task automatic start();
      if (scl_low) begin
        wait_cycles(HALF / 2);
        sda_low = 1'b0;
        wait_cycles(HALF / 2);
        scl_low = 1'b0;
        wait_cycles(HALF);
      end
      sda_low = 1'b1;
      wait_cycles(HALF);
      scl_low = 1'b1;
    endtask

    static task automatic stop();
      wait_cycles(HALF / 2);
      sda_low = 1'b1;
      wait_cycles(HALF / 2);
      scl_low = 1'b0;
      wait_cycles(HALF);
      sda_low = 1'b0;
      wait_cycles(HALF);
    endtask

    static task automatic bit_out(bit value);
      wait_cycles(HALF / 2);
      sda_low = !value;
      wait_cycles(HALF / 2);
      scl_low = 1'b0;
      eighth_rise = cyc;
      wait_cycles(HALF);
      scl_low = 1'b1;
    endtask

    static task automatic bit_in(output bit value);
      wait_cycles(HALF / 2);
      sda_low = 1'b0;
      wait_cycles(HALF / 2);
      scl_low = 1'b0;
      wait_cycles(HALF / 2);
      value = i2c_sda;
      wait_cycles(HALF / 2);
      scl_low = 1'b1;
    endtask

    // Send a byte; a control-space data byte is queued for the model at its commit
    static task automatic byte_out(bit [7:0] value, int commit_addr, output bit ack);
      bit level;
      for (int i = 7; i >= 1; i--) bit_out(value[i]);
      wait_cycles(HALF / 2);
      sda_low = !value[0];
      wait_cycles(HALF / 2);
      scl_low = 1'b0;
      eighth_rise = cyc;
      bytes_out++;
      if (commit_addr >= 0 && commit_addr < 'h8000)
        pending.push_back('{commit_addr, value, cyc + COMMIT_CYCLES + 1});
      wait_cycles(HALF);
      scl_low = 1'b1;
      bit_in(level);
      ack = !level;
    endtask

    static task automatic byte_in(bit ack, output bit [7:0] value);
      bit level;
      for (int i = 7; i >= 0; i--) begin
        bit_in(level);
        value[i] = level;
      end
      bit_out(!ack);
    endtask

    static task automatic address(int addr, output bit ack);
      bit ack_dev;
      bit ack_hi;
      bit ack_lo;
      start();
      byte_out({DEVICE, 1'b0}, -1, ack_dev);
      byte_out(addr[15:8], -1, ack_hi);
      byte_out(addr[7:0], -1, ack_lo);
      ack = ack_dev && ack_hi && ack_lo;
      data_pointer = addr;
    endtask

    // Write bytes from a pointer and return the acknowledge of each
    static task automatic write(int addr, bit [7:0] data[$], output bit acks[$]);
      bit ack;
      acks.delete();
      address(addr, ack);
      if (!ack) fail($sformatf("address phase of write to %h not acknowledged", addr));
      foreach (data[i]) begin
        byte_out(data[i], data_pointer, ack);
        acks.push_back(ack);
        data_pointer = (data_pointer + 1) & 'hFFFF;
      end
      stop();
    endtask

    // Read bytes from a pointer, taking the model's byte as the target loads each one
    static task automatic read(int addr, int count, output bit [7:0] data[$]);
      bit ack;
      bit [7:0] value;
      data.delete();
      read_expected.delete();
      address(addr, ack);
      if (!ack) fail($sformatf("address phase of read from %h not acknowledged", addr));
      start();
      if (crc_publish_pending) begin
        crc_publish_rise = scl_rises + 9;
        crc_publish_pending = 1'b0;
      end
      byte_out({DEVICE, 1'b1}, -1, ack);
      if (!ack) fail("read address not acknowledged");
      for (int i = 0; i < count; i++) begin
        read_expected.push_back(expected_read((addr + i) & 'hFFFF));
        byte_in(i != count - 1, value);
        data.push_back(value);
      end
      data_pointer = (addr + count) & 'hFFFF;
      stop();
    endtask

    // Control-space and unused-space writes are always acknowledged once the phase has locked
    static task automatic write_reg(int addr, bit [7:0] value);
      bit acks[$];
      write(addr, '{value}, acks);
      if (!acks[0]) fail($sformatf("write to %h not acknowledged", addr));
    endtask

    static task automatic check_read(int addr, int count);
      bit [7:0] data[$];
      read(addr, count, data);
      foreach (data[i]) begin
        if (data[i] !== read_expected[i])
          fail($sformatf("read %h = %h, expected %h", addr + i, data[i], read_expected[i]));
      end
    endtask

    static task automatic read_counter(int index, output int value, output int expected);
      bit [7:0] data[$];
      read(`AA_ADDR_COUNTERS + 2 * index, 2, data);
      value = {data[1], data[0]};
      expected = {read_expected[1], read_expected[0]};
    endtask

    static task automatic expect_counter(int index, string name);
      int value;
      int expected;
      read_counter(index, value, expected);
      if (value != expected) fail($sformatf("%s = %0d, expected %0d", name, value, expected));
      else $display("[%0d] %s = %0d", cyc, name, value);
    endtask

  endclass

  // Packer inputs as the reference sees them
  function automatic pack_out_t expected_pack();
    pack_in_t x;
    for (int slot = 0; slot < 3; slot++) begin
      x.energy[slot] = exp_energy[16*slot+:16];
      x.quality[slot] = exp_quality[10*slot+:10];
      x.valid[slot] = exp_valid[slot];
      x.flags[slot] = exp_flags[`AA_FLAG_W*slot+:`AA_FLAG_W];
      x.ubar[slot] = sb_u[`AA_UBAR_W*slot+:`AA_UBAR_W];
      x.vbar[slot] = sb_v[`AA_UBAR_W*slot+:`AA_UBAR_W];
      x.du[slot] = exp_du[`AA_POS_W*slot+:`AA_POS_W];
      x.dv[slot] = exp_dv[`AA_POS_W*slot+:`AA_POS_W];
      x.link_error[slot] = sb_link_err[slot];
    end
    x.bc = sb_bc;
    x.status = sb_status;
    x.qthr = out_qthr;
    x.bank = out_bank;
    return pack(x);
  endfunction

  // Output packing check, a class for the same reason as the bus tasks
  class packing;

    // Hold one set of cluster results long enough for a whole crossing to use it
    static task automatic check(string name);
      pack_out_t expected;
      int seen;
      expected = expected_pack();
      wait_phase(0);
      wait_phase(0);
      wait_phase(13);
      wait_phase(0);
      seen = 0;
      repeat (`AA_CYCLES) begin
        if (m_valid) seen++;
        if (out_evt_valid) begin
          if (!m_valid) fail($sformatf("%s: output event away from m_valid", name));
          if (out_evt_crossing !== expected.crossing_flags ||
              out_evt_clusters !== expected.cluster_counts)
            fail($sformatf(
                 "%s: output event %b %h, expected %b %h",
                 name,
                 out_evt_crossing,
                 out_evt_clusters,
                 expected.crossing_flags,
                 expected.cluster_counts
                 ));
        end
        if (m_data !== expected.words)
          fail($sformatf("%s: m_data %h, expected %h", name, m_data, expected.words));
        wait_cycles(1);
      end
      if (seen != 1) fail($sformatf("%s: m_valid seen %0d times in a crossing", name, seen));
      $display("[%0d] packing %s: %h", cyc, name, m_data);
    endtask

  endclass

  // Tests

  task automatic do_reset(int cycles);
    @(posedge clk);
    #1;
    rst = 1'b1;
    wait_cycles(cycles);
    @(posedge clk);
    #1;
    rst = 1'b0;
  endtask

  // START in the first cycle after reset, then the whole control space before any strobe
  task automatic test_before_lock();
    localparam int START_EDGES = `AA_I2C_FILTER + 1;
    localparam bit [2:0] STATE_IDLE = 3'd0;
    localparam bit [2:0] STATE_ADDR = 3'd1;
    bit ack;
    bit acks[$];
    bit [7:0] value;
    bit [7:0] expected;
    bit [7:0] data[$];
    $display("[%0d] test: START in the first cycle after reset, no strobe", cyc);
    auto_strobe = 1'b0;
    do_reset(5);

    // The first edge after reset samples the SDA fall, and the target takes it 33 edges later
    sda_low = 1'b1;
    wait_cycles(START_EDGES);
    if (u_dut.u_i2c.state_reg !== STATE_IDLE) fail("START taken before its 33rd edge");
    wait_cycles(1);
    if (u_dut.u_i2c.state_reg !== STATE_ADDR) fail("START not taken at its 33rd edge");
    else $display("[%0d] START taken at edge %0d after its first sample", cyc, START_EDGES);
    wait_cycles(HALF - START_EDGES - 1);
    scl_low = 1'b1;
    i2c::byte_out({DEVICE, 1'b0}, -1, ack);
    if (!ack) fail("device address in the first transfer after reset not acknowledged");
    i2c::byte_out(8'h00, -1, ack);
    i2c::byte_out(8'h00, -1, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    if (!ack) fail("read address before the lock not acknowledged");
    expected = expected_read(`AA_ADDR_ID);
    i2c::byte_in(1'b0, value);
    if (value !== expected) fail($sformatf("ID read %h before the lock, expected %h", value, expected));
    i2c::stop();

    // Every register at its reset value, read-only writes and a general call
    test_register_map();

    $display("[%0d] test: configuration, bank access and events before the lock", cyc);
    rx_link_err = 12'hFFF;
    wts_upset = 1'b1;
    wait_cycles(1);
    rx_link_err = '0;
    wts_upset = 1'b0;
    i2c::write(`AA_ADDR_LINK_DELAY + 6, '{8'h07, 8'h06, 8'h05, 8'h04}, acks);
    foreach (acks[i]) if (!acks[i]) fail("LINK_DELAY byte before the lock not acknowledged");
    i2c::write(`AA_ADDR_TP_LINKS, '{8'h3C, 8'h0A}, acks);
    foreach (acks[i]) if (!acks[i]) fail("TP_LINKS byte before the lock not acknowledged");
    i2c::write_reg(`AA_ADDR_CTRL, 8'h01);
    if (arm_set_count != arm_set_expected) fail("CTRL.ARM before the lock did not pulse ctl_arm_set");

    // The stand-in store takes the byte for the inactive bank and refuses the next one
    wts_refuse = 1'b0;
    i2c::address(16'hA123, ack);
    i2c::byte_out(8'h77, 16'hA123, ack);
    if (!ack) fail("bank write before the lock not acknowledged");
    if (!last_req_we || last_req_addr != 16'hA123 || last_req_data != 8'h77)
      fail("bank write before the lock carries the wrong address or data");
    wts_refuse = 1'b1;
    i2c::byte_out(8'h78, 16'hA124, ack);
    if (ack) fail("refused bank write before the lock was acknowledged");
    wts_refuse = 1'b0;
    i2c::stop();
    i2c::read(16'h8040, 2, data);
    foreach (data[i]) begin
      if (data[i] !== (8'h5A ^ (8'h40 + i)))
        fail($sformatf("bank read %0d before the lock returned %h", i, data[i]));
    end

    // The store reports the swap armed, and STATUS shows it with LOCKED clear
    wts_armed = 1'b1;
    wts_blocked = 1'b1;
    i2c::check_read(`AA_ADDR_ID, 4);
    i2c::check_read(`AA_ADDR_LINK_DELAY + 6, 4);
    i2c::check_read(`AA_ADDR_TP_LINKS, 2);
    i2c::check_read(`AA_ADDR_LINK_ERR_STICKY, 2);
    i2c::expect_counter(`AA_CNT_LINK0 + 11, "CNT_LINK11 before the lock");
    i2c::expect_counter(`AA_CNT_REFUSED, "CNT_REFUSED before the lock");
    i2c::expect_counter(`AA_CNT_UPSET_WTS, "CNT_UPSET_WTS before the lock");
  endtask

  // Lock on a strobe that carries the swap armed before it
  task automatic test_lock();
    $display("[%0d] test: lock on the first strobe, with the armed swap", cyc);
    wait_cycles(5);
    strobe_now(FCMD_SWAP);
    auto_strobe = 1'b1;
    wait_cycles(3);
    if (locked !== ref_model.locked) fail("not locked after the first strobe");
    wts_armed = 1'b0;
    wts_blocked = 1'b0;
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h03);
    i2c::check_read(`AA_ADDR_STATUS, 1);
  endtask

  // Read the whole register map once at its reset values, then write to read-only registers
  task automatic test_register_map();
    bit acks[$];
    bit ack;
    $display("[%0d] test: register map at reset, read-only writes, general call", cyc);
    i2c::check_read(`AA_ADDR_ID, REGISTER_MAP_BYTES);
    i2c::write(`AA_ADDR_ID, '{8'h00, 8'hFE}, acks);
    foreach (acks[i]) if (!acks[i]) fail("write to ID or REVISION not acknowledged");
    i2c::write(`AA_ADDR_STATUS, '{8'hFF}, acks);
    if (!acks[0]) fail("write to STATUS not acknowledged");
    i2c::write(`AA_ADDR_MISALIGN, '{8'h87}, acks);
    if (!acks[0]) fail("write to MISALIGN0 not acknowledged");
    i2c::write(`AA_ADDR_LINK_ERR_STICKY, '{8'hFF, 8'h0F}, acks);
    foreach (acks[i]) if (!acks[i]) fail("write to LINK_ERR_STICKY not acknowledged");
    i2c::write(`AA_ADDR_COUNTERS, '{8'h34, 8'h12}, acks);
    foreach (acks[i]) if (!acks[i]) fail("write to CNT_LINK0 not acknowledged");
    i2c::check_read(`AA_ADDR_ID, 4);
    i2c::check_read(`AA_ADDR_MISALIGN, 1);
    i2c::check_read(`AA_ADDR_LINK_ERR_STICKY, 2);
    i2c::check_read(`AA_ADDR_COUNTERS, 2);

    // A general call is not answered
    i2c::start();
    i2c::byte_out(8'h00, -1, ack);
    if (ack) fail("general call acknowledged");
    i2c::stop();
    i2c::check_read(`AA_ADDR_ID, 1);
  endtask

  task automatic test_registers();
    bit acks[$];
    bit [7:0] data[$];
    $display("[%0d] test: identification and auto-increment", cyc);
    i2c::check_read(`AA_ADDR_ID, 2);
    i2c::write(`AA_ADDR_LINK_DELAY, '{8'h03, 8'h05, 8'hFF, 8'h01}, acks);
    foreach (acks[i]) if (!acks[i]) fail("LINK_DELAY byte not acknowledged");
    i2c::check_read(`AA_ADDR_LINK_DELAY, 12);

    $display("[%0d] test: wide registers commit on their top byte", cyc);
    i2c::write(`AA_ADDR_LINK_MASK, '{8'hA5}, acks);
    if (cfg_link_mask !== 12'h000) fail("LINK_MASK changed on its low byte");
    i2c::write(`AA_ADDR_LINK_MASK + 1, '{8'hF3}, acks);
    i2c::write(`AA_ADDR_TP_CELLS, '{8'h11, 8'h22, 8'h33, 8'h94}, acks);
    i2c::write(`AA_ADDR_TP_LINKS, '{8'h0F, 8'h08}, acks);
    i2c::check_read(`AA_ADDR_LINK_MASK, 12);

    $display("[%0d] test: control bits and arm pulses", cyc);
    i2c::write_reg(`AA_ADDR_CTRL, 8'h03);
    if (arm_set_count != arm_set_expected) fail("CTRL.ARM write did not pulse ctl_arm_set");
    i2c::write_reg(`AA_ADDR_CTRL, 8'h02);
    if (arm_clr_count != arm_clr_expected) fail("CTRL.ARM clear did not pulse ctl_arm_clr");
    wts_armed = 1'b1;
    i2c::check_read(`AA_ADDR_CTRL, 1);
    wts_armed = 1'b0;

    $display("[%0d] test: unused addresses", cyc);
    i2c::write(16'h0005, '{8'h55}, acks);
    if (!acks[0]) fail("write to an unused address not acknowledged");
    i2c::write(16'h4000, '{8'h66}, acks);
    if (!acks[0]) fail("write to an unused address not acknowledged");
    i2c::read(16'h0005, 1, data);
    if (data[0] !== read_expected[0]) fail("unused address did not read zero");
    i2c::read(16'hFFFF, 2, data);
    if (data[0] !== read_expected[0] || data[1] !== read_expected[1])
      fail("pointer did not wrap to ID");

    $display("[%0d] test: misalignment status", cyc);
    rx_misaligned = 12'h801;
    rx_offset = 36'h5_0000_0003;
    i2c::check_read(`AA_ADDR_MISALIGN, 12);

    // Offsets held for aligned links must read as zero
    rx_offset = 36'h5_7654_3213;
    i2c::check_read(`AA_ADDR_MISALIGN, 12);
    rx_misaligned = '0;
    rx_offset = '0;
  endtask

  task automatic test_repeated_start();
    bit ack;
    bit [7:0] value;
    bit [7:0] expected;
    $display("[%0d] test: repeated start and wrong device address", cyc);
    i2c::start();
    i2c::byte_out({7'h2D, 1'b0}, -1, ack);
    if (ack) fail("another device address was acknowledged");
    i2c::byte_out(8'h00, -1, ack);
    if (ack) fail("byte after a wrong address was acknowledged");
    i2c::start();
    i2c::byte_out({DEVICE, 1'b0}, -1, ack);
    if (!ack) fail("address after a repeated start not acknowledged");
    i2c::byte_out(8'h00, -1, ack);
    i2c::byte_out(8'h01, -1, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    expected = expected_read(`AA_ADDR_REVISION);
    i2c::byte_in(1'b0, value);
    if (value !== expected) fail($sformatf("REVISION read %h after repeated start", value));
    i2c::stop();
  endtask

  task automatic test_commit_cycle();
    bit ack;
    int rise;
    $display("[%0d] test: data byte commits %0d cycles after the eighth SCL rise", cyc,
             COMMIT_CYCLES);
    i2c::address(`AA_ADDR_LINK_DELAY + 5, ack);
    for (int i = 7; i >= 1; i--) i2c::bit_out(i == 1);
    wait_cycles(HALF / 2);
    sda_low = 1'b1;
    wait_cycles(HALF / 2);
    scl_low = 1'b0;
    rise = cyc;
    pending.push_back('{`AA_ADDR_LINK_DELAY + 5, 8'h02, rise + COMMIT_CYCLES + 1});

    // The pin is high from this cycle, so the first edge that sees it ends it
    wait_cycles(COMMIT_CYCLES);
    if (cfg_link_delay[15+:3] !== 3'd0) fail("LINK_DELAY5 committed early");
    wait_cycles(1);
    if (cfg_link_delay[15+:3] !== 3'd2) fail("LINK_DELAY5 not committed on time");
    else
      $display(
          "[%0d] LINK_DELAY5 committed at edge %0d after the eighth rise", cyc, cyc - rise - 1
      );
    wait_cycles(HALF - COMMIT_CYCLES - 1);
    scl_low = 1'b1;
    i2c::bit_in(ack);
    if (ack) fail("LINK_DELAY5 write not acknowledged");
    i2c::stop();
  endtask

  task automatic test_bank_access();
    bit acks[$];
    bit [7:0] data[$];
    int rise;
    $display("[%0d] test: bank write, refusal and read", cyc);
    wts_refuse  = 1'b0;
    wts_latency = 5;
    i2c::address(16'h8010, acks[0]);
    i2c::byte_out(8'h12, 16'h8010, acks[0]);
    rise = eighth_rise;
    if (!acks[0]) fail("accepted bank write not acknowledged");
    if (last_req_cycle != rise + COMMIT_CYCLES)
      fail($sformatf(
           "bank write requested in cycle %0d, expected %0d", last_req_cycle, rise + COMMIT_CYCLES
           ));
    if (!last_req_we || last_req_addr != 16'h8010 || last_req_data != 8'h12)
      fail("bank write request carries the wrong address or data");
    wts_refuse = 1'b1;
    i2c::byte_out(8'h34, 16'h8011, acks[0]);
    if (acks[0]) fail("refused bank write was acknowledged");
    if (last_req_addr != 16'h8011) fail("refused write went to the wrong address");
    wts_refuse  = 1'b0;
    wts_latency = 8;
    i2c::byte_out(8'h56, 16'h8012, acks[0]);
    if (!acks[0]) fail("bank write after a refusal not acknowledged");
    if (last_req_addr != 16'h8012) fail("pointer did not advance past the refused byte");
    i2c::stop();
    wts_latency = 1;
    i2c::read(16'hA0F0, 3, data);
    foreach (data[i]) begin
      if (data[i] !== (8'h5A ^ (8'hF0 + i)))
        fail($sformatf("bank read %0d returned %h", i, data[i]));
    end
    if (last_req_we || last_req_addr != 16'hA0F2) fail("bank read request wrong");
    wts_latency = 3;
  endtask

  task automatic test_fast_commands();
    $display("[%0d] test: off-phase and missing strobes, bad command words", cyc);
    wait_phase(6);
    strobe_now(FCMD_NOP);
    wait_phase(12);
    skip_strobe = 1'b1;
    wait_phase(2);
    send_fcmd(FCMD_BAD_PARITY);
    send_fcmd(FCMD_RESERVED);
    wait_phase(9);
    strobe_now(FCMD_BAD_RESYNC);
    wait_cycles(`AA_CYCLES);
    i2c::expect_counter(`AA_CNT_STROBE, "CNT_STROBE");
    i2c::expect_counter(`AA_CNT_FCMD, "CNT_FCMD");
  endtask

  task automatic test_relock();
    $display("[%0d] test: off-phase resync relocks and restarts the fill", cyc);
    wait_phase(5);
    strobe_now(FCMD_RESYNC);
    wait_cycles(2 * FILL_CYCLE);
    send_fcmd(FCMD_RESYNC);
    wait_cycles(3 * `AA_CYCLES);
    i2c::expect_counter(`AA_CNT_RESYNC, "CNT_RESYNC");
  endtask

  task automatic test_bunch_counter();
    bit acks[$];
    $display("[%0d] test: BC0 preset and orbit wrap", cyc);
    i2c::write(`AA_ADDR_BC0_PRESET, '{8'h23, 8'h01, 8'h26, 8'h01}, acks);
    send_fcmd(FCMD_BC0);
    wait_cycles(6 * `AA_CYCLES);
    send_fcmd(FCMD_BC0_RESYNC);
    wait_cycles(2 * `AA_CYCLES);
    i2c::check_read(`AA_ADDR_BC0_PRESET, 4);
  endtask

  task automatic test_link_counters();
    bit [7:0] data[$];
    $display("[%0d] test: link counters, sticky bits, resync and link reset", cyc);
    wait_phase(4);
    rx_link_err = 12'h803;
    wait_cycles(1);
    rx_link_err = '0;
    wait_phase(4);
    rx_link_err = 12'h002;
    wait_cycles(1);
    rx_link_err = '0;
    i2c::expect_counter(0, "CNT_LINK0");
    i2c::expect_counter(1, "CNT_LINK1");
    i2c::expect_counter(11, "CNT_LINK11");
    i2c::read(`AA_ADDR_LINK_ERR_STICKY, 2, data);
    if (data != read_expected) fail($sformatf("LINK_ERR_STICKY %h", {data[1], data[0]}));
    send_fcmd(FCMD_RESYNC);
    i2c::read(`AA_ADDR_LINK_ERR_STICKY, 2, data);
    if (data != read_expected) fail("resync did not clear LINK_ERR_STICKY");
    send_fcmd(FCMD_LINK_RESET);
    wait_cycles(2);
    i2c::expect_counter(1, "CNT_LINK1 after link reset");
  endtask

  task automatic test_status_and_events();
    bit [7:0] data[$];
    bit acks[$];
    $display("[%0d] test: status bits, sticky clear and output events", cyc);
    wts_active_bank = 1'b1;
    wts_blocked = 1'b1;
    wait_cycles(2);
    wts_unarmed_swap = 1'b1;
    wait_cycles(1);
    wts_unarmed_swap = 1'b0;
    i2c::read(`AA_ADDR_STATUS, 1, data);
    if (data[0] !== read_expected[0])
      fail($sformatf("STATUS %h, expected %h", data[0], read_expected[0]));
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h02);
    i2c::read(`AA_ADDR_STATUS, 1, data);
    if (data[0] !== read_expected[0])
      fail($sformatf("STATUS %h after clear, expected %h", data[0], read_expected[0]));
    wts_active_bank = 1'b0;
    wts_blocked = 1'b0;
    i2c::expect_counter(`AA_CNT_UNARMED, "CNT_UNARMED");
    i2c::expect_counter(`AA_CNT_REFUSED, "CNT_REFUSED");

    // Events count only when valid
    out_evt_crossing_in = 2'b11;
    out_evt_clusters_in = 16'hFFFF;
    wait_cycles(1);
    out_evt_valid_in = 1'b1;
    wait_cycles(1);
    out_evt_valid_in = 1'b0;
    out_evt_clusters_in = 16'b10_01_10_11_00_01_10_11;
    out_evt_crossing_in = 2'b01;
    out_evt_valid_in = 1'b1;
    wait_cycles(1);
    out_evt_valid_in = 1'b0;
    i2c::expect_counter(`AA_CNT_CELL_SAT, "CNT_CELL_SAT");
    i2c::expect_counter(`AA_CNT_SEED_OVF, "CNT_SEED_OVF");
    i2c::expect_counter(`AA_CNT_FEAT_SAT, "CNT_FEAT_SAT");
    i2c::expect_counter(`AA_CNT_L1_SAT, "CNT_L1_SAT");
    i2c::expect_counter(`AA_CNT_L2_SAT, "CNT_L2_SAT");
    i2c::expect_counter(`AA_CNT_HEAD_SAT, "CNT_HEAD_SAT");
    i2c::expect_counter(`AA_CNT_OUT_SAT, "CNT_OUT_SAT");
    i2c::expect_counter(`AA_CNT_EXP_CLAMP, "CNT_EXP_CLAMP");
    i2c::expect_counter(`AA_CNT_QCUT, "CNT_QCUT");
    i2c::expect_counter(`AA_CNT_POS_SAT, "CNT_POS_SAT");

    // Upset group events and swaps
    rx_upset = 1'b1;
    wait_cycles(7);
    rx_upset = 1'b0;
    wts_swapped = 1'b1;
    wait_cycles(1);
    wts_swapped = 1'b0;
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL");
    i2c::expect_counter(`AA_CNT_SWAP, "CNT_SWAP");
    i2c::expect_counter(`AA_CNT_UPSET_REG, "CNT_UPSET_REG");
  endtask

  task automatic test_register_upset();
    bit [11:0] value;
    $display("[%0d] test: upset in one register copy", cyc);
    wait_cycles(3);
    value = u_dut.u_regs.u_link_mask.u_copy1.value_reg;
    u_dut.u_regs.u_link_mask.u_copy1.value_reg = ~value;
    ref_model.upset(1);
    wait_cycles(3);
    if (u_dut.u_regs.u_link_mask.u_copy1.value_reg !== value) fail("upset copy not repaired");
    i2c::expect_counter(`AA_CNT_UPSET_REG, "CNT_UPSET_REG");
  endtask

  task automatic test_saturation_and_clear();
    int value;
    int expected;
    bit ack;
    bit [7:0] low;
    bit [7:0] high;
    bit [7:0] low_expected;
    bit [7:0] high_expected;
    $display("[%0d] test: counter saturation, clear against increment, low-byte snapshot", cyc);
    wts_upset = 1'b1;
    wait_cycles(65540);
    if (ref_model.counter[`AA_CNT_UPSET_WTS] != 16'hFFFF) fail("model counter did not saturate");
    i2c::expect_counter(`AA_CNT_UPSET_WTS, "CNT_UPSET_WTS saturated");

    // Clear while the counter increments in every cycle
    i2c::address(`AA_ADDR_CLEAR, ack);
    i2c::byte_out(8'h01, data_pointer, ack);
    wait_cycles(100);
    wts_upset = 1'b0;
    i2c::stop();

    // The model counts an event in its own cycle, and the store's event may take up to five
    // cycles more to reach the counter
    i2c::read_counter(`AA_CNT_UPSET_WTS, value, expected);
    if (value < expected || value > expected + UPSET_COUNT_CYCLES - 1)
      fail($sformatf(
           "count after clear %0d, expected %0d to %0d",
           value,
           expected,
           expected + UPSET_COUNT_CYCLES - 1
           ));
    else $display("[%0d] clear won over the same-cycle increment, count %0d", cyc, value);

    // The high byte moves between the two byte reads
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h01);
    wts_upset = 1'b1;
    wait_cycles(SNAPSHOT_LOW);
    wts_upset = 1'b0;
    i2c::address(`AA_ADDR_COUNTERS + 2 * `AA_CNT_UPSET_WTS, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    low_expected = expected_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_UPSET_WTS);
    wts_upset = 1'b1;
    wait_cycles(SNAPSHOT_STEP);
    wts_upset = 1'b0;
    i2c::byte_in(1'b1, low);
    high_expected = expected_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_UPSET_WTS + 1);
    i2c::byte_in(1'b0, high);
    i2c::stop();
    if (int'(high_expected) == ref_model.counter[`AA_CNT_UPSET_WTS] / 256)
      fail("model high byte did not move between the byte reads");
    if ({high, low} != {high_expected, low_expected})
      fail($sformatf(
           "counter read %0d low byte first, expected %0d",
           {
             high, low
           },
           {
             high_expected, low_expected
           }
           ));
    else $display("[%0d] counter read low byte first: %0d", cyc, {high, low});
    i2c::expect_counter(`AA_CNT_UPSET_WTS, "CNT_UPSET_WTS after snapshot");

    // Saturate the position counter at three per event, then clear it
    out_evt_crossing_in = 2'b00;
    out_evt_clusters_in = 16'hC000;
    out_evt_valid_in = 1'b1;
    wait_cycles(21846);
    out_evt_valid_in = 1'b0;
    if (ref_model.counter[`AA_CNT_POS_SAT] != 16'hFFFF) fail("model position counter did not saturate");
    i2c::expect_counter(`AA_CNT_POS_SAT, "CNT_POS_SAT saturated");
    i2c::expect_counter(`AA_CNT_QCUT, "CNT_QCUT beside a saturated CNT_POS_SAT");
    out_evt_valid_in = 1'b1;
    wait_cycles(3);
    out_evt_valid_in = 1'b0;
    i2c::expect_counter(`AA_CNT_POS_SAT, "CNT_POS_SAT held at saturation");
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h01);
    i2c::expect_counter(`AA_CNT_POS_SAT, "CNT_POS_SAT after clear");
    out_evt_clusters_in = 16'h4000;
    out_evt_valid_in = 1'b1;
    wait_cycles(1);
    out_evt_valid_in = 1'b0;
    out_evt_clusters_in = '0;
    i2c::expect_counter(`AA_CNT_POS_SAT, "CNT_POS_SAT after one event");
    i2c::check_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_POS_SAT, 4);
  endtask

  // Strobes that meet the relock decision at its edges
  task automatic test_relock_edges();
    $display("[%0d] test: relock from phase 13, strobes one cycle apart, bad resync", cyc);
    wait_phase(12);
    strobe_now(FCMD_RESYNC);
    wait_cycles(3 * `AA_CYCLES);
    wait_phase(0);
    strobe_now(FCMD_RESYNC);
    wait_cycles(3 * `AA_CYCLES);
    wait_phase(7);
    strobe_now(FCMD_BAD_RESYNC);
    strobe_now(FCMD_RESYNC);
    strobe_now(FCMD_BC0_RESYNC);
    wait_cycles(3 * `AA_CYCLES);
    wait_phase(13);
    strobe_now(FCMD_LINK_RESET);
    wait_cycles(3 * `AA_CYCLES);
    i2c::expect_counter(`AA_CNT_STROBE, "CNT_STROBE");
    i2c::expect_counter(`AA_CNT_FCMD, "CNT_FCMD");
    i2c::expect_counter(`AA_CNT_RESYNC, "CNT_RESYNC");
  endtask

  // Flip one copy of each kind of control flop, the pins' first synchronizer stage
  // included, and count the corrections
  task automatic test_control_upsets();
    bit [3:0] phase_value;
    bit [8:0] decision_value;
    bit stage_value;
    bit sample_value;
    $display("[%0d] test: upsets in the phase, decision and synchronizer copies", cyc);
    // Phase copy upsets move one copy's output enables, which the packer checker flags.
    // Only that checker is turned off, so the aa_ctl checker judges every upset below.
    aa_chk_pkg::out_chk_on = 1'b0;
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h01);

    for (int k = 0; k < 4; k++) begin
      int flip_cycle;
      int count_before;
      wait_phase(3 * k + 1);
      flip_cycle = cyc;
      count_before = u_dut.counters[`AA_CNT_W*`AA_CNT_UPSET_CTL+:`AA_CNT_W];
      phase_value = u_dut.u_phase.u_phase_copy1.value_reg;
      u_dut.u_phase.u_phase_copy1.value_reg = ~phase_value;
      ref_model.upset(2);
      wait_cycles(1);
      if (phase_copy[7:4] !== phase_copy[3:0]) fail("phase copy not repaired");

      // Time the count against the specified delay
      while (u_dut.counters[`AA_CNT_W*`AA_CNT_UPSET_CTL+:`AA_CNT_W] == count_before &&
             cyc < flip_cycle + 4 * UPSET_COUNT_CYCLES)
      wait_cycles(1);
      if (cyc - flip_cycle != UPSET_COUNT_CYCLES)
        fail($sformatf(
             "phase upset counted after %0d cycles, expected %0d",
             cyc - flip_cycle,
             UPSET_COUNT_CYCLES
             ));
    end

    wait_phase(13);
    decision_value = u_dut.u_phase.u_decision.u_copy2.value_reg;
    u_dut.u_phase.u_decision.u_copy2.value_reg = ~decision_value;
    ref_model.upset(2);
    wait_cycles(1);
    if (u_dut.u_phase.u_decision.u_copy2.value_reg !== u_dut.u_phase.u_decision.u_copy0.value_reg)
      fail("decision copy not repaired");

    stage_value = u_dut.u_i2c.u_scl.u_sync.u_stage.u_copy0.value_reg;
    u_dut.u_i2c.u_scl.u_sync.u_stage.u_copy0.value_reg = ~stage_value;
    ref_model.upset(2);
    wait_cycles(1);
    if (u_dut.u_i2c.u_scl.u_sync.u_stage.u_copy0.value_reg !== stage_value)
      fail("synchronizer copy not repaired");

    // The first stage is not compared, so this flip is outvoted but not counted
    sample_value = u_dut.u_i2c.u_sda.u_sync.sample_reg[2];
    u_dut.u_i2c.u_sda.u_sync.sample_reg[2] = ~sample_value;
    wait_cycles(2);
    if (u_dut.u_i2c.u_sda.u_sync.sample_reg[2] !== sample_value)
      fail("synchronizer first stage not reloaded");

    for (int unit = 0; unit < `AA_PIPE_UNITS; unit++) begin
      pipe_upset_in[unit] = 1'b1;
      wait_cycles(unit + 1);
      pipe_upset_in[unit] = 1'b0;
    end
    wait_cycles(20);
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL after control upsets");
    i2c::check_read(`AA_ADDR_LINK_DELAY, 12);
    aa_chk_pkg::out_chk_on = 1'b1;
  endtask

  // Disturb SCL in the acknowledge slot of a write byte, after the target has taken the
  // acknowledge rise and before the fall that starts the next byte. A spike one cycle
  // shorter than the filter and single copy upsets of the SCL filter, synchronizer and
  // bit counter must leave the transfer as it was.
  localparam int SPIKE_START = 40;
  localparam int SPIKE_KINDS = 6;

  task automatic ack_slot_disturbed(int kind, output bit ack);
    bit level;
    wait_cycles(HALF / 2);
    sda_low = 1'b0;
    wait_cycles(HALF / 2);
    scl_low = 1'b0;
    wait_cycles(SPIKE_START);
    case (kind)
      0: begin
        scl_low = 1'b1;
        wait_cycles(`AA_I2C_FILTER - 1);
        scl_low = 1'b0;
      end
      1: begin
        u_dut.u_i2c.u_scl.u_level.u_copy1.value_reg = 1'b0;
        ref_model.upset(2);
      end
      2: begin
        u_dut.u_i2c.u_scl.u_sync.u_stage.u_copy2.value_reg = 1'b0;
        ref_model.upset(2);
      end
      3: u_dut.u_i2c.u_scl.u_sync.sample_reg[0] = 1'b0;
      4: begin
        u_dut.u_i2c.u_bit.u_copy0.value_reg = u_dut.u_i2c.u_bit.u_copy0.value_reg ^ 4'd1;
        ref_model.upset(2);
      end
      default: begin
        u_dut.u_i2c.u_scl.u_count.u_copy2.value_reg = 5'd31;
        ref_model.upset(2);
      end
    endcase
    while (cyc < eighth_rise + 3 * HALF) wait_cycles(1);
    level = i2c_sda;
    scl_low = 1'b1;
    ack = !level;
  endtask

  task automatic test_scl_spikes();
    bit ack;
    bit [7:0] value;
    $display("[%0d] test: SCL spike and filter upsets in the acknowledge slot", cyc);
    i2c::address(`AA_ADDR_LINK_DELAY + 2, ack);
    if (!ack) fail("address phase of the spiked write not acknowledged");
    for (int kind = 0; kind < SPIKE_KINDS; kind++) begin
      value = 8'(kind + 2);
      $display("[%0d] acknowledge slot disturbance %0d", cyc, kind);
      for (int i = 7; i >= 1; i--) i2c::bit_out(value[i]);
      wait_cycles(HALF / 2);
      sda_low = !value[0];
      wait_cycles(HALF / 2);
      scl_low = 1'b0;
      eighth_rise = cyc;
      pending.push_back('{data_pointer, value, cyc + COMMIT_CYCLES + 1});
      wait_cycles(HALF);
      scl_low = 1'b1;
      ack_slot_disturbed(kind, ack);
      if (!ack) fail($sformatf("byte %0d of the spiked write not acknowledged", kind));
      data_pointer = (data_pointer + 1) & 'hFFFF;
    end
    i2c::stop();
    i2c::check_read(`AA_ADDR_LINK_DELAY, 12);
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL after SCL disturbances");
  endtask

  // SDA must be sampled high at this many edges between a STOP and a START
  localparam int BUS_FREE_SAMPLES = 32;

  // End a transfer with a STOP and start the next one after SDA has been
  // sampled high at the given number of edges
  task automatic i2c_stop_start(int samples);
    wait_cycles(HALF / 2);
    sda_low = 1'b1;
    wait_cycles(HALF / 2);
    scl_low = 1'b0;
    wait_cycles(HALF);
    sda_low = 1'b0;
    wait_cycles(samples);
    i2c::start();
  endtask

  task automatic test_bus_free();
    bit ack;
    bit level;
    bit [7:0] value;
    bit [7:0] expected;
    bit [7:0] address = {DEVICE, 1'b0};
    $display("[%0d] test: START after a STOP with SDA high for %0d and %0d samples", cyc,
             BUS_FREE_SAMPLES, BUS_FREE_SAMPLES - 1);

    // Take both conditions at the shortest bus-free time
    i2c::address(`AA_ADDR_LINK_DELAY + 6, ack);
    i2c::byte_out(8'h01, data_pointer, ack);
    data_pointer = data_pointer + 1;
    i2c_stop_start(BUS_FREE_SAMPLES);
    i2c::byte_out(address, -1, ack);
    if (!ack) fail("device address not acknowledged after the shortest bus-free time");
    i2c::byte_out(8'h00, -1, ack);
    i2c::byte_out(8'(`AA_ADDR_LINK_DELAY + 8), -1, ack);
    data_pointer = `AA_ADDR_LINK_DELAY + 8;
    i2c::byte_out(8'h03, data_pointer, ack);
    if (!ack) fail("write after the shortest bus-free time not acknowledged");
    data_pointer = data_pointer + 1;

    // Hide both conditions after a write with one sample fewer. The STOP's
    // data bit and seven address bits then form a byte written at the pointer.
    $display("[%0d] START %0d samples after a STOP that ends a write", cyc, BUS_FREE_SAMPLES - 1);
    i2c_stop_start(BUS_FREE_SAMPLES - 1);
    for (int i = 7; i >= 2; i--) i2c::bit_out(address[i]);
    wait_cycles(HALF / 2);
    sda_low = !address[1];
    wait_cycles(HALF / 2);
    scl_low = 1'b0;
    pending.push_back('{data_pointer, {1'b0, DEVICE}, cyc + COMMIT_CYCLES + 1});
    wait_cycles(HALF);
    scl_low = 1'b1;

    // Expect the target to acknowledge that byte in the R/W bit and leave the
    // device address unanswered
    wait_cycles(HALF / 2);
    sda_low = !address[0];
    if (i2c_sda_oe !== 1'b1) fail("hidden byte not acknowledged in the R/W bit");
    wait_cycles(HALF / 2);
    scl_low = 1'b0;
    wait_cycles(HALF);
    scl_low = 1'b1;
    i2c::bit_in(level);
    if (!level) fail("device address acknowledged after a hidden START");
    data_pointer = data_pointer + 1;
    i2c::stop();
    i2c::check_read(`AA_ADDR_LINK_DELAY + 6, 4);

    // Hide both conditions after a read, which leaves the target ignoring the bus
    $display("[%0d] START %0d samples after a STOP that ends a read", cyc, BUS_FREE_SAMPLES - 1);
    i2c::address(`AA_ADDR_LINK_DELAY + 9, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    if (!ack) fail("read address not acknowledged");
    expected = expected_read(`AA_ADDR_LINK_DELAY + 9);
    i2c::byte_in(1'b0, value);
    if (value !== expected) fail($sformatf("LINK_DELAY9 read %h, expected %h", value, expected));
    i2c_stop_start(BUS_FREE_SAMPLES - 1);
    i2c::byte_out(address, -1, ack);
    if (ack) fail("device address acknowledged after a hidden START that followed a read");
    i2c::stop();
    i2c::check_read(`AA_ADDR_LINK_DELAY + 6, 4);
  endtask

  task automatic test_packing();
    $display("[%0d] test: output ordering, quality cut and flags", cyc);
    sb_bc = 12'h5A3;
    sb_status = 8'b0010_0101;
    sb_u = {9'(33 * 8), 9'(22 * 8), 9'(11 * 8)};
    sb_v = {9'(3 * 8), 9'(2 * 8), 9'(1 * 8)};
    sb_link_err = 3'b100;
    out_bank = 1'b1;
    out_qthr = 10'h3F0;
    exp_valid = 3'b111;
    exp_energy = {16'd900, 16'd300, 16'd300};
    exp_quality = {10'h3F0, 10'd5, 10'd7};
    exp_flags = {7'b0010000, 7'b0000000, 7'b0000100};
    packing::check("ties keep slot order");
    exp_quality = {10'h3EF, 10'd5, 10'd7};
    exp_energy  = {16'd900, 16'd301, 16'd300};
    packing::check("cut and reorder");
    exp_valid = 3'b010;
    exp_flags = {7'b1111111, 7'b0100000, 7'b1111111};
    packing::check("single cluster");
    exp_valid = 3'b000;
    packing::check("empty crossing");

    // Corrected centroid: carries out of the fraction bits, floor below zero, clips at 0 and 63
    exp_valid = 3'b111;
    exp_quality = {10'd20, 10'd30, 10'd40};
    exp_energy = {16'd100, 16'd200, 16'd300};
    exp_flags = '0;
    sb_u = {9'd0, 9'd7, 9'd511};
    exp_du = {-10'sd1, 10'sd1, 10'sd511};
    sb_v = {9'd15, 9'd255, 9'd8};
    exp_dv = {10'sd1, -10'sd512, -10'sd9};
    packing::check("position carries and clips");
    sb_u = {9'd504, 9'd500, 9'd3};
    exp_du = {10'sd7, 10'sd3, -10'sd3};
    sb_v = {9'd64, 9'd9, 9'd1};
    exp_dv = {-10'sd1, -10'sd2, -10'sd2};
    packing::check("position at the field edges");

    // A position clip raises LAYER_SAT and counts for kept and cut clusters alike
    exp_quality = {10'd20, 10'h3F0, 10'd40};
    out_qthr = 10'd10;
    exp_flags = {7'b1000000, 7'b1000000, 7'b0000000};
    packing::check("position saturation kept");
    out_qthr = 10'd30;
    packing::check("position saturation cut");
    exp_valid = 3'b011;
    exp_flags = {7'b1000000, 7'b1000000, 7'b1000000};
    packing::check("position flag of an empty slot");
    exp_du = '0;
    exp_dv = '0;
    exp_flags = '0;
  endtask

  // Draw a sideband mean and a correction whose sum falls in the given class
  localparam int POS_CLIP_LOW = 0;
  localparam int POS_CLIP_HIGH = 1;
  localparam int POS_CARRY = 2;
  localparam int POS_ANY = 3;

  task automatic draw_position(int kind, output bit [8:0] mean, output bit signed [9:0] delta);
    int m;
    int d;
    int low;
    case (kind)
      POS_CLIP_LOW: begin
        m = $urandom_range(511, 0);
        d = -(m + 1) - $urandom_range(511 - m, 0);
      end
      POS_CLIP_HIGH: begin
        m = $urandom_range(511, 1);
        d = 512 - m + $urandom_range(m - 1, 0);
      end
      POS_CARRY: begin
        m = $urandom_range(511, 0) | $urandom_range(7, 1);
        low = m % 8;
        do begin
          d = 8 * ($urandom_range(127, 0) - 64) + 8 - low + $urandom_range(low - 1, 0);
        end while (d < -512 || d > 511 || m + d < 0 || m + d > 511);
      end
      default: begin
        m = $urandom_range(511, 0);
        d = $urandom_range(1023, 0) - 512;
      end
    endcase
    mean  = 9'(m);
    delta = 10'(d);
  endtask

  // Corrected U and V at both field edges, with carries, flags and empty slots
  task automatic test_position();
    localparam int CROSSINGS = 16;
    bit [8:0] mean;
    bit signed [9:0] delta;
    $display("[%0d] test: corrected U and V, the POS flag and its event", cyc);
    sb_status = 8'b0000_0000;
    out_qthr = 10'h3FC;
    for (int n = 0; n < CROSSINGS; n++) begin
      exp_valid = (n % 2 == 1) ? 3'(1 << (n / 2 % 3)) ^ 3'b111 : 3'b111;
      for (int slot = 0; slot < 3; slot++) begin
        exp_energy[16*slot+:16] = 16'($urandom);
        exp_quality[10*slot+:10] = 10'($urandom_range(15, 0) - 8);
        exp_flags[`AA_FLAG_W*slot+:`AA_FLAG_W] = `AA_FLAG_W'($urandom);

        // Flag every slot beside an empty one
        if (n % 2 == 1) exp_flags[`AA_FLAG_W*slot+`AA_FLAG_POS_SAT] = 1'b1;

        // Draw U and V from different classes
        draw_position((n + slot) % 4, mean, delta);
        sb_u[`AA_UBAR_W*slot+:`AA_UBAR_W] = mean;
        exp_du[`AA_POS_W*slot+:`AA_POS_W] = delta;
        draw_position((n + slot + 1) % 4, mean, delta);
        sb_v[`AA_UBAR_W*slot+:`AA_UBAR_W] = mean;
        exp_dv[`AA_POS_W*slot+:`AA_POS_W] = delta;
      end
      packing::check($sformatf("position %0d", n));
    end

    // Keep the release centroid with zero corrections and no flag
    exp_valid = 3'b111;
    exp_flags = '0;
    exp_du = '0;
    exp_dv = '0;
    packing::check("zero corrections");
  endtask

  // Glitch the packed words for one cycle at each sampling edge
  task automatic test_staging();
    bit [127:0] expected;
    $display("[%0d] test: single-cycle glitches before the output registers", cyc);
    exp_valid = 3'b111;
    packing::check("before glitches");
    expected = expected_pack().words;
    aa_chk_pkg::out_chk_on = 1'b0;
    for (int p = 10; p <= 13; p++) begin
      wait_phase(p);
      force u_out.packed_words = ~expected;
      wait_cycles(1);
      release u_out.packed_words;
      repeat (2 * `AA_CYCLES) begin
        if (m_data !== expected)
          fail($sformatf("glitch at phase %0d reached m_data: %h", p, m_data));
        wait_cycles(1);
      end
    end
    wait_phase(2);
    u_out.g_copy[1].word_reg = ~expected;
    repeat (2 * `AA_CYCLES) begin
      if (m_data !== expected) fail($sformatf("upset output copy reached m_data: %h", m_data));
      wait_cycles(1);
    end
    if (u_out.g_copy[1].word_reg !== expected)
      fail("output copy not reloaded in the next crossing");
    aa_chk_pkg::out_chk_on = 1'b1;
  endtask

  // Flip one phase copy at phase 13 and again at phase 0 of the next crossing.
  // The fault model allows this pair because each upset falls in its own crossing.
  task automatic flip_phase_copy(int copy);
    case (copy)
      0: u_dut.u_phase.u_phase_copy0.value_reg = u_dut.u_phase.u_phase_copy0.value_reg ^ 4'd1;
      1: u_dut.u_phase.u_phase_copy1.value_reg = u_dut.u_phase.u_phase_copy1.value_reg ^ 4'd1;
      default: u_dut.u_phase.u_phase_copy2.value_reg = u_dut.u_phase.u_phase_copy2.value_reg ^ 4'd1;
    endcase
    ref_model.upset(2);
  endtask

  task automatic test_phase_copy_boundary();
    $display("[%0d] test: one phase copy upset in consecutive cycles across a crossing boundary",
             cyc);
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h01);
    for (int copy = 0; copy < 3; copy++) begin
      wait_phase(13);
      flip_phase_copy(copy);
      wait_cycles(1);
      if (phase !== 4'd0) fail($sformatf("phase %0d after the first upset, expected 0", phase));
      flip_phase_copy(copy);
      wait_cycles(1);
      if (phase_copy[3:0] !== phase_copy[7:4] || phase_copy[7:4] !== phase_copy[11:8])
        fail($sformatf("phase copy %0d not repaired after the second upset", copy));
      if (phase !== 4'd1) fail($sformatf("phase %0d after the second upset, expected 1", phase));
    end
    wait_cycles(20);
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL after consecutive phase copy upsets");
  endtask

  // Flip two different phase copies in consecutive cycles, every ordered pair,
  // across a crossing boundary and inside a crossing
  localparam int PAIR_PHASES[2] = '{13, 6};

  task automatic test_phase_copy_pairs();
    int expected_phase;
    $display("[%0d] test: two different phase copies upset in consecutive cycles", cyc);
    i2c::write_reg(`AA_ADDR_CLEAR, 8'h01);
    foreach (PAIR_PHASES[position]) begin
      for (int first = 0; first < 3; first++) begin
        for (int second = 0; second < 3; second++) begin
          if (second == first) continue;
          wait_phase(PAIR_PHASES[position]);
          flip_phase_copy(first);
          wait_cycles(1);
          flip_phase_copy(second);
          wait_cycles(1);
          expected_phase = (PAIR_PHASES[position] + 2) % `AA_CYCLES;
          if (phase_copy[3:0] !== phase_copy[7:4] || phase_copy[7:4] !== phase_copy[11:8])
            fail($sformatf("phase copies %0d then %0d at phase %0d not repaired", first, second,
                           PAIR_PHASES[position]));
          if (phase !== 4'(expected_phase))
            fail($sformatf("phase %0d after copies %0d then %0d, expected %0d", phase, first,
                           second, expected_phase));
          $display("[%0d] phase copies %0d then %0d flipped at phases %0d and %0d", cyc, first,
                   second, PAIR_PHASES[position], (PAIR_PHASES[position] + 1) % `AA_CYCLES);
        end
      end
    end
    wait_cycles(20);
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL after upsets of two copies in consecutive cycles");
  endtask

  task automatic test_reset_mid_transaction();
    bit ack;
    bit [7:0] value;
    bit [7:0] expected;
    $display("[%0d] test: reset in mid-transaction, then access in the first cycle", cyc);
    i2c::address(`AA_ADDR_LINK_DELAY, ack);
    i2c::bit_out(1'b1);
    i2c::bit_out(1'b0);
    auto_strobe = 1'b0;
    @(posedge clk);
    #1;
    rst = 1'b1;
    scl_low = 1'b0;
    sda_low = 1'b0;
    wait_cycles(6);
    manual_fcmd = FCMD_NOP;
    strobe_at   = cyc + 1;
    @(posedge clk);
    #1;
    rst = 1'b0;
    sda_low = 1'b1;
    wait_cycles(1);
    auto_strobe = 1'b1;
    wait_cycles(HALF);
    scl_low = 1'b1;
    i2c::byte_out({DEVICE, 1'b0}, -1, ack);
    if (!ack) fail("access right after reset not acknowledged");
    i2c::byte_out(8'h00, -1, ack);
    i2c::byte_out(8'h20, -1, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    expected = expected_read(`AA_ADDR_ORBIT_LAST);
    i2c::byte_in(1'b0, value);
    if (value !== expected)
      fail($sformatf("ORBIT_LAST low byte %h after reset, expected %h", value, expected));
    i2c::stop();
    i2c::check_read(`AA_ADDR_LINK_DELAY, 12);
    i2c::expect_counter(`AA_CNT_STROBE, "CNT_STROBE after reset");
  endtask

  // Strobe a number of cycles after the eighth SCL rise of a later byte of the controller
  int strobe_byte = -1;
  int strobe_delay = 0;
  bit [7:0] strobe_word = FCMD_NOP;
  bit strobe_off_phase = 1'b0;

  always @(bytes_out) begin
    if (strobe_byte >= 0 && bytes_out == strobe_byte) begin
      int at;
      at = eighth_rise + strobe_delay;
      if (strobe_off_phase && phase_of(at) == 0) at++;
      manual_fcmd = strobe_word;
      strobe_at = at;
      strobe_byte = -1;
    end
  end

  task automatic strobe_after_byte(int byte_count, int delay, bit [7:0] word, bit off_phase);
    strobe_at = -1;
    strobe_delay = delay;
    strobe_word = word;
    strobe_off_phase = off_phase;
    strobe_byte = bytes_out + byte_count;
  endtask

  // Byte of the transfer and cycles after its eighth SCL rise at which the strobe arrives:
  // before the target takes the rise, at the commit edge of a data byte, and in the next byte
  localparam int LOCK_POINTS = 4;
  localparam int LOCK_BYTE[LOCK_POINTS] = '{1, 4, 4, 5};
  localparam int LOCK_DELAY[LOCK_POINTS] = '{20, COMMIT_CYCLES, COMMIT_CYCLES + 1, 300};

  // The configuration outputs are compared with the reference in every cycle, so each byte is
  // checked at its commit edge without a read-back
  task automatic write_across_strobe(int point, bit [7:0] word, bit off_phase, string name);
    bit acks[$];
    int strobes;
    strobes = crossings;
    strobe_after_byte(LOCK_BYTE[point], LOCK_DELAY[point], word, off_phase);
    i2c::write(`AA_ADDR_LINK_DELAY + point, '{8'(point + 1), 8'(point + 3), 8'(point + 5)}, acks);
    foreach (acks[i]) if (!acks[i]) fail($sformatf("%s: byte %0d not acknowledged", name, i));
    if (strobe_at < 0 || strobe_at >= cyc) fail($sformatf("%s: strobe not inside the transfer", name));
    strobe_at = -1;
  endtask

  // A read of registers that the lock leaves alone, with the strobe in its third data byte
  task automatic read_across_strobe(bit [7:0] word, bit off_phase, string name);
    strobe_after_byte(4, 2 * 9 * HALF + 300, word, off_phase);
    i2c::check_read(`AA_ADDR_LINK_DELAY, 6);
    if (strobe_at < 0 || strobe_at >= cyc) fail($sformatf("%s: strobe not inside the transfer", name));
    strobe_at = -1;
  endtask

  task automatic test_lock_in_transfer();
    $display("[%0d] test: the locking strobe in the middle of I2C writes and reads", cyc);
    for (int point = 0; point <= LOCK_POINTS; point++) begin
      auto_strobe = 1'b0;
      do_reset(2);
      auto_strobe = 1'b1;
      wait_cycles(HALF);
      if (point < LOCK_POINTS) write_across_strobe(point, FCMD_NOP, 1'b0, "write across the lock");
      else read_across_strobe(FCMD_NOP, 1'b0, "read across the lock");
      if (lock_cycle < 0) fail("no lock after the transfer");
    end

    $display("[%0d] test: a resync relock in the middle of I2C writes and reads", cyc);
    wait_cycles(2 * FILL_CYCLE);
    for (int point = 0; point < LOCK_POINTS; point++) begin
      write_across_strobe(point, FCMD_RESYNC, 1'b1, "write across a relock");
    end
    read_across_strobe(FCMD_RESYNC, 1'b1, "read across a relock");
    wait_cycles(3 * `AA_CYCLES);
    i2c::expect_counter(`AA_CNT_RESYNC, "CNT_RESYNC after relocks in transfers");
    i2c::expect_counter(`AA_CNT_STROBE, "CNT_STROBE after relocks in transfers");
  endtask

  // The trees are driven directly here, so two cycles of rst are the shortest legal reset
  task automatic test_reset_in_acknowledge();
    bit [7:0] address = {DEVICE, 1'b0};
    $display("[%0d] test: shortest reset while the target acknowledges", cyc);
    i2c::start();
    for (int i = 7; i >= 0; i--) i2c::bit_out(address[i]);
    wait_cycles(HALF / 2);
    sda_low = 1'b0;
    if (i2c_sda_oe !== 1'b1) fail("target not acknowledging before the reset");

    // Reset for two cycles, then strobe in the first cycle after it
    auto_strobe = 1'b0;
    @(posedge clk);
    #1;
    rst = 1'b1;
    @(posedge clk);
    #2;
    manual_fcmd = FCMD_NOP;
    strobe_at   = cyc + 1;
    @(posedge clk);
    #1;
    rst = 1'b0;
    scl_low = 1'b0;
    wait_cycles(1);
    auto_strobe = 1'b1;
    wait_cycles(HALF);

    // Read back every upset counter, which the reset must leave at zero
    i2c::expect_counter(`AA_CNT_UPSET_WTS, "CNT_UPSET_WTS after a short reset");
    i2c::expect_counter(`AA_CNT_UPSET_REG, "CNT_UPSET_REG after a short reset");
    i2c::expect_counter(`AA_CNT_UPSET_CTL, "CNT_UPSET_CTL after a short reset");
  endtask

  // CRC register base of bank A or B
  function automatic int crc_base(int bank);
    return (bank != 0) ? `AA_ADDR_CRC_B : `AA_ADDR_CRC_A;
  endfunction

  // Read one CRC register low byte first with a publication of a chosen bank at the fetch
  task automatic crc_read_publishing(int bank, int publish_bank, int delta, string name);
    bit [7:0] data[$];
    bit [7:0] expected;
    crc_publish_bank = publish_bank;
    crc_publish_delta = delta;
    crc_publish_pending = 1'b1;
    i2c::read(crc_base(bank), `AA_CRC_BYTES, data);
    if (crc_publish_rise >= 0) fail($sformatf("%s: publication not placed at the fetch", name));
    foreach (data[i]) begin
      if (data[i] !== read_expected[i])
        fail($sformatf("%s: byte %0d = %h, expected %h", name, i, data[i], read_expected[i]));
    end

    // Fetches from the publishing cycle on see the new result
    if (bank == publish_bank) begin
      expected = (delta <= 0) ? crc_new[bank][7:0] : crc_old[bank][7:0];
      if (data[0] !== expected)
        fail($sformatf("%s: byte 0 = %h, expected %s result %h", name, data[0],
                       (delta <= 0) ? "the new" : "the old", expected));
    end
    $display("[%0d] %s: %h%h%h%h%h", cyc, name, data[4], data[3], data[2], data[1], data[0]);
  endtask

  task automatic test_crc_registers();
    bit acks[$];
    bit [7:0] data[$];
    $display("[%0d] test: CRC registers read low byte first, publication around the fetch", cyc);
    crc_churn = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        crc_read_publishing(bank, bank, delta,
                            $sformatf("CRC_%s publishing at fetch cycle %0d", (bank != 0) ? "B" : "A", delta));
      end
    end

    $display("[%0d] test: CRC registers while the other one publishes", cyc);
    for (int bank = 0; bank < 2; bank++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        crc_read_publishing(bank, 1 - bank, delta,
                            $sformatf("CRC_%s while CRC_%s publishes at fetch cycle %0d",
                                      (bank != 0) ? "B" : "A", (bank != 0) ? "A" : "B", delta));
      end
    end

    // Byte 0 of one register, the whole other one, then bytes 1 to 4 of the first
    $display("[%0d] test: CRC_A and CRC_B reads interleaved, results changing", cyc);
    crc_churn = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      i2c::check_read(crc_base(bank), 1);
      i2c::check_read(crc_base(1 - bank), `AA_CRC_BYTES);
      i2c::check_read(crc_base(bank) + 1, `AA_CRC_BYTES - 1);
    end

    // Both registers and the unused bytes after each in one transfer
    i2c::check_read(`AA_ADDR_CRC_A, 16);

    $display("[%0d] test: CRC register writes dropped", cyc);
    crc_churn = 1'b0;
    i2c::check_read(`AA_ADDR_CRC_B, 1);
    i2c::write(`AA_ADDR_CRC_A, '{8'h11, 8'h22, 8'h33, 8'h44, 8'h01}, acks);
    foreach (acks[i]) if (!acks[i]) fail($sformatf("write to CRC_A byte %0d not acknowledged", i));
    i2c::write(`AA_ADDR_CRC_B, '{8'h55, 8'h66, 8'h77, 8'h88, 8'h01}, acks);
    foreach (acks[i]) if (!acks[i]) fail($sformatf("write to CRC_B byte %0d not acknowledged", i));
    i2c::check_read(`AA_ADDR_CRC_B + 1, `AA_CRC_BYTES - 1);
    i2c::check_read(`AA_ADDR_CRC_A, `AA_CRC_BYTES);
    i2c::check_read(`AA_ADDR_CRC_B, `AA_CRC_BYTES);
    $display("[%0d] CRC results published by the stand-in store so far: %0d", cyc,
             crc_publications);
  endtask

  // Reset after two bytes of a CRC read, START in the first cycle after it, then bytes 1 to 4
  // of both registers, which must come from the cleared snapshots
  task automatic test_crc_reset_mid_read();
    bit ack;
    bit [7:0] value;
    bit [7:0] expected;
    bit [7:0] data[$];
    $display("[%0d] test: reset in a CRC read, then a CRC read from the first cycle", cyc);
    crc_churn = 1'b1;
    i2c::check_read(`AA_ADDR_CRC_B, 1);
    i2c::address(`AA_ADDR_CRC_A, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    for (int i = 0; i < 2; i++) begin
      expected = expected_read(`AA_ADDR_CRC_A + i);
      i2c::byte_in(1'b1, value);
      if (value !== expected) fail($sformatf("CRC_A byte %0d = %h before the reset, expected %h", i,
                                             value, expected));
    end
    i2c::bit_in(value[0]);
    i2c::bit_in(value[0]);
    crc_churn = 1'b0;
    auto_strobe = 1'b0;
    @(posedge clk);
    #1;
    rst = 1'b1;
    scl_low = 1'b0;
    sda_low = 1'b0;
    wait_cycles(6);
    manual_fcmd = FCMD_NOP;
    strobe_at   = cyc + 1;
    @(posedge clk);
    #1;
    rst = 1'b0;
    sda_low = 1'b1;

    // The store publishes both results at once, so a byte read here would show them
    #1;
    crc_publish(0);
    crc_publish(1);
    wait_cycles(1);
    auto_strobe = 1'b1;
    wait_cycles(HALF);
    scl_low = 1'b1;
    i2c::byte_out({DEVICE, 1'b0}, -1, ack);
    if (!ack) fail("CRC read right after reset not acknowledged");
    i2c::byte_out(8'(`AA_ADDR_CRC_A >> 8), -1, ack);
    i2c::byte_out(8'(`AA_ADDR_CRC_A + 1), -1, ack);
    i2c::start();
    i2c::byte_out({DEVICE, 1'b1}, -1, ack);
    for (int i = 1; i < `AA_CRC_BYTES; i++) begin
      expected = expected_read(`AA_ADDR_CRC_A + i);
      i2c::byte_in(i != `AA_CRC_BYTES - 1, value);
      if (value !== expected || value !== 8'h00)
        fail($sformatf("CRC_A byte %0d = %h after reset, expected %h", i, value, expected));
    end
    i2c::stop();
    i2c::read(`AA_ADDR_CRC_B + 1, `AA_CRC_BYTES - 1, data);
    foreach (data[i]) begin
      if (data[i] !== read_expected[i] || data[i] !== 8'h00)
        fail($sformatf("CRC_B byte %0d = %h after reset, expected %h", i + 1, data[i],
                       read_expected[i]));
    end
    i2c::check_read(`AA_ADDR_CRC_A, `AA_CRC_BYTES);
    i2c::check_read(`AA_ADDR_CRC_B, `AA_CRC_BYTES);
    i2c::check_read(`AA_ADDR_REVISION, 1);
  endtask

  initial begin
    $display("aa_ctl bench: start");
    test_before_lock();
    test_lock();
    test_registers();
    test_crc_registers();
    test_repeated_start();
    test_commit_cycle();
    test_bank_access();
    test_fast_commands();
    test_relock();
    test_bunch_counter();
    test_link_counters();
    test_status_and_events();
    test_register_upset();
    test_relock_edges();
    test_control_upsets();
    test_scl_spikes();
    test_packing();
    test_position();
    test_staging();
    test_saturation_and_clear();
    test_reset_mid_transaction();
    test_crc_reset_mid_read();
    test_reset_in_acknowledge();
    test_lock_in_transfer();
    test_phase_copy_boundary();
    test_phase_copy_pairs();
    test_bus_free();
    wait_cycles(200);
    $display("aa_ctl bench: %0d cycles checked, %0d crossings", checked_cycles, crossings);
    $display("aa_ctl bench: %0d of %0d watchdog cycles used", cyc, WATCHDOG_CYCLES);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
