// Trace system testbench: one ucs_trace captures a running front element under the element
// bench's random traffic; the capture is read out over APB, taken through the text format and
// back, loaded into a second ucs_trace and replayed into a second element with compare on.
// Both trace instances are checked against the trace model on every edge, and the compare
// result against an independent computation with the element reference model.
module ucs_trace_sys_tb #(
    parameter int CAP_DEPTH = 4096,
    parameter int RPL_DEPTH = 4096,
    parameter int REPEAT_W  = 22
);
  import ucs_model_pkg::*;
  import ucs_element_tb_pkg::*;
  import ucs_trace_model_pkg::*;

  // Element variants (element specification, "Named variants")
  localparam int VariantOriginal = 0;
  localparam int VariantFront = 1;
  localparam int VariantBack = 2;
  // The recorded element is a front element; so is the replayed one
  localparam int ReplayVariant = VariantFront;
  localparam int ReplayFsDelay = (ReplayVariant == VariantBack) ? 8 :
      (ReplayVariant == VariantOriginal) ? 0 : 5;
  localparam int ReplayNibbleSel = (ReplayVariant == VariantBack) ? 1 : 0;
  localparam int ReplayStripRoute = (ReplayVariant == VariantFront) ? 0 : 1;
  localparam int ReplaySwapEn = (ReplayVariant == VariantFront) ? 1 : 0;

  localparam int FrontFsDelay = 5;
  localparam int DefaultFrames = 150;
  localparam int CycleBudget = 2_000_000;
  localparam int PollLimit = 20_000;
  localparam int MaxPrinted = 10;
  localparam bit [31:0] MemSelCapture = 32'h8000_0000;
  localparam string TraceScript = "tb/trace/trace_text.py";

  logic clk;
  logic trace_rst_n = 1'b0;
  logic a_rst_n = 1'b0;
  logic b_rst_n = 1'b0;

  // Element A, driven by the element bench's stimulus plan
  logic a_frame_start = 1'b0;
  logic [31:0] a_data_in = '0;
  logic a_route_swap = 1'b0;
  logic [3:0] a_ack_from_output = '0;
  wire [31:0] a_data_out;
  wire [3:0] a_ack_to_input;

  // Element B, driven by trace B
  wire b_frame_start;
  wire [31:0] b_data_in;
  wire b_route_swap;
  wire [3:0] b_ack_from_output;
  wire b_drv_valid;
  wire [31:0] b_data_out;
  wire [3:0] b_ack_to_input;

  // Trace A's drive outputs are unused: it only records
  wire a_drv_frame_start;
  wire [31:0] a_drv_data_in;
  wire a_drv_route_swap;
  wire [3:0] a_drv_ack_from_output;
  wire a_drv_valid;
  wire a_irq;
  wire b_irq;

  ucs_apb_if apb_a (.pclk(clk));
  ucs_apb_if apb_b (.pclk(clk));

  ucs_element #(
      .FS_DELAY     (FrontFsDelay),
      .NIBBLE_SEL   (0),
      .STRIP_ROUTE  (0),
      .ROUTE_SWAP_EN(1)
  ) element_a (
      .clk            (clk),
      .rst_n          (a_rst_n),
      .frame_start    (a_frame_start),
      .data_in        (a_data_in),
      .route_swap     (a_route_swap),
      .ack_from_output(a_ack_from_output),
      .data_out       (a_data_out),
      .ack_to_input   (a_ack_to_input)
  );

  ucs_trace #(
      .CAP_DEPTH(CAP_DEPTH),
      .RPL_DEPTH(RPL_DEPTH),
      .REPEAT_W (REPEAT_W)
  ) trace_a (
      .clk                (clk),
      .rst_n              (trace_rst_n),
      .psel               (apb_a.psel),
      .penable            (apb_a.penable),
      .pwrite             (apb_a.pwrite),
      .paddr              (apb_a.paddr),
      .pwdata             (apb_a.pwdata),
      .prdata             (apb_a.prdata),
      .pready             (apb_a.pready),
      .pslverr            (apb_a.pslverr),
      .irq                (a_irq),
      .tap_frame_start    (a_frame_start),
      .tap_data_in        (a_data_in),
      .tap_route_swap     (a_route_swap),
      .tap_ack_from_output(a_ack_from_output),
      .tap_data_out       (a_data_out),
      .tap_ack_to_input   (a_ack_to_input),
      .drv_frame_start    (a_drv_frame_start),
      .drv_data_in        (a_drv_data_in),
      .drv_route_swap     (a_drv_route_swap),
      .drv_ack_from_output(a_drv_ack_from_output),
      .drv_valid          (a_drv_valid)
  );

  ucs_trace #(
      .CAP_DEPTH(CAP_DEPTH),
      .RPL_DEPTH(RPL_DEPTH),
      .REPEAT_W (REPEAT_W)
  ) trace_b (
      .clk                (clk),
      .rst_n              (trace_rst_n),
      .psel               (apb_b.psel),
      .penable            (apb_b.penable),
      .pwrite             (apb_b.pwrite),
      .paddr              (apb_b.paddr),
      .pwdata             (apb_b.pwdata),
      .prdata             (apb_b.prdata),
      .pready             (apb_b.pready),
      .pslverr            (apb_b.pslverr),
      .irq                (b_irq),
      .tap_frame_start    (b_frame_start),
      .tap_data_in        (b_data_in),
      .tap_route_swap     (b_route_swap),
      .tap_ack_from_output(b_ack_from_output),
      .tap_data_out       (b_data_out),
      .tap_ack_to_input   (b_ack_to_input),
      .drv_frame_start    (b_frame_start),
      .drv_data_in        (b_data_in),
      .drv_route_swap     (b_route_swap),
      .drv_ack_from_output(b_ack_from_output),
      .drv_valid          (b_drv_valid)
  );

  ucs_element #(
      .FS_DELAY     (ReplayFsDelay),
      .NIBBLE_SEL   (ReplayNibbleSel),
      .STRIP_ROUTE  (ReplayStripRoute),
      .ROUTE_SWAP_EN(ReplaySwapEn)
  ) element_b (
      .clk            (clk),
      .rst_n          (b_rst_n),
      .frame_start    (b_frame_start),
      .data_in        (b_data_in),
      .route_swap     (b_route_swap),
      .ack_from_output(b_ack_from_output),
      .data_out       (b_data_out),
      .ack_to_input   (b_ack_to_input)
  );

  initial begin
    clk = 1'b1;
    forever #5 clk = ~clk;
  end

  string test_name = "unknown";
  int unsigned seed = 1;
  bit done = 1'b0;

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

  function automatic void metric(string name, int value);
    $display("METRIC %s %s %0d", test_name, name, value);
  endfunction

  initial begin
    int edges;
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > CycleBudget)
        finish_test(1'b0, $sformatf("cycle watchdog: %0d edges without finishing", edges));
    end
  end

  // ------------------------------------------------------------ pin recording and scoreboards
  // Index = edge number: the pins as sampled at that rising edge
  bit [73:0] a_pins[$];
  bit [37:0] b_inputs[$];
  bit [35:0] b_outputs[$];
  bit b_valid[$];
  bit b_reset[$];

  ucs_trace_model model_a;
  ucs_trace_model model_b;
  int sb_mismatches = 0;
  int sb_printed = 0;

  function automatic void sb_check(string which, ucs_trace_model model, bit [37:0] drv, bit valid,
                                   bit irq, bit pready, bit pslverr, bit [31:0] prdata, bit access,
                                   bit [11:0] paddr);
    ucs_trc_outs_t expected = model.outputs(trace_rst_n);
    string what = "";
    if ({drv, valid} !== {expected.drv, expected.drv_valid}) what = "drive pins";
    else if (irq !== expected.irq) what = "irq";
    else if (pready !== expected.pready) what = "pready";
    else if (access && pready && pslverr !== expected.pslverr) what = "pslverr";
    else if (expected.prdata_known && prdata !== expected.prdata) what = "prdata";
    if (what == "") return;
    sb_mismatches++;
    if (sb_printed < MaxPrinted)
      $display(
          "MISMATCH %s %s edge %0d %s (paddr 0x%03h): drv %h/%h prdata %h/%h",
          test_name,
          which,
          model.now + 1,
          what,
          paddr,
          drv,
          expected.drv,
          prdata,
          expected.prdata
      );
    sb_printed++;
  endfunction

  function automatic ucs_trc_pins_t trace_pins(bit psel, bit penable, bit pwrite, bit [11:0] paddr,
                                               bit [31:0] pwdata, bit [73:0] tap);
    ucs_trc_pins_t pins;
    pins.rst_n = trace_rst_n;
    pins.psel = psel;
    pins.penable = penable;
    pins.pwrite = pwrite;
    pins.paddr = paddr;
    pins.pwdata = pwdata;
    pins.tap = tap;
    return pins;
  endfunction

  function automatic void monitor_edge();
    bit [73:0] a_vec = ucs_trc_vector(
        {a_ack_from_output, a_route_swap, a_frame_start, a_data_in}, {a_ack_to_input, a_data_out}
    );
    bit [37:0] b_in = {b_ack_from_output, b_route_swap, b_frame_start, b_data_in};
    bit [35:0] b_out = {b_ack_to_input, b_data_out};
    a_pins.push_back(a_vec);
    b_inputs.push_back(b_in);
    b_outputs.push_back(b_out);
    b_valid.push_back(b_drv_valid);
    b_reset.push_back(!b_rst_n);
    sb_check("trace_a", model_a, {
             a_drv_ack_from_output, a_drv_route_swap, a_drv_frame_start, a_drv_data_in},
             a_drv_valid, a_irq, apb_a.pready, apb_a.pslverr, apb_a.prdata,
             apb_a.psel && apb_a.penable, apb_a.paddr);
    sb_check("trace_b", model_b, b_in, b_drv_valid, b_irq, apb_b.pready, apb_b.pslverr,
             apb_b.prdata, apb_b.psel && apb_b.penable, apb_b.paddr);
    model_a.step(trace_pins(
                 apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.pwdata, a_vec));
    model_b.step(trace_pins(
                 apb_b.psel,
                 apb_b.penable,
                 apb_b.pwrite,
                 apb_b.paddr,
                 apb_b.pwdata,
                 ucs_trc_vector(
                     b_in, b_out)
                 ));
  endfunction

  bit monitor_on = 1'b0;
  initial
    forever begin
      @(negedge clk);
      #1;
      if (monitor_on) monitor_edge();
    end

  // ------------------------------------------------------------ APB helpers
  ucs_trace_apb bus_a;
  ucs_trace_apb bus_b;

  task automatic wr(bit to_b, input bit [11:0] addr, input bit [31:0] data);
    bit err;
    if (to_b) bus_b.write(addr, data, err);
    else bus_a.write(addr, data, err);
    if (err) finish_test(1'b0, $sformatf("PSLVERR on a write to 0x%03h", addr));
  endtask

  task automatic rd(bit from_b, input bit [11:0] addr, output bit [31:0] data);
    bit err;
    if (from_b) bus_b.read(addr, data, err);
    else bus_a.read(addr, data, err);
    if (err) finish_test(1'b0, $sformatf("PSLVERR on a read of 0x%03h", addr));
  endtask

  // the index is an int of which only the low bits count
  // verilator lint_off UNUSEDSIGNAL
  task automatic wait_status(bit of_b, int bit_idx, string what);
    bit [31:0] value;
    for (int k = 0; k < PollLimit; k++) begin
      rd(of_b, UCS_TRC_STATUS, value);
      if (value[bit_idx]) return;
    end
    finish_test(1'b0, {"STATUS never showed ", what});
  endtask
  // verilator lint_on UNUSEDSIGNAL

  // Edge at which the last transfer completed (the tasks return at the next falling edge)
  function automatic int last_edge();
    return int'($time / 10);
  endfunction

  task automatic read_capture(bit of_b, output bit [95:0] words[$]);
    bit [31:0] start;
    bit [31:0] count;
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w2;
    words.delete();
    rd(of_b, UCS_TRC_CAP_START, start);
    rd(of_b, UCS_TRC_CAP_COUNT, count);
    wr(of_b, UCS_TRC_MEM_ADDR, MemSelCapture | start);
    for (int k = 0; k < int'(count); k++) begin
      rd(of_b, UCS_TRC_MEM_DATA0, w0);
      rd(of_b, UCS_TRC_MEM_DATA1, w1);
      rd(of_b, UCS_TRC_MEM_DATA2, w2);
      words.push_back({w2, w1, w0});
    end
  endtask

  // Vectors of a list of entries, in order
  function automatic void expand(const ref bit [95:0] words[$], ref bit [73:0] vectors[$]);
    vectors.delete();
    foreach (words[k]) begin
      longint runs = longint'(words[k][95:74]) + 1;
      for (longint r = 0; r < runs; r++) vectors.push_back(words[k][73:0]);
    end
  endfunction

  // ------------------------------------------------------------ text format round trip
  function automatic int image_lines(string path);
    int fd = $fopen(path, "r");
    int lines = 0;
    // verilator lint_off UNUSEDSIGNAL
    string line;  // only counted
    // verilator lint_on UNUSEDSIGNAL
    if (fd == 0) return -1;
    while ($fgets(line, fd) != 0) lines++;
    $fclose(fd);
    return lines;
  endfunction

  // The capture as a memory image, to text and back through the script; the words that came
  // back are the ones loaded into trace B
  task automatic text_round_trip(const ref bit [95:0] words[$], ref bit [95:0] loaded[$]);
    logic [95:0] image[CAP_DEPTH];
    string dir = "";
    int rc;
    for (int k = 0; k < 1000 && dir == ""; k++) begin
      string name = $sformatf("/tmp/ucs_trace_sys_%s_%0d_%0d", test_name, seed, k);
      if ($system({"mkdir ", name, " 2>/dev/null"}) == 0) dir = name;
    end
    if (dir == "") finish_test(1'b0, "no temporary folder for the text format");
    foreach (words[k]) image[k] = words[k];
    $writememh({dir, "/capture.hex"}, image, 0, words.size() - 1);
    rc = $system(
        $sformatf(
            "python3 %s --repeat-w %0d to-text %s/capture.hex %s/capture.trace",
            TraceScript,
            REPEAT_W,
            dir,
            dir
        )
    );
    if (rc == 0)
      rc = $system(
          $sformatf(
              "python3 %s --repeat-w %0d to-image %s/capture.trace %s/load.hex",
              TraceScript,
              REPEAT_W,
              dir,
              dir
          )
      );
    if (rc != 0) finish_test(1'b0, $sformatf("the text format script failed (%0d)", rc));
    rc = image_lines({dir, "/load.hex"});
    if (rc != words.size())
      finish_test(1'b0, $sformatf("text round trip gave %0d entries for %0d", rc, words.size()));
    $readmemh({dir, "/load.hex"}, image, 0, rc - 1);
    loaded.delete();
    for (int k = 0; k < rc; k++) loaded.push_back(image[k]);
    void'($system({"rm -rf ", dir}));
    foreach (words[k])
      if (loaded[k] != words[k])
        finish_test(1'b0, $sformatf("text round trip changed entry %0d", k));
  endtask

  // ------------------------------------------------------------ the session
  initial begin
    automatic ucs_tb_stim stim;
    automatic ucs_element_model replay_model;
    automatic int frames = DefaultFrames;
    automatic string plan_msg;
    automatic int cap_edge;
    automatic int stop_edge;
    automatic int replay_edge;
    automatic bit [31:0] status_a;
    automatic bit [95:0] captured[$];
    automatic bit [95:0] loaded[$];
    automatic bit [95:0] looped[$];
    automatic bit [73:0] stream[$];
    automatic bit [73:0] loop_stream[$];
    automatic longint expected_mismatches = 0;
    automatic longint first_k = -1;
    automatic bit [35:0] first_expected = '0;
    automatic bit [35:0] first_actual = '0;
    automatic int model_disagreements = 0;
    automatic int input_differences = 0;
    automatic bit [31:0] cmp_vectors;
    automatic bit [31:0] cmp_mismatches;
    automatic bit [31:0] first_idx;
    automatic bit [31:0] exp0;
    automatic bit [31:0] act0;
    // registers of four defined bits
    // verilator lint_off UNUSEDSIGNAL
    automatic bit [31:0] exp1;
    automatic bit [31:0] act1;
    // verilator lint_on UNUSEDSIGNAL
    automatic bit [31:0] status_b;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unknown";
      finish_test(1'b0, "no +test=<name> given");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = DefaultFrames;
    if (test_name != "sys_replay") finish_test(1'b0, "unknown test name");

    // Random traffic without resets (a reset is not a tapped pin), from the element bench
    stim = new(FrontFsDelay, 0, 1, seed);
    stim.random_b0 = 1'b1;
    stim.begin_with_reset();
    stim.add_random_frames(frames, 1'b0);
    stim.flush();
    plan_msg = stim.check_plan();
    if (plan_msg != "") finish_test(1'b0, {"stimulus plan: ", plan_msg});

    model_a = new(CAP_DEPTH, RPL_DEPTH, REPEAT_W);
    model_b = new(CAP_DEPTH, RPL_DEPTH, REPEAT_W);
    bus_a   = new(apb_a);
    bus_b   = new(apb_b);
    a_pins.push_back('0);  // index 0 stands for the edge at time 0
    b_inputs.push_back('0);
    b_outputs.push_back('0);
    b_valid.push_back(1'b0);
    b_reset.push_back(1'b1);
    monitor_on = 1'b1;
    repeat (3) @(negedge clk);
    trace_rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Trace A: immediate trigger, no pre-trigger entries, stopped by software
    wr(0, UCS_TRC_CAP_CFG, UCS_TRC_KIND_IMMEDIATE);
    wr(0, UCS_TRC_CAP_PRE, 0);
    wr(0, UCS_TRC_CAP_POST, 0);
    wr(0, UCS_TRC_CTRL, 1 << UCS_TRC_CMD_CAP_START);
    cap_edge = last_edge();
    // Element A runs its plan from its own reset
    foreach (stim.plan[t]) begin
      @(negedge clk);
      a_rst_n = stim.plan[t].rst_n;
      a_frame_start = stim.frame_start_pin(t);
      a_data_in = stim.plan[t].data_in;
      a_ack_from_output = stim.plan[t].ack_from_output;
      a_route_swap = stim.plan[t].route_swap;
    end
    @(negedge clk);
    a_frame_start = 1'b0;
    a_data_in = '0;
    a_ack_from_output = '0;
    a_route_swap = 1'b0;
    repeat (8) @(negedge clk);
    wr(0, UCS_TRC_CTRL, 1 << UCS_TRC_CMD_CAP_STOP);
    stop_edge = last_edge();
    wait_status(0, UCS_TRC_ST_CAP_DONE, "CAP_DONE on trace A");
    rd(0, UCS_TRC_STATUS, status_a);
    read_capture(0, captured);
    expand(captured, stream);
    metric("plan_cycles", stim.plan.size());
    metric("captured_entries", captured.size());
    metric("captured_vectors", stream.size());
    // The capture is the stream of A's pins from the start edge on
    if (!status_a[UCS_TRC_ST_CAP_FULL] && stream.size() != stop_edge - cap_edge)
      finish_test(1'b0, $sformatf(
                  "capture holds %0d vectors, the stream from edge %0d to %0d has %0d",
                  stream.size(),
                  cap_edge,
                  stop_edge - 1,
                  stop_edge - cap_edge
                  ));
    foreach (stream[k])
    if (stream[k] != a_pins[cap_edge+k])
      finish_test(1'b0, $sformatf(
                  "captured vector %0d differs from element A's pins at edge %0d", k, cap_edge + k
                  ));

    text_round_trip(captured, loaded);

    // Trace B: load, reset element B, then replay with compare and a loop capture
    wr(1, UCS_TRC_MEM_ADDR, 0);
    foreach (loaded[k]) begin
      wr(1, UCS_TRC_MEM_DATA0, loaded[k][31:0]);
      wr(1, UCS_TRC_MEM_DATA1, loaded[k][63:32]);
      wr(1, UCS_TRC_MEM_DATA2, loaded[k][95:64]);
    end
    @(negedge clk);
    b_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    b_rst_n = 1'b1;
    wr(1, UCS_TRC_RPL_CFG, 1 << 4);
    wr(1, UCS_TRC_RPL_LEN, loaded.size());
    wr(1, UCS_TRC_RPL_LOOPS, 1);
    wr(1, UCS_TRC_CMP_DELAY, 0);
    wr(1, UCS_TRC_CMP_SKIP, 0);
    wr(1, UCS_TRC_CMP_MASK0, 0);
    wr(1, UCS_TRC_CMP_MASK1, 0);
    wr(1, UCS_TRC_CMP_VECTORS, 0);
    wr(1, UCS_TRC_CMP_MISMATCHES, 0);
    wr(1, UCS_TRC_STATUS, 32'hFF);
    wr(1, UCS_TRC_CAP_CFG, 32'h10 | UCS_TRC_KIND_IMMEDIATE);
    wr(1, UCS_TRC_CAP_PRE, 0);
    wr(1, UCS_TRC_CAP_POST, 0);
    wr(1, UCS_TRC_CTRL, (1 << UCS_TRC_CMD_CAP_START) | (1 << UCS_TRC_CMD_RPL_START));
    replay_edge = last_edge();
    wait_status(1, UCS_TRC_ST_RPL_DONE, "RPL_DONE on trace B");
    wr(1, UCS_TRC_CTRL, 1 << UCS_TRC_CMD_CAP_STOP);
    wait_status(1, UCS_TRC_ST_CAP_DONE, "CAP_DONE on trace B");
    rd(1, UCS_TRC_STATUS, status_b);
    rd(1, UCS_TRC_CMP_VECTORS, cmp_vectors);
    rd(1, UCS_TRC_CMP_MISMATCHES, cmp_mismatches);
    rd(1, UCS_TRC_CMP_FIRST_IDX, first_idx);
    rd(1, UCS_TRC_CMP_FIRST_EXP0, exp0);
    rd(1, UCS_TRC_CMP_FIRST_EXP1, exp1);
    rd(1, UCS_TRC_CMP_FIRST_ACT0, act0);
    rd(1, UCS_TRC_CMP_FIRST_ACT1, act1);
    read_capture(1, looped);
    expand(looped, loop_stream);
    repeat (4) @(negedge clk);

    // The replayed input pins are the recorded ones, one vector per clock, and nothing else is
    // driven; the loop capture of trace B recorded the same pins five vectors in
    for (int e = replay_edge + 1; e < b_inputs.size(); e++) begin
      automatic int k = e - replay_edge - UCS_TRC_RPL_LEAD;
      automatic bit should = k >= 0 && k < stream.size();
      automatic bit [37:0] want = should ? ucs_trc_inputs(stream[k]) : '0;
      if (b_valid[e] != should || b_inputs[e] != want) begin
        if (input_differences < MaxPrinted)
          $display(
              "REPLAY %s edge %0d: drive %h valid %0d, recording %h (vector %0d)",
              test_name,
              e,
              b_inputs[e],
              b_valid[e],
              want,
              k
          );
        input_differences++;
      end
    end
    foreach (stream[k])
    if (k + UCS_TRC_RPL_LEAD >= loop_stream.size() || ucs_trc_inputs(
            loop_stream[k+UCS_TRC_RPL_LEAD]
        ) != ucs_trc_inputs(
            stream[k]
        )) begin
      if (input_differences < MaxPrinted)
        $display(
            "REPLAY %s loop capture vector %0d: %h, recording %h",
            test_name,
            k + UCS_TRC_RPL_LEAD,
            ucs_trc_inputs(
                loop_stream[k+UCS_TRC_RPL_LEAD]
            ),
            ucs_trc_inputs(
                stream[k]
            )
        );
      input_differences++;
    end

    // Independent computation: the element model of B's variant on the recorded inputs, from
    // B's reset on, against the recorded outputs
    replay_model = new(ReplayFsDelay, ReplayNibbleSel, ReplayStripRoute, ReplaySwapEn);
    for (int e = 1; e < replay_edge + UCS_TRC_RPL_LEAD + stream.size(); e++) begin
      automatic int k = e - replay_edge - UCS_TRC_RPL_LEAD;
      automatic bit [37:0] inputs = (k >= 0) ? ucs_trc_inputs(stream[k]) : '0;
      bit [31:0] predicted_data;
      bit [3:0] predicted_ack;
      bit [35:0] predicted;
      replay_model.get_outputs(!b_reset[e], predicted_data, predicted_ack);
      predicted = {predicted_ack, predicted_data};
      if (k >= 0) begin
        automatic bit [35:0] recorded = ucs_trc_outputs(stream[k]);
        if (predicted != b_outputs[e]) model_disagreements++;
        if (predicted != recorded) begin
          if (first_k < 0) begin
            first_k = longint'(k);
            first_expected = recorded;
            first_actual = predicted;
          end
          expected_mismatches++;
        end
      end
      replay_model.step(!b_reset[e], inputs[32], inputs[31:0], inputs[37:34], inputs[33]);
    end

    metric("replayed_vectors", int'(cmp_vectors));
    metric("replay_mismatches", int'(cmp_mismatches));
    metric("expected_mismatches", int'(expected_mismatches));
    metric("last_apb_wait_cycles", int'(apb_b.last_wait_cycles + apb_a.last_wait_cycles));
    metric("input_differences", input_differences);
    metric("model_disagreements", model_disagreements);
    metric("trace_model_mismatches", sb_mismatches);
    metric("loop_captured_vectors", loop_stream.size());
    foreach (model_a.errors[k]) $display("MODEL trace_a: %s", model_a.errors[k]);
    foreach (model_b.errors[k]) $display("MODEL trace_b: %s", model_b.errors[k]);

    if (sb_mismatches != 0)
      finish_test(1'b0, $sformatf("%0d trace pin mismatches against the trace model", sb_mismatches
                  ));
    if (model_a.errors.size() + model_b.errors.size() != 0)
      finish_test(1'b0, "the trace model could not predict a trace instance");
    if (input_differences != 0)
      finish_test(1'b0, $sformatf(
                  "%0d replayed input edges differ from the recording", input_differences));
    if (model_disagreements != 0)
      finish_test(
          1'b0, $sformatf(
          "element B's pins disagree with its reference model at %0d edges", model_disagreements));
    if (longint'(cmp_vectors) != longint'(stream.size()) || longint'(cmp_mismatches) != expected_mismatches ||
        status_b[UCS_TRC_ST_MISMATCH] != (expected_mismatches != 0))
      finish_test(1'b0, $sformatf(
                  "trace B compared %0d vectors with %0d mismatches; the recording has %0d vectors and the independent computation %0d mismatches",
                  cmp_vectors,
                  cmp_mismatches,
                  stream.size(),
                  expected_mismatches
                  ));
    if (expected_mismatches != 0 &&
        (longint'(first_idx) != first_k || {exp1[3:0], exp0} != first_expected ||
         {act1[3:0], act0} != first_actual))
      finish_test(1'b0, $sformatf(
                  "first-mismatch record (vector %0d, expected %h, actual %h) differs from the independent computation (vector %0d, expected %h, actual %h)",
                  first_idx,
                  {
                    exp1[3:0], exp0
                  },
                  {
                    act1[3:0], act0
                  },
                  first_k,
                  first_expected,
                  first_actual
                  ));
    if (cmp_mismatches != 0)
      finish_test(1'b0, $sformatf(
                  "mismatches reported by the replay compare: %0d in %0d vectors, first at vector %0d: expected %h, actual %h",
                  cmp_mismatches,
                  cmp_vectors,
                  first_idx,
                  {
                    exp1[3:0], exp0
                  },
                  {
                    act1[3:0], act0
                  }
                  ));
    finish_test(1'b1, "");
  end

endmodule
