// Stimulus and test sequences of the ucs_trace block bench: the tap source with its emulated
// element under test, and the directed, misuse, reset and random sessions run over APB like
// software would. The bench module checks every pin against the model; these classes only act.
// The bench's classes live in this one package file
// verilator lint_off DECLFILENAME
package ucs_trace_tb_pkg;
  import ucs_trace_model_pkg::*;

  localparam int UCS_TRC_TB_POLL_LIMIT = 20_000;
  // PREADY low cycles of a transfer answered in access cycle 2 (registers, a refused memory
  // access) and at most (a served memory access, access cycle 4)
  localparam int UCS_TRC_TB_WAIT_SHORT = 1;
  localparam int UCS_TRC_TB_WAIT_MAX = 3;
  localparam bit [31:0] UCS_TRC_TB_STATUS_ALL = 32'h0000_00FF;
  localparam bit [31:0] UCS_TRC_TB_SEL_CAPTURE = 32'h8000_0000;
  localparam int UCS_TRC_TB_HISTORY = 32;
  // Reset pulses a run of the reset_pulse tests, and the pulse's placement after its edge in ps
  // of the 10 ps clock period (the bench module gives the scaling)
  localparam int UCS_TRC_TB_PULSES = 12;
  localparam int UCS_TRC_TB_PULSE_FALL_MIN = 1;
  localparam int UCS_TRC_TB_PULSE_FALL_MAX = 2;
  localparam int UCS_TRC_TB_PULSE_RISE_MAX = 4;
  localparam string UCS_TRC_TB_SCRIPT = "tb/trace/trace_text.py";
  localparam string UCS_TRC_TB_CASES = "tests/cases/trace";

  // What the emulated element under test makes of the 38 input bits: a fixed mixing, so that
  // recorded outputs can be made to match or not
  function automatic bit [35:0] ucs_trace_emu_outputs(bit [37:0] inputs);
    return {inputs[37:34] ^ inputs[7:4], {inputs[15:0], inputs[31:16]} ^ {26'h0, inputs[37:32]}};
  endfunction

  function automatic bit [73:0] ucs_trace_rand_vec();
    return {10'($urandom()), $urandom(), $urandom()};
  endfunction

  // Vector from a small alphabet, so that runs and repeats occur
  function automatic bit [73:0] ucs_trace_small_vec();
    bit [73:0] vec = '0;
    vec[1:0] = 2'($urandom_range(3));
    vec[33:32] = 2'($urandom_range(3));
    vec[64] = ($urandom_range(7) == 0);
    vec[70] = 1'($urandom_range(1));
    return vec;
  endfunction

  typedef struct {
    bit [73:0] vec;
    int len;
  } ucs_trace_run_t;

  // Tap pins for every edge: queued runs of vectors, the last one held when the queue is empty;
  // with the emulation on, the output bits come from the drive pins some edges earlier
  class ucs_trace_tap;
    ucs_trace_run_t runs[$];
    bit [73:0] hold;
    bit emu_on;
    int emu_delay;
    int emu_flip_percent;
    bit [35:0] emu_flip_mask;
    bit [37:0] drv_hist[UCS_TRC_TB_HISTORY];
    int tap_edge;

    function new();
      hold = '0;
      emu_on = 1'b0;
      emu_delay = 0;
      emu_flip_percent = 0;
      emu_flip_mask = '1;
      tap_edge = 0;
      foreach (drv_hist[k]) drv_hist[k] = '0;
    endfunction

    function void push_run(bit [73:0] vec, int len);
      ucs_trace_run_t run;
      run.vec = vec;
      run.len = len;
      if (len > 0) runs.push_back(run);
    endfunction

    function int pending();
      return runs.size();
    endfunction

    // Tap vector for the coming edge, given the drive pins at that edge
    function bit [73:0] next(bit [37:0] drv);
      bit [73:0] vec;
      tap_edge++;
      drv_hist[tap_edge%UCS_TRC_TB_HISTORY] = drv;
      if (runs.size() > 0) begin
        hold = runs[0].vec;
        runs[0].len--;
        if (runs[0].len <= 0) void'(runs.pop_front());
      end
      vec = hold;
      if (emu_on) begin
        bit [ 4:0] from = 5'((tap_edge - emu_delay + UCS_TRC_TB_HISTORY) % UCS_TRC_TB_HISTORY);
        bit [35:0] outs = ucs_trace_emu_outputs(drv_hist[from]);
        if (emu_flip_percent > 0 && $urandom_range(99) < emu_flip_percent)
          outs ^= (36'h1 << $urandom_range(35)) & emu_flip_mask;
        vec[63:32] = outs[31:0];
        vec[73:70] = outs[35:32];
      end
      return vec;
    endfunction
  endclass

  // Register reads whose values only the bench's model scoreboard checks, and int arguments of
  // which only the low bits count
  // verilator lint_off UNUSEDSIGNAL
  class ucs_trace_tests;
    ucs_trace_apb bus;
    ucs_trace_model model;
    ucs_trace_tap tap;
    int cap_depth;
    int rpl_depth;
    int repeat_w;
    longint run_max;
    string test_name;
    int unsigned seed;
    bit rst_level;  // the bench drives rst_n from this
    // A counter deposit for the bench module, which alone may name the design's flops
    bit deposit_pending;
    int deposit_which;
    bit [31:0] deposit_value;
    // An APB write ended by a reset pulse between two edges, done by the bench module, which
    // alone drives rst_n between edges: after the setup edge or the first access edge, the
    // pulse's fall and rise in ps after that edge; the module counts the pulses that landed
    bit pulse_pending;
    bit pulse_in_access;
    bit [11:0] pulse_addr;
    bit [31:0] pulse_data;
    int pulse_fall_ps;
    int pulse_rise_ps;
    int pulses_landed;
    int pulses_err_set;

    function new(ucs_trace_apb bus_h, ucs_trace_model model_h, ucs_trace_tap tap_h, int cap_depth_p,
                 int rpl_depth_p, int repeat_w_p, string name, int unsigned seed_p);
      bus = bus_h;
      model = model_h;
      tap = tap_h;
      cap_depth = cap_depth_p;
      rpl_depth = rpl_depth_p;
      repeat_w = repeat_w_p;
      run_max = longint'(1) << repeat_w;
      test_name = name;
      seed = seed_p;
      rst_level = 1'b0;
      deposit_pending = 1'b0;
      deposit_which = 0;
      deposit_value = '0;
      pulse_pending = 1'b0;
      pulse_in_access = 1'b0;
      pulse_addr = '0;
      pulse_data = '0;
      pulse_fall_ps = 0;
      pulse_rise_ps = 0;
      pulses_landed = 0;
      pulses_err_set = 0;
    endfunction

    function void fail(string reason);
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1);
    endfunction

    function void metric(string name, int value);
      $display("METRIC %s %s %0d", test_name, name, value);
    endfunction

    function bit coin();
      return $urandom_range(1) == 1;
    endfunction

    function int rand_len();
      int pick = $urandom_range(99);
      int limit = (run_max < 40) ? 3 * int'(run_max) : 40;
      if (pick < 55) return 1;
      if (pick < 80) return 2 + int'($urandom_range(3));
      return 1 + int'($urandom_range(limit - 1));
    endfunction

    // A replay length that fits the replay RAM
    function int fit(int entries);
      return (entries < rpl_depth) ? entries : rpl_depth;
    endfunction

    task wait_tap_drained();
      while (tap.pending() > 0) @(negedge bus.vif.pclk);
    endtask


    // The model checks every response; the bench only uses the data
    task wr(input bit [11:0] addr, input bit [31:0] data);
      bit err;
      bus.write(addr, data, err);
    endtask

    task rd(input bit [11:0] addr, output bit [31:0] data);
      bit err;
      bus.read(addr, data, err);
    endtask

    task idle(int cycles);
      repeat (cycles) @(negedge bus.vif.pclk);
    endtask

    task wait_status(int bit_idx, string what);
      bit [31:0] value;
      for (int k = 0; k < UCS_TRC_TB_POLL_LIMIT; k++) begin
        rd(UCS_TRC_STATUS, value);
        if (value[bit_idx]) return;
      end
      fail({"STATUS never showed ", what});
    endtask

    task wait_state_clear(int bit_idx, string what);
      bit [31:0] value;
      for (int k = 0; k < UCS_TRC_TB_POLL_LIMIT; k++) begin
        rd(UCS_TRC_STATE, value);
        if (!value[bit_idx]) return;
      end
      fail({"STATE stayed ", what});
    endtask

    // Deposit of a value in one of the design's counters, done by the bench module from the
    // coming falling edge to the next
    task deposit(int counter, bit [31:0] value);
      deposit_which   = counter;
      deposit_value   = value;
      deposit_pending = 1'b1;
      while (deposit_pending) @(negedge bus.vif.pclk);
    endtask

    // A read whose value the test computed itself (the scoreboard checks it against the model
    // as every read)
    task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] value;
      rd(addr, value);
      if (value !== expected)
        fail($sformatf("%s read 0x%08h, expected 0x%08h", what, value, expected));
    endtask

    // The failure message starts with the tag, or with the counter's name
    // A memory transfer that the test knows meets an owned memory: PSLVERR with PREADY in
    // access cycle 2 and PRDATA 0
    task expect_refused(bit write, bit [11:0] addr, string what);
      bit err;
      bit [31:0] data;
      if (write) bus.write(addr, $urandom(), err);
      else bus.read(addr, data, err);
      if (!err || bus.last_wait_cycles() != UCS_TRC_TB_WAIT_SHORT || (!write && data != 0))
        fail($sformatf(
             "refused access: %s %s 0x%03h answered pslverr %0d after %0d wait cycles, prdata 0x%08h",
             what,
             write ? "write" : "read",
             addr,
             err,
             bus.last_wait_cycles(),
             write ? 0 : data
             ));
    endtask

    // A memory transfer that the test knows meets a free memory: OKAY in access cycle 4
    task expect_served(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] data,
                       input string what);
      bit err;
      data = '0;
      if (write) bus.write(addr, wdata, err);
      else bus.read(addr, data, err);
      if (err || bus.last_wait_cycles() != UCS_TRC_TB_WAIT_MAX)
        fail($sformatf(
             "served access: %s %s 0x%03h answered pslverr %0d after %0d wait cycles",
             what,
             write ? "write" : "read",
             addr,
             err,
             bus.last_wait_cycles()
             ));
    endtask

    // A memory word as the memory holds it: bits above 73 + REPEAT_W are 0
    function bit [95:0] word_of(bit [31:0] data2, bit [31:0] data1, bit [31:0] data0);
      return {data2, data1, data0} & ((96'h1 << (74 + repeat_w)) - 96'h1);
    endfunction

    // The entry at MEM_ADDR, read DATA0, DATA1, DATA2 in turn from a free memory
    task expect_entry(bit [95:0] expected, string what);
      bit [31:0] w0;
      bit [31:0] w1;
      bit [31:0] w2;
      expect_served(1'b0, UCS_TRC_MEM_DATA0, 0, w0, what);
      expect_served(1'b0, UCS_TRC_MEM_DATA1, 0, w1, what);
      expect_served(1'b0, UCS_TRC_MEM_DATA2, 0, w2, what);
      if ({w2, w1, w0} !== word_of(expected[95:64], expected[63:32], expected[31:0]))
        fail($sformatf("%s read 0x%024h, expected 0x%024h", what, {w2, w1, w0}, expected));
    endtask

    task expect_counters(longint vectors, longint mismatches, string when, string tag = "");
      expect_reg(UCS_TRC_CMP_VECTORS, 32'(vectors), {tag, "CMP_VECTORS ", when});
      expect_reg(UCS_TRC_CMP_MISMATCHES, 32'(mismatches), {tag, "CMP_MISMATCHES ", when});
    endtask

    task do_reset(int cycles);
      @(negedge bus.vif.pclk);
      rst_level = 1'b0;
      idle(cycles);
      rst_level = 1'b1;
    endtask

    task cap_config(int kind, bit loop, int pre, int post, int trig_n = 1);
      wr(UCS_TRC_CAP_CFG, {27'h0, loop, 2'b00, 2'(kind)});
      wr(UCS_TRC_CAP_PRE, pre);
      wr(UCS_TRC_CAP_POST, post);
      wr(UCS_TRC_CAP_TRIG_N, trig_n);
    endtask

    task cap_pattern(bit [73:0] pattern, bit [73:0] mask);
      wr(UCS_TRC_CAP_PAT0, pattern[31:0]);
      wr(UCS_TRC_CAP_PAT1, pattern[63:32]);
      wr(UCS_TRC_CAP_PAT2, {22'h0, pattern[73:64]});
      wr(UCS_TRC_CAP_MASK0, mask[31:0]);
      wr(UCS_TRC_CAP_MASK1, mask[63:32]);
      wr(UCS_TRC_CAP_MASK2, {22'h0, mask[73:64]});
    endtask

    task rpl_config(int len, int loops, bit cont, bit cmp_en, int delay = 0, int skip = 0,
                    bit [35:0] mask = '0);
      wr(UCS_TRC_RPL_CFG, {27'h0, cmp_en, 3'b000, cont});
      wr(UCS_TRC_RPL_LEN, len);
      wr(UCS_TRC_RPL_LOOPS, loops);
      wr(UCS_TRC_CMP_DELAY, delay);
      wr(UCS_TRC_CMP_SKIP, skip);
      wr(UCS_TRC_CMP_MASK0, mask[31:0]);
      wr(UCS_TRC_CMP_MASK1, {28'h0, mask[35:32]});
    endtask

    task command(int bits);
      wr(UCS_TRC_CTRL, bits);
    endtask

    // Capture readout in recording order (specification, Capture, "Readout")
    task read_capture(output bit [95:0] words[$]);
      bit [31:0] start;
      bit [31:0] count;
      bit [31:0] w0;
      bit [31:0] w1;
      bit [31:0] w2;
      words.delete();
      rd(UCS_TRC_CAP_START, start);
      rd(UCS_TRC_CAP_COUNT, count);
      wr(UCS_TRC_MEM_ADDR, UCS_TRC_TB_SEL_CAPTURE | start);
      for (int k = 0; k < int'(count); k++) begin
        rd(UCS_TRC_MEM_DATA0, w0);
        rd(UCS_TRC_MEM_DATA1, w1);
        rd(UCS_TRC_MEM_DATA2, w2);
        words.push_back({w2, w1, w0});
      end
    endtask

    task load_replay(const ref bit [95:0] words[$], input int base = 0);
      wr(UCS_TRC_MEM_ADDR, base);
      foreach (words[k]) begin
        wr(UCS_TRC_MEM_DATA0, words[k][31:0]);
        wr(UCS_TRC_MEM_DATA1, words[k][63:32]);
        wr(UCS_TRC_MEM_DATA2, words[k][95:64]);
      end
    endtask

    function bit [95:0] make_entry(bit [37:0] inputs, bit [35:0] outputs, longint runs);
      bit [21:0] repeat_field = 22'(runs - 1);
      return {repeat_field, ucs_trc_vector(inputs, outputs)};
    endfunction

    // Entries whose recorded outputs are what the emulated element makes of their inputs
    function void matching_entries(output bit [95:0] words[$], input int count,
                                   input longint max_runs);
      words.delete();
      for (int k = 0; k < count; k++) begin
        bit [37:0] inputs = 38'({$urandom(), $urandom()});
        longint runs = 1 + longint'($urandom_range(32'(max_runs - 1)));
        words.push_back(make_entry(inputs, ucs_trace_emu_outputs(inputs), runs));
      end
    endfunction

    function longint stream_length(const ref bit [95:0] words[$]);
      longint total = 0;
      foreach (words[k]) total += longint'(words[k][95:74]) + 1;
      return total;
    endfunction

    task clear_all_status();
      wr(UCS_TRC_STATUS, UCS_TRC_TB_STATUS_ALL);
    endtask

    // Capture, run to the end and read out
    task capture_run(output bit [95:0] words[$]);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      read_capture(words);
      clear_all_status();
    endtask

    task replay_run(int len, int loops, bit cont, bit cmp_en, int delay = 0);
      clear_all_status();
      rpl_config(len, loops, cont, cmp_en, delay);
      command(1 << UCS_TRC_CMD_RPL_START);
      if (!cont) wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
    endtask

    // ------------------------------------------------------------ script runs
    string tmp_dir = "";

    task make_tmp_dir();
      for (int k = 0; k < 1000; k++) begin
        string dir = $sformatf("/tmp/ucs_trace_%s_%0d_%0d", test_name, seed, k);
        if ($system({"mkdir ", dir, " 2>/dev/null"}) == 0) begin
          tmp_dir = dir;
          return;
        end
      end
      fail("no temporary folder for the text-format runs");
    endtask

    // Entries in a memory image: its lines
    function int image_lines(string path);
      int fd = $fopen(path, "r");
      int lines = 0;
      string line;  // only counted
      if (fd == 0) return -1;
      while ($fgets(line, fd) != 0) lines++;
      $fclose(fd);
      return lines;
    endfunction

    function int script(string args);
      return $system($sformatf("python3 %s --repeat-w %0d %s", UCS_TRC_TB_SCRIPT, repeat_w, args));
    endfunction

    // ------------------------------------------------------------ directed tests
    task test_regs();
      bit [31:0] value;
      bit [11:0] readable[$] = '{
          UCS_TRC_ID,
          UCS_TRC_CTRL,
          UCS_TRC_STATUS,
          UCS_TRC_IRQ_EN,
          UCS_TRC_STATE,
          UCS_TRC_PARAMS,
          UCS_TRC_CAP_CFG,
          UCS_TRC_CAP_PRE,
          UCS_TRC_CAP_POST,
          UCS_TRC_CAP_TRIG_N,
          UCS_TRC_CAP_PAT0,
          UCS_TRC_CAP_PAT1,
          UCS_TRC_CAP_PAT2,
          UCS_TRC_CAP_MASK0,
          UCS_TRC_CAP_MASK1,
          UCS_TRC_CAP_MASK2,
          UCS_TRC_CAP_START,
          UCS_TRC_CAP_COUNT,
          UCS_TRC_CAP_TRIG_IDX,
          UCS_TRC_RPL_CFG,
          UCS_TRC_RPL_LEN,
          UCS_TRC_RPL_LOOPS,
          UCS_TRC_CMP_DELAY,
          UCS_TRC_CMP_SKIP,
          UCS_TRC_CMP_MASK0,
          UCS_TRC_CMP_MASK1,
          UCS_TRC_CMP_VECTORS,
          UCS_TRC_CMP_MISMATCHES,
          UCS_TRC_CMP_FIRST_IDX,
          UCS_TRC_CMP_FIRST_EXP0,
          UCS_TRC_CMP_FIRST_EXP1,
          UCS_TRC_CMP_FIRST_ACT0,
          UCS_TRC_CMP_FIRST_ACT1,
          UCS_TRC_MEM_ADDR
      };
      bit [11:0] writable[$] = '{
          UCS_TRC_IRQ_EN,
          UCS_TRC_CAP_CFG,
          UCS_TRC_CAP_PRE,
          UCS_TRC_CAP_POST,
          UCS_TRC_CAP_TRIG_N,
          UCS_TRC_CAP_PAT0,
          UCS_TRC_CAP_PAT1,
          UCS_TRC_CAP_PAT2,
          UCS_TRC_CAP_MASK0,
          UCS_TRC_CAP_MASK1,
          UCS_TRC_CAP_MASK2,
          UCS_TRC_RPL_CFG,
          UCS_TRC_RPL_LEN,
          UCS_TRC_RPL_LOOPS,
          UCS_TRC_CMP_DELAY,
          UCS_TRC_CMP_SKIP,
          UCS_TRC_CMP_MASK0,
          UCS_TRC_CMP_MASK1,
          UCS_TRC_MEM_ADDR
      };
      bit [11:0] unmapped[$] = '{
          12'h018,
          12'h01C,
          12'h054,
          12'h05C,
          12'h06C,
          12'h07C,
          12'h0AC,
          12'h0BC,
          12'h0D0,
          12'h100,
          12'h800,
          12'hFFC,
          12'h001,
          12'h006,
          12'h0C5,
          12'h0CE
      };
      // reset values, then random values through every field mask, twice
      foreach (readable[k]) rd(readable[k], value);
      for (int rep = 0; rep < 3; rep++) begin
        foreach (writable[k]) begin
          wr(writable[k], (rep == 0) ? 32'hFFFF_FFFF : $urandom());
          rd(writable[k], value);
        end
      end
      foreach (readable[k]) rd(readable[k], value);
      // read-only registers refuse writes
      foreach (readable[k]) begin
        if (readable[k] == UCS_TRC_ID || readable[k] == UCS_TRC_STATE ||
            readable[k] == UCS_TRC_PARAMS || readable[k] == UCS_TRC_CAP_START ||
            readable[k] == UCS_TRC_CAP_COUNT || readable[k] == UCS_TRC_CAP_TRIG_IDX ||
            (readable[k] >= UCS_TRC_CMP_FIRST_IDX && readable[k] <= UCS_TRC_CMP_FIRST_ACT1)) begin
          wr(readable[k], $urandom());
          rd(readable[k], value);
        end
      end
      foreach (unmapped[k]) begin
        rd(unmapped[k], value);
        wr(unmapped[k], $urandom());
      end
      // status bits from misuse, irq enable per bit, write-1-to-clear, counter clear
      wr(UCS_TRC_RPL_LEN, 0);
      wr(UCS_TRC_RPL_CFG, 0);
      wr(UCS_TRC_RPL_LOOPS, 0);
      for (int b = 0; b < 8; b++) begin
        wr(UCS_TRC_IRQ_EN, 1 << b);
        command(1 << UCS_TRC_CMD_RPL_START);
        rd(UCS_TRC_STATUS, value);
        wr(UCS_TRC_STATUS, 32'h1 << (7 - b));
        rd(UCS_TRC_STATUS, value);
        clear_all_status();
      end
      wr(UCS_TRC_IRQ_EN, 32'hFF);
      wr(UCS_TRC_CAP_CFG, UCS_TRC_KIND_FRAME);
      wr(UCS_TRC_CAP_TRIG_N, 0);
      command(1 << UCS_TRC_CMD_CAP_START);
      rd(UCS_TRC_STATUS, value);
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, $urandom());
      rd(UCS_TRC_CMP_VECTORS, value);
      clear_all_status();
      wr(UCS_TRC_IRQ_EN, 0);
    endtask

    // One capture with the tap stream given, to its end, read out
    task capture_case(int kind, int pre, int post, int trig_n, int start_bits = 0);
      bit [95:0] words[$];
      clear_all_status();
      cap_config(kind, 1'b0, pre, post, trig_n);
      command((1 << UCS_TRC_CMD_CAP_START) | start_bits);
      capture_run(words);
    endtask

    task test_trig_immediate();
      // stream pushed before the start: the first vectors recorded are whatever holds then
      for (int rep = 0; rep < 3; rep++) begin
        for (int k = 0; k < 40; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
        capture_case(UCS_TRC_KIND_IMMEDIATE, $urandom_range(cap_depth - 1), 5 + $urandom_range(
                     cap_depth / 2), 1);
        wait_tap_drained();
      end
      // until full, with a new vector on every clock
      for (int k = 0; k < cap_depth + 50; k++) tap.push_run(ucs_trace_rand_vec(), 1);
      capture_case(UCS_TRC_KIND_IMMEDIATE, 0, 0, 1);
      wait_tap_drained();
    endtask

    task test_trig_frame();
      int counts[4] = '{1, 2, 3, 7};
      foreach (counts[n]) begin
        bit [73:0] quiet = ucs_trace_small_vec();
        quiet[64] = 1'b0;
        tap.push_run(quiet, 20);
        for (int f = 0; f < counts[n] + 3; f++) begin
          bit [73:0] fs_vec = ucs_trace_small_vec();
          fs_vec[64] = 1'b1;
          // frame start held high for some frames: every high cycle counts
          tap.push_run(fs_vec, (f % 3 == 2) ? 2 : 1);
          for (int k = 0; k < 6; k++) begin
            bit [73:0] vec = ucs_trace_small_vec();
            vec[64] = 1'b0;
            tap.push_run(vec, rand_len());
          end
        end
        capture_case(UCS_TRC_KIND_FRAME, $urandom_range(12), 10 + $urandom_range(30), counts[n]);
        wait_tap_drained();
      end
    endtask

    task test_trig_pattern();
      bit [73:0] target;
      bit [73:0] masks  [3];
      masks[0] = '0;  // an all-zero mask matches the first vector
      masks[1] = {4'hF, 4'h0, 2'b00, 32'h0, 32'h0000_00FF};
      masks[2] = '1;
      foreach (masks[n]) begin
        target = ucs_trace_rand_vec();
        cap_pattern(target, masks[n]);
        for (int k = 0; k < 30; k++) begin
          bit [73:0] vec = ucs_trace_rand_vec();
          // keep the stream from matching by accident before the target
          vec[7:0] = target[7:0] ^ 8'h01;
          tap.push_run(vec, rand_len());
        end
        tap.push_run(target, 1 + $urandom_range(3));
        for (int k = 0; k < 30; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
        capture_case(UCS_TRC_KIND_PATTERN, $urandom_range(20), 8 + $urandom_range(20), 1);
        wait_tap_drained();
      end
    endtask

    task test_trig_soft();
      bit [31:0] value;
      // software kind, forced later
      for (int k = 0; k < 60; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      clear_all_status();
      cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, 8, 20);
      command(1 << UCS_TRC_CMD_CAP_START);
      idle(30);
      rd(UCS_TRC_STATE, value);
      command(1 << UCS_TRC_CMD_CAP_TRIG);
      // a second trigger after the trigger does nothing
      command(1 << UCS_TRC_CMD_CAP_TRIG);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      begin
        bit [95:0] words[$];
        read_capture(words);
      end
      wait_tap_drained();
      // trigger in the same write as the start
      for (int k = 0; k < 40; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      capture_case(UCS_TRC_KIND_SOFTWARE, 3, 15, 1, 1 << UCS_TRC_CMD_CAP_TRIG);
      wait_tap_drained();
      // forcing an armed frame-start capture before its count
      for (int k = 0; k < 60; k++) begin
        bit [73:0] vec = ucs_trace_small_vec();
        vec[64] = 1'b0;
        tap.push_run(vec, rand_len());
      end
      clear_all_status();
      cap_config(UCS_TRC_KIND_FRAME, 1'b0, 4, 12, 50);
      command(1 << UCS_TRC_CMD_CAP_START);
      idle(10);
      command(1 << UCS_TRC_CMD_CAP_TRIG);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      begin
        bit [95:0] words[$];
        read_capture(words);
      end
      // a stop and a trigger in one write: the stop wins, the capture ends untriggered
      for (int k = 0; k < 30; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      clear_all_status();
      cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, 5, 0);
      command(1 << UCS_TRC_CMD_CAP_START);
      idle(15);
      command((1 << UCS_TRC_CMD_CAP_TRIG) | (1 << UCS_TRC_CMD_CAP_STOP));
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      begin
        bit [95:0] words[$];
        read_capture(words);
      end
      rd(UCS_TRC_CAP_TRIG_IDX, value);
      // commands with nothing running are ignored
      command(
          (1 << UCS_TRC_CMD_CAP_TRIG) | (1 << UCS_TRC_CMD_CAP_STOP) | (1 << UCS_TRC_CMD_RPL_STOP));
      rd(UCS_TRC_STATUS, value);
      wait_tap_drained();
    endtask

    // Pre-trigger depths 0, 1, middle and full, each with more entries before the trigger than
    // kept, and fewer
    task test_pre_depth();
      int depths[4] = '{0, 1, cap_depth / 2, cap_depth - 1};
      foreach (depths[n]) begin
        for (int fewer = 0; fewer < 2; fewer++) begin
          int entries_before = (fewer == 1) ? depths[n] / 2 : depths[n] + 5 + $urandom_range(20);
          clear_all_status();
          cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, depths[n], 5 + $urandom_range(10));
          command(1 << UCS_TRC_CMD_CAP_START);
          // entries of one vector each, so the count before the trigger is known
          for (int k = 0; k < entries_before + 2; k++) tap.push_run(ucs_trace_rand_vec(), 1);
          wait_tap_drained();
          command(1 << UCS_TRC_CMD_CAP_TRIG);
          for (int k = 0; k < 40; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
          begin
            bit [95:0] words[$];
            capture_run(words);
          end
          wait_tap_drained();
        end
      end
    endtask

    task test_post_len();
      bit [95:0] words[$];
      int posts[4] = '{1, 2, 3 + $urandom_range(30), 0};
      foreach (posts[n]) begin
        for (int k = 0; k < 30; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
        if (posts[n] == 0)
          for (int k = 0; k < cap_depth + 10; k++) tap.push_run(ucs_trace_rand_vec(), 1);
        capture_case(UCS_TRC_KIND_IMMEDIATE, 0, posts[n], 1);
        wait_tap_drained();
      end
      // stop while armed, and stop after the trigger
      for (int post_phase = 0; post_phase < 2; post_phase++) begin
        clear_all_status();
        cap_config((post_phase == 1) ? UCS_TRC_KIND_IMMEDIATE : UCS_TRC_KIND_SOFTWARE, 1'b0, 6, 0);
        command(1 << UCS_TRC_CMD_CAP_START);
        // a few entries, then one vector held: the memory does not fill before the stop
        for (int k = 0; k < 4; k++) tap.push_run(ucs_trace_rand_vec(), 1 + $urandom_range(2));
        tap.push_run(ucs_trace_rand_vec(), 40);
        idle(25);
        command(1 << UCS_TRC_CMD_CAP_STOP);
        capture_run(words);
        wait_tap_drained();
      end
      // the post-trigger end on the entry that fills the memory is no overflow; one vector more is
      for (int extra = 0; extra < 2; extra++) begin
        clear_all_status();
        cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, cap_depth + extra);
        for (int k = 0; k < cap_depth + 8; k++) tap.push_run(ucs_trace_rand_vec(), 1);
        command(1 << UCS_TRC_CMD_CAP_START);
        capture_run(words);
        wait_tap_drained();
      end
      // memory full with runs longer than one
      for (int k = 0; k < 3 * cap_depth; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      capture_case(UCS_TRC_KIND_IMMEDIATE, 0, 0, 1);
      wait_tap_drained();
    endtask

    // Runs longer than the count field: capture and replay
    // Runs longer than the count field, in capture and replay. With a short field: two
    // saturated entries of one vector and one of another; with the default field of 22 bits,
    // one of each (a saturated entry is 4,194,304 clocks)
    task test_saturation();
      bit [95:0] words[$];
      bit [73:0] vec = ucs_trace_rand_vec();
      bit [37:0] inputs = 38'({$urandom(), $urandom()});
      bit short_field = run_max <= 4096;
      clear_all_status();
      cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 0);
      command(1 << UCS_TRC_CMD_CAP_START);
      tap.push_run(ucs_trace_rand_vec(), 3);
      tap.push_run(vec, int'(run_max) + 3 + (short_field ? int'(run_max) : 0));
      if (short_field) tap.push_run(ucs_trace_rand_vec(), int'(run_max));
      tap.push_run(ucs_trace_rand_vec(), 2);
      wait_tap_drained();
      command(1 << UCS_TRC_CMD_CAP_STOP);
      capture_run(words);
      // replay across saturated entries at one vector per clock, compared
      words.delete();
      words.push_back(make_entry(inputs, ucs_trace_emu_outputs(inputs), run_max));
      if (short_field) words.push_back(make_entry(inputs, ucs_trace_emu_outputs(inputs), run_max));
      words.push_back(make_entry(~inputs, ucs_trace_emu_outputs(~inputs), 1));
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      clear_all_status();
      rpl_config(words.size(), 1, 1'b0, 1'b1);
      command(1 << UCS_TRC_CMD_RPL_START);
      idle(int'(stream_length(words)));
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      tap.emu_on = 1'b0;
    endtask

    task test_runs_of_one();
      bit [95:0] words[$];
      // capture: a new vector on every clock until full
      clear_all_status();
      cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 0);
      for (int k = 0; k < cap_depth + 20; k++) tap.push_run(ucs_trace_rand_vec(), 1);
      command(1 << UCS_TRC_CMD_CAP_START);
      capture_run(words);
      wait_tap_drained();
      metric("capture_entries", words.size());
      metric("capture_vectors", int'(stream_length(words)));
      // replay: entries of one vector back to back, twice, compared through the emulated element
      matching_entries(words, rpl_depth, 1);
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 2;
      replay_run(rpl_depth, 2, 1'b0, 1'b1, 2);
      tap.emu_on = 1'b0;
    endtask

    task test_replay_loops();
      bit [95:0] words[$];
      bit [31:0] value;
      int stops[4] = '{0, 1, 2, 40};
      matching_entries(words, 12, 4);
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      replay_run(12, 1, 1'b0, 1'b1);
      replay_run(12, 3, 1'b0, 1'b1);
      // until stopped, stops at several distances from the start
      foreach (stops[n]) begin
        clear_all_status();
        rpl_config(12, 1, 1'b1, 1'b1);
        command(1 << UCS_TRC_CMD_RPL_START);
        idle(stops[n]);
        command(1 << UCS_TRC_CMD_RPL_STOP);
        wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      end
      // a stop in the same write as the start of an idle replay does not stop it
      clear_all_status();
      rpl_config(5, 1, 1'b0, 1'b1);
      command((1 << UCS_TRC_CMD_RPL_START) | (1 << UCS_TRC_CMD_RPL_STOP));
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      // zero loops, empty memory, too long
      rpl_config(12, 0, 1'b0, 1'b0);
      command(1 << UCS_TRC_CMD_RPL_START);
      rpl_config(0, 1, 1'b0, 1'b0);
      command(1 << UCS_TRC_CMD_RPL_START);
      rpl_config(rpl_depth + 1, 0, 1'b0, 1'b0);
      command(1 << UCS_TRC_CMD_RPL_START);
      rd(UCS_TRC_STATUS, value);
      // the whole memory, once
      matching_entries(words, rpl_depth, 3);
      load_replay(words);
      replay_run(rpl_depth, 1, 1'b0, 1'b1);
      tap.emu_on = 1'b0;
    endtask

    // Capture of every run length from 1 up while the memory lasts: the readout holds exactly
    // one vector per clock from the start to the stop
    task capture_every_length();
      bit [95:0] words[$];
      int entries = 0;
      int start_edge;
      int stop_edge;
      int clocks;
      clear_all_status();
      cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 0);
      tap.push_run(ucs_trace_rand_vec(), 2);
      for (int len = 1; len <= 64; len++) begin
        int parts = int'((longint'(len) + run_max - 1) / run_max);
        if (entries + parts > cap_depth - 4) break;
        tap.push_run(ucs_trace_rand_vec(), len);
        entries += parts;
      end
      command(1 << UCS_TRC_CMD_CAP_START);
      start_edge = int'($time / 10);
      wait_tap_drained();
      command(1 << UCS_TRC_CMD_CAP_STOP);
      stop_edge = int'($time / 10);
      capture_run(words);
      clocks = stop_edge - start_edge;
      metric("capture_clocks", clocks);
      metric("capture_vectors", int'(stream_length(words)));
      if (stream_length(words) != longint'(clocks))
        fail($sformatf(
             "capture of %0d clocks holds %0d vectors", stop_edge - start_edge, stream_length(words)
             ));
    endtask

    // Every run length from 1 up, looped, at one vector per clock
    task test_replay_runs();
      bit [95:0] words[$];
      int longest = (run_max < 48) ? int'(run_max) : 48;
      int count = (rpl_depth < longest) ? rpl_depth : longest;
      capture_every_length();
      words.delete();
      for (int k = 0; k < count; k++) begin
        bit [37:0] inputs = 38'({$urandom(), $urandom()});
        int runs = longest - (k % longest);
        words.push_back(make_entry(inputs, ucs_trace_emu_outputs(inputs), longint'(runs)));
      end
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 1;
      replay_run(count, 2, 1'b0, 1'b1, 1);
      // short and one-vector runs mixed
      matching_entries(words, (rpl_depth < 64) ? rpl_depth : 64, 3);
      foreach (words[k]) if (k % 4 < 2) words[k][95:74] = '0;
      load_replay(words);
      replay_run(words.size(), 3, 1'b0, 1'b1, 1);
      tap.emu_on = 1'b0;
    endtask

    task test_compare();
      bit [95:0] words [$];
      bit [31:0] value;
      matching_entries(words, 16, 3);
      load_replay(words);
      tap.emu_on = 1'b1;
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      // every alignment delay, matched by the element's latency, then one off
      for (int d = 0; d <= UCS_TRC_CMP_DELAY_MAX; d++) begin
        tap.emu_delay = d;
        replay_run(16, 1, 1'b0, 1'b1, d);
        tap.emu_delay = (d == 0) ? 1 : d - 1;
        if (d % 4 == 0) begin
          replay_run(16, 1, 1'b0, 1'b1, d);
          // a bit flipped in every vector: a clear of CMP_MISMATCH meets a mismatch at its edge
          tap.emu_delay = d;
          tap.emu_flip_percent = 100;
          clear_all_status();
          rpl_config(16, 2, 1'b0, 1'b1, d);
          command(1 << UCS_TRC_CMD_RPL_START);
          idle(10 + d);
          wr(UCS_TRC_STATUS, 1 << UCS_TRC_ST_MISMATCH);
          wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
          tap.emu_flip_percent = 0;
        end
      end
      rd(UCS_TRC_CMP_FIRST_IDX, value);
      // injected errors with masks and a skip; the record reloads after its status is cleared
      tap.emu_delay = 3;
      tap.emu_flip_percent = 10;
      for (int rep = 0; rep < 6; rep++) begin
        bit [35:0] mask = (rep % 2 == 1) ? {4'h0, 32'hFFFF_0000} : '0;
        clear_all_status();
        rpl_config(16, 4, 1'b0, 1'b1, 3, (rep == 2) ? 20 : 0, mask);
        command(1 << UCS_TRC_CMD_RPL_START);
        idle(30);
        wr(UCS_TRC_STATUS, 1 << UCS_TRC_ST_MISMATCH);
        // counter clears while the comparator counts
        wr(UCS_TRC_CMP_VECTORS, 0);
        wr(UCS_TRC_CMP_MISMATCHES, 0);
        wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
        rd(UCS_TRC_CMP_VECTORS, value);
        rd(UCS_TRC_CMP_MISMATCHES, value);
        rd(UCS_TRC_CMP_FIRST_IDX, value);
        rd(UCS_TRC_CMP_FIRST_EXP0, value);
        rd(UCS_TRC_CMP_FIRST_EXP1, value);
        rd(UCS_TRC_CMP_FIRST_ACT0, value);
        rd(UCS_TRC_CMP_FIRST_ACT1, value);
      end
      // flips only in masked bits: no mismatch
      tap.emu_flip_percent = 50;
      tap.emu_flip_mask = {4'h0, 32'h0000_FF00};
      clear_all_status();
      rpl_config(16, 2, 1'b0, 1'b1, 3, 0, {4'h0, 32'h0000_FF00});
      command(1 << UCS_TRC_CMD_RPL_START);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      tap.emu_flip_mask = '1;
      tap.emu_flip_percent = 0;
      // compare off: nothing counted
      replay_run(16, 1, 1'b0, 1'b0, 3);
      rd(UCS_TRC_CMP_VECTORS, value);
      tap.emu_on = 1'b0;
    endtask

    // The comparator's tail: once a run is no longer busy, nothing counts, also when a larger
    // alignment delay is written right after it (the run's vectors may still sit in the delay
    // line); mismatching and matching runs, several delays
    task test_compare_tail();
      bit [95:0] words[$];
      bit [31:0] value;
      int later[3] = '{15, 12, 8};
      matching_entries(words, 1, 1);
      words[0][95:74] = 22'((run_max < 8) ? run_max - 1 : 7);
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 1;
      foreach (later[n]) begin
        for (int flip = 0; flip < 2; flip++) begin
          tap.emu_flip_percent = flip * 100;
          wr(UCS_TRC_CMP_VECTORS, 0);
          wr(UCS_TRC_CMP_MISMATCHES, 0);
          clear_all_status();
          rpl_config(1, 2, 1'b0, 1'b1, 1);
          command(1 << UCS_TRC_CMD_RPL_START);
          wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
          wr(UCS_TRC_CMP_DELAY, later[n]);
          wr(UCS_TRC_STATUS, 1 << UCS_TRC_ST_MISMATCH);
          idle(20);
          rd(UCS_TRC_CMP_VECTORS, value);
          rd(UCS_TRC_CMP_MISMATCHES, value);
          rd(UCS_TRC_STATUS, value);
        end
      end
      tap.emu_flip_percent = 0;
      tap.emu_on = 1'b0;
    endtask

    task test_mem_access();
      bit [95:0] words[$];
      bit [31:0] value;
      int mem_aw = (cap_depth > rpl_depth) ? $clog2(cap_depth) : $clog2(rpl_depth);
      // both memories written and read back while idle, with the field above the count
      for (int sel = 0; sel < 2; sel++) begin
        int depth = (sel == 1) ? cap_depth : rpl_depth;
        wr(UCS_TRC_MEM_ADDR, (sel == 1) ? UCS_TRC_TB_SEL_CAPTURE : 0);
        for (int k = 0; k < depth; k++) begin
          wr(UCS_TRC_MEM_DATA0, $urandom());
          wr(UCS_TRC_MEM_DATA1, $urandom());
          wr(UCS_TRC_MEM_DATA2, $urandom());
        end
        rd(UCS_TRC_MEM_ADDR, value);
        wr(UCS_TRC_MEM_ADDR, (sel == 1) ? UCS_TRC_TB_SEL_CAPTURE : 0);
        for (int k = 0; k < depth; k++) begin
          rd(UCS_TRC_MEM_DATA0, value);
          rd(UCS_TRC_MEM_DATA1, value);
          rd(UCS_TRC_MEM_DATA2, value);
        end
        // wrap of the address register, and the smaller memory's modulo
        wr(UCS_TRC_MEM_ADDR, ((sel == 1) ? UCS_TRC_TB_SEL_CAPTURE : 0) | ((32'h1 << mem_aw) - 2));
        for (int k = 0; k < 4; k++) begin
          rd(UCS_TRC_MEM_DATA1, value);
          rd(UCS_TRC_MEM_DATA2, value);
          rd(UCS_TRC_MEM_ADDR, value);
        end
      end
      // capture RAM refused while a capture owns it, then served
      clear_all_status();
      cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 150);
      for (int k = 0; k < 200; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      wr(UCS_TRC_MEM_ADDR, UCS_TRC_TB_SEL_CAPTURE);
      command(1 << UCS_TRC_CMD_CAP_START);
      expect_refused(1'b0, UCS_TRC_MEM_DATA0, "capture RAM in a capture");
      expect_refused(1'b0, UCS_TRC_MEM_DATA1, "capture RAM in a capture");
      capture_run(words);
      wait_tap_drained();
      // replay RAM refused while the replay owns it (read and write), then served
      matching_entries(words, fit(20), 6);
      load_replay(words);
      clear_all_status();
      rpl_config(fit(20), 2, 1'b0, 1'b0);
      wr(UCS_TRC_MEM_ADDR, 3);
      command(1 << UCS_TRC_CMD_RPL_START);
      expect_refused(1'b0, UCS_TRC_MEM_DATA2, "replay RAM in a replay");
      command(1 << UCS_TRC_CMD_RPL_START);
      // the staging writes are answered; the entry write is refused and changes nothing
      wr(UCS_TRC_MEM_DATA0, 32'h1234_5678);
      wr(UCS_TRC_MEM_DATA1, 32'h9abc_def0);
      expect_refused(1'b1, UCS_TRC_MEM_DATA2, "replay RAM in a replay");
      expect_reg(UCS_TRC_MEM_ADDR, 3, "MEM_ADDR after refused accesses");
      wr(UCS_TRC_MEM_ADDR, 4);
      expect_refused(1'b0, UCS_TRC_MEM_DATA0, "replay RAM in a replay");
      rd(UCS_TRC_STATE, value);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      // served again: entry 3 as loaded, and the staged words kept through the refusal
      wr(UCS_TRC_MEM_ADDR, 3);
      expect_entry(words[3], "replay RAM entry 3 after a refused write");
      wr(UCS_TRC_MEM_ADDR, 4);
      expect_served(1'b1, UCS_TRC_MEM_DATA2, 32'h0000_0001, value, "replay RAM after the replay");
      wr(UCS_TRC_MEM_ADDR, 4);
      expect_entry(word_of(32'h0000_0001, 32'h9abc_def0, 32'h1234_5678),
                   "replay RAM entry 4 from the staged words");
    endtask

    task test_misuse();
      bit [95:0] words [$];
      bit [31:0] value;
      matching_entries(words, 10, 4);
      load_replay(words);
      // capture: a start while running, configuration writes refused, then stopped
      clear_all_status();
      cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, 3, 0);
      command(1 << UCS_TRC_CMD_CAP_START);
      for (int k = 0; k < 30; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      command(1 << UCS_TRC_CMD_CAP_START);
      wr(UCS_TRC_CAP_PRE, 7);
      wr(UCS_TRC_CAP_CFG, 0);
      wr(UCS_TRC_CAP_PAT1, 32'hFFFF_FFFF);
      rd(UCS_TRC_CAP_PRE, value);
      command(1 << UCS_TRC_CMD_CAP_STOP);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      // frame-start trigger with a zero count starts nothing
      cap_config(UCS_TRC_KIND_FRAME, 1'b0, 0, 5, 0);
      command(1 << UCS_TRC_CMD_CAP_START);
      rd(UCS_TRC_STATE, value);
      // a finite capture, started twice
      clear_all_status();
      cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 120);
      command(1 << UCS_TRC_CMD_CAP_START);
      command(1 << UCS_TRC_CMD_CAP_START);
      wr(UCS_TRC_CAP_POST, 9);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      // replay until stopped: a start while busy, configuration refused while busy, also in the
      // comparator's tail after the stop (D = 15)
      clear_all_status();
      rpl_config(10, 0, 1'b1, 1'b1, 15);
      command(1 << UCS_TRC_CMD_RPL_START);
      command(1 << UCS_TRC_CMD_RPL_START);
      wr(UCS_TRC_RPL_LEN, 3);
      wr(UCS_TRC_CMP_DELAY, 5);
      wr(UCS_TRC_CMP_MASK0, 32'hFFFF_FFFF);
      command(1 << UCS_TRC_CMD_RPL_STOP);
      wr(UCS_TRC_CMP_SKIP, 4);
      command(1 << UCS_TRC_CMD_RPL_START);
      rd(UCS_TRC_STATE, value);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      wr(UCS_TRC_CMP_SKIP, 4);
      // empty memory and zero loops at once
      rpl_config(0, 0, 1'b0, 1'b0);
      command(1 << UCS_TRC_CMD_RPL_START);
      rd(UCS_TRC_STATUS, value);
      clear_all_status();
      wait_tap_drained();
    endtask

    // Loop mode: the capture records the block's own drive pins with the element's outputs
    task test_loop_capture();
      bit [95:0] words[$];
      matching_entries(words, fit(30), 5);
      load_replay(words);
      tap.emu_on = 1'b1;
      for (int rep = 0; rep < 2; rep++) begin
        tap.emu_delay = rep * 4;
        clear_all_status();
        cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b1, 0, 0);
        rpl_config(fit(30), 2, 1'b0, 1'b1, rep * 4);
        command((1 << UCS_TRC_CMD_CAP_START) | (1 << UCS_TRC_CMD_RPL_START));
        wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
        command(1 << UCS_TRC_CMD_CAP_STOP);
        capture_run(words);
        metric("loop_capture_entries", words.size());
      end
      tap.emu_on = 1'b0;
    endtask

    // Reset while a capture is armed, after its trigger, while a replay runs and while the
    // comparator still counts; the block starts again afterwards
    task test_reset_mid();
      bit [95:0] words [$];
      bit [31:0] value;
      for (int point = 0; point < 4; point++) begin
        matching_entries(words, fit(20), 5);
        load_replay(words);
        tap.emu_on = 1'b1;
        tap.emu_delay = 6;
        for (int k = 0; k < 80; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
        clear_all_status();
        wr(UCS_TRC_IRQ_EN, 32'hFF);
        cap_config(point == 0 ? UCS_TRC_KIND_SOFTWARE : UCS_TRC_KIND_IMMEDIATE, 1'b0, 4, 0);
        rpl_config(fit(20), 0, 1'b1, 1'b1, 6);
        command((1 << UCS_TRC_CMD_CAP_START) | (point >= 2 ? (1 << UCS_TRC_CMD_RPL_START) : 0));
        idle(point == 3 ? 3 : 25);
        if (point == 3) command(1 << UCS_TRC_CMD_RPL_STOP);
        do_reset(2 + $urandom_range(2));
        idle(2);
        rd(UCS_TRC_STATE, value);
        rd(UCS_TRC_STATUS, value);
        rd(UCS_TRC_CAP_TRIG_N, value);
        rd(UCS_TRC_RPL_LOOPS, value);
        // the replay RAM kept its words
        replay_run(fit(20), 1, 1'b0, 1'b1, 6);
        for (int k = 0; k < 30; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
        capture_case(UCS_TRC_KIND_IMMEDIATE, 0, 20, 1);
        wait_tap_drained();
      end
      tap.emu_on = 1'b0;
    endtask

    // A value other than the reset value for each register the reset_pulse tests write, within
    // its fields (specification, "Registers")
    function bit [31:0] away_from_reset(bit [11:0] addr);
      case (addr)
        UCS_TRC_IRQ_EN: return $urandom_range(1, 255);
        UCS_TRC_CAP_CFG: return {27'h0, 1'b1, 2'b00, 2'($urandom_range(3))};
        UCS_TRC_CAP_PRE: return $urandom_range(1, cap_depth - 1);
        UCS_TRC_CAP_TRIG_N, UCS_TRC_RPL_LOOPS: return $urandom_range(2, 1000);
        UCS_TRC_CMP_DELAY: return $urandom_range(1, UCS_TRC_CMP_DELAY_MAX);
        UCS_TRC_MEM_ADDR: return UCS_TRC_TB_SEL_CAPTURE | $urandom_range(0, cap_depth - 1);
        default: return $urandom_range(1, 1000);  // CAP_POST, CMP_SKIP
      endcase
    endfunction

    // Every register that a reset sets, read against its reset value in the register map
    // (specification, "Registers"; PARAMS and the memory windows aside)
    task expect_reset_values(string when);
      bit [11:0] zero_regs[$] = '{
          UCS_TRC_CTRL,
          UCS_TRC_STATUS,
          UCS_TRC_IRQ_EN,
          UCS_TRC_STATE,
          UCS_TRC_CAP_CFG,
          UCS_TRC_CAP_PRE,
          UCS_TRC_CAP_POST,
          UCS_TRC_CAP_PAT0,
          UCS_TRC_CAP_PAT1,
          UCS_TRC_CAP_PAT2,
          UCS_TRC_CAP_MASK0,
          UCS_TRC_CAP_MASK1,
          UCS_TRC_CAP_MASK2,
          UCS_TRC_CAP_START,
          UCS_TRC_CAP_COUNT,
          UCS_TRC_CAP_TRIG_IDX,
          UCS_TRC_RPL_CFG,
          UCS_TRC_RPL_LEN,
          UCS_TRC_CMP_DELAY,
          UCS_TRC_CMP_SKIP,
          UCS_TRC_CMP_MASK0,
          UCS_TRC_CMP_MASK1,
          UCS_TRC_CMP_VECTORS,
          UCS_TRC_CMP_MISMATCHES,
          UCS_TRC_CMP_FIRST_IDX,
          UCS_TRC_CMP_FIRST_EXP0,
          UCS_TRC_CMP_FIRST_EXP1,
          UCS_TRC_CMP_FIRST_ACT0,
          UCS_TRC_CMP_FIRST_ACT1,
          UCS_TRC_MEM_ADDR
      };
      expect_reg(UCS_TRC_ID, UCS_TRC_ID_VALUE, {"ID ", when});
      expect_reg(UCS_TRC_CAP_TRIG_N, 32'd1, {"CAP_TRIG_N ", when});
      expect_reg(UCS_TRC_RPL_LOOPS, 32'd1, {"RPL_LOOPS ", when});
      foreach (zero_regs[k])
        expect_reg(zero_regs[k], 32'h0, $sformatf("0x%03h %s", zero_regs[k], when));
    endtask

    // rst_n may fall at any time and clears all control state asynchronously (specification,
    // "Reset"); the APB master is reset with the block, so a pulse between two edges ends the
    // transfer in progress. Registers away from their reset values (every third time a capture
    // start refused for a zero frame count, which sets STATUS.ERR_ZERO and irq), then a write
    // ended by a pulse after its setup edge, or after its first access edge with PREADY low;
    // after each pulse every register reads its reset value.
    task test_reset_pulse(bit in_access);
      bit [11:0] targets[$] = '{
          UCS_TRC_IRQ_EN,
          UCS_TRC_CAP_CFG,
          UCS_TRC_CAP_PRE,
          UCS_TRC_CAP_POST,
          UCS_TRC_CAP_TRIG_N,
          UCS_TRC_RPL_LOOPS,
          UCS_TRC_CMP_DELAY,
          UCS_TRC_CMP_SKIP,
          UCS_TRC_MEM_ADDR
      };
      for (int k = 0; k < UCS_TRC_TB_PULSES; k++) begin
        if (k % 3 == 2) begin
          cap_config(UCS_TRC_KIND_FRAME, 1'b0, 0, 5, 0);
          command(1 << UCS_TRC_CMD_CAP_START);
          pulses_err_set++;
        end
        foreach (targets[n]) wr(targets[n], away_from_reset(targets[n]));
        idle($urandom_range(1, 6));
        pulse_addr = targets[$urandom_range(targets.size()-1)];
        pulse_data = away_from_reset(pulse_addr);
        pulse_in_access = in_access;
        pulse_fall_ps = $urandom_range(UCS_TRC_TB_PULSE_FALL_MIN, UCS_TRC_TB_PULSE_FALL_MAX);
        pulse_rise_ps = $urandom_range(pulse_fall_ps + 2, UCS_TRC_TB_PULSE_RISE_MAX);
        pulse_pending = 1'b1;
        while (pulse_pending) @(negedge bus.vif.pclk);
        idle(2);
        expect_reset_values($sformatf("after reset pulse %0d", k));
      end
    endtask

    // Random initial state (set by the simulator), reset, then a short session
    task test_rand_init();
      bit [95:0] words[$];
      matching_entries(words, rpl_depth < 40 ? rpl_depth : 40, 4);
      load_replay(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      replay_run(words.size(), 2, 1'b0, 1'b1);
      for (int k = 0; k < 50; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      capture_case(UCS_TRC_KIND_IMMEDIATE, 0, 40, 1);
      wait_tap_drained();
      tap.emu_on = 1'b0;
    endtask

    // Text trace written by the project, through the conversion script, into the replay RAM;
    // a capture through the script and back; malformed inputs refused
    task test_text_replay();
      bit [95:0] words[$];
      bit [95:0] round[$];
      logic [95:0] image[int];
      string bad_files[$] = '{
          "bad_fields.trace",
          "bad_hex.trace",
          "bad_run.trace",
          "bad_bit.trace",
          "bad_width.trace"
      };
      int rc;
      make_tmp_dir();
      rc = script($sformatf("to-image %s/frames.trace %s/frames.hex", UCS_TRC_TB_CASES, tmp_dir));
      if (rc != 0) fail($sformatf("conversion of frames.trace failed (%0d)", rc));
      rc = image_lines({tmp_dir, "/frames.hex"});
      if (rc < 4 || rc > rpl_depth) fail($sformatf("frames.trace gave %0d entries", rc));
      $readmemh({tmp_dir, "/frames.hex"}, image, 0, rc - 1);
      words.delete();
      for (int k = 0; k < rc; k++) words.push_back(image[k]);
      metric("text_entries", words.size());
      load_replay(words);
      replay_run(words.size(), 1, 1'b0, 1'b0);
      // capture to image, to text, back to image: the identity
      for (int k = 0; k < 60; k++) tap.push_run(ucs_trace_small_vec(), rand_len());
      capture_case(UCS_TRC_KIND_IMMEDIATE, 0, 50, 1);
      wait_tap_drained();
      read_capture(words);
      foreach (words[k]) image[k] = words[k];
      $writememh({tmp_dir, "/capture.hex"}, image, 0, words.size() - 1);
      rc = script($sformatf("to-text %s/capture.hex %s/capture.trace", tmp_dir, tmp_dir));
      if (rc == 0)
        rc = script($sformatf("to-image %s/capture.trace %s/round.hex", tmp_dir, tmp_dir));
      if (rc != 0) fail("text round trip of a capture failed in the script");
      if (image_lines({tmp_dir, "/round.hex"}) != words.size())
        fail("text round trip changed the number of entries");
      $readmemh({tmp_dir, "/round.hex"}, image, 0, words.size() - 1);
      foreach (words[k])
        if (image[k] !== words[k]) fail($sformatf("text round trip changed entry %0d", k));
      foreach (bad_files[k]) begin
        rc = script(
            $sformatf(
                "to-image %s/%s %s/bad.hex 2>/dev/null", UCS_TRC_TB_CASES, bad_files[k], tmp_dir)
        );
        if (rc == 0) fail({"the script accepted the malformed ", bad_files[k]});
      end
      void'($system({"rm -rf ", tmp_dir}));
      metric("malformed_refused", bad_files.size());
    endtask

    // Counters at their limit. Each 32-bit saturating counter (CMP_VECTORS, CMP_MISMATCHES and
    // the comparator's stream index, seen through CMP_SKIP and CMP_FIRST_IDX) gets a value
    // just below 0xFFFF_FFFF at a quiet moment; the counted events take it exactly to
    // 0xFFFF_FFFF, where it stays over more events, while the other counters count on; a clear
    // (any write, or for the stream index a replay start) takes it from the limit back to 0.
    // Expected values are the test's own sums; the scoreboard checks each read against the model.
    task test_saturate();
      bit [95:0] words[$];
      longint len;
      longint total;
      longint skipped;
      longint vectors;
      longint mismatches;
      matching_entries(words, fit(8), 3);
      load_replay(words);
      len = stream_length(words);
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      // CMP_VECTORS: one run reaches the limit exactly, the next one stays there
      deposit(UCS_TRC_COUNTER_VECTORS, 32'(UCS_TRC_U32_MAX - len));
      expect_counters(UCS_TRC_U32_MAX - len, 0, "after the deposit");
      replay_run(words.size(), 1, 1'b0, 1'b1);
      expect_counters(UCS_TRC_U32_MAX, 0, "at the limit");
      replay_run(words.size(), 2, 1'b0, 1'b1);
      expect_counters(UCS_TRC_U32_MAX, 0, "past the limit");
      // cleared at the limit by a write, then counting from 0
      wr(UCS_TRC_CMP_VECTORS, $urandom());
      expect_counters(0, 0, "cleared at the limit");
      replay_run(words.size(), 1, 1'b0, 1'b1);
      expect_counters(len, 0, "counting after the clear");
      // CMP_MISMATCHES, every vector mismatching: to the limit and past it, CMP_VECTORS on
      tap.emu_flip_percent = 100;
      deposit(UCS_TRC_COUNTER_MISMATCHES, 32'(UCS_TRC_U32_MAX - len));
      expect_counters(len, UCS_TRC_U32_MAX - len, "after the deposit");
      replay_run(words.size(), 1, 1'b0, 1'b1);
      expect_counters(2 * len, UCS_TRC_U32_MAX, "at the limit");
      replay_run(words.size(), 2, 1'b0, 1'b1);
      expect_counters(4 * len, UCS_TRC_U32_MAX, "past the limit");
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      expect_counters(4 * len, 0, "cleared at the limit");
      replay_run(words.size(), 1, 1'b0, 1'b1);
      expect_counters(5 * len, len, "counting after the clear");
      // both at the limit at once; a clear of each while it is held there, in a run
      deposit(UCS_TRC_COUNTER_VECTORS, 32'(UCS_TRC_U32_MAX - 1));
      deposit(UCS_TRC_COUNTER_MISMATCHES, 32'(UCS_TRC_U32_MAX - 1));
      replay_run(words.size(), 1, 1'b0, 1'b1);
      expect_counters(UCS_TRC_U32_MAX, UCS_TRC_U32_MAX, "both at the limit");
      clear_all_status();
      rpl_config(words.size(), 3, 1'b0, 1'b1);
      command(1 << UCS_TRC_CMD_RPL_START);
      idle(UCS_TRC_RPL_LEAD + int'(len) + 2);
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      // what the clears left is the model's to say; the test only bounds it
      vectors = model.cmp_vectors;
      mismatches = model.cmp_mismatches;
      if (vectors == 0 || vectors >= 3 * len || mismatches == 0 || mismatches > vectors)
        fail($sformatf(
             "counter clears in a run left %0d vectors and %0d mismatches of %0d",
             vectors,
             mismatches,
             3 * len
             ));
      expect_counters(vectors, mismatches, "cleared in a run");
      // Stream index: deposited in the replay's lead, after the start has cleared it and
      // before its first vector (D = 15 keeps the comparator's first count far off); with
      // CMP_SKIP = 0xFFFF_FFFF only vectors at the limit are compared
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      tap.emu_delay = UCS_TRC_CMP_DELAY_MAX;
      skipped = 10;
      total = 3 * len;
      clear_all_status();
      rpl_config(words.size(), 3, 1'b0, 1'b1, UCS_TRC_CMP_DELAY_MAX, 32'hFFFF_FFFF);
      command(1 << UCS_TRC_CMD_RPL_START);
      idle(UCS_TRC_RPL_LEAD - 2);
      deposit(UCS_TRC_COUNTER_STREAM_IDX, 32'(UCS_TRC_U32_MAX - skipped));
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      expect_counters(total - skipped, total - skipped, "at the limit", "stream index: ");
      expect_reg(UCS_TRC_CMP_FIRST_IDX, 32'hFFFF_FFFF, "stream index: CMP_FIRST_IDX at the limit");
      // the next start clears the index from the limit: the first mismatch is vector 0
      clear_all_status();
      rpl_config(words.size(), 1, 1'b0, 1'b1, UCS_TRC_CMP_DELAY_MAX, 0);
      command(1 << UCS_TRC_CMD_RPL_START);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      expect_counters(total - skipped + len, total - skipped + len, "after a start",
                      "stream index: ");
      expect_reg(UCS_TRC_CMP_FIRST_IDX, 0, "stream index: CMP_FIRST_IDX after a start");
      metric("saturate_stream_vectors", int'(len));
      tap.emu_flip_percent = 0;
      tap.emu_on = 1'b0;
    endtask

    // A replay of the whole memory (RPL_LEN = RPL_DEPTH), looped, compared. The last entry's
    // recorded outputs are wrong on purpose, so the first-mismatch record and the counts show
    // that the last address was played, and where; one entry more is refused.
    task test_replay_full();
      bit [95:0] words[$];
      bit [31:0] value;
      longint total;
      longint last_runs;
      matching_entries(words, rpl_depth, 3);
      words[rpl_depth-1][32] = ~words[rpl_depth-1][32];  // data_out bit 0
      load_replay(words);
      // the memory read back in full
      wr(UCS_TRC_MEM_ADDR, 0);
      foreach (words[k]) begin
        rd(UCS_TRC_MEM_DATA0, value);
        rd(UCS_TRC_MEM_DATA1, value);
        rd(UCS_TRC_MEM_DATA2, value);
      end
      total = stream_length(words);
      last_runs = longint'(words[rpl_depth-1][95:74]) + 1;
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      clear_all_status();
      rpl_config(rpl_depth, 2, 1'b0, 1'b1);
      command(1 << UCS_TRC_CMD_RPL_START);
      rd(UCS_TRC_STATE, value);
      if (!value[UCS_TRC_STATE_RPL_RUN]) fail("replay of the full memory did not start");
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      rd(UCS_TRC_STATUS, value);
      if (value[UCS_TRC_ST_ERR_LEN]) fail("replay of the full memory set ERR_LEN");
      expect_counters(2 * total, 2 * last_runs, "after the full-memory replay");
      expect_reg(UCS_TRC_CMP_FIRST_IDX, 32'(total - last_runs), "CMP_FIRST_IDX of the last entry");
      // until stopped, past a loop boundary of the full memory
      clear_all_status();
      rpl_config(rpl_depth, 1, 1'b1, 1'b1);
      command(1 << UCS_TRC_CMD_RPL_START);
      idle(int'(total) + 20);
      command(1 << UCS_TRC_CMD_RPL_STOP);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      // one entry more than the memory holds is refused
      clear_all_status();
      rpl_config(rpl_depth + 1, 1, 1'b0, 1'b1);
      command(1 << UCS_TRC_CMD_RPL_START);
      rd(UCS_TRC_STATUS, value);
      if (!value[UCS_TRC_ST_ERR_LEN]) fail("RPL_LEN above RPL_DEPTH not refused");
      rd(UCS_TRC_STATE, value);
      tap.emu_on = 1'b0;
    endtask

    // A register write that the test knows is answered OKAY in access cycle 2
    task expect_okay_write(bit [11:0] addr, bit [31:0] data, string what);
      bit err;
      bus.write(addr, data, err);
      if (err || bus.last_wait_cycles() != UCS_TRC_TB_WAIT_SHORT)
        fail($sformatf(
             "%s: write of 0x%03h answered pslverr %0d after %0d wait cycles",
             what,
             addr,
             err,
             bus.last_wait_cycles()
             ));
    endtask

    // Stray accesses to the memory at MEM_ADDR, which its engine owns for the whole burst:
    // reads of each word and entry writes refused, back to back; the staging writes answered.
    // The address register and the staged words stay as they were.
    task stray_burst(bit [31:0] mem_addr, bit [31:0] stage0, bit [31:0] stage1, string what);
      expect_refused(1'b0, UCS_TRC_MEM_DATA0, what);
      expect_refused(1'b0, UCS_TRC_MEM_DATA1, what);
      expect_refused(1'b0, UCS_TRC_MEM_DATA2, what);
      expect_okay_write(UCS_TRC_MEM_DATA0, stage0, what);
      expect_okay_write(UCS_TRC_MEM_DATA1, stage1, what);
      expect_refused(1'b1, UCS_TRC_MEM_DATA2, what);
      expect_refused(1'b1, UCS_TRC_MEM_DATA2, what);
      expect_refused(1'b0, UCS_TRC_MEM_DATA2, what);
      expect_reg(UCS_TRC_MEM_ADDR, mem_addr, {what, ": MEM_ADDR after refused accesses"});
    endtask

    // Back-to-back reads of MEM_DATA0 from a memory whose engine ends meanwhile: refused until
    // the engine lets go, then served; the model says for each read which it is
    task poll_until_served(string what);
      bit err;
      bit [31:0] data;
      for (int k = 0; k < 200; k++) begin
        bus.read(UCS_TRC_MEM_DATA0, data, err);
        if (bus.last_wait_cycles() != (err ? UCS_TRC_TB_WAIT_SHORT : UCS_TRC_TB_WAIT_MAX))
          fail($sformatf("%s: pslverr %0d after %0d wait cycles", what, err, bus.last_wait_cycles()
               ));
        if (!err) return;
      end
      fail({what, ": never served"});
    endtask

    // Stray memory accesses while an engine owns the memory, in each engine state: a capture
    // waiting for its trigger and capturing after it, a replay with CONT = 0 and with CONT = 1.
    // Reads of each word and entry writes, back to back, are refused in access cycle 2 with no
    // effect while the other memory is served; the engines go on undisturbed (the capture's
    // readout and the replay's drive pins and compare counts as the model has them); a trigger
    // and a stop written right after a refused access act. Then the end of each engine's
    // ownership swept cycle by cycle with back-to-back reads.
    task test_mem_refused();
      bit [95:0] words[$];
      bit [95:0] captured[$];
      bit [31:0] value;
      bit [31:0] stage0;
      bit [31:0] stage1;
      longint len;
      bit [31:0] cap_addr = UCS_TRC_TB_SEL_CAPTURE | 5;
      matching_entries(words, fit(12), 4);
      load_replay(words);
      len = stream_length(words);
      // capture: long runs, so that the memory does not fill while the test works
      for (int k = 0; k < 60; k++) tap.push_run(ucs_trace_rand_vec(), 25 + $urandom_range(20));
      clear_all_status();
      cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, 4, 0);
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      command(1 << UCS_TRC_CMD_CAP_START);
      stage0 = $urandom();
      stage1 = $urandom();
      stray_burst(cap_addr, stage0, stage1, "capture waiting for its trigger");
      expect_reg(UCS_TRC_STATE, (1 << UCS_TRC_STATE_ARMED) | (1 << UCS_TRC_STATE_CAP_BUSY),
                 "STATE of a capture waiting for its trigger");
      // the replay RAM is served meanwhile
      wr(UCS_TRC_MEM_ADDR, 2);
      expect_entry(words[2], "replay RAM during a capture");
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      expect_refused(1'b0, UCS_TRC_MEM_DATA2, "capture waiting for its trigger");
      command(1 << UCS_TRC_CMD_CAP_TRIG);
      stray_burst(cap_addr, stage0, stage1, "capture after its trigger");
      expect_reg(UCS_TRC_STATE, (1 << UCS_TRC_STATE_POST) | (1 << UCS_TRC_STATE_CAP_BUSY),
                 "STATE of a capture after its trigger");
      expect_refused(1'b1, UCS_TRC_MEM_DATA2, "capture after its trigger");
      command(1 << UCS_TRC_CMD_CAP_STOP);
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      rd(UCS_TRC_STATUS, value);
      if (!value[UCS_TRC_ST_TRIGGERED] || value[UCS_TRC_ST_CAP_FULL])
        fail($sformatf("capture with refused accesses ended with STATUS 0x%02h", value[7:0]));
      read_capture(captured);
      if (captured.size() == 0) fail("capture with refused accesses kept no entry");
      metric("refused_capture_entries", captured.size());
      // served again: the staged words of the bursts, kept through the refused entry writes
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      expect_served(1'b1, UCS_TRC_MEM_DATA2, 32'h0000_0003, value, "capture RAM after the capture");
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      expect_entry(word_of(32'h0000_0003, stage1, stage0), "capture RAM entry from staged words");
      clear_all_status();
      wait_tap_drained();
      // replay with CONT = 0, compared: refused accesses leave the stream and its counts alone
      tap.emu_on = 1'b1;
      tap.emu_delay = 0;
      wr(UCS_TRC_CMP_VECTORS, 0);
      wr(UCS_TRC_CMP_MISMATCHES, 0);
      rpl_config(words.size(), 6, 1'b0, 1'b1);
      wr(UCS_TRC_MEM_ADDR, 2);
      command(1 << UCS_TRC_CMD_RPL_START);
      stray_burst(2, $urandom(), $urandom(), "replay running");
      // the capture RAM is served meanwhile
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      expect_entry(word_of(32'h0000_0003, stage1, stage0), "capture RAM during a replay");
      wr(UCS_TRC_MEM_ADDR, 2);
      expect_refused(1'b1, UCS_TRC_MEM_DATA2, "replay running");
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      expect_counters(6 * len, 0, "after a replay with refused accesses");
      wr(UCS_TRC_MEM_ADDR, 2);
      expect_entry(words[2], "replay RAM entry 2 after refused writes");
      // replay with CONT = 1: refused until stopped, the stop right after a refused access
      clear_all_status();
      wr(UCS_TRC_CMP_VECTORS, 0);
      rpl_config(words.size(), 1, 1'b1, 1'b1);
      wr(UCS_TRC_MEM_ADDR, 2);
      command(1 << UCS_TRC_CMD_RPL_START);
      stray_burst(2, $urandom(), $urandom(), "replay with CONT = 1");
      idle(int'(len) + 10);
      stray_burst(2, $urandom(), $urandom(), "replay with CONT = 1, later");
      expect_refused(1'b0, UCS_TRC_MEM_DATA1, "replay with CONT = 1");
      command(1 << UCS_TRC_CMD_RPL_STOP);
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE after a stop");
      expect_reg(UCS_TRC_STATE, 0, "STATE after the stop");
      expect_reg(UCS_TRC_CMP_MISMATCHES, 0, "CMP_MISMATCHES after a replay with refused accesses");
      rd(UCS_TRC_CMP_VECTORS, value);
      if (longint'(value) < 2 * len) fail("replay with CONT = 1 compared less than two loops");
      wr(UCS_TRC_MEM_ADDR, 2);
      expect_entry(words[2], "replay RAM entry 2 after the stop");
      // both engines at once, each memory refused
      clear_all_status();
      for (int k = 0; k < 10; k++) tap.push_run(ucs_trace_rand_vec(), 30);
      cap_config(UCS_TRC_KIND_SOFTWARE, 1'b0, 2, 0);
      command((1 << UCS_TRC_CMD_CAP_START) | (1 << UCS_TRC_CMD_RPL_START));
      wr(UCS_TRC_MEM_ADDR, 1);
      expect_refused(1'b0, UCS_TRC_MEM_DATA0, "replay with a capture");
      wr(UCS_TRC_MEM_ADDR, cap_addr);
      expect_refused(1'b0, UCS_TRC_MEM_DATA0, "capture with a replay");
      command((1 << UCS_TRC_CMD_CAP_STOP) | (1 << UCS_TRC_CMD_RPL_STOP));
      wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      wait_status(UCS_TRC_ST_CAP_DONE, "CAP_DONE");
      wait_tap_drained();
      // the end of ownership, cycle by cycle: four runs whose ends fall one cycle apart
      for (int offset = 0; offset < 4; offset++) begin
        clear_all_status();
        tap.push_run(ucs_trace_rand_vec(), 200);
        cap_config(UCS_TRC_KIND_IMMEDIATE, 1'b0, 0, 12 + offset);
        wr(UCS_TRC_MEM_ADDR, UCS_TRC_TB_SEL_CAPTURE);
        command(1 << UCS_TRC_CMD_CAP_START);
        poll_until_served("capture RAM at the end of a capture");
        wait_tap_drained();
      end
      words.delete();
      for (int offset = 0; offset < 4; offset++) begin
        bit [37:0] inputs = 38'({$urandom(), $urandom()});
        // one entry whose run fits the count field, four lengths one apart
        longint runs = ((run_max < 16) ? run_max : 16) - 3 + longint'(offset);
        words.delete();
        words.push_back(make_entry(inputs, ucs_trace_emu_outputs(inputs), runs));
        load_replay(words);
        clear_all_status();
        rpl_config(1, 1, 1'b0, 1'b1);
        wr(UCS_TRC_MEM_ADDR, 0);
        command(1 << UCS_TRC_CMD_RPL_START);
        poll_until_served("replay RAM at the end of a replay");
        wait_status(UCS_TRC_ST_RPL_DONE, "RPL_DONE");
      end
      tap.emu_on = 1'b0;
    endtask

    // ------------------------------------------------------------ random session
    task random_mem_load();
      bit [95:0] words[$];
      int count = 1 + $urandom_range((rpl_depth < 24) ? rpl_depth - 1 : 23);
      longint max_runs = (run_max < 8) ? run_max : 8;
      bit [31:0] state;
      rd(UCS_TRC_STATE, state);
      if (state[UCS_TRC_STATE_RPL_RUN]) return;
      matching_entries(words, count, max_runs);
      foreach (words[k]) if ($urandom_range(3) == 0) words[k][73:0] = ucs_trace_rand_vec();
      load_replay(words);
    endtask

    task test_random(int operations);
      bit [31:0] value;
      bit [95:0] words [$];
      matching_entries(words, rpl_depth, (run_max < 8) ? run_max : 8);
      load_replay(words);
      for (int op = 0; op < operations; op++) begin
        int pick = $urandom_range(99);
        if (tap.pending() < 20)
          for (int k = 0; k < 20; k++)
          tap.push_run(coin() ? ucs_trace_small_vec() : ucs_trace_rand_vec(), rand_len());
        if (pick < 8) begin
          cap_config($urandom_range(3), $urandom_range(3) == 0, $urandom_range(cap_depth - 1),
                     $urandom_range(3) == 0 ? 0 : $urandom_range(200), $urandom_range(4));
        end else if (pick < 12) begin
          cap_pattern(ucs_trace_small_vec(), coin() ? ucs_trace_small_vec() : '0);
        end else if (pick < 20) begin
          rpl_config($urandom_range(rpl_depth < 24 ? rpl_depth : 24), $urandom_range(3),
                     $urandom_range(5) == 0, $urandom_range(3) != 0, $urandom_range(15),
                     $urandom_range(3) == 0 ? $urandom_range(20) : 0, $urandom_range(3
                     ) == 0 ? 36'(ucs_trace_rand_vec()) : '0);
        end else if (pick < 30) begin
          command((1 << UCS_TRC_CMD_CAP_START) | ($urandom_range(4) == 0 ? 4 : 0));
        end else if (pick < 36) begin
          command(1 << (coin() ? UCS_TRC_CMD_CAP_STOP : UCS_TRC_CMD_CAP_TRIG));
        end else if (pick < 46) begin
          command(1 << UCS_TRC_CMD_RPL_START);
        end else if (pick < 50) begin
          command(1 << UCS_TRC_CMD_RPL_STOP);
        end else if (pick < 56) begin
          random_mem_load();
        end else if (pick < 64) begin
          rd(UCS_TRC_STATE, value);
          if (!value[UCS_TRC_STATE_CAP_BUSY]) read_capture(words);
        end else if (pick < 76) begin
          bit [11:0] addr = 12'($urandom_range(32'h0D0) & 32'hFFC);
          bit [11:0] results[$] = '{
              UCS_TRC_STATUS,
              UCS_TRC_STATE,
              UCS_TRC_CMP_VECTORS,
              UCS_TRC_CMP_MISMATCHES,
              UCS_TRC_CMP_FIRST_IDX,
              UCS_TRC_CMP_FIRST_EXP0,
              UCS_TRC_CMP_FIRST_ACT0,
              UCS_TRC_CAP_START,
              UCS_TRC_CAP_COUNT,
              UCS_TRC_CAP_TRIG_IDX
          };
          // MEM_DATAn reads are stray accesses: refused while the selected memory is owned
          if (addr > UCS_TRC_MEM_DATA2) addr = UCS_TRC_STATUS;
          // half of the time every result register, so that a count that moves is seen
          if (coin()) foreach (results[k]) rd(results[k], value);
          else rd(addr, value);
        end else if (pick < 82) begin
          wr(UCS_TRC_STATUS, $urandom());
          wr(UCS_TRC_IRQ_EN, $urandom());
        end else if (pick < 86) begin
          wr(coin() ? UCS_TRC_CMP_VECTORS : UCS_TRC_CMP_MISMATCHES, 0);
        end else if (pick < 92) begin
          tap.emu_on = $urandom_range(3) != 0;
          tap.emu_delay = $urandom_range(15);
          tap.emu_flip_percent = $urandom_range(3) == 0 ? 5 : 0;
        end else if (pick < 94) begin
          do_reset(1 + $urandom_range(3));
        end else begin
          idle($urandom_range(40));
        end
      end
      // wind down: stop both engines, wait for idle
      command((1 << UCS_TRC_CMD_CAP_STOP) | (1 << UCS_TRC_CMD_RPL_STOP));
      wait_state_clear(UCS_TRC_STATE_CAP_BUSY, "CAP_MEM_BUSY");
      wait_state_clear(UCS_TRC_STATE_RPL_BUSY, "RPL_BUSY");
      read_capture(words);
    endtask

    // ------------------------------------------------------------ cover targets
    function string target_missed();
      int fewest_delay = model.cov_delay[0];
      foreach (model.cov_delay[k])
      if (model.cov_delay[k] < fewest_delay) fewest_delay = model.cov_delay[k];
      case (test_name)
        "regs":
        if (model.cov_pslverr < 20 || model.cov_err_len == 0 || model.cov_err_zero_cap == 0)
          return "no refused access or no error status";
        "trig_immediate":
        if (model.cov_trig_kind[UCS_TRC_KIND_IMMEDIATE] < 4 || model.cov_end_full == 0 ||
            model.cov_end_post < 3)
          return "immediate triggers, post-trigger ends or the full end missing";
        "trig_frame":
        if (model.cov_trig_kind[UCS_TRC_KIND_FRAME] < 4) return "fewer than four frame triggers";
        "trig_pattern":
        if (model.cov_trig_kind[UCS_TRC_KIND_PATTERN] < 3)
          return "fewer than three pattern triggers";
        "trig_soft":
        if (model.cov_trig_soft < 2 || model.cov_trig_with_start == 0 ||
            model.cov_stop_over_trigger == 0)
          return "a software trigger later, with the start, or under a stop is missing";
        "pre_depth":
        if (model.cov_pre_zero == 0 || model.cov_pre_one == 0 || model.cov_pre_mid == 0 ||
            model.cov_pre_full == 0 || model.cov_pre_partial == 0)
          return "a pre-trigger depth case is missing";
        "post_len":
        if (model.cov_end_post_one == 0 || model.cov_end_post < 3 || model.cov_end_full < 2 ||
            model.cov_end_stop_armed == 0 || model.cov_end_stop_post == 0 ||
            model.cov_post_zero == 0 || model.cov_end_post_exact_fill == 0)
          return "a post-trigger end case is missing";
        "saturation":
        if (model.cov_saturated < ((run_max <= 4096) ? 2 : 1) || model.cov_saturated_same == 0 ||
            model.cov_rpl_sat_entries < ((run_max <= 4096) ? 2 : 1))
          return "no saturated entry in capture or replay";
        "runs_of_one":
        if (model.cov_cap_run_of_ones < cap_depth - 1 || model.cov_rpl_run_of_ones < rpl_depth)
          return "runs of one back to back not seen over the whole memory";
        "replay_loops":
        if (model.cov_rpl_once == 0 || model.cov_rpl_loops == 0 || model.cov_rpl_cont_stop < 3 ||
            model.cov_err_len < 2 || model.cov_err_zero_rpl < 2)
          return "a loop mode or a length error is missing";
        "replay_runs":
        if (model.cov_rpl_loops < 2 || model.cov_rpl_run_of_ones < 2)
          return "looped replay of mixed runs missing";
        "compare":
        if (fewest_delay == 0 || model.cov_mismatch == 0 || model.cov_masked_diff == 0 ||
            model.cov_record_reload == 0 || model.cov_skip == 0 ||
            model.cov_clear_collision == 0 || model.cov_record_at_clear == 0)
          return "a compare case is missing";
        "compare_tail": if (model.cov_compared == 0) return "nothing compared";
        "mem_refused":
        if (model.cov_mem_refused_state[0] == 0 || model.cov_mem_refused_state[1] == 0 ||
            model.cov_mem_refused_state[3] == 0 || model.cov_mem_refused_state[4] == 0 ||
            model.cov_mem_refused_write < 8 || model.cov_mem_refused_in_row < 8 ||
            model.cov_mem_refused_last[0] == 0 || model.cov_mem_refused_last[1] == 0 ||
            model.cov_mem_served_first[0] == 0 || model.cov_mem_served_first[1] == 0 ||
            model.cov_mem_served_other < 2)
          return "a refused access in an engine state, in a row, or at an ownership edge missing";
        "saturate":
        if (model.cov_counter_deposit[UCS_TRC_COUNTER_VECTORS] < 2 ||
            model.cov_counter_deposit[UCS_TRC_COUNTER_MISMATCHES] < 2 ||
            model.cov_counter_deposit[UCS_TRC_COUNTER_STREAM_IDX] == 0 ||
            model.cov_counter_held[UCS_TRC_COUNTER_VECTORS] == 0 ||
            model.cov_counter_held[UCS_TRC_COUNTER_MISMATCHES] == 0 ||
            model.cov_counter_held[UCS_TRC_COUNTER_STREAM_IDX] == 0 || model.cov_clear_collision == 0)
          return "a counter was not deposited, not held at its limit or not cleared in a run";
        "replay_full":
        if (model.cov_rpl_loops == 0 || model.cov_rpl_cont_stop == 0 || model.cov_err_len == 0 ||
            model.cov_record_load == 0)
          return "full-memory replay, its loop, its stop or the refused length missing";
        "mem_access":
        if (model.cov_mem_refused_cap < 2 || model.cov_mem_refused_rpl < 2 ||
            model.cov_mem_refused_write == 0 || model.cov_mem_read_idle == 0)
          return "no refused memory access, or no idle read";
        "misuse":
        if (model.cov_err_busy_cap < 2 || model.cov_err_busy_rpl < 2 || model.cov_err_len == 0 ||
            model.cov_err_zero_rpl == 0 || model.cov_err_zero_cap == 0 || model.cov_pslverr < 6)
          return "a misuse case is missing";
        "loop_capture": if (model.cov_loop_capture < 2) return "no loop capture";
        "reset_mid":
        if (model.cov_reset_cap_running < 3 || model.cov_reset_rpl_running < 2)
          return "reset not seen during a capture and a replay";
        "rand_init": if (model.cov_compared == 0) return "nothing compared after the random start";
        "reset_pulse_setup", "reset_pulse_access":
        if (pulses_landed != UCS_TRC_TB_PULSES || model.cov_reset_pulses != UCS_TRC_TB_PULSES ||
            pulses_err_set == 0)
          return $sformatf(
              "%0d of %0d reset pulses landed between their edges (%0d seen by the model)",
              pulses_landed,
              UCS_TRC_TB_PULSES,
              model.cov_reset_pulses
          );
        "text_replay":
        if (model.cov_end_post + model.cov_end_full == 0) return "no capture in the text test";
        "random":
        if (model.cov_compared == 0 || model.cov_end_post + model.cov_end_stop_armed +
                model.cov_end_stop_post + model.cov_end_full == 0)
          return "the random session compared nothing or ended no capture";
        default: return "no target defined for this test";
      endcase
      return "";
    endfunction
    task run();
      case (test_name)
        "regs": test_regs();
        "trig_immediate": test_trig_immediate();
        "trig_frame": test_trig_frame();
        "trig_pattern": test_trig_pattern();
        "trig_soft": test_trig_soft();
        "pre_depth": test_pre_depth();
        "post_len": test_post_len();
        "saturation": test_saturation();
        "runs_of_one": test_runs_of_one();
        "replay_loops": test_replay_loops();
        "replay_runs": test_replay_runs();
        "compare": test_compare();
        "compare_tail": test_compare_tail();
        "saturate": test_saturate();
        "mem_refused": test_mem_refused();
        "replay_full": test_replay_full();
        "mem_access": test_mem_access();
        "misuse": test_misuse();
        "loop_capture": test_loop_capture();
        "reset_mid": test_reset_mid();
        "rand_init": test_rand_init();
        "reset_pulse_setup": test_reset_pulse(1'b0);
        "reset_pulse_access": test_reset_pulse(1'b1);
        "text_replay": test_text_replay();
        "random": begin
          int operations;
          if (!$value$plusargs("ops=%d", operations)) operations = 600;
          test_random(operations);
        end
        default: fail("unknown test name");
      endcase
    endtask
  endclass
  // verilator lint_on UNUSEDSIGNAL

endpackage
// verilator lint_on DECLFILENAME
