// Control unit reference
package aa_ctl_ref_pkg;

  localparam int NUM_LINKS = 12;
  localparam int NUM_COUNTERS = 31;
  localparam int CYCLES = 14;
  localparam int COUNTER_MAX = 'hFFFF;

  // Control-space addresses
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_REVISION = 'h0001;
  localparam int ADDR_CTRL = 'h0002;
  localparam int ADDR_STATUS = 'h0003;
  localparam int ADDR_CLEAR = 'h0004;
  localparam int ADDR_LINK_DELAY = 'h0010;
  localparam int ADDR_LINK_MASK = 'h001C;
  localparam int ADDR_BC0_PRESET = 'h001E;
  localparam int ADDR_ORBIT_LAST = 'h0020;
  localparam int ADDR_TP_LINKS = 'h0022;
  localparam int ADDR_TP_CELLS = 'h0024;
  localparam int ADDR_MISALIGN = 'h0030;
  localparam int ADDR_LINK_ERR_STICKY = 'h003C;
  localparam int ADDR_COUNTERS = 'h0040;
  localparam int ADDR_CRC_A = 'h0080;
  localparam int ADDR_CRC_B = 'h0088;
  localparam int CRC_BYTES = 5;
  localparam int CONTROL_END = 'h0100;
  localparam int BANK_FIRST = 'h8000;
  localparam int BANK_END = 'hC000;

  localparam bit [7:0] ID_VALUE = 8'hA7;
  localparam bit [7:0] REVISION_VALUE = 8'h03;
  localparam int ORBIT_LAST_RESET = 3563;

  // Counter indices
  localparam int CNT_LINK0 = 0;
  localparam int CNT_STROBE = 12;
  localparam int CNT_FCMD = 13;
  localparam int CNT_UNARMED = 14;
  localparam int CNT_REFUSED = 15;
  localparam int CNT_CELL_SAT = 16;
  localparam int CNT_SEED_OVF = 17;
  localparam int CNT_FEAT_SAT = 18;
  localparam int CNT_QCUT = 24;
  localparam int CNT_UPSET_WTS = 25;
  localparam int CNT_UPSET_REG = 26;
  localparam int CNT_UPSET_CTL = 27;
  localparam int CNT_RESYNC = 28;
  localparam int CNT_SWAP = 29;
  localparam int CNT_POS_SAT = 30;

  // Fill window, in cycles after the restarting strobe. The staging copies sample the fill
  // state at the ends of cycles 122 to 124 for the last flushed slot and 136 to 138 for the
  // first valid one, and a relock must clear it before cycle 10, so only these bounds are fixed.
  localparam int FILL_FALL_LAST = 9;
  localparam int FILL_RISE_FIRST = 125;
  localparam int FILL_RISE_LAST = 136;
  localparam int FILL_EITHER = 2;

  // Fast-command bits
  localparam int FCMD_BIT_BC0 = 0;
  localparam int FCMD_BIT_RESYNC = 1;
  localparam int FCMD_BIT_LINK_RESET = 2;
  localparam int FCMD_BIT_BANK_SWAP = 3;

  // Decision taken in one cycle
  typedef struct {
    bit start;
    bit relock;
    bit moved;
    bit taken;
    bit bc0;
    bit resync;
    bit link_reset;
    bit swap;
    bit strobe_error;
    bit fcmd_error;
  } decision_t;

  // Status seen from the banked store, with the CRC results of banks A and B
  typedef struct {
    bit armed;
    bit active_bank;
    bit blocked;
    bit [31:0] crc[2];
    bit fresh[2];
  } wts_status_t;

  // Odd parity over the whole word and zero reserved bits
  function automatic bit fcmd_word_valid(bit [7:0] word);
    return (^word) && (word[6:4] == 3'b000);
  endfunction

  // Byte lanes of the wide control registers
  function automatic int wide_first(int addr);
    if (addr >= ADDR_LINK_MASK && addr < ADDR_LINK_MASK + 2) return ADDR_LINK_MASK;
    if (addr >= ADDR_BC0_PRESET && addr < ADDR_BC0_PRESET + 2) return ADDR_BC0_PRESET;
    if (addr >= ADDR_ORBIT_LAST && addr < ADDR_ORBIT_LAST + 2) return ADDR_ORBIT_LAST;
    if (addr >= ADDR_TP_LINKS && addr < ADDR_TP_LINKS + 2) return ADDR_TP_LINKS;
    if (addr >= ADDR_TP_CELLS && addr < ADDR_TP_CELLS + 4) return ADDR_TP_CELLS;
    return -1;
  endfunction

  function automatic int wide_bytes(int first);
    return (first == ADDR_TP_CELLS) ? 4 : 2;
  endfunction

  // Crossing status and per-cluster flag bits carried to the packer
  localparam int XST_LINK_ERR = 0;
  localparam int XST_MISALIGNED = 1;
  localparam int XST_BC0 = 2;
  localparam int XST_TEST_PATTERN = 3;
  localparam int XST_CELL_SAT = 4;
  localparam int XST_SEED_OVF = 5;
  localparam int FLAG_FEAT_SAT = 0;
  localparam int FLAG_L1_SAT = 1;
  localparam int FLAG_L2_SAT = 2;
  localparam int FLAG_HEAD_SAT = 3;
  localparam int FLAG_EXP_CLAMP = 4;
  localparam int FLAG_OUT_SAT = 5;
  localparam int FLAG_POS_SAT = 6;
  localparam int FLAGS = 7;

  // Cluster-word centroid: 6 bits from the 9-bit mean with 6 fraction bits
  localparam int CENTROID_MAX = 63;

  // Results of one crossing as they reach the packer
  typedef struct {
    bit [15:0] energy[3];
    bit signed [9:0] quality[3];
    bit valid[3];
    bit [FLAGS-1:0] flags[3];
    bit [8:0] ubar[3];
    bit [8:0] vbar[3];
    bit signed [9:0] du[3];
    bit signed [9:0] dv[3];
    bit link_error[3];
    bit [11:0] bc;
    bit [7:0] status;
    bit signed [9:0] qthr;
    bit bank;
  } pack_in_t;

  typedef struct {
    bit [127:0] words;
    bit [1:0]   crossing_flags;
    bit [15:0]  cluster_counts;
  } pack_out_t;

  function automatic bit layer_saturated(bit [FLAGS-1:0] flags);
    return flags[FLAG_FEAT_SAT] | flags[FLAG_L1_SAT] | flags[FLAG_L2_SAT] | flags[FLAG_HEAD_SAT] |
        flags[FLAG_OUT_SAT] | flags[FLAG_POS_SAT];
  endfunction

  // Corrected centroid sat(floor((mean + correction) / 8), 0, 63), floor toward minus infinity
  function automatic bit [5:0] corrected(bit [8:0] mean, bit signed [9:0] correction);
    int sum = int'(mean) + int'(correction);
    int floored = (sum >= 0) ? sum / 8 : -((-sum + 7) / 8);
    if (floored < 0) return 6'd0;
    if (floored > CENTROID_MAX) return 6'(CENTROID_MAX);
    return 6'(floored);
  endfunction

  // Output words of a valid crossing and the counter events they raise
  function automatic pack_out_t pack(pack_in_t x);
    pack_out_t result;
    int slot_of_word[3];
    int kept;
    bit layer_any;
    bit clamp_any;
    bit cut_any;
    bit [31:0] header;
    int event_flag[6] = '{
        FLAG_FEAT_SAT,
        FLAG_L1_SAT,
        FLAG_L2_SAT,
        FLAG_HEAD_SAT,
        FLAG_OUT_SAT,
        FLAG_EXP_CLAMP
    };

    result = '{default: '0};
    kept = 0;
    layer_any = 1'b0;
    clamp_any = 1'b0;
    cut_any = 1'b0;

    // Quality cut and crossing flags
    for (int slot = 0; slot < 3; slot++) begin
      if (!x.valid[slot]) continue;
      layer_any |= layer_saturated(x.flags[slot]);
      clamp_any |= x.flags[slot][FLAG_EXP_CLAMP];
      for (int kind = 0; kind < 6; kind++) begin
        result.cluster_counts[2*kind+:2] += 2'(x.flags[slot][event_flag[kind]]);
      end
      if (x.quality[slot] >= x.qthr) begin
        slot_of_word[kept] = slot;
        kept++;
      end else begin
        cut_any = 1'b1;
        result.cluster_counts[12+:2] += 2'd1;
      end
      result.cluster_counts[14+:2] += 2'(x.flags[slot][FLAG_POS_SAT]);
    end

    // Order kept clusters by energy, lower rank first on ties
    for (int pass = 0; pass < kept; pass++) begin
      for (int word = 0; word + 1 < kept; word++) begin
        int first = slot_of_word[word];
        int second = slot_of_word[word+1];
        if (x.energy[second] > x.energy[first] ||
            (x.energy[second] == x.energy[first] && second < first)) begin
          slot_of_word[word]   = second;
          slot_of_word[word+1] = first;
        end
      end
    end

    // Header and cluster words
    header = '0;
    header[31:20] = x.bc;
    header[19] = 1'b1;
    header[18] = x.bank;
    header[17:16] = 2'(kept);
    header[15] = x.status[XST_LINK_ERR];
    header[14] = x.status[XST_MISALIGNED];
    header[13] = x.status[XST_CELL_SAT];
    header[12] = x.status[XST_SEED_OVF];
    header[11] = layer_any;
    header[10] = clamp_any;
    header[9] = cut_any;
    header[8] = x.status[XST_TEST_PATTERN];
    header[7] = x.status[XST_BC0];
    result.words[31:0] = header;
    for (int word = 0; word < kept; word++) begin
      int slot = slot_of_word[word];
      result.words[32*(word+1)+:32] = {
        x.energy[slot],
        corrected(x.ubar[slot], x.du[slot]),
        corrected(x.vbar[slot], x.dv[slot]),
        layer_saturated(x.flags[slot]),
        x.flags[slot][FLAG_EXP_CLAMP],
        x.status[XST_SEED_OVF],
        x.link_error[slot]
      };
    end
    result.crossing_flags = {x.status[XST_SEED_OVF], x.status[XST_CELL_SAT]};
    return result;
  endfunction

  class aa_ctl_ref;

    // Phase, fill and bunch counter
    bit locked;
    int phase;
    int fill_age;
    bit fill_after_relock;
    int bc;
    bit bc_synced;
    bit first_crossing;

    // Configuration
    bit tp_enable;
    bit [2:0] link_delay[NUM_LINKS];
    bit [11:0] link_mask;
    bit [11:0] bc0_preset;
    bit [11:0] orbit_last;
    bit [11:0] tp_links;
    bit [27:0] tp_cells;
    bit [7:0] hold[4];

    // Sticky status and counters
    bit [11:0] link_err_sticky;
    bit write_refused;
    bit unarmed_swap;
    int counter[NUM_COUNTERS];
    bit [7:0] snapshot;
    int snapshot_owner;
    bit [31:8] crc_snapshot[2];
    bit crc_snapshot_fresh[2];

    // Arming requests from the last CTRL write
    bit arm_set;
    bit arm_clear;

    function new();
      reset();
    endfunction

    function void reset();
      locked = 1'b0;
      phase = 0;
      fill_age = -1;
      fill_after_relock = 1'b0;
      bc = 0;
      bc_synced = 1'b0;
      first_crossing = 1'b1;
      tp_enable = 1'b0;
      foreach (link_delay[link]) link_delay[link] = 3'd0;
      link_mask  = '0;
      bc0_preset = '0;
      orbit_last = 12'(ORBIT_LAST_RESET);
      tp_links   = '0;
      tp_cells   = '0;
      foreach (hold[lane]) hold[lane] = 8'h00;
      link_err_sticky = '0;
      write_refused = 1'b0;
      unarmed_swap = 1'b0;
      foreach (counter[index]) counter[index] = 0;
      snapshot = 8'h00;
      snapshot_owner = -1;
      foreach (crc_snapshot[bank]) begin
        crc_snapshot[bank] = '0;
        crc_snapshot_fresh[bank] = 1'b0;
      end
      arm_set   = 1'b0;
      arm_clear = 1'b0;
    endfunction

    // Count one event, saturating
    function void count(int index);
      if (counter[index] < COUNTER_MAX) counter[index]++;
    endfunction

    function void count_by(int index, int amount);
      counter[index] += amount;
      if (counter[index] > COUNTER_MAX) counter[index] = COUNTER_MAX;
    endfunction

    // Advance the bunch counter
    function void start_crossing(bit bc0);
      if (first_crossing) bc = 0;
      else if (bc == int'(orbit_last)) bc = 0;
      else bc = (bc + 1) % 4096;
      first_crossing = 1'b0;
      if (bc0) begin
        bc = int'(bc0_preset);
        bc_synced = 1'b1;
      end
    endfunction

    // Expected fill_done in the current cycle: 0, 1, or FILL_EITHER
    function int fill_expect();
      if (fill_age < 0) return 0;
      if (fill_age <= FILL_FALL_LAST) return fill_after_relock ? FILL_EITHER : 0;
      if (fill_age <= FILL_RISE_FIRST - 1) return 0;
      if (fill_age < FILL_RISE_LAST) return FILL_EITHER;
      return 1;
    endfunction

    // Act on the commands of a taken word
    function void take_word(ref decision_t d, input bit [7:0] word);
      d.taken = 1'b1;
      if (!fcmd_word_valid(word)) begin
        d.fcmd_error = 1'b1;
        count(CNT_FCMD);
        return;
      end
      d.bc0 = word[FCMD_BIT_BC0];
      d.resync = word[FCMD_BIT_RESYNC];
      d.link_reset = word[FCMD_BIT_LINK_RESET];
      d.swap = word[FCMD_BIT_BANK_SWAP];
      if (d.resync) begin
        count(CNT_RESYNC);
        link_err_sticky = '0;
      end
      if (d.link_reset) begin
        for (int link = 0; link < NUM_LINKS; link++) counter[CNT_LINK0+link] = 0;
      end
    endfunction

    // Examine one cycle of strobe and fast command
    function decision_t cycle(bit strobe, bit [7:0] word);
      decision_t d;
      d = '{default: 1'b0};

      if (fill_age >= 0) fill_age++;

      if (!locked) begin
        if (strobe) begin
          locked  = 1'b1;
          d.start = 1'b1;
          d.moved = 1'b1;
          take_word(d, word);
          start_crossing(d.bc0);
          phase = 1;
          fill_age = 1;
          fill_after_relock = 1'b0;
        end
        return d;
      end

      if (phase == 0) begin
        d.start = 1'b1;
        if (strobe) take_word(d, word);
        else begin
          d.strobe_error = 1'b1;
          count(CNT_STROBE);
        end
        start_crossing(d.bc0);
      end else if (strobe && fcmd_word_valid(word) && word[FCMD_BIT_RESYNC]) begin
        d.start  = 1'b1;
        d.relock = 1'b1;
        d.moved  = 1'b1;
        take_word(d, word);
        start_crossing(d.bc0);
        fill_age = 1;
        fill_after_relock = 1'b1;
      end else if (strobe) begin
        d.strobe_error = 1'b1;
        count(CNT_STROBE);
      end

      phase = d.start ? 1 : (phase + 1) % CYCLES;
      return d;
    endfunction

    // Link errors of one crossing from aa_rx, taken from the first lock on
    function void link_errors(bit [NUM_LINKS-1:0] errors);
      if (!locked) return;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (errors[link]) count(CNT_LINK0 + link);
      end
      link_err_sticky |= errors;
    endfunction

    // Single-cycle events from the banked store. Swap commands are taken from the first lock
    // on, but slow control runs from the end of reset, so a refusal counts before the lock.
    function void wts_unarmed_swap();
      if (!locked) return;
      count(CNT_UNARMED);
      unarmed_swap = 1'b1;
    endfunction

    function void wts_refused();
      count(CNT_REFUSED);
      write_refused = 1'b1;
    endfunction

    function void wts_swapped();
      if (!locked) return;
      count(CNT_SWAP);
    endfunction

    // Events of one valid output crossing, counters 16 to 24 in register order, then counter 30
    function void out_event(bit [1:0] crossing_flags, bit [15:0] cluster_counts);
      if (crossing_flags[0]) count(CNT_CELL_SAT);
      if (crossing_flags[1]) count(CNT_SEED_OVF);
      for (int kind = 0; kind < 7; kind++) begin
        count_by(CNT_FEAT_SAT + kind, int'(cluster_counts[2*kind+:2]));
      end
      count_by(CNT_POS_SAT, int'(cluster_counts[14+:2]));
    endfunction

    // One correction event of a group (0 weights, 1 registers, 2 control)
    function void upset(int group);
      count(CNT_UPSET_WTS + group);
    endfunction

    // Control-space write and its acknowledge
    function bit write(int addr, bit [7:0] data);
      int first;
      arm_set   = 1'b0;
      arm_clear = 1'b0;
      addr &= 'hFFFF;
      if (addr >= CONTROL_END) return 1'b1;

      first = wide_first(addr);
      if (first >= 0) begin
        int position = addr - first;
        bit [31:0] value;
        if (position < wide_bytes(first) - 1) begin
          hold[position] = data;
          return 1'b1;
        end
        value = '0;
        for (int lane = 0; lane < position; lane++) value[8*lane+:8] = hold[lane];
        value[8*position+:8] = data;
        case (first)
          ADDR_LINK_MASK:  link_mask = value[11:0];
          ADDR_BC0_PRESET: bc0_preset = value[11:0];
          ADDR_ORBIT_LAST: orbit_last = value[11:0];
          ADDR_TP_LINKS:   tp_links = value[11:0];
          default:         tp_cells = value[27:0];
        endcase
        return 1'b1;
      end

      if (addr == ADDR_CTRL) begin
        arm_set   = data[0];
        arm_clear = !data[0];
        tp_enable = data[1];
      end else if (addr == ADDR_CLEAR) begin
        if (data[0]) foreach (counter[index]) counter[index] = 0;
        if (data[1]) begin
          link_err_sticky = '0;
          write_refused = 1'b0;
          unarmed_swap = 1'b0;
        end
      end else if (addr >= ADDR_LINK_DELAY && addr < ADDR_LINK_DELAY + NUM_LINKS) begin
        link_delay[addr-ADDR_LINK_DELAY] = data[2:0];
      end
      return 1'b1;
    endfunction

    function bit [7:0] status(wts_status_t wts);
      return {
        unarmed_swap,
        write_refused,
        wts.blocked,
        wts.armed,
        wts.active_bank,
        fill_expect() == 1,
        bc_synced,
        locked
      };
    endfunction

    // Control-space read, with misalignment live from aa_rx
    function bit [7:0] read(int addr, wts_status_t wts, bit [NUM_LINKS-1:0] misaligned,
                            bit [3*NUM_LINKS-1:0] offset);
      int first;
      addr &= 'hFFFF;
      if (addr >= CONTROL_END) return 8'h00;

      if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + 2 * NUM_COUNTERS) begin
        int index = (addr - ADDR_COUNTERS) / 2;
        bit [15:0] value = 16'(counter[index]);
        if (addr % 2 == 0) begin
          snapshot = value[15:8];
          snapshot_owner = index;
          return value[7:0];
        end
        return (snapshot_owner == index) ? snapshot : value[15:8];
      end

      // Byte 0 of a CRC register is live and loads that register's snapshot of bytes 1 to 4
      if ((addr >= ADDR_CRC_A && addr < ADDR_CRC_A + CRC_BYTES) ||
          (addr >= ADDR_CRC_B && addr < ADDR_CRC_B + CRC_BYTES)) begin
        int bank = (addr >= ADDR_CRC_B) ? 1 : 0;
        int position = addr - ((bank != 0) ? ADDR_CRC_B : ADDR_CRC_A);
        if (position == 0) begin
          crc_snapshot[bank] = wts.crc[bank][31:8];
          crc_snapshot_fresh[bank] = wts.fresh[bank];
          return wts.crc[bank][7:0];
        end
        if (position == CRC_BYTES - 1) return {7'd0, crc_snapshot_fresh[bank]};
        return crc_snapshot[bank][8*position+:8];
      end

      if (addr >= ADDR_LINK_DELAY && addr < ADDR_LINK_DELAY + NUM_LINKS)
        return {5'd0, link_delay[addr-ADDR_LINK_DELAY]};
      // The offset of an aligned link reads zero
      if (addr >= ADDR_MISALIGN && addr < ADDR_MISALIGN + NUM_LINKS) begin
        int link = addr - ADDR_MISALIGN;
        return {misaligned[link], 4'd0, misaligned[link] ? offset[3*link+:3] : 3'd0};
      end
      if (addr == ADDR_LINK_ERR_STICKY) return link_err_sticky[7:0];
      if (addr == ADDR_LINK_ERR_STICKY + 1) return {4'd0, link_err_sticky[11:8]};

      first = wide_first(addr);
      if (first >= 0) begin
        bit [31:0] value;
        case (first)
          ADDR_LINK_MASK:  value = 32'(link_mask);
          ADDR_BC0_PRESET: value = 32'(bc0_preset);
          ADDR_ORBIT_LAST: value = 32'(orbit_last);
          ADDR_TP_LINKS:   value = 32'(tp_links);
          default:         value = 32'(tp_cells);
        endcase
        return value[8*(addr-first)+:8];
      end

      case (addr)
        ADDR_ID:       return ID_VALUE;
        ADDR_REVISION: return REVISION_VALUE;
        ADDR_CTRL:     return {6'd0, tp_enable, wts.armed};
        ADDR_STATUS:   return status(wts);
        default:       return 8'h00;
      endcase
    endfunction

  endclass

endpackage
