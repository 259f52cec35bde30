// Unconstrained pin stimulus for ucs_element against the reference model: random and held
// frame starts, resets at any edge (also while a frame start is still in the delay line),
// active bits in any cycle, random swap and acknowledgements; every pin compared every edge.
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
    forever #5 clk = ~clk;
  end

  // Run settings (plusargs) and the counts of what the run exercised.
  ucs_element_model model;
  string test_name = "fuzz";
  int seed = 1;
  int cycles = 20000;
  int frame_start_pct = 8;  // chance of a frame start at an edge, in percent
  int reset_per_mille = 5;  // chance of reset at an edge, per mille
  int active_pct = 10;  // chance of an active bit per input and edge, in percent
  int mismatches = 0;
  int decides = 0;
  int commits = 0;
  int cuts = 0;
  int resets_in_flight = 0;
  bit [31:0] frame_start_history = 0;
  bit [31:0] exp_data;
  bit [3:0] exp_ack;
  string fail_msg = "";

  function automatic void metric(string name, int value);
    $display("METRIC %s %s %0d", test_name, name, value);
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("fs=%d", frame_start_pct));
    void'($value$plusargs("rst=%d", reset_per_mille));
    void'($value$plusargs("act=%d", active_pct));
    process::self().srandom(seed);
    model = new(FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN);

    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      rst_n = (t < 2) ? 1'b0 : ($urandom_range(0, 999) >= reset_per_mille);
      // Occasional extra frame starts give runs of held-high frame start.
      frame_start = ($urandom_range(0, 99) < frame_start_pct) || ($urandom_range(0, 99) < 3);
      for (int i = 0; i < 4; i++) begin
        data_in[8*i+1+:7] = 7'($urandom_range(0, 127));
        data_in[8*i] = ($urandom_range(0, 99) < active_pct);
      end
      route_swap = 1'($urandom_range(0, 1));
      ack_from_output = 4'($urandom_range(0, 15));
      // A reset while a frame start is inside the delay line (or at the pin) clears it.
      if (!rst_n && (frame_start_history & ((32'd1 << (FS_DELAY + 1)) - 1)) != 0)
        resets_in_flight++;
      frame_start_history = {frame_start_history[30:0], frame_start};
      #1;
      model.get_outputs(rst_n, exp_data, exp_ack);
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
      model.step(rst_n, frame_start, data_in, ack_from_output, route_swap);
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
    if (mismatches != 0) fail_msg = $sformatf("%0d pin mismatches against the model", mismatches);
    else if (decides < MinDecides || commits < MinCommits || cuts < MinCuts)
      fail_msg = $sformatf(
          "too little exercised: %0d decides, %0d commits, %0d cuts", decides, commits, cuts
      );
    else if (resets_in_flight < MinResetsInFlight)
      fail_msg = $sformatf("only %0d resets with a frame start in flight", resets_in_flight);
    if (fail_msg == "") begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, fail_msg);
      $fatal(1);
    end
  end
endmodule
