// Block bench of the input port controller ucs_ipc: a UTOPIA PHY model on line_clk, a frame
// start plan and a link-side responder with per-frame acknowledgement patterns on clk, an APB
// master; the reference model is the scoreboard of utp_rx_enb_n at every line edge and of
// data_out, irq and every APB response at every clk edge, counters and status included.
module ucs_ipc_tb #(
    parameter int HDR_FORMAT   = 0,
    parameter int TBL_VPI_BITS = 2,
    parameter int TBL_VCI_BITS = 6,
    parameter int HI_SLOTS     = 8,
    parameter int LO_SLOTS     = 8
);
  import ucs_ipc_tb_pkg::*;
  import ucs_lnk_tx_model_pkg::*;
  import ucs_ipc_model_pkg::*;

  localparam int MaxPrinted = 10;
  localparam int TblEntries = 1 << (TBL_VPI_BITS + TBL_VCI_BITS);

  // ---------------------------------------------------------------- clocks and pins
  logic clk = 1'b0, line_clk = 1'b0;
  logic rst_n = 1'b0, line_rst_n = 1'b0;
  logic frame_start = 1'b0;
  logic ack_to_input = 1'b0;
  wire [7:0] data_out;
  wire irq;
  longint clk_ps = 2000, line_ps = 10000, line_phase_ps = 0;

  ucs_apb_if apb (.pclk(clk));
  ucs_utopia_rx_phy phy (.line_clk(line_clk));

  ucs_ipc #(
      .HDR_FORMAT  (HDR_FORMAT),
      .TBL_VPI_BITS(TBL_VPI_BITS),
      .TBL_VCI_BITS(TBL_VCI_BITS),
      .HI_SLOTS    (HI_SLOTS),
      .LO_SLOTS    (LO_SLOTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .line_clk    (line_clk),
      .line_rst_n  (line_rst_n),
      .utp_rx_data (phy.rx_data),
      .utp_rx_soc  (phy.rx_soc),
      .utp_rx_clav (phy.rx_clav),
      .utp_rx_enb_n(phy.rx_enb_n),
      .frame_start (frame_start),
      .data_out    (data_out),
      .ack_to_input(ack_to_input),
      .psel        (apb.psel),
      .penable     (apb.penable),
      .pwrite      (apb.pwrite),
      .paddr       (apb.paddr),
      .pwdata      (apb.pwdata),
      .prdata      (apb.prdata),
      .pready      (apb.pready),
      .pslverr     (apb.pslverr),
      .irq         (irq)
  );

  // clocks from picosecond periods with a random phase of line_clk; the periods are plusargs
  // and never zero, which Verilator cannot see
  // verilator lint_off ZERODLY
  initial begin
    #1ps;  // edges never at time zero
    forever begin
      clk = 1'b1;
      #(clk_ps / 2 * 1ps);
      clk = 1'b0;
      #((clk_ps - clk_ps / 2) * 1ps);
    end
  end
  initial begin
    #((1 + line_phase_ps) * 1ps);
    forever begin
      line_clk = 1'b1;
      #(line_ps / 2 * 1ps);
      line_clk = 1'b0;
      #((line_ps - line_ps / 2) * 1ps);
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

  // ---------------------------------------------------------------- model and sampling
  // Around a reset of line_rst_n alone the specification lets a cell near the reset be kept
  // or lost: the bench then runs copies of the model that try every instant for the clk
  // side's crossing reset inside that window, drops every copy that mismatches the design
  // or whose outcome the window does not allow, and merges copies that have become alike.
  // model is the first copy still standing; every check reads it.
  ucs_ipc_model model = new(HDR_FORMAT, TBL_VPI_BITS, TBL_VCI_BITS, HI_SLOTS, LO_SLOTS);
  ucs_ipc_model models[$];
  int copies_made = 0, copies_max = 1, outcomes_other = 0;
  clk_in_t  smp_in;
  clk_out_t smp_out;
  longint   smp_time = 0;
  longint clk_edges = 0, line_edges = 0;
  bit smp_clav, smp_soc;
  logic [7:0] smp_data;
  longint line_edge_time[4];  // times of line edges u, u-1, u-2, u-3

  // the bench samples rst_n like any pin (the design takes it asynchronously)
  // verilator lint_off SYNCASYNCNET
  initial
    forever begin
      @(posedge clk);
      smp_in <= '{
          rst_n,
          frame_start,
          ack_to_input,
          apb.psel,
          apb.penable,
          apb.pwrite,
          apb.paddr,
          apb.pwdata
      };
      smp_out <= '{data_out, apb.pready, apb.pslverr, irq, apb.prdata};
      smp_time <= longint'($time / 1ps);
      clk_edges <= clk_edges + 1;
    end
  // verilator lint_on SYNCASYNCNET
  initial
    forever begin
      @(posedge line_clk);
      smp_clav <= phy.rx_clav;
      smp_soc <= phy.rx_soc;
      smp_data <= phy.rx_data;
      line_edge_time[3] <= line_edge_time[2];
      line_edge_time[2] <= line_edge_time[1];
      line_edge_time[1] <= line_edge_time[0];
      line_edge_time[0] <= longint'($time / 1ps);
      line_edges <= line_edges + 1;
    end

  // line side: the enable after each line edge against the cycle model
  longint enb_checked = 0;
  initial
    forever begin
      bit expect_enb_n;
      @(negedge line_clk);
      if (line_edges < 4) continue;
      // every copy takes the edge; the line side is the same in all of them
      foreach (models[k]) begin
        bit enb_n;
        enb_n = models[k].line_step_at(
            smp_clav,
            smp_soc,
            smp_data,
            line_edge_time[0],
            line_edge_time[1],
            longint'($time / 1ps),
            line_edge_time[0] + line_ps,
            line_edge_time[2]
        );
        if (k == 0) expect_enb_n = enb_n;
      end
      enb_checked++;
      if (phy.rx_enb_n !== expect_enb_n)
        fail($sformatf(
             "line edge %0d: utp_rx_enb_n %b, model %b", line_edges + 1, phy.rx_enb_n, expect_enb_n
             ));
    end

  // ---------------------------------------------------------------- frames and acknowledgement
  int frame_len = 64, cut_pct = 0, to_next_fs = 0, frames = 0, shorts = 0;
  bit frames_on = 0;
  ucs_ipc_ack_pattern ack_pat = new();
  bit ack_level = 1, ack_noise = 0;
  int ack_lead = 15;  // edges after t0 at which the frame's level starts (inside every window)
  int to_level = -1;
  bit next_level = 1;
  // Frame starts that a directed test places at given edges (the model's edge numbers); each
  // starts a frame as any other, and the frames of frame_len follow from it while frames_on.
  longint fs_plan[$];

  function automatic void drive_frames();
    bit planned = fs_plan.size() > 0 && fs_plan[0] == model.edge_no + 1;
    frame_start = 1'b0;
    if (planned) void'(fs_plan.pop_front());
    if (frames_on || planned) begin
      if (to_next_fs > 0) to_next_fs--;
      if (planned) to_next_fs = 0;
      if (to_next_fs == 0) begin
        frame_start = 1'b1;
        frames++;
        next_level = ack_pat.next_level();
        to_level   = ack_lead;
        if (cut_pct > 0 && $urandom_range(0, 99) < cut_pct) begin
          to_next_fs = $urandom_range(1, 56);
          shorts++;
        end else begin
          to_next_fs = frame_len;
        end
      end
    end
    if (to_level > 0) to_level--;
    if (to_level == 0) begin
      ack_level = next_level;
      to_level  = -1;
    end
    ack_to_input = ack_noise ? ($urandom_range(0, 3) == 0 ? 1'($urandom) : ack_level) : ack_level;
  endfunction

  // Every complete cell on the link through a decoder with its own CRC (independent of the
  // transmitter model's); a cut ends the cell in the decoder.
  ucs_ipc_link_decoder link_dec = new();
  int link_cells_ok = 0, link_cells_bad = 0;
  bit keep_link_cells = 0;  // a directed test reads the complete cells back
  link_cell_t link_cells_kept[$];
  function automatic void decode_link();
    // a reset since the last edge ends the cell on the link (data_out cleared at once)
    if (model.low_in(model.rst_view, model.edge_time, smp_time)) begin
      link_dec.in_cell = 0;
      return;
    end
    if (model.lnk.cut_out && link_dec.in_cell) link_dec.finish(0);
    link_dec.step(clk_edges, smp_in.frame_start, smp_out.data_out);
    while (link_dec.cells.size() > 0) begin
      link_cell_t cell_seen = link_dec.cells.pop_front();
      if (!cell_seen.complete) continue;
      if (keep_link_cells) link_cells_kept.push_back(cell_seen);
      if (cell_seen.crc_ok && cell_seen.pad[0] == 8'h00 && cell_seen.pad[1] == 8'h00 &&
          cell_seen.tag[0] && cell_seen.routing[0])
        link_cells_ok++;
      else begin
        link_cells_bad++;
        fail($sformatf(
             "edge %0d: a cell of %0d bytes on the link with a bad CRC, pad or tag",
             clk_edges,
             CellBytes
             ));
      end
    end
  endfunction

  // Every copy of the model takes the edge; a copy that mismatches, or whose reset outcome the
  // specification does not allow, is dropped; the mismatch is reported when none is left.
  function automatic string step_models();
    ucs_ipc_model standing[$];
    string first_what = "";
    foreach (models[k]) begin
      string what = models[k].step(smp_in, smp_out, smp_time);
      if (what == "" && models[k].spec_invalid)
        what = {"reset outcome outside the specification's window: ", models[k].invalid_why};
      if (what == "") standing.push_back(models[k]);
      else if (first_what == "") first_what = what;
    end
    if (standing.size() == 0) begin
      // keep the first copy, so that the run goes on comparing
      models[0].spec_invalid = 0;
      standing.push_back(models[0]);
      models = standing;
      model  = models[0];
      return first_what;
    end
    // copies that have become alike once every announced reset is over: one is enough
    if (standing.size() > 1 && smp_time > standing[0].views_settled + 4 * line_ps) begin
      ucs_ipc_model distinct[$];
      string sigs[$];
      foreach (standing[k]) begin
        string sig = standing[k].signature();
        bit seen = 0;
        foreach (sigs[j]) if (sigs[j] == sig) seen = 1;
        if (!seen) begin
          sigs.push_back(sig);
          distinct.push_back(standing[k]);
        end
      end
      standing = distinct;
    end
    if (standing[0] != models[0]) outcomes_other++;
    models = standing;
    model  = models[0];
    return "";
  endfunction

  // ---------------------------------------------------------------- clk side loop
  // a directed phase names itself in front of the model's mismatches
  string  check_context = "";
  longint edges_compared = 0;
  longint clk_watchdog = 2000000;
  initial
    forever begin
      string what;
      @(negedge clk);
      if (clk_edges < 2) continue;
      decode_link();
      what = step_models();
      edges_compared++;
      if (what != "") fail($sformatf("%sedge %0d: %s", check_context, clk_edges, what));
      drive_frames();
      if (clk_edges > clk_watchdog) begin
        print_metrics();
        finish_test(0, $sformatf("cycle watchdog: %0d clk edges", clk_edges));
      end
    end

  // ---------------------------------------------------------------- connections and cells
  ucs_ipc_cell_builder builder = new(HDR_FORMAT, TBL_VPI_BITS, TBL_VCI_BITS);

  function automatic int index_of(logic [11:0] vpi, logic [15:0] vci);
    int index = 0;
    for (int b = TBL_VPI_BITS - 1; b >= 0; b--) index = index * 2 + int'(vpi[b]);
    for (int b = TBL_VCI_BITS - 1; b >= 0; b--) index = index * 2 + int'(vci[b]);
    return index;
  endfunction

  // ---------------------------------------------------------------- APB
  // The model judges every response; the bench keeps the longest wait it saw.
  // One process makes every transfer, so that the master's code exists once (the simulator
  // inlines every call of a task); the callers hand it the request and wait.
  int unsigned apb_max_wait = 0;
  bit apb_req_write = 0, apb_busy = 0;
  logic [11:0] apb_req_addr = 12'h000;
  logic [31:0] apb_req_wdata = 32'h0, apb_rsp_rdata;
  logic apb_rsp_err;
  event apb_go;
  initial
    forever begin
      @(apb_go);
      apb.transfer(apb_req_write, apb_req_addr, apb_req_wdata, apb_rsp_rdata, apb_rsp_err);
      if (apb.last_wait_cycles > apb_max_wait) apb_max_wait = apb.last_wait_cycles;
      if (apb_rsp_err === 1'bx) fail("PSLVERR unknown");
      apb_busy = 0;
    end
  // A transfer handed to the master without waiting for it: made at the next falling clk edge,
  // so that its setup edge is the rising edge after the next one. apb_finish waits for it.
  function automatic void apb_start(bit is_write, logic [11:0] addr, logic [31:0] wdata);
    if (apb_busy) fail("bench: an APB transfer started while another is in progress");
    apb_req_write = is_write;
    apb_req_addr = addr;
    apb_req_wdata = wdata;
    apb_busy = 1;
    ->apb_go;
  endfunction
  task automatic apb_finish();
    wait (!apb_busy);
  endtask
  task automatic apb_access(bit is_write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    apb_start(is_write, addr, wdata);
    apb_finish();
    rdata = apb_rsp_rdata;
  endtask
  task automatic reg_write(logic [11:0] addr, logic [31:0] value);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] unused_rdata;
    // verilator lint_on UNUSEDSIGNAL
    apb_access(1'b1, addr, value, unused_rdata);
  endtask
  task automatic reg_read(logic [11:0] addr, output logic [31:0] value);
    apb_access(1'b0, addr, 32'h0, value);
  endtask

  task automatic write_entry(int index, ipc_conn_t c);
    reg_write(RegTblAddr, index);
    reg_write(RegTblData0, {c.dest, c.vpi, c.vci});
    reg_write(RegTblData1, {c.valid, 2'b00, c.prio, c.ovpi, c.ovci});
  endtask

  // Every entry, in one run of auto-incremented writes.
  task automatic write_table(int valid_pct);
    reg_write(RegTblAddr, 0);
    for (int index = 0; index < TblEntries; index++) begin
      ipc_conn_t c;
      c = random_conn(index, $urandom_range(0, 99) < valid_pct);
      builder.conns[index] = c;
      reg_write(RegTblData0, {c.dest, c.vpi, c.vci});
      reg_write(RegTblData1, {c.valid, 2'b00, c.prio, c.ovpi, c.ovci});
    end
  endtask

  task automatic read_all_counters();
    // the model compares every read; the bench does not look at the value
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    for (int k = 0; k < NumCounters; k++) reg_read(RegCntBase + 12'(4 * k), value);
    reg_read(RegStatus, value);
    reg_read(RegState, value);
    reg_read(RegMissHdr, value);
  endtask

  // ---------------------------------------------------------------- resets
  // The clocks' edges are at known instants: clk rises at 1 + k * clk_ps ps, line_clk at 1 +
  // line_phase_ps + k * line_ps, and each falls half a period later. A reset pin changes
  // only away from every edge of both clocks, so that each edge sees it unambiguously.
  function automatic longint now_ps();
    return longint'($time / 1ps);
  endfunction

  function automatic bit near_edge(longint t);
    longint clk_at = (t - 1) % clk_ps;
    longint line_at = ((t - 1 - line_phase_ps) % line_ps + line_ps) % line_ps;
    if (clk_at < 3 || clk_at > clk_ps - 3 || (clk_at > clk_ps / 2 - 3 && clk_at < clk_ps / 2 + 3))
      return 1;
    if (line_at < 3 || line_at > line_ps - 3 ||
        (line_at > line_ps / 2 - 3 && line_at < line_ps / 2 + 3))
      return 1;
    return 0;
  endfunction

  function automatic longint off_edges(longint t);
    while (near_edge(t)) t += 3;
    return t;
  endfunction

  // The release of a pin: the first falling edge of its own clock after t (a synchronous
  // release), moved off the other clock's edges by a few ps.
  function automatic longint release_after(bit line_pin, longint t);
    longint base = line_pin ? 1 + line_phase_ps + line_ps / 2 : 1 + clk_ps / 2;
    longint period = line_pin ? line_ps : clk_ps;
    longint fall_edge = base + ((t - base) / period + 1) * period;
    return off_edges(fall_edge + 1);
  endfunction

  // One reset of rst_n, of line_rst_n or of both: each pin falls at its instant and rises at
  // the first falling edge of its own clock at least its low time later; every copy of the
  // model is told before. For line_rst_n (unless rst_n clears the clk side after it), copies
  // of every model try the clk side's crossing fall at other instants across the specification's window (from 8 line periods before to
  // 4 clk periods after), each outcome then judged by the window and by the design's pins.
  int started_at_rst_fall = 0;
  // One process makes every reset, so that its code exists once (the simulator inlines
  // every call of a task); reset_pins hands it the request and waits.
  bit req_rst, req_line, reset_busy = 0;
  longint req_rst_fall, req_rst_low, req_line_fall, req_line_low;
  event reset_go;
  // A reset handed to the reset process without waiting for its end; reset_finish waits.
  function automatic void reset_start(bit use_rst, longint rst_fall, longint rst_low, bit use_line,
                                      longint line_fall, longint line_low);
    req_rst = use_rst;
    req_rst_fall = rst_fall;
    req_rst_low = rst_low;
    req_line = use_line;
    req_line_fall = line_fall;
    req_line_low = line_low;
    reset_busy = 1;
    ->reset_go;
  endfunction
  task automatic reset_finish();
    wait (!reset_busy);
  endtask

  task automatic reset_pins(bit use_rst, longint rst_fall, longint rst_low, bit use_line,
                            longint line_fall, longint line_low);
    reset_start(use_rst, rst_fall, rst_low, use_line, line_fall, line_low);
    reset_finish();
  endtask
  initial
    forever begin
      @(reset_go);
      make_reset(req_rst, req_rst_fall, req_rst_low, req_line, req_line_fall, req_line_low);
      reset_busy = 0;
    end
  task automatic make_reset(bit use_rst, longint rst_fall, longint rst_low, bit use_line,
                            longint line_fall, longint line_low);
    longint rst_rise = use_rst ? release_after(0, rst_fall + rst_low) : 0;
    longint line_rise = use_line ? release_after(1, line_fall + line_low) : 0;
    longint step = line_ps < 2 * clk_ps ? clk_ps / 2 : (line_ps - clk_ps) / 2;
    // a line reset that rst_n does not clear after it: only then can a cell's fate differ
    bit try_instants = use_line && !(use_rst && rst_rise > line_fall);
    ucs_ipc_model grown[$];
    if (try_instants && line_fall - now_ps() < 8 * line_ps + clk_ps)
      fail("bench: a line reset announced too late for the copies of the model");
    foreach (models[k]) begin
      if (try_instants)
        for (longint shift = -8 * line_ps; shift <= 4 * clk_ps + 1; shift += step)
        if (shift != 0) begin
          ucs_ipc_model twin = models[k].copy();
          twin.announce_pulse(1, line_fall, line_rise, shift);
          if (use_rst) twin.announce_pulse(0, rst_fall, rst_rise, 0);
          grown.push_back(twin);
          copies_made++;
        end
      if (use_line) models[k].announce_pulse(1, line_fall, line_rise, 0);
      if (use_rst) models[k].announce_pulse(0, rst_fall, rst_rise, 0);
    end
    foreach (grown[k]) models.push_back(grown[k]);
    if (models.size() > copies_max) copies_max = models.size();
    // every instant lies ahead, so no delay is zero, which the linter cannot see
    // verilator lint_off ZERODLY
    fork
      if (use_rst) begin
        #((rst_fall - now_ps()) * 1ps);
        rst_n = 1'b0;
        started_at_rst_fall = phy.entries_started;
        #((rst_rise - rst_fall) * 1ps);
        rst_n = 1'b1;
      end
      if (use_line) begin
        #((line_fall - now_ps()) * 1ps);
        line_rst_n = 1'b0;
        #((line_rise - line_fall) * 1ps);
        line_rst_n = 1'b1;
      end
    join
    // verilator lint_on ZERODLY
  endtask

  // An instant for a reset to fall: at least lead line periods from now (the copies need the
  // announcement before the earliest instant they try), off every clock edge.
  function automatic longint fall_in(int lead_line_periods, longint spread_ps);
    longint spread = longint'($urandom) % (spread_ps + 1);
    return off_edges(now_ps() + lead_line_periods * line_ps + spread);
  endfunction

  // A low time: often shorter than one cycle of the pin's clock (the release is then at the
  // first falling edge of its clock after the fall), otherwise a few cycles.
  function automatic longint low_time(bit line_pin);
    longint period = line_pin ? line_ps : clk_ps;
    if ($urandom_range(0, 1) == 0) return 0;
    return period * longint'($urandom_range(1, 6));
  endfunction

  task automatic joint_reset(int line_cycles);
    longint fall = fall_in(0, clk_ps);
    reset_pins(1, fall, line_cycles * line_ps, 1, fall, line_cycles * line_ps);
  endtask

  task automatic wait_clk(int edges);
    repeat (edges) @(negedge clk);
  endtask

  task automatic wait_line_idle();
    while (!phy.idle()) @(negedge clk);
    wait_clk(300);
  endtask

  // ---------------------------------------------------------------- knobs and metrics
  int seed = 1;
  function automatic void print_metrics();
    $display("METRIC ipc_clk_edges_compared %0d", edges_compared);
    $display("METRIC ipc_line_edges_compared %0d", enb_checked);
    $display("METRIC ipc_cells_sent %0d", builder.cells_sent);
    $display("METRIC ipc_phy_back_to_back %0d", phy.back_to_back);
    $display("METRIC ipc_frames %0d", frames);
    $display("METRIC ipc_launches %0d", model.launched_cells.size());
    $display("METRIC ipc_commits %0d", model.n_commits);
    $display("METRIC ipc_replacements %0d", model.n_replacements);
    $display("METRIC ipc_apb_transfers %0d reads checked %0d", model.apb_transfers,
             model.apb_reads_checked);
    $display("METRIC ipc_table_unknown %0d", model.table_unknown);
    $display("METRIC ipc_link_cells_crc_ok %0d", link_cells_ok);
    $display("METRIC ipc_reset_model_copies %0d made, %0d at most, %0d other outcomes",
             copies_made, copies_max, outcomes_other);
    $display(
        "METRIC ipc_resets line %0d clk %0d, events abandoned %0d, cells cut %0d, words flushed %0d",
        model.n_line_resets, model.n_clk_resets, model.n_abandoned, model.n_cut_cells,
        model.n_flushed_words);
    $display("METRIC ipc_clear_with_event %0d", model.n_clear_with_event);
    // what a drain waits for, shown when a run ends at the watchdog
    $display(
        "METRIC ipc_drain phy left %0d queued %0d, words %0d, entries %0d, fills %0d %0d, in flight %0d",
        phy.cur_left, phy.len_q.size(), model.words.size(), model.pipe.size(), model.q_hi.size(),
        model.q_lo.size(), model.in_flight);
    $display("METRIC ipc_apb_max_wait %0d", apb_max_wait);
    for (int k = 0; k < NumCounters; k++)
    $display("METRIC ipc_counter_%0d %0d", k, model.regs.cnt[k]);
    $display("METRIC ipc_mismatches %0d", errors);
  endfunction

  // Standard start: reset, registers, the whole table, enable.
  task automatic bring_up(bit deploy_fabric, int valid_pct);
    joint_reset(3);
    wait_clk(4);
    write_table(valid_pct);
    reg_write(RegCtrl, {24'h0, 4'(seed % 16), 1'b0, deploy_fabric, 1'b1, 1'b1});
    reg_write(RegLaunch, deploy_fabric ? 6 : 1);
    reg_write(RegAck, deploy_fabric ? 37 : 32);
    reg_write(RegFrameLen, frame_len);
    frames_on  = 1;
    to_next_fs = 5;
  endtask

  // ---------------------------------------------------------------- cover points
  // Each counted at the model's events; the bench fails when a point its test plan names was
  // never hit (cover property counts go to the coverage data as well).
  typedef enum int {
    CV_RX_CELLS,
    CV_RX_SHORT,
    CV_RX_LONG,
    CV_HEC_ERR,
    CV_HEC_CORR,
    CV_UNASSIGNED,
    CV_MISS,
    CV_QDROP_HI,
    CV_QDROP_LO,
    CV_CLP_DROP,
    CV_QUEUED,
    CV_LAUNCHED,
    CV_DELIVERED,
    CV_RETRIES,
    CV_RETRY_DROPS,
    CV_RX_ORPHAN,
    CV_MODE_DETECT,
    CV_MODE_CORRECT,
    CV_REPLACEMENT,
    CV_CUT,
    CV_CFG_ERR,
    CV_IRQ,
    CV_BACK_TO_BACK,
    CV_TABLE_WRITE_LIVE,
    CV_PSLVERR,
    CV_COUNT
  } cover_e;
  int cover_hits[CV_COUNT];
  regs_t cover_prev;
  bit cover_prev_mode = 0;
  int replacements_seen = 0;
  int back_to_back_seen = 0;
  bit cv_event[CV_COUNT];

  initial
    forever begin
      @(negedge clk);
      if (clk_edges > 2) begin
        foreach (cv_event[k]) cv_event[k] = 0;
        for (int k = 0; k < NumCounters; k++)
        if (model.regs.cnt[k] > cover_prev.cnt[k]) cv_event[k] = 1;
        if (model.mode_detect && !cover_prev_mode) cv_event[CV_MODE_DETECT] = 1;
        if (!model.mode_detect && cover_prev_mode) cv_event[CV_MODE_CORRECT] = 1;
        if (model.n_replacements > replacements_seen) cv_event[CV_REPLACEMENT] = 1;
        if (model.regs.status[StCut] && !cover_prev.status[StCut]) cv_event[CV_CUT] = 1;
        if (model.regs.status[StCfgErr] && !cover_prev.status[StCfgErr]) cv_event[CV_CFG_ERR] = 1;
        if (irq) cv_event[CV_IRQ] = 1;
        if (smp_out.pslverr && smp_out.pready) cv_event[CV_PSLVERR] = 1;
        if (phy.back_to_back > back_to_back_seen) cv_event[CV_BACK_TO_BACK] = 1;
        back_to_back_seen = phy.back_to_back;
        foreach (cv_event[k]) if (cv_event[k]) cover_hits[k]++;
        cover_prev = model.regs;
        cover_prev_mode = model.mode_detect;
        replacements_seen = model.n_replacements;
      end
    end
  c_rx_cells :
  cover property (@(posedge clk) cv_event[CV_RX_CELLS]);
  c_rx_short :
  cover property (@(posedge clk) cv_event[CV_RX_SHORT]);
  c_rx_long :
  cover property (@(posedge clk) cv_event[CV_RX_LONG]);
  c_hec_err :
  cover property (@(posedge clk) cv_event[CV_HEC_ERR]);
  c_hec_corr :
  cover property (@(posedge clk) cv_event[CV_HEC_CORR]);
  c_unassigned :
  cover property (@(posedge clk) cv_event[CV_UNASSIGNED]);
  c_miss :
  cover property (@(posedge clk) cv_event[CV_MISS]);
  c_qdrop_hi :
  cover property (@(posedge clk) cv_event[CV_QDROP_HI]);
  c_qdrop_lo :
  cover property (@(posedge clk) cv_event[CV_QDROP_LO]);
  c_clp_drop :
  cover property (@(posedge clk) cv_event[CV_CLP_DROP]);
  c_queued :
  cover property (@(posedge clk) cv_event[CV_QUEUED]);
  c_launched :
  cover property (@(posedge clk) cv_event[CV_LAUNCHED]);
  c_delivered :
  cover property (@(posedge clk) cv_event[CV_DELIVERED]);
  c_retries :
  cover property (@(posedge clk) cv_event[CV_RETRIES]);
  c_retry_drops :
  cover property (@(posedge clk) cv_event[CV_RETRY_DROPS]);
  c_rx_orphan :
  cover property (@(posedge clk) cv_event[CV_RX_ORPHAN]);
  c_mode_detect :
  cover property (@(posedge clk) cv_event[CV_MODE_DETECT]);
  c_mode_correct :
  cover property (@(posedge clk) cv_event[CV_MODE_CORRECT]);
  c_replacement :
  cover property (@(posedge clk) cv_event[CV_REPLACEMENT]);
  c_cut :
  cover property (@(posedge clk) cv_event[CV_CUT]);
  c_cfg_err :
  cover property (@(posedge clk) cv_event[CV_CFG_ERR]);
  c_irq :
  cover property (@(posedge clk) cv_event[CV_IRQ]);
  c_pslverr :
  cover property (@(posedge clk) cv_event[CV_PSLVERR]);

  function automatic void require(cover_e point);
    if (cover_hits[point] == 0) fail($sformatf("cover point %s never hit", point.name()));
  endfunction

  // ---------------------------------------------------------------- counter deposits
  // The saturate test's only reach into the design: the hierarchical paths of the sixteen
  // counter flops of the register file, in register map order (the model's Cnt* indices). A
  // force and an immediate release leave the value in the flop until its next assignment. The
  // deposit is made between a falling and the next rising clk edge, after the model's step of
  // that falling edge, at a quiet moment (no APB transfer, no counter event due), so the model
  // and the design count every later event from the same value.
  logic [31:0] deposit_value = 32'h0;
  // A quarter period after a falling clk edge: the model has taken that edge, the design's
  // next rising edge is still to come. The clk period is a plusarg and never zero, which the
  // linter cannot see.
  // verilator lint_off ZERODLY
  task automatic past_negedge();
    @(negedge clk);
    #((clk_ps / 4) * 1ps);
  endtask
  // verilator lint_on ZERODLY

  task automatic deposit_counter(int index, logic [31:0] value);
    past_negedge();
    deposit_value = value;
    case (index)
      CntRxCells: begin
        dut.u_regs.reg_cnt_q[0] = deposit_value;
      end
      CntRxShort: begin
        dut.u_regs.reg_cnt_q[1] = deposit_value;
      end
      CntRxLong: begin
        dut.u_regs.reg_cnt_q[2] = deposit_value;
      end
      CntHecErr: begin
        dut.u_regs.reg_cnt_q[3] = deposit_value;
      end
      CntHecCorr: begin
        dut.u_regs.reg_cnt_q[4] = deposit_value;
      end
      CntUnassigned: begin
        dut.u_regs.reg_cnt_q[5] = deposit_value;
      end
      CntMiss: begin
        dut.u_regs.reg_cnt_q[6] = deposit_value;
      end
      CntQdropHi: begin
        dut.u_regs.reg_cnt_q[7] = deposit_value;
      end
      CntQdropLo: begin
        dut.u_regs.reg_cnt_q[8] = deposit_value;
      end
      CntClpDrop: begin
        dut.u_regs.reg_cnt_q[9] = deposit_value;
      end
      CntQueued: begin
        dut.u_regs.reg_cnt_q[10] = deposit_value;
      end
      CntLaunched: begin
        dut.u_regs.reg_cnt_q[11] = deposit_value;
      end
      CntDelivered: begin
        dut.u_regs.reg_cnt_q[12] = deposit_value;
      end
      CntRetries: begin
        dut.u_regs.reg_cnt_q[13] = deposit_value;
      end
      CntRetryDrops: begin
        dut.u_regs.reg_cnt_q[14] = deposit_value;
      end
      CntRxOrphan: begin
        dut.u_regs.reg_cnt_q[15] = deposit_value;
      end
      default: fail($sformatf("deposit into an unknown counter %0d", index));
    endcase
    foreach (models[k]) models[k].set_counter(index, value);
    cover_prev.cnt[index] = value;  // a deposit is no counted event
  endtask

  // ---------------------------------------------------------------- stimulus helpers
  // The builder makes each entry; these hand it to the PHY model. A call site draws its
  // random arguments as for any module function, the builder draws the rest.
  function automatic ipc_conn_t random_conn(int index, bit valid);
    return builder.random_conn(index, valid);
  endfunction

  function automatic int valid_index(int want_prio);
    return builder.valid_index(want_prio);
  endfunction

  function automatic void push_conn_cell(int index, int clp, int gap);
    builder.push_conn_cell(index, clp);
    phy.push_words(builder.words, gap);
  endfunction

  function automatic void push_hit(int want_prio, int clp, int gap);
    builder.push_hit(want_prio, clp);
    phy.push_words(builder.words, gap);
  endfunction

  function automatic void push_miss(int gap);
    builder.push_miss();
    phy.push_words(builder.words, gap);
  endfunction

  function automatic void push_unassigned(bit clp, int gap);
    builder.push_unassigned(clp);
    phy.push_words(builder.words, gap);
  endfunction

  function automatic bit push_errored(int index, int bit_a, int bit_b, int gap);
    bit single = builder.push_errored(index, bit_a, bit_b);
    phy.push_words(builder.words, gap);
    return single;
  endfunction

  function automatic void push_length(int octets, bit with_soc, int gap);
    builder.push_length(octets, with_soc);
    phy.push_words(builder.words, gap);
  endfunction

  // Until the PHY, the crossing, the pipeline and the queues are empty and nothing is in
  // flight; a design that never drains is caught by the cycle watchdog.
  task automatic wait_drain();
    while (!phy.idle() || model.pipe.size() > 0 || model.words.size() > 0 ||
           model.q_hi.size() + model.q_lo.size() > 0 || model.in_flight)
      @(negedge clk);
    wait_clk(200);
  endtask

  // Counters, status and state read back (the model compares every read), and the identities
  // of the specification's "Counters" section on the model's values.
  task automatic final_reads();
    read_all_counters();
  endtask

  function automatic void check_identities();
    logic [31:0] c[NumCounters] = model.regs.cnt;
    if (c[CntRxCells] != c[CntHecErr] + c[CntUnassigned] + c[CntMiss] + c[CntClpDrop] +
        c[CntQdropHi] + c[CntQdropLo] + c[CntQueued])
      fail("RX_CELLS is not the sum of its outcomes");
    if (c[CntQueued] != c[CntDelivered] + c[CntRetryDrops] + model.q_hi.size() + model.q_lo.size())
      fail("QUEUED is not DELIVERED + RETRY_DROPS + the fills");
    if (c[CntLaunched] != c[CntDelivered] + c[CntRetryDrops] + c[CntRetries] + model.in_flight)
      fail("LAUNCHED is not DELIVERED + RETRY_DROPS + RETRIES + in flight");
  endfunction

  task automatic random_reads(int count);
    // the model compares every read; the value is not looked at here
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    logic [11:0] addrs[6] = '{
        RegState,
        RegStatus,
        RegCntBase,
        RegCntBase + 12'h2C,
        RegMissHdr,
        RegCntBase + 12'h30
    };
    repeat (count) begin
      reg_read(addrs[$urandom_range(0, 5)], value);
      wait_clk($urandom_range(0, 40));
    end
  endtask

  // ---------------------------------------------------------------- tests
  bit deploy = 0;
  int cells = 100, gap_max = 0, limit = 0;

  task automatic t_back_to_back();
    for (int n = 0; n < cells; n++) push_hit(-1, 0, 0);
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntRxCells] != cells)
      fail($sformatf("received: %0d cells of %0d", model.regs.cnt[CntRxCells], cells));
    // full line rate at the target ratio (a cell each 265 clk edges, a frame of 64): no loss
    if (line_ps * 53 >= clk_ps * frame_len && model.regs.cnt[CntDelivered] != cells)
      fail($sformatf(
           "%0d of %0d cells delivered at full line rate", model.regs.cnt[CntDelivered], cells));
    if (phy.back_to_back != cells - 1)
      fail($sformatf("%0d of %0d cells back to back on UTOPIA", phy.back_to_back, cells - 1));
    require(CV_QUEUED);
    require(CV_DELIVERED);
    require(CV_BACK_TO_BACK);
  endtask

  // Every single-bit error of the 40-bit code word, each after a correct cell (so in
  // CORRECTION mode), then a second error right after a corrected one (DETECTION), then
  // double-bit errors.
  task automatic t_hec();
    int corr_expected = 0, err_expected = 0;
    bit correct_on = $urandom_range(0, 1) != 0;
    if ($test$plusargs("hec_off")) correct_on = 0;
    if ($test$plusargs("hec_on")) correct_on = 1;
    reg_write(RegCtrl, {24'h0, 4'(seed % 16), 1'b0, deploy, correct_on, 1'b1});
    for (int b = 0; b < 40; b++) begin
      push_hit(-1, 0, 0);
      void'(push_errored(valid_index(-1), b, -1, 0));
      if (correct_on) corr_expected++;
      else err_expected++;
    end
    // two single-bit errors in a row: the second one finds DETECTION mode
    for (int n = 0; n < 10; n++) begin
      push_hit(-1, 0, 0);
      void'(push_errored(valid_index(-1), $urandom_range(0, 39), -1, 0));
      void'(push_errored(valid_index(-1), $urandom_range(0, 39), -1, 0));
      if (correct_on) corr_expected++;
      else err_expected++;
      err_expected++;
    end
    // double-bit errors from CORRECTION mode: detected unless the syndrome is a single bit's
    for (int n = 0; n < 30; n++) begin
      int bit_a = $urandom_range(0, 39), bit_b = (bit_a + $urandom_range(1, 39)) % 40;
      push_hit(-1, 0, 0);
      // a double error whose syndrome is a single bit's is miscorrected, as I.432 allows
      if (push_errored(valid_index(-1), bit_a, bit_b, 0) && correct_on) corr_expected++;
      else err_expected++;
    end
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntHecCorr] != corr_expected)
      fail($sformatf("HEC_CORR %0d, expected %0d", model.regs.cnt[CntHecCorr], corr_expected));
    if (model.regs.cnt[CntHecErr] != err_expected)
      fail($sformatf("HEC_ERR %0d, expected %0d", model.regs.cnt[CntHecErr], err_expected));
    require(CV_HEC_ERR);
    require(CV_MODE_DETECT);
    require(CV_MODE_CORRECT);
    if (correct_on) require(CV_HEC_CORR);
  endtask

  task automatic t_unassigned();
    for (int n = 0; n < 20; n++) begin
      push_unassigned(1'($urandom), $urandom_range(0, 1) * $urandom_range(0, 300));
      push_hit(-1, 0, 0);
      push_miss(0);
    end
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntUnassigned] != 20)
      fail($sformatf("UNASSIGNED %0d, expected 20", model.regs.cnt[CntUnassigned]));
    if (model.regs.cnt[CntMiss] != 20)
      fail($sformatf("MISS %0d, expected 20", model.regs.cnt[CntMiss]));
    require(CV_UNASSIGNED);
    require(CV_MISS);
  endtask

  task automatic t_miss();
    // the model compares every read; the value is not looked at here
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    for (int n = 0; n < 30; n++) begin
      push_miss($urandom_range(0, 2) * 100);
      if ($urandom_range(0, 1) != 0) push_hit(-1, 0, 0);
      while (!phy.idle()) @(negedge clk);
      wait_clk(40);
      reg_read(RegMissHdr, value);
    end
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntMiss] != 30) fail($sformatf("MISS %0d", model.regs.cnt[CntMiss]));
    require(CV_MISS);
  endtask

  // Entries rewritten (other destination, priority, outgoing header, valid) while cells on
  // them are in the pipeline.
  task automatic t_table_live();
    for (int n = 0; n < 60; n++) begin
      int index = valid_index(-1);
      push_conn_cell(index, 0, 0);
      push_conn_cell(index, 0, 0);
      wait_clk($urandom_range(0, 600));
      builder.conns[index] = random_conn(index, $urandom_range(0, 3) != 0);
      // keep the index's VPI and VCI so that the cells still in flight meet the new entry
      write_entry(index, builder.conns[index]);
      cover_hits[CV_TABLE_WRITE_LIVE]++;
      push_conn_cell(index, 0, 0);
    end
    wait_drain();
    // one entry rewritten back to back (valid and invalid, other destinations) while cells on
    // it arrive at full line rate: lookups land within a few edges of a table write
    begin
      int index = valid_index(-1);
      for (int n = 0; n < 40; n++) push_conn_cell(index, 0, 0);
      while (!phy.idle()) begin
        builder.conns[index].valid = !builder.conns[index].valid;
        builder.conns[index].dest  = 4'($urandom);
        write_entry(index, builder.conns[index]);
      end
    end
    wait_drain();
    final_reads();
    require(CV_MISS);
    require(CV_DELIVERED);
    require(CV_TABLE_WRITE_LIVE);
  endtask

  // Both queues filled while no frame starts, so nothing leaves them: each fill is the number
  // of cells queued for it.
  task automatic t_queue_full();
    frames_on = 0;
    for (int n = 0; n < HI_SLOTS + 3; n++) push_hit(1, 0, 0);
    for (int n = 0; n < LO_SLOTS + 4; n++) push_hit(0, 0, 0);
    wait_line_idle();
    final_reads();
    if (model.regs.cnt[CntQdropHi] != 3)
      fail($sformatf("QDROP_HI %0d, expected 3", model.regs.cnt[CntQdropHi]));
    if (model.regs.cnt[CntQdropLo] != 4)
      fail($sformatf("QDROP_LO %0d, expected 4", model.regs.cnt[CntQdropLo]));
    frames_on  = 1;
    to_next_fs = 3;
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != HI_SLOTS + LO_SLOTS)
      fail($sformatf("%0d delivered after the fill", model.regs.cnt[CntDelivered]));
    require(CV_QDROP_HI);
    require(CV_QDROP_LO);
  endtask

  // Selective discard at fill = threshold - 1 (kept), threshold (dropped), threshold + 1
  // (dropped), with no frame start so that the fills only rise.
  task automatic t_clp();
    int threshold_hi = HI_SLOTS > 3 ? 3 : 1, threshold_lo = LO_SLOTS > 4 ? 4 : 1;
    frames_on = 0;
    reg_write(RegClpTh, {16'h0, 8'(threshold_lo), 8'(threshold_hi)});
    for (int q = 0; q < 2; q++) begin
      int threshold = q == 1 ? threshold_hi : threshold_lo;
      for (int n = 0; n < threshold - 1; n++) push_hit(q, 0, 0);
      push_hit(q, 1, 0);  // fill threshold - 1: kept
      push_hit(q, 1, 0);  // fill threshold: dropped
      if (threshold + 1 <= (q == 1 ? HI_SLOTS : LO_SLOTS)) begin
        push_hit(q, 0, 0);  // fill threshold: kept, CLP 0
        push_hit(q, 1, 0);  // fill threshold + 1: dropped
      end
    end
    wait_line_idle();
    final_reads();
    if (model.regs.cnt[CntClpDrop] != 4)
      fail($sformatf("CLP_DROP %0d, expected 4", model.regs.cnt[CntClpDrop]));
    frames_on  = 1;
    to_next_fs = 3;
    wait_drain();
    final_reads();
    require(CV_CLP_DROP);
  endtask

  task automatic t_nack_limit();
    ack_pat.mode = ACK_NEVER;
    reg_write(RegRetryLimit, limit);
    for (int n = 0; n < cells; n++) push_hit(-1, 0, $urandom_range(0, 1) * 400);
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntRetryDrops] != cells || model.regs.cnt[CntRetries] != cells * limit ||
        model.regs.cnt[CntLaunched] != cells * (limit + 1))
      fail($sformatf(
           "limit %0d, %0d cells: %0d launched, %0d retries, %0d dropped",
           limit,
           cells,
           model.regs.cnt[CntLaunched],
           model.regs.cnt[CntRetries],
           model.regs.cnt[CntRetryDrops]
           ));
    require(CV_RETRY_DROPS);
    require(CV_RETRIES);
  endtask

  task automatic t_nack_retry();
    ack_pat.mode = ACK_K_OF_M;
    ack_pat.k = 1;
    ack_pat.m = 3;
    for (int n = 0; n < cells; n++) push_hit(-1, 0, 0);
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != cells)
      fail($sformatf("%0d of %0d delivered", model.regs.cnt[CntDelivered], cells));
    require(CV_RETRIES);
  endtask

  task automatic t_cfg_err();
    // the model compares every read; the value is not looked at here
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    reg_write(RegFrameLen, 56);
    for (int n = 0; n < 6; n++) push_hit(-1, 0, 0);
    wait_line_idle();
    wait_clk(2000);
    final_reads();
    if (model.regs.cnt[CntLaunched] != 0) fail("cells launched with a frame too short");
    reg_write(RegFrameLen, frame_len);
    reg_write(RegStatus, 32'h7FF);
    reg_read(RegStatus, value);
    wait_drain();
    final_reads();
    require(CV_CFG_ERR);
  endtask

  task automatic t_cut();
    for (int n = 0; n < cells; n++) push_hit(-1, 0, $urandom_range(0, 1) * 200);
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != cells)
      fail($sformatf("%0d of %0d delivered", model.regs.cnt[CntDelivered], cells));
    require(CV_CUT);
    require(CV_RETRIES);
  endtask

  task automatic t_short_long();
    int lengths[8] = '{1, 4, 5, 20, 52, 54, 60, 106};
    foreach (lengths[k]) begin
      push_length(lengths[k], 1'b1, 0);
      push_hit(-1, 0, 0);
    end
    // octets without a start flag, then a cell
    push_length(12, 1'b0, 200);
    push_hit(-1, 0, 0);
    wait_drain();
    final_reads();
    require(CV_RX_SHORT);
    require(CV_RX_LONG);
    require(CV_RX_ORPHAN);
  endtask

  task automatic t_gaps();
    for (int n = 0; n < cells; n++)
      push_hit(-1, 0, $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, gap_max));
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != cells)
      fail($sformatf("%0d of %0d delivered", model.regs.cnt[CntDelivered], cells));
  endtask

  // Low cells refused for a while, high cells arriving meanwhile: the high one replaces the
  // retried low one (cell_new) and goes first.
  task automatic t_priority();
    ack_pat.mode   = ACK_LIST;
    ack_pat.levels = '{0, 0, 0, 0, 0, 0, 1, 0, 1, 1, 1, 1};
    for (int n = 0; n < cells; n++) begin
      push_hit(0, 0, $urandom_range(0, 400));
      push_hit(1, 0, 0);
      push_hit(0, 0, 0);
      push_hit(1, 0, 0);
    end
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != 4 * cells)
      fail($sformatf("%0d of %0d delivered", model.regs.cnt[CntDelivered], 4 * cells));
    require(CV_REPLACEMENT);
  endtask

  // Joint resets in traffic; with +alone also one domain reset alone between them.
  task automatic t_reset();
    bit alone = $test$plusargs("alone");
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 20; n++) push_hit(-1, 0, $urandom_range(0, 1) * 100);
      wait_clk($urandom_range(500, 6000));
      if (alone && round % 2 == 1) begin
        // one domain alone (specification, "Reset"), compared exactly through it
        if ($urandom_range(0, 1) != 0) begin
          reset_pins(1, fall_in(1, line_ps), clk_ps * $urandom_range(1, 20), 0, 0, 0);
          reprogram();
        end else begin
          reset_pins(0, 0, 0, 1, fall_in(9, line_ps), line_ps * $urandom_range(1, 6));
        end
        wait_clk($urandom_range(200, 3000));
        unstick_phy();
      end
      phy.flush();
      frames_on = 0;
      joint_reset($urandom_range(2, 6));
      bring_up(deploy, 90);
    end
    for (int n = 0; n < 20; n++) push_hit(-1, 0, 0);
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != 20)
      fail($sformatf("%0d of 20 delivered after the last reset", model.regs.cnt[CntDelivered]));
  endtask

  // The registers after a reset of rst_n: the deployment first, then its link settings.
  task automatic reprogram();
    reg_write(RegCtrl, {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b1});
    reg_write(RegLaunch, deploy ? 6 : 1);
    reg_write(RegAck, deploy ? 37 : 32);
    reg_write(RegFrameLen, frame_len);
  endtask

  // The PHY keeps the rest of a cell that a reset cut (the specification's assumption U7), but
  // signals a cell available only while more than its last octet is left (or the next cell
  // is ready, which its gap counts from the end of this one): with one octet left it would
  // wait for ever. It then signals while any octet is left until that octet has gone (it is
  // discarded before the next start flag).
  task automatic unstick_phy();
    if (phy.cur_left > 0 && phy.cur_left <= phy.clav_lead && !phy.next_ready()) begin
      phy.clav_lead = 0;
      while (phy.cur_left != 0) @(negedge clk);
      phy.clav_lead = 1;
    end
  endtask

  // Counters and state read back after the traffic of a reset has settled: every copy of the
  // model that counted another fate than the design's is dropped here at the latest.
  task automatic settle_and_read();
    wait_clk(400);
    read_all_counters();
  endtask

  // line_rst_n alone (a PHY reset, specification "Reset"): during a cell transfer or between
  // back-to-back cells at a random instant, in a gap between cells, while the queues hold
  // cells (they must still go out), while a cell is retried on the link; pulses shorter than
  // a line cycle or a few cycles long, at random phase against clk. Everything is compared
  // through the reset, with the bound checkers on; no joint reset follows.
  task automatic t_line_reset();
    int rounds = 18, resets_done = 0;
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 6;
      int delivered_before = int'(model.regs.cnt[CntDelivered]);
      int in_queues = 0;
      case (kind)
        0: begin
          // a burst of back-to-back cells; the reset anywhere in it
          for (int n = 0; n < 5; n++) push_hit(-1, 0, 0);
          while (phy.idle()) @(negedge clk);
          reset_pins(0, 0, 0, 1, fall_in(9, 4 * 53 * line_ps), low_time(1));
        end
        1: begin
          // in a gap of 300 line cycles after a cell
          push_hit(-1, 0, 0);
          push_hit(-1, 0, 300);
          while (phy.entries_started < phy.entries_queued - 1 || phy.cur_left != 0) @(negedge clk);
          reset_pins(0, 0, 0, 1, fall_in(9, 100 * line_ps), low_time(1));
        end
        2: begin
          // the queues hold cells while no frame starts; the reset; then they go out
          int high_cells = HI_SLOTS < 2 ? HI_SLOTS : 2, low_cells = LO_SLOTS < 2 ? LO_SLOTS : 2;
          frames_on = 0;
          for (int n = 0; n < high_cells; n++) push_hit(1, 0, 0);
          for (int n = 0; n < low_cells; n++) push_hit(0, 0, 0);
          wait_line_idle();
          push_hit(-1, 0, 0);
          in_queues = model.q_hi.size() + model.q_lo.size();
          if (in_queues != high_cells + low_cells)
            fail($sformatf(
                 "line reset: %0d cells queued, %0d expected", in_queues, high_cells + low_cells));
          reset_pins(0, 0, 0, 1, fall_in(9, 60 * line_ps), low_time(1));
          frames_on  = 1;
          to_next_fs = 3;
        end
        3: begin
          // a cell refused in every frame, retried with no limit; the reset while it is
          ack_pat.mode = ACK_NEVER;
          push_hit(-1, 0, 0);
          push_hit(-1, 0, 0);
          while (model.regs.cnt[CntRetries] < 3 || !phy.idle()) @(negedge clk);
          wait_clk(300);
          in_queues = model.q_hi.size() + model.q_lo.size();
          reset_pins(0, 0, 0, 1, fall_in(9, 2 * frame_len * clk_ps), low_time(1));
          wait_clk(4 * frame_len);
          ack_pat.mode = ACK_ALWAYS;
        end
        default: begin
          // across the specification's window: from one line period before the octet that
          // decides a cell (its 53rd, or the next cell's first) to 11 after it; the PHY
          // shows 20 octets of the cell left, so its 53rd is on the bus 20 edges later
          longint last_octet;
          push_hit(-1, 0, 0);
          push_hit(-1, 0, $urandom_range(0, 1) * 30);
          while (phy.cur_left != 20) @(negedge line_clk);
          last_octet = release_after(1, now_ps()) - line_ps / 2 + 20 * line_ps;
          reset_pins(0, 0, 0, 1, off_edges(
                     last_octet - line_ps + longint'($urandom_range(
                         0, 12
                     )) * line_ps + longint'($urandom_range(
                         0, int'(line_ps) - 1))
                     ), low_time(1));
        end
      endcase
      resets_done++;
      wait_clk(20 * int'(line_ps / clk_ps));
      unstick_phy();
      wait_drain();
      settle_and_read();
      // every cell queued before the reset went out
      if (int'(model.regs.cnt[CntDelivered]) - delivered_before < in_queues)
        fail($sformatf(
             "line reset: %0d delivered, %0d were queued at the reset",
             int'(model.regs.cnt[CntDelivered]) - delivered_before,
             in_queues
             ));
    end
    wait_drain();
    final_reads();
    if (model.n_line_resets < resets_done)
      fail($sformatf("%0d line resets seen by the model, %0d made", model.n_line_resets, resets_done
           ));
    // a line reset loses at most the cell being received and the one deciding in the crossing
    if (builder.cells_sent - int'(model.regs.cnt[CntDelivered]) > 2 * resets_done)
      fail($sformatf(
           "%0d of %0d cells delivered across %0d line resets",
           model.regs.cnt[CntDelivered],
           builder.cells_sent,
           resets_done
           ));
    require(CV_DELIVERED);
  endtask

  // rst_n alone (a switch-side reset) during traffic: the line side stops cleanly, the
  // registers are programmed again and the traffic resumes; every cell the PHY had not begun
  // to transfer at the reset is delivered, the one it was transferring is discarded.
  task automatic t_clk_reset();
    for (int round = 0; round < 6; round++) begin
      int queued_total;
      for (int n = 0; n < 8; n++) push_hit(-1, 0, $urandom_range(0, 1) * $urandom_range(0, 60));
      queued_total = phy.entries_queued;
      while (phy.idle()) @(negedge clk);
      reset_pins(1, fall_in(1, 3 * 53 * line_ps), $urandom_range(0, 1) * clk_ps * $urandom_range(
                 1, 20), 0, 0, 0);
      wait_clk($urandom_range(10, 400));
      reprogram();
      wait_clk(20 * int'(line_ps / clk_ps));
      unstick_phy();
      wait_drain();
      settle_and_read();
      if (int'(model.regs.cnt[CntDelivered]) != queued_total - started_at_rst_fall)
        fail($sformatf(
             "switch-side reset: %0d delivered, %0d cells not begun at the reset",
             model.regs.cnt[CntDelivered],
             queued_total - started_at_rst_fall
             ));
    end
    final_reads();
    require(CV_DELIVERED);
  endtask

  // Both pins, in either order: overlapping (the second falls while the first is low) or
  // not (the second falls up to 20 line cycles after the first rose), short and long pulses;
  // rst_n is among them, so the registers are programmed again after each pair.
  task automatic t_pair_reset();
    for (int round = 0; round < 8; round++) begin
      int queued_total;
      bit line_first = $urandom_range(0, 1) != 0;
      bit overlap = round % 2 == 0;
      longint first_fall, second_fall, first_low, second_low;
      for (int n = 0; n < 6; n++) push_hit(-1, 0, $urandom_range(0, 1) * $urandom_range(0, 60));
      queued_total = phy.entries_queued;
      while (phy.idle()) @(negedge clk);
      first_fall = fall_in(9, 2 * 53 * line_ps);
      first_low  = low_time(line_first);
      second_low = low_time(!line_first);
      if (overlap)
        second_fall = off_edges(first_fall + longint'($urandom_range(0, int'(first_low))));
      else
        second_fall = off_edges(
            release_after(
                line_first, first_fall + first_low
            ) + line_ps * longint'($urandom_range(
                0, 20))
        );
      if (line_first) reset_pins(1, second_fall, second_low, 1, first_fall, first_low);
      else reset_pins(1, first_fall, first_low, 1, second_fall, second_low);
      wait_clk($urandom_range(10, 400));
      reprogram();
      wait_clk(20 * int'(line_ps / clk_ps));
      unstick_phy();
      wait_drain();
      settle_and_read();
      if (int'(model.regs.cnt[CntDelivered]) != queued_total - started_at_rst_fall)
        fail($sformatf(
             "reset pair: %0d delivered, %0d cells not begun at the fall of rst_n",
             model.regs.cnt[CntDelivered],
             queued_total - started_at_rst_fall
             ));
    end
    final_reads();
    require(CV_DELIVERED);
  endtask

  // CTRL.ENABLE cleared and set again in traffic: the line side finishes the cell in
  // progress and starts no transfer, the offer is withdrawn at its next selection edge, a
  // cell in flight completes; the PHY keeps its cells, so none is lost.
  task automatic t_enable();
    for (int n = 0; n < cells; n++) push_hit(-1, 0, $urandom_range(0, 1) * $urandom_range(0, 100));
    for (int k = 0; k < 8; k++) begin
      wait_clk($urandom_range(50, 3000));
      reg_write(RegCtrl, {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b0});
      wait_clk($urandom_range(1, 2000));
      reg_write(RegCtrl, {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b1});
    end
    wait_drain();
    final_reads();
    if (model.regs.cnt[CntDelivered] != cells)
      fail($sformatf("%0d of %0d delivered", model.regs.cnt[CntDelivered], cells));
  endtask

  // The register map: every register read at its reset value and written with random values
  // and read back (masks), write-one-to-clear, counters cleared by a write, PSLVERR for
  // unaligned and unmapped addresses and for writes to read-only registers, the queue RAM
  // window after traffic, interrupts from each status bit (the model judges every response).
  task automatic t_regs();
    // the model compares every read; the value is not looked at here
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] value;
    // verilator lint_on UNUSEDSIGNAL
    logic [11:0] rw_regs[7] = '{
        RegIrqEn,
        RegLaunch,
        RegAck,
        RegFrameLen,
        RegRetryLimit,
        RegClpTh,
        RegTblAddr
    };
    logic [11:0] ro_regs[4] = '{RegId, RegState, RegMissHdr, RegQramData};
    for (int a = 0; a < 32; a++) reg_read(12'(4 * a), value);
    foreach (rw_regs[k]) begin
      logic [31:0] saved;
      reg_read(rw_regs[k], saved);
      reg_write(rw_regs[k], $urandom);
      reg_read(rw_regs[k], value);
      reg_write(rw_regs[k], saved);
    end
    foreach (ro_regs[k]) reg_write(ro_regs[k], $urandom);
    reg_read(12'h002, value);
    reg_write(12'h041, $urandom);
    reg_read(12'h080, value);
    reg_read(12'hFFC, value);
    reg_write(12'h400, $urandom);
    // traffic that sets status bits, then interrupts one by one, W1C and counter clears
    for (int n = 0; n < 10; n++) push_hit(-1, 0, 0);
    push_miss(0);
    push_length(30, 1'b1, 0);
    push_hit(-1, 0, 0);
    wait_drain();
    for (int b = 0; b < 11; b++) begin
      reg_write(RegIrqEn, 32'h1 << b);
      wait_clk(3);
      reg_read(RegStatus, value);
    end
    reg_write(RegIrqEn, 32'h7FF);
    reg_write(RegStatus, 32'h0000_0010);
    reg_read(RegStatus, value);
    reg_write(RegStatus, 32'h7FF);
    reg_read(RegStatus, value);
    for (int k = 0; k < NumCounters; k++) reg_write(RegCntBase + 12'(4 * k), $urandom);
    read_all_counters();
    reg_write(RegQramAddr, 0);
    for (int k = 0; k < 40; k++) reg_read(RegQramData, value);
    reg_write(RegQramAddr, $urandom);
    reg_read(RegQramData, value);
    reg_write(RegTblAddr, 0);
    for (int k = 0; k < 8; k++) reg_read(k % 2 == 0 ? RegTblData0 : RegTblData1, value);
    require(CV_PSLVERR);
    require(CV_IRQ);
  endtask

  // At least count events of one counter, each from traffic on the pins, then until drained.
  task automatic cause_events(int counter, int count);
    logic [31:0] ctrl_on = {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b1};
    case (counter)
      CntRxShort:
      for (int n = 0; n < count; n++) begin
        // a short cell is decided by the next start flag
        push_length($urandom_range(1, 52), 1'b1, 0);
        push_hit(-1, 0, 0);
      end
      CntRxLong: for (int n = 0; n < count; n++) push_length($urandom_range(54, 80), 1'b1, 0);
      CntHecErr: begin
        // with correction off every single-bit error is discarded
        reg_write(RegCtrl, {ctrl_on[31:2], 1'b0, ctrl_on[0]});
        for (int n = 0; n < count; n++)
        void'(push_errored(valid_index(-1), $urandom_range(0, 39), -1, 0));
        push_hit(-1, 0, 0);
        while (!phy.idle()) @(negedge clk);
        wait_clk(300);
        reg_write(RegCtrl, ctrl_on);
      end
      CntHecCorr:
      for (int n = 0; n < count; n++) begin
        // after a correct cell, so in CORRECTION mode
        push_hit(-1, 0, 0);
        void'(push_errored(valid_index(-1), $urandom_range(0, 39), -1, 0));
      end
      CntUnassigned: for (int n = 0; n < count; n++) push_unassigned(1'($urandom), 0);
      CntMiss: for (int n = 0; n < count; n++) push_miss(0);
      CntQdropHi, CntQdropLo: begin
        // nothing leaves the queues while no frame starts
        int prio = counter == CntQdropHi ? 1 : 0;
        frames_on = 0;
        for (int n = 0; n < (prio != 0 ? HI_SLOTS : LO_SLOTS) + count; n++) push_hit(prio, 0, 0);
        wait_line_idle();
        frames_on  = 1;
        to_next_fs = 3;
      end
      CntClpDrop: begin
        // a threshold of 0 discards every CLP = 1 cell
        reg_write(RegClpTh, 32'h0);
        for (int n = 0; n < count; n++) push_hit(-1, 1, 0);
        wait_line_idle();
        reg_write(RegClpTh, 32'hFFFF);
      end
      CntRetries, CntRetryDrops: begin
        // refused in every frame: each cell retried twice, then dropped at the limit
        ack_pat.mode = ACK_NEVER;
        reg_write(RegRetryLimit, 2);
        for (int n = 0; n < count; n++) push_hit(-1, 0, 0);
        wait_drain();
        ack_pat.mode = ACK_ALWAYS;
        reg_write(RegRetryLimit, 0);
      end
      CntRxOrphan: push_length(count, 1'b0, 200);
      // RX_CELLS, QUEUED, LAUNCHED, DELIVERED
      default: for (int n = 0; n < count; n++) push_hit(-1, 0, 0);
    endcase
    wait_drain();
  endtask

  // The counters' saturation (specification, "Counters"): each counter deposited just below
  // 0xFFFF_FFFF (no run reaches 2^32 events), counted up to it by traffic, held there by
  // more events, cleared by a write from saturation; a clear at the edge of an increment from
  // saturation holds 1; finally the identities on counts since a clear at a drained point.
  // The model judges every read; the bench checks the values it aims at.
  task automatic t_saturate();
    logic [31:0] value, read_before[NumCounters], read_after[NumCounters];
    string names[NumCounters] = '{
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
    for (int n = 0; n < 5; n++) push_hit(-1, 0, 0);
    wait_drain();
    for (int counter = 0; counter < NumCounters; counter++) begin
      logic [31:0] below = $urandom_range(1, 3);
      logic [11:0] addr = RegCntBase + 12'(4 * counter);
      check_context = $sformatf("saturation of %s: ", names[counter]);
      for (int k = 0; k < NumCounters; k++) reg_read(RegCntBase + 12'(4 * k), read_before[k]);
      deposit_counter(counter, 32'hFFFF_FFFF - below);
      // the deposit reaches its counter and no other
      for (int k = 0; k < NumCounters; k++) reg_read(RegCntBase + 12'(4 * k), read_after[k]);
      for (int k = 0; k < NumCounters; k++)
      if (read_after[k] !== (k == counter ? 32'hFFFF_FFFF - below : read_before[k]))
        fail($sformatf(
             "saturation of %s: after the deposit %s reads %h",
             names[counter],
             names[k],
             read_after[k]
             ));
      // up to the maximum, past it, then one after a clear from saturation (one call site
      // of each task: the simulator inlines every call)
      for (int phase = 0; phase < 3; phase++) begin
        cause_events(counter, phase == 0 ? int'(below) : 3 - phase);
        reg_read(addr, value);
        if (phase < 2 && value !== 32'hFFFF_FFFF)
          fail($sformatf(
               "saturation of %s: %h after %0d events from 0xFFFF_FFFF - %0d",
               names[counter],
               value,
               phase == 0 ? below : below + 2,
               below
               ));
        if (phase == 1) begin
          read_all_counters();
          // any write clears, from saturation too
          reg_write(addr, $urandom);
          reg_read(addr, value);
          if (value !== 32'h0)
            fail($sformatf(
                 "saturation of %s: %h after a clear from saturation", names[counter], value));
        end
      end
      read_all_counters();
    end
    // a clear at the very edge of an increment, from saturation: RX_ORPHAN counts one octet
    // per line cycle, the write is aimed at the judge edge of one of them
    check_context = "saturation, clear at an increment: ";
    for (int attempt = 0; attempt < 4 && model.n_clear_with_event == 0; attempt++) begin
      bit aimed = 0;
      deposit_counter(CntRxOrphan, 32'hFFFF_FFFF);
      push_length(40, 1'b0, 200);
      while (!aimed && (!phy.idle() || model.pipe.size() > 0)) begin
        past_negedge();
        // the write issued now has its setup edge two edges on and completes three after it,
        // where the counter of an orphan judged four edges on changes
        foreach (model.pipe[k])
        if (model.pipe[k].kind == EN_ORPHAN && model.pipe[k].j_edge == model.edge_no + 4) aimed = 1;
        if (aimed) reg_write(RegCntBase + 12'(4 * CntRxOrphan), $urandom);
      end
      wait_drain();
      read_all_counters();
    end
    if (model.n_clear_with_event == 0) fail("saturation: no clear met an increment of its counter");
    // identities on the counts since every counter was cleared at a drained point
    check_context = "saturation, identities after clears: ";
    for (int k = 0; k < NumCounters; k++) reg_write(RegCntBase + 12'(4 * k), 32'h0);
    for (int n = 0; n < 10; n++) push_hit(-1, 0, 0);
    push_miss(0);
    push_unassigned(1'b0, 0);
    void'(push_errored(valid_index(-1), 3, 17, 0));
    wait_drain();
    final_reads();
    check_context = "";
  endtask

  // Everything at random on a fixed seed: cell kinds, gaps, acknowledgement pattern, cuts,
  // register reads, table writes.
  task automatic t_random();
    ack_pat.mode = ACK_RANDOM;
    ack_pat.pct  = $urandom_range(40, 100);
    reg_write(RegRetryLimit, $urandom_range(0, 3));
    reg_write(RegClpTh, {
              16'h0, 8'($urandom_range(1, LO_SLOTS + 1)), 8'($urandom_range(1, HI_SLOTS + 1))});
    reg_write(RegIrqEn, $urandom & 32'h7FF);
    for (int n = 0; n < cells; n++) begin
      int kind = $urandom_range(0, 99);
      int gap = $urandom_range(0, 2) == 0 ? $urandom_range(0, gap_max) : 0;
      if (kind < 70) push_hit(-1, -1, gap);
      else if (kind < 78) push_miss(gap);
      else if (kind < 82) push_unassigned(1'($urandom), gap);
      else if (kind < 90) begin
        int second = $urandom_range(0, 3) == 0 ? $urandom_range(0, 39) : -1;
        void'(push_errored(valid_index(-1), $urandom_range(0, 39), second, gap));
      end else if (kind < 93) push_length($urandom_range(1, 80), 1'b1, gap);
      else push_hit(-1, 1, gap);
      if ($urandom_range(0, 9) == 0) begin
        int index = valid_index(-1);
        builder.conns[index] = random_conn(index, $urandom_range(0, 3) != 0);
        write_entry(index, builder.conns[index]);
      end
      if ($urandom_range(0, 4) == 0) random_reads(2);
      while (phy.len_q.size() > 8) @(negedge clk);
    end
    ack_pat.mode = ACK_ALWAYS;
    wait_drain();
    final_reads();
    // Every counter and error path that this mix reaches at every seed, so that one that
    // stops working fails a random run too, not only its directed test.
    require(CV_RX_CELLS);
    require(CV_QUEUED);
    require(CV_LAUNCHED);
    require(CV_DELIVERED);
    require(CV_HEC_ERR);
    require(CV_UNASSIGNED);
    require(CV_MISS);
    require(CV_RX_SHORT);
    require(CV_RX_LONG);
    if (ack_pat.pct < 100 || cut_pct > 0) require(CV_RETRIES);
  endtask

  // ---------------------------------------------------------------- directed corner tests
  // The model has taken edge e; the design's next rising edge is e + 1.
  task automatic to_edge(longint e);
    while (model.edge_no < e) past_negedge();
  endtask

  function automatic bit edge_in(longint edges[$], longint e);
    foreach (edges[k]) if (edges[k] == e) return 1;
    return 0;
  endfunction

  function automatic void push_unassigned_fields(logic [3:0] gfc, logic [2:0] pt, int gap);
    builder.push_unassigned_fields(gfc, pt);
    phy.push_words(builder.words, gap);
  endfunction

  // Unassigned cells with GFC or PT bits set (UNI, default parameters): 40 cells with VPI 0,
  // VCI 0 and CLP 0, 22 of them with GFC 1 .. 15 and 39 with PT 1 .. 7, none the all-zero
  // header, while entry 0 holds another connection. Each is an unassigned cell (specification,
  // "Unassigned and idle cells"): UNASSIGNED 40, MISS 0, no STATUS bit, MISS_HDR unchanged.
  task automatic t_unassigned_gfc_pt();
    logic [31:0] value, miss_hdr_before;
    int gfc_cells = 0, pt_cells = 0, irq_edges_before;
    if (HDR_FORMAT != 0) begin
      fail("unassigned_gfc_pt: the test needs the UNI header format (GFC bits)");
      return;
    end
    builder.conns[0] = random_conn(0, 1'b1);
    write_entry(0, builder.conns[0]);
    reg_write(RegStatus, 32'h7FF);
    reg_write(RegIrqEn, 32'h7FF);
    reg_read(RegMissHdr, miss_hdr_before);
    irq_edges_before = cover_hits[CV_IRQ];
    for (int n = 0; n < 40; n++) begin
      logic [3:0] gfc = n < 22 ? 4'(1 + n % 15) : 4'h0;
      logic [2:0] pt = n == 0 ? 3'h0 : 3'(1 + n % 7);
      if (gfc != 4'h0) gfc_cells++;
      if (pt != 3'h0) pt_cells++;
      push_unassigned_fields(gfc, pt, 0);
    end
    if (gfc_cells != 22 || pt_cells != 39)
      fail($sformatf("unassigned_gfc_pt: %0d cells with GFC, %0d with PT", gfc_cells, pt_cells));
    wait_drain();
    reg_read(RegCntBase + 12'(4 * CntUnassigned), value);
    if (value !== 32'd40) fail($sformatf("UNASSIGNED reads %0d, expected 40", value));
    reg_read(RegCntBase + 12'(4 * CntMiss), value);
    if (value !== 32'd0) fail($sformatf("MISS reads %0d, expected 0", value));
    reg_read(RegCntBase + 12'(4 * CntRxCells), value);
    if (value !== 32'd40) fail($sformatf("RX_CELLS reads %0d, expected 40", value));
    reg_read(RegStatus, value);
    if (value !== 32'h0) fail($sformatf("STATUS reads %h, expected 0", value));
    reg_read(RegMissHdr, value);
    if (value !== miss_hdr_before)
      fail($sformatf("MISS_HDR reads %h, %h before the cells", value, miss_hdr_before));
    if (cover_hits[CV_IRQ] != irq_edges_before) fail("irq raised by unassigned cells");
    final_reads();
    require(CV_UNASSIGNED);
  endtask

  // A CTRL write that changes PORT while the transmitter holds a cell (reset settings, the
  // 16x16 fabric): one cell refused in every frame, the write completing 70 edges after its
  // first launch, inside the hold of its second; after more retries it is delivered, then two
  // more cells follow. The cell keeps the source port it was first offered with in every
  // resend; the cells after the write carry the new port (specification, "Transmitter
  // settings"), read from the tags on the link.
  task automatic t_port_hold();
    logic [3:0] port_old = 4'(seed % 16), port_new = 4'(seed % 16) ^ 4'h9;
    logic [31:0] ctrl_new = {24'h0, port_new, 1'b0, 1'b1, 1'b1, 1'b1};
    longint ta_first, ta_second, w_edge;
    int launches_before, first_cell_launches = 0, later_cells = 0;
    logic [7:0] first_data[52];
    if (!deploy) begin
      fail("port_hold: the test needs the reset settings (+fabric)");
      return;
    end
    keep_link_cells = 1;
    ack_pat.mode = ACK_NEVER;
    ack_level = 0;
    launches_before = model.launch_edges.size();
    push_hit(-1, 0, 0);
    while (model.launch_edges.size() <= launches_before) past_negedge();
    ta_first = model.launch_edges[launches_before];
    // setup two edges after this call, completion three after the setup: ta + 70
    to_edge(ta_first + 65);
    apb_start(1'b1, RegCtrl, ctrl_new);
    apb_finish();
    w_edge = model.ctrl_write_edges.size() > 0 ? model.ctrl_write_edges[$] : -1;
    while (model.launch_edges.size() <= launches_before + 1) past_negedge();
    ta_second = model.launch_edges[launches_before+1];
    if (w_edge != ta_first + 70)
      fail($sformatf(
           "port_hold: CTRL write completed at edge %0d, %0d after the first launch",
           w_edge,
           w_edge - ta_first
           ));
    // held from the offer edge ta - 2 to the result at ta + 53 (fabric)
    if (ta_second != ta_first + longint'(frame_len) || w_edge < ta_second - 2 ||
        w_edge >= ta_second + 53)
      fail($sformatf(
           "port_hold: write at %0d outside the hold of the launch at %0d", w_edge, ta_second));
    while (model.launch_edges.size() < launches_before + 5) past_negedge();
    ack_pat.mode = ACK_ALWAYS;
    while (model.regs.cnt[CntDelivered] == 0) past_negedge();
    push_hit(-1, 0, 0);
    push_hit(-1, 0, 100);
    wait_drain();
    final_reads();
    // every cell on the link with the first cell's bytes carries the old port, every other one
    // the new port
    if (link_cells_kept.size() == 0) fail("port_hold: no cell seen on the link");
    else first_data = link_cells_kept[0].data;
    foreach (link_cells_kept[k]) begin
      logic [3:0] src = link_cells_kept[k].tag[5:2];
      bit first = link_cells_kept[k].data == first_data;
      if (first) first_cell_launches++;
      else later_cells++;
      if (src != (first ? port_old : port_new))
        fail($sformatf(
             "port_hold: link cell %0d (%s cell) with source port %0d, expected %0d",
             k,
             first ? "the held" : "a later",
             src,
             first ? port_old : port_new
             ));
    end
    if (first_cell_launches < 5 || later_cells != 2)
      fail($sformatf(
           "port_hold: %0d sends of the held cell, %0d later cells on the link",
           first_cell_launches,
           later_cells
           ));
    require(CV_RETRIES);
    require(CV_DELIVERED);
  endtask

  // Source ports across every other offer of a cell (specification, "Transmitter settings"),
  // with PORT written while each cell is held: a low cell replaced by a high cell and offered
  // again after it, a cell whose offer a cleared CTRL.ENABLE withdrew and a set one restored,
  // and with LAUNCH 1 a cut resent at once. Every send of a cell carries the port that stood
  // at its first offer, read from the tags on the link by the cell number in its payload.
  int port_of_cell[int];
  logic [3:0] port_now = 4'h0;

  // The model takes the write at the falling edge at which the master returns, in either
  // order: wait for it, so that a caller reads ctrl_write_edges[$] as this write's edge.
  task automatic write_port(logic [3:0] port, bit enable);
    int writes = model.ctrl_write_edges.size();
    reg_write(RegCtrl, {24'h0, port, 1'b0, deploy, 1'b1, enable});
    while (model.ctrl_write_edges.size() == writes) past_negedge();
    port_now = port;
  endtask

  function automatic int link_cell_number(link_cell_t cell_seen);
    return int'({cell_seen.data[4], cell_seen.data[5]});
  endfunction

  function automatic int queued_cell_number(qcell_t queued);
    return int'({queued.payload[0], queued.payload[1]});
  endfunction

  // complete sends on the link of the cell with this number
  function automatic int link_sends(int number);
    int count = 0;
    foreach (link_cells_kept[k]) if (link_cell_number(link_cells_kept[k]) == number) count++;
    return count;
  endfunction

  // Every complete cell on the link carries the source port that port_of_cell gives for its
  // number, and every cell named there was sent whole.
  function automatic void check_link_ports(string test);
    foreach (link_cells_kept[k]) begin
      int cell_no = link_cell_number(link_cells_kept[k]);
      int src = int'(link_cells_kept[k].tag[5:2]);
      if (!port_of_cell.exists(cell_no))
        fail($sformatf("%s: link cell %0d with unknown number %0d", test, k, cell_no));
      else if (src != port_of_cell[cell_no])
        fail($sformatf(
             "%s: cell %0d sent with source port %0d, first offered with %0d",
             test,
             cell_no,
             src,
             port_of_cell[cell_no]
             ));
    end
    foreach (port_of_cell[cell_no])
    if (link_sends(cell_no) == 0) fail($sformatf("%s: cell %0d never sent whole", test, cell_no));
  endfunction

  // A cell of the given priority on a valid connection; returns its number.
  function automatic int push_prio_cell(bit want_prio);
    int index = valid_index(int'(want_prio));
    int number = builder.cells_sent;
    if (!builder.conns[index].valid || builder.conns[index].prio != want_prio)
      fail($sformatf("bench: no valid connection of priority %0d", want_prio));
    push_conn_cell(index, 0, 0);
    return number;
  endfunction

  task automatic wait_launches(int count);
    int target = model.launch_edges.size() + count;
    while (model.launch_edges.size() < target) past_negedge();
  endtask

  task automatic t_port_corners();
    int number;
    keep_link_cells = 1;
    port_now = 4'(seed % 16);
    // a low cell refused, PORT written while it is held, a high cell replacing it
    ack_pat.mode = ACK_NEVER;
    ack_level = 0;
    number = builder.cells_sent;
    port_of_cell[number] = int'(port_now);
    push_hit(0, 0, 0);
    wait_launches(1);
    write_port(port_now + 4'h1, 1'b1);
    number = builder.cells_sent;
    port_of_cell[number] = int'(port_now);
    push_hit(1, 0, 0);
    begin
      int replaced = model.new_offer_edges.size();
      while (model.new_offer_edges.size() == replaced) past_negedge();
    end
    write_port(port_now + 4'h1, 1'b1);
    wait_launches(2);
    ack_pat.mode = ACK_ALWAYS;
    wait_drain();
    // a cell whose offer ENABLE withdraws and restores, PORT written meanwhile
    ack_pat.mode = ACK_NEVER;
    ack_level = 0;
    number = builder.cells_sent;
    port_of_cell[number] = int'(port_now);
    push_hit(-1, 0, 0);
    wait_launches(1);
    write_port(port_now + 4'h1, 1'b1);
    write_port(port_now, 1'b0);
    wait_clk(3 * frame_len);
    if (model.offer_valid) fail("port_corners: the offer not withdrawn while ENABLE is clear");
    write_port(port_now, 1'b1);
    wait_launches(2);
    ack_pat.mode = ACK_ALWAYS;
    wait_drain();
    number = builder.cells_sent;
    port_of_cell[number] = int'(port_now);
    push_hit(-1, 0, 0);
    wait_drain();
    // LAUNCH 1: a frame start cuts the cell 20 edges after its routing byte and it is resent at
    // once; PORT written between the two
    if (!deploy) begin
      longint ta;
      number = builder.cells_sent;
      port_of_cell[number] = int'(port_now);
      push_hit(-1, 0, 0);
      wait_launches(1);
      ta = model.launch_edges[$];
      fs_plan.push_back(ta + 20);
      write_port(port_now + 4'h1, 1'b1);
      to_edge(ta + 22);
      if (!edge_in(
              model.cut_edges, ta + 21
          ) || !edge_in(
              model.launch_edges, ta + 21
          ) || model.ctrl_write_edges[$] >= ta + 20)
        fail($sformatf("port_corners: no PORT write and cut resend at ta + 20 = %0d", ta + 20));
      wait_drain();
      number = builder.cells_sent;
      port_of_cell[number] = int'(port_now);
      push_hit(-1, 0, 0);
      wait_drain();
    end
    final_reads();
    check_link_ports("port_corners");
    require(CV_REPLACEMENT);
    require(CV_RETRIES);
    if (!deploy) require(CV_CUT);
  endtask

  // Source ports across a pop (specification, "Transmitter settings"): two cells of one queue
  // back to back, the first refused and held while PORT is written, then popped by its result
  // while the second waits, so that the second is first offered at the edge of that pop; the
  // second's first send is refused and it is resent. High cells delivered, low cells delivered
  // with the high queue empty, high cells with the first dropped at a retry limit of 8. Every
  // send of a cell carries the port that stood at its first offer, computed from the PORT
  // values written and the first-offer edges, read from the tags on the link.
  longint pop_first_offer[int], pop_edge_of[int];  // by cell number: the model's edges
  longint pop_write_edge[$];
  logic [3:0] pop_write_port[$];

  function automatic logic [3:0] pop_port_at(longint offer_edge);
    logic [3:0] port = pop_write_port[0];
    foreach (pop_write_edge[k]) if (pop_write_edge[k] < offer_edge) port = pop_write_port[k];
    return port;
  endfunction

  // One edge on, the offer and pop of the edge the model has just taken recorded.
  task automatic pop_step(bit prio);
    past_negedge();
    if (model.offer_valid && !pop_first_offer.exists(queued_cell_number(model.offer_cell)))
      pop_first_offer[queued_cell_number(model.offer_cell)] = model.edge_no;
    if (model.popped_hi || model.popped_lo)
      pop_edge_of[queued_cell_number(model.flight_cell)] = model.edge_no;
    if (!prio && model.q_hi.size() != 0) fail("port_pop: a high cell in the low cells' phase");
  endtask

  task automatic pop_phase(bit prio, bit by_drop);
    int first_no, second_no, writes, sends_first, sends_second;
    longint pop_first = -1;
    string  what;
    ack_pat.mode = ACK_NEVER;
    ack_level = 0;
    first_no = push_prio_cell(prio);
    second_no = push_prio_cell(prio);
    what = $sformatf("port_pop: %s cells %0d and %0d", prio ? "high" : "low", first_no, second_no);
    // the first refused and held, the second queued behind it: PORT written
    while (!model.held_retry || (prio ? model.q_hi.size() : model.q_lo.size()) != 2) pop_step(prio);
    writes = model.ctrl_write_edges.size();
    apb_start(1'b1, RegCtrl, {24'h0, port_now + 4'h1, 1'b0, deploy, 1'b1, 1'b1});
    while (apb_busy || model.ctrl_write_edges.size() == writes) pop_step(prio);
    port_now = port_now + 4'h1;
    pop_write_edge.push_back(model.ctrl_write_edges[$]);
    pop_write_port.push_back(port_now);
    if (by_drop) begin
      while (!pop_edge_of.exists(first_no)) pop_step(prio);
    end else begin
      // the first refused once more, then delivered: the frame after its next launch acknowledges
      int launches = model.launch_edges.size();
      while (model.launch_edges.size() == launches) pop_step(prio);
      ack_pat.mode = ACK_ALWAYS;
      while (model.launch_edges.size() == launches + 1) pop_step(prio);
      ack_pat.mode = ACK_NEVER;
    end
    // the second's first send refused, its resend acknowledged
    while (!pop_first_offer.exists(second_no)) pop_step(prio);
    while (model.launch_edges[$] <= pop_first_offer[second_no]) pop_step(prio);
    ack_pat.mode = ACK_ALWAYS;
    wait_drain();
    sends_first  = link_sends(first_no);
    sends_second = link_sends(second_no);
    if (pop_edge_of.exists(first_no)) pop_first = pop_edge_of[first_no];
    if (pop_first < 0 || pop_first_offer[second_no] != pop_first ||
        pop_write_edge[$] <= pop_first_offer[first_no] || pop_write_edge[$] >= pop_first)
      fail($sformatf(
           "%s: first offers at %0d and %0d, PORT written at %0d, pop of %0d at %0d",
           what,
           pop_first_offer[first_no],
           pop_first_offer[second_no],
           pop_write_edge[$],
           first_no,
           pop_first
           ));
    if (sends_first < (by_drop ? 9 : 2) || sends_second < 2)
      fail($sformatf("%s: %0d and %0d sends on the link", what, sends_first, sends_second));
  endtask

  task automatic t_port_pop();
    if (HI_SLOTS < 2 || LO_SLOTS < 2) begin
      fail("port_pop: the test needs two slots in each queue");
      return;
    end
    keep_link_cells = 1;
    port_now = 4'(seed % 16);
    pop_write_edge.push_back(-1);
    pop_write_port.push_back(port_now);
    pop_phase(1'b1, 1'b0);
    pop_phase(1'b0, 1'b0);
    reg_write(RegRetryLimit, 8);
    pop_phase(1'b1, 1'b1);
    reg_write(RegRetryLimit, 0);
    final_reads();
    foreach (pop_first_offer[cell_no])
      port_of_cell[cell_no] = int'(pop_port_at(pop_first_offer[cell_no]));
    check_link_ports("port_pop");
    require(CV_RETRIES);
    require(CV_DELIVERED);
    require(CV_RETRY_DROPS);
  endtask

  // A high cell refused (every acknowledgement negative from here) and held, with cells pushed
  // behind it, low and high alternately, until the line is idle.
  int enable_held_no, enable_waiting_hi[$], enable_waiting_lo[$];
  task automatic enable_hold_and_queue(int highs, int lows);
    ack_pat.mode = ACK_NEVER;
    ack_level = 0;
    enable_held_no = push_prio_cell(1'b1);
    port_of_cell[enable_held_no] = int'(port_now);
    wait_launches(1);
    enable_waiting_hi.delete();
    enable_waiting_lo.delete();
    for (int k = 0; k < highs || k < lows; k++) begin
      if (k < lows) enable_waiting_lo.push_back(push_prio_cell(1'b0));
      if (k < highs) enable_waiting_hi.push_back(push_prio_cell(1'b1));
    end
    wait_line_idle();
  endtask

  // One CTRL write, made while nothing is offered, that sets ENABLE and PORT: the first offer
  // after it must come at the edge after the write's completion and be of the given cell, and
  // the cells waiting behind the held one are first offered under the new port.
  task automatic enable_with_port(logic [3:0] port, int expected_no);
    longint offer_edge, w_edge;
    int offer_no;
    apb_start(1'b1, RegCtrl, {24'h0, port, 1'b0, deploy, 1'b1, 1'b1});
    while (!model.offer_valid) past_negedge();
    offer_edge = model.edge_no;
    offer_no   = queued_cell_number(model.offer_cell);
    apb_finish();
    w_edge = model.ctrl_write_edges[$];
    if (offer_edge != w_edge + 1 || offer_no != expected_no)
      fail($sformatf(
           "port_enable: first offer at edge %0d of cell %0d, expected at %0d of cell %0d",
           offer_edge,
           offer_no,
           w_edge + 1,
           expected_no
           ));
    port_now = port;
    foreach (enable_waiting_hi[k]) port_of_cell[enable_waiting_hi[k]] = int'(port);
    foreach (enable_waiting_lo[k]) port_of_cell[enable_waiting_lo[k]] = int'(port);
  endtask

  // Cells wait in both queues, never offered, while CTRL.ENABLE is clear: they arrived behind a
  // refused high cell, and ENABLE was cleared during that cell's delivered launch (with ENABLE
  // clear no transfer starts). One CTRL write sets ENABLE and changes PORT: the waiting head is
  // offered at the edge after the write's completion with the new port and keeps it in every
  // resend. PORT is written again while the last waiting high cell is in flight, so the low
  // head, first offered at that cell's pop, takes the newer port; the first offered cell and
  // the first low cell are each refused twice. Then ENABLE is cleared while a high cell is
  // held, with cells queued behind it, and set again with another PORT in one write: the held
  // cell keeps its first port, the others take the new one. With the reset settings also a
  // high cell committed at a frame start while a retried low cell of an older port is offered:
  // it takes the low cell's place at t0 + 1 with the port of that edge and is resent
  // (specification, "Transmitter settings" and "Offer and strict priority"). The test sets each
  // cell's expected port from the PORT written before the first offer that its own checks place.
  task automatic t_port_enable();
    int hi_count = HI_SLOTS < 3 ? HI_SLOTS : 3, lo_count = LO_SLOTS < 3 ? LO_SLOTS : 3;
    int lo_first, first_no, hi_held, lo_held = -1, hi_late = -1, delivered;
    int resent[$];
    longint w_edge, ta, commit_edge = -1;
    keep_link_cells = 1;
    port_now = 4'(seed % 16);
    // a high cell refused while the other cells arrive behind it (no low head is offered while
    // the high queue holds a cell)
    enable_hold_and_queue(hi_count - 1, lo_count);
    lo_first = enable_waiting_lo[0];
    first_no = hi_count > 1 ? enable_waiting_hi[0] : lo_first;
    if (model.q_hi.size() != hi_count || model.q_lo.size() != lo_count)
      fail($sformatf(
           "port_enable: fills %0d and %0d, expected %0d and %0d",
           model.q_hi.size(),
           model.q_lo.size(),
           hi_count,
           lo_count
           ));
    // the launch after the next one delivers it; ENABLE cleared while that launch is in flight
    wait_launches(1);
    ack_pat.mode = ACK_ALWAYS;
    delivered = int'(model.regs.cnt[CntDelivered]);
    wait_launches(1);
    ta = model.launch_edges[$];
    ack_pat.mode = ACK_NEVER;
    write_port(port_now, 1'b0);
    w_edge = model.ctrl_write_edges[$];
    wait_clk(3 * frame_len);
    if (!model.in_flight && model.regs.cnt[CntDelivered] == delivered + 1 && w_edge > ta &&
        model.q_hi.size() == hi_count - 1 && model.q_lo.size() == lo_count &&
        !model.offer_valid) begin
      if (model.q_hi.size() > 0 && model.q_hi[0].src_taken) fail("port_enable: high head offered");
      if (model.q_lo[0].src_taken) fail("port_enable: low head offered");
    end else begin
      fail($sformatf(
           "port_enable: ENABLE clear at %0d, launch at %0d: %0d delivered, fills %0d and %0d",
           w_edge,
           ta,
           int'(model.regs.cnt[CntDelivered]) - delivered,
           model.q_hi.size(),
           model.q_lo.size()
           ));
    end
    // ENABLE set and PORT changed in one write: every waiting cell is first offered after it
    enable_with_port(port_now + 4'h5, first_no);
    // the first offered cell refused twice, then the other high cells delivered, PORT written
    // during the last one's launch, and the first low cell refused twice; each frame's level is
    // drawn at its frame start, before its launch
    wait_launches(2);
    ack_pat.mode = ACK_ALWAYS;
    if (hi_count > 1) begin
      wait_launches(hi_count - 1);
      write_port(port_now + 4'h2, 1'b1);
      if (!model.in_flight || model.q_hi.size() != 1 || !model.flight_cell.prio)
        fail("port_enable: PORT not written while the last high cell was in flight");
      foreach (enable_waiting_lo[k]) port_of_cell[enable_waiting_lo[k]] = int'(port_now);
      ack_pat.mode = ACK_NEVER;
      wait_launches(2);
      ack_pat.mode = ACK_ALWAYS;
    end
    wait_drain();
    // ENABLE cleared while a high cell is held, the cells behind it queued
    enable_hold_and_queue(hi_count - 1, lo_count);
    hi_held = enable_held_no;
    write_port(port_now, 1'b0);
    wait_clk(3 * frame_len);
    if (model.q_hi.size() != hi_count || model.q_lo.size() != lo_count || model.offer_valid ||
        model.in_flight)
      fail($sformatf(
           "port_enable: fills %0d and %0d, offer %0d with ENABLE clear again",
           model.q_hi.size(),
           model.q_lo.size(),
           model.offer_valid
           ));
    // set again with another PORT: the held cell keeps its port, the others take the new one
    enable_with_port(port_now + 4'h3, hi_held);
    wait_launches(1);
    ack_pat.mode = ACK_ALWAYS;
    wait_drain();
    // Reset settings (LAUNCH 6): a low cell refused and offered again, no frame start while it
    // waits, PORT written; a high cell committed at edge J, where a frame start is placed (the
    // model knows J from the cell's last entry, JudgeLatency edges ahead): the selection at
    // J + 1 replaces the low cell by the high one with the port of J + 1
    if (deploy) begin
      ack_pat.mode = ACK_NEVER;
      ack_level = 0;
      lo_held = push_prio_cell(1'b0);
      port_of_cell[lo_held] = int'(port_now);
      wait_launches(1);
      frames_on = 0;
      while (!model.held_retry || !model.offer_valid || model.in_flight) past_negedge();
      write_port(port_now + 4'h6, 1'b1);
      hi_late = push_prio_cell(1'b1);
      port_of_cell[hi_late] = int'(port_now);
      while (commit_edge < 0) begin
        past_negedge();
        foreach (model.pipe[k])
        if (model.pipe[k].kind == EN_END || model.pipe[k].with_end)
          commit_edge = model.pipe[k].j_edge;
      end
      if (commit_edge <= model.edge_no + 1)
        fail($sformatf(
             "port_enable: commit edge %0d known only at edge %0d", commit_edge, model.edge_no));
      fs_plan.push_back(commit_edge);
      to_next_fs = 4 * frame_len;
      frames_on  = 1;
      to_edge(commit_edge + 2);
      if (!edge_in(
              model.commit_edges, commit_edge
          ) || !edge_in(
              model.fs_edges, commit_edge
          ) || !edge_in(
              model.new_offer_edges, commit_edge + 1
          ) || model.q_hi.size() != 1)
        fail($sformatf(
             "port_enable: no high commit and frame start at %0d with a new offer at %0d",
             commit_edge,
             commit_edge + 1
             ));
      wait_launches(2);
      ack_pat.mode = ACK_ALWAYS;
      wait_drain();
    end
    final_reads();
    check_link_ports("port_enable");
    // the scenario: the first offered cell, the first low cell, the held high cell and the
    // replacing high cell were each resent
    resent = '{first_no, lo_first, hi_held};
    if (deploy) resent.push_back(hi_late);
    foreach (resent[k]) begin
      int sends = link_sends(resent[k]);
      if (sends < 2)
        fail($sformatf("port_enable: cell %0d sent %0d times, not resent", resent[k], sends));
    end
    require(CV_RETRIES);
    require(CV_DELIVERED);
    if (deploy) require(CV_REPLACEMENT);
  endtask

  // A queue RAM read after a cut, LAUNCH 1 (the 4x4 element, every acknowledgement positive):
  // cells arrive back to back; for a launch with routing byte at ta, a frame start at an edge
  // W = ta + 4j - 3 (j >= 3) at which the writer writes a data word while the ring read of
  // word j is due cuts the cell, which is resent at once; a QRAM_DATA read has its setup edge
  // at W - 2. The read completes by s + 7 (specification, "Access timing"). Three such reads,
  // each alignment checked.
  task automatic t_qram_cut_resend();
    int corners = 0, cells_in = 80;
    int delivered_before = int'(model.regs.cnt[CntDelivered]);
    if (deploy) begin
      fail("qram_cut_resend: the test needs the 4x4 element deployment (LAUNCH 1)");
      return;
    end
    reg_write(RegQramAddr, 0);
    for (int n = 0; n < cells_in; n++) push_hit(-1, 0, 0);
    while (corners < 3 && !phy.idle()) begin
      longint ta, w_edge;
      bit write_due = 0;
      past_negedge();
      // the next rising edge is edge_no + 1; a transfer started now has its setup edge at
      // edge_no + 2, so W = edge_no + 4
      w_edge = model.edge_no + 4;
      if (model.launch_edges.size() == 0 || !model.in_flight) continue;
      ta = model.launch_edges[$];
      // the routing byte of the bench's last frame start, t0 + LAUNCH
      if (ta != model.frame_t0 + 1) continue;
      if (w_edge - ta < 9 || w_edge - ta > 45 || (w_edge - ta) % 4 != 1) continue;
      foreach (model.pipe[k])
      if (model.pipe[k].kind == EN_DATA && model.pipe[k].j_edge == w_edge - 1) write_due = 1;
      if (!write_due) continue;
      fs_plan.push_back(w_edge);
      apb_start(1'b0, RegQramData, 32'h0);
      apb_finish();
      if (!edge_in(model.qram_write_edges, w_edge))
        fail($sformatf("qram_cut_resend: no queue RAM write at W = %0d", w_edge));
      if (!edge_in(model.cut_edges, w_edge + 1) || !edge_in(model.launch_edges, w_edge + 1))
        fail($sformatf("qram_cut_resend: no cut and resend at W = %0d", w_edge));
      if (model.qram_read_setups.size() == 0 || model.qram_read_setups[$] != w_edge - 2)
        fail($sformatf("qram_cut_resend: QRAM_DATA setup not at W - 2 = %0d", w_edge - 2));
      else if (model.qram_read_dones[$] > w_edge - 2 + 7)
        fail($sformatf(
             "qram_cut_resend: QRAM_DATA read completed at s + %0d",
             model.qram_read_dones[$] - model.qram_read_setups[$]
             ));
      corners++;
      wait_clk(2 * frame_len);
    end
    if (corners < 3)
      fail($sformatf("qram_cut_resend: the corner was reached %0d times of 3", corners));
    wait_drain();
    final_reads();
    if (int'(model.regs.cnt[CntDelivered]) - delivered_before != cells_in)
      fail($sformatf(
           "qram_cut_resend: %0d of %0d cells delivered",
           int'(model.regs.cnt[CntDelivered]) - delivered_before,
           cells_in
           ));
    require(CV_CUT);
  endtask

  // A queue RAM read after an early cut at LAUNCH 1 (the 4x4 element, every acknowledgement
  // positive): frame starts only where the test places them; a cell is launched at ta, a frame
  // start at ta + 1 or ta + 2 (in turn) cuts it and resends it at once, while the writer writes
  // a data word of an arriving cell at the edge after the cut; a QRAM_DATA read has its setup
  // edge at ta - 1 and completes by s + 7 (specification, "Access timing"). Four such reads,
  // each alignment checked.
  task automatic t_qram_cut_early();
    int corners = 0;
    int queued_before = int'(model.regs.cnt[CntQueued]);
    int delivered_before = int'(model.regs.cnt[CntDelivered]);
    if (deploy) begin
      fail("qram_cut_early: the test needs the 4x4 element deployment (LAUNCH 1)");
      return;
    end
    wait_drain();
    frames_on = 0;
    reg_write(RegQramAddr, 0);
    for (int n = 0; n < 60; n++) push_hit(-1, 0, 0);
    while (corners < 4 && !phy.idle()) begin
      longint cut = corners % 2 == 0 ? 1 : 2, write_at = -1, ta;
      bit hdr_pending = 0;
      past_negedge();
      // a cell offered, the transmitter's slot free, the arriving cell admitted
      if (!model.offer_valid || model.in_flight || model.lnk.st != ST_IDLE ||
          model.lnk.settle != 0 || !model.c_admit)
        continue;
      foreach (model.pipe[k]) begin
        if (model.pipe[k].kind == EN_HDR) hdr_pending = 1;
        if (!hdr_pending && write_at < 0 && model.pipe[k].kind == EN_DATA &&
            model.pipe[k].j_edge + 1 >= model.edge_no + cut + 6)
          write_at = model.pipe[k].j_edge + 1;
      end
      if (write_at < 0) continue;
      // write at ta + cut + 1; the launch's frame start at ta - 1, the cut's at ta + cut
      ta = write_at - cut - 1;
      fs_plan.push_back(ta - 1);
      fs_plan.push_back(ta + cut);
      to_edge(ta - 3);
      apb_start(1'b0, RegQramData, 32'h0);
      apb_finish();
      to_edge(ta + cut + 2);
      if (!edge_in(model.launch_edges, ta))
        fail($sformatf("qram_cut_early: no launch at ta = %0d", ta));
      if (!edge_in(model.qram_write_edges, write_at))
        fail($sformatf("qram_cut_early: no queue RAM write at ta + %0d", cut + 1));
      if (!edge_in(model.cut_edges, ta + cut + 1) || !edge_in(model.launch_edges, ta + cut + 1))
        fail($sformatf("qram_cut_early: no cut and resend at ta + %0d", cut));
      if (model.qram_read_setups.size() == 0 || model.qram_read_setups[$] != ta - 1)
        fail($sformatf("qram_cut_early: QRAM_DATA setup not at ta - 1 = %0d", ta - 1));
      else if (model.qram_read_dones[$] > ta - 1 + 7)
        fail($sformatf(
             "qram_cut_early: QRAM_DATA read completed at s + %0d (cut at ta + %0d)",
             model.qram_read_dones[$] - model.qram_read_setups[$],
             cut
             ));
      corners++;
      wait_clk(80);
    end
    if (corners < 4)
      fail($sformatf("qram_cut_early: the corner was reached %0d times of 4", corners));
    frames_on  = 1;
    to_next_fs = 3;
    wait_drain();
    final_reads();
    if (int'(model.regs.cnt[CntDelivered]) - delivered_before !=
        int'(model.regs.cnt[CntQueued]) - queued_before)
      fail("qram_cut_early: not every queued cell delivered");
    require(CV_CUT);
  endtask

  // A queue RAM read after a cut that a replacement follows (reset settings, the 16x16
  // fabric): a low cell is launched at ta while a high cell's last word (DATA 12 with END) is
  // written at ta + 1 (with late, at ta + 3), a frame start at ta + 2 cuts the low cell, the
  // selection at ta + 3 offers the high cell in its place (cell_new) and reads its head word; a
  // QRAM_DATA read has its setup edge at ta - 1 and completes by s + 7. Three rounds, each
  // alignment checked.
  task automatic t_qram_cut_replace(bit late);
    longint end_write = late ? 3 : 1;  // the high cell's last word written at ta + end_write
    if (!deploy) begin
      fail("qram_cut_replace: the test needs the reset settings (+fabric)");
      return;
    end
    reg_write(RegQramAddr, 0);
    for (int round = 0; round < 3; round++) begin
      longint j_end = -1, ta;
      int launches_before, delivered_before;
      wait_drain();
      frames_on = 0;
      delivered_before = int'(model.regs.cnt[CntDelivered]);
      push_hit(0, 0, 0);
      while (!model.offer_valid || !phy.idle()) past_negedge();
      push_hit(1, 0, 0);
      // the high cell's last word and END: its judge edge J is known from its read at J - 8,
      // and from the read edge of its 53rd octet (the only one with last) a few edges earlier
      while (j_end < 0) begin
        past_negedge();
        foreach (model.pipe[k])
        if (model.pipe[k].kind == EN_DATA && model.pipe[k].word_no == 12 && model.pipe[k].with_end)
          j_end = model.pipe[k].j_edge;
        foreach (model.words[k])
        if (model.words[k].last && model.words[k].r_edge >= 0)
          j_end = model.words[k].r_edge + JudgeLatency;
      end
      // written at J + 1 = ta + end_write; the frame start at t0 = ta - LAUNCH
      ta = j_end + 1 - end_write;
      if (ta - 6 <= model.edge_no + 1) begin
        fail("qram_cut_replace: the high cell's END found too late to place the frame start");
        return;
      end
      launches_before = model.launch_edges.size();
      to_next_fs = 1 << 30;
      frames_on = 1;
      fs_plan.push_back(ta - 6);
      fs_plan.push_back(ta + 2);
      to_edge(ta - 3);
      apb_start(1'b0, RegQramData, 32'h0);
      apb_finish();
      to_edge(ta + 4);
      if (model.launch_edges.size() <= launches_before ||
          model.launch_edges[launches_before] != ta ||
          model.launched_cells[launches_before].prio)
        fail($sformatf(
             "qram_cut_replace: round %0d, no launch of the low cell at ta = %0d", round, ta));
      if (!edge_in(model.qram_write_edges, ta + end_write))
        fail($sformatf(
             "qram_cut_replace: round %0d, no queue RAM write at ta + %0d", round, end_write));
      if (!edge_in(model.cut_edges, ta + 3))
        fail($sformatf("qram_cut_replace: round %0d, no cut at ta + 2", round));
      if (!edge_in(model.new_offer_edges, ta + 3))
        fail($sformatf("qram_cut_replace: round %0d, no replacement at ta + 3", round));
      if (model.qram_read_setups.size() == 0 || model.qram_read_setups[$] != ta - 1)
        fail($sformatf("qram_cut_replace: round %0d, QRAM_DATA setup not at ta - 1", round));
      else if (model.qram_read_dones[$] > ta - 1 + 7)
        fail($sformatf(
             "qram_cut_replace: round %0d, QRAM_DATA read completed at s + %0d",
             round,
             model.qram_read_dones[$] - model.qram_read_setups[$]
             ));
      wait_drain();
      if (int'(model.regs.cnt[CntDelivered]) - delivered_before != 2)
        fail($sformatf(
             "qram_cut_replace: round %0d, %0d of 2 cells delivered",
             round,
             int'(model.regs.cnt[CntDelivered]) - delivered_before
             ));
    end
    final_reads();
    require(CV_REPLACEMENT);
    require(CV_CUT);
  endtask

  // The UTOPIA receiver after a reset that cut a cell right after its first octet's enable
  // (line_rst_n alone, or rst_n with clk_side): the PHY keeps the 52 octets left (its
  // assumption U7) and sends them when enabled again, without a start flag; the next cell's
  // first octet, with the start flag, is the 53rd octet of that transfer, and CTRL.ENABLE is
  // cleared so that the enable bit is 0 at that transfer's boundary. The start flag restarts
  // the enables (U5) and the new cell is received whole; a third cell follows once ENABLE is
  // set again. The model checks utp_rx_enb_n at every line edge; the bench checks the
  // sequence on the bus from the PHY's log.
  task automatic t_realign(bit clk_side);
    localparam int Lead = 12;  // line edges from the push to the cell available
    logic [31:0] ctrl_on = {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b1};
    logic [31:0] value;
    longint t_x, t_u, fall;
    int gap, xfer_first, started_before, rx_before, delivered_before;
    wait_drain();
    rx_before = int'(model.regs.cnt[CntRxCells]);
    delivered_before = int'(model.regs.cnt[CntDelivered]);
    @(posedge line_clk);
    t_x = now_ps();
    // the PHY counts one idle edge per falling edge: with gap = its count + Lead it shows the
    // cell available at line edge u0 = x + Lead, and the first enable is at u = u0 + 1
    gap = phy.gap_count + Lead;
    started_before = phy.entries_started;
    xfer_first = phy.xfer_q.size();
    push_hit(-1, 0, gap);
    push_hit(-1, 0, 0);
    push_hit(-1, 0, 0);
    t_u  = t_x + longint'(Lead) * line_ps + line_ps;
    // the reset falls a quarter line period after u, before the PHY's falling edge: the PHY
    // sends the first octet and sees the enable high after it
    fall = off_edges(t_u + line_ps / 4);
    if (fall >= t_u + line_ps / 2 - 3) fail("bench: realign reset instant past the line cycle");
    if (clk_side) reset_start(1, fall, 3 * clk_ps, 0, 0, 0);
    else reset_start(0, 0, 0, 1, fall, line_ps / 2);
    // the enable as the PHY samples it at u - 1 and u (driven after the edge before); both
    // instants lie ahead, which the linter cannot see
    // verilator lint_off ZERODLY
    #((t_u - line_ps - line_ps / 4 - now_ps()) * 1ps);
    if (phy.rx_enb_n !== 1'b1) fail("realign: utp_rx_enb_n low at u - 1");
    #(line_ps * 1ps);
    // verilator lint_on ZERODLY
    if (phy.rx_enb_n !== 1'b0) fail("realign: utp_rx_enb_n not low at u for the first octet");
    reset_finish();
    @(negedge line_clk);
    @(posedge line_clk);
    if (phy.cur_left != 52)
      fail($sformatf("realign: the PHY holds %0d octets of the cut cell, 52 expected", phy.cur_left
           ));
    if (clk_side) begin
      wait_clk(20);
      reprogram();
    end
    // ENABLE cleared while the transfer of the rest runs: 0 at its boundary, 53 enables on
    wait_clk(int'(25 * line_ps / clk_ps));
    reg_write(RegCtrl, {ctrl_on[31:1], 1'b0});
    wait_clk(int'(90 * line_ps / clk_ps));
    if (phy.entries_started != started_before + 2)
      fail($sformatf(
           "realign: %0d cells started, 2 expected while ENABLE is clear",
           phy.entries_started - started_before
           ));
    // the bus: the first octet before the reset; then 52 octets without a start flag and the
    // next cell's first octet on 53 consecutive edges; one edge without an octet; its other
    // 52 octets on consecutive edges
    if (phy.xfer_q.size() < xfer_first + 106) fail("realign: fewer octets on the bus than sent");
    else begin
      bit ok = phy.xfer_q[xfer_first].soc;
      for (int k = 1; k <= 53; k++) begin
        if (phy.xfer_q[xfer_first+k].soc != (k == 53)) ok = 0;
        if (k > 1 && phy.xfer_q[xfer_first+k].edge_no != phy.xfer_q[xfer_first+k-1].edge_no + 1)
          ok = 0;
      end
      if (!ok)
        fail("realign: the cut cell's rest and the start flag not the 53 octets of one transfer");
      if (phy.xfer_q[xfer_first+54].edge_no != phy.xfer_q[xfer_first+53].edge_no + 2)
        fail("realign: the enables after the start flag did not resume after one edge");
      for (int k = 55; k <= 105; k++)
      if (phy.xfer_q[xfer_first+k].soc ||
          phy.xfer_q[xfer_first+k].edge_no != phy.xfer_q[xfer_first+k-1].edge_no + 1)
        fail($sformatf("realign: octet %0d of the new cell out of place", k - 52));
    end
    reg_write(RegCtrl, ctrl_on);
    wait_drain();
    final_reads();
    reg_read(RegCntBase + 12'(4 * CntRxCells), value);
    if (int'(value) - (clk_side ? 0 : rx_before) != 2)
      fail($sformatf("realign: RX_CELLS reads %0d, 2 cells expected after the reset", value));
    if (int'(model.regs.cnt[CntDelivered]) - (clk_side ? 0 : delivered_before) != 2)
      fail($sformatf(
           "realign: %0d cells delivered after the reset, 2 expected", model.regs.cnt[CntDelivered]
           ));
  endtask

  // An offer changed while a launch could be pending (the 4x4 element, FRAME_LEN 64): a low
  // cell offered while no frame starts, LAUNCH 4 in settings(t0 - 3) and race_launch from
  // t0 - 2 (a LAUNCH write completing at t0 - 3), frame starts at t0 and t0 + race_k; with
  // race 1 a high cell committed at t0, with race 2 a CTRL write clearing ENABLE completing at
  // t0 - 9 (no selection edge comes before t0 + 1, which sees it clear). The frame at
  // t0 + race_k launches with its offer edge at t0 + race_k + race_launch - 2: at or before
  // t0 + 1 for (1, 1), (2, 1) and (1, 2). The specification ("Offer and strict priority") lets
  // the offer change at t0 + 1 only if LAUNCH is 4 or more in settings(t0 - 3), (t0 - 2) and
  // (t0 - 1); the model decides what follows, every link byte, counter and queue is compared,
  // and each alignment is checked.
  int race = 0;
  longint race_launch = 1, race_k = 1;

  task automatic t_launch_race();
    logic [31:0] ctrl_on = {24'h0, 4'(seed % 16), 1'b0, deploy, 1'b1, 1'b1};
    longint t0, j_end = -1, ta;
    int low_id, delivered_before, cells_in = race == 1 ? 2 : 1, fs_seen = 0;
    if (deploy || frame_len != 64 || !(race == 1 || race == 2) || race_launch < 1 ||
        race_launch > 3 || race_k < 1 || race_k > 3) begin
      fail($sformatf(
           "launch_race: needs deploy 0, frame 64, race 1 or 2, LAUNCH' and k 1 .. 3: %0d %0d %0d %0d %0d",
           deploy,
           frame_len,
           race,
           race_launch,
           race_k
           ));
      return;
    end
    wait_drain();
    frames_on = 0;
    wait_clk(2 * frame_len);
    reg_write(RegLaunch, 32'd4);
    delivered_before = int'(model.regs.cnt[CntDelivered]);
    push_hit(0, 0, 0);
    while (!model.offer_valid || !phy.idle() || model.words.size() > 0 || model.pipe.size() > 0)
      past_negedge();
    if (model.offer_cell.prio) fail("launch_race: the first cell offered is not a low cell");
    low_id = model.offer_cell.id;
    if (race == 1) begin
      push_hit(1, 0, 0);
      // the high cell's END (DATA 12 with END): its judge edge from the read edge of its 53rd
      // octet, eleven edges ahead
      while (j_end < 0) begin
        past_negedge();
        foreach (model.pipe[k])
        if (model.pipe[k].kind == EN_DATA && model.pipe[k].word_no == 12 && model.pipe[k].with_end)
          j_end = model.pipe[k].j_edge;
        foreach (model.words[k])
        if (model.words[k].last && model.words[k].r_edge >= 0)
          j_end = model.words[k].r_edge + JudgeLatency;
      end
      t0 = j_end;
      if (t0 - 8 < model.edge_no) begin
        fail($sformatf(
             "launch_race: the high cell's END found at %0d, too late for t0 = %0d",
             model.edge_no,
             t0
             ));
        return;
      end
    end else begin
      t0 = model.edge_no + 20;
    end
    fs_plan.push_back(t0);
    fs_plan.push_back(t0 + race_k);
    if (race == 2) begin
      to_edge(t0 - 14);
      apb_start(1'b1, RegCtrl, {ctrl_on[31:1], 1'b0});
      apb_finish();
    end
    to_edge(t0 - 8);
    apb_start(1'b1, RegLaunch, 32'(race_launch));
    apb_finish();
    to_edge(t0);
    if (!model.offer_valid || model.offer_cell.id != low_id || model.in_flight)
      fail($sformatf("launch_race: the low cell not offered, or a cell in flight, at t0 = %0d", t0
           ));
    ta = t0 + race_k + race_launch;
    to_edge(ta + 2);
    // the alignment: LAUNCH 4 up to settings(t0 - 3), race_launch from t0 - 2; the frame starts;
    // the commit or the ENABLE clear; the launch of the frame at t0 + k
    if (model.launch_write_edges.size() < 2 || model.launch_write_edges[$] != t0 - 3 ||
        model.launch_write_values[$] != 8'(race_launch) ||
        model.launch_write_values[$-1] != 8'd4 || model.launch_write_edges[$-1] >= t0 - 3)
      fail($sformatf(
           "launch_race: LAUNCH not 4 up to t0 - 3 and %0d from t0 - 2 (t0 = %0d)", race_launch, t0
           ));
    foreach (model.fs_edges[k])
      if (model.fs_edges[k] >= t0 - 8) begin
        fs_seen++;
        if (model.fs_edges[k] != t0 && model.fs_edges[k] != t0 + race_k)
          fail($sformatf("launch_race: a frame start at %0d, t0 = %0d", model.fs_edges[k], t0));
      end
    if (fs_seen != 2 || !edge_in(model.fs_edges, t0) || !edge_in(model.fs_edges, t0 + race_k))
      fail($sformatf("launch_race: no frame starts at t0 = %0d and t0 + %0d alone", t0, race_k));
    if (race == 1) begin
      bit high_at_t0 = 0;
      foreach (model.commit_edges[k])
      if (model.commit_edges[k] == t0 && model.commit_prios[k]) high_at_t0 = 1;
      if (!high_at_t0) fail($sformatf("launch_race: no high cell committed at t0 = %0d", t0));
    end else begin
      if (model.ctrl_write_edges.size() == 0 || model.ctrl_write_edges[$] != t0 - 9 ||
          model.regs.ctrl[0] != 1'b0)
        fail($sformatf("launch_race: CTRL.ENABLE not cleared at t0 - 9 = %0d", t0 - 9));
    end
    if (!edge_in(model.launch_edges, ta))
      fail($sformatf("launch_race: no launch at t0 + %0d + %0d = %0d", race_k, race_launch, ta));
    $display("METRIC ipc_launch_race race %0d launch %0d k %0d t0 %0d launch at %0d prio %0d",
             race, race_launch, race_k, t0, ta,
             model.launched_cells.size() > 0 ? int'(model.launched_cells[$].prio) : -1);
    if (race == 2) reg_write(RegCtrl, ctrl_on);
    frames_on = 1;
    wait_drain();
    final_reads();
    if (int'(model.regs.cnt[CntDelivered]) - delivered_before != cells_in)
      fail($sformatf(
           "launch_race: %0d of %0d cells delivered",
           int'(model.regs.cnt[CntDelivered]) - delivered_before,
           cells_in
           ));
  endtask

  // Headers just outside the unassigned rule (specification, "Unassigned and idle cells"):
  // VPI 0, VCI 0 and CLP 1 with a non-zero GFC or PT, and in the NNI format VPI 0 .. 7 zero with
  // VPI 8 .. 11 not; they are looked up, all at table index 0. Beside them unassigned cells
  // with GFC and PT bits and idle cells. Three rounds: entry 0 holds another connection (every
  // boundary header misses), then the connection VPI 0 / VCI 0, then (NNI) VPI 0x800 / VCI 0
  // (the headers with that VPI and VCI hit and are delivered). The bench counts the expected
  // outcomes by its own reading of the rule; the model compares every edge and read.
  task automatic t_unassigned_edges();
    logic [31:0] value;
    int exp_unassigned = 0, exp_miss = 0, exp_queued = 0, rounds = HDR_FORMAT != 0 ? 3 : 2;
    int rx_before = int'(model.regs.cnt[CntRxCells]);
    int una_before = int'(model.regs.cnt[CntUnassigned]);
    int miss_before = int'(model.regs.cnt[CntMiss]);
    int queued_before = int'(model.regs.cnt[CntQueued]);
    int cells_in = 0;
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] headers[$];
      ipc_conn_t entry0 = random_conn(0, 1'b1);
      if (round == 1) begin
        entry0.vpi = 12'h000;
        entry0.vci = 16'h0000;
      end else if (round == 2) begin
        entry0.vpi = 12'h800;
        entry0.vci = 16'h0000;
      end
      wait_drain();
      builder.conns[0] = entry0;
      write_entry(0, entry0);
      if (HDR_FORMAT == 0) begin
        // CLP 1 with GFC bits, with PT bits, with both; the idle cell; unassigned with both
        for (int g = 1; g < 16; g += 3) headers.push_back({4'(g), 8'h00, 16'h0000, 3'h0, 1'b1});
        for (int p = 1; p < 8; p += 2) headers.push_back({4'h0, 8'h00, 16'h0000, 3'(p), 1'b1});
        headers.push_back({4'h8, 8'h00, 16'h0000, 3'h4, 1'b1});
        headers.push_back({4'hF, 8'h00, 16'h0000, 3'h7, 1'b1});
        headers.push_back(32'h0000_0001);
        headers.push_back({4'h5, 8'h00, 16'h0000, 3'h2, 1'b0});
        headers.push_back({4'h0, 8'h00, 16'h0000, 3'h6, 1'b0});
      end else begin
        // VPI 8 .. 11 alone non-zero, CLP 0 (PT with and without bits) and CLP 1; VPI 0 with
        // CLP 1 and PT bits; the idle cell; unassigned with PT bits
        for (int v = 1; v < 16; v += 2)
        headers.push_back({4'(v), 8'h00, 16'h0000, 3'(v % 8), 1'b0});
        headers.push_back({4'h8, 8'h00, 16'h0000, 3'h0, 1'b0});
        headers.push_back({4'h8, 8'h00, 16'h0000, 3'h3, 1'b1});
        headers.push_back({4'h2, 8'h00, 16'h0000, 3'h0, 1'b1});
        for (int p = 1; p < 8; p += 3) headers.push_back({12'h000, 16'h0000, 3'(p), 1'b1});
        headers.push_back(32'h0000_0001);
        headers.push_back({12'h000, 16'h0000, 3'h5, 1'b0});
      end
      foreach (headers[k]) begin
        logic [31:0] h = headers[k];
        logic [11:0] vpi = HDR_FORMAT != 0 ? h[31:20] : {4'h0, h[27:20]};
        logic [15:0] vci = h[19:4];
        if ((vpi == 12'h000 && vci == 16'h0000 && !h[0]) || h == 32'h0000_0001) exp_unassigned++;
        else if (entry0.valid && entry0.vpi == vpi && entry0.vci == vci) exp_queued++;
        else exp_miss++;
        builder.push_header(h);
        phy.push_words(builder.words, $urandom_range(0, 1) * $urandom_range(0, 100));
        cells_in++;
      end
    end
    wait_drain();
    reg_read(RegCntBase + 12'(4 * CntRxCells), value);
    if (int'(value) - rx_before != cells_in)
      fail($sformatf(
           "unassigned_edges: RX_CELLS rose by %0d, %0d cells sent",
           int'(value) - rx_before,
           cells_in
           ));
    reg_read(RegCntBase + 12'(4 * CntUnassigned), value);
    if (int'(value) - una_before != exp_unassigned)
      fail($sformatf(
           "unassigned_edges: UNASSIGNED rose by %0d, expected %0d",
           int'(value) - una_before,
           exp_unassigned
           ));
    reg_read(RegCntBase + 12'(4 * CntMiss), value);
    if (int'(value) - miss_before != exp_miss)
      fail($sformatf(
           "unassigned_edges: MISS rose by %0d, expected %0d", int'(value) - miss_before, exp_miss
           ));
    reg_read(RegCntBase + 12'(4 * CntQueued), value);
    if (int'(value) - queued_before != exp_queued)
      fail($sformatf(
           "unassigned_edges: QUEUED rose by %0d, expected %0d",
           int'(value) - queued_before,
           exp_queued
           ));
    if (exp_miss == 0 || exp_queued == 0 || exp_unassigned == 0)
      fail("unassigned_edges: an outcome the test needs has no cell");
    final_reads();
    require(CV_UNASSIGNED);
    require(CV_MISS);
    require(CV_DELIVERED);
  endtask

  // ---------------------------------------------------------------- test processes
  // Each test in a process of its own: the simulator inlines every task call, and one process
  // holding every test becomes one function too large to compile quickly.
  event tests_go;
  bit   test_ended = 0;
  function automatic bit known_test(string name);
    string names[$] = '{
        "back_to_back",
        "hec",
        "unassigned",
        "miss",
        "table_live",
        "queue_full",
        "clp",
        "nack_limit",
        "nack_retry",
        "cfg_err",
        "cut",
        "short_long",
        "gaps",
        "priority",
        "reset",
        "random",
        "regs",
        "enable",
        "saturate",
        "line_reset",
        "clk_reset",
        "pair_reset",
        "unassigned_gfc_pt",
        "port_hold",
        "port_corners",
        "port_pop",
        "port_enable",
        "qram_cut_resend",
        "qram_cut_replace",
        "qram_cut_replace_late",
        "qram_cut_early",
        "realign_line_reset",
        "realign_clk_reset",
        "launch_race",
        "unassigned_edges"
    };
    foreach (names[k]) if (names[k] == name) return 1;
    return 0;
  endfunction
  initial begin
    @(tests_go);
    if (test_name == "back_to_back") begin
      t_back_to_back();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "hec") begin
      t_hec();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "unassigned") begin
      t_unassigned();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "miss") begin
      t_miss();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "table_live") begin
      t_table_live();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "queue_full") begin
      t_queue_full();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "clp") begin
      t_clp();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "nack_limit") begin
      t_nack_limit();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "nack_retry") begin
      t_nack_retry();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "cfg_err") begin
      t_cfg_err();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "cut") begin
      t_cut();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "short_long") begin
      t_short_long();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "gaps") begin
      t_gaps();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "priority") begin
      t_priority();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "reset") begin
      t_reset();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "random") begin
      t_random();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "regs") begin
      t_regs();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "enable") begin
      t_enable();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "saturate") begin
      t_saturate();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "line_reset") begin
      t_line_reset();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "clk_reset") begin
      t_clk_reset();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "pair_reset") begin
      t_pair_reset();
      test_ended = 1;
    end
  end

  initial begin
    @(tests_go);
    if (test_name == "unassigned_gfc_pt") begin
      t_unassigned_gfc_pt();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "port_hold") begin
      t_port_hold();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "port_corners") begin
      t_port_corners();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "port_pop") begin
      t_port_pop();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "port_enable") begin
      t_port_enable();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "qram_cut_resend") begin
      t_qram_cut_resend();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "qram_cut_replace") begin
      t_qram_cut_replace(1'b0);
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "qram_cut_replace_late") begin
      t_qram_cut_replace(1'b1);
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "qram_cut_early") begin
      t_qram_cut_early();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "realign_line_reset") begin
      t_realign(1'b0);
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "realign_clk_reset") begin
      t_realign(1'b1);
      test_ended = 1;
    end
  end

  initial begin
    @(tests_go);
    if (test_name == "launch_race") begin
      t_launch_race();
      test_ended = 1;
    end
  end
  initial begin
    @(tests_go);
    if (test_name == "unassigned_edges") begin
      t_unassigned_edges();
      test_ended = 1;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unknown";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    models.push_back(model);
    void'($value$plusargs("clk_ps=%d", clk_ps));
    void'($value$plusargs("line_ps=%d", line_ps));
    line_phase_ps = longint'($urandom_range(0, int'(line_ps) - 1));
    void'($value$plusargs("frame=%d", frame_len));
    void'($value$plusargs("cut_pct=%d", cut_pct));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("race=%d", race));
    void'($value$plusargs("race_launch=%d", race_launch));
    void'($value$plusargs("race_k=%d", race_k));
    if ($test$plusargs("fabric")) deploy = 1;
    if ($test$plusargs("ack_noise")) ack_noise = 1;
    if ($test$plusargs("garbage")) phy.garbage = 1;
    $display("ipc bench: test %s seed %0d clk %0d ps line %0d ps phase %0d ps deploy %0d",
             test_name, seed, clk_ps, line_ps, line_phase_ps, deploy);
    model.line_period = line_ps;
    model.clk_period  = clk_ps;
    bring_up(deploy, 90);
    ->tests_go;
    if (!known_test(test_name)) fail($sformatf("unknown test %s", test_name));
    else wait (test_ended);
    check_identities();
    if (model.table_unknown != 0) fail("a lookup found an entry the bench never wrote");
    if (model.apb_reads_checked == 0) fail("no register read was compared");
    print_metrics();
    finish_test(1, "");
  end
endmodule
