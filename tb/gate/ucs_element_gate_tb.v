// Gate-level reset check of the element's routed netlist (front variant) in Icarus: every flop
// starts at X, rst_n is held low and released, and from then on no output may be unknown.
// Then asynchronous reset pulses at random points inside cycles: outputs at their reset values
// before the next rising edge, the element idle after the release. Expected values are the
// specification's reset values and idle default; this bench does not compare cell bytes.
`timescale 1ns / 10ps
module ucs_element_gate_tb;
  localparam integer ClkHalfNs = 5;
  localparam integer ResetCycles = 4;
  // Cycles of idle traffic after reset with active bits but no frame start.
  localparam integer IdleCycles = 24;
  localparam integer Frames = 6;
  localparam integer FrameCycles = 40;
  // The front variant's frame start delay, and the default interval start ts+3 (specification,
  // sections "Parameters" and "Pin behaviour").
  localparam integer FrontFsDelay = 5;
  localparam integer DefaultFromTs = 3;
  // Asynchronous reset pulses, each in a frame of its own, then idle traffic and a frame.
  localparam integer ArstPulses = 8;
  localparam integer ArstIdleCycles = 16;
  // Fall times after a rising edge, in units of the 10 ps precision: clear of the falling edge
  // at 5 ns (where the bench drives) and of the next rising edge at 10 ns.
  localparam integer ArstEarlyUnits = 480;
  localparam integer ArstLateFrom = 510;
  localparam integer ArstLateUnits = 470;
  localparam integer WatchdogCycles = ResetCycles + IdleCycles + Frames * FrameCycles +
      ArstPulses * (2 * FrameCycles + ArstIdleCycles + 8) + 16;

  reg clk;
  reg rst_n;
  reg frame_start;
  reg [31:0] data_in;
  reg route_swap;
  reg [3:0] ack_from_output;
  wire [31:0] data_out;
  wire [3:0] ack_to_input;

  reg [255:0] test_name;
  integer seed;
  integer cycle;
  integer errors;
  integer busy_cycles;
  integer frame;
  integer slot;
  reg [31:0] random_word;
  integer pulse;
  integer fall_slot;
  integer fall_units;
  integer low_edges;
  integer edges_at_fall;
  integer arst_checked;
  integer arst_dropped;
  integer arst_recovered;
  integer recovery_busy;

  ucs_element dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .route_swap     (route_swap),
      .ack_from_output(ack_from_output),
      .data_out       (data_out),
      .ack_to_input   (ack_to_input)
  );

  initial clk = 1'b0;
  always #(ClkHalfNs) clk = ~clk;

  // Cycle watchdog: the bench must finish within its own schedule of edges.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) finish_test("watchdog: no progress");
  end

  task automatic finish_test(input [8*64-1:0] reason);
    begin
      if (reason == 0) begin
        $display("TEST PASSED %0s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %0s: %0s", test_name, reason);
        $fatal(1);
      end
    end
  endtask

  // Read at the falling edge: the values the next rising edge presents on the pins.
  task automatic expect_outputs(input check_default, input [8*24-1:0] phase);
    begin
      if ((^{data_out, ack_to_input}) === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d %0s: unknown output data_out=%h ack_to_input=%b", cycle, phase,
                 data_out, ack_to_input);
      end else if (check_default && (data_out !== 32'h0 || ack_to_input !== 4'h0)) begin
        errors = errors + 1;
        $display("cycle %0d %0s: expected reset default, data_out=%h ack_to_input=%b", cycle,
                 phase, data_out, ack_to_input);
      end
    end
  endtask

  // Routing bytes with the active bit set on every input and random route and priority fields,
  // or random cell bytes; random acknowledgements and swap.
  task automatic drive_traffic(input routing);
    begin
      random_word = $random(seed);
      data_in = routing ? (random_word | 32'h01010101) : random_word;
      random_word = $random(seed);
      ack_from_output = random_word[3:0];
      route_swap = random_word[4];
    end
  endtask

  // Pulls rst_n low after_units of 10 ps after the coming rising edge and checks, 20 ps later
  // and before the next rising edge, that every output is at its reset value already. The
  // fall is never at the edge itself (after_units is at least 2).
  // verilator lint_off ZERODLY
  task automatic arst_fall(input integer after_units);
    begin
      @(posedge clk);
      #(after_units * 0.01);
      edges_at_fall = cycle;
      if (data_out !== 32'h0) arst_dropped = arst_dropped + 1;
      rst_n = 1'b0;
      #0.02;
      if (cycle == edges_at_fall) arst_checked = arst_checked + 1;
      if (data_out !== 32'h0 || ack_to_input !== 4'h0) begin
        errors = errors + 1;
        $display("cycle %0d: %0d ps after an asynchronous reset data_out=%h ack_to_input=%b",
                 cycle, 20, data_out, ack_to_input);
      end
    end
  endtask
  // verilator lint_on ZERODLY

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "gate_reset_known";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cycle = 0;
    errors = 0;
    busy_cycles = 0;
    rst_n = 1'b0;
    frame_start = 1'b0;
    data_in = 32'h0;
    route_swap = 1'b0;
    ack_from_output = 4'h0;

    // Reset is asynchronous: outputs are at their reset values before the first clock edge
    // and stay there while reset is held.
    #1 expect_outputs(1'b1, "reset before first edge");
    repeat (ResetCycles) begin
      @(negedge clk);
      expect_outputs(1'b1, "reset held");
    end

    // Reset released; active bits without a frame start are ignored, outputs stay default.
    rst_n = 1'b1;
    for (slot = 0; slot < IdleCycles; slot = slot + 1) begin
      // Routing bytes with the active bit set and random route and priority fields.
      random_word = $random(seed);
      data_in = random_word | 32'h01010101;
      random_word = $random(seed);
      ack_from_output = random_word[3:0];
      route_swap = random_word[4];
      @(negedge clk);
      expect_outputs(1'b1, "idle after reset");
    end

    // Frames: frame start, routing bytes, random cell bytes and acknowledgements.
    for (frame = 0; frame < Frames; frame = frame + 1) begin
      for (slot = 0; slot < FrameCycles; slot = slot + 1) begin
        frame_start = (slot == 0);
        if (slot < FrontFsDelay + 2) begin
          data_in = 32'h0;
        end else if (slot == FrontFsDelay + 2) begin
          random_word = $random(seed);
          data_in = random_word | 32'h01010101;
        end else if (slot > FrontFsDelay + 2) begin
          data_in = $random(seed);
        end
        random_word = $random(seed);
        ack_from_output = random_word[3:0];
        route_swap = (frame >= Frames / 2);
        @(negedge clk);
        // The first frame's outputs stay at the default until ts+3 at the earliest.
        expect_outputs(frame == 0 && slot < FrontFsDelay + DefaultFromTs, "frames");
        if (data_out !== 32'h0) busy_cycles = busy_cycles + 1;
      end
    end

    // Asynchronous reset pulses: even pulses fall while cells are on the outputs, odd ones while
    // the frame start is still inside the five-flop delay line; falls in the first half of a
    // cycle are short (released at the next falling edge, no rising edge spanned) or long, falls
    // in the second half span the next rising edge. The release is at a falling edge, half a
    // period from either rising edge: synchronous to the clock, as the integrator provides it.
    arst_checked   = 0;
    arst_dropped   = 0;
    arst_recovered = 0;
    for (pulse = 0; pulse < ArstPulses; pulse = pulse + 1) begin
      random_word = $random(seed);
      fall_slot = (pulse % 2 == 0) ? FrontFsDelay + 10 + random_word % 16 : (random_word >> 4) % 4;
      for (slot = 0; slot <= fall_slot; slot = slot + 1) begin
        frame_start = (slot == 0);
        drive_traffic(slot == FrontFsDelay + 2);
        if (slot < FrontFsDelay + 2) data_in = 32'h0;
        @(negedge clk);
        expect_outputs(1'b0, "frame before a pulse");
      end
      frame_start = 1'b0;
      random_word = $random(seed);
      if (pulse % 4 < 2) begin
        fall_units = 2 + random_word % ArstEarlyUnits;
        low_edges  = (pulse % 4 == 0) ? 0 : 1 + (random_word >> 16) % 4;
      end else begin
        fall_units = ArstLateFrom + random_word % ArstLateUnits;
        low_edges  = (pulse % 4 == 3) ? 2 + (random_word >> 16) % 4 : 1;
      end
      arst_fall(fall_units);
      // Release at the falling edge after low_edges rising edges.
      repeat (low_edges) @(posedge clk);
      @(negedge clk);
      expect_outputs(1'b1, "reset pulse");
      rst_n = 1'b1;
      // Idle after the release: active bits without a frame start are ignored, and a frame
      // start that was in the delay line at the fall must be gone.
      for (slot = 0; slot < ArstIdleCycles; slot = slot + 1) begin
        drive_traffic(slot % 3 == 0);
        @(negedge clk);
        expect_outputs(1'b1, "idle after a pulse");
      end
      // A normal frame must carry cells again.
      recovery_busy = 0;
      for (slot = 0; slot < FrameCycles; slot = slot + 1) begin
        frame_start = (slot == 0);
        drive_traffic(slot == FrontFsDelay + 2);
        if (slot < FrontFsDelay + 2) data_in = 32'h0;
        @(negedge clk);
        expect_outputs(slot < FrontFsDelay + DefaultFromTs, "frame after a pulse");
        if (data_out !== 32'h0) recovery_busy = recovery_busy + 1;
      end
      if (recovery_busy != 0) arst_recovered = arst_recovered + 1;
    end

    $display("METRIC %0s busy_output_cycles %0d", test_name, busy_cycles);
    $display("METRIC %0s arst_checked_in_cycle %0d", test_name, arst_checked);
    $display("METRIC %0s arst_outputs_dropped %0d", test_name, arst_dropped);
    $display("METRIC %0s arst_recovered_frames %0d", test_name, arst_recovered);
    if (errors != 0) finish_test("outputs unknown or off their reset values");
    // Every frame has four active inputs, so granted cells must reach the outputs.
    if (busy_cycles == 0) finish_test("no cell byte reached an output");
    if (arst_checked != ArstPulses) finish_test("an asynchronous reset check left its cycle");
    if (arst_dropped < ArstPulses / 2) finish_test("too few pulses with cells on the outputs");
    if (arst_recovered != ArstPulses) finish_test("no cells in a frame after a reset pulse");
    finish_test(0);
  end
endmodule
