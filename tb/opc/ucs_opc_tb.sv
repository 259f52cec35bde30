// Block bench of the output port controller ucs_opc: a link-side driver of well-formed,
// corrupted, truncated and stray traffic, a UTOPIA PHY model with programmable back-pressure
// on line_clk, and an APB master; the model checks ack_from_output, irq, pready and every
// register read, and the cells on UTOPIA against the accepted cells in order, also through
// resets of one domain alone at any phase and pulses that end an APB transfer between two
// edges; counter flops are deposited near saturation.
module ucs_opc_tb;
  import ucs_lnk_tx_model_pkg::*;
  import ucs_lnk_rx_model_pkg::*;
  import ucs_lnk_rx_stim_pkg::*;
  import ucs_opc_model_pkg::*;

  parameter int QUEUE_SLOTS = 16;

  localparam int ClkHalfPs = 1000;  // clk at 500 MHz
  localparam int MaxPrinted = 10;
  localparam int ResetClkEdges = 6;
  localparam int DefaultFrames = 300;
  // When the reader frees a cell's slot (its read of RAM word 12; OPC specification, "When a
  // slot is freed"): with the FIFO full, at clk edge C1 + 3, or C1 + 4 when a link write takes
  // that edge, C1 the first clk edge after the line edge that loads octet 32 (one line period
  // before the PHY takes it). The bench counts a free as possible from that line edge on (the
  // PHY taking octet 31) and as certain from C1 + 4.
  localparam int OctetMaybeFreed = 31;
  localparam int OctetWord7 = 32;
  localparam int SureAfterC1 = 4;
  localparam int HistDepth = 8;

  logic clk = 1'b0;
  logic line_clk = 1'b0;
  // both resets fall at 1 ps: an asynchronous assert before the first edges; the bench also
  // samples rst_n at clk edges for the model
  // verilator lint_off SYNCASYNCNET
  logic rst_n = 1'b1;
  // verilator lint_on SYNCASYNCNET
  logic line_rst_n = 1'b1;
  logic frame_start = 1'b0;
  logic [7:0] data_in = 8'h00;
  wire ack_from_output, irq, utx_soc, utx_enb_n, utx_clav;
  // line_rst_n is the PHY's reset too: the PHY model sees it at its next edge even when a short
  // pulse ends before that edge, and discards the partial cell as a PHY does
  bit line_rst_stretch = 0;
  wire phy_rst_n = line_rst_n && !line_rst_stretch;
  wire [7:0] utx_data;

  ucs_apb_if apb (.pclk(clk));
  // Register accesses go through a virtual interface handle: Verilator then builds the APB
  // master's transfer task once, instead of inlining it at every access of the test program.
  virtual ucs_apb_if apb_handle = apb;

  ucs_opc #(
      .QUEUE_SLOTS(QUEUE_SLOTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .ack_from_output(ack_from_output),
      .psel           (apb.psel),
      .penable        (apb.penable),
      .pwrite         (apb.pwrite),
      .paddr          (apb.paddr),
      .pwdata         (apb.pwdata),
      .prdata         (apb.prdata),
      .pready         (apb.pready),
      .pslverr        (apb.pslverr),
      .irq            (irq),
      .line_clk       (line_clk),
      .line_rst_n     (line_rst_n),
      .utx_data       (utx_data),
      .utx_soc        (utx_soc),
      .utx_enb_n      (utx_enb_n),
      .utx_clav       (utx_clav)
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
      .NAME("phy")
  ) phy (
      .tx_clk  (line_clk),
      .tx_rst_n(phy_rst_n),
      .tx_data (utx_data),
      .tx_soc  (utx_soc),
      .tx_enb_n(utx_enb_n),
      .tx_clav (utx_clav)
  );

  // ---------------------------------------------------------------- clocks
  // line_clk: a period that is a multiple of 4 ps and an odd phase, so that no line edge
  // ever coincides with a clk edge
  int line_half_ps = 5000;
  int line_phase_ps = 1;
  initial begin
    forever #(ClkHalfPs * 1ps) clk = ~clk;
  end
  initial begin
    int value;
    if ($value$plusargs("line_period=%d", value)) line_half_ps = (value / 4) * 2;
    if ($value$plusargs("seed=%d", value)) line_phase_ps = 2 * (((value * 7919) % 997) + 1) + 1;
    if (line_half_ps < 2 * ClkHalfPs) line_half_ps = 2 * ClkHalfPs;
    // the delays come from plusargs, known only at run time
    // verilator lint_off ZERODLY
    #(line_phase_ps * 1ps);
    forever #(line_half_ps * 1ps) line_clk = ~line_clk;
    // verilator lint_on ZERODLY
  end

  // ---------------------------------------------------------------- reporting
  string test_name = "";
  int errors = 0;
  string first_error = "";
  // The count and the message are kept by a function that reaches only its arguments, so that
  // it is built once as a call: fail itself is inlined at each of its hundreds of call sites.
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

  // ---------------------------------------------------------------- state
  opc_model model = new(QUEUE_SLOTS);
  lnk_link_stim stim = new();
  longint edge_no = 0;
  realtime clk_edge_time[longint];
  // inputs as the design sampled them at the last rising edge
  bit s_rst_n, s_fs, s_psel, s_penable, s_pwrite;
  logic [7:0] s_data;
  logic [11:0] s_paddr;
  logic [31:0] s_pwdata;
  // line monitor: octet times of each cell since the last clk reset
  int mon_octet;
  longint mon_edge_no = 0;  // line edges since time zero, numbered as the PHY model does
  bit mon_real = 0;  // the cell on the line is sent from the queue, not completed with 0x00
  logic [7:0] mon_bytes[AtmCellBytes];  // its octets so far
  // free bounds of the reader (cells possibly and certainly freed, by time) and the octet-53
  // times of the cells sent; entries that have passed are only counted
  realtime oct_maybe_t[$], oct_sure_t[$], oct_last_t[$], soc_t[$];
  int maybe_passed = 0, sure_passed = 0, lasts_total = 0;
  realtime last_maybe_t;  // the possible free of the last cell that reached it
  bit clav_at_52[$];  // TxClav at the edge of octet 52 of each cell
  longint clav_low_count = 0;  // line edges with TxClav low so far
  longint commit_clav_lows[$], soc_clav_lows[$];
  // per accepted cell since the last reset of both domains: commit time, and whether it met
  // an empty queue, an idle line and TxClav high (the latency of the specification applies)
  realtime commit_t[$];
  bit commit_alone[$];
  int line_cell_no = 0;  // cells taken from the PHY since that reset
  int latency_checked = 0, back_to_back_checked = 0;
  int cells_on_line;
  // scoreboard
  int cells_checked = 0, cells_lost_reset = 0, reads_checked = 0, range_reads = 0;
  // Single-domain resets (specification, "Reset"). A reset may fall at any time and last less
  // than a clock period: the bench notes each fall. A line reset cuts the cell on the line,
  // which is kept (sent again) or lost by the number of octets delivered before the fall, or
  // either in a window between; a clk reset completes the cell on the line with 0x00 octets.
  localparam int CutKeptMax = 29;  // low at a line edge at or before s + 29: kept
  localparam int CutLostMin = 34;  // high at every line edge up to s + 33: lost
  realtime rst_fall_t = -1.0;
  bit line_fall_pending = 0;  // line_rst_n fell since the last line edge
  bit either_pending = 0;  // expected_cells[0] was cut in the window: kept or lost, unknown
  realtime either_maybe_t;  // the free bound entry that the outcome settles
  bit completion_pending = 0;  // a cell is being completed with 0x00 after a clk reset
  atm_cell_t completion_cell;
  longint completion_soc_edge;
  int expected_hec_errors = 0;
  int cut_kept = 0, cut_lost = 0, cut_either = 0, either_kept = 0, either_lost = 0;
  int either_by_bound = 0;
  int cut_idle = 0, completions_checked = 0, completion_zeros = 0, cut_completions = 0;
  int cells_lost_line = 0;  // cells lost by line resets since the last clk reset
  // The first stored cell after a line reset alone: the reader's first read at e, the second
  // clk edge after xrst_clk_n rises at the (2S + 1)-th clk edge after line_rst_n rises (one edge
  // later if a link write takes e); its first FIFO word at e + 3; octet 1 at max(R1, X) + 4, R1
  // the first line edge after that word, X the (S + 2)-th line edge after xrst_clk_n rises;
  // TxClav high at max(R1, X) + 2 (specification, "line_rst_n alone" and "The crossing reset").
  localparam int SyncStages = 2;
  localparam int XrstClkEdges = 2 * SyncStages + 1;
  localparam int RestartReadEdges = 2;
  localparam int ReadToFifoEdges = 3;
  localparam int XrstLineEdges = SyncStages + 2;
  localparam int FifoToOctet1 = 4;
  localparam int ClavBeforeOctet1 = 2;
  bit restart_pending = 0;
  realtime crossing_ready_t = 0.0;  // the reader and the FIFO's read side run again from here
  realtime restart_early_t, restart_late_t;
  int restart_checked = 0, restart_skipped = 0;
  realtime clav_hist_t[$];
  bit clav_hist_v[$];
  bit timing_on = 1;  // the latency checks pair commits and cells since a quiet point
  int lasts_at_resync = 0;  // cells completed on the line before that point
  int timing_resyncs = 0;
  longint edges_compared = 0;
  int seed, frames_wanted, edge_budget;
  bit model_on = 0;
  // cover counts of the bench
  int cov_pslverr = 0, cov_irq = 0, cov_w1c = 0, cov_clear = 0, cov_clk_reset = 0;
  int cov_line_reset = 0, cov_both_reset = 0, cov_disabled_take = 0, cov_backpressure = 0;
  int wait_state_errors = 0, cov_offset_changes = 0;

  // ---------------------------------------------------------------- sampling and line monitor
  initial begin
    forever begin
      @(posedge clk);
      sample_inputs();
    end
  end

  function automatic void sample_inputs();
    s_rst_n = rst_n;
    s_fs = frame_start;
    s_data = data_in;
    s_psel = apb.psel;
    s_penable = apb.penable;
    s_pwrite = apb.pwrite;
    s_paddr = apb.paddr;
    s_pwdata = apb.pwdata;
    clk_edge_time[edge_no+1] = $realtime;
  endfunction

  initial begin
    forever begin
      @(posedge line_clk);
      monitor_line();
    end
  end

  function automatic void monitor_line();
    mon_edge_no++;
    if (utx_clav !== 1'b1) clav_low_count++;
    clav_hist_t.push_back($realtime);
    clav_hist_v.push_back(utx_clav === 1'b1);
    if (clav_hist_t.size() > 64) begin
      clav_hist_t.delete(0);
      clav_hist_v.delete(0);
    end
    if (!line_rst_n || line_fall_pending) begin
      // the pins are idle while line_rst_n is low (specification, "What each reset clears")
      if (!line_rst_n && (utx_enb_n !== 1'b1 || utx_soc !== 1'b0 || utx_data !== 8'h00))
        fail($sformatf(
             "line at %0t: line_rst_n low, TxEnb* %b TxSOC %b TxData %h",
             $realtime,
             utx_enb_n,
             utx_soc,
             utx_data
             ));
      line_fall_pending = 0;
      mon_octet = 0;
      mon_real = 0;
    end else if (utx_enb_n === 1'b1) begin
      // idle bus: TxData 0x00 and TxSOC 0 (specification, UTOPIA choice U5)
      if (utx_data !== 8'h00 || utx_soc !== 1'b0)
        fail($sformatf("line at %0t: idle bus with TxData %h TxSOC %b", $realtime, utx_data, utx_soc
             ));
    end else if (utx_enb_n === 1'b0) begin
      if (utx_soc === 1'b1) begin
        mon_octet = 1;
        mon_real  = !(completion_pending && completion_soc_edge == mon_edge_no);
      end else begin
        mon_octet++;
      end
      if (mon_octet >= 1 && mon_octet <= AtmCellBytes) mon_bytes[mon_octet-1] = utx_data;
      if (mon_real) begin
        if (mon_octet == 1) begin
          soc_t.push_back($realtime);
          soc_clav_lows.push_back(clav_low_count);
          if (restart_pending) check_restart();
        end
        if (mon_octet == 52) clav_at_52.push_back(utx_clav === 1'b1);
        if (mon_octet == OctetMaybeFreed) begin
          oct_maybe_t.push_back($realtime);
          last_maybe_t = $realtime;
        end
        if (mon_octet == OctetWord7) oct_sure_t.push_back(sure_free_time($realtime));
        if (mon_octet == AtmCellBytes) begin
          oct_last_t.push_back($realtime);
          lasts_total++;
          cells_on_line++;
        end
      end
    end
  endfunction

  // C1 + 4 for octet 32 taken by the PHY at t: the load edge is one line period earlier, clk
  // rises at odd multiples of the half period, and no line edge meets a clk edge.
  function automatic realtime sure_free_time(realtime t);
    realtime clk_period = realtime'(2 * ClkHalfPs) * 1ps;
    realtime load_t = t - realtime'(2 * line_half_ps) * 1ps;
    realtime c1_t = realtime'(ClkHalfPs) * 1ps +
        realtime'(longint'((load_t - realtime'(ClkHalfPs) * 1ps) / clk_period)) * clk_period;
    while (c1_t <= load_t) c1_t += clk_period;
    return c1_t + realtime'(SureAfterC1) * clk_period;
  endfunction

  // Entries of times at or before limit, counted into passed and removed.
  function automatic int count_upto(ref realtime times[$], ref int passed, input realtime limit);
    int k = 0;
    while (k < times.size()) begin
      if (times[k] <= limit) begin
        passed++;
        times.delete(k);
      end else begin
        k++;
      end
    end
    return passed;
  endfunction

  // Cells whose octet 53 the clk side counts at edge e: that line edge in [t(e-3), t(e-2)).
  function automatic int tx_counted_at(longint e);
    int n = 0;
    if (!clk_edge_time.exists(e - 3) || !clk_edge_time.exists(e - 2)) return 0;
    while (oct_last_t.size() != 0 && oct_last_t[0] < clk_edge_time[e-3]) oct_last_t.delete(0);
    foreach (oct_last_t[k])
    if (oct_last_t[k] >= clk_edge_time[e-3] && oct_last_t[k] < clk_edge_time[e-2]) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------- restart after a line reset
  // The n-th rising clk edge after t (clk rises at odd multiples of its half period).
  function automatic realtime clk_edge_after(realtime t, int n);
    /*verilator no_inline_task*/  // it reaches only its arguments: one call, not a copy per site
    realtime period = realtime'(2 * ClkHalfPs) * 1ps;
    realtime edge_t = realtime'(ClkHalfPs) * 1ps +
        realtime'(longint'((t - realtime'(ClkHalfPs) * 1ps) / period)) * period;
    while (edge_t <= t) edge_t += period;
    return edge_t + realtime'(n - 1) * period;
  endfunction

  function automatic realtime line_edges_after(realtime t, int n);
    return line_edge_after(t) + realtime'(n - 1) * realtime'(2 * line_half_ps) * 1ps;
  endfunction

  // line_rst_n rises now: where octet 1 of the first stored cell must be.
  function automatic void on_line_reset_rise();
    realtime xrst_clk_t = clk_edge_after($realtime, XrstClkEdges);
    realtime read_t = clk_edge_after(xrst_clk_t, RestartReadEdges);
    realtime x_t = line_edges_after(xrst_clk_t, XrstLineEdges);
    realtime period = realtime'(2 * line_half_ps) * 1ps;
    realtime r1_early = line_edge_after(clk_edge_after(read_t, ReadToFifoEdges));
    realtime r1_late = line_edge_after(clk_edge_after(read_t, ReadToFifoEdges + 1));
    // only with a cell surely stored, and rst_n high since the fall
    restart_pending = rst_n === 1'b1 &&
        model.expected_cells.size() > (either_pending ? 1 : 0) && !completion_pending;
    restart_early_t = (r1_early > x_t ? r1_early : x_t) + realtime'(FifoToOctet1) * period;
    note_crossing_ready(read_t, x_t);
    restart_late_t = (r1_late > x_t ? r1_late : x_t) + realtime'(FifoToOctet1) * period;
  endfunction

  function automatic bit clav_high_at(realtime t);
    foreach (clav_hist_t[k]) if (clav_hist_t[k] == t) return clav_hist_v[k];
    return 0;
  endfunction

  function automatic void check_restart();
    realtime period = realtime'(2 * line_half_ps) * 1ps;
    bit clav_ok = 1;
    restart_pending = 0;
    if ($realtime < restart_early_t) begin
      fail($sformatf(
           "line: octet 1 after a line reset at %0t, before the restart allows (%0t)",
           $realtime,
           restart_early_t
           ));
      return;
    end
    for (realtime t = restart_early_t; t <= restart_late_t; t += period)
    if (!clav_high_at(t - realtime'(ClavBeforeOctet1) * period)) clav_ok = 0;
    if (!clav_ok) begin
      restart_skipped++;
      return;
    end
    restart_checked++;
    if ($realtime != restart_early_t && $realtime != restart_late_t)
      fail($sformatf(
           "line: octet 1 of the first stored cell after a line reset at %0t, expected at %0t or %0t",
           $realtime,
           restart_early_t,
           restart_late_t
           ));
  endfunction

  function automatic void note_crossing_ready(realtime read_t, realtime x_t);
    realtime ready_t = read_t > x_t ? read_t : x_t;
    if (ready_t > crossing_ready_t) crossing_ready_t = ready_t;
  endfunction

  // rst_n rises now: xrst_clk_n rises at the (S + 1)-th clk edge after it (line_rst_n high),
  // the reader runs from the second edge after that, the FIFO's read side from X.
  task automatic rise_clk_reset();
    realtime xrst_clk_t;
    rst_n = 1'b1;
    xrst_clk_t = clk_edge_after($realtime, SyncStages + 1);
    note_crossing_ready(clk_edge_after(xrst_clk_t, RestartReadEdges), line_edges_after(
                        xrst_clk_t, XrstLineEdges));
  endtask

  task automatic rise_line_reset();
    line_rst_n = 1'b1;
    on_line_reset_rise();
  endtask

  // ---------------------------------------------------------------- UTOPIA timing
  // Specification, "Latencies a bench may rely on": with an empty queue, an idle reader and
  // line side and TxClav high, octet 1 is on the bus at line edge R1 + 4, R1 the first line
  // edge after clk edge c + 59 (the commit at c + 55, plus four). A cell whose first word is
  // ready follows the previous one at s + 53 when TxClav was high at octet 52.
  function automatic realtime line_edge_after(realtime t);
    return line_edge_of(t, line_half_ps, line_phase_ps);
  endfunction
  function automatic realtime line_edge_of(realtime t, int half_ps, int phase_ps);
    /*verilator no_inline_task*/  // it reaches only its arguments: one call, not a copy per site
    realtime period = realtime'(2 * half_ps) * 1ps;
    realtime first = realtime'(phase_ps + half_ps) * 1ps;  // first rising edge
    longint  k = longint'((t - first) / period);
    realtime edge_t = first + realtime'(k) * period;
    while (edge_t <= t) edge_t += period;
    return edge_t;
  endfunction

  function automatic void check_line_timing();
    realtime period = realtime'(2 * line_half_ps) * 1ps;
    realtime expect_t;
    int n = line_cell_no;
    if (!timing_on) return;
    line_cell_no++;
    if (n >= commit_t.size() || n >= soc_t.size()) return;
    // TxClav high from the commit to octet 1 (the PHY's view at R1 + 2 included)
    if (commit_alone[n] && commit_clav_lows[n] == soc_clav_lows[n]) begin
      expect_t = line_edge_after(commit_t[n] + realtime'(4 * 2 * ClkHalfPs) * 1ps) + 4 * period;
      latency_checked++;
      if (soc_t[n] != expect_t)
        fail($sformatf(
             "cell %0d committed at %0t: octet 1 at %0t, expected at %0t (R1 + 4)",
             n,
             commit_t[n],
             soc_t[n],
             expect_t
             ));
    end else if (n > 0 && n - 1 < clav_at_52.size() && clav_at_52[n-1] && commit_t[n] < soc_t[n-1]) begin
      expect_t = soc_t[n-1] + 53 * period;
      back_to_back_checked++;
      if (soc_t[n] != expect_t)
        fail($sformatf(
             "cell %0d: octet 1 at %0t, expected back to back at %0t", n, soc_t[n], expect_t));
    end
  endfunction

  // ---------------------------------------------------------------- UTOPIA scoreboard
  function automatic bit same_prefix(logic [7:0] got[AtmCellBytes], atm_cell_t want, int octets);
    /*verilator no_inline_task*/  // it reaches only its arguments: one call, not a copy per site
    for (int k = 0; k < octets; k++) if (got[k] !== want[k]) return 0;
    return 1;
  endfunction

  // The cut cell of a line reset in the window was kept if the line now carries it again,
  // lost if it carries the next one. Returns 0 while the octets cannot tell them apart.
  function automatic bit settle_either(logic [7:0] got[AtmCellBytes], int octets);
    bit is_kept = same_prefix(got, model.expected_cells[0], octets);
    bit is_next = model.expected_cells.size() > 1 && same_prefix(
        got, model.expected_cells[1], octets
    );
    if (is_kept == is_next) return 0;
    either_pending = 0;
    if (is_kept) begin
      // its slot was not freed: the bound entry of the cut copy goes
      bit found = 0;
      foreach (oct_maybe_t[k]) begin
        if (!found && oct_maybe_t[k] == either_maybe_t) begin
          oct_maybe_t.delete(k);
          found = 1;
        end
      end
      if (!found) maybe_passed--;
      either_kept++;
    end else begin
      // freed before the reader stopped
      oct_sure_t.push_back($realtime);
      model.expected_cells.delete(0);
      cells_lost_line++;
      either_lost++;
    end
    return 1;
  endfunction

  function automatic void check_completion(logic [7:0] got[AtmCellBytes]);
    completion_pending = 0;
    completions_checked++;
    if (hec_by_division(
            {completion_cell[0], completion_cell[1], completion_cell[2], completion_cell[3]}
        ) !== completion_cell[4])
      expected_hec_errors++;
    for (int k = 0; k < AtmCellBytes; k++) begin
      if (got[k] !== completion_cell[k]) begin
        fail($sformatf(
             "line: the cell completed after a clk reset has octet %0d %h, expected %h",
             k + 1,
             got[k],
             completion_cell[k]
             ));
        break;
      end
    end
  endfunction

  function automatic void check_line_cells();
    logic [7:0] got[AtmCellBytes];
    longint soc_edge;
    atm_cell_t want;
    while (phy.pop_cell(
        got, soc_edge
    )) begin
      if (completion_pending && soc_edge == completion_soc_edge) begin
        check_completion(got);
        continue;
      end
      if (model.expected_cells.size() == 0) begin
        fail($sformatf(
             "line edge %0d: a cell on UTOPIA that was not accepted (header %h%h%h%h)",
             soc_edge,
             got[0],
             got[1],
             got[2],
             got[3]
             ));
        continue;
      end
      if (either_pending && !settle_either(got, AtmCellBytes)) either_pending = 0;
      if (model.expected_cells.size() == 0) begin
        fail($sformatf("line edge %0d: a cell on UTOPIA after the last accepted was lost", soc_edge
             ));
        continue;
      end
      want = model.expected_cells[0];
      model.expected_cells.delete(0);
      check_line_timing();
      for (int k = 0; k < AtmCellBytes; k++) begin
        if (got[k] !== want[k]) begin
          fail($sformatf(
               "line edge %0d: cell %0d octet %0d is %h, expected %h",
               soc_edge,
               cells_checked,
               k + 1,
               got[k],
               want[k]
               ));
          break;
        end
      end
      cells_checked++;
    end
    if (phy.protocol_errors != 0) fail($sformatf("UTOPIA protocol: %s", phy.first_error));
    if (phy.hec_errors != expected_hec_errors)
      fail($sformatf(
           "UTOPIA: %0d cells with a wrong HEC, %0d expected (completed cells)",
           phy.hec_errors,
           expected_hec_errors
           ));
  endfunction

  // ---------------------------------------------------------------- edge step and compare
  function automatic void compare_outputs();
    edges_compared++;
    if (ack_from_output !== model.rx.out.ack_from_output)
      fail($sformatf(
           "edge %0d: ack_from_output %b, model %b%s",
           edge_no,
           ack_from_output,
           model.rx.out.ack_from_output,
           model.last_ack_ambiguous ? " (ambiguous)" : ""
           ));
    if (irq !== model.irq) fail($sformatf("edge %0d: irq %b, model %b", edge_no, irq, model.irq));
    if (apb.pready !== model.pready)
      fail($sformatf("edge %0d: pready %b, model %b", edge_no, apb.pready, model.pready));
    // the completing edge is next: PRDATA and PSLVERR are on the pins now
    if (model.pready && apb.pready === 1'b1) begin
      if (apb.pslverr !== model.rd_err)
        fail($sformatf(
             "edge %0d: pslverr %b at 0x%03h, model %b",
             edge_no + 1,
             apb.pslverr,
             apb.paddr,
             model.rd_err
             ));
      if (model.rd_err) cov_pslverr++;
      if (!apb.pwrite && !model.rd_err) begin
        bit in_range = apb.prdata === model.rd_snapshot.value;
        if (model.rd_snapshot.is_range) begin
          // FILL and HWM are ranges in bits 7:0; the other bits are exact
          in_range = ((apb.prdata ^ model.rd_snapshot.value) & 32'hFFFF_FF00) == 0 &&
              apb.prdata[7:0] >= model.rd_snapshot.value[7:0] &&
              apb.prdata[7:0] <= model.rd_snapshot.hi[7:0];
          range_reads++;
        end
        if (!in_range) begin
          // a counter that should be saturated names the rule it breaks
          string rule = "";
          if (model.rd_snapshot.value == CounterMax) rule = "saturation: ";
          fail($sformatf(
               "%sedge %0d: read 0x%03h = %h, model %h .. %h",
               rule,
               edge_no + 1,
               apb.paddr,
               apb.prdata,
               model.rd_snapshot.value,
               model.rd_snapshot.hi
               ));
        end
        reads_checked++;
      end
    end
    if (irq === 1'b1) cov_irq++;
  endfunction

  function automatic void edge_step();
    int sure, maybe, accepted_before, queue_before;
    realtime now = $realtime;
    bit fell_before, fell_after;
    edge_no++;
    // a fall of rst_n before this edge whose pulse ended before it: the flops were cleared and
    // this edge acts on them normally; a fall after this edge clears what it computed
    fell_before = rst_fall_t < clk_edge_time[edge_no] &&
        (!clk_edge_time.exists(edge_no - 1) || rst_fall_t > clk_edge_time[edge_no-1]);
    fell_after = rst_fall_t > clk_edge_time[edge_no];
    sure = count_upto(oct_sure_t, sure_passed, now);
    maybe = count_upto(oct_maybe_t, maybe_passed, now);
    if (maybe > model.accepted_total) maybe = model.accepted_total;
    if (sure > maybe) sure = maybe;
    if (model.rx_pins.ack_take && !model.ctrl[0]) cov_disabled_take++;
    accepted_before = model.accepted_total;
    queue_before = model.expected_cells.size();
    if (fell_before && s_rst_n) model.reset_state();
    model.step(s_rst_n, s_fs, s_data, s_psel, s_penable, s_pwrite, s_paddr, s_pwdata, sure, maybe,
               tx_counted_at(edge_no), ack_from_output);
    if (fell_after) model.reset_state();
    if (model.accepted_total > accepted_before && timing_on) begin
      realtime t_commit = clk_edge_time[edge_no];
      bit line_idle = (mon_octet == 0 || mon_octet == AtmCellBytes) &&
          lasts_total - lasts_at_resync == soc_t.size();
      commit_t.push_back(t_commit);
      commit_alone.push_back(queue_before == 0 && phy.cells_waiting() == 0 && line_idle);
      commit_clav_lows.push_back(clav_low_count);
    end
    if (model_on) compare_outputs();
    check_line_cells();
    resync_timing();
    if (clk_edge_time.exists(edge_no - longint'(HistDepth)))
      clk_edge_time.delete(edge_no - longint'(HistDepth));
  endfunction

  // After a single-domain reset the latency checks pair accepted cells with cells on the line
  // again from the first point at which no cell is stored, in flight or on the line.
  function automatic void resync_timing();
    if (timing_on || model.expected_cells.size() != 0 || either_pending || completion_pending)
      return;
    if (phy.cells_waiting() != 0 || !line_rst_n || line_fall_pending || !rst_n) return;
    if ($realtime < crossing_ready_t) return;
    if (!(mon_octet == 0 || mon_octet == AtmCellBytes) || utx_enb_n !== 1'b1) return;
    commit_t.delete();
    commit_alone.delete();
    commit_clav_lows.delete();
    soc_t.delete();
    soc_clav_lows.delete();
    clav_at_52.delete();
    lasts_at_resync = lasts_total;
    line_cell_no = 0;
    timing_on = 1;
    timing_resyncs++;
  endfunction

  // ---------------------------------------------------------------- resets
  // A time for a reset edge that no clk edge (multiples of 1,000 ps) and no line edge (odd ps)
  // meets: an even time somewhere in the next span ps.
  task automatic delay_random_ps(int span);
    longint now_ps;
    // the delay is drawn at run time and is at least 2 ps
    // verilator lint_off ZERODLY
    #(2 * $urandom_range(1, span / 2) * 1ps);
    // verilator lint_on ZERODLY
    now_ps = longint'($realtime / 1ps);
    if (now_ps % 2 != 0) begin
      #1ps;
      now_ps++;
    end
    if (now_ps % 1000 == 0) #2ps;
  endtask

  // line_rst_n falls now: the cell on the line, if any, is cut (specification, "line_rst_n
  // alone: a PHY reset"). d octets were delivered: kept for d <= 29, lost for d >= 34, either
  // between, settled by what the line carries next.
  function automatic void on_line_reset_fall();
    int d = mon_octet;
    bit on_line = line_rst_n === 1'b1 && !line_fall_pending && d >= 1 && d < AtmCellBytes;
    check_line_cells();  // a cell whose octet 53 the PHY took at the last edge is complete
    line_fall_pending = 1;
    timing_on = 0;
    restart_pending = 0;
    cov_line_reset++;
    if (completion_pending) begin
      // the cell being completed after a clk reset, or about to start with its octet 1 on the
      // pins, is cut: the PHY discards it with its own reset
      cut_completions++;
      completion_pending = 0;
    end
    if (!on_line) begin
      cut_idle++;
      return;
    end
    if (!mon_real) return;
    if (model.expected_cells.size() == 0) begin
      fail("line reset: a cell on the line that was not accepted");
      return;
    end
    if (either_pending && !settle_either(mon_bytes, d) && d > CutKeptMax)
      fail($sformatf("line reset: cut after %0d octets, and the cut cell is unknown", d));
    if (d <= CutKeptMax) begin
      cut_kept++;
    end else if (d >= CutLostMin) begin
      model.expected_cells.delete(0);
      cells_lost_line++;
      cut_lost++;
    end else begin
      cut_either++;
      either_pending = 1;
      if (d < OctetMaybeFreed) oct_maybe_t.push_back($realtime);
      either_maybe_t = d < OctetMaybeFreed ? $realtime : last_maybe_t;
      // octet 32 taken: the bound that says freed by C1 + 4 is not yet sure
      if (d >= OctetWord7 && oct_sure_t.size() != 0 && oct_sure_t[$] > $realtime)
        void'(oct_sure_t.pop_back());
      else if (d >= OctetWord7) settle_lost_by_bound();
    end
  endfunction

  // The cut cell's slot was certainly freed before line_rst_n fell (section "When a slot is
  // freed"): it is lost, although the reset fell in the window.
  function automatic void settle_lost_by_bound();
    either_pending = 0;
    either_by_bound++;
    model.expected_cells.delete(0);
    cells_lost_line++;
    either_lost++;
  endfunction

  // rst_n falls now: the queue is emptied, and a cell on the line is completed with 0x00 from
  // the octet after the one that the next line edge R1 takes (specification, "rst_n alone: a
  // switch-side reset").
  function automatic void on_clk_reset_fall();
    bit in_cell;
    int real_octets;
    check_line_cells();
    rst_fall_t = $realtime;
    timing_on = 0;
    restart_pending = 0;
    cov_clk_reset++;
    in_cell = line_rst_n === 1'b1 && !line_fall_pending && utx_enb_n === 1'b0 &&
        (utx_soc === 1'b1 || mon_real);
    if (in_cell && !completion_pending) begin
      logic [7:0] seen[AtmCellBytes];
      real_octets = utx_soc === 1'b1 ? 1 : mon_octet + 1;
      foreach (seen[k]) seen[k] = mon_bytes[k];
      seen[real_octets-1] = utx_data;
      completion_soc_edge = mon_edge_no - longint'(real_octets) + 2;
      if (either_pending) void'(settle_either(seen, real_octets));
      if (model.expected_cells.size() == 0) begin
        fail("clk reset: a cell on the line that was not accepted");
      end else begin
        completion_cell = model.expected_cells[0];
        for (int k = real_octets; k < AtmCellBytes; k++) completion_cell[k] = 8'h00;
        if (real_octets < AtmCellBytes) completion_zeros++;
        completion_pending = 1;
      end
      mon_real = 0;
    end
    either_pending = 0;
    cells_lost_reset += model.expected_cells.size();
    model.expected_cells.delete();
    flush_after_reset();
  endfunction

  function automatic void flush_after_reset();
    oct_maybe_t.delete();
    oct_sure_t.delete();
    oct_last_t.delete();
    maybe_passed = 0;
    sure_passed  = 0;
    lasts_total  = 0;
    soc_t.delete();
    soc_clav_lows.delete();
    clav_at_52.delete();
    commit_t.delete();
    commit_alone.delete();
    commit_clav_lows.delete();
    lasts_at_resync = 0;
    line_cell_no = 0;
    cells_on_line = 0;
    cells_lost_line = 0;
  endfunction

  // The pins that a reset clears at once (specification, "What each reset clears").
  task automatic check_idle_after_fall(bit line_side);
    #1ps;
    if (line_side && (utx_enb_n !== 1'b1 || utx_soc !== 1'b0 || utx_data !== 8'h00))
      fail($sformatf("line at %0t: line_rst_n fell, the pins are not idle at once", $realtime));
    if (!line_side && (ack_from_output !== 1'b0 || irq !== 1'b0 || apb.pready !== 1'b0))
      fail($sformatf(
           "clk domain at %0t: rst_n fell, ack_from_output %b irq %b pready %b",
           $realtime,
           ack_from_output,
           irq,
           apb.pready
           ));
  endtask

  task automatic fall_line_reset();
    on_line_reset_fall();
    line_rst_n = 1'b0;
    line_rst_stretch = 1'b1;
    fork
      begin
        @(posedge line_clk);
        @(negedge line_clk);
        line_rst_stretch = 1'b0;
      end
    join_none
    check_idle_after_fall(1);
  endtask

  task automatic fall_clk_reset();
    on_clk_reset_fall();
    rst_n = 1'b0;
    check_idle_after_fall(0);
  endtask

  // Both domains low together for more than two line periods, released in either order.
  task automatic reset_both();
    bit line_first = 1'($urandom);
    apb_lock.get(1);  // never in the middle of a transfer
    @(negedge clk);
    delay_random_ps(2 * ClkHalfPs - 4);
    fall_line_reset();
    fall_clk_reset();
    repeat (3) @(negedge line_clk);
    if (line_first) begin
      rise_line_reset();
      repeat ($urandom_range(0, 20)) @(negedge clk);
      @(negedge clk);
      rise_clk_reset();
    end else begin
      @(negedge clk);
      rise_clk_reset();
      repeat ($urandom_range(0, 5)) @(negedge line_clk);
      @(negedge line_clk);
      rise_line_reset();
    end
    cov_both_reset++;
    apb_lock.put(1);
  endtask

  // ---------------------------------------------------------------- counter deposits
  // The saturate test's only reach into the design: the hierarchical paths of the seven counter
  // flops, in register map order (the model's Cnt* indices). The value is deposited by a
  // hierarchical blocking assignment, which the flop keeps until its next assignment (a force
  // cannot take an element of an unpacked array). The deposit is made between a falling and
  // the next rising clk edge, after the model's step of that falling edge, so the model and
  // the design count every later event from the same value.
  localparam int DepositDelayPs = ClkHalfPs / 2;
  task automatic deposit_counter(int index, logic [31:0] value);
    apb_lock.get(1);  // never while a read's snapshot is in flight
    @(negedge clk);
    #(DepositDelayPs * 1ps);
    case (index)
      CntRxCells:   dut.u_apb.apb_cnt_q[0] = value;
      CntAccepted:  dut.u_apb.apb_cnt_q[1] = value;
      CntRefused:   dut.u_apb.apb_cnt_q[2] = value;
      CntCrcErrs:   dut.u_apb.apb_cnt_q[3] = value;
      CntTruncated: dut.u_apb.apb_cnt_q[4] = value;
      CntStray:     dut.u_apb.apb_cnt_q[5] = value;
      CntTxCells:   dut.u_apb.apb_cnt_q[6] = value;
      default:      fail($sformatf("deposit into an unknown counter %0d", index));
    endcase
    model.set_counter(index, value);
    apb_lock.put(1);
  endtask

  // ---------------------------------------------------------------- APB helpers
  // One transfer at a time: the directed sequence and the background traffic share the port.
  semaphore apb_lock = new(1);
  // PSLVERR and PRDATA are checked against the model at the pins; here the wait states
  task automatic reg_write(logic [11:0] addr, logic [31:0] value);
    // verilator lint_off UNUSEDSIGNAL
    logic err;
    // verilator lint_on UNUSEDSIGNAL
    apb_lock.get(1);
    apb_handle.write(addr, value, err);
    check_wait_states(addr);
    apb_lock.put(1);
  endtask
  task automatic reg_read(logic [11:0] addr, output logic [31:0] value);
    // verilator lint_off UNUSEDSIGNAL
    logic err;
    // verilator lint_on UNUSEDSIGNAL
    apb_lock.get(1);
    apb_handle.read(addr, value, err);
    check_wait_states(addr);
    apb_lock.put(1);
  endtask
  // Every transfer takes exactly one wait state (specification, "APB timing")
  function automatic void check_wait_states(logic [11:0] addr);
    if (apb.last_wait_cycles != 1) begin
      wait_state_errors++;
      fail($sformatf("APB transfer at 0x%03h took %0d wait states", addr, apb.last_wait_cycles));
    end
  endfunction

  // ---------------------------------------------------------------- main
  function automatic void drive_link();
    bit fs;
    logic [7:0] link_byte;
    stim.next(fs, link_byte);
    frame_start = fs;
    data_in = link_byte;
  endfunction

  initial begin
    #1;
    rst_n = 1'b0;
    line_rst_n = 1'b0;
  end

  // The edge loop: model, compare, then the link inputs of the next edge.
  initial begin
    forever begin
      @(negedge clk);
      edge_step();
      drive_link();
      if (edge_budget > 0 && edge_no >= longint'(edge_budget))
        finish_test(0, $sformatf(
                    "cycle watchdog: %0d edges, %0d cells checked", edge_no, cells_checked));
    end
  end

  task automatic wait_frames(int frames);
    int start = stim.n_frames;
    while (stim.n_frames < start + frames) @(negedge clk);
  endtask

  task automatic wait_drained(int max_edges);
    longint stop = edge_no + longint'(max_edges);
    while ((model.expected_cells.size() != 0 || phy.cells_waiting() != 0) && edge_no < stop)
      @(negedge clk);
  endtask

  // A write that completes at clk edge target: its setup edge is target - 2, so the master
  // starts at the falling edge after target - 4.
  task automatic write_at(longint target, logic [11:0] addr, logic [31:0] value);
    if (edge_no > target - 4) return;
    wait (edge_no >= target - 4);
    reg_write(addr, value);
  endtask

  // Register map, reset values, access codes, PSLVERR, W1C and counter clears, irq.
  // read data is checked against the model at the pins
  // verilator lint_off UNUSEDSIGNAL
  task automatic test_regs();
    logic [31:0] value;
    logic [11:0] bad_addr[$] = '{
        12'h01C,
        12'h03C,
        12'h040,
        12'h100,
        12'hFFC,
        12'h001,
        12'h006,
        12'h023,
        12'h80A
    };
    reg_read(AddrId, value);
    reg_read(AddrCtrl, value);
    reg_read(AddrRxState, value);
    reg_read(AddrQueue, value);
    for (logic [11:0] addr = 12'h000; addr <= 12'h03C; addr += 12'h004) reg_read(addr, value);
    foreach (bad_addr[k]) begin
      reg_read(bad_addr[k], value);
      reg_write(bad_addr[k], 32'hFFFF_FFFF);
    end
    reg_write(AddrId, 32'h0);
    reg_write(AddrRxState, 32'hFFFF_FFFF);
    reg_write(AddrQueue, 32'hFFFF_FFFF);
    reg_write(AddrCtrl, 32'hFFFF_FFFF);
    reg_read(AddrCtrl, value);
    reg_read(AddrRxState, value);
    reg_write(AddrCtrl, 32'h0000_0002);
    reg_read(AddrRxState, value);
    reg_write(AddrIrqEn, 32'hFFFF_FFFF);
    reg_read(AddrIrqEn, value);
    // an invalid offset sets CFG_ERR (and irq), then W1C clears it once the offset is valid
    reg_write(AddrCtrl, 32'h0000_0100);
    repeat (8) @(negedge clk);
    reg_read(AddrStatus, value);
    reg_read(AddrRxState, value);
    reg_write(AddrStatus, 32'h0000_0010);
    reg_read(AddrStatus, value);
    reg_write(AddrCtrl, 32'h0000_3900);
    repeat (8) @(negedge clk);
    reg_write(AddrStatus, 32'hFFFF_FFFF);
    reg_read(AddrStatus, value);
    reg_write(AddrCtrl, 32'h0000_0000);
    repeat (8) @(negedge clk);
    reg_write(AddrStatus, 32'h0000_0010);
    cov_w1c++;
    reg_read(AddrStatus, value);
    reg_write(AddrIrqEn, 32'h0);
    for (logic [11:0] addr = AddrRxCells; addr <= AddrTxCells; addr += 12'h004) begin
      reg_write(addr, 32'h1234_5678);
      reg_read(addr, value);
    end
    reg_write(AddrHwm, 32'h0);
    cov_clear++;
    reg_read(AddrHwm, value);
  endtask
  // verilator lint_on UNUSEDSIGNAL

  // APB traffic while cells flow: reads of every register, counter and HWM clears, W1C.
  bit bg_stop = 0, bg_running = 0;
  task automatic background_apb(int writes_pct);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    logic [11:0] addr;
    bg_running = 1;
    while (!bg_stop) begin
      repeat ($urandom_range(5, 60)) @(negedge clk);
      addr = 12'(4 * $urandom_range(0, 15));
      if ($urandom_range(0, 99) < writes_pct) begin
        case ($urandom_range(
            0, 2
        ))
          0: begin
            reg_write(12'(AddrRxCells + 4 * $urandom_range(0, 6)), 32'h0);
            cov_clear++;
          end
          1: begin
            reg_write(AddrStatus, $urandom);
            cov_w1c++;
          end
          default: begin
            reg_write(AddrHwm, 32'h0);
            cov_clear++;
          end
        endcase
      end else begin
        reg_read(addr, value);
      end
    end
    bg_running = 0;
  endtask

  // Counters read at the end, once no cell is in flight, against the cells the bench counted.
  task automatic read_all_counters();
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    for (logic [11:0] addr = AddrStatus; addr <= AddrTxCells; addr += 12'h004)
      reg_read(addr, value);
  endtask

  logic [7:0] cfg_offset_field = 8'd0;
  bit cfg_deploy = 0;
  function automatic logic [31:0] ctrl_word(bit enable, logic [7:0] offset_field, bit deploy);
    return {16'h0, offset_field, 6'h0, deploy, enable};
  endfunction

  function automatic void setup_stim(int offset, int frame_len);
    stim.rx_offset = offset;
    stim.frame_len = frame_len;
  endfunction

  // ---------------------------------------------------------------- saturation
  // Specification, "Events and counters": each counter saturates at 0xFFFFFFFF and any write
  // clears it to the increment of its edge. Each counter in turn is deposited SaturateLead
  // below the maximum; its events are caused until SaturateEvents of them found it full; it
  // must read 0xFFFFFFFF then and again after more events, and a clear must restart it.
  localparam logic [31:0] SaturateLead = 32'd2;
  localparam int SaturateEvents = 3;
  localparam int SaturateFrameLimit = 60;
  localparam int ClearedLimit = 64;  // a cleared counter counts only the events since the clear
  string counter_names[NumCounters] = '{
      "RX_CELLS",
      "ACCEPTED",
      "REFUSED",
      "CRC_ERRS",
      "TRUNCATED",
      "STRAY",
      "TX_CELLS"
  };
  int sat_checked[NumCounters] = '{default: 0};
  int cov_fill_limit = 0;

  function automatic logic [11:0] counter_addr(int index);
    return AddrRxCells + 12'(4 * index);
  endfunction

  // Waits until the counter's events found it full count more times than before, or fails.
  // an index below NumCounters leaves the int's high bits unused
  // verilator lint_off UNUSEDSIGNAL
  task automatic wait_saturated_events(int index, int target);
    int frame_stop = stim.n_frames + SaturateFrameLimit;
    while (model.n_saturated[index] < target && stim.n_frames < frame_stop) @(negedge clk);
    if (model.n_saturated[index] < target)
      fail($sformatf(
           "saturation: %s saw %0d of %0d events at its maximum in %0d frames",
           counter_names[index],
           model.n_saturated[index],
           target,
           SaturateFrameLimit
           ));
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic expect_counter_read(int index, bit saturated);
    logic [31:0] value;
    reg_read(counter_addr(index), value);
    if (saturated && value !== CounterMax)
      fail($sformatf("saturation: %s read %h at its maximum", counter_names[index], value));
    if (!saturated && value >= ClearedLimit)
      fail($sformatf("saturation: %s read %h after its clear", counter_names[index], value));
  endtask

  // REFUSED counts good cells in frames with a negative level: the port is disabled meanwhile.
  task automatic saturate_counter(int index);
    int start;
    deposit_counter(index, CounterMax - SaturateLead);
    start = model.n_saturated[index];
    if (index == CntRefused) reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
    wait_saturated_events(index, start + SaturateEvents);
    read_all_counters();  // the other counters are compared with the model too
    expect_counter_read(index, 1);
    wait_saturated_events(index, model.n_saturated[index] + 1);
    expect_counter_read(index, 1);
    if (index == CntRefused) reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
    reg_write(counter_addr(index), 32'h5A5A_5A5A);
    expect_counter_read(index, 0);
    sat_checked[index]++;
  endtask

  // Every counter deposited at once: none affects another at the maximum.
  task automatic saturate_all();
    int start[NumCounters];
    for (int k = 0; k < NumCounters; k++) begin
      deposit_counter(k, k % 2 == 0 ? CounterMax : CounterMax - 32'd1);
      start[k] = model.n_saturated[k];
    end
    wait_frames(10);
    reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
    wait_frames(4);
    reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
    for (int k = 0; k < NumCounters; k++) wait_saturated_events(k, start[k] + 1);
    for (int k = 0; k < NumCounters; k++) expect_counter_read(k, 1);
    read_all_counters();
  endtask

  // FILL and HWM have no saturation of their own: HWM is the largest FILL, and FILL stops at
  // QUEUE_SLOTS (section "Promises and their release"). With the line held, both read exactly
  // QUEUE_SLOTS, and an HWM clear restarts from the full queue.
  task automatic fill_limit();
    // only the FILL and HWM fields are checked here; the whole word against the model
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    phy.set_hold(1);
    wait_frames(QUEUE_SLOTS + 8);
    reg_read(AddrQueue, value);
    if (value[7:0] !== 8'(QUEUE_SLOTS))
      fail($sformatf(
           "saturation: FILL %0d with the line held, QUEUE_SLOTS %0d", value[7:0], QUEUE_SLOTS));
    reg_read(AddrHwm, value);
    if (value[7:0] !== 8'(QUEUE_SLOTS))
      fail($sformatf("saturation: HWM %0d with the queue full", value[7:0]));
    reg_write(AddrHwm, 32'h0);
    reg_read(AddrHwm, value);
    if (value[7:0] !== 8'(QUEUE_SLOTS))
      fail($sformatf("saturation: HWM %0d after a clear with the queue full", value[7:0]));
    cov_fill_limit++;
    phy.set_hold(0);
  endtask

  // ---------------------------------------------------------------- single-domain resets
  // Waits at falling line edges (after the monitor's step) until the cell on the line has
  // delivered the given number of octets, or for 0 until the line is idle; gives up after a
  // bound (the reset then comes wherever the line is).
  task automatic wait_line_octet(int octets);
    int left = 8000;
    do begin
      @(negedge line_clk);
      left--;
    end while (left > 0 && !(octets == 0 ? utx_enb_n === 1'b1 && !line_fall_pending :
                             mon_real && mon_octet == octets));
  endtask

  // Waits until octet 1 of a cell is on the pins, not yet taken by the PHY.
  task automatic wait_soc_on_pins();
    int left = 8000;
    do begin
      @(negedge line_clk);
      left--;
    end while (left > 0 && !(utx_soc === 1'b1 && utx_enb_n === 1'b0));
  endtask

  // A pulse of line_rst_n or rst_n that falls now and rises at a falling edge of its clock:
  // with periods 0 at the next one, often before any rising edge.
  task automatic pulse_line_reset(int periods);
    fall_line_reset();
    repeat (periods) @(posedge line_clk);
    @(negedge line_clk);
    rise_line_reset();
  endtask

  task automatic pulse_clk_reset(int edges);
    fall_clk_reset();
    repeat (edges) @(posedge clk);
    @(negedge clk);
    rise_clk_reset();
  endtask

  function automatic int random_pulse_line();
    return $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 60);
  endfunction
  // +clk_pulse_min=N: every rst_n pulse spans at least N rising clk edges
  int clk_pulse_min = 0;
  function automatic int random_pulse_clk();
    int edges = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 30);
    return edges < clk_pulse_min ? clk_pulse_min : edges;
  endfunction

  // After a clk reset the port is disabled and the interrupts are off (their reset values).
  task automatic enable_port();
    reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
    reg_write(AddrIrqEn, 32'h3F);
  endtask

  // line_rst_n alone: while a cell is on the line (any octet, the window around octets 30 to
  // 33 and the header), between cells, with the queue full, with the PHY back-pressuring.
  task automatic test_reset_line();
    fork
      background_apb(0);
    join_none
    for (int k = 0; k < 18; k++) begin
      int kind = k % 6;
      wait_frames($urandom_range(2, 8));
      case (kind)
        0: wait_line_octet($urandom_range(1, AtmCellBytes - 1));
        1: wait_line_octet($urandom_range(CutKeptMax + 1, CutLostMin - 2));
        2: wait_line_octet(0);
        3: begin
          // the queue full behind the cut cell
          phy.set_hold(1);
          wait_frames(QUEUE_SLOTS + 4);
          phy.set_hold(0);
          wait_line_octet($urandom_range(1, AtmCellBytes - 1));
        end
        4: begin
          phy.set_random_backpressure(40, 300);
          wait_frames(4);
          wait_line_octet($urandom_range(0, AtmCellBytes - 1));
        end
        default: begin
          // the line held and the queue full: the level goes negative meanwhile
          phy.set_hold(1);
          wait_frames(QUEUE_SLOTS + 4);
        end
      endcase
      apb_lock.get(1);
      delay_random_ps(2 * line_half_ps - 4);
      pulse_line_reset(kind == 3 || kind == 5 ? $urandom_range(20, 200) : random_pulse_line());
      apb_lock.put(1);
      phy.set_hold(0);
      phy.set_random_backpressure(0, 1);
    end
    wait_frames(20);
  endtask

  // rst_n alone while the line transmits: the cell on the line is completed with 0x00.
  task automatic test_reset_clk();
    for (int k = 0; k < 16; k++) begin
      int kind = k % 4;
      wait_frames($urandom_range(3, 10));
      case (kind)
        0: wait_soc_on_pins();
        1: wait_line_octet($urandom_range(1, 6));
        2: wait_line_octet($urandom_range(1, AtmCellBytes - 1));
        default: wait_line_octet($urandom_range(0, 2) == 0 ? 0 : AtmCellBytes - 1);
      endcase
      apb_lock.get(1);
      delay_random_ps(kind == 0 ? 2 * line_half_ps - 4 : 2 * ClkHalfPs - 4);
      pulse_clk_reset(random_pulse_clk());
      apb_lock.put(1);
      enable_port();
    end
    wait_frames(20);
  endtask

  // Both resets overlapping in part in either order, one after the other in either order
  // with a random gap (a line reset that cuts the cell being completed after a clk reset),
  // and short pulses of random phase.
  task automatic test_reset_mix();
    for (int k = 0; k < 20; k++) begin
      int kind = k % 5;
      wait_frames($urandom_range(3, 10));
      wait_line_octet($urandom_range(0, AtmCellBytes - 1));
      apb_lock.get(1);
      delay_random_ps(2 * line_half_ps - 4);
      case (kind)
        0: begin
          fall_line_reset();
          repeat ($urandom_range(0, 8)) @(posedge line_clk);
          delay_random_ps(2 * ClkHalfPs - 4);
          fall_clk_reset();
          release_in_random_order();
        end
        1: begin
          fall_clk_reset();
          repeat ($urandom_range(0, 8)) @(posedge line_clk);
          delay_random_ps(2 * line_half_ps - 4);
          fall_line_reset();
          release_in_random_order();
        end
        2: begin
          pulse_line_reset(random_pulse_line());
          repeat ($urandom_range(0, 80)) @(posedge clk);
          delay_random_ps(2 * ClkHalfPs - 4);
          pulse_clk_reset(random_pulse_clk());
        end
        3: begin
          pulse_clk_reset(random_pulse_clk());
          repeat ($urandom_range(0, 40)) @(posedge line_clk);
          delay_random_ps(2 * line_half_ps - 4);
          pulse_line_reset(random_pulse_line());
        end
        default: begin
          pulse_clk_reset(clk_pulse_min);
          delay_random_ps(2 * line_half_ps - 4);
          pulse_line_reset(0);
          delay_random_ps(4 * line_half_ps - 4);
          pulse_clk_reset(clk_pulse_min);
        end
      endcase
      apb_lock.put(1);
      enable_port();
    end
    wait_frames(20);
  endtask

  task automatic release_in_random_order();
    if ($urandom_range(0, 1) == 0) begin
      repeat ($urandom_range(0, 6)) @(posedge line_clk);
      @(negedge line_clk);
      rise_line_reset();
      repeat ($urandom_range(0, 30)) @(posedge clk);
      @(negedge clk);
      rise_clk_reset();
    end else begin
      repeat ($urandom_range(0, 30)) @(posedge clk);
      @(negedge clk);
      rise_clk_reset();
      repeat ($urandom_range(0, 6)) @(posedge line_clk);
      @(negedge line_clk);
      rise_line_reset();
    end
  endtask

  // ---------------------------------------------------------------- reset pulse in a transfer
  // rst_n may be asserted at any time with no minimum low time (specification, "What each
  // reset clears"), and the APB master is reset with the block: a pulse between two edges
  // ends the transfer in progress. The block, idle after reset, gets registers away from
  // their reset values; then an APB write with setup edge s, rst_n low from PulseFallMinPs to
  // PulseFallMaxPs after s (or after the first access edge s + 1, PREADY low there) and high
  // again by PulseRiseMaxPs after it, long before the next edge (clk period 2,000 ps); the
  // master drives PSEL and PENABLE 0 from the next edge. The block is in its reset state at
  // once (check_idle_after_fall) and reads back the reset values of the register map
  // (specification, "Map"); no APB protocol check may fire. Fall and width are drawn on the
  // test's seeded process; every edge time is even, so no line edge (odd ps) meets one.
  localparam int PulseFallMinPs = 110;
  localparam int PulseFallMaxPs = 400;
  localparam int PulseRiseMaxPs = 500;
  localparam int PulseRepeats = 12;
  localparam logic [31:0] ResetRxState = 32'h0000_0003;  // RX_OFFSET in use 3, CFG_ERR and ACK 0
  int pulses_landed = 0, pulses_cfg_err = 0;

  task automatic expect_reset_value(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected)
      fail($sformatf(
           "reset pulse %0d: %s reads %h after the pulse, its reset value is %h",
           pulses_landed,
           name,
           value,
           expected
           ));
  endtask

  task automatic check_reset_values();
    expect_reset_value(AddrId, IdValue, "ID");
    expect_reset_value(AddrCtrl, 32'h0, "CTRL");
    expect_reset_value(AddrStatus, 32'h0, "STATUS");
    expect_reset_value(AddrIrqEn, 32'h0, "IRQ_EN");
    expect_reset_value(AddrRxState, ResetRxState, "RX_STATE");
    expect_reset_value(AddrQueue, {8'h0, 8'(QUEUE_SLOTS), 16'h0}, "QUEUE");
    expect_reset_value(AddrHwm, 32'h0, "HWM");
    for (int k = 0; k < NumCounters; k++)
      expect_reset_value(counter_addr(k), 32'h0, counter_names[k]);
  endtask

  task automatic test_reset_pulse(bit in_access);
    for (int k = 0; k < PulseRepeats; k++) begin
      logic [11:0] addr;
      logic [31:0] value;
      int fall_ps, rise_ps;
      realtime edge_t, fall_t, rise_t, next_t;
      bit apb_ok;
      logic [7:0] offset = 8'($urandom_range(2, 56));
      bit deploy = 1'($urandom);
      // away from the reset values: any deployment and a valid offset set while disabled,
      // then enabled, and some interrupts; every third time an invalid offset first, which
      // sets STATUS.CFG_ERR
      if (k % 3 == 2) begin
        reg_write(AddrCtrl, ctrl_word(1'b0, 8'd1, deploy));
        repeat (8) @(negedge clk);
        pulses_cfg_err++;
      end
      reg_write(AddrCtrl, ctrl_word(1'b0, offset, deploy));
      reg_write(AddrCtrl, ctrl_word(1'b1, offset, deploy));
      reg_write(AddrIrqEn, $urandom_range(1, 63));
      repeat ($urandom_range(1, 6)) @(negedge clk);
      // the write that the pulse ends, to a register whose reset value it is not
      addr = $urandom_range(0, 1) == 0 ? AddrCtrl : AddrIrqEn;
      value = addr == AddrCtrl ? ctrl_word(1'b0, offset, deploy) : $urandom_range(1, 63);
      fall_ps = 2 * $urandom_range(PulseFallMinPs / 2, PulseFallMaxPs / 2);
      rise_ps = 2 * $urandom_range(fall_ps / 2 + 1, PulseRiseMaxPs / 2);
      apb_lock.get(1);
      @(negedge clk);
      apb_handle.psel = 1'b1;
      apb_handle.penable = 1'b0;
      apb_handle.pwrite = 1'b1;
      apb_handle.paddr = addr;
      apb_handle.pwdata = value;
      @(posedge clk);
      edge_t = $realtime;
      apb_ok = 1'b1;
      if (in_access) begin
        @(negedge clk);
        apb_handle.penable = 1'b1;
        // PREADY as the first access edge samples it: the wait state
        if (apb.pready !== 1'b0) apb_ok = 1'b0;
        @(posedge clk);
        edge_t = $realtime;
      end
      // the delays are drawn at run time and are at least 2 ps
      // verilator lint_off ZERODLY
      #(fall_ps * 1ps);
      fall_t = $realtime;
      fall_clk_reset();
      #((rise_ps - fall_ps) * 1ps - ($realtime - fall_t));
      // verilator lint_on ZERODLY
      rise_t = $realtime;
      rise_clk_reset();
      @(negedge clk);
      apb_handle.psel = 1'b0;
      apb_handle.penable = 1'b0;
      apb_handle.pwrite = 1'b0;
      @(posedge clk);
      next_t = $realtime;
      apb_lock.put(1);
      if (!apb_ok || !(fall_t > edge_t && rise_t > fall_t &&
          rise_t <= edge_t + realtime'(PulseRiseMaxPs) * 1ps &&
          next_t == edge_t + realtime'(2 * ClkHalfPs) * 1ps && rst_n === 1'b1))
        fail($sformatf(
             "reset pulse %0d did not land as intended: edge %s at %0t, rst_n low %0t to %0t, next edge %0t%s",
             k,
             in_access ? "s + 1" : "s",
             edge_t,
             fall_t,
             rise_t,
             next_t,
             apb_ok ? "" : ", PREADY high at the first access edge"
             ));
      else pulses_landed++;
      repeat (2) @(negedge clk);
      check_reset_values();
    end
  endtask

  function automatic void require(string name, int count);
    $display("METRIC opc_%s %0d", name, count);
    if (count == 0) fail($sformatf("cover point %s never hit", name));
  endfunction

  task automatic run_test();
    int deploy = 0, offset_field = 0, frame_len = 64, value;
    int eff_offset;
    if ($value$plusargs("deploy=%d", value)) deploy = value;
    if ($value$plusargs("rx_offset=%d", value)) offset_field = value;
    if ($value$plusargs("frame=%d", value)) frame_len = value;
    eff_offset = offset_field != 0 ? offset_field : (deploy != 0 ? RxOffsetFabric : RxOffsetElement);
    cfg_offset_field = 8'(offset_field);
    cfg_deploy = deploy != 0;
    setup_stim(eff_offset, frame_len);
    if ($value$plusargs("crc_pct=%d", value)) stim.pct_crc = value;
    if ($value$plusargs("trunc_pct=%d", value)) stim.pct_trunc = value;
    if ($value$plusargs("stray_pct=%d", value)) stim.pct_stray = value;
    if ($value$plusargs("early_pct=%d", value)) stim.pct_early = value;
    if ($value$plusargs("cell_pct=%d", value)) stim.pct_cell = value;
    if ($value$plusargs("len_pct=%d", value)) stim.pct_len_random = value;
    stim.pct_cell = stim.pct_cell == 80 ? 100 : stim.pct_cell;
    repeat (ResetClkEdges) @(negedge clk);
    fork
      begin
        repeat (2) @(negedge line_clk);
        rise_line_reset();
      end
      begin
        @(negedge clk);
        rise_clk_reset();
      end
    join
    repeat (2) @(negedge clk);
    model_on = 1;
    if (test_name == "regs") begin
      test_regs();
      repeat (20) @(negedge clk);
      return;
    end
    if (test_name == "reset_pulse_setup" || test_name == "reset_pulse_access") begin
      test_reset_pulse(test_name == "reset_pulse_access");
      repeat (20) @(negedge clk);
      return;
    end
    reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
    reg_write(AddrIrqEn, 32'h3F);
    stim.edge_no = edge_no + 1;
    stim.start(edge_no + 12);
    case (test_name)
      "basic": begin
        fork
          background_apb(10);
        join_none
        wait_frames(frames_wanted);
      end
      "clear_edge": begin
        // a counter clear and a W1C that complete at the very edge of an event: every cell at
        // the window's first edge (tag at c = t0 + R + 3) and corrupted, so RX_CELLS counts
        // at t0 + R + 5 and CRC_ERRS with STATUS.CRC_ERR at t0 + R + 58
        stim.pct_cell  = 100;
        stim.pct_first = 100;
        stim.pct_crc   = 100;
        for (int k = 0; k < 40; k++) begin
          longint t0;
          wait_frames(1);
          t0 = stim.next_fs;
          write_at(t0 + longint'(eff_offset) + 5, k % 2 == 0 ? AddrRxCells : AddrHwm, 32'h0);
          write_at(t0 + longint'(eff_offset) + 58, k % 2 == 0 ? AddrCrcErrs : AddrStatus,
                   32'h0000_0001);
        end
        stim.pct_crc = 0;
      end
      "offset_live": begin
        // RX_OFFSET and DEPLOY changed while the port is enabled: the spanning frame is
        // mis-framed by the receiver's rules, which the model follows
        for (int k = 0; k < 12; k++) begin
          wait_frames($urandom_range(5, 20));
          cfg_offset_field = $urandom_range(0, 2) == 0 ? 8'd0 : 8'($urandom_range(2, 56));
          cfg_deploy = 1'($urandom);
          reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
          stim.rx_offset = cfg_offset_field != 0 ? int'(cfg_offset_field) :
              (cfg_deploy ? RxOffsetFabric : RxOffsetElement);
          cov_offset_changes++;
        end
        wait_frames(10);
      end
      "sparse": begin
        // a cell now and then: an empty queue and an idle line, the latency of the spec
        stim.pct_cell = 8;
        wait_frames(frames_wanted);
      end
      "clears": begin
        // counters, HWM and status cleared while events come in
        stim.pct_crc   = 10;
        stim.pct_trunc = 10;
        stim.pct_stray = 30;
        fork
          background_apb(60);
        join_none
        wait_frames(frames_wanted);
      end
      "errors": begin
        if (stim.pct_crc == 0) stim.pct_crc = 20;
        if (stim.pct_trunc == 0) stim.pct_trunc = 15;
        if (stim.pct_stray == 0) stim.pct_stray = 20;
        stim.pct_pre = 10;
        stim.pct_second = 10;
        fork
          background_apb(10);
        join_none
        wait_frames(frames_wanted);
      end
      "full": begin
        // the line stops: the queue fills, the level goes negative, refused cells; then the
        // line runs again and everything drains
        phy.set_hold(1);
        wait_frames(QUEUE_SLOTS + 20);
        cov_backpressure++;
        phy.set_hold(0);
        wait_frames(frames_wanted);
      end
      "backpressure": begin
        phy.set_random_backpressure(3, 2000);
        fork
          background_apb(5);
        join_none
        wait_frames(frames_wanted);
        phy.set_random_backpressure(0, 1);
        cov_backpressure++;
      end
      "slow_phy": begin
        // a PHY that drains one cell every 400 line periods: the queue stays near full
        phy.configure(2, 400);
        wait_frames(frames_wanted);
        phy.configure(4, 53);
        cov_backpressure++;
      end
      "disabled": begin
        reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
        wait_frames(frames_wanted / 3);
        reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
        wait_frames(frames_wanted / 3);
        reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
        wait_frames(frames_wanted / 3);
        reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
      end
      "cfg_err": begin
        // the port disabled around each change of the offset, as software does
        int bad_offsets[4] = '{1, 57, 200, 255};
        foreach (bad_offsets[k]) begin
          wait_frames(20);
          reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
          wait_frames(2);
          reg_write(AddrCtrl, ctrl_word(1'b1, 8'(bad_offsets[k]), cfg_deploy));
          wait_frames(10);
          reg_write(AddrCtrl, ctrl_word(1'b0, cfg_offset_field, cfg_deploy));
          wait_frames(2);
          reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
        end
        wait_frames(20);
      end
      "reset_both": begin
        for (int k = 0; k < 4; k++) begin
          wait_frames($urandom_range(10, 40));
          reset_both();
          reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
        end
        wait_frames(30);
      end
      "reset_line": test_reset_line();
      "reset_clk": test_reset_clk();
      "reset_mix": test_reset_mix();
      "saturate": begin
        stim.pct_crc   = 15;
        stim.pct_trunc = 15;
        stim.pct_stray = 20;
        for (int k = 0; k < NumCounters; k++) saturate_counter(k);
        saturate_all();
        fill_limit();
      end
      "random": begin
        stim.pct_crc = 10;
        stim.pct_trunc = 10;
        stim.pct_stray = 10;
        stim.pct_early = 3;
        stim.pct_len_random = 30;
        stim.len_min = 57;
        stim.len_max = 120;
        phy.set_random_backpressure(2, 1500);
        fork
          background_apb(15);
        join_none
        for (int k = 0; k < 4; k++) begin
          wait_frames(frames_wanted / 4);
          if ($urandom_range(0, 2) == 0) begin
            reset_both();
            reg_write(AddrCtrl, ctrl_word(1'b1, cfg_offset_field, cfg_deploy));
          end
        end
        phy.set_random_backpressure(0, 1);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    // drain: the link falls silent, every accepted cell must leave on UTOPIA (a back-pressure
    // stretch in progress ends too)
    phy.set_hold(0);
    phy.set_random_backpressure(0, 1);
    phy.hold_for(0);
    stim.pct_cell = 0;
    stim.pct_stray = 0;
    stim.pct_pre = 0;
    stim.pct_second = 0;
    stim.pct_early = 0;
    wait_frames(3);
    wait_drained(QUEUE_SLOTS * 53 * (line_half_ps / ClkHalfPs) * 2 + 4000);
    bg_stop = 1;
    while (bg_running) @(negedge clk);
    repeat (50) @(negedge clk);
    read_all_counters();
  endtask

  function automatic void check_outcome();
    $display("METRIC opc_edges_compared %0d", edges_compared);
    $display("METRIC opc_cells_checked %0d", cells_checked);
    $display("METRIC opc_latency_checked %0d back_to_back %0d", latency_checked,
             back_to_back_checked);
    $display("METRIC opc_reads_checked %0d (ranges %0d)", reads_checked, range_reads);
    $display("METRIC opc_ack_decided %0d ambiguous %0d", model.ack_decided, model.ack_ambiguous);
    $display("METRIC opc_cells_lost_at_reset %0d", cells_lost_reset);
    $display(
        "METRIC opc_line_cuts kept %0d lost %0d window %0d (kept %0d lost %0d, %0d by the free bound) idle %0d",
        cut_kept, cut_lost, cut_either, either_kept, either_lost, either_by_bound, cut_idle);
    $display("METRIC opc_completed_cells %0d with_zeros %0d cut %0d", completions_checked,
             completion_zeros, cut_completions);
    $display("METRIC opc_timing_resyncs %0d", timing_resyncs);
    $display("METRIC opc_freed_since_clk_reset surely %0d possibly %0d", sure_passed, maybe_passed);
    $display("METRIC opc_restart_latency checked %0d skipped %0d (TxClav low)", restart_checked,
             restart_skipped);
    $display("METRIC opc_phy_longest_clav_low %0d", phy.longest_low);
    $display("METRIC opc_mismatches %0d", errors);
    if (model.expected_cells.size() != 0)
      fail($sformatf("%0d accepted cells never left on UTOPIA", model.expected_cells.size()));
    if (completion_pending) fail("line: the cell on the line at a clk reset was not completed");
    if (phy.protocol_errors != 0) fail($sformatf("UTOPIA protocol: %s", phy.first_error));
    case (test_name)
      "regs": begin
        require("pslverr", cov_pslverr);
        require("irq", cov_irq);
        require("w1c", cov_w1c);
        require("cfg_err", model.n_cfg_err);
      end
      "basic": begin
        require("accepted", model.n_accept);
        require("cells_on_line", cells_checked);
        require("release_empty", model.n_release_empty);
        require("back_to_back", back_to_back_checked);
      end
      "sparse": begin
        require("accepted", model.n_accept);
        require("latency", latency_checked);
        require("release_empty", model.n_release_empty);
      end
      "clears": begin
        require("accepted", model.n_accept);
        require("counter_clears", cov_clear);
        require("w1c", cov_w1c);
        require("stray", model.n_stray);
      end
      "errors": begin
        require("accepted", model.n_accept);
        require("crc_err", model.n_crc);
        require("trunc", model.n_trunc);
        require("stray", model.n_stray);
        require("release_bad", model.n_release_bad);
        require("irq", cov_irq);
      end
      "full", "slow_phy": begin
        require("accepted", model.n_accept);
        require("refused", model.n_refuse);
        require("full", model.n_full);
        require("queue_full", model.n_queue_full);
      end
      "backpressure": begin
        require("accepted", model.n_accept);
        require("cells_on_line", cells_checked);
      end
      "disabled": begin
        require("disabled_take", model.n_ack_neg_disabled);
        require("refused", model.n_refuse);
        require("accepted", model.n_accept);
      end
      "cfg_err": begin
        require("cfg_err", model.n_cfg_err);
        require("accepted", model.n_accept);
      end
      "reset_both": begin
        require("reset_both", cov_both_reset);
        require("accepted", model.n_accept);
      end
      "reset_line": begin
        require("cut_kept", cut_kept);
        require("cut_lost", cut_lost);
        require("cut_in_window", cut_either);
        require("restart_latency", restart_checked);
        require("line_reset_line_idle", cut_idle);
        require("full", model.n_full);
        require("cells_on_line", cells_checked);
        // no counter was cleared and no clk reset came: every accepted cell went out once
        // or was lost by a line reset (specification, "line_rst_n alone: a PHY reset")
        if (longint'(model.counters[CntAccepted]) != longint'(model.counters[CntTxCells]) + longint'(cells_lost_line))
          fail($sformatf(
               "line resets: ACCEPTED %0d, TX_CELLS %0d, cells lost %0d",
               model.counters[CntAccepted],
               model.counters[CntTxCells],
               cells_lost_line
               ));
      end
      "reset_clk": begin
        require("reset_clk_alone", cov_clk_reset);
        require("completed_cells", completions_checked);
        require("completed_with_zeros", completion_zeros);
        require("accepted", model.n_accept);
      end
      "reset_mix": begin
        require("reset_clk", cov_clk_reset);
        require("reset_line", cov_line_reset);
        require("completed_cells", completions_checked);
        require("accepted", model.n_accept);
      end
      "random": begin
        // every counter, every status bit and error path
        require("count_rx_cells", model.n_counted[CntRxCells]);
        require("count_accepted", model.n_counted[CntAccepted]);
        require("count_refused", model.n_counted[CntRefused]);
        require("count_crc_errs", model.n_counted[CntCrcErrs]);
        require("count_truncated", model.n_counted[CntTruncated]);
        require("count_stray", model.n_counted[CntStray]);
        require("count_tx_cells", model.n_counted[CntTxCells]);
        require("status_full", model.n_full);
        require("release_empty", model.n_release_empty);
        require("release_bad", model.n_release_bad);
        require("pslverr", cov_pslverr);
        require("irq", cov_irq);
        require("counter_clears", cov_clear);
      end
      "saturate": begin
        for (int k = 0; k < NumCounters; k++) begin
          require($sformatf("saturated_%s", counter_names[k]), model.n_saturated[k]);
          require($sformatf("saturation_checked_%s", counter_names[k]), sat_checked[k]);
        end
        require("fill_limit", cov_fill_limit);
      end
      "clear_edge": begin
        require("clear_at_event", model.n_clear_at_event);
        require("w1c_at_set", model.n_w1c_at_set);
        require("crc_err", model.n_crc);
      end
      "offset_live": begin
        require("accepted", model.n_accept);
        require("offset_changes", cov_offset_changes);
      end
      "reset_pulse_setup", "reset_pulse_access": begin
        if (pulses_landed != PulseRepeats)
          fail($sformatf("reset pulse: %0d of %0d pulses landed", pulses_landed, PulseRepeats));
        require("reset_pulses", pulses_landed);
        require("reset_pulses_after_cfg_err", pulses_cfg_err);
        require("reset_clk", cov_clk_reset);
      end
      default: ;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = DefaultFrames;
    if (!$value$plusargs("max_edges=%d", edge_budget)) edge_budget = 0;
    if (!$value$plusargs("clk_pulse_min=%d", clk_pulse_min)) clk_pulse_min = 0;
    process::self().srandom(seed);
    if (edge_budget == 0) edge_budget = frames_wanted * 200 + 200000;
    $display("opc bench: test %s seed %0d QUEUE_SLOTS %0d line half period %0d ps", test_name,
             seed, QUEUE_SLOTS, line_half_ps);
    run_test();
    check_line_cells();
    check_outcome();
    finish_test(1, "");
  end

endmodule
