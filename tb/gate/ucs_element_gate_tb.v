// Gate-level reset check of the element's routed netlist (front variant) in Icarus: every flop
// starts at X, rst_n is held low and released, and from then on no output may be unknown.
// Expected values are the specification's reset values and idle default; in active frames
// the outputs must be known and carry some cell bytes; this bench does not compare values.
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
  localparam integer WatchdogCycles = ResetCycles + IdleCycles + Frames * FrameCycles + 16;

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

    $display("METRIC %0s busy_output_cycles %0d", test_name, busy_cycles);
    if (errors != 0) finish_test("outputs unknown or off their reset values");
    // Every frame has four active inputs, so granted cells must reach the outputs.
    if (busy_cycles == 0) finish_test("no cell byte reached an output");
    finish_test(0);
  end
endmodule
