// Port-controller system bench: input port controllers, a 16x16 fabric (PORTS = 16) or an
// original element (PORTS = 4), output port controllers and a frame start generator whose one
// output feeds every link unit and the fabric; a UTOPIA PHY model on every line. A scoreboard
// follows every cell from PHY to PHY; at the end every counter of every block is read over APB.
module ucs_pcsys_tb #(
    parameter int PORTS = 16
);
  import ucs_sys_tb_pkg::*;
  import ucs_pcsys_sb_pkg::*;

  localparam bit Fabric = (PORTS == 16);
  localparam realtime ClkPeriod = 2ns;  // clk 500 MHz
  localparam realtime LinePeriod = 10ns;  // line_clk 100 MHz
  localparam int Launch = Fabric ? 6 : 1;
  localparam int AckSample = Fabric ? 37 : 32;
  localparam int ElemFsDelay = Fabric ? 5 : 0;
  localparam int LinkLatency = Fabric ? 8 : 5;  // ta to the tag at the output
  localparam int NumSlaves = 2 * PORTS + 1;
  localparam int FsgSlave = 2 * PORTS;
  localparam int CellBytes = 53;
  localparam int QueueSlots = 16;  // output port controller default
  localparam int TableIndexBits = 8;
  localparam int PollEdges = 1000;

  // Input port controller registers (its specification, "Registers")
  localparam bit [11:0] IPC_ID = 12'h000;
  localparam bit [11:0] IPC_CTRL = 12'h004;
  localparam bit [11:0] IPC_STATUS = 12'h008;
  localparam bit [11:0] IPC_LAUNCH = 12'h010;
  localparam bit [11:0] IPC_ACK = 12'h014;
  localparam bit [11:0] IPC_FRAME_LEN = 12'h018;
  localparam bit [11:0] IPC_RETRY_LIMIT = 12'h01C;
  localparam bit [11:0] IPC_CLP_TH = 12'h020;
  localparam bit [11:0] IPC_STATE = 12'h024;
  localparam bit [11:0] IPC_MISS_HDR = 12'h028;
  localparam bit [11:0] IPC_TBL_ADDR = 12'h02C;
  localparam bit [11:0] IPC_TBL_DATA0 = 12'h030;
  localparam bit [11:0] IPC_TBL_DATA1 = 12'h034;
  localparam bit [11:0] IPC_COUNTERS = 12'h040;
  localparam bit [31:0] IPC_ID_VALUE = 32'h1C01_0100;
  localparam int IpcRxCells = 0;
  localparam int IpcRxShort = 1;
  localparam int IpcRxLong = 2;
  localparam int IpcHecErr = 3;
  localparam int IpcHecCorr = 4;
  localparam int IpcUnassigned = 5;
  localparam int IpcMiss = 6;
  localparam int IpcQdropHi = 7;
  localparam int IpcQdropLo = 8;
  localparam int IpcClpDrop = 9;
  localparam int IpcQueued = 10;
  localparam int IpcLaunched = 11;
  localparam int IpcDelivered = 12;
  localparam int IpcRetries = 13;
  localparam int IpcRetryDrops = 14;
  localparam int IpcRxOrphan = 15;
  localparam int IpcCounters = 16;
  localparam string IpcCounterName[IpcCounters] = '{
      "RX_CELLS",
      "RX_SHORT",
      "RX_LONG",
      "HEC_ERR",
      "HEC_CORR",
      "UNASSIGNED",
      "MISS",
      "QDROP_HI",
      "QDROP_LO",
      "CLP_DROP",
      "QUEUED",
      "LAUNCHED",
      "DELIVERED",
      "RETRIES",
      "RETRY_DROPS",
      "RX_ORPHAN"
  };
  // Output port controller registers (its specification, "Registers")
  localparam bit [11:0] OPC_ID = 12'h000;
  localparam bit [11:0] OPC_CTRL = 12'h004;
  localparam bit [11:0] OPC_STATUS = 12'h008;
  localparam bit [11:0] OPC_QUEUE = 12'h014;
  localparam bit [11:0] OPC_HWM = 12'h018;
  localparam bit [11:0] OPC_COUNTERS = 12'h020;
  localparam bit [31:0] OPC_ID_VALUE = 32'h1C02_0100;
  localparam int OpcRxCells = 0;
  localparam int OpcAccepted = 1;
  localparam int OpcRefused = 2;
  localparam int OpcCrcErrs = 3;
  localparam int OpcTruncated = 4;
  localparam int OpcStray = 5;
  localparam int OpcTxCells = 6;
  localparam int OpcCounters = 7;
  localparam string OpcCounterName[OpcCounters] = '{
      "RX_CELLS",
      "ACCEPTED",
      "REFUSED",
      "CRC_ERRS",
      "TRUNCATED",
      "STRAY",
      "TX_CELLS"
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [PORTS-1:0] line_clk = '0;
  // The output PHY model samples its line reset at its clock, the controllers take it
  // asynchronously
  // verilator lint_off SYNCASYNCNET
  logic [PORTS-1:0] line_rst_n = '1;
  // verilator lint_on SYNCASYNCNET

  initial forever #(ClkPeriod / 2) clk = ~clk;

  // ---------------------------------------------------------------- run settings
  string test_name = "unknown";
  int seed = 1;
  int load_pct = 100;
  int cells_per_port = 60;
  int bad_permille = 0;
  bit hec_correct = 1'b1;
  int high_pct = 0;
  int hot_port = 5;
  int hot_pct = 0;
  int clp_pct = 0;
  bit [7:0] clp_threshold = 8'hFF;
  int frame_len = 64;
  bit phases_random = 1'b0;
  int retry_limit = 0;
  // back-pressure of the output PHYs (their plusargs): the latency bound assumes none
  bit out_backpressure = 1'b0;
  realtime high_spacing;
  longint edge_budget;

  // ---------------------------------------------------------------- run state
  pcsys_sb sb;
  longint edge_no;
  bit traffic_on = 1'b0;
  bit phases_set = 1'b0;
  bit line_release = 1'b0;
  // the output PHYs' own checks and cells not yet taken by the monitor, per port
  int tx_hec_errors[PORTS];
  int tx_protocol_errors[PORTS];
  // the next cell after a short one follows at once (a gap would let the controller fill the
  // short cell up with idle octets)
  bit gap_zero_next[PORTS];
  int sources_done = 0;
  realtime line_phase[PORTS];
  pcsys_cell pend_q[PORTS][$];
  // per port: the connections the source draws from
  int low_conns[PORTS][$];
  int high_conn[PORTS];
  int hot_conn[PORTS];
  // miss headers per port (VPI/VCI of no connection) and the last one sent
  bit [31:0] miss_headers[PORTS][$];
  bit [31:0] last_miss[PORTS];
  // I.432 mode per port, as the bench follows it (1 = DETECTION)
  bit hec_detect[PORTS];
  // what the input port controllers must count, from what the PHYs sent
  longint exp_rx_cells[PORTS];
  longint exp_short[PORTS];
  longint exp_long[PORTS];
  longint exp_hec_err[PORTS];
  longint exp_hec_corr[PORTS];
  longint exp_unassigned[PORTS];
  longint exp_miss[PORTS];
  realtime last_high_sent[PORTS];
  realtime high_bound_ns;
  realtime tight_bound_ns;
  // the frame start generator's arrival rule on the fabric input links, for its sticky errors
  fsg_arrivals arrivals;

  // ---------------------------------------------------------------- bench services
  // Reporting and the shared APB bus of the bench master; the slaves' wait states are set in main
  ucs_sys_tb_if #(
      .NUM_SLAVES   (NumSlaves),
      .METRIC_PREFIX($sformatf("pcsys%0d", PORTS))
  ) sys (
      .clk    (clk),
      .edge_no(edge_no)
  );

  function automatic int ipc_slave(int port);
    return port;
  endfunction

  function automatic int opc_slave(int port);
    return PORTS + port;
  endfunction

  // ---------------------------------------------------------------- switch core
  wire [0:0] fsg_frame_start;
  wire frame_start = fsg_frame_start[0];
  wire [8*PORTS-1:0] fab_in;  // input port controllers to the fabric or element
  wire [PORTS-1:0] fab_ack_in;
  wire [8*PORTS-1:0] fab_out;
  wire [PORTS-1:0] fab_ack_out;

  ucs_fsgen #(
      .NUM_OUTPUTS(1),
      .NUM_LINKS  (PORTS)
  ) u_fsgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start_out(fsg_frame_start),
      .link_data      (fab_in),
      .psel           (sys.slv_psel[FsgSlave]),
      .penable        (sys.slv_penable[FsgSlave]),
      .pwrite         (sys.apb.pwrite),
      .paddr          (sys.apb.paddr),
      .pwdata         (sys.apb.pwdata),
      .prdata         (sys.slv_prdata[FsgSlave]),
      .pready         (sys.slv_pready[FsgSlave]),
      .pslverr        (sys.slv_pslverr[FsgSlave]),
      .irq            (sys.slv_irq[FsgSlave])
  );

  ucs_switch_dut #(
      .FABRIC(Fabric)
  ) u_switch (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (fab_in),
      .ack_to_input   (fab_ack_in),
      .data_out       (fab_out),
      .ack_from_output(fab_ack_out)
  );

  // ---------------------------------------------------------------- ports
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [7:0] utx_data;
    wire utx_soc;
    wire utx_enb_n;
    wire utx_clav;

    // A line clock's phase is 0 in runs with all clocks in phase
    // verilator lint_off ZERODLY
    initial begin : line_clock
      wait (phases_set);
      #(line_phase[p]);
      forever #(LinePeriod / 2) line_clk[p] = ~line_clk[p];
    end
    // verilator lint_on ZERODLY

    // the line reset released at a falling edge of the port's own clock
    initial begin : line_reset
      wait (line_release);
      @(negedge line_clk[p]);
      line_rst_n[p] = 1'b1;
    end

    ucs_utopia_rx_phy rx_phy (.line_clk(line_clk[p]));

    ucs_ipc u_ipc (
        .clk         (clk),
        .rst_n       (rst_n),
        .line_clk    (line_clk[p]),
        .line_rst_n  (line_rst_n[p]),
        .utp_rx_data (rx_phy.rx_data),
        .utp_rx_soc  (rx_phy.rx_soc),
        .utp_rx_clav (rx_phy.rx_clav),
        .utp_rx_enb_n(rx_phy.rx_enb_n),
        .frame_start (frame_start),
        .data_out    (fab_in[8*p+:8]),
        .ack_to_input(fab_ack_in[p]),
        .psel        (sys.slv_psel[p]),
        .penable     (sys.slv_penable[p]),
        .pwrite      (sys.apb.pwrite),
        .paddr       (sys.apb.paddr),
        .pwdata      (sys.apb.pwdata),
        .prdata      (sys.slv_prdata[p]),
        .pready      (sys.slv_pready[p]),
        .pslverr     (sys.slv_pslverr[p]),
        .irq         (sys.slv_irq[p])
    );

    ucs_opc u_opc (
        .clk            (clk),
        .rst_n          (rst_n),
        .frame_start    (frame_start),
        .data_in        (fab_out[8*p+:8]),
        .ack_from_output(fab_ack_out[p]),
        .psel           (sys.slv_psel[PORTS+p]),
        .penable        (sys.slv_penable[PORTS+p]),
        .pwrite         (sys.apb.pwrite),
        .paddr          (sys.apb.paddr),
        .pwdata         (sys.apb.pwdata),
        .prdata         (sys.slv_prdata[PORTS+p]),
        .pready         (sys.slv_pready[PORTS+p]),
        .pslverr        (sys.slv_pslverr[PORTS+p]),
        .irq            (sys.slv_irq[PORTS+p]),
        .line_clk       (line_clk[p]),
        .line_rst_n     (line_rst_n[p]),
        .utx_data       (utx_data),
        .utx_soc        (utx_soc),
        .utx_enb_n      (utx_enb_n),
        .utx_clav       (utx_clav)
    );

    ucs_utopia_tx_phy #(
        .NAME("out")
    ) tx_phy (
        .tx_clk  (line_clk[p]),
        .tx_rst_n(line_rst_n[p]),
        .tx_data (utx_data),
        .tx_soc  (utx_soc),
        .tx_enb_n(utx_enb_n),
        .tx_clav (utx_clav)
    );

    // The source: cells of the port's connections at the port's load, deliberately bad ones
    // mixed in; never more than two entries ahead in the PHY, so that a cell's time is its own
    initial begin : source
      wait (traffic_on);
      for (int n = 0; n < cells_per_port; n++) begin
        pcsys_cell item;
        int gap;
        logic [8:0] words[$];
        while (rx_phy.len_q.size() >= 2) @(posedge line_clk[p]);
        item = make_cell(p, n == cells_per_port - 1);
        gap = (load_pct >= 100 || gap_zero_next[p]) ? 0 :
            $urandom_range(0, 2 * (CellBytes * 100 / load_pct - CellBytes));
        gap_zero_next[p] = (item.kind == KindShort);
        pend_q[p].push_back(item);
        cell_words(item, words);
        rx_phy.push_words(words, gap);
      end
      while (!rx_phy.idle()) @(posedge line_clk[p]);
      sources_done++;
    end

    // The cell's start as the input port controller takes it: the PHY starts an entry with its
    // start-of-cell octet at the falling edge before the rising edge that samples it
    initial begin : rx_monitor
      int entries_seen;
      entries_seen = 0;
      forever begin
        @(posedge line_clk[p]);
        rx_phy.xfer_q.delete();
        while (entries_seen < rx_phy.entries_started) begin
          entries_seen++;
          if (pend_q[p].size() == 0)
            sys.fail("bench", $sformatf("port %0d: a start of cell not sent", p));
          else cell_handed(p, pend_q[p].pop_front());
        end
      end
    end

    // Every cell the output PHY took, with the time of its start of cell
    initial begin : tx_monitor
      logic [7:0] bytes[CellBytes];
      longint soc_edge;
      forever begin
        @(negedge line_clk[p]);
        tx_hec_errors[p] = tx_phy.hec_errors;
        tx_protocol_errors[p] = tx_phy.protocol_errors;
        while (tx_phy.pop_cell(
            bytes, soc_edge
        )) begin
          bit [7:0] cell_bytes[CellBytes];
          realtime soc_time;
          foreach (bytes[k]) cell_bytes[k] = bytes[k];
          soc_time = $realtime - LinePeriod / 2 - real'(tx_phy.edge_no - soc_edge) * LinePeriod;
          sb.received(p, cell_bytes, soc_time);
        end
      end
    end

  end

  // The octets of a cell as the PHY sends them, bit 8 the start flag: header with the
  // deliberate bit errors, HEC, payload; cut short or extended for short and long cells
  function automatic void cell_words(pcsys_cell item, ref logic [8:0] words[$]);
    bit [39:0] code;
    int cut;
    bit [5:0] first_bit;
    bit [5:0] second_bit;
    code = {item.header, atm_hec(item.header)};
    first_bit = 6'(item.seq % 40);
    second_bit = 6'((item.seq + 17) % 40);
    if (item.kind == KindHecOneBit || item.kind == KindHecMulti) code[first_bit] = ~code[first_bit];
    if (item.kind == KindHecMulti) code[second_bit] = ~code[second_bit];
    words.delete();
    for (int k = 0; k < 5; k++) words.push_back({k == 0, code[39-8*k-:8]});
    for (int k = 0; k < 48; k++) words.push_back({1'b0, item.payload[k]});
    if (item.kind == KindShort) begin
      cut = item.seq % 40 + 1;
      for (int k = 0; k < cut; k++) void'(words.pop_back());
    end
    if (item.kind == KindLong)
      for (int k = 0; k <= item.seq % 4; k++) words.push_back({1'b0, 8'($urandom)});
  endfunction

  // ---------------------------------------------------------------- cells
  // The int port arguments below index arrays of PORTS entries: their upper bits are unused by
  // design
  // verilator lint_off UNUSEDSIGNAL
  // A cell for port p: a connection by the test's pattern, or a deliberately bad cell
  function automatic pcsys_cell make_cell(int port, bit last_one);
    pcsys_cell item;
    pcsys_conn conn;
    int pick;
    int kind_draw;
    bit clp;
    bit high;
    high = 1'b0;
    if (high_conn[port] >= 0 && high_pct > 0 && $urandom_range(
            0, 99
        ) < high_pct && $realtime - last_high_sent[port] > high_spacing) begin
      high = 1'b1;
      last_high_sent[port] = $realtime;
    end
    if (high) pick = high_conn[port];
    else if (hot_conn[port] >= 0 && $urandom_range(0, 99) < hot_pct) pick = hot_conn[port];
    else pick = low_conns[port][$urandom_range(0, low_conns[port].size()-1)];
    conn = sb.conns[pick];
    clp = !conn.prio && $urandom_range(0, 99) < clp_pct;
    item = sb.new_cell(conn, clp);
    // a bad cell replaces a good one now and then, never as the last cell (a short cell is
    // only known at the next start of cell)
    kind_draw = $urandom_range(0, 999);
    if (!last_one && !high && kind_draw < bad_permille) begin
      case ($urandom_range(
          0, 5
      ))
        0: item.kind = KindHecOneBit;
        1: item.kind = KindHecMulti;
        2: begin
          // unassigned with GFC and PT drawn (both 0 now and then), or idle
          item.kind = KindUnassigned;
          if ($urandom_range(0, 3) == 0) item.header = 32'h0000_0001;
          else
            item.header = sb.make_header(
                4'($urandom_range(0, 15)), 12'h000, 16'h0000, 3'($urandom_range(0, 7)), 1'b0
            );
        end
        3: begin
          item.kind   = KindMiss;
          item.header = miss_headers[port][$urandom_range(0, miss_headers[port].size()-1)];
        end
        4: item.kind = KindShort;
        default: item.kind = KindLong;
      endcase
      // the connection's sequence number is not used by a bad cell
      if (item.kind != KindHecOneBit) conn.next_seq--;
    end
    item.seq = (item.kind == KindGood || item.kind == KindHecOneBit) ? item.seq :
        $urandom_range(0, 10000);
    return item;
  endfunction

  // The input port controller took the cell's start: what it must count, and the I.432 mode
  function automatic void cell_handed(int port, pcsys_cell item);
    sb.sent(port, item, $realtime);
    // only the deliberately unassigned and idle cells are dropped without a lookup: every
    // other cell has a connection's or a miss's header
    if ((item.kind == KindUnassigned) != sb.dropped_unlooked(item.header))
      sys.fail("bench", $sformatf(
               "port %0d: header %h of a cell of kind %s", port, item.header, item.kind.name()));
    case (item.kind)
      KindShort: exp_short[port]++;
      KindLong:  exp_long[port]++;
      default: begin
        exp_rx_cells[port]++;
        if (item.kind == KindHecMulti) begin
          exp_hec_err[port]++;
          hec_detect[port] = 1'b1;
        end else if (item.kind == KindHecOneBit) begin
          if (hec_correct && !hec_detect[port]) begin
            exp_hec_corr[port]++;
            sb.expect_corrected(item);
          end else begin
            exp_hec_err[port]++;
          end
          hec_detect[port] = 1'b1;
        end else begin
          hec_detect[port] = 1'b0;
          // dropped by the specification's rule without a lookup, else looked up: a deliberate
          // miss misses (its VPI and VCI are in no connection)
          if (item.kind == KindUnassigned || item.kind == KindMiss) begin
            if (sb.dropped_unlooked(item.header)) begin
              exp_unassigned[port]++;
            end else begin
              exp_miss[port]++;
              last_miss[port] = item.header;
            end
          end
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------- connections
  // Each port: a low-priority connection to every port, a hot-spot connection, a high-priority
  // connection along a permutation with one flow per front output and per back output, and a
  // few table misses (an index in use with other VPI and VCI, or an index written invalid)
  function automatic int table_index(int vpi, int vci);
    return ((vpi & 'h3) << 6) | (vci & 'h3F);
  endfunction

  function automatic int high_dest(int port);
    if (!Fabric) return (port + 1) % PORTS;
    return 4 * (port % 4) + port / 4;
  endfunction

  // per port: the table indices written, and whether each holds a connection
  int table_indices[PORTS][$];
  bit [255:0] table_taken[PORTS];

  function automatic int new_conn(int port, int dest, bit prio);
    int index;
    int vpi;
    int vci;
    pcsys_conn conn;
    do index = $urandom_range(0, (1 << TableIndexBits) - 1); while (table_taken[port][index]);
    table_taken[port][index] = 1'b1;
    table_indices[port].push_back(index);
    vpi = ($urandom_range(0, 63) << 2) | (index >> 6);
    vci = ($urandom_range(32, 1023) << 6) | (index & 'h3F);
    conn = sb.add_conn(
        port,
        sb.conns.size() % 256,
        dest,
        prio,
        vpi,
        vci,
        $urandom_range(
            0, 255
        ),
        $urandom_range(
            1, 'hFFFF)
    );
    return conn.id;
  endfunction

  function automatic void plan_connections();
    int perm[PORTS];
    for (int p = 0; p < PORTS; p++) perm[p] = p;
    perm.shuffle();
    for (int p = 0; p < PORTS; p++) begin
      high_conn[p] = -1;
      hot_conn[p]  = -1;
      case (test_name)
        "perm":  low_conns[p].push_back(new_conn(p, perm[p], 1'b0));
        default: for (int q = 0; q < PORTS; q++) low_conns[p].push_back(new_conn(p, q, 1'b0));
      endcase
      if (hot_pct > 0) hot_conn[p] = new_conn(p, hot_port, 1'b0);
      if (high_pct > 0) high_conn[p] = new_conn(p, high_dest(p), 1'b1);
      for (int m = 0; m < 4; m++) begin
        int index;
        pcsys_conn conn;
        conn = sb.conns[low_conns[p][$urandom_range(0, low_conns[p].size()-1)]];
        // same index, other upper VPI bits
        miss_headers[p].push_back(sb.make_header(
                                  4'h0, 12'(conn.in_vpi ^ 'h80), 16'(conn.in_vci), 3'h0, 1'b0));
        // an unused index, written invalid in configure()
        do index = $urandom_range(0, (1 << TableIndexBits) - 1); while (table_taken[p][index]);
        table_taken[p][index] = 1'b1;
        table_indices[p].push_back(index);
        miss_headers[p].push_back(sb.make_header(
                                  4'($urandom_range(
                                      0, 15
                                  )),
                                  12'(index >> 6),
                                  16'(($urandom_range(
                                      32, 1023
                                  ) << 6) | (index & 'h3F)),
                                  3'($urandom_range(
                                      0, 3
                                  )),
                                  1'b0
                                  ));
      end
      // VPI 0 and VCI 0 with CLP 1 and a GFC or PT other than 0: neither unassigned nor idle,
      // so looked up at index 0, which holds another connection or is written invalid
      if (!table_taken[p][0]) begin
        table_taken[p][0] = 1'b1;
        table_indices[p].push_back(0);
      end
      begin
        bit [3:0] gfc;
        bit [2:0] pt;
        do begin
          gfc = 4'($urandom_range(0, 15));
          pt  = 3'($urandom_range(0, 7));
        end while (gfc == 0 && pt == 0);
        miss_headers[p].push_back(sb.make_header(gfc, 12'h000, 16'h0000, pt, 1'b1));
      end
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------- configuration
  task automatic configure();
    sys.configure_fsgen(FsgSlave, frame_len, 4'(ElemFsDelay), 8'(Launch));
    for (int p = 0; p < PORTS; p++) begin
      sys.reg_expect(ipc_slave(p), IPC_ID, longint'(IPC_ID_VALUE), "apb", $sformatf("IPC %0d ID", p
                     ));
      sys.reg_expect(opc_slave(p), OPC_ID, longint'(OPC_ID_VALUE), "apb", $sformatf("OPC %0d ID", p
                     ));
      // the deployment first (port still disabled), so that the link settings stay valid while
      // they are written one by one
      sys.reg_write(ipc_slave(p), IPC_CTRL, {24'b0, 4'(p), 1'b0, Fabric, hec_correct, 1'b0});
      sys.reg_write(ipc_slave(p), IPC_LAUNCH, Launch);
      sys.reg_write(ipc_slave(p), IPC_ACK, AckSample);
      sys.reg_write(ipc_slave(p), IPC_FRAME_LEN, frame_len);
      sys.reg_write(ipc_slave(p), IPC_RETRY_LIMIT, retry_limit);
      sys.reg_write(ipc_slave(p), IPC_CLP_TH, {16'b0, clp_threshold, 8'hFF});
      // the connection table: every connection at its index, the miss indices invalid
      foreach (table_indices[p][n]) begin
        int index;
        bit [31:0] data0;
        bit [31:0] data1;
        index = table_indices[p][n];
        data0 = '0;
        data1 = '0;
        foreach (sb.conns[c]) begin
          if (sb.conns[c].src != p) continue;
          if (table_index(sb.conns[c].in_vpi, sb.conns[c].in_vci) != index) continue;
          data0 = {4'(sb.conns[c].dest), 12'(sb.conns[c].in_vpi), 16'(sb.conns[c].in_vci)};
          data1 = {
            1'b1, 2'b0, sb.conns[c].prio, 12'(sb.conns[c].out_vpi), 16'(sb.conns[c].out_vci)
          };
        end
        sys.reg_write(ipc_slave(p), IPC_TBL_ADDR, index);
        sys.reg_write(ipc_slave(p), IPC_TBL_DATA0, data0);
        sys.reg_write(ipc_slave(p), IPC_TBL_DATA1, data1);
      end
      sys.reg_write(ipc_slave(p), IPC_CTRL, {24'b0, 4'(p), 1'b0, Fabric, hec_correct, 1'b1});
      sys.reg_write(opc_slave(p), OPC_CTRL, {16'b0, 8'h00, 6'b0, Fabric, 1'b1});
    end
  endtask

  // ---------------------------------------------------------------- end of run
  task automatic wait_quiet();
    bit [31:0] data;
    bit busy;
    busy = 1'b1;
    while (busy) begin
      repeat (PollEdges) @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < PORTS && !busy; p++) begin
        sys.reg_read(ipc_slave(p), IPC_STATE, data);
        sys.check(data[31:24] == 8'h00, "ipc", "STATE: reserved bits set");
        if (data[23:8] != 0 || data[1]) busy = 1'b1;
        // FILL only: a frame with a positive level holds a promise while frames run
        sys.reg_read(opc_slave(p), OPC_QUEUE, data);
        if (data[7:0] != 0) busy = 1'b1;
      end
    end
    // the last cells on the lines and the cell counts across the crossing
    repeat (4 * CellBytes) @(posedge line_clk[0]);
  endtask

  task automatic compare_counters();
    longint ipc_count[PORTS][IpcCounters];
    longint opc_count[PORTS][OpcCounters];
    longint ipc_values[PORTS][$];
    longint opc_values[PORTS][$];
    longint total_sent;
    longint total_delivered;
    longint total_drops;
    longint total_retries;
    longint total_refused;
    total_sent = 0;
    total_delivered = 0;
    total_drops = 0;
    total_retries = 0;
    total_refused = 0;
    for (int p = 0; p < PORTS; p++) begin
      sys.read_counters(ipc_slave(p), IPC_COUNTERS, IpcCounters, ipc_values[p]);
      foreach (ipc_values[p][c]) ipc_count[p][c] = ipc_values[p][c];
      sys.read_counters(opc_slave(p), OPC_COUNTERS, OpcCounters, opc_values[p]);
      foreach (opc_values[p][c]) opc_count[p][c] = opc_values[p][c];
    end
    for (int p = 0; p < PORTS; p++) begin
      string  ipc;
      string  opc;
      longint lost_low;
      longint lost_high;
      ipc = $sformatf("IPC %0d", p);
      opc = $sformatf("OPC %0d", p);
      // what the PHY sent, cell by cell
      sys.check(ipc_count[p][IpcRxCells] == exp_rx_cells[p], "ipc", $sformatf(
                "%s RX_CELLS %0d, the PHY sent %0d cells of 53 octets",
                ipc,
                ipc_count[p][IpcRxCells],
                exp_rx_cells[p]
                ));
      sys.check(ipc_count[p][IpcRxShort] == exp_short[p], "ipc", $sformatf(
                "%s RX_SHORT %0d, %0d sent", ipc, ipc_count[p][IpcRxShort], exp_short[p]));
      sys.check(ipc_count[p][IpcRxLong] == exp_long[p], "ipc", $sformatf(
                "%s RX_LONG %0d, %0d sent", ipc, ipc_count[p][IpcRxLong], exp_long[p]));
      sys.check(ipc_count[p][IpcHecErr] == exp_hec_err[p], "ipc", $sformatf(
                "%s HEC_ERR %0d, expected %0d", ipc, ipc_count[p][IpcHecErr], exp_hec_err[p]));
      sys.check(ipc_count[p][IpcHecCorr] == exp_hec_corr[p], "ipc", $sformatf(
                "%s HEC_CORR %0d, expected %0d", ipc, ipc_count[p][IpcHecCorr], exp_hec_corr[p]));
      sys.check(ipc_count[p][IpcUnassigned] == exp_unassigned[p], "ipc", $sformatf(
                "%s UNASSIGNED %0d, %0d sent", ipc, ipc_count[p][IpcUnassigned], exp_unassigned[p]
                ));
      sys.check(ipc_count[p][IpcMiss] == exp_miss[p], "ipc", $sformatf(
                "%s MISS %0d, %0d sent", ipc, ipc_count[p][IpcMiss], exp_miss[p]));
      sys.check(ipc_count[p][IpcRxOrphan] == 0, "ipc", $sformatf(
                "%s RX_ORPHAN %0d", ipc, ipc_count[p][IpcRxOrphan]));
      if (exp_miss[p] != 0)
        sys.reg_expect(ipc_slave(p), IPC_MISS_HDR, longint'(last_miss[p]), "ipc", $sformatf(
                       "%s MISS_HDR", ipc));
      // every good cell lost from this port is a named drop of its priority (no retry limit;
      // high connections send no CLP cells)
      lost_high = longint'(sb.lost_prio_from[p][1]);
      lost_low  = longint'(sb.lost_prio_from[p][0]);
      if (retry_limit == 0) begin
        sys.check(lost_high == ipc_count[p][IpcQdropHi], "accounting", $sformatf(
                  "%s: %0d high cells lost, QDROP_HI %0d", ipc, lost_high, ipc_count[p][IpcQdropHi]
                  ));
        sys.check(lost_low == ipc_count[p][IpcQdropLo] + ipc_count[p][IpcClpDrop], "accounting",
                  $sformatf(
                  "%s: %0d low cells lost, QDROP_LO %0d + CLP_DROP %0d",
                  ipc,
                  lost_low,
                  ipc_count[p][IpcQdropLo],
                  ipc_count[p][IpcClpDrop]
                  ));
        sys.check(ipc_count[p][IpcRetryDrops] == 0, "ipc", $sformatf(
                  "%s RETRY_DROPS without a limit", ipc));
      end else begin
        // drops at the retry limit are not counted per priority
        sys.check(
            lost_high >= ipc_count[p][IpcQdropHi] && lost_low >= ipc_count[p][IpcQdropLo] +
              ipc_count[p][IpcClpDrop] && lost_high + lost_low == ipc_count[p][IpcQdropHi] +
              ipc_count[p][IpcQdropLo] + ipc_count[p][IpcClpDrop] + ipc_count[p][IpcRetryDrops],
            "accounting", $sformatf(
            "%s: %0d high and %0d low cells lost, QDROP_HI %0d QDROP_LO %0d CLP_DROP %0d RETRY_DROPS %0d",
            ipc,
            lost_high,
            lost_low,
            ipc_count[p][IpcQdropHi],
            ipc_count[p][IpcQdropLo],
            ipc_count[p][IpcClpDrop],
            ipc_count[p][IpcRetryDrops]
            ));
      end
      sys.check(ipc_count[p][IpcDelivered] == longint'(sb.delivered_from[p]), "accounting",
                $sformatf(
                "%s DELIVERED %0d, %0d of its cells left their output PHY",
                ipc,
                ipc_count[p][IpcDelivered],
                sb.delivered_from[p]
                ));
      // the identities of the input port controller specification, "Counters"
      sys.check(
          ipc_count[p][IpcRxCells] == ipc_count[p][IpcHecErr] + ipc_count[p][IpcUnassigned] +
            ipc_count[p][IpcMiss] + ipc_count[p][IpcClpDrop] + ipc_count[p][IpcQdropHi] +
            ipc_count[p][IpcQdropLo] + ipc_count[p][IpcQueued],
          "ipc", {ipc, ": RX_CELLS identity"});
      sys.check(ipc_count[p][IpcQueued] == ipc_count[p][IpcDelivered] + ipc_count[p][IpcRetryDrops],
                "ipc", {ipc, ": QUEUED identity"});
      sys.check(
          ipc_count[p][IpcLaunched] == ipc_count[p][IpcDelivered] +
            ipc_count[p][IpcRetryDrops] + ipc_count[p][IpcRetries],
          "ipc", {ipc, ": LAUNCHED identity"});
      // the output side: nothing lost or damaged on the fabric link, everything sent on
      sys.check(
          opc_count[p][OpcCrcErrs] == 0 && opc_count[p][OpcTruncated] == 0 &&
            opc_count[p][OpcStray] == 0,
          "opc", $sformatf(
          "%s: CRC_ERRS %0d TRUNCATED %0d STRAY %0d",
          opc,
          opc_count[p][OpcCrcErrs],
          opc_count[p][OpcTruncated],
          opc_count[p][OpcStray]
          ));
      sys.check(
          opc_count[p][OpcRxCells] == opc_count[p][OpcAccepted] + opc_count[p][OpcRefused] +
            opc_count[p][OpcCrcErrs] + opc_count[p][OpcTruncated],
          "opc", {opc, ": RX_CELLS identity"});
      sys.check(
          opc_count[p][OpcTxCells] == opc_count[p][OpcAccepted] &&
            opc_count[p][OpcTxCells] == longint'(sb.received_at[p]),
          "accounting", $sformatf(
          "%s: ACCEPTED %0d TX_CELLS %0d, its PHY took %0d",
          opc,
          opc_count[p][OpcAccepted],
          opc_count[p][OpcTxCells],
          sb.received_at[p]
          ));
      total_sent += longint'(sb.sent_total[p]);
      total_delivered += opc_count[p][OpcTxCells];
      total_drops += ipc_count[p][IpcRxShort] + ipc_count[p][IpcRxLong] +
          ipc_count[p][IpcHecErr] + ipc_count[p][IpcUnassigned] + ipc_count[p][IpcMiss] +
          ipc_count[p][IpcQdropHi] + ipc_count[p][IpcQdropLo] + ipc_count[p][IpcClpDrop] +
          ipc_count[p][IpcRetryDrops] + opc_count[p][OpcCrcErrs] + opc_count[p][OpcTruncated];
      total_retries += ipc_count[p][IpcRetries];
      total_refused += opc_count[p][OpcRefused];
      begin
        string line;
        line = "";
        for (int c = 0; c < IpcCounters; c++)
        line = {line, $sformatf(" %s=%0d", IpcCounterName[c], ipc_count[p][c])};
        sys.metric_text($sformatf("ipc_%0d%s", p, line));
        line = "";
        for (int c = 0; c < OpcCounters; c++)
        line = {line, $sformatf(" %s=%0d", OpcCounterName[c], opc_count[p][c])};
        sys.metric_text($sformatf("opc_%0d%s", p, line));
      end
      check_status(p, ipc_count[p], opc_count[p]);
      sys.metric($sformatf("port_%0d_delivered", p), opc_count[p][OpcTxCells]);
      sys.metric($sformatf("port_%0d_qdrop", p),
                 ipc_count[p][IpcQdropHi] + ipc_count[p][IpcQdropLo]);
      sys.metric($sformatf("port_%0d_clp_drop", p), ipc_count[p][IpcClpDrop]);
      sys.metric($sformatf("port_%0d_refused", p), opc_count[p][OpcRefused]);
    end
    // cells sent by the PHYs = delivered + every named drop counter
    sys.check(total_sent == total_delivered + total_drops, "accounting", $sformatf(
              "%0d cells sent, %0d delivered, %0d in named drop counters",
              total_sent,
              total_delivered,
              total_drops
              ));
    // a refusal is a retry; a retry may also be a lost arbitration
    sys.check(
        total_refused <= total_retries, "accounting", $sformatf(
        "%0d refusals at the outputs, only %0d retries at the inputs", total_refused, total_retries
        ));
    sys.metric("cells_sent", total_sent);
    sys.metric("cells_delivered", total_delivered);
    sys.metric("cells_dropped_named", total_drops);
    sys.metric("retries", total_retries);
    sys.metric("refusals", total_refused);
  endtask

  // The sticky status bits that the counters imply (input port controller specification,
  // "Status and interrupts"; output port controller specification, "Events and counters")
  task automatic check_status(int p, longint ipc_count[IpcCounters],
                              longint opc_count[OpcCounters]);
    bit [31:0] data;
    bit [31:0] expected;
    expected = '0;
    expected[1] = ipc_count[IpcRxShort] + ipc_count[IpcRxLong] != 0;
    expected[2] = ipc_count[IpcHecErr] != 0;
    expected[3] = ipc_count[IpcHecCorr] != 0;
    expected[4] = ipc_count[IpcMiss] != 0;
    expected[5] = ipc_count[IpcQdropHi] + ipc_count[IpcQdropLo] != 0;
    expected[6] = ipc_count[IpcClpDrop] != 0;
    expected[7] = ipc_count[IpcRetryDrops] != 0;
    expected[10] = ipc_count[IpcRxOrphan] != 0;
    sys.reg_expect(ipc_slave(p), IPC_STATUS, longint'(expected), "ipc", $sformatf(
                   "IPC %0d STATUS", p));
    sys.reg_read(opc_slave(p), OPC_STATUS, data);
    sys.check(
        data[0] == (opc_count[OpcCrcErrs] != 0) && data[1] == (opc_count[OpcTruncated] != 0) &&
          data[2] == (opc_count[OpcStray] != 0) && data[3] == (opc_count[OpcRefused] != 0) &&
          data[4] == 1'b0 && data[31:6] == '0,
        "opc", $sformatf("OPC %0d STATUS %h", p, data));
    sys.reg_read(opc_slave(p), OPC_HWM, data);
    sys.check(data <= QueueSlots, "opc", $sformatf(
              "OPC %0d HWM %0d above its %0d slots", p, data, QueueSlots));
    sys.metric($sformatf("port_%0d_queue_hwm", p), longint'(data));
  endtask

  task automatic compare_misc();
    for (int p = 0; p < PORTS; p++) begin
      sys.check(tx_hec_errors[p] == 0 && tx_protocol_errors[p] == 0, "phy", $sformatf(
                "output PHY %0d: %0d HEC errors, %0d protocol errors",
                p,
                tx_hec_errors[p],
                tx_protocol_errors[p]
                ));
    end
    sys.check_fsgen_arrivals(FsgSlave, arrivals);
    sys.check_no_irq();
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    string problem;
    int value;
    realtime frame_ns;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    sys.test_name = test_name;
    // wait states of their specifications: one for the frame start generator and the output
    // port controllers, two for an input port controller's registers and at least two for its
    // table
    sys.set_slave(FsgSlave, "the frame start generator", 1);
    for (int p = 0; p < PORTS; p++) begin
      sys.set_slave(ipc_slave(p), $sformatf("IPC %0d", p), 2);
      sys.set_waits_at_least(ipc_slave(p), IPC_TBL_DATA0, 2);
      sys.set_waits_at_least(ipc_slave(p), IPC_TBL_DATA1, 2);
      sys.set_slave(opc_slave(p), $sformatf("OPC %0d", p), 1);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 100;
    if (!$value$plusargs("cells=%d", cells_per_port)) cells_per_port = 60;
    if (!$value$plusargs("bad=%d", bad_permille)) bad_permille = 0;
    if (!$value$plusargs("high=%d", high_pct)) high_pct = 0;
    if (!$value$plusargs("hot=%d", hot_port)) hot_port = 5 % PORTS;
    if (!$value$plusargs("hot_pct=%d", hot_pct)) hot_pct = 0;
    if (!$value$plusargs("clp=%d", clp_pct)) clp_pct = 0;
    if ($value$plusargs("clp_th=%d", value)) begin
      if (value < 0 || value > 255) sys.finish_test(1'b0, "bench setting: clp_th outside 0 .. 255");
      clp_threshold = 8'(value);
    end
    if (!$value$plusargs("frame_len=%d", frame_len)) frame_len = 64;
    hec_correct   = !$test$plusargs("no_hec_correct");
    phases_random = $test$plusargs("line_phases");
    if (!$value$plusargs("retry=%d", retry_limit)) retry_limit = 0;
    out_backpressure = $test$plusargs("out_bp_pct=");
    process::self().srandom(seed);
    problem = self_check();
    if (problem != "") sys.finish_test(1'b0, {"bench computation: ", problem});
    if (!(test_name inside {"uniform", "perm", "hotspot"}))
      sys.finish_test(1'b0, $sformatf("unknown test %s", test_name));
    // the bench's unassigned rule in both header formats, though this system runs UNI only
    sb = new(1, 1'b1);
    problem = sb.rule_problem();
    if (problem != "") sys.finish_test(1'b0, {"bench computation, NNI: ", problem});
    sb = new(PORTS, 1'b0);
    problem = sb.rule_problem();
    if (problem != "") sys.finish_test(1'b0, {"bench computation, UNI: ", problem});
    arrivals = new(PORTS, frame_len, Launch);
    // High-priority latency bound (start of cell at the input PHY to start of cell at the output
    // PHY), for a high cell that meets no other high cell at an element (the high connections form
    // a permutation with one flow per front output and per back output; m flows meeting at one
    // element would add m - 1 frames, element specification "Arbitration") and has no high cell of
    // its own port ahead of it (the high cells of a port are spaced wider than the bound):
    //   in:      53 line periods to its last octet, 1 line period and 5 clk edges to the clk side,
    //            8 edges to the judge and commit (input port controller specification, "Latencies")
    //   launch:  at most two frames and the launch offset: a low cell in flight holds the link until
    //            its result, the high cell goes at the next selection edge (same, "Offer and strict
    //            priority": the next frame with LAUNCH >= 4, the frame after the result with LAUNCH 1)
    //   fabric:  never beaten (high beats low at both elements); refused while the output queue is
    //            full: the output port controller frees a slot every 53 line periods and the next
    //            take promises it (output port controller specification, "Acknowledgement
    //            contract"), plus two frames for the take and the relaunch
    //   link:    tag at ta + 8 (ta + 5 in the 4x4 element), commit two edges after the CRC byte
    //   out:     at most QUEUE_SLOTS - 1 cells stored ahead and one on the line, 53 line periods
    //            each, then 6 clk edges and 5 line periods to octet 1 (same, "Latencies a bench may
    //            rely on"); the output PHY drains at line rate, so TxClav never holds it back
    frame_ns = real'(frame_len) * ClkPeriod;
    high_bound_ns = (54.0 * LinePeriod + 13.0 * ClkPeriod + 2.0 * frame_ns + (Launch + 10) * ClkPeriod +
        CellBytes * LinePeriod + 2.0 * frame_ns + (LinkLatency + 55) * ClkPeriod +
        QueueSlots * CellBytes * LinePeriod + 5.0 * LinePeriod + 6.0 * ClkPeriod) / 1ns;
    // Tight bound of a high cell that is alone on its output: no other cell to its port between
    // its start of cell in and out, so the output queue and line are empty and no cell contends
    // at the back element's output; its own port may have one cell in flight. In: 53 line
    // periods, the crossing (1 line period and 5 clk edges, one more of each in silicon) and 8
    // edges to the commit; launch: at most one frame, LAUNCH and 4 edges (a cell in flight holds
    // the link to its result, the next selection edge offers the high cell for the next frame);
    // link: tag at ta + 8 (ta + 5), commit at the tag + 55; out: first FIFO word 4 edges after the
    // commit, octet 1 within 5 line periods (one more in silicon)
    tight_bound_ns = (61.0 * LinePeriod + real'(13 + 2 + frame_len + Launch + 4 + LinkLatency + 55 + 4) *
                      ClkPeriod) / 1ns;
    if (!$value$plusargs("high_spacing_ns=%d", value)) value = int'(2.0 * high_bound_ns);
    high_spacing = real'(value) * 1ns;
    for (int p = 0; p < PORTS; p++) begin
      line_phase[p] = phases_random ? real'($urandom_range(0, 9999)) * 1ps : 0.0;
      hec_detect[p] = 1'b0;
      last_high_sent[p] = -1.0e9;
      exp_rx_cells[p] = 0;
      exp_short[p] = 0;
      exp_long[p] = 0;
      exp_hec_err[p] = 0;
      exp_hec_corr[p] = 0;
      exp_unassigned[p] = 0;
      exp_miss[p] = 0;
      gap_zero_next[p] = 1'b0;
      tx_hec_errors[p] = 0;
      tx_protocol_errors[p] = 0;
    end
    phases_set = 1'b1;
    for (int p = 0; p < PORTS; p++) table_taken[p] = '0;
    plan_connections();
    if (!$value$plusargs("max_edges=%d", edge_budget))
      edge_budget = longint'(cells_per_port) * CellBytes * 5 * 100 / longint'(load_pct) * 3 + 400_000;
    // both resets asserted together (more than two line periods), released each at a falling
    // edge of its own clock
    #(ClkPeriod / 4) rst_n = 1'b0;
    line_rst_n = '0;
    #(5 * LinePeriod);
    @(negedge clk) rst_n = 1'b1;
    line_release = 1'b1;
    repeat (4) @(posedge clk);
    configure();
    $display("INFO edge %0d: configured", edge_no);
    sys.reg_write(FsgSlave, FSG_CTRL, 32'h1 << FSG_CTRL_ENABLE);
    repeat (4 * frame_len) @(posedge clk);
    traffic_on = 1'b1;
    while (sources_done < PORTS) @(posedge clk);
    $display("INFO edge %0d: every source done", edge_no);
    wait_quiet();
    $display("INFO edge %0d: quiet", edge_no);
    sb.finalize();
    if (sb.errors != 0) sys.fail("scoreboard", sb.first_error);
    compare_counters();
    compare_misc();
    report();
    sys.finish_run();
  end

  function automatic void report();
    sys.metric_text({"latency_low_ns ", sb.latency_ns[0].show()});
    sys.metric_text({"latency_high_ns ", sb.latency_ns[1].show()});
    sys.metric("high_bound_ns", longint'(high_bound_ns));
    sys.metric("high_tight_bound_ns", longint'(tight_bound_ns));
    check_tight_bound();
    if (sb.latency_ns[1].count > 0 && !out_backpressure && high_spacing >= high_bound_ns * 1ns)
      sys.check(real'(sb.latency_ns[1].max_value) <= high_bound_ns, "latency", $sformatf(
                "high-priority latency %0d ns above the bound of %0.0f ns",
                sb.latency_ns[1].max_value,
                high_bound_ns
                ));
  endfunction

  // Every high cell that was alone on its output against the tight bound
  function automatic void check_tight_bound();
    int alone;
    longint worst;
    alone = 0;
    worst = 0;
    foreach (sb.delivered_log[i]) begin
      bit others;
      if (!sb.delivered_log[i].prio) continue;
      others = 1'b0;
      foreach (sb.delivered_log[j])
      if (j != i && sb.delivered_log[j].port == sb.delivered_log[i].port &&
          sb.delivered_log[j].sent_at < sb.delivered_log[i].received_at &&
          sb.delivered_log[j].received_at > sb.delivered_log[i].sent_at)
        others = 1'b1;
      if (others) continue;
      alone++;
      if (longint'((sb.delivered_log[i].received_at - sb.delivered_log[i].sent_at) / 1ns) > worst)
        worst = longint'((sb.delivered_log[i].received_at - sb.delivered_log[i].sent_at) / 1ns);
    end
    sys.metric("high_cells_alone", longint'(alone));
    sys.metric("high_alone_latency_max_ns", worst);
    if (!out_backpressure)
      sys.check(real'(worst) <= tight_bound_ns, "latency", $sformatf(
                "a high cell alone on its output took %0d ns, the tight bound is %0.0f ns",
                worst,
                tight_bound_ns
                ));
    if (high_pct >= 50)
      sys.check(alone >= 20, "latency", $sformatf("only %0d high cells alone on their output", alone
                ));
  endfunction

  initial edge_no = 0;
  // the frame start generator's arrival rule, edge by edge after reset
  initial begin : arrival_monitor
    forever begin
      @(posedge clk);
      if (rst_n && arrivals != null) begin
        bit [31:0] active;
        active = '0;
        for (int k = 0; k < PORTS; k++) active[k] = fab_in[8*k];
        arrivals.step(frame_start, active);
      end
    end
  end

  always @(posedge clk) begin
    edge_no <= edge_no + 1;
    if (edge_no % 20000 == 0 && sb != null)
      $display(
          "INFO edge %0d: %0d cells handed to the inputs, %0d taken at the outputs, %0d sources done",
          edge_no,
          sb.total(
              sb.sent_total
          ),
          sb.total(
              sb.received_at
          ),
          sources_done
      );
    if (edge_budget > 0 && edge_no > edge_budget)
      sys.finish_test(1'b0, $sformatf("watchdog: cycle budget of %0d edges used up", edge_budget));
  end

endmodule
