// Self-checking bench of ucs_fsgen: the reference model predicts every output pin at every
// edge and the data of every register read; directed cases for every register, test mode,
// skew pattern and misuse, reset in operation, and random stimulus on fixed seeds. The
// saturate test deposits values into design flops (section "deposits").
module ucs_fsgen_tb #(
    parameter int NUM_OUTPUTS = 4,
    parameter int NUM_LINKS   = 16
);
  import ucs_fsgen_model_pkg::*;

  localparam int MaxPrinted = 10;
  localparam int MismatchLimit = 200;
  localparam int DefaultEdgeBudget = 400000;
  localparam int LinkBits = 8 * NUM_LINKS;
  localparam int IrqLatency = 2;
  localparam int LongestFrame = 65535;

  // Link stimulus modes
  localparam int PatQuiet = 0;  // active bits low everywhere
  localparam int PatPlan = 1;  // the test's per-link plan, the same in every frame
  localparam int PatRandom = 2;  // a random plan drawn per frame
  localparam int PatNoise = 3;  // random active bits at a per-link rate, drawn per frame
  // Plan offsets: never, or the frame's last position
  localparam int OfsNever = -1;
  localparam int OfsLast = -2;

  logic                   clk;
  logic                   rst_n = 1'b0;
  logic [   LinkBits-1:0] link_data = '0;
  wire  [NUM_OUTPUTS-1:0] frame_start_out;
  wire                    irq;

  ucs_apb_if apb (.pclk(clk));

  ucs_fsgen #(
      .NUM_OUTPUTS(NUM_OUTPUTS),
      .NUM_LINKS  (NUM_LINKS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start_out(frame_start_out),
      .link_data      (link_data),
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

  // Falling edge at 5, rising edge at 10: inputs settle half a period old_value they are sampled
  initial begin
    clk = 1'b1;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- run state
  ucs_fsgen_model model;
  string test_name = "unknown";
  int seed = 1;
  int edge_budget = DefaultEdgeBudget;
  int edge_now = 0;
  int edges_done = -1;
  event edge_event;
  int reset_left = 3;
  int mismatches = 0;
  int errors = 0;
  string first_error = "";
  int reads_checked = 0;
  int transfers_checked = 0;
  int pulses_seen = 0;
  int irq_edges = 0;
  int error_responses = 0;
  int burst_transfers = 0;
  int nonzero_reads = 0;
  bit finished = 1'b0;
  bit [31:0] ctrl_modes = '0;
  ucs_fsg_event_e required[$];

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
    $display("METRIC fsgen %s %s=%0d", test_name, name, value);
  endfunction

  // ---------------------------------------------------------------- link stimulus
  int pat_mode = PatQuiet;
  int pat_offset[FSG_MAX_LINKS];
  bit pat_edge[FSG_MAX_LINKS];
  bit pat_hold[FSG_MAX_LINKS];
  bit [7:0] pat_byte[FSG_MAX_LINKS];
  // The plan of the frame on the links now
  int frame_index_latched = -1;
  int frame_offset[FSG_MAX_LINKS];
  bit frame_edge[FSG_MAX_LINKS];
  bit frame_hold[FSG_MAX_LINKS];
  bit [7:0] frame_byte[FSG_MAX_LINKS];
  int frame_noise[FSG_MAX_LINKS];

  function automatic bit [7:0] idle_byte();
    return {7'($urandom), 1'b0};
  endfunction

  function automatic bit [7:0] any_byte();
    return 8'($urandom);
  endfunction

  function automatic int random_offset(int frame_len, int launch_point);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 10) return OfsNever;
    if (pick < 15) return 1;
    if (pick < 20) return frame_len - 1;
    if (pick < 60) begin
      int near;
      near = launch_point + $urandom_range(0, 8) - 4;
      return (near < 1) ? 1 : (near > frame_len - 1) ? frame_len - 1 : near;
    end
    return $urandom_range(1, frame_len - 1);
  endfunction

  function automatic void latch_plan(ucs_fsg_frame frame);
    frame_index_latched = frame.index;
    for (int k = 0; k < FSG_MAX_LINKS; k++) begin
      case (pat_mode)
        PatPlan: begin
          frame_offset[k] = (pat_offset[k] == OfsLast) ? frame.len() - 1 : pat_offset[k];
          frame_edge[k]   = pat_edge[k];
          frame_hold[k]   = pat_hold[k];
          frame_byte[k]   = pat_byte[k];
        end
        PatRandom: begin
          frame_offset[k] = random_offset(frame.len(), frame.settings.expect_ofs);
          frame_edge[k]   = ($urandom_range(0, 9) == 0);
          frame_hold[k]   = ($urandom_range(0, 39) == 0);
          frame_byte[k]   = any_byte() | 8'h01;
        end
        PatNoise: begin
          int rates[5] = '{0, 5, 30, 200, 1000};
          frame_noise[k] = rates[$urandom_range(0, 4)];
        end
        default: begin
          frame_offset[k] = OfsNever;
          frame_edge[k]   = 1'b0;
          frame_hold[k]   = 1'b0;
        end
      endcase
    end
  endfunction

  // An int index: only the bits that select an entry are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit [7:0] link_byte(int link, int position);
    if (pat_mode == PatNoise) begin
      return {7'($urandom), ($urandom_range(0, 999) < frame_noise[link])};
    end
    if (frame_hold[link]) return frame_byte[link];
    if (position == 0) return frame_edge[link] ? {7'($urandom), 1'b1} : idle_byte();
    if (frame_offset[link] < 0 || position < frame_offset[link]) return idle_byte();
    if (position == frame_offset[link]) return frame_byte[link];
    return any_byte();
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bytes for edge t: the frame covering t is known to the model from cycle t0-4
  function automatic void drive_links(int edge_at);
    ucs_fsg_frame frame;
    logic [LinkBits-1:0] value;
    frame = model.frame_at(edge_at);
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (frame == null) begin
        value[8*k+:8] = (pat_mode == PatQuiet || pat_mode == PatPlan) ? idle_byte() : any_byte();
      end else begin
        if (frame.index != frame_index_latched) latch_plan(frame);
        value[8*k+:8] = link_byte(k, edge_at - frame.t0);
      end
    end
    link_data = value;
  endfunction

  // ---------------------------------------------------------------- monitor and scoreboard
  function automatic void compare_edge();
    bit [FSG_MAX_OUTPUTS-1:0] exp_fs;
    bit exp_irq;
    bit exp_pready;
    bit exp_pslverr;
    bit [31:0] exp_prdata;
    bit exp_read;
    model.get_outputs(rst_n, exp_fs, exp_irq, exp_pready, exp_pslverr, exp_prdata, exp_read);
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      if (frame_start_out[k] !== exp_fs[k]) begin
        mismatches++;
        if (mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d frame_start_out[%0d] = %b, model %b",
              edge_now,
              k,
              frame_start_out[k],
              exp_fs[k]
          );
      end
      if (frame_start_out[k] === 1'b1) pulses_seen++;
    end
    if (irq !== exp_irq) begin
      mismatches++;
      if (mismatches <= MaxPrinted)
        $display("MISMATCH edge %0d irq = %b, model %b", edge_now, irq, exp_irq);
    end
    if (irq === 1'b1) irq_edges++;
    if (apb.pready !== exp_pready) begin
      mismatches++;
      if (mismatches <= MaxPrinted)
        $display("MISMATCH edge %0d pready = %b, model %b", edge_now, apb.pready, exp_pready);
    end
    if (exp_pready) begin
      transfers_checked++;
      if (apb.pslverr !== exp_pslverr) begin
        mismatches++;
        if (mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d pslverr = %b, model %b (paddr 0x%03h, pwrite %b)",
              edge_now,
              apb.pslverr,
              exp_pslverr,
              apb.paddr,
              apb.pwrite
          );
      end
    end
    if (exp_read) begin
      reads_checked++;
      if (apb.prdata !== exp_prdata) begin
        mismatches++;
        if (mismatches <= MaxPrinted)
          $display(
              "MISMATCH edge %0d prdata = %h, model %h (paddr 0x%03h)",
              edge_now,
              apb.prdata,
              exp_prdata,
              apb.paddr
          );
      end
    end
    if (mismatches >= MismatchLimit)
      finish_test(1'b0, $sformatf(
                  "mismatches=%0d: pins or read data differ from the model", mismatches));
  endfunction

  initial begin : monitor
    wait (model != null);
    process::self().srandom(seed ^ 32'h5EED_0001);
    forever begin
      @(negedge clk);
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      drive_links(edge_now);
      #1;
      // Edge 0 may still show the power-up state: the reset is applied at its rising edge
      if (edge_now > 0) compare_edge();
      model.step(rst_n, apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata,
                 FSG_LINK_BITS'(link_data));
      edges_done = edge_now;
      edge_now++;
      ->edge_event;
      if (edge_now > edge_budget)
        finish_test(1'b0, $sformatf(
                    "cycle watchdog: %0d edges over a budget of %0d", edge_now, edge_budget));
    end
  end

  // ---------------------------------------------------------------- deposits
  // The saturate test starts the 32-bit counters two events below 0xFFFF_FFFF, which no run
  // reaches by counting (2^32 frames). The hierarchical names in this section are design
  // names, used only for these deposits: a force and its release between two edges leave a
  // flop at the forced value until its next assignment. Each deposit is told to the model at
  // the same moment; expected values stay the model's. The frame timer's bound checker
  // compares the frame counter with its value at the edge before, so the deposits are made
  // between the last edge of a reset and the first edge after it, which the checker skips.
  event deposit_go;
  bit dep_frame_on = 1'b0, dep_meas_on = 1'b0, dep_edge_on = 1'b0;
  bit dep_link_on[NUM_LINKS];
  bit [31:0] dep_frame, dep_meas, dep_edge;
  bit [31:0] dep_link[NUM_LINKS];

  always @(deposit_go) begin
    if (dep_frame_on) begin
      force dut.u_timer.tmr_frame_count_q = dep_frame;
      release dut.u_timer.tmr_frame_count_q;
    end
    if (dep_meas_on) begin
      force dut.u_regs.reg_meas_count_q = dep_meas;
      release dut.u_regs.reg_meas_count_q;
    end
    if (dep_edge_on) begin
      force dut.u_regs.reg_edge_count_q = dep_edge;
      release dut.u_regs.reg_edge_count_q;
    end
  end
  for (genvar k = 0; k < NUM_LINKS; k++) begin : g_deposit
    always @(deposit_go)
      if (dep_link_on[k]) begin
        force dut.g_link[k].u_lstat.lst_count_q = dep_link[k];
        release dut.g_link[k].u_lstat.lst_count_q;
      end
  end

  // Applies the planned deposits to the design and the model, then forgets them.
  task automatic apply_deposits();
    if (dep_frame_on) model.deposit_counter(FSG_SAT_FRAME, dep_frame);
    if (dep_meas_on) model.deposit_counter(FSG_SAT_MEAS, dep_meas);
    if (dep_edge_on) model.deposit_counter(FSG_SAT_EDGE, dep_edge);
    for (int k = 0; k < NUM_LINKS; k++)
      if (dep_link_on[k]) model.deposit_counter(FSG_SAT_LINK + k, dep_link[k]);
    ->deposit_go;
    #1;
    dep_frame_on = 1'b0;
    dep_meas_on  = 1'b0;
    dep_edge_on  = 1'b0;
    for (int k = 0; k < NUM_LINKS; k++) dep_link_on[k] = 1'b0;
  endtask

  // The bench's procedures are methods of one class: Verilator inlines a module's tasks and
  // functions at every call site but calls class methods. Their bodies use the bench's state
  // and signals above. The class is declared inside the bench module, in the module's file.
  // verilator lint_off DECLFILENAME
  class bench_steps;

    // Every link on one plan, the same in every frame
    function automatic void set_pattern(int offset, bit edge_active, bit hold);
      pat_mode = PatPlan;
      for (int k = 0; k < FSG_MAX_LINKS; k++) begin
        pat_offset[k] = offset;
        pat_edge[k]   = edge_active;
        pat_hold[k]   = hold;
        pat_byte[k]   = {any_byte() | 8'h01};
      end
    endfunction

    // ---------------------------------------------------------------- timing and register access
    task automatic next_edge();
      @(edge_event);
    endtask

    // Returns right after edge target has been checked (half a cycle old_value the next one)
    task automatic wait_edge(int target);
      while (edges_done < target) @(edge_event);
    endtask

    task automatic wait_edges(int count);
      wait_edge(edges_done + count);
    endtask

    // Every access returns right after the monitor has checked its last edge, so that the next
    // access is set up at the following edge
    function automatic void note_transfer(logic err);
      if (err === 1'b1) error_responses++;
      check(apb.last_wait_cycles == 1, $sformatf(
            "APB transfer with %0d wait states, the specification has one", apb.last_wait_cycles));
    endfunction

    task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
      logic [31:0] rdata;
      logic err;
      apb.read(addr, rdata, err);
      note_transfer(err);
      data = rdata;
      next_edge();
    endtask

    // A read checked by the scoreboard alone
    task automatic reg_peek(input bit [11:0] addr);
      logic [31:0] rdata;
      logic err;
      apb.read(addr, rdata, err);
      note_transfer(err);
      if (rdata !== 32'h0) nonzero_reads++;
      next_edge();
    endtask

    task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
      logic err;
      apb.write(addr, data, err);
      note_transfer(err);
      next_edge();
    endtask

    task automatic reg_write_err(input bit [11:0] addr, input bit [31:0] data,
                                 input bit expect_err);
      logic err;
      apb.write(addr, data, err);
      note_transfer(err);
      next_edge();
      check(err === expect_err, $sformatf(
            "write 0x%03h: PSLVERR %b, the register map says %b", addr, err, expect_err));
    endtask

    task automatic reg_read_err(input bit [11:0] addr, input bit expect_err,
                                output bit [31:0] data);
      logic [31:0] rdata;
      logic err;
      apb.read(addr, rdata, err);
      note_transfer(err);
      next_edge();
      data = rdata;
      check(err === expect_err, $sformatf(
            "read 0x%03h: PSLVERR %b, the register map says %b", addr, err, expect_err));
      if (expect_err)
        check(rdata === 32'h0, $sformatf("read 0x%03h with PSLVERR: PRDATA %h", addr, rdata));
    endtask

    task automatic reg_expect(input bit [11:0] addr, input bit [31:0] expected, input string what);
      bit [31:0] data;
      reg_read(addr, data);
      check(data == expected, $sformatf(
            "%s: 0x%03h reads %h, expected %h", what, addr, data, expected));
    endtask

    // A write that completes exactly at edge w (set up at w-2)
    task automatic reg_write_at(input int w, input bit [11:0] addr, input bit [31:0] data);
      if (edges_done > w - 3) begin
        check(1'b0, $sformatf(
              "bench: write at edge %0d scheduled too late (edge %0d)", w, edges_done));
        return;
      end
      wait_edge(w - 3);
      reg_write(addr, data);
    endtask

    // A read that completes exactly at edge w, checked by the scoreboard
    task automatic reg_read_at(input int w, input bit [11:0] addr);
      if (edges_done > w - 3) begin
        check(1'b0, $sformatf("bench: read at edge %0d scheduled too late (edge %0d)", w, edges_done
              ));
        return;
      end
      wait_edge(w - 3);
      reg_peek(addr);
    endtask

    // Reset asserted from edge first for edges edges
    task automatic reset_at(input int first, input int edges);
      if (edges_done > first - 1) begin
        check(1'b0, $sformatf("bench: reset at edge %0d scheduled too late", first));
        return;
      end
      wait_edge(first - 1);
      reset_left = edges;
      wait_edge(first + edges - 1);
      ctrl_modes = '0;
    endtask

    task automatic reset_now(input int edges);
      reset_at(edges_done + 1, edges);
    endtask

    function automatic bit [31:0] ctrl_word(bit enable, bit single, bit clear);
      bit [31:0] word;
      word = ctrl_modes;
      word[FSG_CTRL_ENABLE] = enable;
      word[FSG_CTRL_SINGLE] = single;
      word[FSG_CTRL_CLEAR] = clear;
      return word;
    endfunction

    task automatic set_modes(input bit hold, input bit cut);
      ctrl_modes = '0;
      ctrl_modes[FSG_CTRL_HOLD_EN] = hold;
      ctrl_modes[FSG_CTRL_CUT_EN] = cut;
      reg_write(FSG_ADDR_CTRL, ctrl_word(model.enabled(), 1'b0, 1'b0));
    endtask

    // Until the timer is idle and every frame committed, plus the irq delay
    task automatic wait_quiet();
      while (model.busy() || model.frames_pending() != 0) next_edge();
      wait_edges(IrqLatency + 2);
    endtask

    // Back-to-back transfers on the interface's wires: each setup phase follows the completing
    // access phase at once, as APB3 allows (the interface's tasks leave an idle cycle between)
    task automatic apb_burst(input int count);
      for (int n = 0; n < count; n++) begin
        int waited;
        bit [11:0] addr;
        case ($urandom_range(
            0, 3
        ))
          0: addr = 12'(4 * $urandom_range(0, 19));
          1: addr = link_addr($urandom_range(0, NUM_LINKS - 1), 4'(4 * $urandom_range(0, 2)));
          2: addr = 12'($urandom);
          default: addr = 12'(4 * $urandom_range(7, 19));
        endcase
        @(negedge clk);
        apb.psel = 1'b1;
        apb.penable = 1'b0;
        apb.pwrite = ($urandom_range(0, 2) == 0) && addr != FSG_ADDR_CTRL &&
            addr != FSG_ADDR_FRAME_LEN;
        apb.paddr = addr;
        apb.pwdata = $urandom;
        @(negedge clk);
        apb.penable = 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
          if (waited > 4)
            finish_test(1'b0, $sformatf("APB: no PREADY for a burst transfer at 0x%03h", addr));
        end while (apb.pready !== 1'b1);
        burst_transfers++;
      end
      @(negedge clk);
      apb.psel = 1'b0;
      apb.penable = 1'b0;
      next_edge();
    endtask

    // Quiet, then every register through the scoreboard
    task automatic wait_quiet_read();
      wait_quiet();
      read_all();
    endtask

    // Exactly count more frames, then stop
    task automatic run_frames(input int count);
      int target;
      target = model.frames_scheduled() + count;
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      while (model.frames_scheduled() < target) next_edge();
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
    endtask

    task automatic clear_all();
      reg_write(FSG_ADDR_CTRL, ctrl_word(model.enabled(), 1'b0, 1'b1));
      reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
    endtask

    task automatic read_all();
      for (int addr = 0; addr <= int'(FSG_ADDR_LINK_EXPECT_ERR); addr += 4) reg_peek(12'(addr));
      for (int k = 0; k < NUM_LINKS; k++) begin
        reg_peek(12'(int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * k + int'(FSG_LINK_LAST)));
        reg_peek(12'(int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * k + int'(FSG_LINK_MINMAX)));
        reg_peek(12'(int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * k + int'(FSG_LINK_COUNT)));
      end
    endtask

    function automatic bit [11:0] link_addr(int link, bit [3:0] field);
      return 12'(int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * link + int'(field));
    endfunction

    function automatic bit [31:0] taps_mask();
      bit [31:0] mask;
      mask = '0;
      for (int k = 0; k < NUM_OUTPUTS; k++) mask[4*k+:4] = 4'hF;
      return mask;
    endfunction

    function automatic bit [31:0] link_mask();
      bit [31:0] mask;
      mask = '0;
      for (int k = 0; k < NUM_LINKS; k++) mask[k] = 1'b1;
      return mask;
    endfunction

    function automatic bit [31:0] random_taps();
      return $urandom & taps_mask();
    endfunction

    function automatic void require(ucs_fsg_event_e event_id);
      required.push_back(event_id);
    endfunction

    // ---------------------------------------------------------------- plan-based readback
    // With one fixed plan over frames_run frames after a CLEAR: what every link and result
    // register must read, computed from the plan and the settings the test wrote
    task automatic check_plan_results(input int frames_run, input int frame_len,
                                      input int expect_ofs, input int skew_tol,
                                      input int expect_tol);
      int arrival[FSG_MAX_LINKS];
      bit [31:0] arrived_mask;
      bit [31:0] edge_mask;
      bit [31:0] skew_err;
      bit [31:0] expect_err;
      int earliest;
      int latest;
      arrived_mask = '0;
      edge_mask = '0;
      earliest = frame_len;
      latest = 0;
      for (int k = 0; k < NUM_LINKS; k++) begin
        int ofs;
        ofs = (pat_offset[k] == OfsLast) ? frame_len - 1 : pat_offset[k];
        arrival[k] = -1;
        if (pat_hold[k]) arrival[k] = 1;
        else if (ofs >= 1 && ofs <= frame_len - 1) arrival[k] = ofs;
        edge_mask[k] = pat_edge[k] || pat_hold[k];
        if (arrival[k] >= 0) begin
          arrived_mask[k] = 1'b1;
          if (arrival[k] < earliest) earliest = arrival[k];
          if (arrival[k] > latest) latest = arrival[k];
        end
      end
      if (arrived_mask == '0) earliest = 0;
      skew_err   = '0;
      expect_err = '0;
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (arrival[k] < 0) continue;
        skew_err[k] = (arrival[k] - earliest > skew_tol);
        expect_err[k] = (arrival[k] > expect_ofs + expect_tol) || (arrival[k] < expect_ofs - expect_tol);
      end
      reg_expect(FSG_ADDR_FRAME_COUNT, frames_run, "plan: FRAME_COUNT");
      reg_expect(FSG_ADDR_MEAS_COUNT, frames_run, "plan: MEAS_COUNT");
      reg_expect(FSG_ADDR_EDGE_COUNT, (edge_mask != '0) ? frames_run : 32'h0, "plan: EDGE_COUNT");
      reg_expect(FSG_ADDR_RES_FRAME, frames_run, "plan: RES_FRAME");
      reg_expect(FSG_ADDR_RES_SPAN, {16'(latest), 16'(earliest)}, "plan: RES_SPAN");
      reg_expect(FSG_ADDR_RES_SKEW, {
                 2'b0,
                 6'($countones(edge_mask)),
                 2'b0,
                 6'($countones(arrived_mask)),
                 16'(latest - earliest)
                 }, "plan: RES_SKEW");
      reg_expect(FSG_ADDR_RES_ARRIVED, arrived_mask, "plan: RES_ARRIVED");
      reg_expect(FSG_ADDR_RES_EDGE, edge_mask, "plan: RES_EDGE");
      reg_expect(FSG_ADDR_LINK_SKEW_ERR, skew_err, "plan: LINK_SKEW_ERR");
      reg_expect(FSG_ADDR_LINK_EXPECT_ERR, expect_err, "plan: LINK_EXPECT_ERR");
      reg_expect(FSG_ADDR_STATUS, {28'b0, edge_mask != '0, expect_err != '0, skew_err != '0, 1'b1},
                 "plan: STATUS");
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (arrival[k] >= 0) begin
          reg_expect(link_addr(k, FSG_LINK_LAST), {7'b0, 1'b1, pat_byte[k], 16'(arrival[k])},
                     $sformatf("plan: LINK_LAST(%0d)", k));
          reg_expect(link_addr(k, FSG_LINK_MINMAX), {16'(arrival[k]), 16'(arrival[k])}, $sformatf(
                     "plan: LINK_MINMAX(%0d)", k));
          reg_expect(link_addr(k, FSG_LINK_COUNT), frames_run, $sformatf("plan: LINK_COUNT(%0d)", k
                     ));
        end else begin
          reg_expect(link_addr(k, FSG_LINK_LAST), 32'h0, $sformatf("plan: LINK_LAST(%0d)", k));
          reg_expect(link_addr(k, FSG_LINK_MINMAX), 32'h0000_FFFF, $sformatf(
                     "plan: LINK_MINMAX(%0d)", k));
          reg_expect(link_addr(k, FSG_LINK_COUNT), 32'h0, $sformatf("plan: LINK_COUNT(%0d)", k));
        end
      end
    endtask

    // One skew pattern: settings, a few frames, the readback from the plan
    task automatic run_plan(input int frame_len, input int expect_ofs, input int skew_tol,
                            input int expect_tol, input int frames_run);
      reg_write(FSG_ADDR_FRAME_LEN, frame_len);
      reg_write(FSG_ADDR_EXPECT, expect_ofs);
      reg_write(FSG_ADDR_TOL, {16'b0, 8'(expect_tol), 8'(skew_tol)});
      clear_all();
      run_frames(frames_run);
      wait_quiet();
      check_plan_results(frames_run, frame_len, expect_ofs, skew_tol, expect_tol);
    endtask

    // ---------------------------------------------------------------- tests
    task automatic test_reset_values();
      bit [31:0] data;
      // Explicit reset values from the register map, then every mapped register once more
      reg_expect(FSG_ADDR_ID, FSG_ID_VALUE, "reset: ID");
      reg_expect(FSG_ADDR_CTRL, 32'h0, "reset: CTRL");
      reg_expect(FSG_ADDR_STATUS, 32'h0, "reset: STATUS");
      reg_expect(FSG_ADDR_IRQ_EN, 32'h0, "reset: IRQ_EN");
      reg_expect(FSG_ADDR_FRAME_LEN, 32'd64, "reset: FRAME_LEN");
      reg_expect(FSG_ADDR_TAPS, 32'h0, "reset: TAPS");
      reg_expect(FSG_ADDR_TEST, 32'h0000_0102, "reset: TEST");
      reg_expect(FSG_ADDR_LAUNCH, 32'h0000_0506, "reset: LAUNCH");
      reg_expect(FSG_ADDR_EXPECT, 32'd6, "reset: EXPECT");
      reg_expect(FSG_ADDR_TOL, 32'h0, "reset: TOL");
      for (int addr = int'(FSG_ADDR_FRAME_COUNT); addr <= int'(FSG_ADDR_LINK_EXPECT_ERR); addr += 4)
        reg_expect(12'(addr), 32'h0, "reset: counters and results");
      for (int k = 0; k < NUM_LINKS; k++) begin
        reg_expect(link_addr(k, FSG_LINK_LAST), 32'h0, "reset: LINK_LAST");
        reg_expect(link_addr(k, FSG_LINK_MINMAX), 32'h0000_FFFF, "reset: LINK_MINMAX");
        reg_expect(link_addr(k, FSG_LINK_COUNT), 32'h0, "reset: LINK_COUNT");
      end
      // Nothing is emitted after reset until ENABLE or SINGLE
      pat_mode = PatNoise;
      wait_edges(300);
      check(pulses_seen == 0, "a frame start was emitted after reset without ENABLE or SINGLE");
      // Settings, a running timer and results, then reset: everything back to reset values
      reg_write(FSG_ADDR_FRAME_LEN, 32'd80);
      reg_write(FSG_ADDR_TAPS, random_taps());
      reg_write(FSG_ADDR_TEST, 32'h0000_0305);
      reg_write(FSG_ADDR_IRQ_EN, 32'h7F);
      set_modes(1'b1, 1'b1);
      run_frames(3);
      wait_quiet();
      read_all();
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges($urandom_range(100, 300));
      reset_now($urandom_range(1, 4));
      pulses_seen = 0;
      reg_expect(FSG_ADDR_FRAME_LEN, 32'd64, "after reset: FRAME_LEN");
      reg_expect(FSG_ADDR_TEST, 32'h0000_0102, "after reset: TEST");
      read_all();
      wait_edges(200);
      check(pulses_seen == 0, "a frame start was emitted after a reset in operation");
      reg_read(FSG_ADDR_CTRL, data);
      check(data == 32'h0, "CTRL not at its reset value after a reset in operation");
      require(FSG_EV_RESET_DROP);
    endtask

    task automatic test_registers();
      bit [11:0] rw_regs[7] = '{
          FSG_ADDR_IRQ_EN,
          FSG_ADDR_TAPS,
          FSG_ADDR_TEST,
          FSG_ADDR_LAUNCH,
          FSG_ADDR_EXPECT,
          FSG_ADDR_TOL,
          FSG_ADDR_FRAME_LEN
      };
      bit [31:0] rw_masks[7];
      bit [11:0] ro_regs[6] = '{
          FSG_ADDR_ID,
          FSG_ADDR_RES_FRAME,
          FSG_ADDR_RES_SPAN,
          FSG_ADDR_RES_SKEW,
          FSG_ADDR_RES_ARRIVED,
          FSG_ADDR_RES_EDGE
      };
      bit [31:0] data;
      rw_masks = '{32'h7F, taps_mask(), 32'hFFFF, 32'h0FFF, 32'hFFFF, 32'hFFFF, 32'hFFFF};
      // Read-write registers: patterns and random values read back through their masks
      foreach (rw_regs[r]) begin
        bit [31:0] patterns[$];
        patterns = '{32'h0, 32'hFFFF_FFFF, 32'h5555_5555, 32'hAAAA_AAAA};
        repeat (4) patterns.push_back($urandom);
        foreach (patterns[j]) begin
          bit [31:0] value;
          bit [31:0] old_value;
          value = patterns[j];
          reg_read(rw_regs[r], old_value);
          reg_write_err(rw_regs[r], value, 1'b0);
          if (rw_regs[r] == FSG_ADDR_FRAME_LEN && int'(value[15:0]) < FSG_LEN_MIN)
            reg_expect(rw_regs[r], old_value, "refused FRAME_LEN write changed the register");
          else reg_expect(rw_regs[r], value & rw_masks[r], "read-write register readback");
        end
      end
      // FRAME_LEN limits: below 57 (zero included) refused with LEN_ERR, bits 31:16 ignored
      reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      reg_write(FSG_ADDR_FRAME_LEN, 32'd64);
      begin
        bit [31:0] lengths[10] = '{
            32'd0,
            32'd1,
            32'd56,
            32'd57,
            32'd58,
            32'hFFFF,
            32'h1234_0039,
            32'hFFFF_0000,
            32'h0001_0038,
            32'd64
        };
        int current;
        current = 64;
        foreach (lengths[j]) begin
          bit refused;
          refused = int'(lengths[j][15:0]) < FSG_LEN_MIN;
          reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
          reg_write_err(FSG_ADDR_FRAME_LEN, lengths[j], 1'b0);
          if (!refused) current = int'(lengths[j][15:0]);
          reg_expect(FSG_ADDR_FRAME_LEN, current, "FRAME_LEN after a write");
          reg_read(FSG_ADDR_STATUS, data);
          check(data[FSG_ST_LEN_ERR] == refused, $sformatf(
                "FRAME_LEN write %h: LEN_ERR %b", lengths[j], data[FSG_ST_LEN_ERR]));
        end
      end
      // CTRL: mode bits read back, SINGLE and CLEAR read 0, writes to BUSY ignored
      repeat (8) begin
        bit [31:0] value;
        value = $urandom;
        value[FSG_CTRL_ENABLE] = 1'b0;
        value[FSG_CTRL_SINGLE] = 1'b0;
        reg_write_err(FSG_ADDR_CTRL, value, 1'b0);
        reg_expect(FSG_ADDR_CTRL, value & 32'h30, "CTRL readback");
      end
      reg_write(FSG_ADDR_CTRL, 32'h0);
      // Read-only registers: a write is an error and changes nothing
      foreach (ro_regs[r]) begin
        bit [31:0] old_value;
        reg_read(ro_regs[r], old_value);
        reg_write_err(ro_regs[r], ~old_value, 1'b1);
        reg_expect(ro_regs[r], old_value, "write to a read-only register changed it");
      end
      for (int k = 0; k < NUM_LINKS; k++)
        reg_write_err(link_addr(k, FSG_LINK_LAST), $urandom, 1'b1);
      // Unmapped: the gap below the link blocks, unaligned addresses, link block gaps, links
      // beyond NUM_LINKS and the rest of the space, read and write
      for (
          int addr = int'(FSG_ADDR_LINK_EXPECT_ERR) + 4; addr < int'(FSG_ADDR_LINK_BASE); addr += 4
      ) begin
        reg_read_err(12'(addr), 1'b1, data);
        reg_write_err(12'(addr), $urandom, 1'b1);
      end
      for (int addr = 0; addr <= int'(FSG_ADDR_LINK_EXPECT_ERR); addr += 4) begin
        reg_read_err(12'(addr + $urandom_range(1, 3)), 1'b1, data);
        reg_write_err(12'(addr + $urandom_range(1, 3)), $urandom, 1'b1);
      end
      for (int k = 0; k < NUM_LINKS; k++) begin
        reg_read_err(link_addr(k, 4'hC), 1'b1, data);
        reg_write_err(link_addr(k, 4'hC), $urandom, 1'b1);
        reg_read_err(link_addr(k, 4'(4 * $urandom_range(0, 2) + $urandom_range(1, 3))), 1'b1, data);
      end
      for (int k = NUM_LINKS; k < FSG_MAX_LINKS + 2; k++) begin
        reg_read_err(link_addr(k, FSG_LINK_LAST), 1'b1, data);
        reg_read_err(link_addr(k, FSG_LINK_MINMAX), 1'b1, data);
        reg_write_err(link_addr(k, FSG_LINK_COUNT), $urandom, 1'b1);
      end
      repeat (24) begin
        bit [11:0] addr;
        int beyond_links;
        beyond_links = int'(FSG_ADDR_LINK_BASE) + FSG_LINK_STRIDE * FSG_MAX_LINKS;
        addr = 12'($urandom_range(beyond_links, 12'hFFF));
        reg_read_err(addr, 1'b1, data);
        reg_write_err(addr, $urandom, 1'b1);
      end
      // Results, counters and errors through a few skewed frames, then write-1-to-clear and
      // clear-by-write, each register on its own
      set_pattern(6, 1'b1, 1'b0);
      pat_offset[0] = 9;
      pat_offset[NUM_LINKS-1] = 3;
      reg_write(FSG_ADDR_FRAME_LEN, 32'd64);
      reg_write(FSG_ADDR_TOL, 32'h0000_0101);
      run_frames(4);
      wait_quiet();
      read_all();
      for (int b = 0; b < FSG_ST_W + 1; b++) begin
        reg_write_err(FSG_ADDR_STATUS, 32'h1 << b, 1'b0);
        reg_peek(FSG_ADDR_STATUS);
      end
      reg_write(FSG_ADDR_LINK_SKEW_ERR, 32'h1);
      reg_peek(FSG_ADDR_LINK_SKEW_ERR);
      reg_write(FSG_ADDR_LINK_SKEW_ERR, 32'hFFFF_FFFF);
      reg_read(FSG_ADDR_LINK_SKEW_ERR, data);
      check(data == 32'h0, "LINK_SKEW_ERR not cleared by writing ones");
      reg_write(FSG_ADDR_LINK_EXPECT_ERR, (1 << (NUM_LINKS - 1)));
      reg_peek(FSG_ADDR_LINK_EXPECT_ERR);
      reg_write(FSG_ADDR_LINK_EXPECT_ERR, 32'hFFFF_FFFF);
      reg_expect(FSG_ADDR_LINK_EXPECT_ERR, 32'h0, "LINK_EXPECT_ERR after writing ones");
      reg_write_err(FSG_ADDR_FRAME_COUNT, $urandom, 1'b0);
      reg_expect(FSG_ADDR_FRAME_COUNT, 32'h0, "FRAME_COUNT after a clearing write");
      reg_write_err(FSG_ADDR_MEAS_COUNT, $urandom, 1'b0);
      reg_expect(FSG_ADDR_MEAS_COUNT, 32'h0, "MEAS_COUNT after a clearing write");
      reg_write_err(FSG_ADDR_EDGE_COUNT, $urandom, 1'b0);
      reg_expect(FSG_ADDR_EDGE_COUNT, 32'h0, "EDGE_COUNT after a clearing write");
      for (int k = 0; k < NUM_LINKS; k++) begin
        reg_write_err(link_addr(k, FSG_LINK_MINMAX), $urandom, 1'b0);
        reg_expect(link_addr(k, FSG_LINK_MINMAX), 32'h0000_FFFF,
                   "LINK_MINMAX after a clearing write");
        reg_write_err(link_addr(k, FSG_LINK_COUNT), $urandom, 1'b0);
        reg_expect(link_addr(k, FSG_LINK_COUNT), 32'h0, "LINK_COUNT after a clearing write");
      end
      // CTRL.CLEAR clears results and link registers but not STATUS
      run_frames(2);
      wait_quiet();
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b1));
      read_all();
      reg_read(FSG_ADDR_STATUS, data);
      check(data[FSG_ST_FRAME_DONE], "CTRL.CLEAR cleared STATUS");
      // Interrupt: each enable bit alone with its status bit set, then all
      for (int b = 0; b < FSG_ST_W; b++) begin
        reg_write(FSG_ADDR_IRQ_EN, 32'h1 << b);
        wait_edges(4);
      end
      reg_write(FSG_ADDR_IRQ_EN, 32'h7F);
      wait_edges(4);
      reg_write(FSG_ADDR_STATUS, 32'h7F);
      wait_edges(4);
      reg_write(FSG_ADDR_IRQ_EN, 32'h0);
      require(FSG_EV_ERR_RO);
      require(FSG_EV_ERR_UNMAPPED);
      require(FSG_EV_LEN_ERR);
      require(FSG_EV_IRQ);
      require(FSG_EV_CLEAR_CMD);
    endtask

    // Frame timer: lengths, settings at the decision cycle, start, stop, single, busy
    task automatic test_timer();
      int lengths[6] = '{57, 58, 64, 100, 301, 1000};
      bit [31:0] data;
      ucs_fsg_frame frame;
      pat_mode = PatRandom;
      foreach (lengths[j]) begin
        reg_write(FSG_ADDR_FRAME_LEN, lengths[j]);
        run_frames($urandom_range(2, 4));
        reg_peek(FSG_ADDR_CTRL);
        wait_quiet_read();
        reg_peek(FSG_ADDR_CTRL);
      end
      // A length written at the decision cycle t0+L-4 applies to the next frame; one edge later
      // it does not
      for (int late = 0; late < 2; late++) begin
        reg_write(FSG_ADDR_FRAME_LEN, 32'd64);
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges(10);
        frame = model.newest_frame();
        reg_write_at(frame.last_busy_cycle() + late, FSG_ADDR_FRAME_LEN, 32'd90 + late);
        wait_edges(200);
        // ENABLE cleared at the decision cycle stops after this frame; one edge later, after
        // the next
        frame = model.newest_frame();
        reg_write_at(frame.last_busy_cycle() + late, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        // Restart soon after the stop
        while (model.busy()) next_edge();
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges($urandom_range(10, 200));
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        wait_quiet_read();
      end
      // BUSY: read in every phase around a stop
      reg_write(FSG_ADDR_FRAME_LEN, 32'd57);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      repeat (24) reg_peek(FSG_ADDR_CTRL);
      // Stop, then ENABLE written in the first idle cycle: one cycle between the frames
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges(5);
      frame = model.newest_frame();
      reg_write_at(frame.last_busy_cycle() - 3, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      reg_write_at(frame.last_busy_cycle() + 1, FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges(100);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      // SINGLE in the last busy cycle is ignored, in the first idle cycle it starts a frame
      reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_edges(2);
      frame = model.newest_frame();
      reg_write_at(frame.last_busy_cycle(), FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_quiet();
      reg_read(FSG_ADDR_STATUS, data);
      check(data[FSG_ST_SINGLE_ERR] && data[FSG_ST_FRAME_DONE],
            "SINGLE in the last busy cycle: SINGLE_ERR or FRAME_DONE not set");
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_edges(2);
      frame = model.newest_frame();
      reg_write_at(frame.last_busy_cycle() + 1, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_quiet();
      check(model.frames_scheduled() == frame.index + 2,
            "SINGLE in the first idle cycle: no frame");
      require(FSG_EV_STOP);
      require(FSG_EV_GAP_START);
      require(FSG_EV_SINGLE_START);
      require(FSG_EV_SINGLE_ERR);
      require(FSG_EV_SETTING_BUSY);
    endtask

    // Single frames: alone, with each test mode, while busy, together with ENABLE
    task automatic test_single();
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_TAPS, random_taps());
      for (int mode = 0; mode < 4; mode++) begin
        set_modes(mode[0], mode[1]);
        repeat (3) begin
          reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
          wait_edges($urandom_range(5, 40));
          // Ignored while the single frame runs
          reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
          wait_quiet();
          wait_edges($urandom_range(0, 30));
        end
        // SINGLE with ENABLE: one start, then the timer runs on
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b1, 1'b0));
        wait_edges($urandom_range(100, 200));
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        wait_quiet_read();
        reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      end
      set_modes(1'b0, 1'b0);
      require(FSG_EV_SINGLE_START);
      require(FSG_EV_SINGLE_ERR);
      require(FSG_EV_HOLD_FRAME);
      require(FSG_EV_CUT_PULSE);
    endtask

    task automatic test_hold();
      int hold_lengths[12] = '{0, 1, 2, 3, 7, 15, 56, 63, 64, 65, 200, 255};
      pat_mode = PatRandom;
      foreach (hold_lengths[j]) begin
        reg_write(FSG_ADDR_FRAME_LEN, (j % 3 == 0) ? 32'd57 : 32'd64);
        reg_write(FSG_ADDR_TAPS, random_taps());
        reg_write(FSG_ADDR_TEST, {16'b0, 8'($urandom), 8'(hold_lengths[j])});
        set_modes(1'b1, 1'b0);
        run_frames($urandom_range(2, 4));
        wait_quiet_read();
      end
      // Held high while stopped: nothing is emitted until a single frame
      pulses_seen = 0;
      reg_write(FSG_ADDR_TEST, 32'h0000_0105);
      wait_edges(200);
      check(pulses_seen == 0, "frame start emitted while stopped with HOLD_EN set");
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_quiet();
      // Held for the whole frame while the taps of consecutive frames differ
      reg_write(FSG_ADDR_FRAME_LEN, 32'd57);
      reg_write(FSG_ADDR_TEST, 32'h0000_00FF);
      reg_write(FSG_ADDR_TAPS, 32'hFFFF_FFFF & taps_mask());
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges(60);
      reg_write(FSG_ADDR_TAPS, 32'h0);
      wait_edges(120);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      set_modes(1'b0, 1'b0);
      require(FSG_EV_HOLD_FRAME);
      require(FSG_EV_HOLD_FULL);
      require(FSG_EV_OVERLAP);
    endtask

    task automatic test_cut();
      // LAUNCH, ELEM_FS_DELAY, CUT_N, FRAME_LEN: positions inside, at the frame's ends, outside
      int cases[14][4] = '{
          '{6, 5, 1, 64},
          '{6, 5, 2, 64},
          '{6, 5, 0, 64},
          '{1, 0, 1, 64},
          '{1, 0, 2, 57},
          '{6, 5, 10, 64},
          '{67, 5, 1, 64},
          '{68, 5, 1, 64},
          '{5, 5, 0, 64},
          '{0, 15, 0, 64},
          '{255, 0, 255, 64},
          '{60, 3, 0, 57},
          '{61, 3, 0, 57},
          '{0, 15, 16, 64}
      };
      pat_mode = PatRandom;
      foreach (cases[j]) begin
        reg_write(FSG_ADDR_LAUNCH, {20'b0, 4'(cases[j][1]), 8'(cases[j][0])});
        reg_write(FSG_ADDR_TEST, {16'b0, 8'(cases[j][2]), 8'($urandom_range(0, 4))});
        reg_write(FSG_ADDR_FRAME_LEN, cases[j][3]);
        reg_write(FSG_ADDR_TAPS, random_taps());
        set_modes(j % 4 == 3, 1'b1);
        run_frames($urandom_range(2, 3));
        wait_quiet_read();
        reg_peek(FSG_ADDR_STATUS);
        reg_write(FSG_ADDR_STATUS, 32'hFFFF_FFFF);
      end
      // Cut set while stopped: nothing until a single frame
      pulses_seen = 0;
      reg_write(FSG_ADDR_LAUNCH, 32'h0000_0506);
      reg_write(FSG_ADDR_TEST, 32'h0000_0202);
      set_modes(1'b0, 1'b1);
      wait_edges(150);
      check(pulses_seen == 0, "frame start emitted while stopped with CUT_EN set");
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
      wait_quiet();
      // CUT_ERR written 1 at the edge it is set (t0-2 of a frame with C outside)
      reg_write(FSG_ADDR_LAUNCH, 32'h0000_0505);
      reg_write(FSG_ADDR_TEST, 32'h0000_0002);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges(5);
      begin
        ucs_fsg_frame frame;
        frame = model.newest_frame();
        reg_write_at(frame.t0 + frame.len() - FSG_CUT_ERR_LEAD, FSG_ADDR_STATUS,
                     32'h1 << FSG_ST_CUT_ERR);
      end
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      reg_peek(FSG_ADDR_STATUS);
      set_modes(1'b0, 1'b0);
      reg_write(FSG_ADDR_LAUNCH, 32'h0000_0506);
      reg_write(FSG_ADDR_TEST, 32'h0000_0102);
      require(FSG_EV_CUT_PULSE);
      require(FSG_EV_CUT_DECISION);
      require(FSG_EV_CUT_ERR);
      require(FSG_EV_W1C_AT_SET);
    endtask

    // Tap changes at random edges of running frames, and at the decision cycle and one after
    task automatic test_taps();
      ucs_fsg_frame frame;
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_FRAME_LEN, 32'd57);
      for (int mode = 0; mode < 4; mode++) begin
        set_modes(mode[0], mode[1]);
        reg_write(FSG_ADDR_TEST, {16'b0, 8'($urandom_range(0, 3)), 8'($urandom_range(0, 20))});
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        repeat (12) begin
          reg_write(FSG_ADDR_TAPS, random_taps());
          wait_edges($urandom_range(0, 80));
        end
        for (int late = 0; late < 2; late++) begin
          frame = model.newest_frame();
          reg_write_at(frame.last_busy_cycle() + late, FSG_ADDR_TAPS, random_taps());
          frame = model.newest_frame();
          reg_write_at(frame.last_busy_cycle() + late, FSG_ADDR_TAPS, 32'hFFFF_FFFF & taps_mask());
          frame = model.newest_frame();
          reg_write_at(frame.last_busy_cycle() + late, FSG_ADDR_TAPS, 32'h0);
        end
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        wait_quiet_read();
      end
      set_modes(1'b0, 1'b0);
      require(FSG_EV_TAP_CHANGE);
      require(FSG_EV_SETTING_BUSY);
    endtask

    // Skew patterns, each checked against the model and read back against the plan
    task automatic test_skew();
      bit [4:0] j;
      int late;
      pat_mode = PatPlan;
      // All aligned at the launch point
      set_pattern(6, 1'b0, 1'b0);
      run_plan(64, 6, 0, 0, 3);
      // One late link, inside and outside the tolerance
      j = 5'($urandom_range(0, NUM_LINKS - 1));
      late = $urandom_range(1, 10);
      set_pattern(6, 1'b0, 1'b0);
      pat_offset[j] = 6 + late;
      run_plan(64, 6, late, late, 2);
      run_plan(64, 6, late - 1, late - 1, 2);
      // One early link: the others are late against it
      set_pattern(9, 1'b0, 1'b0);
      pat_offset[j] = 9 - $urandom_range(1, 7);
      run_plan(64, 9, 1, 1, 2);
      // Links that never arrive: one, then none at all
      set_pattern(6, 1'b0, 1'b0);
      pat_offset[j] = OfsNever;
      run_plan(64, 6, 0, 0, 2);
      set_pattern(OfsNever, 1'b0, 1'b0);
      run_plan(64, 6, 0, 0, 2);
      // Active at the frame-start edge only (not an arrival), and at the edge then later
      set_pattern(OfsNever, 1'b1, 1'b0);
      run_plan(64, 6, 0, 0, 2);
      set_pattern(7, 1'b1, 1'b0);
      for (int k = 0; k < NUM_LINKS; k += 2) pat_edge[k] = 1'b0;
      run_plan(64, 7, 0, 0, 2);
      // Arrival at offset 1 and at the frame's last cycle
      set_pattern(1, 1'b0, 1'b0);
      pat_offset[j] = OfsLast;
      run_plan(57, 1, 55, 0, 2);
      set_pattern(OfsLast, 1'b0, 1'b0);
      run_plan(64, 63, 0, 0, 2);
      run_plan(57, 56, 0, 0, 2);
      // A link held high through every frame: edge-active and arriving at offset 1
      set_pattern(6, 1'b0, 1'b0);
      pat_hold[j] = 1'b1;
      run_plan(64, 6, 4, 5, 3);
      // Every offset on some link, the expected window boundaries
      set_pattern(6, 1'b0, 1'b0);
      for (int k = 0; k < NUM_LINKS; k++) pat_offset[k] = 1 + (k * 7) % 63;
      run_plan(64, 30, 20, 10, 2);
      set_pattern(10, 1'b0, 1'b0);
      for (int k = 0; k < NUM_LINKS; k++) pat_offset[k] = 7 + k % 7;
      run_plan(64, 10, 3, 2, 2);
      run_plan(64, 10, 6, 3, 2);
      // EXPECT_TOL at and above EXPECT: no lower bound
      set_pattern(1, 1'b0, 1'b0);
      for (int k = 0; k < NUM_LINKS; k++) pat_offset[k] = 1 + k % 9;
      run_plan(64, 3, 8, 3, 2);
      run_plan(64, 3, 8, 5, 2);
      run_plan(64, 0, 0, 0, 2);
      require(FSG_EV_ALIGNED);
      // A lone link is never late against the earliest
      if (NUM_LINKS > 1) require(FSG_EV_SKEW_ERR);
      require(FSG_EV_EXPECT_LATE);
      require(FSG_EV_EXPECT_EARLY);
      require(FSG_EV_NONE_ARRIVED);
      require(FSG_EV_ARRIVAL_FIRST);
      require(FSG_EV_ARRIVAL_LAST);
      require(FSG_EV_EDGE_ACTIVE);
      require(FSG_EV_ALL_ARRIVED);
      if (NUM_LINKS > 1) require(FSG_EV_LINK_NEVER);
    endtask

    // Counter clears and status writes at the edges of their hardware updates
    task automatic test_counters();
      ucs_fsg_frame frame;
      bit [11:0] minmax_addr;
      bit [11:0] count_addr;
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_FRAME_LEN, 32'd64);
      // Each write lands on the edge of a hardware update and is read back before the next
      // frame's commit, so that no later update hides the order of the two
      for (int rep = 0; rep < 2; rep++) begin
        minmax_addr = link_addr($urandom_range(0, NUM_LINKS - 1), FSG_LINK_MINMAX);
        count_addr  = link_addr($urandom_range(0, NUM_LINKS - 1), FSG_LINK_COUNT);
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges(2);
        // FRAME_COUNT cleared by a write at the edge of its increment, t0+1 of the next frame
        frame = model.newest_frame();
        reg_write_at(frame.end_edge() + 1, FSG_ADDR_FRAME_COUNT, 32'h0);
        // Clears and writes at the commit edge E+8 of this frame
        reg_write_at(frame.commit_edge(), FSG_ADDR_MEAS_COUNT, $urandom);
        reg_peek(FSG_ADDR_FRAME_COUNT);
        reg_peek(FSG_ADDR_MEAS_COUNT);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), FSG_ADDR_EDGE_COUNT, $urandom);
        reg_peek(FSG_ADDR_EDGE_COUNT);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), minmax_addr, $urandom);
        reg_peek(minmax_addr);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), count_addr, $urandom);
        reg_peek(count_addr);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), FSG_ADDR_STATUS, 32'h0000_000F);
        reg_peek(FSG_ADDR_STATUS);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), FSG_ADDR_LINK_SKEW_ERR, 32'hFFFF_FFFF);
        reg_peek(FSG_ADDR_LINK_SKEW_ERR);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), FSG_ADDR_LINK_EXPECT_ERR, 32'hFFFF_FFFF);
        reg_peek(FSG_ADDR_LINK_EXPECT_ERR);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.commit_edge(), FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b1));
        reg_peek(FSG_ADDR_RES_FRAME);
        reg_peek(FSG_ADDR_RES_SPAN);
        reg_peek(FSG_ADDR_MEAS_COUNT);
        reg_peek(minmax_addr);
        frame = model.frame_at(edges_done);
        reg_write_at(frame.end_edge() + 1, FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b1));
        reg_peek(FSG_ADDR_FRAME_COUNT);
        read_all();
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        wait_quiet();
        read_all();
      end
      require(FSG_EV_CLEAR_AT_COUNT);
      require(FSG_EV_CLEAR_AT_COMMIT);
      require(FSG_EV_W1C_AT_SET);
    endtask

    // ENABLE cleared and set again at random points of the frame
    task automatic test_start_stop();
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_FRAME_LEN, (57 + $urandom_range(0, 20)));
      repeat (40) begin
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges($urandom_range(0, 150));
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        wait_edges($urandom_range(0, 90));
        if ($urandom_range(0, 3) == 0) reg_write(FSG_ADDR_FRAME_LEN, (57 + $urandom_range(0, 20)));
        if ($urandom_range(0, 7) == 0) read_all();
      end
      wait_quiet();
      require(FSG_EV_STOP);
      require(FSG_EV_GAP_START);
    endtask

    // The longest and the shortest frame with arrivals at both ends
    task automatic test_long_frame();
      pat_mode = PatPlan;
      set_pattern(OfsLast, 1'b0, 1'b0);
      for (int k = 0; k < NUM_LINKS; k += 3) pat_offset[k] = 1;
      for (int k = 1; k < NUM_LINKS; k += 3) pat_offset[k] = OfsNever;
      run_plan(LongestFrame, LongestFrame - 1, 100, 255, 1);
      pat_offset[0] = OfsLast;
      run_plan(FSG_LEN_MIN, 1, 100, 55, 2);
      require(FSG_EV_ARRIVAL_LAST);
      require(FSG_EV_ARRIVAL_FIRST);
    endtask

    // Until the edge just checked is a generated frame start
    task automatic wait_frame_start();
      ucs_fsg_frame frame;
      frame = model.frame_at(edges_done);
      while (frame == null || frame.t0 != edges_done) begin
        next_edge();
        frame = model.frame_at(edges_done);
      end
    endtask

    // Reset at random points: mid-frame, in the commit pipeline, with pulses in the delay lines
    task automatic test_reset_mid();
      ucs_fsg_frame frame;
      for (int rep = 0; rep < 12; rep++) begin
        pat_mode = (rep % 2 == 0) ? PatRandom : PatNoise;
        reg_write(FSG_ADDR_FRAME_LEN, (57 + $urandom_range(0, 30)));
        reg_write(FSG_ADDR_TAPS, 32'hFFFF_FFFF & taps_mask());
        reg_write(FSG_ADDR_TEST, {16'b0, 8'($urandom_range(0, 3)), 8'($urandom_range(0, 9))});
        set_modes(1'($urandom), 1'($urandom));
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges($urandom_range(60, 300));
        case (rep % 4)
          // Right after a frame start, with the tap-15 pulses still in the delay lines
          0: begin
            wait_frame_start();
            reset_at(edges_done + $urandom_range(1, 10), $urandom_range(1, 3));
          end
          // Inside the commit pipeline of the frame old_value
          1: begin
            wait_frame_start();
            reset_at(edges_done + $urandom_range(1, 7), 1);
          end
          // Between the decision and the frame start
          2: begin
            frame = model.newest_frame();
            while (frame.t0 != edges_done + FSG_SETTINGS_LEAD) begin
              next_edge();
              frame = model.newest_frame();
            end
            reset_at(frame.t0 - $urandom_range(0, 2), $urandom_range(1, 2));
          end
          default: reset_now($urandom_range(1, 5));
        endcase
        read_all();
        pulses_seen = 0;
      end
      wait_quiet();
      require(FSG_EV_RESET_DROP);
      require(FSG_EV_RESET_PULSES);
    endtask

    // ---------------------------------------------------------------- reset pulses in transfers
    // A reset pulse that falls and rises between two edges ends an APB write after its setup
    // edge s, or after its first access edge s + 1 (pready 0 there, the one wait state). The
    // master is reset with the block, PRESETn being the bus reset: psel and penable fall with
    // rst_n, so the next edge samples an idle bus. The pulse window of 110 to 400 ps for the
    // fall and 500 ps for the rise after an edge, in a 2 ns clock period, is scaled to this
    // bench's period of 10 units (1 ps each) and rounded to whole units: the fall 1 or 2 units
    // after the edge, the rise at least 1 unit after the fall and at most 3 units after the
    // edge, before the falling edge at which the bench drives its inputs.
    localparam time PulseFallFirst = 1;
    localparam time PulseFallLast = 2;
    localparam time PulseRiseLast = 3;
    localparam time ClkPeriod = 10;
    localparam int PulseRounds = 8;

    // The output pins at their reset values (specification, "Pins").
    function automatic void check_reset_pins();
      check(
          frame_start_out === '0 && apb.pready === 1'b0 && apb.pslverr === 1'b0 &&
                apb.prdata === 32'h0 && irq === 1'b0,
          $sformatf(
          "reset pulse: with rst_n low frame_start_out %b pready %b pslverr %b prdata %h irq %b, reset values 0",
          frame_start_out,
          apb.pready,
          apb.pslverr,
          apb.prdata,
          irq
          ));
    endfunction

    // An APB write to addr ended by a reset pulse after its setup edge or its first access
    // edge. The run fails if the pulse did not land inside that clock period. The drawn delays
    // are counted out in steps of one unit: a delay whose value Verilator cannot bound away from
    // zero makes it schedule the design's flops apart and grows the build.
    task automatic pulse_in_transfer(input bit in_access, input bit [11:0] addr,
                                     input bit [31:0] data);
      int  fall_after;
      int  rise_after;
      time edge_at;
      time fell_at;
      time rose_at;
      fall_after = $urandom_range(int'(PulseFallFirst), int'(PulseFallLast));
      rise_after = $urandom_range(fall_after + 1, int'(PulseRiseLast));
      @(negedge clk);
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = 1'b1;
      apb.paddr = addr;
      apb.pwdata = data;
      @(posedge clk);
      check(rst_n === 1'b1, "reset pulse not placed: rst_n low at the setup edge");
      if (in_access) begin
        @(negedge clk);
        apb.penable = 1'b1;
        // what the first access edge samples
        check(apb.pready === 1'b0, "reset pulse not placed: pready high at the first access edge");
        @(posedge clk);
      end
      edge_at = $time;
      repeat (fall_after) #1;
      rst_n = 1'b0;
      apb.psel = 1'b0;
      apb.penable = 1'b0;
      model.reset_between_edges();
      fell_at = $time;
      repeat (rise_after - fall_after) #1;
      check_reset_pins();
      rst_n   = 1'b1;
      rose_at = $time;
      @(posedge clk);
      check(
          fell_at - edge_at >= PulseFallFirst && fell_at - edge_at <= PulseFallLast &&
                rose_at - edge_at <= PulseRiseLast && $time - edge_at == ClkPeriod &&
                rst_n === 1'b1 && apb.psel === 1'b0 && apb.penable === 1'b0,
          $sformatf(
          "reset pulse not placed: edge at %0t, rst_n low from %0t to %0t, next edge at %0t with rst_n %b psel %b penable %b",
          edge_at,
          fell_at,
          rose_at,
          $time,
          rst_n,
          apb.psel,
          apb.penable
          ));
    endtask

    // A random value of a register's bits other than its reset value.
    function automatic bit [31:0] other_than(bit [31:0] bits, bit [31:0] reset_value);
      bit [31:0] value;
      do value = $urandom & bits; while (value == reset_value);
      return value;
    endfunction

    // An int index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    // Rounds of: FRAME_LEN and another setting written with values other than their reset
    // values and read back, a write to that setting ended by a pulse, then ID, CTRL and every
    // setting read back at its reset value from the register map.
    task automatic test_apb_pulse(input bit in_access);
      bit [11:0] rw_regs[6] = '{
          FSG_ADDR_IRQ_EN,
          FSG_ADDR_TAPS,
          FSG_ADDR_TEST,
          FSG_ADDR_LAUNCH,
          FSG_ADDR_EXPECT,
          FSG_ADDR_TOL
      };
      bit [31:0] rw_bits[6];
      bit [31:0] rw_reset[6] = '{32'h0, 32'h0, 32'h0000_0102, 32'h0000_0506, 32'd6, 32'h0};
      int first;
      rw_bits = '{32'h7F, taps_mask(), 32'hFFFF, 32'h0FFF, 32'hFFFF, 32'hFFFF};
      first   = $urandom_range(0, 5);
      for (int round = 0; round < PulseRounds; round++) begin
        int r;
        bit [31:0] frame_len;
        bit [31:0] value;
        r = (first + round) % 6;
        // a length the register takes (57 .. 65,535), other than the reset value 64
        frame_len = $urandom_range(FSG_LEN_MIN, 32'hFFFF);
        if (frame_len == FSG_RST_FRAME_LEN) frame_len++;
        value = other_than(rw_bits[r], rw_reset[r]);
        reg_write(FSG_ADDR_FRAME_LEN, frame_len);
        reg_write(rw_regs[r], value);
        reg_expect(FSG_ADDR_FRAME_LEN, frame_len, "reset pulse: FRAME_LEN before the pulse");
        reg_expect(rw_regs[r], value, "reset pulse: the setting before the pulse");
        wait_edges($urandom_range(0, 3));
        pulse_in_transfer(in_access, rw_regs[r], other_than(rw_bits[r], rw_reset[r]));
        reg_expect(FSG_ADDR_ID, FSG_ID_VALUE, "reset pulse: ID after it");
        reg_expect(FSG_ADDR_CTRL, 32'h0, "reset pulse: CTRL after it");
        reg_expect(FSG_ADDR_FRAME_LEN, FSG_RST_FRAME_LEN, "reset pulse: FRAME_LEN after it");
        foreach (rw_regs[j]) reg_expect(rw_regs[j], rw_reset[j], "reset pulse: a setting after it");
      end
    endtask
    // verilator lint_on UNUSEDSIGNAL

    // Random register traffic and link stimulus: the model is the only judge
    task automatic test_random();
      int operations;
      if (!$value$plusargs("ops=%d", operations)) operations = 5000;
      for (int op = 0; op < operations; op++) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (op % 100 == 0) pat_mode = $urandom_range(PatPlan, PatNoise);
        if (pat_mode == PatPlan && op % 100 == 0) begin
          set_pattern(6, 1'b0, 1'b0);
          for (int k = 0; k < NUM_LINKS; k++) pat_offset[k] = random_offset(64, 6);
        end
        if (pick < 12) begin
          reg_write(FSG_ADDR_FRAME_LEN, ($urandom_range(0, 9) == 0) ? ($urandom_range(0, 56
                    )) : ($urandom_range(57, 140)));
        end else if (pick < 20) begin
          reg_write(FSG_ADDR_TAPS, $urandom);
        end else if (pick < 26) begin
          reg_write(FSG_ADDR_TEST, {
                    16'b0,
                    8'($urandom_range(0, 70)),
                    8'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : $urandom_range(0, 4))
                    });
        end else if (pick < 30) begin
          reg_write(FSG_ADDR_LAUNCH, {20'b0, 4'($urandom), 8'($urandom_range(0, 20))});
        end else if (pick < 34) begin
          reg_write(FSG_ADDR_EXPECT, ($urandom_range(0, 40)));
          reg_write(FSG_ADDR_TOL, {16'b0, 8'($urandom_range(0, 12)), 8'($urandom_range(0, 12))});
        end else if (pick < 48) begin
          bit [31:0] word;
          word = $urandom & 32'h0000_013F;
          word[FSG_CTRL_ENABLE] = ($urandom_range(0, 3) != 0);
          word[FSG_CTRL_CLEAR] = ($urandom_range(0, 9) == 0);
          word[FSG_CTRL_SINGLE] = ($urandom_range(0, 4) == 0);
          ctrl_modes = word & 32'h30;
          reg_write(FSG_ADDR_CTRL, word);
        end else if (pick < 52) begin
          reg_write(FSG_ADDR_STATUS, $urandom);
          reg_write(FSG_ADDR_IRQ_EN, $urandom);
        end else if (pick < 55) begin
          reg_write(12'($urandom_range(0, 20) * 4), $urandom_range(0, 3) == 0 ? 32'h0 : $urandom);
          reg_write(FSG_ADDR_CTRL, ctrl_word(model.enabled(), 1'b0, 1'b0));
        end else if (pick < 85) begin
          if ($urandom_range(0, 1) == 0) reg_peek(12'($urandom_range(0, 20) * 4));
          else reg_peek(link_addr($urandom_range(0, NUM_LINKS - 1), 4'(4 * $urandom_range(0, 2))));
        end else if (pick < 87) begin
          reg_peek(12'($urandom));
        end else if (pick < 99 || $urandom_range(0, 1) == 0) begin
          wait_edges($urandom_range(1, 200));
        end else begin
          reset_now($urandom_range(1, 3));
        end
        if (op % 16 == 0) apb_burst($urandom_range(2, 6));
      end
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      read_all();
      require(FSG_EV_COMMIT);
      if (NUM_LINKS > 1) require(FSG_EV_SKEW_ERR);
      require(FSG_EV_EXPECT_LATE);
      require(FSG_EV_EDGE_ACTIVE);
      require(FSG_EV_HOLD_FRAME);
      require(FSG_EV_CUT_PULSE);
      require(FSG_EV_SINGLE_ERR);
    endtask

    // Back-to-back transfers of every kind while the timer runs and the links arrive
    task automatic test_apb_b2b();
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_IRQ_EN, 32'h7F);
      reg_write(FSG_ADDR_TOL, 32'h0000_0202);
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      repeat (150) begin
        apb_burst($urandom_range(2, 12));
        wait_edges($urandom_range(0, 20));
      end
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet_read();
      check(burst_transfers > 0, "no back-to-back transfer");
      require(FSG_EV_ERR_UNMAPPED);
      require(FSG_EV_ERR_RO);
      require(FSG_EV_IRQ);
    endtask

    // Every frame setting written one edge before, at and one edge after the decision cycle
    // t0+L-4 of the running frame; reads completing around the frame counter's increment and
    // around the results' commit
    task automatic test_boundary();
      ucs_fsg_frame frame;
      ucs_fsg_frame next_frame;
      bit [11:0] settings_regs[7] = '{
          FSG_ADDR_TEST,
          FSG_ADDR_LAUNCH,
          FSG_ADDR_EXPECT,
          FSG_ADDR_TOL,
          FSG_ADDR_TAPS,
          FSG_ADDR_FRAME_LEN,
          FSG_ADDR_CTRL
      };
      pat_mode = PatRandom;
      reg_write(FSG_ADDR_FRAME_LEN, 32'd60);
      reg_write(FSG_ADDR_IRQ_EN, 32'h7F);
      ctrl_modes = '0;
      ctrl_modes[FSG_CTRL_HOLD_EN] = 1'b1;
      ctrl_modes[FSG_CTRL_CUT_EN] = 1'b1;
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
      wait_edges(8);
      repeat (3) begin
        foreach (settings_regs[r]) begin
          for (int delta = -1; delta <= 1; delta++) begin
            bit [31:0] value;
            case (settings_regs[r])
              FSG_ADDR_TEST: value = {16'b0, 8'($urandom_range(0, 6)), 8'($urandom_range(0, 6))};
              FSG_ADDR_LAUNCH: value = {20'b0, 4'($urandom), 8'($urandom_range(0, 14))};
              FSG_ADDR_EXPECT: value = $urandom_range(0, 30);
              FSG_ADDR_TOL: value = $urandom & 32'h0000_0707;
              FSG_ADDR_FRAME_LEN: value = $urandom_range(57, 70);
              FSG_ADDR_CTRL: begin
                ctrl_modes[FSG_CTRL_HOLD_EN] = 1'($urandom);
                ctrl_modes[FSG_CTRL_CUT_EN] = 1'($urandom);
                value = ctrl_word(1'b1, 1'b0, 1'b0);
              end
              default: value = random_taps();
            endcase
            frame = model.newest_frame();
            reg_write_at(frame.last_busy_cycle() + delta, settings_regs[r], value);
            next_frame = model.newest_frame();
            reg_read_at(next_frame.t0 + 2 + (delta + 1) % 2, FSG_ADDR_FRAME_COUNT);
            reg_read_at(frame.commit_edge() + 2 + delta,
                        (delta == 0) ? FSG_ADDR_RES_FRAME : FSG_ADDR_RES_SPAN);
          end
        end
      end
      // ENABLE cleared one edge before the decision cycle: the frame is the last
      frame = model.newest_frame();
      reg_write_at(frame.last_busy_cycle() - 1, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      // SINGLE in the last two busy cycles (ignored) and the first two idle cycles (a frame)
      for (int delta = -1; delta <= 2; delta++) begin
        reg_write(FSG_ADDR_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
        wait_edges(8);
        frame = model.newest_frame();
        reg_write_at(frame.last_busy_cycle() - 5, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
        reg_write_at(frame.last_busy_cycle() + delta, FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b1, 1'b0));
        wait_quiet();
      end
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet_read();
      require(FSG_EV_SETTING_BUSY);
      require(FSG_EV_TAP_CHANGE);
      require(FSG_EV_SINGLE_ERR);
      require(FSG_EV_SINGLE_START);
      require(FSG_EV_CUT_PULSE);
      require(FSG_EV_HOLD_FRAME);
    endtask

    // Counters two events below 0xFFFF_FFFF: FRAME_COUNT, MEAS_COUNT, EDGE_COUNT and the
    // LINK_COUNT of every even link and of the last (the odd ones count from 0 beside them),
    // deposited in the cycle before the first edge after a reset. Every link arrives and is
    // active at the frame-start edge in every frame, so each counter counts every frame: five
    // frames take them to the maximum and keep them there; RES_FRAME, the frame's number, stops
    // with FRAME_COUNT. Then the clears from saturation: by a write to each counter in the
    // first round, by CTRL.CLEAR in the second, and counting from 0 again.
    function automatic bit saturated_link(int k);
      return k % 2 == 0 || k == NUM_LINKS - 1;
    endfunction
    task automatic saturate_check();
      bit [11:0] addr[$];
      int which[$];
      bit [31:0] data;
      addr  = '{FSG_ADDR_FRAME_COUNT, FSG_ADDR_MEAS_COUNT, FSG_ADDR_EDGE_COUNT};
      which = '{FSG_SAT_FRAME, FSG_SAT_MEAS, FSG_SAT_EDGE};
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (!saturated_link(k)) continue;
        addr.push_back(link_addr(k, FSG_LINK_COUNT));
        which.push_back(FSG_SAT_LINK + k);
      end
      foreach (addr[i]) begin
        reg_read(addr[i], data);
        if (model.sat_reached[which[i]] == 0 || model.sat_held[which[i]] == 0)
          check(1'b0, $sformatf(
                "saturate: counter at 0x%03h: %0d increments to the maximum, %0d at it",
                addr[i],
                model.sat_reached[which[i]],
                model.sat_held[which[i]]
                ));
        else
          check(data == FSG_COUNTER_MAX, $sformatf(
                "saturate: counter at 0x%03h reads %h after events at its maximum", addr[i], data));
      end
      reg_read(FSG_ADDR_RES_FRAME, data);
      check(data == FSG_COUNTER_MAX, $sformatf(
            "saturate: RES_FRAME %h after the counter stopped", data));
    endtask

    task automatic test_saturate();
      set_pattern(6, 1'b1, 1'b0);
      for (int round = 0; round < 2; round++) begin
        reset_now(2);
        next_edge();
        dep_frame_on = 1'b1;
        dep_frame = FSG_COUNTER_MAX - 32'd2;
        dep_meas_on = 1'b1;
        dep_meas = FSG_COUNTER_MAX - 32'd2;
        dep_edge_on = 1'b1;
        dep_edge = FSG_COUNTER_MAX - 32'd2;
        for (int k = 0; k < NUM_LINKS; k++) begin
          dep_link_on[k] = saturated_link(k);
          dep_link[k] = FSG_COUNTER_MAX - 32'd2;
        end
        apply_deposits();
        read_all();
        run_frames(5);
        wait_quiet();
        read_all();
        saturate_check();
        if (round == 0) begin
          reg_write(FSG_ADDR_FRAME_COUNT, $urandom);
          reg_write(FSG_ADDR_MEAS_COUNT, $urandom);
          reg_write(FSG_ADDR_EDGE_COUNT, $urandom);
          for (int k = 0; k < NUM_LINKS; k++) reg_write(link_addr(k, FSG_LINK_COUNT), $urandom);
        end else begin
          reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b1));
        end
        read_all();
        run_frames(2);
        wait_quiet();
        read_all();
      end
    endtask

    // Every frame measured: after a CLEAR, exactly n frames started and n committed
    task automatic final_count_check();
      int frames_run;
      bit [31:0] started;
      bit [31:0] measured;
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b0));
      wait_quiet();
      reg_write(FSG_ADDR_FRAME_LEN, (57 + $urandom_range(0, 10)));
      reg_write(FSG_ADDR_CTRL, ctrl_word(1'b0, 1'b0, 1'b1));
      frames_run = $urandom_range(3, 8);
      run_frames(frames_run);
      wait_quiet();
      reg_read(FSG_ADDR_FRAME_COUNT, started);
      reg_read(FSG_ADDR_MEAS_COUNT, measured);
      check(started == frames_run && measured == frames_run, $sformatf(
            "%0d frames run after CLEAR: FRAME_COUNT %0d, MEAS_COUNT %0d",
            frames_run,
            started,
            measured
            ));
    endtask

    task automatic report();
      int generated;
      int measured;
      int dropped;
      generated = model.frames_started();
      measured  = model.frames_committed();
      dropped   = model.frames_dropped();
      $display(
          "METRIC fsgen %s frames_generated=%0d frames_measured=%0d frames_dropped_by_reset=%0d",
          test_name, generated, measured, dropped);
      metric("mismatches", mismatches);
      metric("edges", edges_done + 1);
      metric("reads_checked", reads_checked);
      metric("transfers_checked", transfers_checked);
      metric("pulse_edges", pulses_seen);
      metric("irq_edges", irq_edges);
      metric("error_responses", error_responses);
      metric("burst_transfers", burst_transfers);
      metric("nonzero_reads", nonzero_reads);
      for (int e = 0; e < FSG_EV_NUM; e++) begin
        ucs_fsg_event_e event_id;
        event_id = ucs_fsg_event_e'(e);
        metric($sformatf("cover_%s", event_id.name()), int'(model.event_count(event_id)));
      end
      if (mismatches != 0)
        finish_test(1'b0, $sformatf(
                    "mismatches=%0d: pins or read data differ from the model", mismatches));
      if (errors != 0) finish_test(1'b0, first_error);
      if (generated != measured + dropped || model.frames_pending() != 0)
        finish_test(1'b0, $sformatf(
                    "frames generated %0d, measured %0d, dropped by reset %0d, pending %0d",
                    generated,
                    measured,
                    dropped,
                    model.frames_pending()
                    ));
      if (reads_checked == 0) finish_test(1'b0, "no register read was checked");
      foreach (required[j]) begin
        if (model.event_count(required[j]) == 0)
          finish_test(1'b0, $sformatf("cover point %s never hit", required[j].name()));
      end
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
    model = new(NUM_OUTPUTS, NUM_LINKS);
    for (int k = 0; k < FSG_MAX_LINKS; k++) begin
      pat_offset[k] = OfsNever;
      pat_edge[k] = 1'b0;
      pat_hold[k] = 1'b0;
      pat_byte[k] = 8'h01;
      frame_offset[k] = OfsNever;
      frame_edge[k] = 1'b0;
      frame_hold[k] = 1'b0;
      frame_byte[k] = 8'h01;
      frame_noise[k] = 0;
    end
    steps.wait_edge(init_reset + 1);
    steps.require(FSG_EV_FRAME);
    steps.require(FSG_EV_COMMIT);
    case (test_name)
      "reset_values": steps.test_reset_values();
      "registers": steps.test_registers();
      "timer": steps.test_timer();
      "single": steps.test_single();
      "hold": steps.test_hold();
      "cut": steps.test_cut();
      "taps": steps.test_taps();
      "skew": steps.test_skew();
      "counters": steps.test_counters();
      "start_stop": steps.test_start_stop();
      "long_frame": steps.test_long_frame();
      "reset_mid": steps.test_reset_mid();
      "random": steps.test_random();
      "apb_b2b": steps.test_apb_b2b();
      "apb_pulse_setup", "apb_pulse_access": steps.test_apb_pulse(test_name == "apb_pulse_access");
      "boundary": steps.test_boundary();
      "saturate": steps.test_saturate();
      default: finish_test(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    steps.final_count_check();
    steps.report();
  end

endmodule
