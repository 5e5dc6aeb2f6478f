// Link, fast-command and strobe stimulus

// Payload modes
localparam int PAY_EMPTY = 0;
localparam int PAY_SHOWER = 1;
localparam int PAY_RANDOM = 2;
localparam int PAY_FULL = 3;
localparam int PAY_ALTERNATE = 4;
localparam int PAY_GENERATOR = 5;

// Link error kinds
localparam bit [1:0] ERR_NONE = 2'd0;
localparam bit [1:0] ERR_PARITY = 2'd1;
localparam bit [1:0] ERR_BC = 2'd2;
localparam bit [1:0] ERR_HEADER = 2'd3;

// One planned crossing as the links and fast commands present it
typedef struct {
  bit [`AA_CODES_W-1:0] codes;
  bit [7:0] fcmd;
  bit [2*LINKS-1:0] errors;
  bit [11:0] bc;
} plan_t;

// A crossing the test asks for explicitly
typedef struct {
  bit has_codes;
  bit [`AA_CODES_W-1:0] codes;
  bit [7:0] fcmd;
  bit [2*LINKS-1:0] errors;
} directed_t;

plan_t plan[longint];
longint plan_next;
directed_t directed_q[$];

// Traffic settings
int payload_mode;
int link_error_percent;
int bc0_every;
int shower_count;

// Register shadows used to present the links
int link_delay[LINKS];
bit [11:0] bc0_preset;
bit [11:0] orbit_last;
bit [7:0] preset_low;
bit [7:0] orbit_low;

// Schedule state
bit tb_locked;
longint grid_origin;
longint fill_origin;
longint crossing_index;
longint crossings_sent;
longint strobes_taken;

// Requests from the tests
int reset_request;
int reset_length;
longint reset_rise;
longint reset_fall;
bit auto_lock;
int relock_phase;
bit [7:0] relock_fcmd;
int stray_phase;
bit [7:0] stray_fcmd;
int missing_strobes;
bit garbage_enable;

// Crossing observers
bit collect_slots;
chandle shower_gen;
int generator_mode;

// Next crossing from the model's shower generator
function automatic bit [`AA_CODES_W-1:0] generator_payload();
  bit [`AA_CODES_W-1:0] codes;
  if (shower_gen == null) shower_gen = aa_shower_new(seed, generator_mode);
  aa_shower_next(shower_gen, codes);
  return codes;
endfunction

// Fast-command word with odd parity
function automatic bit [7:0] fcmd_word(bit bc0, bit resync, bit link_reset, bit swap);
  bit [7:0] word = {4'b0000, swap, link_reset, resync, bc0};
  word[7] = ~^word[6:0];
  return word;
endfunction

// A fast-command word is acted on only with odd parity and clear reserved bits
function automatic bit fcmd_valid(bit [7:0] word);
  return (^word) && (word[6:4] == 3'b000);
endfunction

// Set all stimulus state to its reset defaults
function automatic void stim_reset_shadows();
  for (int link = 0; link < LINKS; link++) link_delay[link] = 0;
  bc0_preset = 12'd0;
  orbit_last = `AA_ORBIT_LAST_RESET;
  plan.delete();
  plan_next = 0;
  crossing_index = -1;
endfunction

function automatic void stim_init();
  grid_init();
  stim_reset_shadows();
  directed_q.delete();
  payload_mode = PAY_EMPTY;
  link_error_percent = 0;
  bc0_every = 0;
  shower_count = 0;
  tb_locked = 0;
  grid_origin = 0;
  fill_origin = 0;
  crossings_sent = 0;
  strobes_taken = 0;
  reset_request = 0;
  reset_length = 8;
  reset_rise = 0;
  reset_fall = -100;
  auto_lock = 1;
  relock_phase = -1;
  relock_fcmd = 8'h80;
  stray_phase = -1;
  stray_fcmd = 8'h80;
  missing_strobes = 0;
  garbage_enable = 1;
  collect_slots = 0;
  shower_gen = null;
  generator_mode = 0;
  upsets_copy = 0;
  upsets_copy_wts = 0;
  upsets_copy_uncertain = 0;
  upsets_copy_phase = 0;
  upsets_event = 0;
  upsets_event_wts = 0;
  upsets_single = 0;
  upsets_sync = 0;
  glitches = 0;
  score_init();
  i2c_init();
endfunction

// Random code with a given exponent
function automatic bit [6:0] random_code(int exponent);
  return cell_code(exponent, $urandom_range(7));
endfunction

// Raise a cell_number to at least the given code
function automatic void raise_cell(ref bit [`AA_CODES_W-1:0] codes, input int cell_number,
                                   input bit [6:0] code);
  if (cell_number < 0) return;
  if (codes[7*cell_number+:7] < code) codes[7*cell_number+:7] = code;
endfunction

// Shower around a center cell_number with a falling lateral profile
function automatic void add_shower(ref bit [`AA_CODES_W-1:0] codes, input int center,
                                  input int exponent);
  /*verilator no_inline_task*/
  int ring1[$];
  int ring2[$];
  raise_cell(codes, center, random_code(exponent));
  neighbors(center, ring1);
  foreach (ring1[k]) begin
    if (exponent > 2) raise_cell(codes, ring1[k], random_code(exponent - 2 - $urandom_range(1)));
    neighbors(ring1[k], ring2);
    foreach (ring2[j]) begin
      if (exponent > 5) raise_cell(codes, ring2[j], random_code(exponent - 5));
    end
  end
endfunction

// Sprinkle low noise over the crossing
function automatic void add_noise(ref bit [`AA_CODES_W-1:0] codes, input int percent,
                                  input bit fill_all);
  for (int cell_number = 0; cell_number < CELLS; cell_number++) begin
    if (fill_all || $urandom_range(99) < percent) raise_cell(codes, cell_number, random_code(1 + $urandom_range(1)));
  end
endfunction

// Payload of the next planned crossing in the current mode
function automatic bit [`AA_CODES_W-1:0] next_payload(longint index);
  /*verilator no_inline_task*/
  bit [`AA_CODES_W-1:0] codes = '0;
  int centers[3] = '{9, 25, 40};
  case (payload_mode)
    PAY_SHOWER: begin
      int count = (shower_count > 0) ? shower_count : 1 + $urandom_range(2);
      for (int k = 0; k < count; k++) add_shower(codes, $urandom_range(CELLS - 1), 6 + $urandom_range(8));
      add_noise(codes, 10, 0);
    end
    PAY_RANDOM: begin
      int density = $urandom_range(100);
      for (int cell_number = 0; cell_number < CELLS; cell_number++) begin
        if ($urandom_range(99) < density) codes[7*cell_number+:7] = 7'($urandom);
      end
    end
    PAY_FULL: begin
      for (int k = 0; k < 3; k++) add_shower(codes, centers[k] + $urandom_range(1), 9 + $urandom_range(4));
      add_noise(codes, 100, 1);
    end
    PAY_ALTERNATE: begin
      if (index % 2 == 0) add_shower(codes, $urandom_range(CELLS - 1), 8 + $urandom_range(6));
    end
    PAY_GENERATOR: begin
      codes = generator_payload();
    end
    default: codes = '0;
  endcase
  return codes;
endfunction

// Plan crossings up to the given index
function automatic void plan_until(longint index);
  while (plan_next <= index) begin
    plan_t entry;
    bit [11:0] previous_bc;
    entry.codes = next_payload(plan_next);
    entry.fcmd = 8'h80;
    entry.errors = '0;
    if (bc0_every > 0 && plan_next % bc0_every == 0) entry.fcmd = fcmd_word(1, 0, 0, 0);
    if (link_error_percent > 0) begin
      for (int link = 0; link < LINKS; link++) begin
        if ($urandom_range(99) < link_error_percent) entry.errors[2*link+:2] = 2'($urandom_range(1, 3));
      end
    end
    if (directed_q.size() > 0) begin
      directed_t request = directed_q.pop_front();
      if (request.has_codes) entry.codes = request.codes;
      entry.fcmd = request.fcmd;
      entry.errors = request.errors;
    end

    // Count the bunch the way the specification does
    previous_bc = plan.exists(plan_next - 1) ? plan[plan_next-1].bc : 12'hFFF;
    if (fcmd_valid(entry.fcmd) && entry.fcmd[`AA_FCMD_BC0]) entry.bc = bc0_preset;
    else if (plan_next == 0) entry.bc = 12'd0;
    else if (previous_bc == orbit_last) entry.bc = 12'd0;
    else entry.bc = previous_bc + 12'd1;
    plan[plan_next] = entry;
    plan_next++;
  end
endfunction

// One link word with its header and an optional fault
function automatic bit [31:0] link_word(bit [27:0] cells, bit [2:0] bc, bit [1:0] fault);
  bit [31:0] word = {bc, 1'b0, cells};
  word[28] = ~^word;
  case (fault)
    ERR_PARITY: word[28] = ~word[28];
    ERR_BC: begin
      word[31:29] = word[31:29] + 3'($urandom_range(1, 7));
      word[28] = 1'b0;
      word[28] = ~^word;
    end
    ERR_HEADER: word[29+$urandom_range(2)] = ~word[29+$urandom_range(2)];
    default: ;
  endcase
  return word;
endfunction

// Words on the twelve links at the strobe of crossing index n
function automatic bit [`AA_LINKS_W-1:0] link_words(longint index);
  /*verilator no_inline_task*/
  bit [`AA_LINKS_W-1:0] words;
  for (int link = 0; link < LINKS; link++) begin
    longint source = index + link_delay[link];
    plan_until(source);
    words[32*link+:32] = link_word(plan[source].codes[28*link+:28], plan[source].bc[2:0],
                                   plan[source].errors[2*link+:2]);
  end
  return words;
endfunction

// Random words for cycles whose values must be ignored
function automatic bit [`AA_LINKS_W-1:0] garbage_words();
  bit [`AA_LINKS_W-1:0] words;
  for (int k = 0; k < LINKS; k++) words[32*k+:32] = $urandom;
  return words;
endfunction

// Forget planned crossings that every link has presented
function automatic void plan_trim();
  longint key;
  while (plan.first(key) && key < crossing_index - 1) plan.delete(key);
endfunction

// Hand a crossing to the model and record its words
function automatic void model_crossing(bit offphase, int phase, bit has_strobe,
                                       bit [`AA_LINKS_W-1:0] links, bit [7:0] fcmd, output bit taken);
  bit [127:0] words;
  taken = 1;
  if (offphase) taken = aa_model_strobe_at_phase(model, links, fcmd, phase, words);
  else aa_model_crossing(model, links, fcmd, has_strobe, words);
  probe_crossing(offphase, phase, has_strobe, links, fcmd, taken, words);
  if (taken) begin
    expect_crossing(cyc + LATENCY, crossing_index, words);
    reader_crossing(cyc, crossing_index, words[`AA_HDR_BANK]);
    crossings_sent++;
  end
endfunction

// Give the model edge B1 once the trees have stayed released for one more
// edge, so that a single released cycle in mid-reset starts no walker
longint tree_release = -100;
bit tree_reset_last;

function automatic void model_release();
`ifndef AA_TB_GATE
  bit tree = aa_chk_pkg::tb_reset;
  if (tree_reset_last && !tree) tree_release = cyc;
  else if (!tree && cyc == tree_release + 1) aa_model_reset_release(model, tree_release);
  tree_reset_last = tree;
`else
  if (!rst && cyc == reset_fall + 3) aa_model_reset_release(model, reset_fall + 2);
`endif
endfunction

// Drive the inputs of the current cycle
task automatic drive_cycle();
  bit [`AA_LINKS_W-1:0] links = garbage_enable ? garbage_words() : '0;
  bit [7:0] fcmd = garbage_enable ? 8'($urandom) : 8'h00;
  bit strobe = 1'b0;
  bit taken;
  int phase = tb_locked ? int'((cyc - grid_origin) % XC) : -1;

  // Judge control bytes before the crossing that starts in this cycle and bank
  // bytes after it, because the blocked window ends at that start. In reset
  // no crossing starts, and every byte goes ahead of a model reset.
  i2c_flush(cyc, !rst);

  // Hardware reset, started away from the crossing edge
  if (!rst && reset_request > 0 && (!tb_locked || phase == 4)) begin
    rst = 1'b1;
    reset_rise = cyc;
    reset_length = reset_request;
    reset_request = 0;
    $display("[%0d] hardware reset for %0d cycles", cyc, reset_length);
  end else if (rst && cyc - reset_rise >= reset_length) begin
    rst = 1'b0;
    reset_fall = cyc;
  end
  // The block enters reset at the second edge that samples rst high, even when
  // rst has fallen by then
  if (cyc == reset_rise + 2 && (rst || cyc == reset_fall)) begin
    aa_model_reset(model);
    stim_reset_shadows();
    score_reset();
    reader_reset();
    tb_locked = 0;
  end
  model_release();

  if (rst || cyc <= reset_fall + 1) begin
    // Strobes in reset must be ignored
    strobe = (cyc % XC == 0);
  end else if (!tb_locked) begin
    if (auto_lock) begin
      crossing_index = 0;
      links = link_words(crossing_index);
      plan_until(crossing_index);
      fcmd = plan[crossing_index].fcmd;
      strobe = 1'b1;
      model_crossing(1, 0, 1, links, fcmd, taken);
      if (!taken) tb_error("model did not lock on the first strobe");
      tb_locked = 1;
      grid_origin = cyc;
      fill_origin = cyc;
      strobes_taken++;
      $display("[%0d] locked", cyc);
    end
  end else if (phase == 0) begin
    crossing_index++;
    links = link_words(crossing_index);
    fcmd = plan[crossing_index].fcmd;
    if (missing_strobes > 0) begin
      missing_strobes--;
      model_crossing(0, 0, 0, links, fcmd, taken);
    end else begin
      strobe = 1'b1;
      model_crossing(0, 0, 1, links, fcmd, taken);
    end
    plan_trim();
  end else if (phase == relock_phase) begin
    crossing_index++;
    links = link_words(crossing_index);
    fcmd = relock_fcmd;
    strobe = 1'b1;
    relock_phase = -1;
    score_relock(cyc, phase);
    reader_relock(cyc);
    model_crossing(1, phase, 1, links, fcmd, taken);
    if (!taken) begin
      tb_error($sformatf("model did not take the relock strobe at phase %0d", phase));
      crossing_index--;
    end else begin
      grid_origin = cyc;
      fill_origin = cyc;
      $display("[%0d] relocked from phase %0d", cyc, phase);
    end
  end else if (phase == stray_phase) begin
    strobe = 1'b1;
    fcmd = stray_fcmd;
    stray_phase = -1;
    model_crossing(1, phase, 1, links, fcmd, taken);
    if (taken) tb_error($sformatf("model took a stray strobe at phase %0d", phase));
  end

  i2c_flush(cyc);

  s_strobe = strobe;
  s_link_data = links;
  s_fcmd = fcmd;
endtask

// Present a directed crossing
function automatic void queue_crossing(bit has_codes, bit [`AA_CODES_W-1:0] codes, bit [7:0] fcmd,
                                       bit [2*LINKS-1:0] errors);
  /*verilator no_inline_task*/
  directed_t request;
  request.has_codes = has_codes;
  request.codes = codes;
  request.fcmd = fcmd;
  request.errors = errors;
  directed_q.push_back(request);
endfunction

// Wait whole crossings
task automatic wait_crossings(int count);
  /*verilator no_inline_task*/
  repeat (count * XC) @(posedge clk);
  #4;
endtask

// Wait until the directed queue has been planned and presented
task automatic drain_directed();
  /*verilator no_inline_task*/
  wait (directed_q.size() == 0);
  wait_crossings(9);
endtask

// Hardware reset in mid-traffic
task automatic hw_reset(int cycles);
  /*verilator no_inline_task*/
  reset_request = cycles;
  wait (rst == 1'b1);
  wait (rst == 1'b0);
  #4;
endtask

// Drive the stimulus every cycle, then check the cycle in the same time point.
// The checks read only registered state, so the new inputs cannot reach them.
initial begin
  rst = 1'b1;
  reset_rise = 0;
  reset_length = 8;
  s_strobe = 1'b0;
  s_link_data = '0;
  s_fcmd = 8'h00;
  forever begin
    @(posedge clk);
    #1;
    drive_cycle();
`ifndef AA_TB_GATE
    check_cycle();
`endif
  end
end
