// Self-checking testbench of ucs_trace: every output pin and every APB response against the
// reference model on every edge, while the test sequences of the bench package capture, replay,
// compare, misuse and reset the block, also by pulses between two edges that end an APB
// transfer; each test must reach its cover counts.
module ucs_trace_tb #(
    parameter int CAP_DEPTH = 1024,
    parameter int RPL_DEPTH = 1024,
    parameter int REPEAT_W  = 22
);
  import ucs_trace_model_pkg::*;
  import ucs_trace_tb_pkg::*;

  localparam int MaxPrinted = 12;
  // Edges a run may take: a margin over the longest test, which replays and captures a few
  // saturated entries of 2^REPEAT_W vectors each
  localparam longint CycleBudget = 3_000_000 + 6 * (longint'(1) << REPEAT_W);

  logic        clk;
  logic        rst_n = 1'b0;
  logic        tap_frame_start = 1'b0;
  logic [31:0] tap_data_in = '0;
  logic        tap_route_swap = 1'b0;
  logic [ 3:0] tap_ack_from_output = '0;
  logic [31:0] tap_data_out = '0;
  logic [ 3:0] tap_ack_to_input = '0;
  wire         drv_frame_start;
  wire  [31:0] drv_data_in;
  wire         drv_route_swap;
  wire  [ 3:0] drv_ack_from_output;
  wire         drv_valid;
  wire         irq;

  ucs_apb_if apb (.pclk(clk));

  ucs_trace #(
      .CAP_DEPTH(CAP_DEPTH),
      .RPL_DEPTH(RPL_DEPTH),
      .REPEAT_W (REPEAT_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (apb.psel),
      .penable            (apb.penable),
      .pwrite             (apb.pwrite),
      .paddr              (apb.paddr),
      .pwdata             (apb.pwdata),
      .prdata             (apb.prdata),
      .pready             (apb.pready),
      .pslverr            (apb.pslverr),
      .irq                (irq),
      .tap_frame_start    (tap_frame_start),
      .tap_data_in        (tap_data_in),
      .tap_route_swap     (tap_route_swap),
      .tap_ack_from_output(tap_ack_from_output),
      .tap_data_out       (tap_data_out),
      .tap_ack_to_input   (tap_ack_to_input),
      .drv_frame_start    (drv_frame_start),
      .drv_data_in        (drv_data_in),
      .drv_route_swap     (drv_route_swap),
      .drv_ack_from_output(drv_ack_from_output),
      .drv_valid          (drv_valid)
  );

  initial begin
    clk = 1'b1;
    forever #5 clk = ~clk;
  end

  string test_name = "unknown";
  int unsigned seed = 1;
  bit done = 1'b0;
  ucs_trace_model model;
  ucs_trace_tap tap;
  ucs_trace_apb bus;
  ucs_trace_tests tests;

  function automatic void finish_test(bit passed, string reason);
    if (done) return;
    done = 1'b1;
    if (passed) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1);
    end
  endfunction

  function automatic void metric(string name, longint value);
    $display("METRIC %s %s %0d", test_name, name, value);
  endfunction

  function automatic bit [73:0] tap_vector();
    return {
      tap_ack_to_input,
      tap_ack_from_output,
      tap_route_swap,
      tap_frame_start,
      tap_data_out,
      tap_data_in
    };
  endfunction

  function automatic bit [37:0] drv_pins();
    return {drv_ack_from_output, drv_route_swap, drv_frame_start, drv_data_in};
  endfunction

  // ------------------------------------------------------------ scoreboard
  bit sb_on = 1'b0;
  int sb_mismatches = 0;
  int sb_printed = 0;
  longint sb_edges = 0;
  longint sb_prdata_checked = 0;
  // Replay measured at the pins: vectors driven and the clocks they span, per replay run
  longint drv_vectors = 0;
  longint drv_span = 0;
  longint drv_gaps = 0;
  int drv_first = -1;
  int drv_last = -1;
  int drv_count = 0;

  function automatic void sb_report(string what, bit [63:0] dut_value, bit [63:0] expected);
    sb_mismatches++;
    if (sb_printed < MaxPrinted)
      $display(
          "MISMATCH %s edge %0d %s: design %0h model %0h",
          test_name,
          model.now + 1,
          what,
          dut_value,
          expected
      );
    sb_printed++;
  endfunction

  function automatic void drv_measure(bit valid, bit rpl_run);
    if (valid) begin
      if (drv_first < 0) drv_first = model.now + 1;
      else if (drv_last != model.now) drv_gaps++;
      drv_last = model.now + 1;
      drv_count++;
    end else if (drv_first >= 0 && !rpl_run) begin
      int span = drv_last - drv_first + 1;
      drv_vectors += longint'(drv_count);
      drv_span += longint'(span);
      drv_first = -1;
      drv_count = 0;
    end
  endfunction

  function automatic void check_edge();
    ucs_trc_pins_t pins;
    ucs_trc_outs_t expected;
    bit access;
    pins.rst_n = rst_n;
    pins.psel = apb.psel;
    pins.penable = apb.penable;
    pins.pwrite = apb.pwrite;
    pins.paddr = apb.paddr;
    pins.pwdata = apb.pwdata;
    pins.tap = tap_vector();
    expected = model.outputs(rst_n);
    access = apb.psel && apb.penable;
    sb_edges++;
    if ({drv_pins(), drv_valid} !== {expected.drv, expected.drv_valid})
      sb_report("drive pins {drv, valid}", 64'({drv_pins(), drv_valid}), 64'({
                expected.drv, expected.drv_valid}));
    if (irq !== expected.irq) sb_report("irq", 64'(irq), 64'(expected.irq));
    // PREADY is 0 outside an access phase (pin table), so it is checked on every edge
    if (apb.pready !== expected.pready) sb_report("pready", 64'(apb.pready), 64'(expected.pready));
    else if (access && expected.pready && apb.pslverr !== expected.pslverr)
      sb_report($sformatf("pslverr at 0x%03h", apb.paddr), 64'(apb.pslverr), 64'(expected.pslverr));
    if (expected.prdata_known) begin
      if (access && expected.pready) sb_prdata_checked++;
      if (apb.prdata !== expected.prdata)
        sb_report($sformatf("prdata (paddr 0x%03h)", apb.paddr), 64'(apb.prdata),
                  64'(expected.prdata));
    end
    drv_measure(drv_valid === 1'b1, model.rpl_run(model.now));
    model.step(pins);
  endfunction

  // Per falling edge: the APB master has driven its pins; then the reset and the tap pins for
  // the coming edge are driven, and the outputs (registers since the rising edge) are checked
  initial
    forever begin
      @(negedge clk);
      #1;
      if (tests != null) begin
        rst_n = tests.rst_level;
        {tap_ack_to_input, tap_ack_from_output, tap_route_swap, tap_frame_start, tap_data_out,
         tap_data_in} = tap.next(drv_pins());
      end
      // an asserted reset acts on the registers before the outputs are read
      #1;
      if (sb_on) check_edge();
    end

  // Counter deposits of the saturate test. The design's saturating counter flops are named here
  // by hierarchical path, the only design internals the bench names: each is forced to the
  // test's value from one falling edge to the next (over one rising edge at which it does not
  // count), then released, and keeps that value until it next counts or clears; the model takes
  // the same value at the same moment. The deposit is a jump by design, which the bound
  // checker's one-step rule for the counter refuses: the rule is switched off over the
  // deposit's edge. Verilator 5.052 ignores the scope of $assertoff, so every assertion is off
  // over that one edge (the scoreboard still checks every pin there).
  bit [31:0] deposit_value = '0;
  task automatic force_counter(int counter);
    case (counter)
      UCS_TRC_COUNTER_VECTORS: begin
        $assertoff(0, dut.u_cmp.u_cmp_chk.a_vectors_step);
        force dut.u_cmp.cmp_vectors_q = deposit_value;
      end
      UCS_TRC_COUNTER_MISMATCHES: begin
        $assertoff(0, dut.u_cmp.u_cmp_chk.a_mismatches_step);
        force dut.u_cmp.cmp_mismatches_q = deposit_value;
      end
      UCS_TRC_COUNTER_STREAM_IDX: force dut.u_cmp.cmp_idx_q = deposit_value;
      default: finish_test(1'b0, $sformatf("no counter %0d to deposit in", counter));
    endcase
  endtask

  task automatic release_counter(int counter);
    case (counter)
      UCS_TRC_COUNTER_VECTORS: begin
        release dut.u_cmp.cmp_vectors_q;
        $asserton(0, dut.u_cmp.u_cmp_chk.a_vectors_step);
      end
      UCS_TRC_COUNTER_MISMATCHES: begin
        release dut.u_cmp.cmp_mismatches_q;
        $asserton(0, dut.u_cmp.u_cmp_chk.a_mismatches_step);
      end
      UCS_TRC_COUNTER_STREAM_IDX: release dut.u_cmp.cmp_idx_q;
      default: ;
    endcase
  endtask

  initial
    forever begin
      @(negedge clk);
      #1;
      if (tests != null && tests.deposit_pending) begin
        deposit_value = tests.deposit_value;
        force_counter(tests.deposit_which);
        model.deposit_counter(tests.deposit_which, deposit_value);
        @(negedge clk);
        #1;
        release_counter(tests.deposit_which);
        tests.deposit_pending = 1'b0;
      end
    end

  // APB writes ended by a reset pulse between two edges, for the reset_pulse tests. The master
  // drives the write's setup phase, and for a pulse after the first access edge its access
  // phase too; rst_n falls pulse_fall_ps after that edge and rises pulse_rise_ps after it; the
  // master, reset with the block, drives PSEL and PENABLE 0 from the next edge. The outputs
  // must be at their reset values while rst_n is low (specification, "Reset"), the model
  // takes the reset at the fall. The clock period here is 10 ps (time unit 1 ps): a pulse
  // that falls 110 to 400 ps after the edge and rises by 500 ps at a 2 ns period scales to a
  // fall at 1 or 2 ps and a rise by 4 ps, at least 2 ps later so that the outputs are checked
  // while it is low, and all before the falling edge at 5 ps, where the master and this bench
  // drive their pins. A pulse that lands anywhere else fails the run.
  task automatic reset_pulse_in_transfer();
    realtime edge_t, fall_t, rise_t, next_t;
    bit wait_state = 1'b1;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = tests.pulse_addr;
    apb.pwdata = tests.pulse_data;
    @(posedge clk);
    edge_t = $realtime;
    if (tests.pulse_in_access) begin
      @(negedge clk);
      apb.penable = 1'b1;
      // PREADY as the first access edge samples it
      wait_state  = apb.pready === 1'b0;
      @(posedge clk);
      edge_t = $realtime;
    end
    // the delays are drawn at run time and are at least 1 ps
    // verilator lint_off ZERODLY
    #(tests.pulse_fall_ps * 1ps);
    fall_t = $realtime;
    rst_n  = 1'b0;
    model.reset_between_edges();
    #1ps;
    if ({drv_pins(), drv_valid, irq, apb.pready, apb.pslverr, apb.prdata} !== '0)
      finish_test(1'b0, $sformatf(
                  "reset pulse at %0t: drive pins %h valid %b irq %b pready %b pslverr %b prdata %h while rst_n is low",
                  $realtime,
                  drv_pins(),
                  drv_valid,
                  irq,
                  apb.pready,
                  apb.pslverr,
                  apb.prdata
                  ));
    #((tests.pulse_rise_ps - tests.pulse_fall_ps - 1) * 1ps);
    // verilator lint_on ZERODLY
    rise_t = $realtime;
    rst_n  = 1'b1;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    @(posedge clk);
    next_t = $realtime;
    if (!wait_state || !(fall_t > edge_t && rise_t > fall_t &&
        rise_t < edge_t + realtime'(UCS_TRC_TB_PULSE_RISE_MAX + 1) * 1ps &&
        next_t == edge_t + 10ps && rst_n === 1'b1))
      finish_test(1'b0, $sformatf(
                  "reset pulse did not land as intended: edge %s at %0t, rst_n low %0t to %0t, next edge %0t%s",
                  tests.pulse_in_access ? "s + 1" : "s",
                  edge_t,
                  fall_t,
                  rise_t,
                  next_t,
                  wait_state ? "" : ", PREADY high at the first access edge"
                  ));
    tests.pulses_landed++;
  endtask

  initial
    forever begin
      @(negedge clk);
      #1;
      if (tests != null && tests.pulse_pending) begin
        reset_pulse_in_transfer();
        tests.pulse_pending = 1'b0;
      end
    end

  // Cycle watchdog: a hang fails the run
  initial begin
    longint edges;
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > CycleBudget)
        finish_test(1'b0, $sformatf("cycle watchdog: %0d edges without finishing", edges));
    end
  end

  function automatic void report_metrics();
    metric("edges", sb_edges);
    metric("mismatches", longint'(sb_mismatches));
    metric("prdata_checked", sb_prdata_checked);
    metric("apb_transfers", longint'(apb.transfers));
    metric("drv_vectors", drv_vectors);
    metric("drv_clocks", drv_span);
    metric("drv_gaps", drv_gaps);
    metric("compared_vectors", longint'(model.cov_compared));
    metric("compare_mismatches", longint'(model.cov_mismatch));
    metric("cover_triggers_immediate", longint'(model.cov_trig_kind[UCS_TRC_KIND_IMMEDIATE]));
    metric("cover_triggers_frame", longint'(model.cov_trig_kind[UCS_TRC_KIND_FRAME]));
    metric("cover_triggers_pattern", longint'(model.cov_trig_kind[UCS_TRC_KIND_PATTERN]));
    metric("cover_triggers_software", longint'(model.cov_trig_soft));
    metric("cover_pre_zero", longint'(model.cov_pre_zero));
    metric("cover_pre_one", longint'(model.cov_pre_one));
    metric("cover_pre_mid", longint'(model.cov_pre_mid));
    metric("cover_pre_full", longint'(model.cov_pre_full));
    metric("cover_end_post", longint'(model.cov_end_post));
    metric("cover_end_full", longint'(model.cov_end_full));
    metric("cover_end_stop_armed", longint'(model.cov_end_stop_armed));
    metric("cover_end_stop_post", longint'(model.cov_end_stop_post));
    metric("cover_end_post_exact_fill", longint'(model.cov_end_post_exact_fill));
    metric("cover_record_at_clear", longint'(model.cov_record_at_clear));
    metric("cover_saturated", longint'(model.cov_saturated));
    metric("cover_capture_run_of_ones", longint'(model.cov_cap_run_of_ones));
    metric("cover_replay_run_of_ones", longint'(model.cov_rpl_run_of_ones));
    metric("cover_replay_loops", longint'(model.cov_rpl_loops));
    metric("cover_replay_cont_stop", longint'(model.cov_rpl_cont_stop));
    metric("cover_record_loads", longint'(model.cov_record_load));
    metric("cover_mem_refused_capture", longint'(model.cov_mem_refused_cap));
    metric("cover_mem_refused_replay", longint'(model.cov_mem_refused_rpl));
    metric("cover_mem_refused_writes", longint'(model.cov_mem_refused_write));
    metric("cover_mem_refused_in_row", longint'(model.cov_mem_refused_in_row));
    metric("cover_mem_refused_last_cycle_capture", longint'(model.cov_mem_refused_last[1]));
    metric("cover_mem_refused_last_cycle_replay", longint'(model.cov_mem_refused_last[0]));
    metric("cover_mem_served_first_cycle_capture", longint'(model.cov_mem_served_first[1]));
    metric("cover_mem_served_first_cycle_replay", longint'(model.cov_mem_served_first[0]));
    metric("cover_mem_served_other_engine", longint'(model.cov_mem_served_other));
    metric("cover_errors",
           longint'(model.cov_err_busy_cap) + longint'(model.cov_err_busy_rpl) +
           longint'(model.cov_err_len) + longint'(model.cov_err_zero_cap) +
           longint'(model.cov_err_zero_rpl));
    metric("cover_pslverr", longint'(model.cov_pslverr));
    metric("cover_counter_deposits",
           longint'(model.cov_counter_deposit[UCS_TRC_COUNTER_VECTORS]) +
           longint'(model.cov_counter_deposit[UCS_TRC_COUNTER_MISMATCHES]) +
           longint'(model.cov_counter_deposit[UCS_TRC_COUNTER_STREAM_IDX]));
    metric("cover_counter_held_vectors", longint'(model.cov_counter_held[UCS_TRC_COUNTER_VECTORS]));
    metric("cover_counter_held_mismatches",
           longint'(model.cov_counter_held[UCS_TRC_COUNTER_MISMATCHES]));
    metric("cover_counter_held_stream_idx",
           longint'(model.cov_counter_held[UCS_TRC_COUNTER_STREAM_IDX]));
    metric("last_apb_wait_cycles", longint'(apb.last_wait_cycles));
  endfunction

  initial begin
    string missed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unknown";
      finish_test(1'b0, "no +test=<name> given");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model = new(CAP_DEPTH, RPL_DEPTH, REPEAT_W);
    tap = new();
    bus = new(apb);
    // every transfer completes by access cycle 4, three cycles of PREADY low at most
    // (specification, "Indirect memory access"); a longer wait stops the run
    apb.wait_limit = UCS_TRC_TB_WAIT_MAX;
    // reset from time 0; the scoreboard starts once the first edge has reset the registers
    @(posedge clk);
    @(negedge clk);
    tests = new(bus, model, tap, CAP_DEPTH, RPL_DEPTH, REPEAT_W, test_name, seed);
    sb_on = 1'b1;
    tests.idle(3);
    tests.rst_level = 1'b1;
    tests.idle(3);
    tests.run();
    tests.idle(40);
    report_metrics();
    foreach (model.errors[k]) $display("MODEL %s: %s", test_name, model.errors[k]);
    if (sb_mismatches != 0)
      finish_test(1'b0, $sformatf("%0d pin or read mismatches against the model", sb_mismatches));
    if (model.errors.size() != 0)
      finish_test(1'b0, {"the model could not predict: ", model.errors[0]});
    if (drv_gaps != 0) finish_test(1'b0, $sformatf("%0d gaps inside replayed streams", drv_gaps));
    if (drv_vectors != drv_span)
      finish_test(1'b0, $sformatf("%0d vectors driven over %0d clocks", drv_vectors, drv_span));
    missed = tests.target_missed();
    finish_test(missed == "", missed);
  end

endmodule
