// Bench of ucs_fsgen driving a real 16x16 fabric: one frame start output feeds all eight
// elements, the sixteen monitored links tap the fabric's input links, and a transmitter model
// launches cells with programmed per-link skews. Both reference models are scoreboards.
module ucs_fsgen_fabric_tb;
  import ucs_fsgen_model_pkg::*;
  import ucs_model_pkg::*;

  localparam int NumOutputs = 4;
  localparam int Ports = 16;
  // The frame start output wired to the fabric; the others are checked against the model only
  localparam int FabricOutput = 2;
  // Companion cell format: routing byte, two pad bytes, tag, header and payload, CRC
  localparam int CellBytes = 57;
  localparam int TagByte = 3;
  // Transmitter launch point: the fabric's front FS_DELAY of 5 plus one
  localparam int TxLaunch = 6;
  localparam int FrontFsDelay = 5;
  // Long enough that every skewed cell ends inside its own frame
  localparam int BenchFrameLen = 96;
  localparam int MaxPrinted = 10;
  localparam int MismatchLimit = 200;
  localparam int DefaultEdgeBudget = 300000;
  localparam int NoCell = -1000;
  // Tap of the fabric output in the test-mode runs
  localparam int ModeTap = 2;

  logic                  clk;
  logic                  rst_n = 1'b0;
  logic [         127:0] data_in = '0;
  logic [          15:0] ack_from_output = '0;
  wire  [          15:0] ack_to_input;
  wire  [         127:0] data_out;
  wire  [NumOutputs-1:0] frame_start_out;
  wire                   irq;

  ucs_apb_if apb (.pclk(clk));

  ucs_fsgen #(
      .NUM_OUTPUTS(NumOutputs),
      .NUM_LINKS  (Ports)
  ) fsgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start_out(frame_start_out),
      .link_data      (data_in),
      .psel           (apb.psel),
      .penable        (apb.penable),
      .pwrite         (apb.pwrite),
      .paddr          (apb.paddr),
      .pwdata         (apb.pwdata),
      .prdata         (apb.prdata),
      .pready         (apb.pready),
      .pslverr        (apb.pslverr),
      .irq            (irq)
  );

  ucs_fabric16 fabric (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start_out[FabricOutput]),
      .data_in        (data_in),
      .ack_to_input   (ack_to_input),
      .data_out       (data_out),
      .ack_from_output(ack_from_output)
  );

  initial begin
    clk = 1'b1;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- run state
  ucs_fsgen_model fsg_model;
  ucs_fabric_model fab_model;
  string test_name = "unknown";
  int seed = 1;
  int edge_budget = DefaultEdgeBudget;
  int edge_now = 0;
  int edges_done = -1;
  event edge_event;
  int reset_left = 3;
  int fsg_mismatches = 0;
  int fab_mismatches = 0;
  int fab_compared_edges = 0;
  int errors = 0;
  string first_error = "";
  int reads_checked = 0;
  int nonzero_reads = 0;
  bit finished = 1'b0;
  bit [31:0] ctrl_modes = '0;

  // Transmitter plan: per-port skew of the routing byte against the launch point, NoCell for
  // a port that sends nothing; bare: the routing byte alone, no cell after it
  int skew[Ports];
  bit bare[Ports];
  bit random_skews = 1'b0;
  // Bytes to drive, by edge; the routing byte of each frame and port, for the readback
  bit [127:0] tx_bytes[int];
  bit [7:0] tx_route[Ports];
  int tx_offset[Ports];
  int frames_planned = 0;
  int cells_launched = 0;
  // Fabric outputs seen: non-zero data bytes and positive acks, for the test-mode checks
  int data_bytes_seen = 0;
  int acks_seen = 0;

  function automatic void finish_test(bit passed, string reason);
    if (finished) return;
    finished = 1'b1;
    if (passed) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1);
    end
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) return;
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR edge %0d: %s", edges_done, what);
  endfunction

  function automatic void metric(string name, int value);
    $display("METRIC fsgen_fabric %s %s=%0d", test_name, name, value);
  endfunction

  // ---------------------------------------------------------------- transmitters
  function automatic bit [7:0] routing_byte(int port);
    // bit 0 active, 1 front priority, 3:2 back element, 5 back priority, 7:6 back output
    bit [1:0] back;
    bit [1:0] out;
    back = 2'($urandom);
    out  = 2'(port + $urandom_range(0, 3));
    return {out, 1'($urandom), 1'($urandom), back, 1'($urandom), 1'b1};
  endfunction

  function automatic void put_byte(int edge_at, int port, bit [7:0] value);
    if (!tx_bytes.exists(edge_at)) tx_bytes[edge_at] = '0;
    tx_bytes[edge_at][8*port+:8] = value;
  endfunction

  // A frame decided by the generator: every transmitter counts from the fabric's frame start
  // (the generated start plus the fabric output's tap) and launches at TxLaunch plus its skew
  function automatic void plan_frame(ucs_fsg_frame frame);
    int tap;
    tap = fsg_tap(frame.settings.taps, FabricOutput);
    for (int p = 0; p < Ports; p++) begin
      int offset;
      if (random_skews) begin
        skew[p] = ($urandom_range(0, 9) == 0) ? NoCell : $urandom_range(0, 12) - 5;
        bare[p] = 1'b0;
      end
      tx_offset[p] = NoCell;
      if (skew[p] == NoCell) continue;
      offset = tap + TxLaunch + skew[p];
      if (offset < 1 || offset > frame.len() - 1) continue;
      tx_offset[p] = offset;
      tx_route[p]  = routing_byte(p);
      put_byte(frame.t0 + offset, p, tx_route[p]);
      cells_launched++;
      if (bare[p]) continue;
      for (int i = 1; i < CellBytes; i++) begin
        bit [7:0] value;
        if (i < TagByte) value = 8'h00;
        else if (i == TagByte) value = {4'(p), 3'($urandom), 1'b1};
        else value = 8'($urandom);
        put_byte(frame.t0 + offset + i, p, value);
      end
    end
    frames_planned++;
  endfunction

  // ---------------------------------------------------------------- monitor and scoreboards
  function automatic void compare_fsgen();
    bit [FSG_MAX_OUTPUTS-1:0] exp_fs;
    bit exp_irq;
    bit exp_pready;
    bit exp_pslverr;
    bit [31:0] exp_prdata;
    bit exp_read;
    fsg_model.get_outputs(rst_n, exp_fs, exp_irq, exp_pready, exp_pslverr, exp_prdata, exp_read);
    for (int k = 0; k < NumOutputs; k++) begin
      if (frame_start_out[k] !== exp_fs[k]) begin
        fsg_mismatches++;
        if (fsg_mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d frame_start_out[%0d] = %b, model %b",
              edge_now,
              k,
              frame_start_out[k],
              exp_fs[k]
          );
      end
    end
    if (irq !== exp_irq || apb.pready !== exp_pready ||
        (exp_pready && apb.pslverr !== exp_pslverr) || (exp_read && apb.prdata !== exp_prdata)) begin
      fsg_mismatches++;
      if (fsg_mismatches <= MaxPrinted)
        $display(
            "MISMATCH edge %0d irq %b pready %b pslverr %b prdata %h, model %b %b %b %h (paddr 0x%03h)",
            edge_now,
            irq,
            apb.pready,
            apb.pslverr,
            apb.prdata,
            exp_irq,
            exp_pready,
            exp_pslverr,
            exp_prdata,
            apb.paddr
        );
    end
    if (exp_read) reads_checked++;
  endfunction

  function automatic void compare_fabric();
    bit [127:0] exp_data;
    bit [ 15:0] exp_ack;
    bit [ 31:0] known;
    fab_model.get_outputs(rst_n, exp_data, exp_ack);
    known = fab_model.known_mask();
    for (int q = 0; q < Ports; q++) begin
      if (known[q] && data_out[8*q+:8] !== exp_data[8*q+:8]) begin
        fab_mismatches++;
        if (fab_mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d data_out[%0d] = %h, model %h",
              edge_now,
              q,
              data_out[8*q+:8],
              exp_data[8*q+:8]
          );
      end
      if (known[16+q] && ack_to_input[q] !== exp_ack[q]) begin
        fab_mismatches++;
        if (fab_mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d ack_to_input[%0d] = %b, model %b",
              edge_now,
              q,
              ack_to_input[q],
              exp_ack[q]
          );
      end
      if (data_out[8*q+:8] != 8'h00) data_bytes_seen++;
      if (ack_to_input[q] === 1'b1) acks_seen++;
    end
    if (known == '1) fab_compared_edges++;
  endfunction

  initial begin : monitor
    wait (fsg_model != null);
    process::self().srandom(seed ^ 32'h5EED_0002);
    forever begin
      bit fabric_fs;
      @(negedge clk);
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      data_in = tx_bytes.exists(edge_now) ? tx_bytes[edge_now] : '0;
      if (tx_bytes.exists(edge_now)) tx_bytes.delete(edge_now);
      ack_from_output = 16'($urandom) | 16'($urandom);
      #1;
      if (edge_now > 0) begin
        compare_fsgen();
        compare_fabric();
      end
      if (fab_mismatches >= MismatchLimit)
        finish_test(
            1'b0, $sformatf(
            "fabric_mismatches=%0d: fabric pins differ from the composed model", fab_mismatches));
      if (fsg_mismatches >= MismatchLimit)
        finish_test(1'b0, $sformatf(
                    "generator_mismatches=%0d: generator pins differ from its model", fsg_mismatches
                    ));
      // The fabric model takes the frame start the generator's model predicts
      fabric_fs = fsg_model.frame_starts(rst_n) [FabricOutput];
      fab_model.step(rst_n, fabric_fs, data_in, ack_from_output);
      fsg_model.step(rst_n, apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata,
                     FSG_LINK_BITS'(data_in));
      if (!rst_n) tx_bytes.delete();
      if (rst_n && fsg_model.frames_scheduled() > frames_planned)
        plan_frame(fsg_model.newest_frame());
      edges_done = edge_now;
      edge_now++;
      ->edge_event;
      if (edge_now > edge_budget)
        finish_test(1'b0, $sformatf(
                    "cycle watchdog: %0d edges over a budget of %0d", edge_now, edge_budget));
    end
  end

  // The bench's procedures are methods of one class: Verilator inlines a module's tasks and
  // functions at every call site but calls class methods. Their bodies use the bench's state
  // and signals above. The class is declared inside the bench module, in the module's file.
  // verilator lint_off DECLFILENAME
  class bench_steps;

    // Every transmitter at one fixed skew
    function automatic void set_skews(int value);
      random_skews = 1'b0;
      for (int p = 0; p < Ports; p++) begin
        skew[p] = value;
        bare[p] = 1'b0;
      end
    endfunction

    // ---------------------------------------------------------------- register access
    task automatic next_edge();
      @(edge_event);
    endtask

    task automatic wait_edges(int count);
      int target;
      target = edges_done + count;
      while (edges_done < target) @(edge_event);
    endtask

    function automatic void note_transfer(bit [11:0] addr, logic err);
      check(err === 1'b0, $sformatf("transfer at 0x%03h: PSLVERR", addr));
      check(apb.last_wait_cycles == 1, $sformatf(
            "APB transfer with %0d wait states, the specification has one", apb.last_wait_cycles));
    endfunction

    task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
      logic [31:0] rdata;
      logic err;
      apb.read(addr, rdata, err);
      note_transfer(addr, err);
      data = rdata;
      next_edge();
    endtask

    // A read checked by the scoreboard alone
    task automatic reg_peek(input bit [11:0] addr);
      logic [31:0] rdata;
      logic err;
      apb.read(addr, rdata, err);
      note_transfer(addr, err);
      if (rdata !== 32'h0) nonzero_reads++;
      next_edge();
    endtask

    task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
      logic err;
      apb.write(addr, data, err);
      note_transfer(addr, err);
      next_edge();
    endtask

    task automatic reg_expect(input bit [11:0] addr, input bit [31:0] expected, input string what);
      bit [31:0] data;
      reg_read(addr, data);
      check(data == expected, $sformatf(
            "%s: 0x%03h reads %h, expected %h", what, addr, data, expected));
    endtask

    function automatic bit [31:0] ctrl_word(bit enable, bit single, bit clear);
      bit [31:0] word;
      word = ctrl_modes;
      word[FSG_CTRL_ENABLE] = enable;
      word[FSG_CTRL_SINGLE] = single;
      word[FSG_CTRL_CLEAR] = clear;
      return word;
    endfunction

    task automatic wait_quiet();
      while (fsg_model.busy() || fsg_model.frames_pending() != 0) next_edge();
      // The fabric's last frame closes at the next frame start; its outputs run on a few edges
      wait_edges(FrontFsDelay + 12);
    endtask

    task automatic run_frames(input int count, input bit single);
      int target;
      target = fsg_model.frames_scheduled() + count;
      reg_write(FSG_ADDR_CTRL, ctrl_word(!single, single, 1'b0));
      while (fsg_model.frames_scheduled() < target) next_edge();
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
    endtask

    function automatic bit [11:0] link_addr(int link, bit [3:0] field);
      return 12'(int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * link + int'(field));
    endfunction

    // Taps: the fabric output gets tap, the others random
    task automatic set_taps(input bit [3:0] tap);
      bit [31:0] taps;
      taps = $urandom & 32'hFFFF;
      taps[4*FabricOutput+:4] = tap;
      reg_write(FSG_ADDR_TAPS, taps);
    endtask

    // ---------------------------------------------------------------- readback against the plan
    // After frames_run frames of one fixed skew plan: every link reads its programmed offset
    // (tap + launch + skew), the results and sticky errors follow from the plan alone
    task automatic check_skews(input int frames_run, input int tap, input int skew_tol,
                               input int expect_tol);
      bit [31:0] arrived_mask;
      bit [31:0] skew_err;
      bit [31:0] expect_err;
      int earliest;
      int latest;
      int expect_ofs;
      expect_ofs = tap + TxLaunch;
      arrived_mask = '0;
      earliest = BenchFrameLen;
      latest = 0;
      for (int p = 0; p < Ports; p++) begin
        if (tx_offset[p] == NoCell) continue;
        check(tx_offset[p] == tap + TxLaunch + skew[p], "bench: transmitter offset off its plan");
        arrived_mask[p] = 1'b1;
        if (tx_offset[p] < earliest) earliest = tx_offset[p];
        if (tx_offset[p] > latest) latest = tx_offset[p];
      end
      if (arrived_mask == '0) earliest = 0;
      skew_err   = '0;
      expect_err = '0;
      for (int p = 0; p < Ports; p++) begin
        if (!arrived_mask[p]) continue;
        skew_err[p] = tx_offset[p] - earliest > skew_tol;
        expect_err[p] = tx_offset[p] > expect_ofs + expect_tol || tx_offset[p] < expect_ofs - expect_tol;
      end
      reg_expect(FSG_ADDR_MEAS_COUNT, frames_run, "MEAS_COUNT");
      reg_expect(FSG_ADDR_FRAME_COUNT, frames_run, "FRAME_COUNT");
      reg_expect(FSG_ADDR_RES_SPAN, {16'(latest), 16'(earliest)}, "RES_SPAN");
      reg_expect(FSG_ADDR_RES_SKEW, {10'b0, 6'($countones(arrived_mask)), 16'(latest - earliest)},
                 "RES_SKEW");
      reg_expect(FSG_ADDR_RES_ARRIVED, arrived_mask, "RES_ARRIVED");
      reg_expect(FSG_ADDR_RES_EDGE, 32'h0, "RES_EDGE");
      reg_expect(FSG_ADDR_LINK_SKEW_ERR, skew_err, "LINK_SKEW_ERR");
      reg_expect(FSG_ADDR_LINK_EXPECT_ERR, expect_err, "LINK_EXPECT_ERR");
      for (int p = 0; p < Ports; p++) begin
        if (arrived_mask[p]) begin
          reg_expect(link_addr(p, FSG_LINK_LAST), {7'b0, 1'b1, tx_route[p], 16'(tx_offset[p])},
                     $sformatf("LINK_LAST(%0d), skew %0d", p, skew[p]));
          reg_expect(link_addr(p, FSG_LINK_MINMAX), {16'(tx_offset[p]), 16'(tx_offset[p])},
                     $sformatf("LINK_MINMAX(%0d)", p));
          reg_expect(link_addr(p, FSG_LINK_COUNT), frames_run, $sformatf("LINK_COUNT(%0d)", p));
        end else begin
          reg_expect(link_addr(p, FSG_LINK_LAST), 32'h0, $sformatf("LINK_LAST(%0d), no cell", p));
          reg_expect(link_addr(p, FSG_LINK_COUNT), 32'h0, $sformatf("LINK_COUNT(%0d), no cell", p));
        end
      end
    endtask

    // One skew plan over a few frames, then the readback
    task automatic run_skews(input int tap, input int skew_tol, input int expect_tol,
                             input int frames_run);
      set_taps(4'(tap));
      reg_write(FSG_ADDR_EXPECT, tap + TxLaunch);
      reg_write(FSG_ADDR_TOL, {16'b0, 8'(expect_tol), 8'(skew_tol)});
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b1));
      reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      run_frames(frames_run, 1'b0);
      wait_quiet();
      check_skews(frames_run, tap, skew_tol, expect_tol);
    endtask

    task automatic setup_generator();
      reg_write(FSG_ADDR_FRAME_LEN, BenchFrameLen);
      reg_write(FSG_ADDR_LAUNCH, {20'b0, 4'(FrontFsDelay), 8'(TxLaunch)});
    endtask

    // ---------------------------------------------------------------- tests
    task automatic test_skews();
      bit [3:0] late_port;
      bit [3:0] early_port;
      setup_generator();
      // All aligned, at taps 0, 3 and 15 on the fabric output
      set_skews(0);
      run_skews(0, 0, 0, 3);
      run_skews(3, 0, 0, 2);
      run_skews(15, 0, 0, 2);
      // One late link, one early link, each on every front element
      for (int f = 0; f < 4; f++) begin
        late_port = 4'(4 * f + $urandom_range(0, 3));
        set_skews(0);
        skew[late_port] = $urandom_range(1, 9);
        run_skews($urandom_range(0, 15), 0, 0, 2);
        early_port = 4'(4 * f + $urandom_range(0, 3));
        set_skews(2);
        skew[early_port] = -$urandom_range(1, 5);
        run_skews($urandom_range(0, 15), 1, 1, 2);
      end
      // Links that never arrive: one, half, all
      set_skews(0);
      skew[$urandom_range(0, Ports-1)] = NoCell;
      run_skews(4, 0, 0, 2);
      for (int p = 0; p < Ports; p += 2) skew[p] = NoCell;
      run_skews(4, 0, 0, 2);
      set_skews(NoCell);
      run_skews(4, 0, 0, 2);
      // Arrival at offset 1 (the edge after the frame start) and at the frame's last cycle,
      // the latter a routing byte alone
      set_skews(0);
      skew[1]  = 1 - TxLaunch;
      skew[14] = BenchFrameLen - 1 - TxLaunch;
      bare[14] = 1'b1;
      run_skews(0, 4, 4, 2);
      // Random skews per link, with tolerances around them
      for (int rep = 0; rep < 6; rep++) begin
        set_skews(0);
        for (int p = 0; p < Ports; p++)
        skew[p] = ($urandom_range(0, 7) == 0) ? NoCell : $urandom_range(0, 14) - 5;
        run_skews($urandom_range(0, 15), $urandom_range(0, 8), $urandom_range(0, 8), 2);
      end
    endtask

    // One batch of a test mode with every link aligned at the launch point; the measurement
    // keeps the generator's own frame grid, so every link reads the launch offset back
    task automatic mode_batch(input int frames_run, input bit single);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b1));
      reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      run_frames(frames_run, single);
      wait_quiet();
      check_skews(frames_run, ModeTap, 0, 0);
    endtask

    // Test modes against the fabric: held high, extra frame start in and after the decision
    // window, single frames, each also as a single frame
    task automatic test_modes();
      int started_before[8];
      int cut_before[8];
      int hold_lengths[3] = '{2, 3, 8};
      int back_cuts;
      setup_generator();
      set_taps(4'(ModeTap));
      reg_write(FSG_ADDR_EXPECT, ModeTap + TxLaunch);
      reg_write(FSG_ADDR_TOL, 32'h0);
      set_skews(0);
      // A normal start so that every element is in step
      mode_batch(2, 1'b0);
      wait_quiet();
      // Held high for h cycles: h frame starts at every element per generated frame
      foreach (hold_lengths[j]) begin
        for (int e = 0; e < 4; e++) begin
          started_before[e]   = fab_model.front(e).frames_started();
          started_before[4+e] = fab_model.back(e).frames_started();
        end
        reg_write(FSG_ADDR_TEST, {16'b0, 8'd1, 8'(hold_lengths[j])});
        ctrl_modes = 32'h1 << FSG_CTRL_HOLD_EN;
        mode_batch(3, 1'b0);
        ctrl_modes = '0;
        wait_quiet();
        for (int e = 0; e < 4; e++) begin
          // Three held frames, and the frame start that closes the last one is not sent
          check(fab_model.front(e).frames_started() - started_before[e] == 3 * hold_lengths[j],
                $sformatf(
                "front %0d: %0d frame starts for 3 frames held %0d",
                e,
                fab_model.front(
                    e
                ).frames_started() - started_before[e],
                hold_lengths[j]
                ));
          check(fab_model.back(e).frames_started() - started_before[4+e] == 3 * hold_lengths[j],
                $sformatf(
                "back %0d: %0d frame starts for 3 frames held %0d",
                e,
                fab_model.back(
                    e
                ).frames_started() - started_before[4+e],
                hold_lengths[j]
                ));
        end
      end
      // Extra frame start at ta+1 and ta+2: every front element's decision is cut, and every
      // back element that received a routing byte (the front forwards it in a cut frame). The
      // frame the extra start opens takes the next byte with its active bit set, the cell's
      // tag, as its routing byte: the models predict what that frame delivers.
      for (int cut_n = 1; cut_n <= 2; cut_n++) begin
        for (int e = 0; e < 4; e++) begin
          cut_before[e]   = fab_model.front(e).frames_cut();
          cut_before[4+e] = fab_model.back(e).frames_cut();
        end
        reg_write(FSG_ADDR_TEST, {16'b0, 8'(cut_n), 8'd2});
        ctrl_modes = 32'h1 << FSG_CTRL_CUT_EN;
        mode_batch(3, 1'b0);
        ctrl_modes = '0;
        wait_quiet();
        for (int e = 0; e < 4; e++) begin
          check(fab_model.front(e).frames_cut() - cut_before[e] == 3, $sformatf(
                "front %0d: %0d decisions cut in 3 frames with CUT_N %0d",
                e,
                fab_model.front(
                    e
                ).frames_cut() - cut_before[e],
                cut_n
                ));
        end
        back_cuts = 0;
        for (int e = 0; e < 4; e++) begin
          check(fab_model.back(e).frames_cut() - cut_before[4+e] <= 3, $sformatf(
                "back %0d: %0d decisions cut in 3 frames",
                e,
                fab_model.back(
                    e
                ).frames_cut() - cut_before[4+e]
                ));
          back_cuts += fab_model.back(e).frames_cut() - cut_before[4+e];
        end
        check(back_cuts > 0, $sformatf("CUT_N %0d: no back element decision was cut", cut_n));
      end
      // An extra frame start later in the frame: the decision commits, the cell is cut short
      reg_write(FSG_ADDR_TEST, {16'b0, 8'd20, 8'd2});
      ctrl_modes = 32'h1 << FSG_CTRL_CUT_EN;
      mode_batch(3, 1'b0);
      ctrl_modes = '0;
      wait_quiet();
      // Single frames: plain, held high, with a cut
      for (int mode = 0; mode < 3; mode++) begin
        int bytes_before;
        bytes_before = data_bytes_seen;
        reg_write(FSG_ADDR_TEST, {16'b0, 8'd1, 8'd3});
        ctrl_modes = (mode == 1) ? (32'h1 << FSG_CTRL_HOLD_EN) :
                     (mode == 2) ? (32'h1 << FSG_CTRL_CUT_EN) : 32'h0;
        mode_batch(1, 1'b1);
        ctrl_modes = '0;
        wait_quiet();
        // The frame start that would close the single frame never comes; the next one does
        mode_batch(1, 1'b1);
        wait_quiet();
        if (mode == 0)
          check(data_bytes_seen > bytes_before, "single frame: no cell byte left the fabric");
      end
      reg_write(FSG_ADDR_TEST, 32'h0000_0102);
    endtask

    // Random skews in every frame, random modes and taps per batch: the models are the judges
    task automatic test_random();
      setup_generator();
      random_skews = 1'b1;
      for (int batch = 0; batch < 12; batch++) begin
        set_taps(4'($urandom));
        reg_write(FSG_ADDR_TEST, {16'b0, 8'($urandom_range(0, 6)), 8'($urandom_range(0, 5))});
        reg_write(FSG_ADDR_TOL, $urandom & 32'h0707);
        reg_write(FSG_ADDR_EXPECT, $urandom_range(4, 24));
        ctrl_modes = '0;
        ctrl_modes[FSG_CTRL_HOLD_EN] = ($urandom_range(0, 3) == 0);
        ctrl_modes[FSG_CTRL_CUT_EN] = ($urandom_range(0, 3) == 0);
        if ($urandom_range(0, 4) == 0) run_frames(1, 1'b1);
        else run_frames($urandom_range(2, 6), 1'b0);
        for (int p = 0; p < Ports; p++) reg_peek(link_addr(p, FSG_LINK_LAST));
        wait_quiet();
      end
      ctrl_modes   = '0;
      random_skews = 1'b0;
    endtask

    task automatic report();
      $display("METRIC fsgen_fabric %s frames_generated=%0d frames_measured=%0d", test_name,
               fsg_model.frames_started(), fsg_model.frames_committed());
      metric("fsgen_mismatches", fsg_mismatches);
      metric("fabric_mismatches", fab_mismatches);
      metric("fabric_compared_edges", fab_compared_edges);
      metric("edges", edges_done + 1);
      metric("reads_checked", reads_checked);
      metric("nonzero_reads", nonzero_reads);
      metric("cells_launched", cells_launched);
      metric("fabric_data_bytes", data_bytes_seen);
      metric("fabric_acks", acks_seen);
      for (int e = 0; e < 4; e++) begin
        metric($sformatf("front%0d_frames_cut", e), fab_model.front(e).frames_cut());
        metric($sformatf("front%0d_frames_committed", e), fab_model.front(e).frames_committed());
        metric($sformatf("back%0d_frames_cut", e), fab_model.back(e).frames_cut());
      end
      if (fab_mismatches != 0)
        finish_test(
            1'b0, $sformatf(
            "fabric_mismatches=%0d: fabric pins differ from the composed model", fab_mismatches));
      if (fsg_mismatches != 0)
        finish_test(1'b0, $sformatf(
                    "generator_mismatches=%0d: generator pins differ from its model", fsg_mismatches
                    ));
      if (errors != 0) finish_test(1'b0, first_error);
      if (fsg_model.frames_started() != fsg_model.frames_committed() + fsg_model.frames_dropped())
        finish_test(1'b0, $sformatf(
                    "frames generated %0d, measured %0d",
                    fsg_model.frames_started(),
                    fsg_model.frames_committed()
                    ));
      if (reads_checked == 0 || cells_launched == 0 || fab_compared_edges == 0)
        finish_test(1'b0, "no register read, cell or fabric edge was checked");
      finish_test(1'b1, "");
    endtask
  endclass
  // verilator lint_on DECLFILENAME

  bench_steps steps = new();

  initial begin : test_thread
    int init_reset;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_edges=%d", edge_budget)) edge_budget = DefaultEdgeBudget;
    process::self().srandom(seed);
    init_reset = $urandom_range(2, 5);
    reset_left = init_reset;
    for (int p = 0; p < Ports; p++) begin
      skew[p] = 0;
      bare[p] = 1'b0;
      tx_route[p] = 8'h01;
      tx_offset[p] = NoCell;
    end
    fab_model = new();
    fsg_model = new(NumOutputs, Ports);
    steps.wait_edges(init_reset + 2);
    case (test_name)
      "skews":  steps.test_skews();
      "modes":  steps.test_modes();
      "random": steps.test_random();
      default:  finish_test(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    steps.report();
  end

endmodule
