// Self-checking bench of ucs_lib_ram_sp: random reads, writes and idle cycles at random
// addresses against a memory model; read data checked in the cycle after each read, and
// outside it shown to be undefined (neither held, nor the written word, nor the old contents).
// Bench state (counts, the clock) starts at its declared value and is updated at once inside
// the edge processes.
// verilator lint_off PROCASSINIT
// verilator lint_off BLKSEQ
module ucs_lib_ram_sp_tb #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
);
  localparam int AddrW = $clog2(DEPTH);
  localparam int Period = 2000;
  localparam int MaxPrinted = 10;
  localparam int DefaultOps = 20000;
  // Below this word width an undefined value equals a given one too often to be told apart.
  localparam int MinUndefinedWidth = 8;

  logic clk = 1'b0;
  always #(Period / 2) clk = ~clk;
  logic ram_en;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  wire [WIDTH-1:0] ram_rdata;

  ucs_lib_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  string test_name = "";
  int errors = 0;
  string first_error = "";
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR t=%0t: %s", $time, what);
  endfunction
  task automatic finish_test(bit passed, string reason);
    if (passed && errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, errors != 0 ? first_error : reason);
      $fatal(1, "%s", errors != 0 ? first_error : reason);
    end
  endtask

  int unsigned rng_state;
  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int k = 0; k < WIDTH; k++) word[k] = next_rand() > 32'h7FFF_FFFF;
    return word;
  endfunction

  // ---------------------------------------------------------------- model and checks
  logic [WIDTH-1:0] model[int];  // words written since time zero; the rest are unknown
  typedef enum {
    OpIdle,
    OpRead,
    OpWrite
  } op_e;
  op_e last_op = OpIdle;
  op_e prev_op = OpIdle;
  int  last_addr;
  logic [WIDTH-1:0] last_wdata, last_read_value, old_word, last_rdata;
  bit old_known = 1'b0;
  bit have_read = 1'b0;
  longint reads_checked = 0, undefined_cycles = 0, held = 0, passed_through = 0, old_shown = 0;
  longint unchanged_idle = 0, idle_pairs = 0;

  // Just before each edge: the cycle that ends here is judged by the operation of the edge before.
  always @(negedge clk) begin
    case (last_op)
      OpRead: begin
        if (model.exists(last_addr)) begin
          if (ram_rdata !== model[last_addr])
            fail($sformatf(
                 "read of address %0d gave %h, written %h", last_addr, ram_rdata, model[last_addr]
                 ));
          reads_checked++;
        end
        last_read_value = ram_rdata;
        have_read = 1'b1;
      end
      default: begin
        undefined_cycles++;
        if (have_read && ram_rdata === last_read_value) held++;
        if (last_op == OpWrite && ram_rdata === last_wdata) passed_through++;
        if (last_op == OpWrite && old_known && ram_rdata === old_word) old_shown++;
        if (last_op == OpIdle && prev_op == OpIdle) begin
          idle_pairs++;
          if (ram_rdata === last_rdata) unchanged_idle++;
        end
      end
    endcase
    last_rdata = ram_rdata;
  end

  // Drives one operation per edge (between edges) and updates the model at the edge.
  task automatic do_op(op_e op, int addr, logic [WIDTH-1:0] wdata);
    @(negedge clk);
    #1;
    ram_en = (op != OpIdle);
    ram_we = (op == OpWrite);
    // Address and data random during an idle cycle: the design must ignore them.
    ram_addr = AddrW'(addr);
    ram_wdata = wdata;
    @(posedge clk);
    prev_op   = last_op;
    old_known = (op == OpWrite) && model.exists(addr);
    if (old_known) old_word = model[addr];
    if (op == OpWrite) model[addr] = wdata;
    last_op = op;
    last_addr = addr;
    last_wdata = wdata;
  endtask

  function automatic int random_addr(int hot_words);
    // Mostly a few hot words, so that reads follow writes to the same address closely.
    if ((next_rand() % 4) != 0) return int'(next_rand() % hot_words);
    return int'(next_rand() % DEPTH);
  endfunction

  // ---------------------------------------------------------------- tests
  task automatic test_random(int ops);
    int hot = (DEPTH < 8) ? DEPTH : 8;
    // Fill every word once so that every later read is checked.
    for (int addr = 0; addr < DEPTH; addr++) do_op(OpWrite, addr, random_word());
    for (int k = 0; k < ops; k++) begin
      int  pick = int'(next_rand() % 10);
      op_e op = (pick < 4) ? OpRead : (pick < 7) ? OpWrite : OpIdle;
      do_op(op, random_addr(hot), random_word());
    end
    do_op(OpIdle, 0, '0);
  endtask

  // Back-to-back patterns at one address: write then read, read after read, write after read
  // (the next read must see the new word), and a read of every address in order.
  task automatic test_directed();
    int addr;
    logic [WIDTH-1:0] word;
    for (addr = 0; addr < DEPTH; addr++) do_op(OpWrite, addr, random_word());
    for (int k = 0; k < 200; k++) begin
      addr = int'(next_rand() % DEPTH);
      word = random_word();
      do_op(OpWrite, addr, word);
      do_op(OpRead, addr, random_word());
      do_op(OpRead, addr, random_word());
      do_op(OpWrite, addr, ~word);
      do_op(OpRead, addr, random_word());
      do_op(OpIdle, int'(next_rand() % DEPTH), random_word());
      do_op(OpIdle, int'(next_rand() % DEPTH), random_word());
    end
    for (addr = 0; addr < DEPTH; addr++) do_op(OpRead, addr, random_word());
    do_op(OpIdle, 0, '0);
  endtask

  initial begin
    static int seed = 1;
    static int ops = DefaultOps;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops));
    rng_state = 32'hBB67_AE85 ^ seed;
    if (rng_state == 0) rng_state = 1;
    $display("lib_ram bench: WIDTH %0d DEPTH %0d, seed %0d", WIDTH, DEPTH, seed);
    case (test_name)
      "random": test_random(ops);
      "directed": test_directed();
      default: finish_test(1'b0, $sformatf("unknown test '%s'", test_name));
    endcase
    @(negedge clk);
    $display(
        "lib_ram: %0d reads checked; %0d cycles outside a read: held %0d, written word %0d, old word %0d; %0d idle pairs, %0d unchanged",
        reads_checked, undefined_cycles, held, passed_through, old_shown, idle_pairs,
        unchanged_idle);
    $display("METRIC lib_ram %s reads_checked=%0d", test_name, reads_checked);
    if (reads_checked < 100) fail($sformatf("only %0d reads checked", reads_checked));
    // Read data is undefined outside the cycle after a read; the model drives X, a random value
    // in this two-state simulation, which may match by chance (2^-WIDTH). Whether it changes
    // again between two idle cycles is the simulator's choice; it is printed, not checked.
    if (WIDTH >= MinUndefinedWidth) begin
      if (undefined_cycles < 100)
        fail($sformatf("only %0d cycles outside a read", undefined_cycles));
      if (held * 16 > undefined_cycles)
        fail($sformatf(
             "read data held its last read value in %0d of %0d cycles outside a read",
             held,
             undefined_cycles
             ));
      if (passed_through * 16 > undefined_cycles)
        fail($sformatf("read data showed the word being written in %0d cycles", passed_through));
      if (old_shown * 16 > undefined_cycles)
        fail($sformatf("read data showed the overwritten word in %0d cycles", old_shown));
    end
    finish_test(1'b1, "");
  end
endmodule
