// System bench of the output port controller: transmitters fed by the bench in front of a real
// ucs_element (4x4 deployment) or ucs_fabric16 (FABRIC = 1), an OPC with a UTOPIA PHY model
// behind every output. Every cell a transmitter reports delivered leaves its destination's
// UTOPIA exactly once, in delivery order, with its header, payload and an independently
// computed HEC; no other cell leaves; the OPC counters agree at the end.
module ucs_opc_sys_tb;
  import ucs_lnk_tx_model_pkg::*;
  import ucs_opc_model_pkg::*;

  parameter bit FABRIC = 0;
  parameter int QUEUE_SLOTS = 4;

  localparam int Ports = FABRIC ? 16 : 4;
  localparam int ClkHalfPs = 1000;
  localparam int MaxPrinted = 10;
  localparam logic [7:0] TxLaunch = FABRIC ? 8'd6 : 8'd1;
  localparam logic [7:0] TxAck = FABRIC ? 8'd37 : 8'd32;
  localparam int DefaultEdgeBudget = 3000000;
  localparam int FrameLen = 64;  // frames that hold a whole fabric cell: no cut

  logic clk = 1'b0;
  logic line_clk = 1'b0;
  logic rst_n = 1'b1;
  logic line_rst_n = 1'b1;
  logic frame_start = 1'b0;
  logic [Ports-1:0] cell_valid = '0;
  logic [3:0] cell_dest[Ports];
  logic [3:0] cell_src[Ports];
  logic [Ports-1:0] cell_prio = '0;
  logic [7:0] cell_data[Ports];
  wire [Ports-1:0] ack_to_input, ack_from_output;
  wire [8*Ports-1:0] link_in, link_out;
  wire [Ports-1:0] rd_en, launch, delivered, retry, dropped, cut, tx_cfg_err;
  wire [5:0] rd_idx[Ports];
  wire [Ports-1:0] irq, utx_soc, utx_enb_n, utx_clav;
  wire [7:0] utx_data[Ports];

  // ---------------------------------------------------------------- clocks
  int line_half_ps = 5000;
  initial begin
    forever #(ClkHalfPs * 1ps) clk = ~clk;
  end
  initial begin
    int value;
    if ($value$plusargs("line_period=%d", value)) line_half_ps = (value / 4) * 2;
    if (line_half_ps < 2 * ClkHalfPs) line_half_ps = 2 * ClkHalfPs;
    // an odd phase: no line edge meets a clk edge; the delays are known only at run time
    // verilator lint_off ZERODLY
    #(777ps);
    forever #(line_half_ps * 1ps) line_clk = ~line_clk;
    // verilator lint_on ZERODLY
  end

  // ---------------------------------------------------------------- reporting
  string test_name = "";
  int errors = 0;
  string first_error = "";
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR: %s", what);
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

  // ---------------------------------------------------------------- expected cells per output
  typedef struct {
    longint ta;
    int dest;
    atm_cell_t atm;
    bit open;
  } attempt_t;
  attempt_t attempts[Ports][$];
  atm_cell_t expected[Ports][$];
  int delivered_to[Ports];
  int cells_out[Ports];
  // configuration and end-of-run register reads, one APB master per port
  bit cfg_go = 0, read_go = 0;
  bit cfg_done[Ports], read_done[Ports];
  logic [31:0] reg_rx_cells[Ports], reg_accepted[Ports], reg_refused[Ports], reg_crc[Ports];
  logic [31:0] reg_trunc[Ports], reg_stray[Ports], reg_tx_cells[Ports], reg_status[Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    ucs_apb_if apb (.pclk(clk));

    ucs_lnk_tx u_tx (
        .clk             (clk),
        .rst_n           (rst_n),
        .frame_start     (frame_start),
        .cfg_deploy      (FABRIC),
        .cfg_launch      (TxLaunch),
        .cfg_ack         (TxAck),
        .cfg_frame_len   (16'(FrameLen)),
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

    ucs_opc #(
        .QUEUE_SLOTS(QUEUE_SLOTS)
    ) u_opc (
        .clk            (clk),
        .rst_n          (rst_n),
        .frame_start    (frame_start),
        .data_in        (link_out[8*port+:8]),
        .ack_from_output(ack_from_output[port]),
        .psel           (apb.psel),
        .penable        (apb.penable),
        .pwrite         (apb.pwrite),
        .paddr          (apb.paddr),
        .pwdata         (apb.pwdata),
        .prdata         (apb.prdata),
        .pready         (apb.pready),
        .pslverr        (apb.pslverr),
        .irq            (irq[port]),
        .line_clk       (line_clk),
        .line_rst_n     (line_rst_n),
        .utx_data       (utx_data[port]),
        .utx_soc        (utx_soc[port]),
        .utx_enb_n      (utx_enb_n[port]),
        .utx_clav       (utx_clav[port])
    );

    ucs_apb_chk u_apb_chk (
        .pclk   (clk),
        .presetn(rst_n),
        .psel   (apb.psel),
        .penable(apb.penable),
        .pwrite (apb.pwrite),
        .paddr  (apb.paddr),
        .pwdata (apb.pwdata),
        .prdata (apb.prdata),
        .pready (apb.pready),
        .pslverr(apb.pslverr)
    );

    ucs_utopia_tx_phy #(
        .NAME($sformatf("phy%0d", port))
    ) u_phy (
        .tx_clk  (line_clk),
        .tx_rst_n(line_rst_n),
        .tx_data (utx_data[port]),
        .tx_soc  (utx_soc[port]),
        .tx_enb_n(utx_enb_n[port]),
        .tx_clav (utx_clav[port])
    );

    // the port's APB master: enable (and the deployment), then the counters at the end
    initial begin
      logic err;
      cfg_done[port]  = 0;
      read_done[port] = 0;
      wait (cfg_go);
      apb.write(AddrCtrl, {30'h0, FABRIC, 1'b1}, err);
      if (err || apb.last_wait_cycles != 1)
        fail($sformatf(
             "port %0d: CTRL write, PSLVERR %b, %0d wait states", port, err, apb.last_wait_cycles));
      cfg_done[port] = 1;
      wait (read_go);
      apb.read(AddrRxCells, reg_rx_cells[port], err);
      apb.read(AddrAccepted, reg_accepted[port], err);
      apb.read(AddrRefused, reg_refused[port], err);
      apb.read(AddrCrcErrs, reg_crc[port], err);
      apb.read(AddrTruncated, reg_trunc[port], err);
      apb.read(AddrStray, reg_stray[port], err);
      apb.read(AddrTxCells, reg_tx_cells[port], err);
      apb.read(AddrStatus, reg_status[port], err);
      read_done[port] = 1;
    end

    // UTOPIA: each cell against the head of this output's expected cells
    initial begin
      logic [7:0] got[AtmCellBytes];
      longint soc_edge;
      atm_cell_t want;
      forever begin
        @(negedge line_clk);
        while (u_phy.pop_cell(
            got, soc_edge
        )) begin
          if (expected[port].size() == 0) begin
            fail($sformatf(
                 "output %0d, line edge %0d: a cell that was not delivered", port, soc_edge));
            continue;
          end
          want = expected[port][0];
          expected[port].delete(0);
          /*verilator unroll_disable*/
          foreach (want[k])
          if (got[k] !== want[k]) begin
            fail($sformatf(
                 "output %0d, line edge %0d: cell %0d octet %0d is %h, expected %h",
                 port,
                 soc_edge,
                 cells_out[port],
                 k + 1,
                 got[k],
                 want[k]
                 ));
            break;
          end
          cells_out[port]++;
        end
        if (u_phy.protocol_errors != 0)
          fail($sformatf("output %0d UTOPIA: %s", port, u_phy.first_error));
        if (u_phy.hec_errors != 0) fail($sformatf("output %0d UTOPIA: wrong HEC", port));
      end
    end

    initial begin
      int pct;
      if ($value$plusargs("bp_pct=%d", pct)) u_phy.set_random_backpressure(pct, 400);
    end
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

  // ---------------------------------------------------------------- cell sources
  // Loops marked unroll_disable stay loops in the simulator: unrolled by Verilator, each port's
  // copy of the per-edge bookkeeping (with its cell and HEC computation) added to the C++.
  bit src_has[Ports];
  int src_release[Ports];
  logic [7:0] src_bytes[Ports][DataBytes];
  bit rd_en_hist[Ports][3];
  int rd_idx_hist[Ports][3];
  int seq_no[Ports];
  int offered = 0, cells_wanted, seed, edge_budget, hot_pct;
  longint edge_no = 0;
  int n_launch = 0, n_delivered = 0, n_retry = 0;

  // Header: source and a sequence number, so a cell on the line names its origin.
  function automatic void new_cell(int port);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] port_id = port;  // at most sixteen ports: the low bits name it
    logic [31:0] seq_id = seq_no[port];
    // verilator lint_on UNUSEDSIGNAL
    src_has[port] = 1;
    if (hot_pct > 0 && $urandom_range(0, 99) < hot_pct) cell_dest[port] = 4'd1;
    else cell_dest[port] = FABRIC ? 4'($urandom) : 4'($urandom_range(0, 3));
    cell_prio[port] = 1'($urandom);
    cell_src[port] = port_id[3:0];
    src_bytes[port][0] = {4'h0, port_id[3:0]};
    src_bytes[port][1] = seq_id[15:8];
    src_bytes[port][2] = seq_id[7:0];
    src_bytes[port][3] = 8'($urandom);
    /*verilator unroll_disable*/
    for (int k = 4; k < DataBytes; k++) src_bytes[port][k] = 8'($urandom);
    seq_no[port]++;
    offered++;
  endfunction

  // the port indexes arrays of Ports entries
  // verilator lint_off UNUSEDSIGNAL
  function automatic atm_cell_t atm_of(int port);
    // verilator lint_on UNUSEDSIGNAL
    atm_cell_t atm;
    /*verilator unroll_disable*/
    for (int k = 0; k < 4; k++) atm[k] = src_bytes[port][k];
    atm[4] = hec_by_division({src_bytes[port][0], src_bytes[port][1], src_bytes[port][2],
                              src_bytes[port][3]});
    /*verilator unroll_disable*/
    for (int k = 4; k < DataBytes; k++) atm[k+1] = src_bytes[port][k];
    return atm;
  endfunction

  // A delivered cell is expected at its destination, in the order of delivery (one cell per
  // output and frame, so the order of the transmitters' results within a frame does not matter).
  function automatic void watch_transmitters();
    attempt_t rec;
    attempt_t done[$];
    /*verilator unroll_disable*/
    for (int port = 0; port < Ports; port++) begin
      if (delivered[port] || retry[port] || dropped[port]) begin
        if (attempts[port].size() == 0) begin
          fail($sformatf("edge %0d: result of input %0d with no launch", edge_no, port));
        end else begin
          rec = attempts[port][0];
          attempts[port].delete(0);
          if (delivered[port]) begin
            done.push_back(rec);
            n_delivered++;
            src_release[port] = 2;
          end else begin
            n_retry++;
          end
        end
        if (dropped[port]) fail($sformatf("edge %0d: input %0d dropped a cell", edge_no, port));
      end
      if (launch[port]) begin
        rec.ta   = edge_no;
        rec.dest = int'(cell_dest[port]);
        rec.atm  = atm_of(port);
        rec.open = 1;
        attempts[port].push_back(rec);
        n_launch++;
      end
      if (tx_cfg_err[port]) fail($sformatf("edge %0d: transmitter %0d cfg_err", edge_no, port));
      // frames of 64 edges cut nothing, and no interrupt is enabled
      if (cut[port]) fail($sformatf("edge %0d: input %0d cut", edge_no, port));
      if (irq[port]) fail($sformatf("edge %0d: output %0d irq without IRQ_EN", edge_no, port));
    end
    foreach (done[n]) begin
      expected[done[n].dest].push_back(done[n].atm);
      delivered_to[done[n].dest]++;
    end
  endfunction

  int to_next_fs = 0;
  bit frames_on = 0;
  function automatic void drive();
    /*verilator unroll_disable*/
    for (int port = 0; port < Ports; port++) begin
      if (src_release[port] > 0) begin
        src_release[port]--;
        if (src_release[port] == 0) src_has[port] = 0;
      end
      if (!src_has[port] && offered < cells_wanted) new_cell(port);
      cell_valid[port] = src_has[port];
      cell_data[port]  = rd_en_hist[port][2] ? src_bytes[port][rd_idx_hist[port][2]] : 8'($urandom);
    end
    frame_start = 1'b0;
    if (frames_on) begin
      if (to_next_fs > 0) to_next_fs--;
      if (to_next_fs == 0) begin
        frame_start = 1'b1;
        to_next_fs  = FrameLen;
      end
    end
  endfunction

  function automatic bit all_out();
    for (int port = 0; port < Ports; port++)
    if (expected[port].size() != 0 || cells_out[port] != delivered_to[port]) return 0;
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cells=%d", cells_wanted)) cells_wanted = 400;
    if (!$value$plusargs("hot_pct=%d", hot_pct)) hot_pct = 0;
    if (!$value$plusargs("max_edges=%d", edge_budget)) edge_budget = DefaultEdgeBudget;
    process::self().srandom(seed);
    if (FrameLen < CellBytes) finish_test(0, "frames too short for a fabric cell");
    /*verilator unroll_disable*/
    for (int port = 0; port < Ports; port++) begin
      cell_data[port] = 8'h00;
      cell_dest[port] = 4'd0;
      cell_src[port] = 4'd0;
      seq_no[port] = 0;
      delivered_to[port] = 0;
      cells_out[port] = 0;
    end
    $display("opc_sys bench: test %s seed %0d %s, QUEUE_SLOTS %0d, line half period %0d ps",
             test_name, seed, FABRIC ? "16x16 fabric" : "4x4 element", QUEUE_SLOTS, line_half_ps);
    #1;
    rst_n = 1'b0;
    line_rst_n = 1'b0;
    repeat (6) @(negedge line_clk);
    line_rst_n = 1'b1;
    @(negedge clk);
    rst_n  = 1'b1;
    cfg_go = 1;
    for (int port = 0; port < Ports; port++) wait (cfg_done[port]);
    to_next_fs = 8;
    frames_on  = 1;
    forever begin
      @(negedge clk);
      edge_no++;
      watch_transmitters();
      /*verilator unroll_disable*/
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
      if (n_delivered >= cells_wanted && all_out()) break;
      if (edge_no >= longint'(edge_budget))
        finish_test(0, $sformatf(
                    "cycle watchdog: %0d edges, %0d of %0d cells delivered",
                    edge_no,
                    n_delivered,
                    cells_wanted
                    ));
    end
    if (errors > MaxPrinted) finish_test(0, "");
    repeat (200) @(negedge clk);
    read_go = 1;
    for (int port = 0; port < Ports; port++) wait (read_done[port]);
    /*verilator unroll_disable*/
    for (int port = 0; port < Ports; port++) begin
      if (int'(reg_accepted[port]) != delivered_to[port] ||
          int'(reg_tx_cells[port]) != delivered_to[port])
        fail($sformatf(
             "output %0d: ACCEPTED %0d, TX_CELLS %0d, %0d cells delivered to it",
             port,
             reg_accepted[port],
             reg_tx_cells[port],
             delivered_to[port]
             ));
      if (reg_rx_cells[port] != reg_accepted[port] + reg_refused[port] || reg_crc[port] != 0 ||
          reg_trunc[port] != 0 || reg_stray[port] != 0)
        fail($sformatf(
             "output %0d: RX_CELLS %0d ACCEPTED %0d REFUSED %0d CRC %0d TRUNC %0d STRAY %0d",
             port,
             reg_rx_cells[port],
             reg_accepted[port],
             reg_refused[port],
             reg_crc[port],
             reg_trunc[port],
             reg_stray[port]
             ));
    end
    begin
      automatic int refused = 0, full = 0;
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) begin
        refused += int'(reg_refused[port]);
        if (reg_status[port][StFull]) full++;
      end
      $display("METRIC opc_sys_launches %0d delivered %0d retries %0d", n_launch, n_delivered,
               n_retry);
      $display("METRIC opc_sys_refused %0d outputs_full %0d", refused, full);
      $display("METRIC opc_sys_edges %0d", edge_no);
      $display("METRIC opc_sys_mismatches %0d", errors);
      if (refused == 0) fail("no cell refused: the queues never filled");
    end
    finish_test(1, "");
  end
endmodule
