// Triplicated register checker bench
`timescale 1ps / 1ps

module aa_tmr_reg_tb;

  localparam int HALF_PERIOD = 893;
  localparam int UPSET_TIME = 900;
  localparam int WIDTH = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam logic [WIDTH-1:0] HELD_VALUE = 3'b010;

  logic             clk;
  logic [      2:0] rst_tree;
  logic             we_word;
  logic [WIDTH-1:0] we_bits;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q_word;
  logic [WIDTH-1:0] q_bits;
  logic             mismatch_word;
  logic             mismatch_bits;

  // One write enable for the word and one per bit
  aa_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .WE_W       (1)
  ) u_word (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (we_word),
      .d       (d),
      .q       (q_word),
      .mismatch(mismatch_word)
  );

  aa_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .WE_W       (WIDTH)
  ) u_bits (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (we_bits),
      .d       (d),
      .q       (q_bits),
      .mismatch(mismatch_bits)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Upset kinds of one scenario step
  typedef enum int {
    COPY,
    TREE,
    COMPARE,
    EVENT,
    WRITE
  } kind_t;

  int steps;
  int errors;
  int events;

  // Count the correction events of the word register
  always @(posedge clk) if (mismatch_word) events++;

  // Wait for the next edge, then move to the upset time inside the cycle
  task automatic next_cycle();
    @(posedge clk);
    #UPSET_TIME;
  endtask

  // Flip one bit of one copy of both registers, as the upset injector does
  task automatic flip_copy(int copy, int bit_index);
    logic [WIDTH-1:0] mask = WIDTH'(1) << bit_index;
    logic [WIDTH-1:0] word_value;
    logic [WIDTH-1:0] bits_value;
    case (copy)
      0: begin
        word_value = u_word.u_copy0.value_reg ^ mask;
        bits_value = u_bits.u_copy0.value_reg ^ mask;
        force u_word.u_copy0.value_reg = word_value;
        force u_bits.u_copy0.value_reg = bits_value;
        #1;
        release u_word.u_copy0.value_reg;
        release u_bits.u_copy0.value_reg;
      end
      1: begin
        word_value = u_word.u_copy1.value_reg ^ mask;
        bits_value = u_bits.u_copy1.value_reg ^ mask;
        force u_word.u_copy1.value_reg = word_value;
        force u_bits.u_copy1.value_reg = bits_value;
        #1;
        release u_word.u_copy1.value_reg;
        release u_bits.u_copy1.value_reg;
      end
      default: begin
        word_value = u_word.u_copy2.value_reg ^ mask;
        bits_value = u_bits.u_copy2.value_reg ^ mask;
        force u_word.u_copy2.value_reg = word_value;
        force u_bits.u_copy2.value_reg = bits_value;
        #1;
        release u_word.u_copy2.value_reg;
        release u_bits.u_copy2.value_reg;
      end
    endcase
  endtask

  // Flip the first comparison stage, which holds one group for three bits
  task automatic flip_compare();
    logic word_value = !u_word.u_compare.group_reg[0];
    logic bits_value = !u_bits.u_compare.group_reg[0];
    force u_word.u_compare.group_reg[0] = word_value;
    force u_bits.u_compare.group_reg[0] = bits_value;
    #1;
    release u_word.u_compare.group_reg[0];
    release u_bits.u_compare.group_reg[0];
  endtask

  // Flip the last comparison stage, which drives mismatch
  task automatic flip_event();
    logic word_value = !u_word.u_compare.g_next.u_next.group_reg[0];
    logic bits_value = !u_bits.u_compare.g_next.u_next.group_reg[0];
    force u_word.u_compare.g_next.u_next.group_reg[0] = word_value;
    force u_bits.u_compare.g_next.u_next.group_reg[0] = bits_value;
    #1;
    release u_word.u_compare.g_next.u_next.group_reg[0];
    release u_bits.u_compare.g_next.u_next.group_reg[0];
  endtask

  // Hold the registers at a value that differs from reset in every bit
  task automatic settle();
    d = HELD_VALUE;
    we_word = 1'b1;
    we_bits = {WIDTH{1'b1}};
    next_cycle();
    we_word = 1'b0;
    we_bits = {WIDTH{1'b0}};
    repeat (6) next_cycle();
  endtask

  // Run one scenario of two steps, the second a number of cycles after the first
  task automatic scenario(string name, kind_t first, int first_copy, kind_t second, int second_copy,
                          int gap);
    $display("tmr_reg bench: %s, %s copy %0d then %s copy %0d %0d cycles later", name, first.name(),
             first_copy, second.name(), second_copy, gap);
    settle();
    apply(first, first_copy);
    for (int cycle = 0; cycle < gap; cycle++) begin
      next_cycle();
      rst_tree = 3'b000;
      we_word  = 1'b0;
      we_bits  = {WIDTH{1'b0}};
    end
    apply(second, second_copy);
    next_cycle();
    rst_tree = 3'b000;
    we_word  = 1'b0;
    we_bits  = {WIDTH{1'b0}};
    repeat (6) next_cycle();
    if (q_word !== expected_word() || q_bits !== expected_word()) begin
      $display("tmr_reg bench: %s left %b and %b, expected %b", name, q_word, q_bits, expected_word());
      errors++;
    end
    steps++;
  endtask

  // A write step leaves the complement of the held value
  logic written;
  function automatic logic [WIDTH-1:0] expected_word();
    return written ? ~HELD_VALUE : HELD_VALUE;
  endfunction

  // Apply one step in the current cycle
  task automatic apply(kind_t kind, int copy);
    case (kind)
      COPY: flip_copy(copy, steps % WIDTH);
      TREE: rst_tree = 3'b001 << copy;
      COMPARE: flip_compare();
      EVENT: flip_event();
      default: begin
        d = ~HELD_VALUE;
        we_word = 1'b1;
        we_bits = {WIDTH{1'b1}};
        written = 1'b1;
        flip_copy(copy, 0);
      end
    endcase
  endtask

  initial begin
    steps = 0;
    errors = 0;
    events = 0;
    written = 1'b0;
    rst_tree = 3'b111;
    we_word = 1'b0;
    we_bits = {WIDTH{1'b0}};
    d = {WIDTH{1'b0}};
    repeat (4) next_cycle();
    rst_tree = 3'b000;

    // Pairs of upsets in consecutive and near cycles, as the fault model allows them. Another
    // copy is never flipped in the cycle after a reset tree pulse, because two copies would be
    // wrong in that cycle.
    for (int gap = 1; gap <= 3; gap++) begin
      scenario("copy then reset tree", COPY, 0, TREE, 1, gap);
      scenario("copy then comparison reset tree", COPY, 1, TREE, 0, gap);
      scenario("reset tree then same copy", TREE, 2, COPY, 2, gap);
      scenario("copy then other copy", COPY, 0, COPY, 1, gap);
      scenario("copy then same copy", COPY, 2, COPY, 2, gap);
      scenario("copy then first comparison stage", COPY, 1, COMPARE, 0, gap);
      scenario("copy then last comparison stage", COPY, 1, EVENT, 0, gap);
      scenario("reset tree then first comparison stage", TREE, 0, COMPARE, 0, gap);
      scenario("reset tree then last comparison stage", TREE, 0, EVENT, 0, gap);
      scenario("first comparison stage then copy", COMPARE, 0, COPY, 2, gap);
      scenario("last comparison stage then copy", EVENT, 0, COPY, 2, gap);
      scenario("reset tree then other reset tree", TREE, 1, TREE, 2, gap);
      written = 1'b0;
    end
    scenario("write with a copy upset then copy", WRITE, 1, COPY, 0, 1);
    written = 1'b0;
    scenario("copy then write with a copy upset", COPY, 2, WRITE, 0, 1);
    written = 1'b0;

    // End with a full reset in the middle of the pattern
    flip_copy(0, 1);
    next_cycle();
    rst_tree = 3'b111;
    repeat (3) next_cycle();
    rst_tree = 3'b000;
    repeat (6) next_cycle();
    if (q_word !== RESET_VALUE || q_bits !== RESET_VALUE) begin
      $display("tmr_reg bench: reset left %b and %b", q_word, q_bits);
      errors++;
    end

    // Make sure that the checker was bound and armed, and that the upsets were seen
    if (!u_word.u_tmr_prop.checking || !u_bits.u_tmr_prop.checking) begin
      $display("tmr_reg bench: the property checker is not armed");
      errors++;
    end
    if (events == 0) begin
      $display("tmr_reg bench: no correction event was raised");
      errors++;
    end

    $display("tmr_reg bench: %0d scenarios, %0d correction events, %0d errors", steps, events, errors);
    if (errors != 0) $fatal(1, "tmr_reg bench: FAIL");
    $display("tmr_reg bench: PASS");
    $finish;
  end

endmodule
