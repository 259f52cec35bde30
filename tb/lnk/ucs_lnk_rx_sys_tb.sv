// End-to-end bench of the fabric-link receiver: transmitters in front of a real ucs_element
// (4x4 deployment) or ucs_fabric16 (FABRIC = 1), a receiver behind every output with a random
// acknowledgement decision per frame. Every cell a transmitter reports delivered is received
// good exactly once at its destination in a frame with a positive level, every positive good
// cell is a delivered one, and no receiver sees a stray byte or a CRC error.
module ucs_lnk_rx_sys_tb;
  import ucs_lnk_tx_model_pkg::*;

  parameter bit FABRIC = 0;

  localparam int Ports = FABRIC ? 16 : 4;
  localparam time HalfPeriod = 5ns;
  localparam int MaxPrinted = 10;
  localparam logic [7:0] TxLaunch = FABRIC ? 8'd6 : 8'd1;
  localparam logic [7:0] TxAck = FABRIC ? 8'd37 : 8'd32;
  localparam logic [7:0] RxOffset = FABRIC ? 8'd11 : 8'd3;
  // the tag of a cell launched at ta is on the receiver's link at ta + 3 + latency
  localparam longint TagLag = FABRIC ? 8 : 5;
  localparam longint StartLag = TagLag + 2;  // lnk_rx_cell_start two edges later
  localparam longint ResultLag = TagLag + 55;  // the receiver's result
  localparam int DefaultEdgeBudget = 2000000;
  // bytes a receiver shows of a cell: all but the routing byte, the pads, the tag and the CRC
  localparam int ShownBytes = CellBytes - 5;

  logic clk;
  logic rst_n = 1'b1;
  logic frame_start = 1'b0;
  logic [Ports-1:0] cell_valid = '0;
  logic [3:0] cell_dest[Ports];
  logic [3:0] cell_src[Ports];
  logic [Ports-1:0] cell_prio = '0;
  logic [7:0] cell_data[Ports];
  logic [Ports-1:0] ack_next = '0;
  wire [Ports-1:0] ack_to_input, ack_from_output;
  wire [8*Ports-1:0] link_in, link_out;
  wire [Ports-1:0] rd_en, launch, delivered, retry, dropped, cut, tx_cfg_err;
  wire [5:0] rd_idx[Ports];
  wire [Ports-1:0] rx_take, rx_frame, rx_start, rx_prio, rx_bv, rx_good, rx_crc, rx_trunc;
  wire [Ports-1:0] rx_stray, rx_cfg_err;
  wire [3:0] rx_src [Ports];
  wire [5:0] rx_idx [Ports];
  wire [7:0] rx_byte[Ports];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    ucs_lnk_tx u_tx (
        .clk             (clk),
        .rst_n           (rst_n),
        .frame_start     (frame_start),
        .cfg_deploy      (FABRIC),
        .cfg_launch      (TxLaunch),
        .cfg_ack         (TxAck),
        .cfg_frame_len   (16'd64),
        .cfg_retry_limit (8'd0),
        .cell_valid      (cell_valid[port]),
        .cell_dest       (cell_dest[port]),
        .cell_prio       (cell_prio[port]),
        .cell_src        (cell_src[port]),
        .cell_new        (1'b0),
        .lnk_tx_rd_en    (rd_en[port]),
        .lnk_tx_rd_idx   (rd_idx[port]),
        .cell_data       (cell_data[port]),
        .data_out        (link_in[8*port+:8]),
        .ack_to_input    (ack_to_input[port]),
        .lnk_tx_launch   (launch[port]),
        .lnk_tx_delivered(delivered[port]),
        .lnk_tx_retry    (retry[port]),
        .lnk_tx_dropped  (dropped[port]),
        .lnk_tx_cut      (cut[port]),
        .lnk_tx_cfg_err  (tx_cfg_err[port])
    );
    ucs_lnk_rx u_rx (
        .clk                (clk),
        .rst_n              (rst_n),
        .frame_start        (frame_start),
        .cfg_rx_offset      (RxOffset),
        .data_in            (link_out[8*port+:8]),
        .ack_next           (ack_next[port]),
        .ack_from_output    (ack_from_output[port]),
        .lnk_rx_ack_take    (rx_take[port]),
        .lnk_rx_frame       (rx_frame[port]),
        .lnk_rx_cell_start  (rx_start[port]),
        .lnk_rx_tag_src     (rx_src[port]),
        .lnk_rx_tag_prio    (rx_prio[port]),
        .lnk_rx_byte_valid  (rx_bv[port]),
        .lnk_rx_byte_idx    (rx_idx[port]),
        .lnk_rx_byte        (rx_byte[port]),
        .lnk_rx_cell_good   (rx_good[port]),
        .lnk_rx_cell_crc_err(rx_crc[port]),
        .lnk_rx_cell_trunc  (rx_trunc[port]),
        .lnk_rx_stray       (rx_stray[port]),
        .lnk_rx_cfg_err     (rx_cfg_err[port])
    );
  end

  ucs_switch_dut #(
      .FABRIC(FABRIC)
  ) u_switch (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (link_in),
      .ack_to_input   (ack_to_input),
      .data_out       (link_out),
      .ack_from_output(ack_from_output)
  );

  // ---------------------------------------------------------------- reporting
  string test_name = "";
  int errors = 0;
  string first_error = "";
  // The count and the message are kept by a function that reaches only its arguments, so that
  // it is built once as a call: fail itself is inlined at each of its call sites, and the loops
  // over the ports that hold most of them are unrolled.
  function automatic void note_error(ref int count, ref string first, input string what);
    /*verilator no_inline_task*/
    count++;
    if (first == "") first = what;
    if (count <= MaxPrinted) $display("ERROR: %s", what);
  endfunction
  function automatic void fail(string what);
    note_error(errors, first_error, what);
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

  // ---------------------------------------------------------------- cell sources and attempts
  typedef struct {
    longint ta;
    int dest;
    logic prio;
    logic [7:0] bytes[DataBytes];
    int result;  // 0 open, 1 delivered, 2 retried (not delivered)
    bit cut;
    bit seen;  // the receiver reported a result for it
  } attempt_t;
  localparam int ResOpen = 0, ResDelivered = 1, ResRetry = 2;

  attempt_t attempts[Ports][$];
  bit src_has[Ports];
  int src_release[Ports];
  logic [7:0] src_bytes[Ports][DataBytes];
  bit rd_en_hist[Ports][3];
  int rd_idx_hist[Ports][3];
  int offered = 0, cells_wanted, ack_pct, short_pct, seed, edge_budget;
  longint edge_no = 0;
  // receivers: the cell being received, its matched attempt and the level of its frame
  int rx_port_src[Ports];
  int rx_attempt[Ports];
  longint rx_attempt_ta[Ports];
  logic [7:0] rx_cell[Ports][DataBytes];
  int rx_count[Ports];
  bit level_hist[Ports][4];
  // counts
  int n_launch = 0, n_delivered = 0, n_retry = 0, n_cut = 0, n_good_pos = 0, n_good_neg = 0;
  int n_trunc = 0, n_frames = 0, n_takes_pos = 0, n_takes_neg = 0, results_done = 0;

  function automatic void new_cell(int port);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] port_id = port;  // at most sixteen ports: the low bits name it
    // verilator lint_on UNUSEDSIGNAL
    src_has[port]   = 1;
    cell_dest[port] = FABRIC ? 4'($urandom) : 4'($urandom_range(0, 3));
    cell_prio[port] = 1'($urandom);
    cell_src[port]  = port_id[3:0];
    foreach (src_bytes[port][k]) src_bytes[port][k] = 8'($urandom);
    offered++;
  endfunction

  // Transmitter side: launches open an attempt; results close the oldest open one.
  function automatic void watch_transmitters();
    attempt_t rec;
    for (int port = 0; port < Ports; port++) begin
      if (delivered[port] || retry[port] || dropped[port]) begin
        bit found = 0;
        foreach (attempts[port][n])
        if (!found && attempts[port][n].result == ResOpen) begin
          attempts[port][n].result = delivered[port] ? ResDelivered : ResRetry;
          attempts[port][n].cut = cut[port];
          found = 1;
        end
        if (!found) fail($sformatf("edge %0d: result of input %0d with no launch", edge_no, port));
        if (dropped[port]) fail($sformatf("edge %0d: input %0d dropped a cell", edge_no, port));
        if (delivered[port]) begin
          n_delivered++;
          results_done++;
          src_release[port] = 2;
        end else begin
          n_retry++;
        end
        if (cut[port]) n_cut++;
      end
      if (launch[port]) begin
        rec.ta   = edge_no;
        rec.dest = int'(cell_dest[port]);
        rec.prio = cell_prio[port];
        foreach (rec.bytes[k]) rec.bytes[k] = src_bytes[port][k];
        rec.result = ResOpen;
        rec.cut = 0;
        rec.seen = 0;
        attempts[port].push_back(rec);
        n_launch++;
      end
      if (tx_cfg_err[port]) fail($sformatf("edge %0d: transmitter %0d cfg_err", edge_no, port));
    end
  endfunction

  // Receiver side, edge e (outputs after edge e - 1 are on the pins): cell starts are matched
  // with the attempt launched StartLag edges earlier on the input the tag names.
  function automatic void watch_receivers();
    for (int out = 0; out < Ports; out++) begin
      for (int k = 3; k > 0; k--) level_hist[out][k] = level_hist[out][k-1];
      level_hist[out][0] = ack_from_output[out];
      if (rx_take[out]) begin
        if (ack_next[out]) n_takes_pos++;
        else n_takes_neg++;
      end
      if (rx_frame[out]) n_frames++;
      if (rx_stray[out]) fail($sformatf("edge %0d: receiver %0d stray byte", edge_no, out));
      if (rx_crc[out]) fail($sformatf("edge %0d: receiver %0d CRC error", edge_no, out));
      if (rx_cfg_err[out]) fail($sformatf("edge %0d: receiver %0d cfg_err", edge_no, out));
      if (rx_start[out]) begin
        int src = int'(rx_src[out]);
        rx_port_src[out] = src;
        rx_attempt[out]  = -1;
        foreach (attempts[src][n])
        if (attempts[src][n].ta == edge_no - StartLag) rx_attempt[out] = n;
        if (rx_attempt[out] < 0)
          fail($sformatf(
               "edge %0d: receiver %0d cell from %0d with no launch at %0d",
               edge_no,
               out,
               src,
               edge_no - StartLag
               ));
        else if (attempts[src][rx_attempt[out]].dest != out)
          fail($sformatf(
               "edge %0d: receiver %0d got a cell for %0d (misroute)",
               edge_no,
               out,
               attempts[src][rx_attempt[out]].dest
               ));
        else if (attempts[src][rx_attempt[out]].prio != rx_prio[out])
          fail($sformatf(
               "edge %0d: receiver %0d tag priority %b, sent %b",
               edge_no,
               out,
               rx_prio[out],
               attempts[src][rx_attempt[out]].prio
               ));
        rx_count[out] = 0;
        rx_attempt_ta[out] = rx_attempt[out] < 0 ? -1 : attempts[src][rx_attempt[out]].ta;
      end
      if (rx_bv[out]) begin
        rx_cell[out][rx_idx[out]] = rx_byte[out];
        rx_count[out]++;
      end
      if (rx_good[out] || rx_trunc[out]) judge_result(out);
    end
  endfunction

  function automatic void judge_result(int out);
    int src = rx_port_src[out], n = -1;
    // the level over the cell's frame: three edges before its result, inside its frame
    bit level = level_hist[out][3];
    // the attempt by its launch edge: indices move as older attempts retire
    foreach (attempts[src][k]) if (attempts[src][k].ta == rx_attempt_ta[out]) n = k;
    if (n < 0) return;
    attempts[src][n].seen = 1;
    if (rx_trunc[out]) begin
      n_trunc++;
      if (!attempts[src][n].cut || attempts[src][n].result != ResRetry)
        fail(
            $sformatf(
            "edge %0d: receiver %0d truncated the cell from %0d that was not cut", edge_no, out, src
            ));
      return;
    end
    if (edge_no != attempts[src][n].ta + ResultLag)
      fail($sformatf(
           "edge %0d: receiver %0d result, expected at %0d",
           edge_no,
           out,
           attempts[src][n].ta + ResultLag
           ));
    foreach (rx_cell[out][k])
    if (rx_cell[out][k] !== attempts[src][n].bytes[k]) begin
      fail($sformatf(
           "edge %0d: receiver %0d byte %0d is %h, sent %h",
           edge_no,
           out,
           k,
           rx_cell[out][k],
           attempts[src][n].bytes[k]
           ));
      break;
    end
    if (rx_count[out] != ShownBytes)
      fail($sformatf(
           "edge %0d: receiver %0d showed %0d bytes of a good cell", edge_no, out, rx_count[out]));
    if (level) n_good_pos++;
    else n_good_neg++;
    if ((attempts[src][n].result == ResDelivered) != level)
      fail($sformatf(
           "edge %0d: receiver %0d level %0d for the cell from %0d reported %s",
           edge_no,
           out,
           level,
           src,
           attempts[src][n].result == ResDelivered ? "delivered" : "not delivered"
           ));
  endfunction

  // Attempts are closed once the receiver's result time has passed: a delivered one must have
  // been received good exactly then.
  function automatic void retire_attempts();
    for (int port = 0; port < Ports; port++) begin
      while (attempts[port].size() > 0 && attempts[port][0].result != ResOpen &&
             edge_no > attempts[port][0].ta + ResultLag + 2) begin
        if (attempts[port][0].result == ResDelivered && !attempts[port][0].seen)
          fail($sformatf(
               "input %0d: the cell launched at %0d was delivered but not received",
               port,
               attempts[port][0].ta
               ));
        attempts[port].delete(0);
      end
    end
  endfunction

  int to_next_fs = 0;
  bit frames_on = 0;
  function automatic void drive();
    for (int port = 0; port < Ports; port++) begin
      if (src_release[port] > 0) begin
        src_release[port]--;
        if (src_release[port] == 0) src_has[port] = 0;
      end
      if (!src_has[port] && offered < cells_wanted) new_cell(port);
      cell_valid[port] = src_has[port];
      cell_data[port]  = rd_en_hist[port][2] ? src_bytes[port][rd_idx_hist[port][2]] : 8'($urandom);
      ack_next[port]   = ($urandom_range(0, 99) < ack_pct);
    end
    frame_start = 1'b0;
    if (frames_on) begin
      if (to_next_fs > 0) to_next_fs--;
      if (to_next_fs == 0) begin
        frame_start = 1'b1;
        to_next_fs  = ($urandom_range(0, 99) < short_pct) ? $urandom_range(20, 56) : 64;
      end
    end
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cells=%d", cells_wanted)) cells_wanted = 400;
    if (!$value$plusargs("ack_pct=%d", ack_pct)) ack_pct = 70;
    if (!$value$plusargs("short_pct=%d", short_pct)) short_pct = 0;
    if (!$value$plusargs("max_edges=%d", edge_budget)) edge_budget = DefaultEdgeBudget;
    process::self().srandom(seed);
    for (int port = 0; port < Ports; port++) begin
      cell_data[port] = 8'h00;
      cell_dest[port] = 4'd0;
      cell_src[port] = 4'd0;
      rx_attempt[port] = -1;
      rx_attempt_ta[port] = -1;
      rx_port_src[port] = 0;
    end
    $display("lnk_rx_sys bench: test %s seed %0d %s, RX_OFFSET %0d", test_name, seed,
             FABRIC ? "16x16 fabric" : "4x4 element", RxOffset);
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    to_next_fs = 8;
    frames_on = 1;
    forever begin
      @(negedge clk);
      edge_no++;
      watch_transmitters();
      watch_receivers();
      retire_attempts();
      for (int port = 0; port < Ports; port++) begin
        rd_en_hist[port][2]  = rd_en_hist[port][1];
        rd_en_hist[port][1]  = rd_en_hist[port][0];
        rd_en_hist[port][0]  = rd_en[port];
        rd_idx_hist[port][2] = rd_idx_hist[port][1];
        rd_idx_hist[port][1] = rd_idx_hist[port][0];
        rd_idx_hist[port][0] = int'(rd_idx[port]);
      end
      drive();
      if (errors > MaxPrinted) break;
      if (results_done >= cells_wanted) begin
        drain();
        break;
      end
      if (edge_no >= longint'(edge_budget))
        finish_test(0, $sformatf(
                    "cycle watchdog: %0d edges, %0d of %0d cells delivered",
                    edge_no,
                    results_done,
                    cells_wanted
                    ));
    end
    $display("METRIC lnk_rx_sys_launches %0d", n_launch);
    $display("METRIC lnk_rx_sys_delivered %0d", n_delivered);
    $display("METRIC lnk_rx_sys_retries %0d cuts %0d", n_retry, n_cut);
    $display("METRIC lnk_rx_sys_good_positive %0d negative %0d", n_good_pos, n_good_neg);
    $display("METRIC lnk_rx_sys_truncated %0d", n_trunc);
    $display("METRIC lnk_rx_sys_takes_positive %0d negative %0d", n_takes_pos, n_takes_neg);
    $display("METRIC lnk_rx_sys_mismatches %0d", errors);
    if (n_good_pos != n_delivered)
      fail($sformatf(
           "%0d cells received good with a positive level, %0d delivered", n_good_pos, n_delivered
           ));
    if (n_delivered != cells_wanted)
      fail($sformatf("%0d of %0d cells delivered", n_delivered, cells_wanted));
    if (n_good_neg == 0) fail("no good cell met a negative level: refusals not exercised");
    if (short_pct > 0 && n_trunc == 0) fail("no truncation although frames were cut");
    finish_test(1, "");
  end

  // A few frames more, so that the receivers report the last delivered cells.
  task automatic drain();
    repeat (200) begin
      @(negedge clk);
      edge_no++;
      watch_transmitters();
      watch_receivers();
      retire_attempts();
      drive();
    end
    for (int port = 0; port < Ports; port++)
      foreach (attempts[port][n])
        if (attempts[port][n].result == ResDelivered && !attempts[port][n].seen)
          fail($sformatf(
               "input %0d: the cell launched at %0d was delivered but not received",
               port,
               attempts[port][n].ta
               ));
  endtask
endmodule
