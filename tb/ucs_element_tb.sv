// Self-checking testbench of ucs_element: every pin against the reference model on every edge,
// plus cover counts, priority and fairness measured from the pins.
module ucs_element_tb #(
    parameter int FS_DELAY = 0,
    parameter int NIBBLE_SEL = 0,
    parameter int STRIP_ROUTE = 1,
    parameter int ROUTE_SWAP_EN = 0
);
  import ucs_model_pkg::*;
  import ucs_element_tb_pkg::*;

  localparam int FairnessFrames = 4000;
  localparam int MaxPrinted = 10;

  logic        clk;
  logic        rst_n = 1'b1;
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

  // Inputs change at the falling edge, half a period before they are sampled; the outputs are
  // read one time unit before the rising edge, after any asynchronous reset inside the cycle
  initial begin
    clk = 1'b1;
    forever #(UCS_TB_HALF_PERIOD) clk = ~clk;
  end

  string test_name = "unknown";
  int cycle_budget = 0;

  bit done = 1'b0;

  int rising_edges;
  initial begin
    rising_edges = 0;
    forever begin
      @(posedge clk);
      rising_edges++;
    end
  end

  // Asynchronous reset pulses: counts of what the run did, and outputs off their reset values
  // between the fall and the next rising edge
  int arst_pulses = 0;
  int arst_short_no_edge = 0;
  int arst_short_one_edge = 0;
  int arst_long = 0;
  int arst_long_multi = 0;
  int arst_in_cycle = 0;
  int arst_dropped = 0;
  int arst_fs_in_line = 0;
  int arst_violations = 0;
  bit [31:0] fs_pin_history = 0;
  // Pulls rst_n low fall units after the rising edge that follows, checks the outputs check
  // units later, before the next rising edge; the bench's falling-edge drive releases it.
  // Both delays are at least one unit (the planner's check), never the zero delay the
  // scheduler warns of
  // verilator lint_off ZERODLY
  task automatic arst_pulse(int fall, int check);
    int edges_at_fall;
    #(1 + fall);
    edges_at_fall = rising_edges;
    if (data_out !== 32'h0 || ack_to_input !== 4'h0) arst_dropped++;
    rst_n = 1'b0;
    #(check);
    if (rising_edges == edges_at_fall) arst_in_cycle++;
    else arst_violations++;
    if (data_out !== 32'h0 || ack_to_input !== 4'h0) begin
      arst_violations++;
      $display("MISMATCH %s edge %0d: %0d units after an asynchronous reset data_out %08x ack %b",
               test_name, edges_at_fall - 1, check, data_out, ack_to_input);
    end
  endtask
  // verilator lint_on ZERODLY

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

  // Cycle watchdog: a run that outlives its planned edges has stopped making progress
  task automatic watchdog();
    int edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > cycle_budget)
        finish_test(1'b0, $sformatf(
                    "cycle watchdog: %0d edges over a budget of %0d", edges, cycle_budget));
    end
  endtask

  function automatic void metric(string name, int value);
    $display("METRIC %s %s %0d", test_name, name, value);
  endfunction

  initial begin
    automatic ucs_tb_stim stim;
    automatic ucs_tb_analyser mon;
    automatic ucs_element_model model;
    automatic ucs_tb_pins_t rec[$];
    automatic int unsigned seed = 1;
    automatic int fair_out = 0;
    automatic bit no_reset = 1'b0;
    automatic int mismatches = 0;
    automatic int compared = 0;
    automatic int full_known = 0;
    automatic int printed = 0;
    automatic int min_compared;
    automatic string plan_msg;
    automatic string fail_msg = "";

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unknown";
      finish_test(1'b0, "no +test=<name> given");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%d", fair_out)) fair_out = 0;
    if (fair_out < 0 || fair_out > 3) finish_test(1'b0, "+out= must name output 0 to 3");

    stim = new(FS_DELAY, NIBBLE_SEL, ROUTE_SWAP_EN, seed);
    mon  = new(FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN);
    case (test_name)
      "first_edge": stim.build_first_edge();
      "inactive": stim.build_inactive();
      "mixed_prio": stim.build_mixed_prio();
      "all_pairs": stim.build_all_pairs();
      "contest_all": stim.build_contest_all();
      "swap": stim.build_swap();
      "short_frames": stim.build_short_frames();
      "bad_cut": stim.build_bad_cut();
      "bad_held": stim.build_bad_held();
      "bad_late": stim.build_bad_late();
      "bad_early": stim.build_bad_early();
      "bad_ts_active": stim.build_bad_ts_active();
      "bad_long": stim.build_bad_long();
      "reset_mid": stim.build_reset_mid();
      "rand_init": stim.build_rand_init();
      "arst": stim.build_arst();
      "random": stim.build_random();
      "no_reset": begin
        no_reset = 1'b1;
        stim.build_no_reset();
      end
      "fairness": begin
        mon.fair_out = fair_out;
        stim.build_fairness(fair_out, FairnessFrames);
      end
      default: finish_test(1'b0, "unknown test name");
    endcase
    plan_msg = stim.check_plan();
    if (plan_msg != "") finish_test(1'b0, {"stimulus plan: ", plan_msg});

    model = new(FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN);
    if (no_reset) model.power_up_unknown();
    cycle_budget = stim.plan.size() + 8;
    fork
      watchdog();
    join_none

    // Per falling edge: drive in(t), read out(t), compare with the model, then step it
    for (int t = 0; t < stim.plan.size(); t++) begin
      ucs_tb_pins_t pins;
      bit [31:0] exp_data;
      bit [3:0] exp_ack;
      bit [7:0] known;
      @(negedge clk);
      // A pulse falling in the second half of the cycle has not fallen yet: keep the pin high.
      // Every release of rst_n is this falling-edge drive, half a period from either rising
      // edge: synchronous to clk, with half a period of recovery and removal time, which is
      // what the integrator's reset synchronizer provides (the element has none inside).
      rst_n = stim.plan[t].rst_n || (t > 0 && stim.plan[t-1].arst_fall > UCS_TB_HALF_PERIOD);
      frame_start = stim.frame_start_pin(t);
      data_in = stim.plan[t].data_in;
      ack_from_output = stim.plan[t].ack_from_output;
      route_swap = stim.plan[t].route_swap;
      #(UCS_TB_HALF_PERIOD - 1);
      model.get_outputs(rst_n, exp_data, exp_ack);
      known = no_reset ? model.known_mask() : 8'hff;
      if (known != 8'h00) compared++;
      if (known == 8'hff) full_known++;
      for (int o = 0; o < 4; o++) begin
        if (known[o] && data_out[8*o+:8] !== exp_data[8*o+:8]) begin
          mismatches++;
          if (printed < MaxPrinted)
            $display(
                "MISMATCH %s edge %0d data_out[%0d]: design %02x model %02x",
                test_name,
                t,
                o,
                data_out[8*o+:8],
                exp_data[8*o+:8]
            );
          printed++;
        end
        if (known[4+o] && ack_to_input[o] !== exp_ack[o]) begin
          mismatches++;
          if (printed < MaxPrinted)
            $display(
                "MISMATCH %s edge %0d ack_to_input[%0d]: design %0d model %0d",
                test_name,
                t,
                o,
                ack_to_input[o],
                exp_ack[o]
            );
          printed++;
        end
      end
      // A pulse after this edge leaves the flops in reset for the next one: to the model (and
      // the pin analyser) this edge is a reset edge, one edge before the pin is seen low
      model.step(!stim.reset_at(t), frame_start, data_in, ack_from_output, route_swap);
      fs_pin_history = {fs_pin_history[30:0], frame_start};
      if (stim.plan[t].arst_fall != 0) begin
        automatic int low_edges = 0;
        automatic bit late = stim.plan[t].arst_fall > UCS_TB_HALF_PERIOD;
        while (t + 1 + low_edges < stim.plan.size() && !stim.plan[t+1+low_edges].rst_n) low_edges++;
        arst_pulses++;
        if (!late && low_edges == 0) arst_short_no_edge++;
        else if (late && low_edges == 1) arst_short_one_edge++;
        else arst_long++;
        if (low_edges >= 2) arst_long_multi++;
        // frame start between the pin and the frame FSM (its input flop when FS_DELAY is 0)
        if ((fs_pin_history & ((32'd1 << ((FS_DELAY > 0) ? FS_DELAY : 1)) - 1)) != 0)
          arst_fs_in_line++;
        begin
          automatic int fall = stim.plan[t].arst_fall;
          automatic int check = stim.plan[t].arst_check;
          fork
            arst_pulse(fall, check);
          join_none
        end
      end
      pins.rst_n = !stim.reset_at(t);
      pins.frame_start = frame_start;
      pins.data_in = data_in;
      pins.ack_from_output = ack_from_output;
      pins.route_swap = route_swap;
      pins.data_out = data_out;
      pins.ack_to_input = ack_to_input;
      rec.push_back(pins);
    end

    mon.analyse(rec);
    foreach (mon.notes[k]) $display("PIN CHECK %s: %s", test_name, mon.notes[k]);

    metric("cycles", stim.plan.size());
    metric("compared_cycles", compared);
    metric("mismatches", mismatches);
    metric("committed_frames", mon.committed);
    metric("inactive_frames", mon.inactive_frames);
    metric("winner_violations", mon.winner_violations);
    metric("ack_violations", mon.ack_violations);
    metric("priority_checked", mon.priority_checked);
    metric("priority_violations", mon.priority_violations);
    for (int o = 0; o < 4; o++)
    for (int i = 0; i < 4; i++) metric($sformatf("cover_out%0d_won_by_in%0d", o, i), mon.win[o][i]);
    for (int o = 0; o < 4; o++) metric($sformatf("cover_out%0d_contested", o), mon.contested[o]);
    metric("cover_all_outputs_busy", mon.all_busy);
    metric("cover_high_beats_low", mon.high_beats_low);
    metric("cover_cut_ta1", mon.cut_ta1);
    metric("cover_cut_ta2", mon.cut_ta2);
    for (int k = 1; k <= 5; k++) metric($sformatf("cover_frame_%0d_after_ta", k), mon.after_ta[k]);
    metric("cover_fs_held", mon.fs_held);
    metric("longest_frame_after_ta", mon.longest_after_ta);
    metric("cover_late_active", mon.late_active);
    metric("cover_early_active", mon.early_active);
    metric("cover_active_at_ts", mon.active_at_ts);
    metric("cover_active_at_ts_inactive", mon.active_at_ts_inactive);
    metric("cover_reset_in_frame", mon.reset_in_frame);
    metric("cover_reset_in_window", mon.reset_in_window);
    metric("cover_first_edge", mon.first_edge);
    metric("cover_first_edge_all_won", mon.first_edge_full);
    for (int r = 0; r < 4; r++) metric($sformatf("cover_swap_route%0d", r), mon.swap_route[r]);
    for (int r = 0; r < 4; r++) metric($sformatf("cover_noswap_route%0d", r), mon.noswap_route[r]);
    metric("cover_arst_pulses", arst_pulses);
    metric("cover_arst_short_no_edge", arst_short_no_edge);
    metric("cover_arst_short_one_edge", arst_short_one_edge);
    metric("cover_arst_long", arst_long);
    metric("cover_arst_long_multi_edge", arst_long_multi);
    metric("cover_arst_checked_in_cycle", arst_in_cycle);
    metric("cover_arst_outputs_dropped", arst_dropped);
    metric("cover_arst_fs_in_delay_line", arst_fs_in_line);
    metric("arst_violations", arst_violations);
    if (no_reset) metric("full_known_cycles", full_known);
    if (test_name == "fairness") begin
      metric("output", fair_out);
      metric("frames", mon.fair_frames);
      for (int i = 0; i < 4; i++) metric($sformatf("wins_%0d", i), mon.fair_wins[i]);
      metric("max_wait", mon.fair_max_wait);
      metric("violations", mon.fair_violations);
    end

    // Checks shared by every test
    min_compared = no_reset ? stim.plan.size() / 2 : stim.plan.size();
    if (mismatches != 0) fail_msg = $sformatf("%0d pin mismatches against the model", mismatches);
    else if (arst_violations != 0)
      fail_msg = $sformatf(
          "%0d outputs off their reset values inside the cycle of an asynchronous reset",
          arst_violations
      );
    else if (compared < min_compared || compared < 50)
      fail_msg = $sformatf("only %0d of %0d edges compared", compared, stim.plan.size());
    else if (mon.winner_violations != 0)
      fail_msg = $sformatf(
          "%0d winners seen on the pins break the arbitration rules", mon.winner_violations
      );
    else if (mon.priority_violations != 0)
      fail_msg = $sformatf("%0d high-priority requests lost", mon.priority_violations);
    else if (mon.ack_violations != 0)
      fail_msg = $sformatf(
          "%0d acknowledgements disagree with the winners on the data pins", mon.ack_violations
      );
    if (fail_msg == "") fail_msg = target_missed(test_name, mon, no_reset, full_known);
    finish_test(fail_msg == "", fail_msg);
  end

  // The case a directed test targets must have occurred, judged from the pins
  function automatic string target_missed(string name, ucs_tb_analyser mon, bit no_reset,
                                          int full_known);
    int fewest_wins = mon.win[0][0];
    int fewest_swap = mon.swap_route[0];
    int fewest_noswap = mon.noswap_route[0];
    int fewest_contest = mon.contested[0];
    int fewest_short = mon.after_ta[1];
    for (int o = 0; o < 4; o++) begin
      for (int i = 0; i < 4; i++) if (mon.win[o][i] < fewest_wins) fewest_wins = mon.win[o][i];
      if (mon.swap_route[o] < fewest_swap) fewest_swap = mon.swap_route[o];
      if (mon.noswap_route[o] < fewest_noswap) fewest_noswap = mon.noswap_route[o];
      if (mon.contested[o] < fewest_contest) fewest_contest = mon.contested[o];
    end
    for (int k = 1; k <= 5; k++) if (mon.after_ta[k] < fewest_short) fewest_short = mon.after_ta[k];
    case (name)
      "first_edge":
      if (mon.first_edge < 4 || mon.first_edge_full != mon.first_edge)
        return $sformatf(
            "first-edge frames %0d, fully delivered %0d", mon.first_edge, mon.first_edge_full
        );
      "inactive": if (mon.inactive_frames < 20) return "fewer than 20 inactive frames";
      "mixed_prio":
      if (mon.high_beats_low == 0 || mon.priority_checked == 0 || fewest_contest == 0)
        return "no high-over-low decision or an output never contested";
      "all_pairs": if (fewest_wins == 0) return "an input/output pair was never delivered";
      "contest_all":
      if (mon.all_busy == 0 || fewest_contest == 0)
        return "never all outputs busy, or an output never contested";
      "swap":
      if (fewest_swap == 0 || fewest_noswap == 0)
        return "a route was not seen with the swap pin both high and low";
      "short_frames": if (fewest_short == 0) return "a frame length of 1 to 5 after ta missing";
      "bad_cut": if (mon.cut_ta1 == 0 || mon.cut_ta2 == 0) return "no cut at ta+1 or at ta+2";
      "bad_held": if (mon.fs_held == 0) return "frame start never held high";
      "bad_late": if (mon.late_active == 0) return "no late active bit";
      "bad_early": if (mon.early_active == 0) return "no active bit before the first frame start";
      "bad_ts_active":
      if (mon.active_at_ts == 0 || mon.active_at_ts_inactive == 0)
        return "no active bit at ts, or none in an inactive frame";
      "bad_long":
      if (mon.longest_after_ta < 60 || mon.committed < 12)
        return "no frame of 60 cycles or more after ta";
      "reset_mid":
      if (mon.reset_in_frame == 0 || mon.reset_in_window == 0)
        return "no reset inside a frame or inside the decision window";
      "rand_init": if (mon.committed == 0) return "no committed frame after reset";
      "arst": begin
        if (arst_in_cycle != arst_pulses || arst_pulses < 40)
          return $sformatf(
              "%0d asynchronous resets, %0d checked inside their cycle", arst_pulses, arst_in_cycle
          );
        if (arst_short_no_edge < 8 || arst_short_one_edge < 8 || arst_long < 16 ||
            arst_long_multi < 8)
          return "a kind of asynchronous reset pulse is missing";
        if (arst_fs_in_line < 8 || arst_dropped < 16 || mon.committed < 40)
          return "too few resets with a frame start in flight or with outputs busy";
      end
      "random":
      if (mon.priority_checked == 0 || mon.committed == 0)
        return "no decision with a high-priority requester";
      "no_reset": begin
        if (!no_reset) return "no-reset mode not set";
        if (full_known == 0) return "the model never predicted every pin";
        if (mon.committed == 0) return "no committed frame after recovery";
      end
      "fairness": begin
        if (mon.fair_frames != FairnessFrames)
          return $sformatf(
              "%0d contended frames seen, %0d planned", mon.fair_frames, FairnessFrames
          );
        if (mon.fair_violations != 0)
          return $sformatf("%0d frames without a single visible winner", mon.fair_violations);
        for (int i = 0; i < 4; i++)
        if (mon.fair_wins[i] != FairnessFrames / 4)
          return $sformatf("input %0d won %0d frames", i, mon.fair_wins[i]);
        if (mon.fair_max_wait > 3)
          return $sformatf("an input waited %0d frames", mon.fair_max_wait);
      end
      default: return "no target defined for this test";
    endcase
    return "";
  endfunction

endmodule
