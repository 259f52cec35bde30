// Self-checking bench of ucs_lib_sync: a source flop on its own clock drives the synchronizer;
// a shift-register model of the specification predicts sync_out at every destination edge;
// directed latency, Gray-code stepping, asynchronous reset in operation and reset-synchronizer use.
// Clock periods, phases and waits are run-time values (plusargs and seeded draws).
// verilator lint_off ZERODLY
// Bench state (counts, the source register) starts at its declared value and is updated at
// once inside the edge processes.
// verilator lint_off PROCASSINIT
// verilator lint_off BLKSEQ
module ucs_lib_sync_tb #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
);
  localparam int DefaultSrcPeriod = 2000;
  localparam int DefaultDstPeriod = 3170;
  localparam int MaxPrinted = 10;
  localparam int DefaultSteps = 4000;
  localparam int LatencyTrials = 60;
  // A forward step of the Gray counter seen modulo 2^WIDTH is below half its range.
  localparam int HalfRange = 2 ** (WIDTH - 1);

  int src_period = DefaultSrcPeriod;
  int dst_period = DefaultDstPeriod;
  int src_phase, dst_phase;
  bit clocks_go = 1'b0;
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WIDTH-1:0] src_q;  // the source domain's flop
  logic [WIDTH-1:0] sync_in;
  wire [WIDTH-1:0] sync_out;
  // Tied high in the reset-synchronizer test, the source flop otherwise.
  bit tie_high = 1'b0;
  assign sync_in = tie_high ? {WIDTH{1'b1}} : src_q;

  ucs_lib_sync #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) dut (
      .clk     (dst_clk),
      .rst_n   (rst_n),
      .sync_in (sync_in),
      .sync_out(sync_out)
  );

  initial begin
    wait (clocks_go);
    #(src_phase);
    forever begin
      #(src_period - src_period / 2) src_clk = 1'b1;
      #(src_period / 2) src_clk = 1'b0;
    end
  end
  initial begin
    wait (clocks_go);
    #(dst_phase);
    forever begin
      #(dst_period - dst_period / 2) dst_clk = 1'b1;
      #(dst_period / 2) dst_clk = 1'b0;
    end
  end

  // xorshift32 on a seeded state: the seed fixes every draw.
  int unsigned rng_state;
  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return low + next_rand() % (high - low + 1);
  endfunction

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

  function automatic logic [WIDTH-1:0] to_gray(logic [WIDTH-1:0] bin_value);
    logic [WIDTH-1:0] gray_value;
    gray_value[WIDTH-1] = bin_value[WIDTH-1];
    for (int k = 0; k < WIDTH - 1; k++) gray_value[k] = bin_value[k] ^ bin_value[k+1];
    return gray_value;
  endfunction

  // ---------------------------------------------------------------- source
  // The source flop steps a Gray counter (one bit per change) when src_step is set, or holds.
  int step_pct = 0;
  logic [WIDTH-1:0] src_bin;
  always @(posedge src_clk) begin
    if ((next_rand() % 100) < step_pct) begin
      src_bin <= src_bin + 1'b1;
      src_q   <= to_gray(src_bin + 1'b1);
    end
  end

  // ---------------------------------------------------------------- model
  // sync_out(t) = sync_in(t - STAGES) while rst_n was high from t - STAGES to t, else 0: a
  // chain of STAGES registers cleared by the reset.
  logic [WIDTH-1:0] chain[STAGES];
  longint edges_checked = 0;
  int changes_seen = 0;
  logic [WIDTH-1:0] out_before;
  always @(posedge dst_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) chain[k] <= '0;
    end else begin
      chain[0] <= sync_in;
      for (int k = 1; k < STAGES; k++) chain[k] <= chain[k-1];
    end
  end
  // Compared just after every destination edge and whenever reset changes.
  always @(posedge dst_clk or negedge rst_n) begin
    #1;
    if (sync_out !== chain[STAGES-1])
      fail($sformatf("sync_out %b, model %b", sync_out, chain[STAGES-1]));
    if (sync_out !== out_before) changes_seen++;
    out_before = sync_out;
    edges_checked++;
  end
  // Output falls with the reset, asynchronously: checked between edges, right after it falls.
  int async_checks = 0;
  always @(negedge rst_n) begin
    #1;
    if (sync_out !== '0) fail($sformatf("sync_out %b one time unit after reset fell", sync_out));
    async_checks++;
  end

  // Destination edges counted with the time of the last one, for the latency measurement.
  longint  dst_edges = 0;
  realtime last_dst_edge_time = 0;
  always @(posedge dst_clk) begin
    dst_edges++;
    last_dst_edge_time = $realtime;
  end

  // ---------------------------------------------------------------- tests
  // A change of the input between two destination edges is first seen after the synchronizer
  // at R1 + STAGES (section 2), R1 the first destination edge after the change.
  task automatic test_latency();
    realtime change_time;
    int edge_count;
    longint edges_at_change;
    for (int trial = 0; trial < LatencyTrials; trial++) begin
      step_pct = 0;
      repeat (STAGES + 2) @(posedge dst_clk);
      repeat (draw(0, 3)) @(posedge src_clk);
      @(negedge src_clk) step_pct = 100;
      @(posedge src_clk);  // the source flop steps at this edge
      change_time = $realtime;
      #1 step_pct = 0;
      // A destination edge in the time unit just waited is after the change and counts.
      edges_at_change = dst_edges - ((last_dst_edge_time > change_time) ? 1 : 0);
      while (sync_out !== src_q) begin
        @(posedge dst_clk);
        #1;
      end
      edge_count = int'(dst_edges - edges_at_change);
      // sync_out takes the new value at edge R(STAGES), so logic after it samples it at
      // R(STAGES + 1) = R1 + STAGES.
      if (edge_count != STAGES)
        fail($sformatf(
             "sync_out changed at destination edge %0d after the input, specified %0d",
             edge_count,
             STAGES
             ));
      #(draw(1, src_period));
    end
  endtask

  // A Gray counter stepping at random rates; every value captured is a code the source held.
  task automatic test_gray(int steps);
    logic [WIDTH-1:0] seen_before;
    logic [WIDTH-1:0] bin_now, bin_before, step_size;
    int moves = 0;
    seen_before = '0;
    bin_before  = '0;
    while (moves < steps) begin
      step_pct = (draw(0, 3) == 0) ? 100 : draw(5, 95);
      repeat (draw(
          20, 200
      )) begin
        @(posedge dst_clk);
        #1;
        if (sync_out !== seen_before) begin
          bin_now = '0;
          for (int k = WIDTH - 1; k >= 0; k--)
          bin_now[k] = sync_out[k] ^ ((k == WIDTH - 1) ? 1'b0 : bin_now[k+1]);
          // The destination may skip steps when slower, never go back.
          step_size = bin_now - bin_before;
          if (WIDTH > 1 && int'(step_size) >= HalfRange)
            fail($sformatf("captured code %b steps back from %b", sync_out, seen_before));
          moves++;
          seen_before = sync_out;
          bin_before  = bin_now;
        end
      end
    end
  endtask

  // Reset asserted at random instants while the input moves; out is 0 in reset and STAGES edges
  // after the release (the model compares every edge).
  task automatic test_reset(int rounds);
    step_pct = 60;
    for (int round = 0; round < rounds; round++) begin
      repeat (draw(STAGES + 1, 40)) @(posedge dst_clk);
      #(draw(2, dst_period - 2));
      rst_n = 1'b0;
      repeat (draw(0, 4)) @(posedge dst_clk);
      #(draw(2, dst_period - 2));
      @(posedge dst_clk);
      rst_n <= 1'b1;
    end
  endtask

  // WIDTH 1 with sync_in tied high and rst_n the raw reset: the output rises at the STAGES-th
  // destination edge after the raw reset rises (asynchronously, between edges).
  task automatic test_reset_sync(int rounds);
    int edge_count;
    tie_high = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      repeat (draw(STAGES + 1, 20)) @(posedge dst_clk);
      #(draw(2, dst_period - 2));
      rst_n = 1'b0;
      repeat (draw(0, 3)) @(posedge dst_clk);
      #(draw(2, dst_period - 2));
      rst_n = 1'b1;
      edge_count = 0;
      do begin
        @(posedge dst_clk);
        edge_count++;
        #1;
      end while (sync_out[0] !== 1'b1 && edge_count < 4 * STAGES);
      if (edge_count != STAGES)
        fail($sformatf(
             "reset synchronizer output rose at edge %0d after the release, specified %0d",
             edge_count,
             STAGES
             ));
    end
  endtask

  initial begin
    static int seed = 1;
    static int steps = DefaultSteps;
    int src_phase_arg, dst_phase_arg;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("src_period=%d", src_period));
    void'($value$plusargs("dst_period=%d", dst_period));
    rng_state = 32'h2545_F491 ^ seed;
    if (rng_state == 0) rng_state = 1;
    src_phase_arg = int'(draw(0, src_period - 1));
    dst_phase_arg = int'(draw(0, dst_period - 1));
    void'($value$plusargs("src_phase=%d", src_phase_arg));
    void'($value$plusargs("dst_phase=%d", dst_phase_arg));
    src_phase = src_phase_arg;
    dst_phase = dst_phase_arg;
    src_bin = '0;
    src_q = '0;
    out_before = '0;
    $display(
        "lib_sync bench: WIDTH %0d STAGES %0d, source period %0d, destination period %0d, seed %0d",
        WIDTH, STAGES, src_period, dst_period, seed);
    clocks_go = 1'b1;
    #(draw(1, 3 * dst_period));
    @(posedge dst_clk);
    rst_n <= 1'b1;
    case (test_name)
      "latency": test_latency();
      "gray": test_gray(steps);
      "reset": test_reset(40);
      "reset_sync": begin
        if (WIDTH != 1) finish_test(1'b0, "the reset-synchronizer use is specified for WIDTH 1");
        test_reset_sync(40);
      end
      default: finish_test(1'b0, $sformatf("unknown test '%s'", test_name));
    endcase
    repeat (STAGES + 2) @(posedge dst_clk);
    $display(
        "lib_sync: %0d destination edges checked against the model, %0d output changes, %0d reset checks",
        edges_checked, changes_seen, async_checks);
    if (changes_seen < 10) fail($sformatf("only %0d output changes seen", changes_seen));
    if (test_name != "latency" && test_name != "gray" && async_checks == 0)
      fail("no reset checked");
    finish_test(1'b1, "");
  end
endmodule
