// Banked store reference
package aa_wts_ref_pkg;

  localparam int BANK_SIZE = 'h2000;
  localparam int HOLD_LANES = 5;
  localparam int BLOCK_CROSSINGS = 10;
  localparam int NUM_CELLS = 48;
  localparam int GAIN_ONE = 2048;
  localparam int IMAGE_LAST = 'h09E9;
  localparam bit [31:0] CRC_POLY = 32'hEDB88320;

  // CRC-32 of IEEE 802.3, one byte at a time, bit-serial as in the textbook form
  function automatic bit [31:0] crc32_byte(bit [31:0] state, bit [7:0] data);
    bit [31:0] value = state;
    for (int b = 0; b < 8; b++) begin
      bit feedback = value[0] ^ data[b];
      value = value >> 1;
      if (feedback) value ^= CRC_POLY;
    end
    return value;
  endfunction

  // Constant groups of the bank space table, whose constants from index split on lie at upper
  typedef struct {
    int base;
    int stride;
    int count;
    int bytes;
    int width;
    int split;
    int upper;
  } group_t;

  localparam int GROUPS = 21;

  // Group indices
  localparam int G_GAIN = 0;
  localparam int G_THR = 1;
  localparam int G_SEED_THR = 2;
  localparam int G_NBR = 3;
  localparam int G_FEAT_OFFSET = 4;
  localparam int G_FEAT_SCALE = 5;
  localparam int G_FEAT_SHIFT = 6;
  localparam int G_L1W = 7;
  localparam int G_L1_BIAS = 8;
  localparam int G_L1_MULT = 9;
  localparam int G_L1_SHIFT = 10;
  localparam int G_L2W = 11;
  localparam int G_L2_BIAS = 12;
  localparam int G_L2_MULT = 13;
  localparam int G_L2_SHIFT = 14;
  localparam int G_HW = 15;
  localparam int G_HEAD_BIAS = 16;
  localparam int G_HEAD_MULT = 17;
  localparam int G_HEAD_SHIFT = 18;
  localparam int G_QTHR = 19;
  localparam int G_ESHIFT = 20;

  // Keep the bank map lookups in a class. Verilator compiles a class function once, but
  // inlines a package function at every call with its group loop unrolled, which made the
  // bench take minutes to compile.
  class bank_map;

    static function automatic group_t group(int index);
      case (index)
        G_GAIN:        return '{'h0000, 2, 48, 2, 12, 48, 0};
        G_THR:         return '{'h0060, 3, 48, 3, 18, 48, 0};
        G_SEED_THR:    return '{'h00F0, 3, 1, 3, 18, 1, 0};
        G_NBR:         return '{'h0100, 6, 48, 6, 48, 48, 0};
        G_FEAT_OFFSET: return '{'h0220, 5, 24, 2, 16, 24, 0};
        G_FEAT_SCALE:  return '{'h0222, 5, 24, 2, 12, 24, 0};
        G_FEAT_SHIFT:  return '{'h0224, 5, 24, 1, 5, 24, 0};
        G_L1W:         return '{'h0300, 1, 768, 1, 8, 768, 0};
        G_L1_BIAS:     return '{'h0600, 5, 32, 2, 16, 32, 0};
        G_L1_MULT:     return '{'h0602, 5, 32, 2, 12, 32, 0};
        G_L1_SHIFT:    return '{'h0604, 5, 32, 1, 5, 32, 0};
        G_L2W:         return '{'h0700, 1, 512, 1, 8, 512, 0};
        G_L2_BIAS:     return '{'h0900, 5, 16, 2, 16, 16, 0};
        G_L2_MULT:     return '{'h0902, 5, 16, 2, 12, 16, 0};
        G_L2_SHIFT:    return '{'h0904, 5, 16, 1, 5, 16, 0};
        G_HW:          return '{'h0980, 1, 64, 1, 8, 32, 'h09C0};
        G_HEAD_BIAS:   return '{'h09A0, 5, 4, 2, 16, 2, 'h09E0};
        G_HEAD_MULT:   return '{'h09A2, 5, 4, 2, 12, 2, 'h09E2};
        G_HEAD_SHIFT:  return '{'h09A4, 5, 4, 1, 5, 2, 'h09E4};
        G_QTHR:        return '{'h09B0, 2, 1, 2, 10, 1, 0};
        default:       return '{'h09B2, 1, 1, 1, 4, 1, 0};
      endcase
    endfunction

    // Find the constant that holds a bank offset
    static function automatic bit locate(int offset, output int group_index, output int index);
      group_index = -1;
      index = -1;
      for (int g = 0; g < GROUPS; g++) begin
        group_t entry = group(g);
        for (int region = 0; region < 2; region++) begin
          int first = region ? entry.split : 0;
          int count = region ? entry.count - entry.split : entry.split;
          int relative = offset - (region ? entry.upper : entry.base);
          if (relative < 0 || relative >= entry.stride * count) continue;
          if (relative % entry.stride >= entry.bytes) continue;
          group_index = g;
          index = first + relative / entry.stride;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // First offset of a constant
    static function automatic int first_offset(int group_index, int index);
      group_t entry = group(group_index);
      if (index >= entry.split) return entry.upper + entry.stride * (index - entry.split);
      return entry.base + entry.stride * index;
    endfunction

  endclass

  // Grid coordinates of a cell, row by row
  function automatic void cell_position(int cell_index, output int u, output int v);
    int first = 0;
    for (int row = 0; row < 8; row++) begin
      int low = (row > 4) ? row - 4 : 0;
      int high = (row + 3 < 7) ? row + 3 : 7;
      int cells = high - low + 1;
      if (cell_index < first + cells) begin
        u = low + cell_index - first;
        v = row;
        return;
      end
      first += cells;
    end
    u = -1;
    v = -1;
  endfunction

  function automatic int cell_at(int u, int v);
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      int cu;
      int cv;
      cell_position(cell_index, cu, cv);
      if (cu == u && cv == v) return cell_index;
    end
    return -1;
  endfunction

  // Default neighbor row: the six hexagonal neighbors that exist
  function automatic bit [47:0] hex_row(int cell_index);
    bit [47:0] row;
    int u;
    int v;
    int du[6] = '{1, -1, 0, 0, 1, -1};
    int dv[6] = '{0, 0, 1, -1, 1, -1};
    row = '0;
    cell_position(cell_index, u, v);
    for (int k = 0; k < 6; k++) begin
      int other = cell_at(u + du[k], v + dv[k]);
      if (other >= 0) row[other] = 1'b1;
    end
    return row;
  endfunction

  class aa_wts_ref;

    // Committed constants, one entry per constant of every group
    bit [47:0] value[2][GROUPS][$];
    bit [7:0] hold[HOLD_LANES];

    // Constant in progress: the last bank write judged, when it was a taken byte below the last
    // of its constant
    bit chain_valid;
    bit chain_bank;
    int chain_offset;

    // Swap state
    bit active_bank;
    bit armed;
    int block_left;

    // Bank of every crossing started, and its start cycle
    bit crossing_bank[$];
    longint crossing_start[$];

    // Events of the last call
    bit swapped;
    bit unarmed_swap;
    bit refused;
    bit order_refused;
    int order_refusals;

    // CRC walker: next read, running CRC, results and the edges that decide a pass
    bit walk_bank;
    int walk_offset;
    bit [31:0] running;
    bit [31:0] crc[2];
    bit fresh[2];
    longint pass_first[2];
    longint last_taken[2];
    longint publish_at[2];
    bit [31:0] publish_value[2];
    int published;
    int spoiled;
    longint walker_reads;

    function new();
      reset();
    endfunction

    function void reset();
      for (int bank = 0; bank < 2; bank++) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_t entry = bank_map::group(g);
          value[bank][g].delete();
          for (int index = 0; index < entry.count; index++) begin
            if (g == G_GAIN) value[bank][g].push_back(48'(GAIN_ONE));
            else if (g == G_NBR) value[bank][g].push_back(hex_row(index));
            else value[bank][g].push_back('0);
          end
        end
      end
      foreach (hold[lane]) hold[lane] = 8'h00;
      chain_valid = 1'b0;
      chain_bank = 1'b0;
      chain_offset = -1;
      active_bank = 1'b0;
      armed = 1'b0;
      block_left = 0;
      crossing_bank.delete();
      crossing_start.delete();
      swapped = 1'b0;
      unarmed_swap = 1'b0;
      refused = 1'b0;
      order_refused = 1'b0;
      walk_bank = 1'b0;
      walk_offset = 0;
      running = '0;
      for (int bank = 0; bank < 2; bank++) begin
        crc[bank] = '0;
        fresh[bank] = 1'b0;
        pass_first[bank] = -1;
        last_taken[bank] = -1_000_000;
        publish_at[bank] = -1;
        publish_value[bank] = '0;
      end
    endfunction

    // A byte taken into a bank at an edge clears its FRESH bit
    function void taken(bit bank, longint edge_number);
      last_taken[bank] = edge_number;
      fresh[bank] = 1'b0;
    endfunction

    // Publish a pass three edges after its last read, unless a byte was taken from F - 1 on
    function void publish(longint edge_number);
      for (int bank = 0; bank < 2; bank++) begin
        if (publish_at[bank] != edge_number) continue;
        publish_at[bank] = -1;
        if (last_taken[bank] >= pass_first[bank] - 1) begin
          spoiled++;
        end else begin
          crc[bank] = publish_value[bank];
          fresh[bank] = 1'b1;
          published++;
        end
      end
    endfunction

    // One walker read at the edge that ends its store cycle, of another offset if one is forced
    function void walk(longint edge_number, int forced_offset = -1);
      bit [7:0] data = read(walk_bank, (forced_offset >= 0) ? forced_offset : walk_offset);
      if (walk_offset == 0) begin
        pass_first[walk_bank] = edge_number;
        running = '1;
      end
      running = crc32_byte(running, data);
      walker_reads++;
      if (walk_offset == IMAGE_LAST) begin
        publish_at[walk_bank] = edge_number + 3;
        publish_value[walk_bank] = ~running;
        walk_offset = 0;
        walk_bank = !walk_bank;
      end else begin
        walk_offset++;
      end
    endfunction

    // CRC of a whole bank image as it stands
    function bit [31:0] image_crc(bit bank);
      bit [31:0] value = '1;
      for (int offset = 0; offset <= IMAGE_LAST; offset++) value = crc32_byte(value, read(bank, offset));
      return ~value;
    endfunction

    // Blocked level, counting a crossing start seen in this cycle
    function bit blocked(bit starting = 1'b0);
      return armed || block_left > int'(starting);
    endfunction

    function bit [47:0] get(bit bank, int group_index, int index);
      return value[bank][group_index][index];
    endfunction

    // Backdoor load of a whole constant, as the testbench writes the copies
    function void set(bit bank, int group_index, int index, bit [47:0] data);
      group_t entry = bank_map::group(group_index);
      value[bank][group_index][index] = data & ((48'd1 << entry.width) - 48'd1);
    endfunction

    // Whether the constant in progress stands at the byte below this one, in the same bank
    function bit follows(bit bank, int offset);
      return chain_valid && chain_bank == bank && chain_offset == offset - 1;
    endfunction

    // One bank-space byte and its acknowledge
    function bit write(bit bank, int offset, bit [7:0] data, bit starting = 1'b0);
      int group_index;
      int index;
      int position = 0;
      int bytes = 1;
      bit bank_refused;
      bit located = bank_map::locate(offset, group_index, index);
      if (located) begin
        position = offset - bank_map::first_offset(group_index, index);
        bytes = bank_map::group(group_index).bytes;
      end

      // Judge by the bank rules, and a byte above the first also by the constant in progress
      bank_refused = bank == active_bank || blocked(starting);
      order_refused = !bank_refused && position > 0 && !follows(bank, offset);
      refused = bank_refused || order_refused;
      if (order_refused) order_refusals++;

      // End the constant in progress at every bank write judged, start one at a taken lower byte
      chain_valid = !refused && position < bytes - 1;
      chain_bank = bank;
      chain_offset = offset;
      if (refused || !located) return !refused;

      if (position < bytes - 1) begin
        hold[position] = data;
      end else begin
        bit [47:0] assembled = '0;
        for (int lane = 0; lane < position; lane++) assembled[8*lane+:8] = hold[lane];
        assembled[8*position+:8] = data;
        set(bank, group_index, index, assembled);
      end
      return 1'b1;
    endfunction

    // Committed byte of either bank
    function bit [7:0] read(bit bank, int offset);
      int group_index;
      int index;
      if (!bank_map::locate(offset, group_index, index)) return 8'h00;
      begin
        int position = offset - bank_map::first_offset(group_index, index);
        bit [47:0] stored = value[bank][group_index][index];
        return stored[8*position+:8];
      end
    endfunction

    // CTRL.ARM writes
    function void arm_set();
      armed = 1'b1;
    endfunction

    function void arm_clear();
      armed = 1'b0;
    endfunction

    // A crossing starts, with or without a bank-swap command
    function void start(longint cycle, bit swap_command);
      swapped = 1'b0;
      unarmed_swap = 1'b0;
      if (block_left > 0) block_left--;
      if (swap_command) begin
        if (armed) begin
          active_bank = !active_bank;
          armed = 1'b0;
          block_left = BLOCK_CROSSINGS;
          swapped = 1'b1;
        end else begin
          unarmed_swap = 1'b1;
        end
      end
      crossing_bank.push_back(active_bank);
      crossing_start.push_back(cycle);
    endfunction

  endclass

endpackage
