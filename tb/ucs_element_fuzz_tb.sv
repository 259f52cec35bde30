// Unconstrained pin stimulus for ucs_element against the reference model: random and held
// frame starts, resets at any edge (also while a frame start is still in the delay line) and,
// with +arst, asynchronous reset pulses inside cycles, active bits in any cycle, random swap and
// acknowledgements; every pin compared every edge.
module ucs_element_fuzz_tb #(
    parameter int FS_DELAY = 0,
    parameter int NIBBLE_SEL = 0,
    parameter int STRIP_ROUTE = 1,
    parameter int ROUTE_SWAP_EN = 0
);
  import ucs_model_pkg::*;

  localparam int MaxPrinted = 10;
  // Lower bounds on what a run must have exercised, so a quiet run cannot pass.
  localparam int MinDecides = 100;
  localparam int MinCommits = 50;
  localparam int MinCuts = 10;
  localparam int MinResetsInFlight = 3;
  localparam int MinArstEach = 3;
  // Half clock period in time units: fine enough to place a reset edge anywhere in a cycle
  localparam int HalfPeriod = 500;

  logic        clk;
  logic        rst_n = 1'b0;
  logic        frame_start = 1'b0;
  logic [31:0] data_in = 32'h0;
  logic        route_swap = 1'b0;
  logic [ 3:0] ack_from_output = 4'h0;
  wire  [31:0] data_out;
  wire  [ 3:0] ack_to_input;

  ucs_element #(
      .FS_DELAY     (FS_DELAY),
      .NIBBLE_SEL   (NIBBLE_SEL),
      .STRIP_ROUTE  (STRIP_ROUTE),
      .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .route_swap     (route_swap),
      .ack_from_output(ack_from_output),
      .data_out       (data_out),
      .ack_to_input   (ack_to_input)
  );

  initial begin
    clk = 1'b1;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Run settings (plusargs) and the counts of what the run exercised.
  ucs_element_model model;
  string test_name = "fuzz";
  int seed = 1;
  int cycles = 20000;
  int frame_start_pct = 8;  // chance of a frame start at an edge, in percent
  int reset_per_mille = 5;  // chance of reset at an edge, per mille
  int active_pct = 10;  // chance of an active bit per input and edge, in percent
  // Chance, per mille and edge, of an asynchronous reset pulse after the edge: it falls at a
  // random point of the cycle and holds the pin low over 0 to 3 rising edges (at least one if
  // it falls after the falling edge, where the bench drives); released at a falling edge.
  int arst_per_mille = 0;
  int mismatches = 0;
  int decides = 0;
  int commits = 0;
  int cuts = 0;
  int resets_in_flight = 0;
  bit [31:0] frame_start_history = 0;
  bit pin_rst_n;
  int arst_low_edges = 0;  // rising edges the current pulse still holds the pin low
  bit arst_late = 1'b0;  // the pulse falls after the next falling edge: drive the pin high there
  int arst_pulses = 0;
  int arst_short_no_edge = 0;
  int arst_short_one_edge = 0;
  int arst_long = 0;
  int arst_in_line = 0;
  int arst_in_cycle = 0;
  int arst_violations = 0;
  int rising_edges;
  bit [31:0] exp_data;
  bit [3:0] exp_ack;
  string fail_msg = "";

  function automatic void metric(string name, int value);
    $display("METRIC %s %s %0d", test_name, name, value);
  endfunction

  initial begin
    rising_edges = 0;
    forever begin
      @(posedge clk);
      rising_edges++;
    end
  end

  // Pulls rst_n low fall units after the coming rising edge and checks the outputs check units
  // later, before the next rising edge; the bound checkers stay on throughout.
  // Both delays are at least one unit, never the zero delay the scheduler warns of.
  // verilator lint_off ZERODLY
  task automatic arst_pulse(int fall, int check);
    int edges_at_fall;
    #(1 + fall);
    edges_at_fall = rising_edges;
    rst_n = 1'b0;
    #(check);
    if (rising_edges == edges_at_fall) arst_in_cycle++;
    if (data_out !== 32'h0 || ack_to_input !== 4'h0) begin
      arst_violations++;
      if (arst_violations <= MaxPrinted)
        $display(
            "%0d units after an asynchronous reset: data %h ack %b", check, data_out, ack_to_input
        );
    end
  endtask
  // verilator lint_on ZERODLY

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("fs=%d", frame_start_pct));
    void'($value$plusargs("rst=%d", reset_per_mille));
    void'($value$plusargs("act=%d", active_pct));
    void'($value$plusargs("arst=%d", arst_per_mille));
    process::self().srandom(seed);
    model = new(FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN);

    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      if (arst_low_edges > 0) begin
        pin_rst_n = 1'b0;
        arst_low_edges--;
      end else begin
        pin_rst_n = (t < 2) ? 1'b0 : ($urandom_range(0, 999) >= reset_per_mille);
      end
      rst_n = pin_rst_n || arst_late;
      arst_late = 1'b0;
      // Occasional extra frame starts give runs of held-high frame start.
      frame_start = ($urandom_range(0, 99) < frame_start_pct) || ($urandom_range(0, 99) < 3);
      for (int i = 0; i < 4; i++) begin
        data_in[8*i+1+:7] = 7'($urandom_range(0, 127));
        data_in[8*i] = ($urandom_range(0, 99) < active_pct);
      end
      route_swap = 1'($urandom_range(0, 1));
      ack_from_output = 4'($urandom_range(0, 15));
      // A reset while a frame start is inside the delay line (or at the pin) clears it.
      if (!pin_rst_n && (frame_start_history & ((32'd1 << (FS_DELAY + 1)) - 1)) != 0)
        resets_in_flight++;
      frame_start_history = {frame_start_history[30:0], frame_start};
      // Read one unit before the rising edge, after any pulse that fell inside the cycle
      #(HalfPeriod - 1);
      model.get_outputs(pin_rst_n, exp_data, exp_ack);
      if (data_out !== exp_data || ack_to_input !== exp_ack) begin
        mismatches++;
        if (mismatches <= MaxPrinted)
          $display(
              "mismatch at edge %0d: data %h expected %h, ack %b expected %b",
              t,
              data_out,
              exp_data,
              ack_to_input,
              exp_ack
          );
      end
      // A pulse after this edge leaves the flops in reset for the next one, as a reset sampled
      // at this edge would: the model is told of it at this edge
      if (arst_per_mille > 0 && pin_rst_n && $urandom_range(0, 999) < arst_per_mille) begin
        automatic bit late = 1'($urandom_range(0, 1));
        automatic
        int
        fall = late ? HalfPeriod + 2 + $urandom_range(
            0, HalfPeriod - 25
        ) : 1 + $urandom_range(
            0, HalfPeriod - 4
        );
        automatic int check = 1 + $urandom_range(0, 19);
        arst_low_edges = $urandom_range(0, 3);
        if (late && arst_low_edges == 0) arst_low_edges = 1;
        arst_late = late;
        arst_pulses++;
        if (!late && arst_low_edges == 0) arst_short_no_edge++;
        else if (late && arst_low_edges == 1) arst_short_one_edge++;
        else arst_long++;
        if ((frame_start_history & ((32'd1 << ((FS_DELAY > 0) ? FS_DELAY : 1)) - 1)) != 0)
          arst_in_line++;
        fork
          arst_pulse(fall, check);
        join_none
        model.step(1'b0, frame_start, data_in, ack_from_output, route_swap);
      end else begin
        model.step(pin_rst_n, frame_start, data_in, ack_from_output, route_swap);
      end
      decides += int'(model.decide_event());
      commits += int'(model.commit_event());
      cuts += int'(model.cut_event());
    end

    metric("mismatches", mismatches);
    metric("compared_edges", cycles);
    metric("decides", decides);
    metric("commits", commits);
    metric("cuts", cuts);
    metric("resets_with_frame_start_in_flight", resets_in_flight);
    if (arst_per_mille > 0) begin
      metric("cover_arst_pulses", arst_pulses);
      metric("cover_arst_short_no_edge", arst_short_no_edge);
      metric("cover_arst_short_one_edge", arst_short_one_edge);
      metric("cover_arst_long", arst_long);
      metric("cover_arst_checked_in_cycle", arst_in_cycle);
      metric("cover_arst_fs_in_delay_line", arst_in_line);
      metric("arst_violations", arst_violations);
    end
    if (mismatches != 0) fail_msg = $sformatf("%0d pin mismatches against the model", mismatches);
    else if (decides < MinDecides || commits < MinCommits || cuts < MinCuts)
      fail_msg = $sformatf(
          "too little exercised: %0d decides, %0d commits, %0d cuts", decides, commits, cuts
      );
    else if (resets_in_flight < MinResetsInFlight)
      fail_msg = $sformatf("only %0d resets with a frame start in flight", resets_in_flight);
    else if (arst_violations != 0)
      fail_msg = $sformatf(
          "%0d outputs off their reset values inside the cycle of an asynchronous reset",
          arst_violations
      );
    else if (arst_per_mille > 0 && (arst_in_cycle != arst_pulses || arst_short_no_edge < MinArstEach ||
             arst_short_one_edge < MinArstEach || arst_long < MinArstEach ||
             arst_in_line < MinArstEach))
      fail_msg = $sformatf(
          "asynchronous resets: %0d, %0d checked inside their cycle, %0d/%0d/%0d short/across/long, %0d with a frame start in flight",
          arst_pulses,
          arst_in_cycle,
          arst_short_no_edge,
          arst_short_one_edge,
          arst_long,
          arst_in_line
      );
    if (fail_msg == "") begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, fail_msg);
      $fatal(1);
    end
  end
endmodule
