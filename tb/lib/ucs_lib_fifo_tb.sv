// Self-checking bench of ucs_lib_async_fifo: two free-running clocks of programmable period and
// phase; a cycle model of the specification's per-edge behaviour predicts wr_full, rd_empty and
// rd_data at every edge, a queue scores every word read; directed latencies, throughput, resets
// in operation, random traffic on fixed seeds and cover counts that fail a run when missed.
// Clock periods, phases and waits are run-time values (plusargs and seeded draws).
// verilator lint_off ZERODLY
// Bench state (counts, stimulus registers) starts at its declared value and is updated at once
// inside the edge processes; the model applies the resets asynchronously, as the design does,
// and its bookkeeping also samples them.
// verilator lint_off PROCASSINIT
// verilator lint_off BLKSEQ
// verilator lint_off SYNCASYNCNET
module ucs_lib_fifo_tb #(
    parameter int WIDTH       = 9,
    parameter int DEPTH       = 8,
    parameter int SYNC_STAGES = 2
);
  localparam int AddrW = $clog2(DEPTH);
  localparam int PtrW = AddrW + 1;
  localparam int PtrMod = 2 * DEPTH;
  localparam int DefaultWrPeriod = 10000;  // 100 MHz line clock, in time units of 1 ps
  localparam int DefaultRdPeriod = 2000;  // 500 MHz switch clock
  localparam int MaxPrinted = 10;
  localparam int DefaultWords = 3000;
  localparam int StallLimit = 2000;  // edges of the slower clock without a word moving
  localparam int LatencyTrials = 40;

  // ---------------------------------------------------------------- clocks and pins
  int wr_period = DefaultWrPeriod;
  int rd_period = DefaultRdPeriod;
  int wr_phase;
  int rd_phase;
  int slow_period;  // the longer of the two periods
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_want = 1'b0;
  logic rd_want = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  wire wr_full;
  wire rd_empty;
  wire [WIDTH-1:0] rd_data;
  // The user qualifies its enables with the flags, combinationally (no reaction lag).
  // Raw enables (the overdrive test) leave them unqualified: the cell must ignore a write while
  // full and a read while empty.
  bit raw_enables = 1'b0;
  wire wr_en = wr_want && (raw_enables || !wr_full);
  wire rd_en = rd_want && (raw_enables || !rd_empty);

  ucs_lib_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_data),
      .rd_empty(rd_empty)
  );

  bit clocks_go = 1'b0;  // set once the periods and phases are read
  initial begin
    wait (clocks_go);
    #(wr_phase);
    forever begin
      #(wr_period - wr_period / 2) wr_clk = 1'b1;
      #(wr_period / 2) wr_clk = 1'b0;
    end
  end
  initial begin
    wait (clocks_go);
    #(rd_phase);
    forever begin
      #(rd_period - rd_period / 2) rd_clk = 1'b1;
      #(rd_period / 2) rd_clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------- random numbers
  // xorshift32, one state per process, so a seed fixes every draw whatever the scheduling.
  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction
  // Read and written through next_rand's reference argument.
  // verilator lint_off UNUSEDSIGNAL
  int unsigned wr_rng, rd_rng, main_rng;
  // verilator lint_on UNUSEDSIGNAL
  function automatic int unsigned main_range(int unsigned low, int unsigned high);
    return low + next_rand(main_rng) % (high - low + 1);
  endfunction

  // ---------------------------------------------------------------- failure reporting
  string test_name = "";
  int errors = 0;
  string first_error = "";
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR t=%0t: %s", $time, what);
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

  function automatic [PtrW-1:0] gray(input [PtrW-1:0] bin_value);
    return bin_value ^ (bin_value >> 1);
  endfunction
  function automatic [PtrW-1:0] ungray(input [PtrW-1:0] gray_value);
    logic [PtrW-1:0] bin_value;
    bin_value[PtrW-1] = gray_value[PtrW-1];
    for (int k = PtrW - 2; k >= 0; k--) bin_value[k] = bin_value[k+1] ^ gray_value[k];
    return bin_value;
  endfunction
  function automatic int popcount(input [PtrW-1:0] value);
    int count = 0;
    for (int k = 0; k < PtrW; k++) count += int'(value[k]);
    return count;
  endfunction

  // ---------------------------------------------------------------- cycle model
  // The specification's behaviour at each edge, section "Behaviour at each edge"; every state
  // variable is updated with non-blocking assignments like a flop, so that at coincident
  // edges each side sees the other's value from before the edge, as the design does.
  logic [WIDTH-1:0] m_mem[DEPTH];
  logic [PtrW-1:0] m_wr_ptr, m_wr_gray, m_rd_ptr, m_rd_gray;
  logic [PtrW-1:0] m_rd_sync[SYNC_STAGES];  // read pointer's Gray code, write side
  logic [PtrW-1:0] m_wr_sync[SYNC_STAGES];  // write pointer's Gray code, read side
  logic m_wr_full, m_rd_empty;
  logic [WIDTH-1:0] m_rd_data;
  logic [WIDTH-1:0] words[$];  // every word accepted and not yet read, in order
  // Cleared while one side runs against the other side's reset (outside the specification's
  // supported use); set again once both resets have been low together.
  bit checks_live = 1'b1;

  // Counts for throughput, coverage and the stall watchdog.
  longint wr_edges = 0, rd_edges = 0, wr_words = 0, rd_words = 0, wr_waits = 0, rd_waits = 0;
  longint words_checked = 0;
  int cov_full = 0, cov_empty_after_full = 0, cov_wr_wrap = 0, cov_rd_wrap = 0;
  int cov_simultaneous = 0, cov_resets_both = 0, cov_resets_wr = 0, cov_resets_rd = 0;
  int cov_full_in_rd_reset = 0;
  bit seen_full_since_empty = 1'b0;
  longint rd_waits_after_start = 0;  // reader waits after its first read, in the window
  bit reader_started = 1'b0;
  bit throughput_done = 1'b0;
  longint rd_words_in_reset_window = 0;  // words read while the writer is in reset
  longint last_wr_accept_time = -1;

  always @(posedge wr_clk or negedge wr_rst_n) begin : write_model
    logic [PtrW-1:0] ptr_next;
    logic [PtrW-1:0] seen_held;
    logic write_now;
    if (!wr_rst_n) begin
      m_wr_ptr  <= '0;
      m_wr_gray <= '0;
      m_wr_full <= 1'b0;
      for (int k = 0; k < SYNC_STAGES; k++) m_rd_sync[k] <= '0;
    end else begin
      wr_edges++;
      if (checks_live) begin
        if (wr_full !== m_wr_full)
          fail($sformatf("wr_full %b, model %b (write pointer %0d)", wr_full, m_wr_full, m_wr_ptr));
        if (!wr_full && words.size() >= DEPTH)
          fail($sformatf("wr_full low with %0d words held", words.size()));
        if (dut.lib_fifo_wr_bin_q !== m_wr_ptr)
          fail($sformatf("write pointer %0d, model %0d", dut.lib_fifo_wr_bin_q, m_wr_ptr));
      end
      write_now = wr_en && !m_wr_full;
      if (wr_want && wr_full) wr_waits++;
      ptr_next = m_wr_ptr + PtrW'(write_now);
      if (write_now) begin
        m_mem[m_wr_ptr[AddrW-1:0]] <= wr_data;
        if (checks_live) words.push_back(wr_data);
        wr_words++;
        last_wr_accept_time = $time;
        if (m_wr_ptr == PtrW'(PtrMod - 1)) cov_wr_wrap++;
      end
      m_wr_ptr  <= ptr_next;
      m_wr_gray <= gray(ptr_next);
      // Words held as the writer sees them, modulo 2 * DEPTH.
      seen_held = ptr_next - ungray(m_rd_sync[SYNC_STAGES-1]);
      m_wr_full <= (seen_held == PtrW'(DEPTH));
      if (!m_wr_full && (seen_held == PtrW'(DEPTH))) begin
        cov_full++;
        seen_full_since_empty = 1'b1;
        if (!rd_rst_n) cov_full_in_rd_reset++;
      end
      m_rd_sync[0] <= m_rd_gray;
      for (int k = 1; k < SYNC_STAGES; k++) m_rd_sync[k] <= m_rd_sync[k-1];
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin : read_model
    logic [PtrW-1:0] ptr_next;
    logic read_now;
    logic avail;
    if (!rd_rst_n) begin
      m_rd_ptr   <= '0;
      m_rd_gray  <= '0;
      m_rd_empty <= 1'b1;
      for (int k = 0; k < SYNC_STAGES; k++) m_wr_sync[k] <= '0;
    end else begin
      rd_edges++;
      if (checks_live) begin
        if (rd_empty !== m_rd_empty)
          fail($sformatf("rd_empty %b, model %b (read pointer %0d)", rd_empty, m_rd_empty, m_rd_ptr
               ));
        if (!rd_empty && words.size() == 0) fail("rd_empty low with no word held");
        if (!m_rd_empty && rd_data !== m_rd_data)
          fail($sformatf("rd_data %h, model %h (read pointer %0d)", rd_data, m_rd_data, m_rd_ptr));
        if (dut.lib_fifo_rd_bin_q !== m_rd_ptr)
          fail($sformatf("read pointer %0d, model %0d", dut.lib_fifo_rd_bin_q, m_rd_ptr));
      end
      read_now = rd_en && !m_rd_empty;
      if (rd_want && rd_empty) rd_waits++;
      if (read_now) begin
        rd_words++;
        if (checks_live) begin
          if (words.size() == 0) fail("a word was read that was never written");
          else begin
            if (rd_data !== words[0])
              fail($sformatf("word %0d read as %h, written as %h", words_checked, rd_data, words[0]
                   ));
            void'(words.pop_front());
            words_checked++;
          end
        end
        if (last_wr_accept_time >= 0 && ($time - last_wr_accept_time) <= longint'(slow_period))
          cov_simultaneous++;
        if (m_rd_ptr == PtrW'(PtrMod - 1)) cov_rd_wrap++;
      end
      ptr_next = m_rd_ptr + PtrW'(read_now);
      avail = (gray(ptr_next) != m_wr_sync[SYNC_STAGES-1]);
      m_rd_ptr   <= ptr_next;
      m_rd_gray  <= gray(ptr_next);
      m_rd_empty <= !avail;
      if (avail && (read_now || m_rd_empty)) m_rd_data <= m_mem[ptr_next[AddrW-1:0]];
      if (!avail && !m_rd_empty && seen_full_since_empty) begin
        cov_empty_after_full++;
        seen_full_since_empty = 1'b0;
      end
      m_wr_sync[0] <= m_wr_gray;
      for (int k = 1; k < SYNC_STAGES; k++) m_wr_sync[k] <= m_wr_sync[k-1];
    end
  end


  // Gray pointers step one bit per edge of their own clock (section 3, consequences).
  logic [PtrW-1:0] wr_gray_before, rd_gray_before;
  always @(posedge wr_clk) begin
    wr_gray_before <= dut.lib_fifo_wr_gray_q;
    if (wr_rst_n && popcount(dut.lib_fifo_wr_gray_q ^ wr_gray_before) > 1)
      fail($sformatf("write Gray pointer stepped %b -> %b", wr_gray_before, dut.lib_fifo_wr_gray_q
           ));
  end
  always @(posedge rd_clk) begin
    rd_gray_before <= dut.lib_fifo_rd_gray_q;
    if (rd_rst_n && popcount(dut.lib_fifo_rd_gray_q ^ rd_gray_before) > 1)
      fail($sformatf("read Gray pointer stepped %b -> %b", rd_gray_before, dut.lib_fifo_rd_gray_q));
  end

  // ---------------------------------------------------------------- stimulus
  int wr_pct = 0;  // chance in percent that the writer wants to write at an edge
  int rd_pct = 0;
  // A user that reacts late: it wants only once its flag has been low at the last wr_lag
  // (rd_lag) edges, so a falling flag is answered that many edges later; 0 reacts at once.
  int wr_lag = 0;
  int rd_lag = 0;
  int wr_room_run = 0;  // consecutive write edges with wr_full low, this one included
  int rd_word_run = 0;
  always @(posedge wr_clk) begin
    wr_room_run = wr_full ? 0 : wr_room_run + 1;
    wr_want <= ((next_rand(wr_rng) % 100) < wr_pct) && (wr_room_run >= wr_lag);
    wr_data <= WIDTH'(next_rand(wr_rng));
  end
  always @(posedge rd_clk) begin
    rd_word_run = rd_empty ? 0 : rd_word_run + 1;
    rd_want <= ((next_rand(rd_rng) % 100) < rd_pct) && (rd_word_run >= rd_lag);
  end

  // ---------------------------------------------------------------- watchdogs
  longint edge_budget = 4000000;
  longint moved_before = 0;
  initial begin
    wait (clocks_go);
    forever begin
      repeat (StallLimit) #(slow_period);
      if (wr_edges + rd_edges > edge_budget)
        finish_test(
            1'b0, $sformatf(
            "cycle watchdog: %0d edges over a budget of %0d", wr_edges + rd_edges, edge_budget));
      if ((wr_pct > 0 || rd_pct > 0) && wr_words + rd_words == moved_before && wr_rst_n && rd_rst_n)
        finish_test(1'b0, $sformatf("cycle watchdog: no word moved in %0d slow edges", StallLimit));
      moved_before = wr_words + rd_words;
    end
  end

  // ---------------------------------------------------------------- helpers
  task automatic wr_edges_wait(int count);
    repeat (count) @(posedge wr_clk);
  endtask
  task automatic rd_edges_wait(int count);
    repeat (count) @(posedge rd_clk);
  endtask
  // Waits a random time below one period, so that asynchronous reset edges fall anywhere.
  task automatic random_delay();
    #(main_range(1, slow_period - 1));
  endtask
  // Releases are synchronous: at an edge of the side's own clock, seen from the next edge on.
  task automatic release_wr();
    @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask
  task automatic release_rd();
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask
  task automatic both_into_reset();
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    words.delete();
    checks_live = 1'b1;
  endtask
  task automatic release_both_random_order();
    fork
      begin
        wr_edges_wait(main_range(1, 6));
        release_wr();
      end
      begin
        rd_edges_wait(main_range(1, 6));
        release_rd();
      end
    join
  endtask
  // Stops both sides' traffic and lets every word out.
  task automatic drain();
    wr_pct = 0;
    rd_pct = 100;  // the reader takes every word left
    wr_edges_wait(SYNC_STAGES + 3);
    rd_edges_wait(2 * (SYNC_STAGES + 3));
    while (words.size() != 0) rd_edges_wait(1);
    rd_edges_wait(SYNC_STAGES + 3);
    if (!rd_empty) fail("rd_empty low after every word was read");
  endtask
  task automatic traffic(int edges_slow);
    repeat (edges_slow) #(slow_period);
  endtask

  // ---------------------------------------------------------------- tests
  // Random enables in phases that fill, drain and stream.
  task automatic test_random(int word_goal);
    int rates[6] = '{0, 10, 40, 70, 95, 100};
    while (words_checked < longint'(word_goal)) begin
      wr_pct = rates[main_range(0, 5)];
      rd_pct = rates[main_range(0, 5)];
      if (wr_pct == 0 && rd_pct == 0) wr_pct = 100;
      traffic(main_range(DEPTH, 8 * DEPTH));
    end
    drain();
  endtask

  // Write into an empty FIFO: rd_empty is first sampled low at the read edge R1 + S + 1; read of
  // a full FIFO: wr_full is first sampled low at W1 + S + 1 (section 3, "Timing"; the cycle
  // model checks the flags at W + 1 and R + 1 at every edge). Enables are set between edges.
  task automatic test_latency();
    realtime event_time;
    int edge_count;
    for (int trial = 0; trial < LatencyTrials; trial++) begin
      // One word into an empty FIFO, written at the edge W.
      wr_pct = 0;
      rd_pct = 0;
      wr_edges_wait(int'(main_range(1, 4)));
      @(negedge wr_clk) wr_pct = 100;
      @(negedge wr_clk) wr_pct = 0;
      @(posedge wr_clk);
      event_time = $realtime;
      if (!rd_empty) fail("rd_empty low before the first word");
      edge_count = 0;
      do begin
        @(posedge rd_clk);
        if ($realtime > event_time) edge_count++;
      end while (edge_count == 0 || rd_empty);
      if (edge_count != SYNC_STAGES + 2)
        fail($sformatf(
             "write into an empty FIFO seen at read edge %0d after it, specified %0d",
             edge_count,
             SYNC_STAGES + 2
             ));
      // Fill it with the reader idle: exactly DEPTH words go in.
      @(negedge wr_clk) wr_pct = 100;
      do @(posedge wr_clk); while (!wr_full);
      @(negedge wr_clk) wr_pct = 0;
      if (words.size() != DEPTH)
        fail($sformatf("%0d words held when wr_full rose, DEPTH %0d", words.size(), DEPTH));
      // Free one slot with a read at the edge R.
      rd_edges_wait(SYNC_STAGES + 3);
      @(negedge rd_clk) rd_pct = 100;
      @(negedge rd_clk) rd_pct = 0;
      @(posedge rd_clk);
      event_time = $realtime;
      edge_count = 0;
      do begin
        @(posedge wr_clk);
        if ($realtime > event_time) edge_count++;
      end while (edge_count == 0 || wr_full);
      if (edge_count != SYNC_STAGES + 2)
        fail($sformatf(
             "read of a full FIFO seen at write edge %0d after it, specified %0d",
             edge_count,
             SYNC_STAGES + 2
             ));
      drain();
      // A fresh phase between the edges of the two clocks for the next trial.
      #(main_range(1, slow_period));
    end
  endtask

  // Writer and reader both want every edge; the slower side must never wait once it can move
  // (section 3, "Throughput and minimum depth", ideal simulation); the faster side may react
  // lag edges late (+lag, the formula's L).
  task automatic test_throughput(int word_goal, int lag);
    real ratio;
    longint edges_start, words_start, edges_window, words_window;
    bit slow_writer = (wr_period >= rd_period);
    bit slow_reader = (rd_period >= wr_period);
    string tag;
    ratio = slow_writer ? real'(rd_period) / real'(wr_period) : real'(wr_period) / real'(rd_period);
    if ((SYNC_STAGES + 2 + lag) * ratio > real'(DEPTH - 1 - SYNC_STAGES))
      finish_test(1'b0, $sformatf(
                  "DEPTH %0d is below the specified minimum for the ratio %f and a lag of %0d",
                  DEPTH,
                  ratio,
                  lag
                  ));
    // The lag is the faster side's; at equal periods both sides are the slower one.
    if (wr_period < rd_period) wr_lag = lag;
    if (rd_period < wr_period) rd_lag = lag;
    if (lag != 0 && wr_period == rd_period) finish_test(1'b0, "a reaction lag needs a faster side");
    wr_pct = 100;
    rd_pct = 100;
    wait (rd_words > 0);
    @(posedge rd_clk);
    edges_start = slow_writer ? wr_edges : rd_edges;
    words_start = slow_writer ? wr_words : rd_words;
    wait (words_checked > longint'(word_goal));
    edges_window = (slow_writer ? wr_edges : rd_edges) - edges_start;
    words_window = (slow_writer ? wr_words : rd_words) - words_start;
    tag = $sformatf("wr%0d_rd%0d_d%0d_s%0d_l%0d", wr_period, rd_period, DEPTH, SYNC_STAGES, lag);
    $display("METRIC lib_fifo %s %s ratio_permille=%0d", test_name, tag, int'(ratio * 1000.0));
    $display("METRIC lib_fifo %s %s slow_side_edges=%0d", test_name, tag, edges_window);
    $display("METRIC lib_fifo %s %s slow_side_words=%0d", test_name, tag, words_window);
    // Words per thousand edges of the slower clock over the window (an edge in flight at
    // either end of the window makes this 999 at worst).
    $display("METRIC lib_fifo %s %s words_per_kedge_slow=%0d", test_name, tag,
             (words_window * 1000) / edges_window);
    if (slow_writer) $display("METRIC lib_fifo %s %s writer_waits=%0d", test_name, tag, wr_waits);
    if (slow_reader)
      $display(
          "METRIC lib_fifo %s %s reader_waits_after_first=%0d", test_name, tag, rd_waits_after_start
      );
    if (slow_writer && wr_waits != 0)
      fail($sformatf("slow writer saw wr_full at %0d edges", wr_waits));
    if (slow_reader && rd_waits_after_start != 0)
      fail($sformatf(
           "slow reader saw rd_empty at %0d edges after its first read", rd_waits_after_start));
    if (words_window < edges_window - 1)
      fail($sformatf("slow side moved %0d words in %0d edges", words_window, edges_window));
    throughput_done = 1'b1;
    drain();
  endtask
  always @(posedge rd_clk) begin
    if (reader_started && !throughput_done && rd_want && rd_empty && rd_rst_n)
      rd_waits_after_start++;
    if (rd_en && rd_rst_n) reader_started <= 1'b1;
  end

  // Both resets asserted together mid-stream, at a random instant, released in random order.
  task automatic test_reset_both(int rounds);
    for (int round = 0; round < rounds; round++) begin
      wr_pct = main_range(30, 100);
      rd_pct = main_range(30, 100);
      traffic(main_range(DEPTH, 6 * DEPTH));
      random_delay();
      both_into_reset();
      cov_resets_both++;
      // The reset is asynchronous: the flags take their reset values before any edge.
      #1;
      if (wr_full !== 1'b0 || rd_empty !== 1'b1)
        fail(
            $sformatf(
            "wr_full %b, rd_empty %b one time unit into reset, specified 0 and 1", wr_full, rd_empty
            ));
      if (main_range(0, 1) == 1) random_delay();
      release_both_random_order();
    end
    drain();
  endtask

  // Both asserted together; one side held in reset for a long time while the other runs: a
  // writer fills the FIFO up to DEPTH words, a reader sees it empty (section 3, "Reset").
  task automatic test_reset_held(bit hold_reader);
    for (int round = 0; round < 4; round++) begin
      wr_pct = 70;
      rd_pct = 70;
      traffic(main_range(DEPTH, 4 * DEPTH));
      random_delay();
      both_into_reset();
      if (hold_reader) begin
        cov_resets_rd++;
        wr_edges_wait(main_range(1, 4));
        release_wr();
        wr_pct = 100;
        wr_edges_wait(DEPTH + 4 * SYNC_STAGES + 8);
        if (words.size() != DEPTH || !wr_full)
          fail($sformatf(
               "writer with the reader in reset holds %0d words, wr_full %b, expected %0d and 1",
               words.size(),
               wr_full,
               DEPTH
               ));
        rd_edges_wait(main_range(1, 40));
        release_rd();
      end else begin
        cov_resets_wr++;
        rd_edges_wait(main_range(1, 4));
        release_rd();
        rd_pct = 100;
        wr_pct = 100;
        rd_edges_wait(4 * SYNC_STAGES + 20);
        if (!rd_empty || rd_words_in_reset_window != 0)
          fail("reader saw a word with the writer in reset");
        wr_edges_wait(main_range(1, 10));
        release_wr();
      end
    end
    drain();
  endtask
  always @(posedge rd_clk) if (rd_rst_n && !wr_rst_n && rd_en) rd_words_in_reset_window++;

  // One side asserted first while the other runs, the other joining later so that the low
  // intervals overlap. The running side is outside the supported use until the second
  // assertion, so checks pause; after both releases the model and the design must agree again.
  task automatic test_reset_staggered(bit writer_first);
    for (int round = 0; round < 4; round++) begin
      wr_pct = 70;
      rd_pct = 70;
      traffic(main_range(DEPTH, 4 * DEPTH));
      random_delay();
      checks_live = 1'b0;
      if (writer_first) begin
        wr_rst_n = 1'b0;
        cov_resets_wr++;
        rd_edges_wait(main_range(1, 8));
        random_delay();
        rd_rst_n = 1'b0;
      end else begin
        rd_rst_n = 1'b0;
        cov_resets_rd++;
        wr_edges_wait(main_range(1, 8));
        random_delay();
        wr_rst_n = 1'b0;
      end
      both_into_reset();
      release_both_random_order();
    end
    drain();
  endtask

  // Enables driven without regard to the flags: writes while full and reads while empty are
  // ignored and corrupt nothing (section 3, ports). The bound checker reports them as user
  // errors, so its assertions are switched off for this test; the model checks every edge.
  int cov_write_while_full = 0, cov_read_while_empty = 0;
  always @(posedge wr_clk) if (raw_enables && wr_rst_n && wr_en && wr_full) cov_write_while_full++;
  always @(posedge rd_clk) if (raw_enables && rd_rst_n && rd_en && rd_empty) cov_read_while_empty++;
  task automatic test_overdrive(int word_goal);
    $assertoff(0, dut);
    raw_enables = 1'b1;
    test_random(word_goal);
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    static int seed = 1;
    static int word_goal = DefaultWords;
    static int lag = 0;
    int wr_phase_arg, rd_phase_arg;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("words=%d", word_goal));
    void'($value$plusargs("lag=%d", lag));
    void'($value$plusargs("wr_period=%d", wr_period));
    void'($value$plusargs("rd_period=%d", rd_period));
    main_rng = 32'h9E37_79B9 ^ seed;
    if (main_rng == 0) main_rng = 1;
    wr_rng = main_rng ^ 32'h1234_5678;
    rd_rng = main_rng ^ 32'h0BAD_F00D;
    void'(next_rand(main_rng));
    // Random phase of each clock unless given.
    wr_phase_arg = int'(main_range(0, wr_period - 1));
    rd_phase_arg = int'(main_range(0, rd_period - 1));
    void'($value$plusargs("wr_phase=%d", wr_phase_arg));
    void'($value$plusargs("rd_phase=%d", rd_phase_arg));
    slow_period = (wr_period > rd_period) ? wr_period : rd_period;
    wr_phase = wr_phase_arg;
    rd_phase = rd_phase_arg;
    clocks_go = 1'b1;
    $display(
        "lib_fifo bench: WIDTH %0d DEPTH %0d SYNC_STAGES %0d, write period %0d phase %0d, read period %0d phase %0d, seed %0d",
        WIDTH, DEPTH, SYNC_STAGES, wr_period, wr_phase, rd_period, rd_phase, seed);
    // Both resets from time zero; random power-up state elsewhere.
    both_into_reset();
    #(main_range(1, 3 * slow_period));
    release_both_random_order();
    case (test_name)
      "random": test_random(word_goal);
      "latency": test_latency();
      "throughput": test_throughput(word_goal, lag);
      "reset_both": test_reset_both(8);
      "reset_rd_held": test_reset_held(1'b1);
      "reset_wr_held": test_reset_held(1'b0);
      "reset_wr_first": test_reset_staggered(1'b1);
      "reset_rd_first": test_reset_staggered(1'b0);
      "overdrive": test_overdrive(word_goal);
      default: finish_test(1'b0, $sformatf("unknown test '%s'", test_name));
    endcase
    check_covers();
    $display("lib_fifo: %0d words written, %0d read, %0d checked against the queue", wr_words,
             rd_words, words_checked);
    $display("METRIC lib_fifo %s words_checked=%0d", test_name, words_checked);
    if (words_checked == 0) fail("no word was checked");
    finish_test(1'b1, "");
  end

  // Cover counts each test must reach, printed and required.
  task automatic need(string what, int count);
    $display("cover %s: %0d", what, count);
    if (count == 0) fail($sformatf("cover point not reached: %s", what));
  endtask
  task automatic check_covers();
    case (test_name)
      "random": begin
        need("full", cov_full);
        need("empty after full", cov_empty_after_full);
        need("write pointer wrap", cov_wr_wrap);
        need("read pointer wrap", cov_rd_wrap);
        need("read while writing", cov_simultaneous);
      end
      "latency": begin
        need("full", cov_full);
        need("empty after full", cov_empty_after_full);
        need("write pointer wrap", cov_wr_wrap);
      end
      "throughput": begin
        need("write pointer wrap", cov_wr_wrap);
        need("read pointer wrap", cov_rd_wrap);
        need("read while writing", cov_simultaneous);
      end
      "reset_both": need("both resets in operation", cov_resets_both);
      "reset_rd_held": begin
        need("reader held in reset", cov_resets_rd);
        need("full while the reader is in reset", cov_full_in_rd_reset);
      end
      "reset_wr_held": need("writer held in reset", cov_resets_wr);
      "reset_wr_first": need("writer reset first", cov_resets_wr);
      "reset_rd_first": need("reader reset first", cov_resets_rd);
      "overdrive": begin
        need("full", cov_full);
        need("write while full", cov_write_while_full);
        need("read while empty", cov_read_while_empty);
        need("write pointer wrap", cov_wr_wrap);
      end
      default: ;
    endcase
  endtask
endmodule
