// Block bench of the traffic generator ucs_tgen: a frame start plan with bad frame starts,
// link-side responders with programmable acknowledgements and an APB3 master; the reference
// model is the scoreboard of every link byte, pready, irq and every read at every edge. The
// saturate and wrap tests deposit values into design flops (section "deposits").
// The test program passes plain integers and one-bit flags to the register helpers, which pack
// each field at its width: width warnings are off for that.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module ucs_tgen_tb #(
    parameter int NUM_LINKS = 16
);
  import ucs_lnk_tx_model_pkg::*;
  import ucs_tcell_pkg::*;
  import ucs_tgen_model_pkg::*;

  localparam time HalfPeriod = 1ns;
  localparam int MaxPrinted = 10;
  localparam int ResetEdges = 4;
  // acknowledgement responders
  localparam int AckEdgeRandom = 0, AckFrameLevel = 1;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end
  // high at time zero and falling just after, so that the asynchronous reset acts on a random
  // power-up state before the first clock edge
  logic rst_n = 1'b1;
  initial #(HalfPeriod / 2) rst_n = 1'b0;
  logic frame_start = 1'b0;
  logic [NUM_LINKS-1:0] link_ack = '0;
  wire [NUM_LINKS*8-1:0] link_data;
  wire irq;

  ucs_apb_if apb (.pclk(clk));
  // Register accesses go through a virtual interface handle: Verilator then builds the APB
  // master's transfer task once, instead of inlining it at every access of the test program.
  virtual ucs_apb_if apb_handle = apb;

  ucs_tgen #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .link_data  (link_data),
      .link_ack   (link_ack),
      .psel       (apb.psel),
      .penable    (apb.penable),
      .pwrite     (apb.pwrite),
      .paddr      (apb.paddr),
      .pwdata     (apb.pwdata),
      .prdata     (apb.prdata),
      .pready     (apb.pready),
      .pslverr    (apb.pslverr),
      .irq        (irq)
  );

  // ------------------------------------------------------------------ bookkeeping
  string test_name = "";
  int seed = 1;
  int errors = 0;
  string first_error = "";
  longint edge_no = 0;
  longint edge_budget = 400000;
  int covers[string];
  string required[$];

  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR: edge %0d: %s", edge_no, what);
  endfunction
  function automatic void hit(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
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

  // ------------------------------------------------------------------ model and edge loop
  tgen_model model = new(NUM_LINKS);
  // inputs as sampled at the last rising edge (all of them change at falling edges)
  bit in_rst_n, in_fs, in_psel, in_penable, in_pwrite;
  realtime last_edge_at;  // the time of the last rising edge
  logic [NUM_LINKS-1:0] in_ack;
  logic [11:0] in_paddr;
  logic [31:0] in_pwdata;
  // the reset is sampled as data for the model as well as driving the design's reset
  // verilator lint_off SYNCASYNCNET
  always @(posedge clk) begin
    in_rst_n     <= rst_n;
    last_edge_at <= $realtime;
    in_fs        <= frame_start;
    in_ack       <= link_ack;
    in_psel      <= apb.psel;
    in_penable   <= apb.penable;
    in_pwrite    <= apb.pwrite;
    in_paddr     <= apb.paddr;
    in_pwdata    <= apb.pwdata;
  end
  // verilator lint_on SYNCASYNCNET

  function automatic logic [MaxLinks-1:0] ack_pins();
    logic [MaxLinks-1:0] pins = '0;
    pins[NUM_LINKS-1:0] = in_ack;
    return pins;
  endfunction

  // frame start plan
  int frame_min = 64, frame_max = 64;  // lengths of normal frames
  int short_pct = 0;  // frames of 5 .. 56 edges: cuts
  int held_pct = 0;  // frame start held high for 2 .. 6 edges
  int double_pct = 0;  // a second frame start 1 .. 3 edges after one
  bit frames_on = 0;
  int to_next_fs = 0, held_left = 0;
  // responders
  int ack_mode[NUM_LINKS];
  int ack_pct[NUM_LINKS];
  int ack_level_offset = 20;  // frame-level responder: level changes this many edges after t0
  int since_fs = 0;
  // reset request from the test program
  int reset_request = 0;
  bit in_reset = 1;
  // Reset pulses that the test program put between two edges, and those the model has taken:
  // the specification's "Reset" clears all control state as soon as rst_n is low, so the model
  // steps the edge before such a pulse as an edge with rst_n low.
  int pulses_made = 0;
  int pulses_stepped = 0;
  // link monitor of the worked example
  int watch_link = -1;
  logic [7:0] watched[$];
  // link 0 and the frame starts by edge, and the completion edge of the last CTRL write
  logic [7:0] link0_log[longint];
  longint fs_log[$];
  longint ctrl_write_edge = -1;

  function automatic void drive_frame_start();
    int len;
    if (!frames_on) begin
      frame_start = 1'b0;
      return;
    end
    if (held_left > 0) begin
      held_left--;
      frame_start = 1'b1;
      if (held_left == 0) hit("frame_start_held");
      return;
    end
    if (to_next_fs > 0) to_next_fs--;
    frame_start = to_next_fs == 0;
    if (!frame_start) return;
    since_fs = 0;
    if (int'($urandom_range(99, 0)) < held_pct) held_left = int'($urandom_range(5, 1));
    if (int'($urandom_range(99, 0)) < double_pct) begin
      len = int'($urandom_range(3, 1));
      hit("frame_start_close");
    end else if (int'($urandom_range(99, 0)) < short_pct) begin
      len = int'($urandom_range(56, 5));
      hit("frame_short");
    end else begin
      len = int'($urandom_range(frame_max, frame_min));
    end
    to_next_fs = len;
  endfunction

  function automatic void drive_acks();
    since_fs++;
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (ack_mode[k] == AckEdgeRandom) link_ack[k] = int'($urandom_range(99, 0)) < ack_pct[k];
      else if (since_fs == ack_level_offset) link_ack[k] = int'($urandom_range(99, 0)) < ack_pct[k];
    end
  endfunction

  function automatic void compare_outputs();
    for (int k = 0; k < NUM_LINKS; k++)
    if (link_data[8*k+:8] !== model.link_data[k])
      fail($sformatf("link %0d data %h, model %h", k, link_data[8*k+:8], model.link_data[k]));
    if (apb.pready !== model.pready)
      fail($sformatf("pready %b, model %b", apb.pready, model.pready));
    if (irq !== model.irq) fail($sformatf("irq %b, model %b", irq, model.irq));
    if (model.answer_valid) begin
      if (apb.pslverr !== model.pslverr)
        fail($sformatf("pslverr %b at 0x%03h, model %b", apb.pslverr, model.apb_addr, model.pslverr
             ));
      if (((apb.prdata ^ model.prdata) & model.prdata_care) != 0 || $isunknown(apb.prdata))
        fail($sformatf(
             "read 0x%03h: %h, model %h (bits %h)",
             model.apb_addr,
             apb.prdata,
             model.prdata,
             model.prdata_care
             ));
      if (model.pslverr) hit("pslverr");
    end
    if (irq === 1'b1) hit("irq");
  endfunction

  initial begin
    // the edge loop draws its own random values: seeded from the test's seed, apart from the
    // test program's
    static int loop_seed = 1;
    void'($value$plusargs("seed=%d", loop_seed));
    process::self().srandom(loop_seed * 7919 + 17);
    forever begin
      @(negedge clk);
      edge_no++;
      // a reset pulse since the last edge that no edge sampled reset the block all the same
      model.step(in_rst_n && pulses_stepped == pulses_made, in_fs, ack_pins(), in_psel, in_penable,
                 in_pwrite, in_paddr, in_pwdata);
      pulses_stepped = pulses_made;
      compare_outputs();
      if (watch_link >= 0 && in_rst_n) watched.push_back(link_data[8*watch_link+:8]);
      if (in_rst_n) link0_log[edge_no+1] = link_data[7:0];
      if (model.answer_valid && model.apb_write && model.apb_addr == AddrCtrl)
        ctrl_write_edge = edge_no + 1;
      if (reset_request > 0) begin
        rst_n = 1'b0;
        in_reset = 1;
        reset_request--;
        if (frames_on) hit("reset_in_operation");
      end else if (in_reset) begin
        rst_n = 1'b1;
        in_reset = 0;
      end
      drive_frame_start();
      if (frame_start && rst_n && !in_reset) fs_log.push_back(edge_no + 1);
      drive_acks();
      if (edge_no >= edge_budget) begin
        report();
        finish_test(0, $sformatf("cycle watchdog: %0d edges", edge_no));
      end
      if (errors > MaxPrinted) finish_test(0, "");
    end
  end

  // ------------------------------------------------------------------ deposits
  // The saturate and wrap tests start counters, the frame counter and the flow sequence
  // numbers just below their limits, which no run reaches by counting (2^32 events, 2^16 cells
  // of a flow). The hierarchical names in this section are design and bound-checker names,
  // used only for these deposits: a force and its release between two edges leave a flop at
  // the forced value until its next assignment. Each deposit is told to the model at the same
  // moment; expected values stay the model's. The stream checker keeps its own copies of the
  // frame count and the flows in always_ff state, which a bench cannot deposit: its history
  // checks are paused through its reset-pulse guard, for two edges after a counter deposit
  // and for the whole of the wrap test.
  event deposit_go;
  bit dep_counter_on[NUM_LINKS][NumCounters];
  logic [31:0] dep_counter[NUM_LINKS][NumCounters];
  bit dep_flow_on[NUM_LINKS][16];
  logic [15:0] dep_flow[NUM_LINKS][16];
  bit dep_valid_on[NUM_LINKS];
  logic [15:0] dep_valid[NUM_LINKS];
  bit dep_pause_on[NUM_LINKS];
  int dep_pause[NUM_LINKS];
  bit dep_frame_on = 0;
  logic [31:0] dep_frame_count, dep_frame_num, dep_frame_next;

  for (genvar k = 0; k < NUM_LINKS; k++) begin : g_deposit
    for (genvar c = 0; c < NumCounters; c++) begin : g_counter
      always @(deposit_go)
        if (dep_counter_on[k][c]) begin
          force dut.g_stream[k].u_stream.u_counters.g_cnt[c].cnt_q = dep_counter[k][c];
          release dut.g_stream[k].u_stream.u_counters.g_cnt[c].cnt_q;
        end
    end
    for (genvar d = 0; d < 16; d++) begin : g_flow
      always @(deposit_go)
        // a memory word cannot be forced: it is written, which is a deposit as well
        if (dep_flow_on[k][d])
          dut.g_stream[k].u_stream.u_queue.u_seq_store.g_model.ram_mem[d] = dep_flow[k][d];
    end
    always @(deposit_go) begin
      if (dep_valid_on[k]) begin
        force dut.g_stream[k].u_stream.u_queue.que_seq_valid_q = dep_valid[k];
        release dut.g_stream[k].u_stream.u_queue.que_seq_valid_q;
      end
      if (dep_pause_on[k]) begin
        force dut.g_stream[k].u_stream.u_str_chk.u_guard.guard_edges_left_q = dep_pause[k];
        release dut.g_stream[k].u_stream.u_str_chk.u_guard.guard_edges_left_q;
      end
    end
  end
  // The frame counter holds the count, the count less one and the count plus one.
  always @(deposit_go)
    if (dep_frame_on) begin
      force dut.u_frame.frm_count_q = dep_frame_count;
      release dut.u_frame.frm_count_q;
      force dut.u_frame.frm_num_q = dep_frame_num;
      release dut.u_frame.frm_num_q;
      force dut.u_frame.frm_next_q = dep_frame_next;
      release dut.u_frame.frm_next_q;
    end

  function automatic void deposits_none();
    foreach (dep_counter_on[k, c]) dep_counter_on[k][c] = 0;
    foreach (dep_flow_on[k, d]) dep_flow_on[k][d] = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      dep_valid_on[k] = 0;
      dep_valid[k] = 0;
      dep_pause_on[k] = 0;
      dep_pause[k] = 0;
    end
    dep_frame_on = 0;
  endfunction
  // Edges of a pause: the counter checks compare with the values of the edge before.
  localparam int PauseEdges = 2;
  // stream, counter and flow indices use only their low bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic void plan_counter(int k, int c, logic [31:0] value);
    dep_counter_on[k][c] = 1;
    dep_counter[k][c] = value;
    plan_pause(k, PauseEdges);
  endfunction
  function automatic void plan_flow(int k, int d, logic [15:0] seq);
    dep_flow_on[k][d] = 1;
    dep_flow[k][d] = seq;
    // a flow written since reset reads its store entry: its valid bit is set with it
    dep_valid_on[k] = 1;
    dep_valid[k] = dep_valid[k] | 16'(1 << d);
  endfunction
  function automatic void plan_pause(int k, int edges);
    dep_pause_on[k] = 1;
    if (dep_pause[k] < edges) dep_pause[k] = edges;
  endfunction
  // verilator lint_on UNUSEDSIGNAL
  function automatic void plan_frame_count(logic [31:0] value);
    dep_frame_on = 1;
    dep_frame_count = value;
    dep_frame_num = value - 1;
    dep_frame_next = value + 1;
  endfunction
  // Applies the planned deposits to the design and the model a quarter period after a falling
  // edge: the edge loop has stepped the model for the last rising edge, and the design has not
  // seen the next one. The tests call it where no counted event and no APB transfer is due.
  task automatic apply_deposits();
    @(negedge clk);
    #(HalfPeriod / 2);
    for (int k = 0; k < NUM_LINKS; k++) begin
      for (int c = 0; c < NumCounters; c++)
      if (dep_counter_on[k][c]) model.streams[k].deposit_counter(c, dep_counter[k][c]);
      for (int d = 0; d < 16; d++)
      if (dep_flow_on[k][d]) model.streams[k].deposit_flow(d, dep_flow[k][d]);
    end
    if (dep_frame_on) model.deposit_frame_count(dep_frame_count);
    ->deposit_go;
    #(HalfPeriod / 4);
    deposits_none();
    hit("deposit");
  endtask

  // ------------------------------------------------------------------ APB helpers
  logic [31:0] last_read;
  // The model judges every answer; the program keeps only the read data.
  task automatic wr(logic [11:0] addr, logic [31:0] data);
    // verilator lint_off UNUSEDSIGNAL
    logic err;
    // verilator lint_on UNUSEDSIGNAL
    apb_handle.write(addr, data, err);
  endtask
  task automatic rd(logic [11:0] addr);
    // verilator lint_off UNUSEDSIGNAL
    logic err;
    // verilator lint_on UNUSEDSIGNAL
    apb_handle.read(addr, last_read, err);
  endtask
  function automatic logic [11:0] sreg(int k, int off);
    return 12'(int'(StreamBase) + int'(StreamStride) * k + off);
  endfunction
  task automatic wait_edges(int n);
    repeat (n) @(negedge clk);
  endtask
  task automatic wait_frames(int n);
    repeat (n) begin
      @(posedge frame_start);
      @(negedge clk);
    end
  endtask
  // Reads every register of the block; the model checks each answer.
  task automatic sweep();
    for (int a = 0; a <= int'(AddrStreamBusy); a += 4) rd(12'(a));
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = 0; off <= OffSkips; off += 4) rd(sreg(k, off));
  endtask
  task automatic random_reads(int n);
    for (int i = 0; i < n; i++)
      if ($urandom_range(1, 0) != 0) rd(12'($urandom_range(int'(AddrStreamBusy) / 4, 0) * 4));
      else rd(sreg(int'($urandom_range(NUM_LINKS - 1, 0)), int'($urandom_range(12, 0)) * 4));
  endtask
  task automatic run_reading(int edges);
    longint until_edge = edge_no + longint'(edges);
    while (edge_no < until_edge) begin
      random_reads(1);
      wait_edges(int'($urandom_range(20, 0)));
    end
  endtask
  task automatic do_reset(int edges);
    reset_request = edges;
    wait_edges(edges + 2);
  endtask

  // settings of a stream and of the links; the helpers take plain integers and put only each
  // field's bits into the register word
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [31:0] s_ctrl(int enable, int dest_mode, int prio_mode, int prio,
                                         int load_mode, int dest);
    return {
      20'h0, 4'(dest), 2'b00, load_mode != 0, prio != 0, prio_mode != 0, 2'(dest_mode), enable != 0
    };
  endfunction
  function automatic logic [31:0] s_load(int k_val, int m_val, int load_prob, int prio_prob);
    return {8'(prio_prob), 8'(load_prob), 8'(m_val), 8'(k_val)};
  endfunction
  task automatic link_settings(bit deploy, int launch, int ack, int flen, int limit);
    wr(AddrDeploy, 32'(deploy));
    wr(AddrTiming, {16'h0, 8'(ack), 8'(launch)});
    wr(AddrFrameLen, flen);
    wr(AddrRetryLimit, limit);
  endtask
  // A valid random stream setting for the deployment.
  task automatic random_stream(int k, bit deploy);
    int dest_mode = int'($urandom_range(2, 0));
    logic [15:0] mask = deploy ? 16'($urandom()) : 16'($urandom_range(15, 1));
    if (mask == 0) mask = 16'h0001;
    wr(sreg(k, OffMask), 32'(mask));
    wr(sreg(k, OffLoad), s_load(
       $urandom_range(4, 0), $urandom_range(4, 1), $urandom_range(255, 0), $urandom_range(255, 0)));
    wr(sreg(k, OffSeed), $urandom_range(32'h7FFF_FFFF, 1));
    wr(sreg(k, OffCtrl), s_ctrl(
       $urandom_range(
           99, 0
       ) < 90,
       2'(dest_mode),
       $urandom_range(
           1, 0
       ) != 0,
       $urandom_range(
           1, 0
       ) != 0,
       $urandom_range(
           1, 0
       ) != 0,
       4'($urandom_range(
           deploy ? 15 : 3, 0))
       ));
  endtask

  // verilator lint_on UNUSEDSIGNAL

  // ------------------------------------------------------------------ tests
  task automatic start_frames(int len_min, int len_max);
    frame_min  = len_min;
    frame_max  = len_max;
    to_next_fs = 3;
    frames_on  = 1;
  endtask
  function automatic void acks_all(int mode, int pct);
    for (int k = 0; k < NUM_LINKS; k++) begin
      ack_mode[k] = mode;
      ack_pct[k]  = pct;
    end
  endfunction

  // Reset values, read-write masks, read-only and unmapped addresses, W1C and WC.
  task automatic test_regs();
    logic [11:0] addr;
    sweep();
    start_frames(60, 70);
    // every read-write register with ones, zeros and a random pattern
    for (int pass = 0; pass < 3; pass++) begin
      logic [31:0] pattern = pass == 0 ? 32'hFFFF_FFFF : (pass == 1 ? 32'h0 : $urandom());
      for (int a = int'(AddrIrqEn); a <= int'(AddrRetryLimit); a += 4) wr(12'(a), pattern);
      for (int k = 0; k < NUM_LINKS; k++)
      for (int off = OffMask; off <= OffSeed; off += 4) wr(sreg(k, off), pattern);
      sweep();
    end
    // read-only registers, unmapped holes, unaligned addresses, stream banks past NUM_LINKS
    wr(AddrId, 32'hFFFF_FFFF);
    wr(AddrFrameCount, 32'hFFFF_FFFF);
    wr(AddrStreamBusy, 32'hFFFF_FFFF);
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = OffState; off <= OffLfsr; off += 4) wr(sreg(k, off), 32'hFFFF_FFFF);
    for (int i = 0; i < 200; i++) begin
      addr = 12'($urandom());
      if ($urandom_range(1, 0) != 0) wr(addr, $urandom());
      else rd(addr);
    end
    for (int a = int'(AddrStreamBusy) + 4; a < int'(StreamBase); a += 4) rd(12'(a));
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = OffSkips + 4; off < 'h40; off += 4) rd(sreg(k, off));
    if (NUM_LINKS < 16) begin
      rd(sreg(NUM_LINKS, 0));
      wr(sreg(NUM_LINKS, 0), 32'h1);
    end
    rd(12'h002);
    wr(12'h005, 32'h1);
    // counters: any write clears
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = OffLaunched; off <= OffSkips; off += 4) wr(sreg(k, off), 32'h0);
    sweep();
    wr(AddrCtrl, 32'h2);
    sweep();
  endtask

  // The second worked example of the specification on the link pins: the 4x4 element, stream
  // 2, destination 1, low priority, sequence 0, launched in frame 0 (LAUNCH 7 launches in the
  // frame of the draw).
  task automatic test_worked();
    int first;
    if (NUM_LINKS < 3) return;
    link_settings(1'b0, 7, 32, 64, 0);
    wr(sreg(2, OffLimit), 32'd1);
    wr(sreg(2, OffCtrl), s_ctrl(1'b1, DestFixed, 1'b0, 1'b0, 1'b0, 1));
    wr(AddrCtrl, 32'h1);
    watch_link = 2;
    start_frames(64, 64);
    wait_frames(4);
    sweep();
    first = -1;
    foreach (watched[i]) if (first < 0 && watched[i] != 8'h00) first = i;
    if (first < 0 || watched.size() < first + CellBytes) begin
      fail("worked example: no cell on link 2");
      return;
    end
    if (watched[first] !== 8'h05 || watched[first+3] !== 8'h09 || watched[first+CrcIndex] !== 8'h6D)
      fail($sformatf(
           "worked example: routing %h tag %h CRC %h, specified 05 09 6D",
           watched[first],
           watched[first+3],
           watched[first+CrcIndex]
           ));
    for (int k = 0; k < DataBytes; k++)
      if (watched[first+4+k] !== WorkedElementBytes[k])
        fail($sformatf(
             "worked example: byte k = %0d is %h, specified %h",
             k,
             watched[first+4+k],
             WorkedElementBytes[k]
             ));
    hit("worked_example");
  endtask

  // Launch timing of the specification's draw pipeline diagrams, on the pins: stream 0 at full
  // load from the first draw frame t0(n) at or after the RUN write; cell i goes out at
  // t0(n + 1 + i) + LAUNCH for LAUNCH < 7 and at t0(n + i) + LAUNCH for LAUNCH >= 7, with the
  // frame field of that frame and sequence number i.
  task automatic launch_timing(bit deploy, int launch, logic [7:0] routing);
    int first_frame = -1, frame_of;
    longint ta;
    logic [31:0] frame_field;
    logic [15:0] seq_field;
    link0_log.delete();
    fs_log.delete();
    link_settings(deploy, launch, deploy ? 37 : 32, 64, 0);
    wr(sreg(0, OffLoad), s_load(1, 1, 0, 0));
    wr(sreg(0, OffCtrl), s_ctrl(1, DestFixed, 0, 0, 0, 2));
    start_frames(64, 64);
    wait_frames(3);
    wr(AddrCtrl, 32'h1);
    wait_frames(8);
    foreach (fs_log[i]) if (first_frame < 0 && fs_log[i] >= ctrl_write_edge) first_frame = i;
    $display("launch timing LAUNCH %0d: RUN written at edge %0d, first draw frame %0d at edge %0d",
             launch, ctrl_write_edge, first_frame, first_frame >= 0 ? fs_log[first_frame] : -1);
    if (first_frame < 0 || ctrl_write_edge < 0) begin
      fail("launch timing: no draw frame after the RUN write");
      return;
    end
    for (int i = 0; i < 5; i++) begin
      frame_of = first_frame + i + (launch < 7 ? 1 : 0);
      ta = fs_log[frame_of] + launch;
      frame_field = {link0_log[ta+10], link0_log[ta+11], link0_log[ta+12], link0_log[ta+13]};
      seq_field = {link0_log[ta+8], link0_log[ta+9]};
      if (link0_log[ta-1] !== 8'h00 || link0_log[ta] !== routing)
        fail($sformatf(
             "launch timing LAUNCH %0d: cell %0d not at t0(%0d) + %0d: %h %h",
             launch,
             i,
             frame_of,
             launch,
             link0_log[ta-1],
             link0_log[ta]
             ));
      else if (frame_field !== frame_of || seq_field !== 16'(i))
        fail($sformatf(
             "launch timing LAUNCH %0d: cell %0d frame %0d seq %0d, specified %0d and %0d",
             launch,
             i,
             frame_field,
             seq_field,
             frame_of,
             i
             ));
      else hit($sformatf("launch_timing_%0d", launch));
    end
    wr(AddrCtrl, 32'h0);
    frames_on = 0;
    do_reset(2);
    wait_edges(8);
  endtask

  // ------------------------------------------------------------------ reset pulses in transfers
  // The pulse window, other_than and pulse_in_transfer, shared with the traffic checker bench;
  // check_reset_pins below names this block's output pins.
  `include "ucs_apb_pulse.svh"

  localparam int PulseRounds = 8;
  localparam int PulseRegs = 8;  // registers the rounds write in turn
  localparam logic [31:0] TimingReset = 32'h0000_2506;  // LAUNCH 6, ACK 37

  // Register p of the rounds (stream registers of stream k), its bits and its reset value, from
  // the generator specification's register map.
  function automatic void pulse_reg(int p, int k, output logic [11:0] addr,
                                    output logic [31:0] bits, output logic [31:0] reset_value);
    case (p)
      0: begin
        addr = AddrIrqEn;
        bits = StatusMask;
        reset_value = 32'h0;
      end
      1: begin
        addr = AddrDeploy;
        bits = 32'h1;
        reset_value = 32'h1;
      end
      2: begin
        addr = AddrFrameLen;
        bits = 32'hFFFF;
        reset_value = 32'd64;
      end
      3: begin
        addr = AddrRetryLimit;
        bits = 32'hFF;
        reset_value = 32'h0;
      end
      4: begin
        addr = sreg(k, OffMask);
        bits = 32'hFFFF;
        reset_value = 32'hFFFF;
      end
      5: begin
        addr = sreg(k, OffLoad);
        bits = 32'hFFFF_FFFF;
        reset_value = 32'h8080_0101;
      end
      6: begin
        addr = sreg(k, OffLimit);
        bits = 32'hFFFF_FFFF;
        reset_value = 32'h0;
      end
      default: begin
        addr = sreg(k, OffSeed);
        bits = 32'h7FFF_FFFF;
        reset_value = k + 1;
      end
    endcase
  endfunction
  // The output pins at their reset values (generator specification, "Pins").
  function automatic void check_reset_pins();
    if (link_data !== '0 || apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.prdata !== 32'h0 ||
        irq !== 1'b0)
      fail($sformatf(
           "reset pulse: with rst_n low link_data %h pready %b pslverr %b prdata %h irq %b, reset values 0",
           link_data,
           apb.pready,
           apb.pslverr,
           apb.prdata,
           irq
           ));
  endfunction

  // Rounds of: TIMING and another register written with values other than their reset values
  // and read back, a write to that register ended by a pulse, then that register, TIMING and
  // ID read back at their reset values.
  task automatic test_apb_pulse(bit in_access);
    logic [11:0] addr;
    logic [31:0] bits, reset_value, value, timing_value;
    int first = int'($urandom_range(PulseRegs - 1, 0));
    for (int round = 0; round < PulseRounds; round++) begin
      pulse_reg((first + round) % PulseRegs, int'($urandom_range(NUM_LINKS - 1, 0)), addr, bits,
                reset_value);
      timing_value = other_than(32'hFFFF, TimingReset);
      value = other_than(bits, reset_value);
      wr(AddrTiming, timing_value);
      wr(addr, value);
      rd(AddrTiming);
      if (last_read !== timing_value)
        fail($sformatf(
             "reset pulse: TIMING %h before the pulse, written %h", last_read, timing_value));
      rd(addr);
      if (last_read !== value)
        fail($sformatf("reset pulse: 0x%03h %h before the pulse, written %h", addr, last_read, value
             ));
      wait_edges(int'($urandom_range(3, 0)));
      pulse_in_transfer(in_access, addr, other_than(bits, reset_value));
      rd(addr);
      if (last_read !== reset_value)
        fail($sformatf(
             "reset pulse: 0x%03h reads %h after it, reset value %h", addr, last_read, reset_value
             ));
      rd(AddrTiming);
      if (last_read !== TimingReset)
        fail($sformatf(
             "reset pulse: TIMING reads %h after it, reset value %h", last_read, TimingReset));
      rd(AddrId);
      if (last_read !== IdValue)
        fail($sformatf("reset pulse: ID reads %h after it, specified %h", last_read, IdValue));
    end
  endtask

  // Counters of the saturate test: every counter of every stream but one kind per stream (the
  // kind k mod 5, which counts from 0 beside the saturating ones) two events below
  // 0xFFFF_FFFF.
  function automatic bit saturated_kind(int k, int c);
    return c != k % NumCounters;
  endfunction
  localparam logic [31:0] CounterMax = 32'hFFFF_FFFF;
  // Wrap test: the frame starts counted at the deposit, and the highest flow number deposited
  localparam logic [31:0] WrapFrameFirst = 32'hFFFF_FFFA;
  localparam logic [15:0] WrapSeqFirst = 16'hFFFE;

  // Saturation: the deposited counters reach 0xFFFF_FFFF and stay there with more events;
  // the neighbours count on. The reads are the model's to judge; the events are the model's
  // count of increments that reached the maximum and that found it there.
  task automatic saturate_check();
    for (int k = 0; k < NUM_LINKS; k++)
      for (int c = 0; c < NumCounters; c++) begin
        if (!saturated_kind(k, c)) continue;
        rd(sreg(k, OffLaunched + 4 * c));
        if (model.streams[k].n_sat_reached[c] == 0 || model.streams[k].n_sat_held[c] == 0)
          fail($sformatf(
               "saturate: stream %0d counter 0x%02h: %0d increments to the maximum, %0d at it",
               k,
               OffLaunched + 4 * c,
               model.streams[k].n_sat_reached[c],
               model.streams[k].n_sat_held[c]
               ));
        else if (last_read !== CounterMax)
          fail($sformatf(
               "saturate: stream %0d counter 0x%02h reads %h after events at the maximum",
               k,
               OffLaunched + 4 * c,
               last_read
               ));
        else hit("counter_held_at_max");
      end
  endtask

  // The frame number and the first stream's sequence numbers on link 0 across their wrap: cell
  // i of stream 0 goes out at t0(n + 1 + i) + LAUNCH, with frame number first + n + 1 + i and
  // sequence number seq_first + i, both modulo their width (generator specification, "Test
  // cell"), where frame start j after the deposit begins frame first + j.
  task automatic wrap_check(logic [31:0] first, logic [15:0] seq_first, int cells);
    int first_frame = -1, frame_of;
    longint ta;
    logic [31:0] frame_field, frame_expected;
    logic [15:0] seq_field, seq_expected;
    foreach (fs_log[i]) if (first_frame < 0 && fs_log[i] >= ctrl_write_edge) first_frame = i;
    if (first_frame < 0 || fs_log.size() < first_frame + cells + 2) begin
      fail("wrap: too few frames after the RUN write");
      return;
    end
    for (int i = 0; i < cells; i++) begin
      frame_of = first_frame + 1 + i;
      ta = fs_log[frame_of] + 6;
      frame_field = {link0_log[ta+10], link0_log[ta+11], link0_log[ta+12], link0_log[ta+13]};
      seq_field = {link0_log[ta+8], link0_log[ta+9]};
      frame_expected = first + frame_of;
      seq_expected = seq_first + 16'(i);
      if (link0_log[ta] === 8'h00 || frame_field !== frame_expected || seq_field !== seq_expected)
        fail($sformatf(
             "wrap: cell %0d on link 0: routing %h frame %h sequence %h, specified frame %h sequence %h",
             i,
             link0_log[ta],
             frame_field,
             seq_field,
             frame_expected,
             seq_expected
             ));
      if (frame_expected == 0 && i > 0) hit("frame_wrap_on_link");
      if (seq_expected == 0 && i > 0) hit("seq_wrap_on_link");
    end
  endtask

  // Counter writes in a tight loop, at shifting phases, until one lands at the edge of an
  // increment of the counter it clears (the model counts those and expects 1 there), or the
  // write budget runs out.
  task automatic clear_at_increment(int max_writes);
    int cleared_before = 0, now;
    for (int k = 0; k < NUM_LINKS; k++) cleared_before += model.streams[k].n_clear_at_inc;
    for (int i = 0; i < max_writes; i++) begin
      wr(sreg(
         int'($urandom_range(
             NUM_LINKS - 1, 0
         )),
         OffLaunched + 4 * int'($urandom_range(
             NumCounters - 1, 0))
         ), $urandom());
      wait_edges(int'($urandom_range(3, 0)));
      now = 0;
      for (int k = 0; k < NUM_LINKS; k++) now += model.streams[k].n_clear_at_inc;
      if (now > cleared_before) break;
    end
  endtask

  // The model's count of cells pushed into a queue emptied by a pop at the same edge.
  function automatic int pushes_into_emptied();
    int total = 0;
    for (int k = 0; k < NUM_LINKS; k++) total += model.streams[k].n_push_after_pop_empty;
    return total;
  endfunction

  // Traffic with the given settings for a number of frames, reading registers meanwhile.
  task automatic traffic(int frames, bit change_settings, bit toggle_run, bit deploy);
    int frame_len = (frame_min + frame_max) / 2;
    for (int block = 0; block < frames / 8; block++) begin
      run_reading(8 * frame_len);
      if (change_settings && $urandom_range(2, 0) == 0) begin
        random_stream(int'($urandom_range(NUM_LINKS - 1, 0)), deploy);
        hit("settings_changed_while_running");
      end
      if (toggle_run && $urandom_range(3, 0) == 0) begin
        wr(AddrCtrl, $urandom_range(1, 0));
        hit("run_toggled");
      end
      if (toggle_run && $urandom_range(3, 0) == 0) begin
        int k = int'($urandom_range(NUM_LINKS - 1, 0));
        rd(sreg(k, OffCtrl));
        wr(sreg(k, OffCtrl), last_read ^ 32'h1);
        hit("enable_toggled");
      end
      if ($urandom_range(9, 0) == 0) begin
        wr(AddrCtrl, {30'h0, 1'b1, model.run});
        hit("clear_while_running");
      end
      if ($urandom_range(4, 0) == 0) wr(AddrStatus, $urandom());
    end
    sweep();
  endtask

  // verilator lint_off UNUSEDSIGNAL
  task automatic setup_streams(bit deploy, int dest_mode, int load_k, int load_m, int limit);
    for (int k = 0; k < NUM_LINKS; k++) begin
      wr(sreg(k, OffMask), deploy ? 32'hFFFF : 32'h000F);
      wr(sreg(k, OffLoad), s_load(load_k, load_m, 128, 64));
      wr(sreg(k, OffLimit), limit);
      wr(sreg(k, OffSeed), $urandom_range(32'h7FFF_FFFF, 1));
      wr(sreg(k, OffCtrl), s_ctrl(
         1'b1,
         dest_mode,
         dest_mode != DestFixed,
         k[0],
         1'b0,
         deploy ? (NUM_LINKS - 1 - k) % 16 : k % 4
         ));
    end
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic report();
    int launched = 0, resent = 0, pushed = 0, skipped = 0, done = 0, incr = 0, rnd = 0, high = 0;
    int low = 0, rload = 0, clr = 0, starts = 0, exh = 0, serr = 0;
    int push_empty = 0, push_behind = 0, pos_high = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      launched += model.streams[k].n_first_launch;
      resent += model.streams[k].n_resend;
      pushed += model.streams[k].n_push;
      skipped += model.streams[k].n_skip;
      done += model.streams[k].n_done;
      incr += model.streams[k].n_incr;
      rnd += model.streams[k].n_random_dest;
      high += model.streams[k].n_prio_high;
      low += model.streams[k].n_prio_low;
      rload += model.streams[k].n_random_load_due;
      clr += model.streams[k].n_clear_at_inc;
      starts += model.streams[k].n_start;
      exh += model.streams[k].n_exhausted;
      serr += model.streams[k].n_serr;
      push_empty += model.streams[k].n_push_after_pop_empty;
      push_behind += model.streams[k].n_push_after_pop_behind;
      pos_high += model.streams[k].n_pos_high;
    end
    if (push_empty > 0) covers["push_at_pop_into_empty"] = push_empty;
    if (push_behind > 0) covers["push_at_pop_behind_head"] = push_behind;
    if (pos_high > 0) covers["load_position_128_or_more"] = pos_high;
    if (launched > 0) covers["first_launch"] = launched;
    if (resent > 0) covers["resend"] = resent;
    if (skipped > 0) covers["skip"] = skipped;
    if (done > 0) covers["done"] = done;
    if (incr > 0) covers["dest_incr"] = incr;
    if (rnd > 0) covers["dest_random"] = rnd;
    if (high > 0) covers["prio_high"] = high;
    if (low > 0) covers["prio_low"] = low;
    if (rload > 0) covers["load_random"] = rload;
    if (clr > 0) covers["clear_at_increment"] = clr;
    if (starts > 1) covers["run_restart"] = starts;
    if (exh > 0) covers["exhausted"] = exh;
    if (serr > 0) covers["stream_error"] = serr;
    if (model.n_cuts > 0) covers["cut"] = model.n_cuts;
    if (model.n_cfg_err > 0) covers["cfg_err"] = model.n_cfg_err;
    if (model.n_nodraw_frame_starts > 0)
      covers["no_draw_frame_start"] = model.n_nodraw_frame_starts;
    $display(
        "tgen bench: test %s seed %0d NUM_LINKS %0d: %0d edges, %0d draw frames, %0d cells drawn, %0d first launches, %0d resends, %0d skips, %0d reads, %0d writes, %0d errors answered, %0d wait states last",
        test_name, seed, NUM_LINKS, edge_no, model.n_draw_frames, pushed, launched, resent,
        skipped, model.n_reads, model.n_writes, model.n_pslverr, apb.last_wait_cycles);
    $display("METRIC tgen %s.%0d edges=%0d cells=%0d launches=%0d resends=%0d", test_name, seed,
             edge_no, pushed, launched, resent);
    foreach (covers[name]) $display("cover %s %0d", name, covers[name]);
  endtask

  // Counters seen moving, from the model's own counts of the results it predicted.
  function automatic void count_results();
    int delivered = 0, retries = 0, drops = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      delivered += int'(model.streams[k].tx.delivered);
      retries += int'(model.streams[k].tx.retry_out);
      drops += int'(model.streams[k].tx.dropped);
    end
    if (delivered > 0) hit("delivered");
    if (retries > 0) hit("retry");
    if (drops > 0) hit("drop");
  endfunction
  always @(negedge clk) if (in_rst_n) count_results();

  initial begin
    static string err;
    static int frames = 200;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("edges=%d", edge_budget));
    process::self().srandom(seed);
    deposits_none();
    err = check_worked_examples();
    if (err != "") fail({"bench's test cell builder: ", err});
    acks_all(AckEdgeRandom, 100);
    wait_edges(ResetEdges + 2);
    case (test_name)
      "regs": begin
        test_regs();
        required = '{"pslverr"};
      end
      "timing": begin
        launch_timing(1'b0, 1, 8'h09);
        launch_timing(1'b1, 6, 8'h81);
        launch_timing(1'b0, 8, 8'h09);
        start_frames(64, 64);
        required = '{"launch_timing_1", "launch_timing_6", "launch_timing_8"};
      end
      "worked": begin
        test_worked();
        required = '{"worked_example", "first_launch", "delivered", "done"};
      end
      "full": begin
        // full load, fixed destinations, every cell acknowledged: a cell in every frame
        link_settings(1'b1, 6, 37, 64, 0);
        setup_streams(1'b1, DestFixed, 1, 1, 0);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 70);
        traffic(frames, 0, 0, 1'b1);
        required = '{"first_launch", "delivered"};
      end
      "modes": begin
        // incrementing and random destinations, random priorities and loads, random acks
        link_settings(1'b1, 6, 37, 64, 0);
        for (int k = 0; k < NUM_LINKS; k++) random_stream(k, 1'b1);
        for (int k = 0; k < NUM_LINKS; k++) begin
          // at least one cell due in every few frames, so that every mode draws
          wr(sreg(k, OffLoad), s_load(
             $urandom_range(4, 1), $urandom_range(4, 1), 160, $urandom_range(255, 0)));
          wr(sreg(k, OffCtrl), s_ctrl(1'b1, k % 3, k % 2, 1'b0, (k / 3) % 2, k));
        end
        acks_all(AckEdgeRandom, 70);
        wr(AddrIrqEn, 32'h3F);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 80);
        traffic(frames, 0, 0, 1'b1);
        required = '{
            "dest_incr",
            "dest_random",
            "prio_high",
            "prio_low",
            "load_random",
            "retry",
            "resend",
            "skip"
        };
      end
      "limit": begin
        // count limits: every stream finishes its run, DONE and irq; then a second run
        link_settings(1'b1, 6, 37, 64, 0);
        setup_streams(1'b1, DestIncr, 2, 3, 0);
        for (int k = 0; k < NUM_LINKS; k++) wr(sreg(k, OffLimit), 1 + k % 5);
        acks_all(AckFrameLevel, 80);
        wr(AddrIrqEn, 32'h04);
        wr(AddrCtrl, 32'h1);
        start_frames(60, 64);
        traffic(frames / 2, 0, 0, 1'b1);
        wr(AddrStatus, 32'h3F);
        wr(AddrStreamDone, 32'hFFFF);
        wr(AddrCtrl, 32'h0);
        wait_frames(2);
        wr(AddrCtrl, 32'h1);
        traffic(frames / 2, 0, 0, 1'b1);
        required = '{"done", "exhausted", "irq", "run_restart", "first_launch"};
      end
      "retry": begin
        // negative acknowledgements with a retry limit: retries, drops, DROP
        link_settings(1'b1, 6, 37, 64, 2);
        setup_streams(1'b1, DestRandom, 1, 1, 0);
        acks_all(AckEdgeRandom, 30);
        for (int k = 1; k < NUM_LINKS; k += 4) ack_pct[k] = 0;
        wr(AddrIrqEn, 32'h08);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 64);
        traffic(frames, 0, 0, 1'b1);
        wr(AddrRetryLimit, 32'h0);
        traffic(frames / 4, 0, 0, 1'b1);
        required = '{"retry", "drop", "resend", "skip", "delivered", "irq"};
      end
      "startstop": begin
        // RUN and ENABLE toggled, stream settings rewritten, counters cleared while running
        link_settings(1'b1, 6, 37, 64, 3);
        for (int k = 0; k < NUM_LINKS; k++) random_stream(k, 1'b1);
        acks_all(AckFrameLevel, 75);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 90);
        traffic(frames, 1, 1, 1'b1);
        required = '{
            "settings_changed_while_running",
            "run_toggled",
            "enable_toggled",
            "run_restart",
            "first_launch"
        };
      end
      "frames": begin
        // bad frame starts: short frames cut cells, held high, frame starts close together
        link_settings(1'b1, 6, 37, 64, 4);
        setup_streams(1'b1, DestRandom, 3, 4, 0);
        acks_all(AckEdgeRandom, 80);
        short_pct  = 8;
        held_pct   = 4;
        double_pct = 5;
        wr(AddrIrqEn, 32'h20);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 75);
        traffic(frames, 0, 0, 1'b1);
        required = '{
            "cut",
            "frame_start_held",
            "frame_start_close",
            "no_draw_frame_start",
            "retry"
        };
      end
      "element": begin
        // the 4x4 element deployment, LAUNCH 1, frames of 57 to 64
        link_settings(1'b0, 1, 32, 57, 1);
        setup_streams(1'b0, DestIncr, 3, 3, 0);
        for (int k = 0; k < NUM_LINKS; k++) random_stream(k, 1'b0);
        acks_all(AckEdgeRandom, 70);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 64);
        short_pct = 2;
        traffic(frames, 1, 0, 1'b0);
        required = '{"first_launch", "delivered", "retry", "drop"};
      end
      "cfgerr": begin
        // invalid link settings launch nothing: queues fill, skips, CFG_ERR; then corrected
        setup_streams(1'b1, DestFixed, 1, 1, 0);
        wr(AddrIrqEn, 32'h11);
        wr(AddrCtrl, 32'h1);
        start_frames(64, 64);
        link_settings(1'b1, 5, 37, 64, 0);
        traffic(16, 0, 0, 1'b1);
        link_settings(1'b1, 6, 9, 64, 0);
        traffic(16, 0, 0, 1'b1);
        link_settings(1'b1, 6, 37, 50, 0);
        traffic(16, 0, 0, 1'b1);
        link_settings(1'b0, 1, 51, 64, 0);
        traffic(16, 0, 0, 1'b1);
        wr(AddrStatus, 32'h3F);
        link_settings(1'b1, 6, 37, 64, 0);
        traffic(24, 0, 0, 1'b1);
        required = '{"cfg_err", "skip", "first_launch", "irq"};
      end
      "serr": begin
        // every stream error of the settings table, then corrected: a new run starts
        link_settings(1'b0, 1, 32, 64, 0);
        setup_streams(1'b0, DestFixed, 1, 1, 0);
        wr(AddrIrqEn, 32'h02);
        wr(AddrCtrl, 32'h1);
        start_frames(64, 64);
        for (int k = 0; k < NUM_LINKS; k++)
        case (k % 6)
          0: wr(sreg(k, OffCtrl), s_ctrl(1'b1, 3, 1'b0, 1'b0, 1'b0, 0));
          1: wr(sreg(k, OffCtrl), s_ctrl(1'b1, DestFixed, 1'b0, 1'b0, 1'b0, 4 + k % 12));
          2: begin
            wr(sreg(k, OffMask), 32'h0);
            wr(sreg(k, OffCtrl), s_ctrl(1'b1, DestIncr, 1'b0, 1'b0, 1'b0, 0));
          end
          3: begin
            wr(sreg(k, OffMask), 32'h0013);
            wr(sreg(k, OffCtrl), s_ctrl(1'b1, DestRandom, 1'b0, 1'b0, 1'b0, 0));
          end
          4: wr(sreg(k, OffLoad), s_load(1, 0, 128, 128));
          default: wr(sreg(k, OffSeed), 32'h8000_0000);
        endcase
        traffic(24, 0, 0, 1'b0);
        wr(AddrStreamErr, 32'hFFFF);
        wr(AddrStatus, 32'h3F);
        setup_streams(1'b0, DestFixed, 1, 1, 0);
        traffic(24, 0, 0, 1'b0);
        required = '{"stream_error", "run_restart", "first_launch", "irq"};
      end
      "reset": begin
        // resets in operation, the settings written again after each
        for (int round = 0; round < 4; round++) begin
          link_settings(1'b1, 6, 37, 64, round % 3);
          for (int k = 0; k < NUM_LINKS; k++) random_stream(k, 1'b1);
          acks_all(AckEdgeRandom, 60);
          wr(AddrCtrl, 32'h1);
          start_frames(57, 80);
          traffic(frames / 4, 0, 0, 1'b1);
          do_reset(int'($urandom_range(3, 1)));
          hit("reset_round");
        end
        sweep();
        required = '{"reset_in_operation", "first_launch", "retry"};
      end
      "apb_pulse_setup", "apb_pulse_access": begin
        // reset pulses between two edges that end an APB write after its setup edge or after
        // its first access edge; then frames, for the closing sweep
        test_apb_pulse(test_name == "apb_pulse_access");
        start_frames(64, 64);
        required.push_back(
            test_name == "apb_pulse_access" ? "pulse_after_access_edge" : "pulse_after_setup_edge");
      end
      "random": begin
        // everything at once, both deployments in turn
        for (int round = 0; round < 3; round++) begin
          automatic bit deploy = round != 1;
          link_settings(deploy, deploy ? 6 + $urandom_range(7, 0) : 1 + $urandom_range(7, 0),
                        deploy ? 10 + $urandom_range(40, 0) : 5 + $urandom_range(45, 0), 64,
                        $urandom_range(3, 0));
          for (int k = 0; k < NUM_LINKS; k++) random_stream(k, deploy);
          for (int k = 0; k < NUM_LINKS; k++) begin
            ack_mode[k] = int'($urandom_range(1, 0));
            ack_pct[k]  = int'($urandom_range(100, 0));
          end
          short_pct  = 2;
          double_pct = 2;
          held_pct   = 1;
          wr(AddrIrqEn, $urandom());
          wr(AddrCtrl, 32'h1);
          start_frames(57, 100);
          traffic(frames / 3, 1, 1, deploy);
          if (round < 2) do_reset(2);
        end
        required = '{"first_launch", "delivered", "retry", "skip"};
      end
      "saturate": begin
        // Counters just below 0xFFFF_FFFF (saturated_kind); negative acknowledgements with a
        // retry limit of 1 at full load give launches, deliveries, retries, drops and skips in
        // every stream. A clear first: the stream checker's launch balance holds only while no
        // counter has been cleared or saturated.
        link_settings(1'b1, 6, 37, 64, 1);
        setup_streams(1'b1, DestRandom, 1, 1, 0);
        acks_all(AckEdgeRandom, 40);
        wr(AddrCtrl, 32'h2);
        for (int k = 0; k < NUM_LINKS; k++)
        for (int c = 0; c < NumCounters; c++)
        if (saturated_kind(k, c)) plan_counter(k, c, CounterMax - 2);
        apply_deposits();
        sweep();
        wr(AddrCtrl, 32'h1);
        start_frames(57, 70);
        // reads only: traffic() clears counters at random
        run_reading(frames / 2 * 64);
        saturate_check();
        // clears from saturation: any write clears one counter (the first stream's five, while
        // running), then CTRL.CLEAR clears every stream's
        for (int c = 0; c < NumCounters; c++) wr(sreg(0, OffLaunched + 4 * c), $urandom());
        sweep();
        wr(AddrCtrl, 32'h3);
        sweep();
        traffic(16, 0, 0, 1'b1);
        required = '{"deposit", "counter_held_at_max", "retry", "drop", "skip", "delivered"};
      end
      "wrap": begin
        // The frame counter six frame starts below its wrap and every flow of every stream up
        // to five cells below the wrap of its sequence number, at full load with every cell
        // acknowledged: the model checks every byte, wrap_check the first stream's numbers
        // on link 0, and FRAME_COUNT is read across the wrap. The stream checker cannot
        // follow the deposit of its own copies and is paused for the test.
        link_settings(1'b1, 6, 37, 64, 0);
        setup_streams(1'b1, DestFixed, 1, 1, 0);
        acks_all(AckEdgeRandom, 100);
        plan_frame_count(WrapFrameFirst);
        for (int k = 0; k < NUM_LINKS; k++) begin
          for (int d = 0; d < 16; d++) plan_flow(k, d, WrapSeqFirst - 16'(d % 4));
          plan_pause(k, 32'h7FFF_FFFF);
        end
        apply_deposits();
        sweep();
        link0_log.delete();
        fs_log.delete();
        wr(AddrCtrl, 32'h1);
        start_frames(64, 64);
        for (int i = 0; i < 7; i++) begin
          wait_frames(2);
          rd(AddrFrameCount);
        end
        frames_on = 0;
        wait_edges(70);
        rd(AddrFrameCount);
        if (last_read !== WrapFrameFirst + fs_log.size())
          fail($sformatf(
               "wrap: FRAME_COUNT %h after %0d frame starts from %h",
               last_read,
               fs_log.size(),
               WrapFrameFirst
               ));
        wrap_check(WrapFrameFirst, WrapSeqFirst - 16'(((NUM_LINKS - 1) % 16) % 4), 10);
        start_frames(64, 64);
        required = '{"deposit", "first_launch", "frame_wrap_on_link", "seq_wrap_on_link"};
      end
      "long": begin
        // Long pattern periods and large cell limits (generator specification, "Load" and
        // "Queue, offer and count limit"): M = 255 with K below it, so that the pattern position
        // passes 128; then a smaller M written during the run, which wraps the position at
        // once; limits with their high bits set, read back in S_REMAIN as cells are drawn; then
        // a new run with small limits to the end, DONE.
        link_settings(1'b1, 6, 37, 64, 0);
        acks_all(AckEdgeRandom, 100);
        for (int k = 0; k < NUM_LINKS; k++) begin
          wr(sreg(k, OffMask), $urandom_range(16'hFFFF, 1));
          wr(sreg(k, OffLoad), s_load($urandom_range(254, 1), 255, 0, $urandom_range(255, 0)));
          wr(sreg(k, OffLimit), k == 0 ? 32'hFFFF_FFFF : ($urandom() | 32'h8000_0000));
          wr(sreg(k, OffSeed), $urandom_range(32'h7FFF_FFFF, 1));
          wr(sreg(k, OffCtrl), s_ctrl(1'b1, k % 3, k % 2, k / 2 % 2, 1'b0, 15 - k));
        end
        wr(AddrCtrl, 32'h1);
        start_frames(57, 64);
        run_reading(140 * 61);
        sweep();
        for (int k = 0; k < NUM_LINKS; k++)
        wr(sreg(k, OffLoad), s_load($urandom_range(2, 1), $urandom_range(3, 1), 0, 0));
        run_reading(8 * 61);
        wr(AddrCtrl, 32'h0);
        wait_frames(4);
        for (int k = 0; k < NUM_LINKS; k++) wr(sreg(k, OffLimit), 1 + k % 3);
        wr(AddrIrqEn, 32'h04);
        wr(AddrCtrl, 32'h1);
        run_reading(8 * 61);
        required = '{"load_position_128_or_more", "run_restart", "done", "first_launch", "irq"};
      end
      "closefs": begin
        // The 4x4 element at LAUNCH 1 or 2 with frame starts one to three edges after a draw
        // frame. A cell every other frame (K = 1 of M = 2) and a retry limit of 1: a cell that
        // failed its first launch is resent just after the next draw frame, which is due; a
        // frame start three edges after that draw frame cuts the resend, which is dropped at
        // t0 + 4, the push edge of the draw, so that the cell drawn there enters the queue
        // that the drop emptied (section "Queue, offer and count limit": room is judged after
        // the pop).
        link_settings(1'b0, 1 + $urandom_range(1, 0), 32, 57, 1);
        setup_streams(1'b0, DestIncr, 1, 2, 0);
        acks_all(AckEdgeRandom, 70);
        double_pct = 60;
        wr(AddrIrqEn, 32'h28);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 64);
        for (int block = 0; block < 60 && pushes_into_emptied() == 0; block++) run_reading(4 * 60);
        traffic(16, 0, 0, 1'b0);
        required = '{"push_at_pop_into_empty", "drop", "cut", "frame_start_close", "irq"};
      end
      "clearinc": begin
        // Counter writes at the edge of the counter's increment (section "Access timing": the
        // write applies first and the increment to the written value, so the counter holds 1),
        // at full load with negative acknowledgements and a retry limit, so that all five
        // counters move.
        link_settings(1'b1, 6, 37, 64, 1);
        setup_streams(1'b1, DestRandom, 1, 1, 0);
        acks_all(AckEdgeRandom, 50);
        wr(AddrCtrl, 32'h1);
        start_frames(57, 64);
        run_reading(3 * 60);
        clear_at_increment(3000);
        sweep();
        required = '{"clear_at_increment", "retry", "drop", "skip"};
      end
      default: finish_test(0, $sformatf("unknown test '%s'", test_name));
    endcase
    wait_frames(3);
    sweep();
    report();
    foreach (required[i])
    if (!covers.exists(required[i])) fail($sformatf("cover point %s not hit", required[i]));
    if (model.n_reads == 0) fail("no register was read");
    finish_test(1, "");
  end
endmodule
