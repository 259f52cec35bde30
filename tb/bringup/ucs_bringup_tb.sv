// Bring-up system bench: frame start generator, traffic generator, 16x16 fabric, a fault injector
// on the fabric's output links and the traffic checker. The bench checks every launch, every
// stored cell and every acknowledgement level itself, models the checker's verdicts, reads every
// counter of the three blocks at the end and checks latencies against the round-robin bound of
// the traffic checker specification, "The round-robin bound".
module ucs_bringup_tb;
  import ucs_sys_tb_pkg::*;
  import ucs_bringup_pkg::*;

  localparam int Links = 16;
  localparam time ClkHalf = 1ns;  // clk 500 MHz
  localparam int DefaultFrameLen = 64;
  localparam int Launch = 6;  // fabric deployment defaults (fabric link specification)
  localparam int AckSample = 37;
  localparam int FrontFsDelay = 5;
  localparam int RxOffset = 11;
  localparam int NumSlaves = 3;
  localparam int FsgSlave = 0;
  localparam int TgnSlave = 1;
  localparam int TckSlave = 2;
  localparam longint NoBound = -1;
  localparam int PollEdges = 400;

  // Traffic generator registers (its specification, "Registers")
  localparam bit [11:0] TGN_ID = 12'h000;
  localparam bit [11:0] TGN_CTRL = 12'h004;
  localparam bit [11:0] TGN_STATUS = 12'h008;
  localparam bit [11:0] TGN_DEPLOY = 12'h010;
  localparam bit [11:0] TGN_TIMING = 12'h014;
  localparam bit [11:0] TGN_FRAME_LEN = 12'h018;
  localparam bit [11:0] TGN_RETRY_LIMIT = 12'h01C;
  localparam bit [11:0] TGN_FRAME_COUNT = 12'h020;
  localparam bit [11:0] TGN_STREAM_DONE = 12'h024;
  localparam bit [11:0] TGN_STREAM_ERR = 12'h028;
  localparam bit [11:0] TGN_STREAM_BUSY = 12'h02C;
  localparam int TGN_STREAM_BASE = 'h100;
  localparam int TGN_STREAM_STRIDE = 'h40;
  localparam bit [11:0] TGN_S_CTRL = 12'h00;
  localparam bit [11:0] TGN_S_MASK = 12'h04;
  localparam bit [11:0] TGN_S_LOAD = 12'h08;
  localparam bit [11:0] TGN_S_LIMIT = 12'h0C;
  localparam bit [11:0] TGN_S_SEED = 12'h10;
  localparam bit [11:0] TGN_S_STATE = 12'h14;
  localparam bit [11:0] TGN_S_LAUNCHED = 12'h20;
  localparam bit [11:0] TGN_S_DELIVERED = 12'h24;
  localparam bit [11:0] TGN_S_RETRIES = 12'h28;
  localparam bit [11:0] TGN_S_DROPS = 12'h2C;
  localparam bit [11:0] TGN_S_SKIPS = 12'h30;
  localparam bit [31:0] TGN_ID_VALUE = 32'h1C04_0100;
  localparam int DestFixed = 0;
  localparam int DestIncr = 1;
  localparam int DestRandom = 2;
  localparam int TgnStatusCfgErr = 0;
  localparam int TgnStatusStreamErr = 1;

  // Traffic checker registers (its specification, "Register map")
  localparam bit [11:0] TCK_ID = 12'h000;
  localparam bit [11:0] TCK_STATUS = 12'h008;
  localparam bit [11:0] TCK_RX_OFFSET = 12'h010;
  localparam bit [11:0] TCK_FRAME_NUM = 12'h014;
  localparam bit [11:0] TCK_FRAME_COUNT = 12'h018;
  localparam bit [11:0] TCK_ERR_LINKS = 12'h01C;
  localparam bit [11:0] TCK_FE_INFO = 12'h020;
  localparam bit [11:0] TCK_FE_HEADER = 12'h024;
  localparam bit [11:0] TCK_FE_SEQ = 12'h028;
  localparam bit [11:0] TCK_FE_FRAME = 12'h02C;
  localparam int TCK_LINK_BASE = 'h800;
  localparam int TCK_LINK_STRIDE = 'h80;
  localparam bit [11:0] TCK_LAT_COUNT = 12'h30;
  localparam bit [11:0] TCK_LAT_MIN = 12'h34;
  localparam bit [11:0] TCK_LAT_MAX = 12'h38;
  localparam bit [11:0] TCK_LAT_SUM_LO = 12'h3C;
  localparam bit [11:0] TCK_LAT_SUM_HI = 12'h40;
  localparam bit [11:0] TCK_ACK_CFG = 12'h44;
  localparam bit [11:0] TCK_ACK_SEED = 12'h48;
  localparam bit [31:0] TCK_ID_VALUE = 32'h1C05_0100;
  localparam int TckStatusNack = 9;
  localparam string CounterName[NumCounters] = '{
      "GOOD",
      "NACK",
      "TRUNC",
      "CRC",
      "HEADER",
      "MISROUTE",
      "PAYLOAD",
      "GAP",
      "LOST",
      "DUP",
      "OLD",
      "STRAY"
  };

  logic clk = 1'b0;
  // Reset asserted by a falling edge before the first clock edge, so that every block, started
  // from random contents, is cleared asynchronously as the integration requires
  logic rst_n = 1'b1;
  initial forever #ClkHalf clk = ~clk;
  initial #(ClkHalf / 4) rst_n = 1'b0;

  wire frame_start;
  wire [8*Links-1:0] tx_link;  // generator to fabric
  wire [Links-1:0] tx_ack;  // fabric to generator
  wire [8*Links-1:0] fab_out;  // fabric to injector
  wire [8*Links-1:0] chk_link;  // injector to checker
  wire [Links-1:0] rx_ack;  // checker to fabric

  // ---------------------------------------------------------------- bench services
  // Reporting and the shared APB bus of the bench master; the slaves' wait states are set in main
  longint edge_no;
  ucs_sys_tb_if #(
      .NUM_SLAVES   (NumSlaves),
      .METRIC_PREFIX("bringup")
  ) sys (
      .clk    (clk),
      .edge_no(edge_no)
  );

  wire [0:0] fsg_frame_start;
  assign frame_start = fsg_frame_start[0];

  ucs_fsgen #(
      .NUM_OUTPUTS(1),
      .NUM_LINKS  (Links)
  ) u_fsgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start_out(fsg_frame_start),
      .link_data      (tx_link),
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

  ucs_tgen #(
      .NUM_LINKS(Links)
  ) u_tgen (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .link_data  (tx_link),
      .link_ack   (tx_ack),
      .psel       (sys.slv_psel[TgnSlave]),
      .penable    (sys.slv_penable[TgnSlave]),
      .pwrite     (sys.apb.pwrite),
      .paddr      (sys.apb.paddr),
      .pwdata     (sys.apb.pwdata),
      .prdata     (sys.slv_prdata[TgnSlave]),
      .pready     (sys.slv_pready[TgnSlave]),
      .pslverr    (sys.slv_pslverr[TgnSlave]),
      .irq        (sys.slv_irq[TgnSlave])
  );

  ucs_fabric16 u_fabric (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (tx_link),
      .ack_to_input   (tx_ack),
      .data_out       (fab_out),
      .ack_from_output(rx_ack)
  );

  ucs_bringup_fault_inj #(
      .Links(Links)
  ) u_inj (
      .clk     (clk),
      .rst_n   (rst_n),
      .link_in (fab_out),
      .link_out(chk_link)
  );

  ucs_tchk #(
      .NUM_LINKS(Links)
  ) u_tchk (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (chk_link),
      .ack_from_output(rx_ack),
      .psel           (sys.slv_psel[TckSlave]),
      .penable        (sys.slv_penable[TckSlave]),
      .pwrite         (sys.apb.pwrite),
      .paddr          (sys.apb.paddr),
      .pwdata         (sys.apb.pwdata),
      .prdata         (sys.slv_prdata[TckSlave]),
      .pready         (sys.slv_pready[TckSlave]),
      .pslverr        (sys.slv_pslverr[TckSlave]),
      .irq            (sys.slv_irq[TckSlave])
  );

  // ---------------------------------------------------------------- run state
  string test_name = "unknown";
  int seed = 1;
  int load_pct = 100;
  bit load_random = 1'b0;
  int cells_per_stream = 40;
  int high_pct = 0;
  int retry_limit = 0;
  int hot_dest = 9;
  int frame_len = DefaultFrameLen;
  string ack_arg = "";
  string test_ack = "";
  longint edge_budget = 0;
  longint frames_seen;

  // Stream settings of the test
  bit stream_on[Links];
  int stream_dest_mode[Links];
  int stream_dest[Links];
  bit [15:0] stream_mask[Links];
  bit stream_prio_random[Links];
  bit stream_prio[Links];
  // Latency bound per flow (source, destination), NoBound where the specification gives none
  longint bound[Links][Links];
  // Checker acknowledgement pattern per link, and the bench's prediction of it
  int ack_mode[Links];
  int ack_k[Links];
  int ack_m[Links];
  bit [7:0] ack_p[Links];
  bit [30:0] ack_seed[Links];
  ack_pattern ack_pred[Links];
  int levels_checked[Links];
  longint negative_run[Links];
  longint longest_negative[Links];

  // Watches and the checker model
  input_watch in_watch[Links];
  link_watch out_watch[Links];  // fabric outputs, logged_before the injector
  link_watch chk_watch[Links];  // the checker's inputs, after the injector
  tchk_model model;

  // Per source: the cell the transmitter holds (its first launch) and what became of it
  typedef struct {
    bit valid;
    bit delivered;
    int dest;
    int seq;
    int resends;
    launch_t first;
  } open_cell_t;
  open_cell_t open_cell[Links];
  int flow_next[Links][Links];
  longint first_launches[Links];
  longint resends[Links];
  longint delivered[Links];
  longint dropped[Links];
  longint nacked_out[Links];
  // INCR streams: the destination pointer of the run (generator specification, "Destination")
  int incr_ptr[Links];
  longint flow_lat_max[Links][Links];
  longint flow_delivered[Links][Links];
  ucs_sys_stat lat_prio[2];
  // The frame start generator's arrival rule on the input links, for its sticky errors
  fsg_arrivals arrivals;
  longint skips = 0;
  // Faults the bench injected, by kind
  longint faults_crc = 0;
  longint faults_payload = 0;
  longint faults_header = 0;
  longint faults_dest = 0;
  longint faults_drop = 0;
  longint faults_swap = 0;

  function automatic bit [11:0] stream_addr(int stream, bit [11:0] offset);
    return 12'(TGN_STREAM_BASE + TGN_STREAM_STRIDE * stream) + offset;
  endfunction

  function automatic bit [11:0] link_addr(int link, bit [11:0] offset);
    return 12'(TCK_LINK_BASE + TCK_LINK_STRIDE * link) + offset;
  endfunction

  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- monitor
  initial begin : monitor
    edge_no = 0;
    frames_seen = 0;
    forever begin
      @(posedge clk);
      monitor_edge();
    end
  end

  function automatic void monitor_edge();
    if (rst_n && model != null && arrivals != null) begin
      longint frame_before;
      bit fs;
      fs = frame_start;
      begin
        bit [31:0] active;
        active = '0;
        for (int k = 0; k < Links; k++) active[k] = tx_link[8*k];
        arrivals.step(fs, active);
      end
      frame_before = frames_seen - 1;
      if (fs) frames_seen++;
      for (int k = 0; k < Links; k++) begin
        in_watch[k].step(edge_no, frame_before, tx_link[8*k+:8]);
        out_watch[k].step(edge_no, fs, frames_seen - 1, fab_out[8*k+:8], rx_ack[k]);
        chk_watch[k].step(edge_no, fs, frames_seen - 1, chk_link[8*k+:8], rx_ack[k]);
      end
      process_launches();
      process_outputs();
      process_checker_inputs();
    end
    edge_no++;
    if (edge_budget > 0 && edge_no > edge_budget)
      sys.finish_test(
          1'b0, $sformatf(
          "watchdog: cycle budget of %0d edges used up, %0d errors before", edge_budget, sys.errors
          ));
  endfunction

  // Every launch on an input link: a correct test cell of its stream, a resend unchanged, a new
  // cell the next of its flow with the frame of its launch
  function automatic void process_launches();
    for (int s = 0; s < Links; s++) begin
      while (in_watch[s].launches.size() > 0) begin
        launch_t lch;
        tcell_t  tc;
        string   where;
        lch = in_watch[s].launches.pop_front();
        tc = decode(lch.data);
        where = $sformatf("input %0d launch at edge %0d", s, lch.ta);
        sys.check(lch.pad[0] == 8'h00 && lch.pad[1] == 8'h00, "generator", {where, ": pad not 0x00"
                  });
        sys.check(
            tc.src == s && tc.header_ok, "generator", $sformatf(
            "%s: header %02h%02h%02h%02h", where, lch.data[0], lch.data[1], lch.data[2], lch.data[3]
            ));
        sys.check(tc.prbs_error < 0, "generator", $sformatf(
                  "%s: PRBS byte %0d wrong", where, tc.prbs_error));
        sys.check(lch.tag == tag_byte(4'(s), 1'(tc.prio)), "generator", $sformatf(
                  "%s: tag %h", where, lch.tag));
        sys.check(lch.routing == routing_byte(1'b1, 4'(tc.dest), 1'(tc.prio)), "generator",
                  $sformatf("%s: routing byte %h for destination %0d", where, lch.routing, tc.dest
                  ));
        sys.check(lch.crc == link_crc(lch.tag, lch.data), "generator", {where, ": link CRC"});
        if (open_cell[s].valid && !open_cell[s].delivered && open_cell[s].dest == tc.dest &&
            open_cell[s].seq == tc.seq) begin
          // a resend: every byte as at the first launch
          sys.check(
              lch.routing == open_cell[s].first.routing && lch.tag == open_cell[s].first.tag &&
                lch.data == open_cell[s].first.data,
              "generator", {where, ": resend differs"});
          open_cell[s].resends++;
          resends[s]++;
          continue;
        end
        if (open_cell[s].valid && !open_cell[s].delivered) begin
          sys.check(retry_limit != 0, "generator", $sformatf(
                    "%s: cell %0d of flow to %0d abandoned without a retry limit",
                    where,
                    open_cell[s].seq,
                    open_cell[s].dest
                    ));
          sys.check(open_cell[s].resends == retry_limit, "generator", $sformatf(
                    "%s: previous cell dropped after %0d resends, the limit is %0d",
                    where,
                    open_cell[s].resends,
                    retry_limit
                    ));
          dropped[s]++;
        end
        sys.check(tc.seq == flow_next[s][tc.dest], "generator", $sformatf(
                  "%s: sequence %0d of flow to %0d, expected %0d",
                  where,
                  tc.seq,
                  tc.dest,
                  flow_next[s][tc.dest]
                  ));
        sys.check(tc.frame == 32'(lch.frame_no), "generator", $sformatf(
                  "%s: frame field %0d, launched in frame %0d", where, tc.frame, lch.frame_no));
        sys.check(stream_on[s], "generator", {where, ": a disabled stream launched"});
        if (stream_dest_mode[s] == DestFixed)
          sys.check(tc.dest == stream_dest[s], "generator", $sformatf(
                    "%s: destination %0d, fixed %0d", where, tc.dest, stream_dest[s]));
        else
          sys.check(stream_mask[s][tc.dest], "generator", $sformatf(
                    "%s: destination %0d outside the mask %h", where, tc.dest, stream_mask[s]));
        if (stream_dest_mode[s] == DestIncr) begin
          int expected;
          expected = next_incr(stream_mask[s], incr_ptr[s]);
          sys.check(tc.dest == expected, "generator", $sformatf(
                    "%s: incrementing destination %0d, expected %0d (mask %h)",
                    where,
                    tc.dest,
                    expected,
                    stream_mask[s]
                    ));
          incr_ptr[s] = tc.dest;
        end
        if (!stream_prio_random[s])
          sys.check(tc.prio == int'(stream_prio[s]), "generator", {where, ": priority"});
        flow_next[s][tc.dest] = (tc.seq + 1) & 'hFFFF;
        open_cell[s].valid = 1;
        open_cell[s].delivered = 0;
        open_cell[s].dest = tc.dest;
        open_cell[s].seq = tc.seq;
        open_cell[s].resends = 0;
        open_cell[s].first = lch;
        first_launches[s]++;
      end
    end
  endfunction

  // Every cell on a fabric output: intact, on the output its header names; in a positive frame
  // it is stored, and must be its source's open cell
  function automatic void process_outputs();
    for (int q = 0; q < Links; q++) begin
      sys.check(out_watch[q].strays == 0, "fabric", $sformatf("output %0d: stray byte", q));
      sys.check(out_watch[q].level_changes == 0, "checker", $sformatf(
                "output %0d: acknowledgement level changed inside a receiver frame", q));
      while (out_watch[q].cells.size() > 0) begin
        seen_cell_t sc;
        tcell_t tc;
        int src;
        sc  = out_watch[q].cells.pop_front();
        tc  = decode(sc.data);
        src = int'(sc.tag[5:2]);
        if (!sc.complete || !sc.crc_ok) begin
          sys.fail(
              "fabric", $sformatf(
              "output %0d edge %0d: cell truncated or corrupted by the fabric", q, sc.start_edge));
          continue;
        end
        sys.check(tc.dest == q, "fabric", $sformatf(
                  "output %0d: a cell for destination %0d", q, tc.dest));
        if (!sc.level) begin
          nacked_out[q]++;
          continue;
        end
        if (!open_cell[src].valid || open_cell[src].delivered || open_cell[src].seq != tc.seq ||
            open_cell[src].dest != tc.dest) begin
          sys.fail("fabric", $sformatf(
                   "output %0d: stored cell %0d of source %0d is not the source's cell in flight",
                   q,
                   tc.seq,
                   src
                   ));
          continue;
        end
        open_cell[src].delivered = 1;
        delivered[src]++;
        begin
          longint latency;
          latency = sc.frame_no - longint'(tc.frame);
          flow_delivered[src][q]++;
          if (latency > flow_lat_max[src][q]) flow_lat_max[src][q] = latency;
          lat_prio[tc.prio].add(latency);
        end
      end
    end
  endfunction

  // The checker's view: each cell judged by the model, each level against the pattern
  function automatic void process_checker_inputs();
    for (int q = 0; q < Links; q++) begin
      while (chk_watch[q].cells.size() > 0) void'(model.judge(q, chk_watch[q].cells.pop_front()));
      while (chk_watch[q].stray_edges.size() > 0)
      model.stray(q, chk_watch[q].stray_edges.pop_front(), frames_seen - 1);
      while (levels_checked[q] < chk_watch[q].levels.size()) begin
        bit level;
        level = ack_pred[q].next();
        sys.check(chk_watch[q].levels[levels_checked[q]] == level, "checker", $sformatf(
                  "link %0d frame %0d: acknowledgement level %0d, the pattern gives %0d",
                  q,
                  levels_checked[q],
                  chk_watch[q].levels[levels_checked[q]],
                  level
                  ));
        if (!level) begin
          negative_run[q]++;
          if (negative_run[q] > longest_negative[q]) longest_negative[q] = negative_run[q];
        end else begin
          negative_run[q] = 0;
        end
        levels_checked[q]++;
      end
    end
  endfunction

  // The lowest destination of the mask above ptr, else the lowest of the mask
  function automatic int next_incr(bit [15:0] mask, int ptr);
    for (int d = 0; d < Links; d++) if (mask[d] && d > ptr) return d;
    for (int d = 0; d < Links; d++) if (mask[d]) return d;
    return -1;
  endfunction

  // ---------------------------------------------------------------- test plans
  // Loops marked unroll_disable stay loops in the simulator: unrolled by Verilator, the plan's
  // nested loops over every pair of streams made most of the bench's generated C++.
  // The int arguments below index arrays of Links entries: their upper bits are unused by
  // design
  // verilator lint_off UNUSEDSIGNAL
  function automatic void streams_off();
    /*verilator unroll_disable*/
    for (int s = 0; s < Links; s++) begin
      stream_on[s] = 1'b0;
      stream_dest_mode[s] = DestFixed;
      stream_dest[s] = 0;
      stream_mask[s] = 16'hFFFF;
      stream_prio_random[s] = 1'b0;
      stream_prio[s] = 1'b0;
      for (int q = 0; q < Links; q++) bound[s][q] = NoBound;
    end
  endfunction

  function automatic void stream_fixed(int s, int dest, bit prio);
    stream_on[s] = 1'b1;
    stream_dest_mode[s] = DestFixed;
    stream_dest[s] = dest;
    stream_prio[s] = prio;
  endfunction

  function automatic void stream_random(int s, bit [15:0] mask);
    stream_on[s] = 1'b1;
    stream_dest_mode[s] = DestRandom;
    stream_mask[s] = mask;
    stream_prio_random[s] = high_pct > 0;
  endfunction

  // Flows with fixed destinations: the bound of the checker specification's table for each
  // ("The round-robin bound"), from the other flows that can beat it (equal or higher
  // priority): contention at the front only, at the back only, or none. A flow that a
  // higher-priority flow can meet, or a random stream that can reach its front output or its
  // destination, has no bound
  function automatic bit can_beat(int o, int s);
    return stream_prio_random[o] || stream_prio[o] >= stream_prio[s];
  endfunction

  function automatic void bounds_of_fixed_flows();
    /*verilator unroll_disable*/
    for (int s = 0; s < Links; s++) begin
      int q;
      int front_mates;
      int back_mates;
      bit unbounded;
      if (!stream_on[s] || stream_dest_mode[s] != DestFixed || stream_prio_random[s]) continue;
      q = stream_dest[s];
      front_mates = 0;
      back_mates = 0;
      unbounded = 1'b0;
      /*verilator unroll_disable*/
      for (int o = 0; o < Links; o++) begin
        bit same_front_output;
        bit same_dest;
        if (!stream_on[o] || o == s || !can_beat(o, s)) continue;
        same_front_output = 1'b0;
        same_dest = 1'b0;
        /*verilator unroll_disable*/
        for (int d = 0; d < Links; d++) begin
          bit reaches;
          reaches = (stream_dest_mode[o] == DestFixed) ? (stream_dest[o] == d) : stream_mask[o][d];
          if (!reaches) continue;
          if (o / 4 == s / 4 && d / 4 == q / 4) same_front_output = 1'b1;
          if (d == q) same_dest = 1'b1;
        end
        if (!same_front_output && !same_dest) continue;
        if (stream_dest_mode[o] != DestFixed || stream_prio_random[o] ||
            stream_prio[o] > stream_prio[s])
          unbounded = 1'b1;
        if (same_front_output) front_mates++;
        if (same_dest && o / 4 != s / 4) back_mates++;
      end
      if (unbounded) continue;
      if (front_mates == 0 && back_mates == 0) bound[s][q] = 0;
      else if (back_mates == 0) begin
        // front only: no equal flow of another front to the destination of a front mate
        bit clean;
        clean = 1'b1;
        /*verilator unroll_disable*/
        for (int o = 0; o < Links; o++) begin
          /*verilator unroll_disable*/
          for (int m = 0; m < Links; m++)
          if (stream_on[o] && stream_on[m] && o / 4 != s / 4 && m / 4 == s / 4 && m != s &&
              stream_dest_mode[m] == DestFixed && stream_dest[m] / 4 == q / 4 &&
              (stream_dest_mode[o] != DestFixed ? stream_mask[o][stream_dest[m]] :
               stream_dest[o] == stream_dest[m]))
            clean = 1'b0;
        end
        if (clean) bound[s][q] = longint'(front_mates);
      end else if (front_mates == 0) begin
        // back only: each contender the only flow of its front towards this back
        bit clean;
        clean = 1'b1;
        /*verilator unroll_disable*/
        for (int o = 0; o < Links; o++) begin
          if (!stream_on[o] || stream_dest_mode[o] != DestFixed || stream_dest[o] != q) continue;
          /*verilator unroll_disable*/
          for (int m = 0; m < Links; m++) begin
            bit reaches_back;
            reaches_back = 1'b0;
            for (int d = 4 * (q / 4); d < 4 * (q / 4) + 4; d++)
            if ((stream_dest_mode[m] == DestFixed) ? (stream_dest[m] == d) : stream_mask[m][d])
              reaches_back = 1'b1;
            if (m != o && stream_on[m] && m / 4 == o / 4 && reaches_back) clean = 1'b0;
          end
        end
        if (clean) bound[s][q] = longint'(back_mates);
      end
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // The destination of input 4f + j in a permutation where every front sends one flow to each
  // back: no contention anywhere
  function automatic int latin_dest(int s);
    return 4 * (s % 4) + s / 4;
  endfunction

  function automatic void plan_test();
    bit [15:0] all_mask;
    int perm[Links];
    all_mask = 16'hFFFF;
    streams_off();
    /*verilator unroll_disable*/
    for (int q = 0; q < Links; q++) begin
      ack_mode[q] = AckAlways;
      ack_k[q] = 1;
      ack_m[q] = 2;
      ack_p[q] = 8'h80;
      ack_seed[q] = 31'h0123_4567;
    end
    case (test_name)
      // every stream to random destinations over all outputs, priorities mixed by high_pct
      "uniform": for (int s = 0; s < Links; s++) stream_random(s, all_mask);
      // every stream incrementing over a random mask of at least two destinations
      "incr": begin
        /*verilator unroll_disable*/
        for (int s = 0; s < Links; s++) begin
          stream_random(s, 16'($urandom_range(1, 'hFFFF)) | (16'h1 << $urandom_range(0, 15
                        )) | (16'h1 << $urandom_range(0, 15)));
          stream_dest_mode[s] = DestIncr;
          incr_ptr[s] = Links - 1;
        end
      end
      // a random permutation
      "perm": begin
        for (int s = 0; s < Links; s++) perm[s] = s;
        perm.shuffle();
        /*verilator unroll_disable*/
        for (int s = 0; s < Links; s++) stream_fixed(s, perm[s], $urandom_range(0, 99) < high_pct);
      end
      // no contention anywhere; the faults at random load, so that some links are idle in the
      // frame of a misroute
      "latin", "faults", "ack_km", "ack_random":
      for (int s = 0; s < Links; s++) stream_fixed(s, latin_dest(s), 1'b0);
      // the four inputs of front 0 onto one output, every other input elsewhere at random
      "hotspot_front": begin
        /*verilator unroll_disable*/
        for (int s = 0; s < 4; s++) stream_fixed(s, hot_dest, 1'b0);
        /*verilator unroll_disable*/
        for (int s = 4; s < Links; s++) stream_random(s, all_mask & ~(16'h1 << hot_dest));
      end
      // one input of each front onto one output; the others away from its back element
      "hotspot_back": begin
        /*verilator unroll_disable*/
        for (int f = 0; f < 4; f++) stream_fixed(4 * f + (f + 1) % 4, hot_dest, 1'b0);
        /*verilator unroll_disable*/
        for (int s = 0; s < Links; s++)
        if (!stream_on[s]) stream_random(s, all_mask & ~(16'hF << (4 * (hot_dest / 4))));
      end
      // every input onto one output: contention at both elements, no bound
      "hotspot_all": for (int s = 0; s < Links; s++) stream_fixed(s, hot_dest, 1'b0);
      // one high-priority flow, every other stream low priority over all outputs
      "prio": begin
        /*verilator unroll_disable*/
        for (int s = 0; s < Links; s++) stream_random(s, all_mask);
        for (int s = 0; s < Links; s++) stream_prio_random[s] = 1'b0;
        stream_fixed(2, 13, 1'b1);
      end
      default: ;
    endcase
    if (test_name == "faults") load_random = 1'b1;
    bounds_of_fixed_flows();
    // the acknowledgement patterns also on any other traffic
    if (ack_arg == "km") test_ack = "ack_km";
    if (ack_arg == "random") test_ack = "ack_random";
    if (test_name == "ack_km" || test_name == "ack_random") test_ack = test_name;
    // a negative level costs a contending flow its turn: with contention and a pattern the
    // specification gives no bound
    if (test_ack != "") begin
      /*verilator unroll_disable*/
      for (int s = 0; s < Links; s++) begin
        /*verilator unroll_disable*/
        for (int q = 0; q < Links; q++) if (bound[s][q] > 0) bound[s][q] = NoBound;
      end
    end
    if (test_ack == "ack_km") begin
      /*verilator unroll_disable*/
      for (int q = 0; q < Links; q++) begin
        ack_mode[q] = AckKm;
        ack_k[q] = 2;
        ack_m[q] = 3;
      end
    end
    if (test_ack == "ack_random") begin
      /*verilator unroll_disable*/
      for (int q = 0; q < Links; q++) begin
        ack_mode[q] = AckRandom;
        ack_p[q] = 8'($urandom_range('h60, 'hE0));
        ack_seed[q] = 31'($urandom_range(1, 32'h7FFF_FFFF));
      end
    end
  endfunction

  // ---------------------------------------------------------------- configuration
  // A percentage as the generator's 8-bit probability, x / 256
  function automatic int prob_of(int pct);
    return (pct * 256 / 100 > 255) ? 255 : pct * 256 / 100;
  endfunction

  task automatic configure();
    bit [31:0] data;
    bit [ 7:0] k_value;
    bit [ 7:0] m_value;
    sys.reg_expect(TgnSlave, TGN_ID, longint'(TGN_ID_VALUE), "apb", "traffic generator ID");
    sys.reg_expect(TckSlave, TCK_ID, longint'(TCK_ID_VALUE), "apb", "traffic checker ID");
    // frame start generator: the run's frame length, the fabric's launch point, every link
    // expected at the launch offset with no tolerance
    sys.configure_fsgen(FsgSlave, frame_len, 4'(FrontFsDelay), 8'(Launch));
    // checker: the fabric receiver offset and the patterns
    sys.reg_write(TckSlave, TCK_RX_OFFSET, RxOffset);
    for (int q = 0; q < Links; q++) begin
      sys.reg_write(TckSlave, link_addr(q, TCK_ACK_SEED), {1'b0, ack_seed[q]});
      sys.reg_write(TckSlave, link_addr(q, TCK_ACK_CFG), {
                    ack_p[q], 8'(ack_m[q]), 8'(ack_k[q]), 6'b0, 2'(ack_mode[q])});
      ack_pred[q].set(ack_mode[q], ack_k[q], ack_m[q], ack_p[q], ack_seed[q]);
    end
    // generator: fabric deployment and its link settings
    sys.reg_write(TgnSlave, TGN_DEPLOY, 32'h1);
    sys.reg_write(TgnSlave, TGN_TIMING, {16'b0, 8'(AckSample), 8'(Launch)});
    sys.reg_write(TgnSlave, TGN_FRAME_LEN, frame_len);
    sys.reg_write(TgnSlave, TGN_RETRY_LIMIT, retry_limit);
    // load: K of M frames, or random with the same mean
    case (load_pct)
      25: begin
        k_value = 1;
        m_value = 4;
      end
      50: begin
        k_value = 1;
        m_value = 2;
      end
      default: begin
        k_value = 1;
        m_value = 1;
      end
    endcase
    for (int s = 0; s < Links; s++) begin
      bit [31:0] ctrl;
      ctrl = '0;
      ctrl[0] = stream_on[s];
      ctrl[2:1] = 2'(stream_dest_mode[s]);
      ctrl[3] = stream_prio_random[s];
      ctrl[4] = stream_prio[s];
      ctrl[5] = load_random;
      ctrl[11:8] = 4'(stream_dest[s]);
      sys.reg_write(TgnSlave, stream_addr(s, TGN_S_MASK), {16'b0, stream_mask[s]});
      sys.reg_write(TgnSlave, stream_addr(s, TGN_S_LOAD), {
                    8'(prob_of(high_pct)), 8'(prob_of(load_pct)), m_value, k_value});
      sys.reg_write(TgnSlave, stream_addr(s, TGN_S_LIMIT), cells_per_stream);
      sys.reg_write(TgnSlave, stream_addr(s, TGN_S_SEED), $urandom_range(1, 32'h7FFF_FFFF));
      sys.reg_write(TgnSlave, stream_addr(s, TGN_S_CTRL), ctrl);
    end
    sys.reg_read(TgnSlave, TGN_STATUS, data);
    sys.check(data == 32'h0, "generator", $sformatf("STATUS %h after configuration", data));
  endtask

  // ---------------------------------------------------------------- faults
  task automatic wait_injector_quiet();
    while (!u_inj.quiet()) @(posedge clk);
  endtask

  task automatic inject_faults();
    int kinds[$];
    // two of each kind, in random order, on random links, a few frames apart
    for (int n = 0; n < 2; n++) kinds = {kinds, 0, 1, 2, 3, 4, 5};
    kinds.shuffle();
    wait_edges(8 * frame_len);
    foreach (kinds[i]) begin
      int link;
      int peer;
      int logged_before;
      link = $urandom_range(0, Links - 1);
      logged_before = u_inj.log_recs.size();
      case (kinds[i])
        0: begin
          u_inj.arm_corrupt(link, $urandom_range(1, 53), 8'(1 << $urandom_range(0, 7)), 1'b0);
          faults_crc++;
        end
        1: begin
          u_inj.arm_corrupt(link, $urandom_range(11, 52), 8'($urandom_range(1, 255)), 1'b1);
          faults_payload++;
        end
        2: begin
          // header octet 1, 3 or 4 (octet 2 holds the destination: kind 3)
          int header_idx[3] = '{1, 3, 4};
          u_inj.arm_corrupt(link, header_idx[$urandom_range(0, 2)], 8'($urandom_range(1, 255)),
                            1'b1);
          faults_header++;
        end
        3: begin
          // the first one to another back element (destination bit 2), the second at random
          u_inj.arm_corrupt(link, 2, (faults_dest == 0) ? 8'h40 : {4'($urandom_range(1, 15)), 4'h0},
                            1'b1);
          faults_dest++;
        end
        4: begin
          u_inj.arm_drop(link);
          faults_drop++;
        end
        default: begin
          peer = (link + $urandom_range(1, Links - 1)) % Links;
          u_inj.arm_misroute(link, peer);
          faults_swap++;
        end
      endcase
      $display("INFO edge %0d: fault kind %0d armed on link %0d", edge_no, kinds[i], link);
      while (u_inj.log_recs.size() == logged_before) @(posedge clk);
      wait_injector_quiet();
      // the flow's next cell shows the gap logged_before the next fault
      wait_edges(5 * frame_len);
    end
  endtask

  // ---------------------------------------------------------------- end of run: readback
  task automatic compare_generator();
    bit [31:0] data;
    bit [15:0] on_mask;
    on_mask = '0;
    for (int s = 0; s < Links; s++) on_mask[s] = stream_on[s];
    sys.reg_expect(TgnSlave, TGN_STREAM_DONE, longint'(on_mask), "generator", "STREAM_DONE");
    sys.reg_expect(TgnSlave, TGN_STREAM_ERR, 0, "generator", "STREAM_ERR");
    sys.reg_expect(TgnSlave, TGN_STREAM_BUSY, 0, "generator", "STREAM_BUSY");
    sys.reg_expect(TgnSlave, TGN_FRAME_COUNT, frames_seen, "generator", "FRAME_COUNT");
    sys.reg_read(TgnSlave, TGN_STATUS, data);
    sys.check(data[TgnStatusCfgErr] == 1'b0 && data[TgnStatusStreamErr] == 1'b0, "generator",
              $sformatf("STATUS %h", data));
    for (int s = 0; s < Links; s++) begin
      // every open cell is resolved: delivered, or dropped at the limit
      if (open_cell[s].valid && !open_cell[s].delivered) begin
        sys.check(retry_limit != 0, "generator", $sformatf(
                  "stream %0d: last cell never delivered", s));
        dropped[s]++;
        open_cell[s].valid = 0;
      end
      sys.reg_expect(TgnSlave, stream_addr(s, TGN_S_LAUNCHED), first_launches[s], "generator",
                     $sformatf("stream %0d S_LAUNCHED", s));
      sys.reg_expect(TgnSlave, stream_addr(s, TGN_S_DELIVERED), delivered[s], "generator",
                     $sformatf("stream %0d S_DELIVERED", s));
      // every retry result is followed by its resend once the run is over
      sys.reg_expect(TgnSlave, stream_addr(s, TGN_S_RETRIES), resends[s], "generator", $sformatf(
                     "stream %0d S_RETRIES", s));
      sys.reg_expect(TgnSlave, stream_addr(s, TGN_S_DROPS), dropped[s], "generator", $sformatf(
                     "stream %0d S_DROPS", s));
      sys.reg_read(TgnSlave, stream_addr(s, TGN_S_STATE), data);
      sys.check(data[2:0] == 3'b000, "generator", $sformatf(
                "stream %0d: S_STATE %h, cells still queued or in flight", s, data));
      sys.reg_read(TgnSlave, stream_addr(s, TGN_S_SKIPS), data);
      skips += longint'(data);
      sys.check(
          first_launches[s] == (stream_on[s] ? longint'(cells_per_stream) : 0), "generator",
          $sformatf(
          "stream %0d: %0d cells launched, the limit is %0d", s, first_launches[s], cells_per_stream
          ));
      sys.check(first_launches[s] == delivered[s] + dropped[s], "generator", $sformatf(
                "stream %0d: %0d launched, %0d delivered, %0d dropped",
                s,
                first_launches[s],
                delivered[s],
                dropped[s]
                ));
    end
  endtask

  task automatic compare_checker();
    bit [31:0] data;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [15:0] err_links;
    bit [31:0] status;
    longint total_good;
    longint total_delivered;
    longint values[$];
    err_links = '0;
    status = '0;
    total_good = 0;
    total_delivered = 0;
    for (int q = 0; q < Links; q++) begin
      sys.read_counters(TckSlave, link_addr(q, 12'h000), NumCounters, values);
      /*verilator unroll_disable*/
      for (int c = 0; c < NumCounters; c++) begin
        sys.expect_value(32'(values[c]), model.counts[q][c], "checker", $sformatf(
                         "link %0d %s", q, CounterName[c]));
        if (c != CntGood && c != CntNack && c != CntLost && model.counts[q][c] != 0) begin
          err_links[q] = 1'b1;
        end
      end
      total_good += model.counts[q][CntGood];
      if (model.counts[q][CntNack] != 0) status[TckStatusNack] = 1'b1;
      /*verilator unroll_disable*/
      for (int cls = 1; cls <= ClassStray; cls++)
      if (model.counts[q][ClassCounter[cls]] != 0) status[cls-1] = 1'b1;
      sys.reg_expect(TckSlave, link_addr(q, TCK_LAT_COUNT), model.lat_count[q], "checker",
                     $sformatf("link %0d LAT_COUNT", q));
      sys.reg_expect(TckSlave, link_addr(q, TCK_LAT_MIN), model.lat_min[q], "checker", $sformatf(
                     "link %0d LAT_MIN", q));
      sys.reg_expect(TckSlave, link_addr(q, TCK_LAT_MAX), model.lat_max[q], "checker", $sformatf(
                     "link %0d LAT_MAX", q));
      sys.reg_read(TckSlave, link_addr(q, TCK_LAT_SUM_LO), lo);
      sys.reg_read(TckSlave, link_addr(q, TCK_LAT_SUM_HI), hi);
      sys.check({hi, lo} == model.lat_sum[q], "checker", $sformatf(
                "link %0d LAT_SUM %0d, expected %0d", q, {hi, lo}, model.lat_sum[q]));
    end
    for (int s = 0; s < Links; s++) total_delivered += delivered[s];
    sys.reg_expect(TckSlave, TCK_ERR_LINKS, longint'(err_links), "checker", "ERR_LINKS");
    sys.reg_expect(TckSlave, TCK_STATUS, longint'(status), "checker", "STATUS");
    sys.reg_expect(TckSlave, TCK_FRAME_COUNT, frames_seen, "checker", "FRAME_COUNT");
    sys.reg_expect(TckSlave, TCK_FRAME_NUM, longint'(32'(frames_seen - 1)), "checker", "FRAME_NUM");
    // the first error record
    sys.reg_read(TckSlave, TCK_FE_INFO, data);
    if (!model.first.valid) begin
      sys.check(data == 32'h0, "checker", $sformatf("FE_INFO %h with no error", data));
    end else begin
      sys.check(
          data == {1'b1, 7'b0, 4'(model.first.src), 3'b0, model.first.negative, 4'b0, 4'(
            model.first.link), 4'b0, 4'(model.first.cls)},
          "checker", $sformatf(
          "FE_INFO %h: expected link %0d class %0d source %0d",
          data,
          model.first.link,
          model.first.cls,
          model.first.src
          ));
      sys.reg_expect(TckSlave, TCK_FE_HEADER, longint'(model.first.header), "checker", "FE_HEADER");
      sys.reg_expect(TckSlave, TCK_FE_SEQ, longint'({16'(model.first.expected), 16'(model.first.seq)
                     }), "checker", "FE_SEQ");
      sys.reg_expect(TckSlave, TCK_FE_FRAME, model.first.frame, "checker", "FE_FRAME");
    end
    // with nothing injected: no error of any class on any link, except the gaps that cells
    // dropped at the retry limit leave (at most one lost cell each), and every cell the
    // generator counted delivered was accepted
    if (u_inj.log_recs.size() == 0) begin
      longint total_drops;
      longint total_lost;
      longint other_errors;
      total_drops  = 0;
      total_lost   = 0;
      other_errors = 0;
      for (int s = 0; s < Links; s++) total_drops += dropped[s];
      /*verilator unroll_disable*/
      for (int q = 0; q < Links; q++) begin
        total_lost += model.counts[q][CntLost];
        /*verilator unroll_disable*/
        for (int c = CntTrunc; c < NumCounters; c++)
        if (c != CntGap && c != CntLost) other_errors += model.counts[q][c];
      end
      sys.check(
          other_errors == 0 && total_lost <= total_drops && (total_drops != 0 || err_links == '0),
          "checker", $sformatf(
          "errors on links %h with no fault injected (%0d lost for %0d dropped cells)",
          err_links,
          total_lost,
          total_drops
          ));
    end
    if (u_inj.log_recs.size() == 0)
      sys.check(total_good == total_delivered, "checker", $sformatf(
                "%0d cells accepted by the checker, %0d delivered by the generator",
                total_good,
                total_delivered
                ));
  endtask

  // Each injected fault reported as its class (traffic checker specification, "What each fault
  // looks like"), from the bench model's totals against the injector's log
  function automatic void check_fault_classes();
    longint total[NumCounters];
    foreach (total[c]) total[c] = 0;
    for (int q = 0; q < Links; q++)
    for (int c = 0; c < NumCounters; c++) total[c] += model.counts[q][c];
    sys.check(total[CntCrc] == faults_crc, "fault", $sformatf(
              "%0d CRC verdicts for %0d corrupted bytes", total[CntCrc], faults_crc));
    sys.check(total[CntPayload] == faults_payload, "fault", $sformatf(
              "%0d PAYLOAD verdicts for %0d payload bytes corrupted under a good CRC",
              total[CntPayload],
              faults_payload
              ));
    sys.check(total[CntHeader] == faults_header, "fault", $sformatf(
              "%0d HEADER verdicts for %0d header bytes corrupted under a good CRC",
              total[CntHeader],
              faults_header
              ));
    sys.check(
        total[CntMisroute] == faults_dest + faults_swap, "fault", $sformatf(
        "%0d MISROUTE verdicts for %0d misroutes", total[CntMisroute], faults_dest + faults_swap));
    sys.check(
        total[CntGap] == faults_drop + faults_dest + faults_swap && total[CntLost] == total[CntGap],
        "fault", $sformatf(
        "GAP %0d LOST %0d for %0d cells missing on their own link",
        total[CntGap],
        total[CntLost],
        faults_drop + faults_dest + faults_swap
        ));
    sys.check(
        total[CntTrunc] == 0 && total[CntDup] == 0 && total[CntOld] == 0 && total[CntStray] == 0,
        "fault", "a fault reported as a class it is not");
  endfunction

  task automatic compare_fsgen();
    sys.check_fsgen_arrivals(FsgSlave, arrivals);
    sys.metric("fsgen_links_with_expect_errors", longint'($countones(arrivals.expect_err)));
    sys.reg_expect(FsgSlave, FSG_FRAME_COUNT, frames_seen, "fsgen", "FRAME_COUNT");
  endtask

  // Latency against the bound of each flow, from the bench's own measurement at the fabric
  // outputs; at full load with every bound flow offered in every frame, the bound is reached
  function automatic void check_latency();
    longint reached;
    longint bounded;
    reached = 0;
    bounded = 0;
    for (int s = 0; s < Links; s++) begin
      /*verilator unroll_disable*/
      for (int q = 0; q < Links; q++) begin
        if (bound[s][q] == NoBound || flow_delivered[s][q] == 0) continue;
        bounded++;
        // a negative acknowledgement adds a frame per negative level met
        sys.check(flow_lat_max[s][q] <= bound[s][q] + longest_negative[q], "latency", $sformatf(
                  "flow %0d to %0d: latency %0d frames, the bound is %0d (+%0d negative frames)",
                  s,
                  q,
                  flow_lat_max[s][q],
                  bound[s][q],
                  longest_negative[q]
                  ));
        if (flow_lat_max[s][q] == bound[s][q] + longest_negative[q]) reached++;
        sys.metric($sformatf("flow_%0d_%0d_latency_max", s, q), flow_lat_max[s][q]);
        sys.metric($sformatf("flow_%0d_%0d_bound", s, q), bound[s][q] + longest_negative[q]);
      end
    end
    sys.metric("bounded_flows", bounded);
    // where every flow has a fixed destination, the bound is checked on some of them at least
    if (test_name inside {"perm", "latin", "prio"})
      sys.check(bounded > 0, "latency", "no flow was checked against the round-robin bound");
    sys.metric("bounded_flows_at_bound", reached);
    if (load_pct == 100 && !load_random && test_ack == "" && (test_name == "hotspot_front" ||
                                            test_name == "hotspot_back"))
      sys.check(
          reached == bounded && bounded > 0, "latency", $sformatf(
          "full load: %0d of %0d contending flows reached the round-robin bound", reached, bounded
          ));
  endfunction

  task automatic report();
    longint total_launch;
    longint total_resend;
    longint total_drop;
    longint total_delivered;
    longint worst;
    total_launch = 0;
    total_resend = 0;
    total_drop = 0;
    total_delivered = 0;
    worst = 0;
    for (int s = 0; s < Links; s++) begin
      total_launch += first_launches[s];
      total_resend += resends[s];
      total_drop += dropped[s];
      total_delivered += delivered[s];
    end
    for (int q = 0; q < Links; q++) if (model.lat_max[q] > worst) worst = model.lat_max[q];
    sys.metric("edges", edge_no);
    sys.metric("frames", frames_seen);
    sys.metric("cells_launched", total_launch);
    sys.metric("resends", total_resend);
    sys.metric("cells_delivered", total_delivered);
    sys.metric("cells_dropped", total_drop);
    sys.metric("latency_max_frames", worst);
    sys.metric("faults_injected", longint'(u_inj.log_recs.size()));
    sys.metric("due_cells_skipped", skips);
    sys.metric_text({"latency_low ", lat_prio[0].show()});
    sys.metric_text({"latency_high ", lat_prio[1].show()});
    for (int q = 0; q < Links; q++)
      sys.metric_text($sformatf(
                      "link_%0d good=%0d nack=%0d lat_max=%0d longest_negative=%0d",
                      q,
                      model.counts[q][CntGood],
                      model.counts[q][CntNack],
                      model.lat_max[q],
                      longest_negative[q]
                      ));
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    string problem;
    bit [31:0] data;
    bit [15:0] on_mask;
    longint deadline;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    sys.test_name = test_name;
    // APB wait states of each slave (their specifications, "Register access timing", "Access
    // timing")
    sys.set_slave(FsgSlave, "the frame start generator", 1);
    sys.set_slave(TgnSlave, "the traffic generator", 2);
    sys.set_slave(TckSlave, "the traffic checker", 2);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 100;
    load_random = $test$plusargs("load_random");
    if (!$value$plusargs("cells=%d", cells_per_stream)) cells_per_stream = 40;
    if (!$value$plusargs("high=%d", high_pct)) high_pct = 0;
    if (!$value$plusargs("retry=%d", retry_limit)) retry_limit = 0;
    if (!$value$plusargs("hot=%d", hot_dest)) hot_dest = 9;
    if (!$value$plusargs("frame_len=%d", frame_len)) frame_len = DefaultFrameLen;
    if (!$value$plusargs("ack=%s", ack_arg)) ack_arg = "";
    process::self().srandom(seed);
    problem = self_check();
    if (problem == "") problem = prbs_self_check();
    if (problem == "") problem = ack_self_check();
    if (problem != "") sys.finish_test(1'b0, {"bench computation: ", problem});
    model = new(Links);
    arrivals = new(Links, frame_len, Launch);
    lat_prio[0] = new();
    lat_prio[1] = new();
    /*verilator unroll_disable*/
    for (int k = 0; k < Links; k++) begin
      in_watch[k] = new();
      out_watch[k] = new(RxOffset);
      chk_watch[k] = new(RxOffset);
      ack_pred[k] = new();
      levels_checked[k] = 0;
      negative_run[k] = 0;
      longest_negative[k] = 0;
      open_cell[k].valid = 0;
      first_launches[k] = 0;
      resends[k] = 0;
      delivered[k] = 0;
      dropped[k] = 0;
      nacked_out[k] = 0;
      /*verilator unroll_disable*/
      for (int q = 0; q < Links; q++) begin
        flow_next[k][q] = 0;
        flow_lat_max[k][q] = 0;
        flow_delivered[k][q] = 0;
      end
    end
    plan_test();
    if (!(test_name inside {"uniform", "incr", "perm", "latin", "faults", "ack_km", "ack_random",
                            "hotspot_front", "hotspot_back", "hotspot_all", "prio"}))
      sys.finish_test(1'b0, $sformatf("unknown test %s", test_name));
    // a generous budget: every cell of the busiest output through one per frame, retries and
    // the acknowledgement patterns' negative frames included
    if (!$value$plusargs("max_edges=%d", edge_budget))
      edge_budget = longint'(cells_per_stream) * frame_len * (test_name == "hotspot_all" ? 64 : 24) +
          200_000;
    // reset released together for all blocks, at a falling edge
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_edges(4);
    configure();
    sys.reg_write(TgnSlave, TGN_CTRL, 32'h1);
    sys.reg_write(FsgSlave, FSG_CTRL, 32'h1 << FSG_CTRL_ENABLE);
    if (test_name == "faults") inject_faults();
    // until every enabled stream has finished its run
    on_mask = '0;
    for (int s = 0; s < Links; s++) on_mask[s] = stream_on[s];
    forever begin
      wait_edges(PollEdges);
      sys.reg_read(TgnSlave, TGN_STREAM_DONE, data);
      sys.check(data[31:16] == 16'h0, "generator", "STREAM_DONE: reserved bits set");
      if ((data[15:0] & on_mask) == on_mask) break;
    end
    // the last cells' commits, then stop the frames and let the last one close
    wait_edges(3 * frame_len);
    sys.reg_write(FsgSlave, FSG_CTRL, 32'h0);
    deadline = edge_no + 4 * frame_len;
    while (edge_no < deadline) @(posedge clk);
    compare_generator();
    compare_checker();
    compare_fsgen();
    check_latency();
    if (test_name == "faults") check_fault_classes();
    // no interrupt was enabled
    sys.check_no_irq();
    report();
    /*verilator unroll_disable*/
    for (int q = 0; q < Links; q++)
    sys.check(!chk_watch[q].in_cell && !out_watch[q].in_cell, "bench",
              "a cell still open at the end");
    sys.finish_run();
  end

endmodule
