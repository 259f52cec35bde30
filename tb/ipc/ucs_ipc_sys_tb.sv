// System bench: four input port controllers in front of an original ucs_element (FABRIC = 0)
// or sixteen in front of ucs_fabric16 (FABRIC = 1), a UTOPIA PHY model on every port and a
// receiver with a per-frame acknowledgement level behind every output. Each controller's
// model scoreboards its pins, the real element or fabric acknowledgement deciding delivery;
// the bench checks conservation: every queued cell leaves exactly once, at the port its
// connection names, with its translated header, payload and link CRC, in order per
// connection, or is counted as a retry-limit drop; nothing else leaves. Unassigned, idle and
// other VPI 0 / VCI 0 cells mixed in are counted by the bench's own reading of the rule.
module ucs_ipc_sys_tb #(
    parameter int FABRIC = 0
);
  import ucs_ipc_tb_pkg::*;
  import ucs_lnk_tx_model_pkg::*;
  import ucs_ipc_model_pkg::*;

  localparam int Ports = FABRIC != 0 ? 16 : 4;
  localparam int TblEntries = 256;  // the controller's default index: 2 VPI and 6 VCI bits
  localparam int MaxPrinted = 10;
  // the receiver's default frame offsets (fabric link specification, acknowledgement)
  localparam longint RxOffsetElement = 3, RxOffsetFabric = 11;
  localparam longint RxOffset = FABRIC != 0 ? RxOffsetFabric : RxOffsetElement;
  localparam longint ClkPs = 2000, LinePs = 10000;

  logic clk = 1'b0, line_clk = 1'b0;
  logic rst_n = 1'b0, line_rst_n = 1'b0;
  logic frame_start = 1'b0;
  logic [8*Ports-1:0] link_data;
  logic [8*Ports-1:0] out_data;
  logic [Ports-1:0] ack_to_input;
  logic [Ports-1:0] ack_from_output = '0;
  logic [Ports-1:0] irq;
  longint line_phase_ps = 0;

  virtual ucs_apb_if vapb[Ports];
  // Cells for each port's PHY model, handed over by the port's own process (a virtual handle
  // to the PHY interface, which holds queues, is not supported by Verilator): the entry's words
  // (bit 8 the start flag) as the PHY model's push_cell makes them, built once here rather than
  // in a copy of push_cell in every port's process.
  typedef struct {
    logic [8:0] words[$];
    int gap;
  } cell_req_t;
  cell_req_t cell_req[Ports][$];
  bit phy_idle[Ports];
  wire [Ports-1:0] enb_n;
  bit smp_clav[Ports], smp_soc[Ports];
  logic [7:0] smp_data[Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    ucs_apb_if apb (.pclk(clk));
    ucs_utopia_rx_phy phy (.line_clk(line_clk));
    ucs_ipc dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .line_clk    (line_clk),
        .line_rst_n  (line_rst_n),
        .utp_rx_data (phy.rx_data),
        .utp_rx_soc  (phy.rx_soc),
        .utp_rx_clav (phy.rx_clav),
        .utp_rx_enb_n(phy.rx_enb_n),
        .frame_start (frame_start),
        .data_out    (link_data[8*port+:8]),
        .ack_to_input(ack_to_input[port]),
        .psel        (apb.psel),
        .penable     (apb.penable),
        .pwrite      (apb.pwrite),
        .paddr       (apb.paddr),
        .pwdata      (apb.pwdata),
        .prdata      (apb.prdata),
        .pready      (apb.pready),
        .pslverr     (apb.pslverr),
        .irq         (irq[port])
    );
    assign enb_n[port] = phy.rx_enb_n;
    initial vapb[port] = apb;
    initial
      forever begin
        @(negedge clk);
        while (cell_req[port].size() > 0) begin
          cell_req_t req;
          req = cell_req[port].pop_front();
          phy.push_words(req.words, req.gap);
        end
        phy_idle[port] = phy.idle() && cell_req[port].size() == 0;
      end
    initial
      forever begin
        @(posedge line_clk);
        smp_clav[port] <= phy.rx_clav;
        smp_soc[port]  <= phy.rx_soc;
        smp_data[port] <= phy.rx_data;
      end
  end

  ucs_switch_dut #(
      .FABRIC(FABRIC != 0)
  ) u_switch (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (link_data),
      .ack_to_input   (ack_to_input),
      .data_out       (out_data),
      .ack_from_output(ack_from_output)
  );

  initial begin
    #1ps;  // edges never at time zero
    forever begin
      clk = 1'b1;
      #(ClkPs / 2 * 1ps);
      clk = 1'b0;
      #(ClkPs / 2 * 1ps);
    end
  end
  // the periods are constants; the phase is drawn at time zero
  // verilator lint_off ZERODLY
  initial begin
    #1ps;
    #(line_phase_ps * 1ps);
    forever begin
      line_clk = 1'b1;
      #(LinePs / 2 * 1ps);
      line_clk = 1'b0;
      #(LinePs / 2 * 1ps);
    end
  end
  // verilator lint_on ZERODLY

  // ---------------------------------------------------------------- reporting
  string test_name = "unknown";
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

  // ---------------------------------------------------------------- models and sampling
  ucs_ipc_model models[Ports];
  clk_in_t smp_in[Ports];
  clk_out_t smp_out[Ports];
  logic [8*Ports-1:0] smp_out_data;
  bit smp_fs = 0;
  longint smp_time = 0, clk_edges = 0, line_edges = 0;
  bit smp_line_rst_n;
  longint line_edge_time[3];

  initial
    forever begin
      @(posedge clk);
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) begin
        // blocking: this process resumes before the edge's flop updates are applied
        smp_in[port] = '{
            rst_n,
            frame_start,
            ack_to_input[port],
            vapb[port].psel,
            vapb[port].penable,
            vapb[port].pwrite,
            vapb[port].paddr,
            vapb[port].pwdata
        };
        smp_out[port] = '{
            link_data[8*port+:8],
            vapb[port].pready,
            vapb[port].pslverr,
            irq[port],
            vapb[port].prdata
        };
      end
      smp_out_data <= out_data;
      smp_fs <= frame_start;
      smp_time <= longint'($time / 1ps);
      clk_edges <= clk_edges + 1;
    end
  initial
    forever begin
      @(posedge line_clk);
      smp_line_rst_n <= line_rst_n;
      line_edge_time[2] <= line_edge_time[1];
      line_edge_time[1] <= line_edge_time[0];
      line_edge_time[0] <= longint'($time / 1ps);
      line_edges <= line_edges + 1;
    end

  initial
    forever begin
      bit expect_enb_n;
      @(negedge line_clk);
      if (line_edges < 4) continue;
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) begin
        expect_enb_n = models[port].line_step(
            smp_line_rst_n,
            smp_clav[port],
            smp_soc[port],
            smp_data[port],
            line_edge_time[0] + LinePs,
            line_edge_time[2]
        );
        if (!line_rst_n) expect_enb_n = 1'b1;
        if (enb_n[port] !== expect_enb_n)
          fail($sformatf(
               "port %0d line edge %0d: utp_rx_enb_n %b, model %b",
               port,
               line_edges + 1,
               enb_n[port],
               expect_enb_n
               ));
      end
    end

  // ---------------------------------------------------------------- frames and receivers
  int frame_len = 64, to_next_fs = 0, frames = 0, ack_pct = 70, short_pct = 0;
  bit frames_on = 0;
  ucs_ipc_link_receiver receivers[Ports];
  longint pending_t0[$];  // frame starts whose receiver boundary b has not come
  bit level_of[longint][Ports];  // the acknowledgement level of each frame (by its t0)

  function automatic void drive_frames();
    frame_start = 1'b0;
    if (frames_on) begin
      if (to_next_fs > 0) to_next_fs--;
      if (to_next_fs == 0) begin
        frame_start = 1'b1;
        frames++;
        to_next_fs = $urandom_range(0, 99) < short_pct ? $urandom_range(1, 56) : frame_len;
      end
    end
  endfunction

  // The receiver's level changes at b = t0 + RX_OFFSET and holds over the frame; driven at
  // the falling edge before b.
  function automatic void drive_levels(longint next_edge);
    if (pending_t0.size() > 0 && pending_t0[0] + RxOffset == next_edge) begin
      longint t0 = pending_t0.pop_front();
      /*verilator unroll_disable*/
      for (int q = 0; q < Ports; q++) begin
        level_of[t0][q] = $urandom_range(0, 99) < ack_pct;
        ack_from_output[q] = level_of[t0][q];
      end
    end
  endfunction

  // A frame start before b of the previous frame restarts the count: that boundary never
  // happens (fabric link specification, receiver framing).
  function automatic void note_frame_start(longint t0);
    while (pending_t0.size() > 0 && t0 < pending_t0[$] + RxOffset) void'(pending_t0.pop_back());
    pending_t0.push_back(t0);
  endfunction

  // ---------------------------------------------------------------- conservation
  typedef struct {
    int id;
    int src;
    int dest;
    logic [31:0] hdr_out;
    longint conn;  // source port * 256 + table index: order is kept per connection
  } sent_t;
  sent_t sent_by_id[int];
  int delivered_ids[int];  // id -> times the source's transmitter reported it delivered
  int stored_ids[int];  // id -> times it was stored at an output
  int last_seq_of_conn[longint];
  int stored = 0, seen_not_stored = 0, crc_bad = 0, misrouted = 0, unknown_cells = 0;

  function automatic void check_output(int q, link_cell_t cell_seen);
    int id;
    bit level;
    if (!cell_seen.complete) return;
    if (!cell_seen.crc_ok) begin
      crc_bad++;
      fail($sformatf("output %0d: a cell with a bad link CRC at %0d", q, cell_seen.start_edge));
      return;
    end
    level = level_of.exists(cell_seen.frame_t0) ? level_of[cell_seen.frame_t0][q] : 1'b0;
    if (!level) begin
      seen_not_stored++;
      return;
    end
    id = {cell_seen.data[4], cell_seen.data[5], cell_seen.data[6], cell_seen.data[7]};
    if (!sent_by_id.exists(id)) begin
      unknown_cells++;
      fail($sformatf("output %0d: a stored cell of unknown id %0d", q, id));
      return;
    end
    stored++;
    stored_ids[id] = stored_ids.exists(id) ? stored_ids[id] + 1 : 1;
    if (sent_by_id[id].dest != q) begin
      misrouted++;
      fail($sformatf("cell %0d for port %0d stored at output %0d", id, sent_by_id[id].dest, q));
    end
    if ({cell_seen.data[0], cell_seen.data[1], cell_seen.data[2], cell_seen.data[3]} !==
        sent_by_id[id].hdr_out)
      fail($sformatf(
           "cell %0d: header %h, translated %h",
           id,
           {
             cell_seen.data[0], cell_seen.data[1], cell_seen.data[2], cell_seen.data[3]
           },
           sent_by_id[id].hdr_out
           ));
    if (cell_seen.tag !== {2'b00, 4'(sent_by_id[id].src), cell_seen.tag[1], 1'b1})
      fail($sformatf("cell %0d: tag %h, source %0d", id, cell_seen.tag, sent_by_id[id].src));
    if (last_seq_of_conn.exists(sent_by_id[id].conn) && last_seq_of_conn[sent_by_id[id].conn] >= id)
      fail($sformatf(
           "cell %0d stored after cell %0d of the same connection",
           id,
           last_seq_of_conn[sent_by_id[id].conn]
           ));
    last_seq_of_conn[sent_by_id[id].conn] = id;
  endfunction

  // ---------------------------------------------------------------- clk side loop
  longint clk_watchdog = 3000000;
  initial
    forever begin
      string what;
      @(negedge clk);
      if (clk_edges < 2) continue;
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) begin
        bit delivered_now;
        qcell_t cell_done;
        int id;
        delivered_now = models[port].lnk.delivered;
        what = models[port].step(smp_in[port], smp_out[port], smp_time);
        if (what != "") fail($sformatf("port %0d edge %0d: %s", port, models[port].edge_no, what));
        // the delivered result of the cell in flight, as the model saw it at this edge
        if (delivered_now && smp_in[port].rst_n) begin
          cell_done = models[port].flight_cell;
          id = {
            cell_done.payload[0], cell_done.payload[1], cell_done.payload[2], cell_done.payload[3]
          };
          delivered_ids[id] = delivered_ids.exists(id) ? delivered_ids[id] + 1 : 1;
        end
      end
      if (smp_fs) note_frame_start(clk_edges);
      /*verilator unroll_disable*/
      for (int q = 0; q < Ports; q++) begin
        receivers[q].step(clk_edges, smp_fs, smp_out_data[8*q+:8]);
        while (receivers[q].cells.size() > 0) check_output(q, receivers[q].cells.pop_front());
      end
      drive_levels(clk_edges + 1);
      drive_frames();
      if (clk_edges > clk_watchdog)
        finish_test(0, $sformatf("cycle watchdog: %0d edges", clk_edges));
      if (errors > MaxPrinted) finish_test(0, "");
    end

  // ---------------------------------------------------------------- table and cells
  typedef struct {
    logic [11:0] vpi;
    logic [15:0] vci;
    logic [3:0]  dest;
    bit          prio;
    logic [11:0] ovpi;
    logic [15:0] ovci;
  } conn_t;
  conn_t conns[TblEntries];
  int next_id = 1;
  int retry_limit = 0;
  int hot_port = -1, hot_pct = 0;
  // Cells that are never queued: unassigned, idle, and VPI 0 / VCI 0 cells that are neither
  // (looked up at index 0, whose connection has another VPI or VCI: a miss); per port what
  // the controller must count, and the last miss's header
  int unlooked_pct = 0;
  int next_drop_id = 1;
  longint exp_unassigned[Ports], exp_miss[Ports];
  logic [31:0] exp_miss_hdr[Ports];
  int cov_unassigned_fields = 0, cov_idle = 0, cov_zero_vpi_vci_miss = 0;
  localparam int DropIdBase = 32'h4000_0000;  // ids of cells that must never be stored

  // Dropped without a lookup (input port controller specification, "Unassigned and idle
  // cells"): unassigned is VPI 0, VCI 0 and CLP 0 whatever the GFC and PT bits (ITU-T I.361),
  // idle the header 0x0000_0001 (I.432). From the UNI header's fields, which this bench sends.
  function automatic bit dropped_unlooked(logic [31:0] h);
    logic [ 7:0] vpi = h[27:20];
    logic [15:0] vci = h[19:4];
    if (h == 32'h0000_0001) return 1'b1;
    return vpi == 8'h00 && vci == 16'h0000 && h[0] == 1'b0;
  endfunction

  function automatic void make_table();
    for (int index = 0; index < TblEntries; index++) begin
      conns[index].vci = {10'($urandom), index[5:0]};
      conns[index].vpi = {8'h00, 2'($urandom), index[7:6]};
      if (conns[index].vpi == 0 && conns[index].vci == 0) conns[index].vci[15] = 1'b1;
      conns[index].dest = 4'($urandom_range(0, Ports - 1));
      conns[index].prio = 1'($urandom);
      conns[index].ovpi = {4'h0, 8'($urandom)};
      conns[index].ovci = 16'($urandom);
    end
  endfunction

  // The models judge every response; err is the interface's output only. Ports are ints of
  // which the port count's width is used.
  // verilator lint_off UNUSEDSIGNAL
  task automatic write_table(int port);
    logic err;
    vapb[port].write(RegTblAddr, 0, err);
    for (int index = 0; index < TblEntries; index++) begin
      vapb[port].write(RegTblData0, {conns[index].dest, conns[index].vpi, conns[index].vci}, err);
      vapb[port].write(RegTblData1, {
                       1'b1, 2'b00, conns[index].prio, conns[index].ovpi, conns[index].ovci}, err);
    end
  endtask

  task automatic configure(int port);
    logic err;
    write_table(port);
    vapb[port].write(RegCtrl, {24'h0, 4'(port), 1'b0, FABRIC != 0, 1'b1, 1'b1}, err);
    vapb[port].write(RegLaunch, FABRIC != 0 ? 6 : 1, err);
    vapb[port].write(RegAck, FABRIC != 0 ? 37 : 32, err);
    vapb[port].write(RegFrameLen, frame_len, err);
    vapb[port].write(RegRetryLimit, retry_limit, err);
  endtask
  // verilator lint_on UNUSEDSIGNAL

  // The 53 octets of a cell with header h for the PHY of a port: the header, its HEC, the id in
  // the first four payload octets and 44 random ones. The loops are kept rolled (unrolled, the
  // simulator's code for them is many times larger). The port is an int of which the port
  // count's width is used.
  // verilator lint_off UNUSEDSIGNAL
  function automatic void push_octets(int port, logic [31:0] h, logic [31:0] id, int gap);
    logic [7:0] payload[48];
    cell_req_t req;
    payload[0] = id[31:24];
    payload[1] = id[23:16];
    payload[2] = id[15:8];
    payload[3] = id[7:0];
    /*verilator unroll_disable*/
    for (int k = 4; k < 48; k++) payload[k] = 8'($urandom);
    /*verilator unroll_disable*/
    for (int octet = 0; octet < 4; octet++) req.words.push_back({octet == 0, h[31-8*octet-:8]});
    req.words.push_back({1'b0, ucs_ipc_hec::hec_of(h)});
    /*verilator unroll_disable*/
    for (int k = 0; k < 48; k++) req.words.push_back({1'b0, payload[k]});
    req.gap = gap;
    cell_req[port].push_back(req);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A cell on a random connection (a hot port's connections more often when set), its id in
  // the first four payload octets. GFC and PT are drawn in that order. The loops are kept
  // rolled (unrolled, the simulator's code for them is many times larger).
  function automatic void push_cell(int port, int gap);
    int index;
    logic [3:0] gfc;
    logic [2:0] pt;
    logic [31:0] h;
    sent_t rec;
    /*verilator unroll_disable*/
    for (int tries = 0; tries < 50; tries++) begin
      index = $urandom_range(0, TblEntries - 1);
      if (hot_port < 0 || $urandom_range(0, 99) >= hot_pct || int'(conns[index].dest) == hot_port)
        break;
    end
    gfc = 4'($urandom);
    pt  = 3'($urandom);
    h   = {gfc, conns[index].vpi[7:0], conns[index].vci, pt, 1'b0};
    // a connection's VPI and VCI are never both 0 (make_table)
    if (dropped_unlooked(h)) fail($sformatf("bench: connection header %h is unassigned", h));
    push_octets(port, h, next_id, gap);
    rec.id = next_id;
    rec.src = port;
    rec.dest = FABRIC != 0 ? int'(conns[index].dest) : int'(conns[index].dest[1:0]);
    rec.hdr_out = {h[31:28], conns[index].ovpi[7:0], conns[index].ovci, h[3:0]};
    rec.conn = longint'(port) * TblEntries + longint'(index);
    sent_by_id[next_id] = rec;
    next_id++;
  endfunction

  // A cell with VPI 0 and VCI 0: unassigned with GFC and PT drawn, idle, or CLP 1 with a GFC
  // or PT other than 0 (a lookup that misses). Its id (first four payload octets) is one that
  // no connection's cell uses, so that a stored copy fails as a cell of unknown id.
  function automatic void push_unlooked(int port, int gap);
    logic [31:0] h;
    int kind = $urandom_range(0, 3);
    logic [3:0] gfc = 4'($urandom);
    logic [2:0] pt = 3'($urandom);
    if (kind == 0) begin
      h = 32'h0000_0001;
    end else if (kind == 1) begin
      if (gfc == 0 && pt == 0) pt = 3'($urandom_range(1, 7));
      h = {gfc, 8'h00, 16'h0000, pt, 1'b1};
    end else begin
      h = {gfc, 8'h00, 16'h0000, pt, 1'b0};
    end
    if (dropped_unlooked(h)) begin
      exp_unassigned[port]++;
      if (h == 32'h0000_0001) cov_idle++;
      else if (gfc != 0 && pt != 0) cov_unassigned_fields++;
    end else begin
      exp_miss[port]++;
      exp_miss_hdr[port] = h;
      cov_zero_vpi_vci_miss++;
    end
    push_octets(port, h, DropIdBase + next_drop_id, gap);
    next_drop_id++;
  endfunction

  // The counters and registers that the unlooked cells decide, read over APB at the end
  // against the bench's counts (the models judge the same reads); no interrupt is enabled, so
  // STATUS.MISS is read directly (specification, "Registers" and "Status and interrupts").
  task automatic check_unlooked(int port);
    logic [31:0] value;
    // verilator lint_off UNUSEDSIGNAL
    logic err;
    // verilator lint_on UNUSEDSIGNAL
    vapb[port].read(RegCntBase + 12'(4 * CntUnassigned), value, err);
    if (longint'(value) != exp_unassigned[port])
      fail($sformatf("port %0d: UNASSIGNED %0d, %0d sent", port, value, exp_unassigned[port]));
    vapb[port].read(RegCntBase + 12'(4 * CntMiss), value, err);
    if (longint'(value) != exp_miss[port])
      fail($sformatf("port %0d: MISS %0d, %0d sent", port, value, exp_miss[port]));
    vapb[port].read(RegMissHdr, value, err);
    if (value !== exp_miss_hdr[port])
      fail($sformatf("port %0d: MISS_HDR %h, expected %h", port, value, exp_miss_hdr[port]));
    vapb[port].read(RegStatus, value, err);
    if (value[StMiss] !== (exp_miss[port] != 0))
      fail($sformatf("port %0d: STATUS %h after %0d misses", port, value, exp_miss[port]));
  endtask

  task automatic wait_clk(int edges);
    repeat (edges) @(negedge clk);
  endtask

  function automatic bit all_drained();
    for (int port = 0; port < Ports; port++)
    if (!phy_idle[port] || cell_req[port].size() > 0 || models[port].pipe.size() > 0 || models[port].words.size() > 0 ||
        models[port].q_hi.size() + models[port].q_lo.size() > 0 || models[port].in_flight)
      return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------- test
  int seed = 1, cells_per_port = 20, gap_max = 0;
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($value$plusargs("cells=%d", cells_per_port));
    void'($value$plusargs("ack_pct=%d", ack_pct));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("limit=%d", retry_limit));
    void'($value$plusargs("short_pct=%d", short_pct));
    void'($value$plusargs("hot=%d", hot_port));
    void'($value$plusargs("hot_pct=%d", hot_pct));
    void'($value$plusargs("unlooked_pct=%d", unlooked_pct));
    for (int port = 0; port < Ports; port++) begin
      exp_unassigned[port] = 0;
      exp_miss[port] = 0;
      exp_miss_hdr[port] = 32'h0;  // MISS_HDR's reset value
    end
    line_phase_ps = longint'($urandom_range(0, int'(LinePs) - 1));
    for (int port = 0; port < Ports; port++) begin
      models[port] = new(0, 2, 6, 8, 8);
    end
    for (int q = 0; q < Ports; q++) begin
      receivers[q] = new();
      receivers[q].rx_offset = RxOffset;
    end
    $display("ipc system bench: %0d ports, test %s seed %0d", Ports, test_name, seed);
    make_table();
    wait_clk(3);
    rst_n = 1'b0;
    line_rst_n = 1'b0;
    repeat (3) @(negedge line_clk);
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        @(negedge line_clk);
        line_rst_n = 1'b1;
      end
    join
    for (int port = 0; port < Ports; port++) begin
      automatic int p = port;
      fork
        configure(p);
      join_none
    end
    wait fork;
    frames_on  = 1;
    to_next_fs = 5;
    for (int n = 0; n < cells_per_port; n++) begin
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) begin
        if (unlooked_pct > 0 && $urandom_range(0, 99) < unlooked_pct)
          push_unlooked(port, $urandom_range(0, 3) == 0 ? $urandom_range(0, gap_max) : 0);
        push_cell(port, $urandom_range(0, 3) == 0 ? $urandom_range(0, gap_max) : 0);
      end
    end
    while (!all_drained()) @(negedge clk);
    short_pct = 0;
    wait_clk(400);
    // conservation: every cell sent was queued (all hits), then delivered exactly once where
    // its connection points, or dropped at the retry limit and never stored
    begin
      automatic int drops = 0, queued = 0, delivered = 0;
      for (int port = 0; port < Ports; port++) begin
        drops += int'(models[port].regs.cnt[CntRetryDrops]);
        queued += int'(models[port].regs.cnt[CntQueued]);
        delivered += int'(models[port].regs.cnt[CntDelivered]);
      end
      if (queued != next_id - 1)
        fail($sformatf("conservation: %0d cells queued of %0d sent", queued, next_id - 1));
      if (delivered + drops != queued)
        fail($sformatf(
             "conservation: %0d delivered and %0d dropped of %0d queued", delivered, drops, queued
             ));
      if (stored != delivered)
        fail($sformatf(
             "conservation: %0d cells stored at the outputs, %0d reported delivered",
             stored,
             delivered
             ));
      foreach (delivered_ids[id])
      if (!stored_ids.exists(id) || stored_ids[id] != delivered_ids[id])
        fail($sformatf(
             "conservation: cell %0d reported delivered %0d times, stored %0d times",
             id,
             delivered_ids[id],
             stored_ids.exists(
                 id
             ) ? stored_ids[id] : 0
             ));
      foreach (stored_ids[id])
      if (stored_ids[id] != 1)
        fail($sformatf("conservation: cell %0d stored %0d times", id, stored_ids[id]));
      $display("METRIC ipc_sys_cells %0d", next_id - 1);
      $display("METRIC ipc_sys_delivered %0d", delivered);
      $display("METRIC ipc_sys_retry_drops %0d", drops);
      $display("METRIC ipc_sys_seen_not_stored %0d", seen_not_stored);
      $display("METRIC ipc_sys_frames %0d", frames);
      $display("METRIC ipc_sys_last_apb_wait %0d", g_port[0].apb.last_wait_cycles);
      if (seen_not_stored == 0 && ack_pct < 100) fail("no cell was refused by a negative level");
      /*verilator unroll_disable*/
      for (int port = 0; port < Ports; port++) check_unlooked(port);
      $display("METRIC ipc_sys_unassigned_with_gfc_pt %0d", cov_unassigned_fields);
      $display("METRIC ipc_sys_idle %0d", cov_idle);
      $display("METRIC ipc_sys_zero_vpi_vci_misses %0d", cov_zero_vpi_vci_miss);
      if (unlooked_pct > 0 && (cov_unassigned_fields == 0 || cov_idle == 0 || cov_zero_vpi_vci_miss == 0))
        fail(
            "unlooked cells: an unassigned cell with GFC and PT set, an idle cell or a miss never sent");
    end
    finish_test(1, "");
  end
endmodule
