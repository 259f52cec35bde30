// Testbench of the 16x16 fabric: sixteen input port drivers, sixteen output ack drivers, the
// composed element model as scoreboard on every pin and edge, and the end-to-end cell checker.

module ucs_fabric_tb;
  import ucs_model_pkg::*;
  import ucs_fabric_e2e_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int PORTS = 16;
  // The routing byte is placed relative to the front elements' delayed frame start
  localparam int FRONT_FS_DELAY = 5;
  // Edges after the closing frame start: the last closed frame's outputs run to te+6
  localparam int TAIL_EDGES = 24;
  // Cycle watchdog: a frame must complete at least this often, and the run must end
  localparam int WATCHDOG_IDLE_EDGES = 2000;
  localparam int WATCHDOG_MAX_EDGES = 400000;
  // Share of compared edges (in percent) below which the scoreboard counts as not run
  localparam int MIN_COMPARED_PERCENT = 95;
  localparam int ROTATION_MAX_WAIT = 3;

  localparam int ACK_HIGH = 0;
  localparam int ACK_RANDOM = 1;
  localparam int ACK_BURSTY = 2;

  logic clk;
  logic rst_n;
  logic frame_start;
  logic [127:0] data_in;
  logic [15:0] ack_from_output;
  wire [15:0] ack_to_input;
  wire [127:0] data_out;

  ucs_fabric16 dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .ack_to_input   (ack_to_input),
      .data_out       (data_out),
      .ack_from_output(ack_from_output)
  );

  initial begin
    clk = 1'b1;
    forever #CLK_HALF clk = ~clk;
  end

  // Stimulus schedule, one entry per edge, built before the run
  bit sched_rst[$];
  bit sched_fs[$];
  bit [127:0] sched_din[$];
  bit [15:0] sched_ack[$];
  int next_fs_edge;
  int frame_no;
  int frames_built;
  int frames_dropped;
  int frame_te[$];
  int ack_mode;
  bit [15:0] bursty_ack;
  int cells_planned;

  string test_name;
  int seed;
  bit no_model;
  int load_percent;
  int frame_count;
  string test_error;

  ucs_fabric_model model;
  ucs_fabric_e2e_checker e2e;

  function automatic void fail_test(string msg);
    if (test_error == "") test_error = msg;
    $display("ERROR %s", msg);
  endfunction

  // ---------------------------------------------------------------- stimulus helpers
  function automatic bit [7:0] any_byte();
    return 8'($urandom);
  endfunction

  // A byte that is not a routing byte: active bit clear
  function automatic bit [7:0] idle_byte();
    return {7'($urandom), 1'b0};
  endfunction

  function automatic bit [15:0] next_ack();
    case (ack_mode)
      ACK_HIGH:   return '1;
      ACK_RANDOM: return 16'($urandom) | 16'($urandom);
      default: begin
        if ($urandom_range(0, 9) == 0) bursty_ack = 16'($urandom);
        return bursty_ack;
      end
    endcase
  endfunction

  function automatic void grow(int edges);
    while (sched_rst.size() < edges) begin
      sched_rst.push_back(1'b1);
      sched_fs.push_back(1'b0);
      sched_din.push_back({$urandom, $urandom, $urandom, $urandom});
      sched_ack.push_back(next_ack());
    end
  endfunction

  // Cell byte k of port p in frame n: byte 3 (the first one delivered) names the port and the
  // frame, the others are a hash of all three; never 0x00, so a delivered cell is never silent.
  function automatic bit [7:0] payload(int port, int frame, int index);
    bit [31:0] mix;
    if (index == 3) return {4'(port), 3'(frame), 1'b1};
    mix = port * 32'h9E37_79B1 ^ frame * 32'h85EB_CA77 ^ index * 32'hC2B2_AE3D;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    mix = mix ^ (mix >> 13);
    return (mix[7:0] == 8'h00) ? 8'hA5 : mix[7:0];
  endfunction

  // Routing byte: bit 0 active, bit 1 front priority, 3:2 global back, 5 back priority, 7:6 output
  function automatic bit [7:0] route_byte(int dest_port, bit front_high, bit back_high);
    bit [1:0] back;
    bit [1:0] out;
    back = 2'(dest_port / 4);
    out  = 2'(dest_port % 4);
    return {out, back_high, 1'($urandom), back, front_high, 1'b1};
  endfunction

  // One frame: the external frame start at next_fs_edge, ts five edges later, the routing bytes
  // at ta = ts + ta_offset on every port with a cell, the cell up to te = ta + cell_len.
  function automatic void add_frame(int ta_offset, int cell_len, bit [15:0] valid,
                                    bit [127:0] routes);
    int ts;
    int ta;
    int te;
    bit [3:0] front_busy;
    ts = next_fs_edge + FRONT_FS_DELAY;
    ta = ts + ta_offset;
    te = ta + cell_len;
    grow(te + 1);
    sched_fs[next_fs_edge] = 1'b1;
    for (int f = 0; f < 4; f++) front_busy[f] = |valid[4*f+:4];
    for (int t = ts + 1; t <= te; t++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [7:0] value;
        if (valid[p] && t == ta) value = routes[8*p+:8];
        else if (valid[p] && t > ta) value = payload(p, frame_no, t - ta);
        // Late active bits on idle ports of an active front go nowhere; the byte at te
        // belongs to the next frame's ts and is never a routing byte
        else if (t == te || (t > ta && front_busy[p/4])) value = any_byte();
        else value = idle_byte();
        sched_din[t][8*p+:8] = value;
      end
    end
    if (cell_len >= 3) cells_planned += $countones(valid);
    frame_te.push_back(te);
    next_fs_edge = te - FRONT_FS_DELAY;
    frame_no++;
    frames_built++;
  endfunction

  function automatic void add_idle_frame(int frame_len);
    add_frame(frame_len, 0, '0, '0);
  endfunction

  // Reset asserted at edge first_edge for edges edges; the next frame starts gap edges after it
  function automatic void add_reset(int first_edge, int edges, int gap);
    while (sched_rst.size() > first_edge) begin
      void'(sched_rst.pop_back());
      void'(sched_fs.pop_back());
      void'(sched_din.pop_back());
      void'(sched_ack.pop_back());
    end
    grow(first_edge + edges);
    for (int t = first_edge; t < first_edge + edges; t++) sched_rst[t] = 1'b0;
    // A frame whose outputs are still open at the reset is dropped by the elements
    foreach (frame_te[n]) begin
      if (frame_te[n] >= 0 && frame_te[n] + E2E_DATA_CLOSE - 1 >= first_edge) begin
        frames_dropped++;
        frame_te[n] = -1;
      end
    end
    next_fs_edge = first_edge + edges + gap;
  endfunction

  function automatic void close_schedule();
    grow(next_fs_edge + 1);
    sched_fs[next_fs_edge] = 1'b1;
    grow(next_fs_edge + FRONT_FS_DELAY + TAIL_EDGES);
  endfunction

  function automatic int front_ts();
    return next_fs_edge + FRONT_FS_DELAY;
  endfunction

  // A frame of cells with no competitor anywhere: at most one cell per front link and per output
  function automatic void add_uncontended(bit [15:0] sources, bit [3:0] backs, int ta_offset,
                                          int cell_len);
    bit [ 15:0] valid;
    bit [127:0] routes;
    bit [ 15:0] out_used;
    bit [ 15:0] link_used;
    valid = '0;
    routes = '0;
    out_used = '0;
    link_used = '0;
    for (int p = 0; p < PORTS; p++) begin
      int tries;
      if (!sources[p] || $urandom_range(0, 3) == 0) continue;
      for (tries = 0; tries < 16; tries++) begin
        int q;
        q = $urandom_range(0, PORTS - 1);
        if (!backs[q/4] || out_used[q] || link_used[4*(p/4)+q/4]) continue;
        out_used[q] = 1'b1;
        link_used[4*(p/4)+q/4] = 1'b1;
        valid[p] = 1'b1;
        routes[8*p+:8] = route_byte(q, 1'($urandom), 1'($urandom));
        break;
      end
    end
    add_frame(ta_offset, cell_len, valid, routes);
  endfunction

  function automatic int random_ta_offset();
    return ($urandom_range(0, 7) == 0) ? $urandom_range(5, 8) : $urandom_range(1, 4);
  endfunction

  // ---------------------------------------------------------------- tests
  function automatic void build_path();
    ack_mode = ACK_HIGH;
    add_reset(0, 4, 0);
    // Every input/output pair alone in its frame
    for (int p = 0; p < PORTS; p++) begin
      for (int q = 0; q < PORTS; q++) begin
        bit [ 15:0] valid;
        bit [127:0] routes;
        valid = '0;
        routes = '0;
        valid[p] = 1'b1;
        routes[8*p+:8] = route_byte(q, 1'($urandom), 1'($urandom));
        add_frame($urandom_range(1, 4), $urandom_range(8, 13), valid, routes);
      end
    end
    // Sixteen full permutations: input 4f+k goes to back (k+r0)%4, output (f+r1)%4 of it, so
    // every front sends one cell per back, every back output gets one cell, all pairs covered
    for (int r = 0; r < PORTS; r++) begin
      bit [127:0] routes;
      for (int p = 0; p < PORTS; p++) begin
        int back;
        int out;
        back = (p % 4 + r % 4) % 4;
        out = (p / 4 + r / 4) % 4;
        routes[8*p+:8] = route_byte(4 * back + out, 1'($urandom), 1'($urandom));
      end
      add_frame($urandom_range(1, 4), $urandom_range(8, 16), '1, routes);
    end
  endfunction

  // Board 0 fronts route straight, board 1 fronts through the swap strap: every source board
  // to every destination board, then both at once
  function automatic void build_boards();
    ack_mode = ACK_RANDOM;
    add_reset(0, 3, 2);
    for (int src = 0; src < 3; src++) begin
      for (int dst = 0; dst < 3; dst++) begin
        bit [15:0] sources;
        bit [ 3:0] backs;
        sources = (src == 0) ? 16'h00FF : (src == 1) ? 16'hFF00 : 16'hFFFF;
        backs   = (dst == 0) ? 4'b0011 : (dst == 1) ? 4'b1100 : 4'b1111;
        for (int n = 0; n < 12; n++) begin
          add_uncontended(sources, backs, random_ta_offset(), $urandom_range(3, 14));
        end
      end
    end
  endfunction

  int rot_lo[$];
  int rot_hi[$];
  bit [15:0] rot_group[$];
  bit [15:0] rot_winners[$];

  // Cells from group that always contend; winners must rotate (only those in winners win)
  function automatic void add_rotation(bit [15:0] group, bit [15:0] winners, int frames,
                                       bit [127:0] routes);
    rot_lo.push_back(front_ts());
    for (int n = 0; n < frames; n++) begin
      add_frame($urandom_range(1, 4), $urandom_range(3, 12), group, routes);
    end
    rot_hi.push_back(front_ts());
    rot_group.push_back(group);
    rot_winners.push_back(winners);
  endfunction

  function automatic void add_random_frames(int frames, int load, bit [15:0] sources,
                                            bit [15:0] dests, bit allow_short);
    for (int n = 0; n < frames; n++) begin
      bit [15:0] valid;
      bit [127:0] routes;
      int kind;
      valid  = '0;
      routes = '0;
      kind   = $urandom_range(0, 99);
      if (allow_short && kind < 3) begin
        // Frame start held high for a few edges: one-edge inactive frames
        repeat ($urandom_range(2, 4)) add_idle_frame(1);
        continue;
      end
      if (allow_short && kind < 8) begin
        add_idle_frame($urandom_range(2, 12));
        continue;
      end
      for (int p = 0; p < PORTS; p++) begin
        int q;
        if (!sources[p] || $urandom_range(0, 99) >= load) continue;
        do q = $urandom_range(0, PORTS - 1); while (!dests[q]);
        valid[p] = 1'b1;
        routes[8*p+:8] = route_byte(q, 1'($urandom), 1'($urandom));
      end
      if (allow_short && kind < 18)
        add_frame(random_ta_offset(), $urandom_range(1, 3), valid, routes);
      else add_frame(random_ta_offset(), $urandom_range(4, 24), valid, routes);
    end
  endfunction

  function automatic void build_front_contention();
    bit [127:0] routes;
    ack_mode = ACK_RANDOM;
    add_reset(0, 4, 1);
    // Front 0: all four inputs to back 1, one output each, equal low priority; front 3: all
    // four to back 2 at equal high priority. Both must rotate, 10 wins each in 40 frames.
    routes = '0;
    for (int k = 0; k < 4; k++) begin
      routes[8*k+:8] = route_byte(4 + k, 1'b0, 1'($urandom));
      routes[8*(12+k)+:8] = route_byte(8 + k, 1'b1, 1'($urandom));
    end
    add_rotation(16'hF00F, 16'hF00F, 40, routes);
    // Front 1: inputs 4 and 6 high, 5 and 7 low, all to back 0: only 4 and 6 win, alternating
    routes = '0;
    for (int k = 0; k < 4; k++) begin
      routes[8*(4+k)+:8] = route_byte(k, k % 2 == 0, 1'($urandom));
    end
    add_rotation(16'h00F0, 16'h0050, 24, routes);
    // Random contention at every front, all outputs, mixed priorities
    add_random_frames(60, 100, 16'hFFFF, 16'hFFFF, 1'b0);
  endfunction

  function automatic void build_back_contention();
    bit [127:0] routes;
    ack_mode = ACK_RANDOM;
    add_reset(0, 4, 3);
    // Inputs 0, 5, 10, 15 (one per front) to output 9 at equal back priority: back rotation
    routes = '0;
    for (int f = 0; f < 4; f++) routes[8*(5*f)+:8] = route_byte(9, 1'($urandom), 1'b0);
    add_rotation(16'h8421, 16'h8421, 40, routes);
    // Inputs 1, 6, 11, 12 to output 14; the cells from fronts 1 and 3 have high back priority
    routes = '0;
    routes[8*1+:8] = route_byte(14, 1'($urandom), 1'b0);
    routes[8*6+:8] = route_byte(14, 1'($urandom), 1'b1);
    routes[8*11+:8] = route_byte(14, 1'($urandom), 1'b0);
    routes[8*12+:8] = route_byte(14, 1'($urandom), 1'b1);
    add_rotation(16'h1842, 16'h1040, 24, routes);
    // Contention at both stages: every input to one of outputs 4..7 or 13
    add_random_frames(60, 100, 16'hFFFF, 16'h20F0, 1'b0);
  endfunction

  function automatic void build_random();
    ack_mode = ACK_BURSTY;
    add_reset(0, 2, $urandom_range(0, 3));
    add_random_frames(frame_count, load_percent, 16'hFFFF, 16'hFFFF, 1'b1);
  endfunction

  function automatic void build_reset_start();
    ack_mode = ACK_HIGH;
    // Frame start on the first edge after reset, routing bytes at the earliest ta (ts+1)
    add_reset(0, 3, 0);
    for (int n = 0; n < 6; n++) add_uncontended(16'hFFFF, 4'hF, 1, $urandom_range(3, 12));
    // Again after a second reset, now with contention
    add_reset(next_fs_edge + 2, 5, 0);
    ack_mode = ACK_RANDOM;
    add_random_frames(20, 100, 16'hFFFF, 16'hFFFF, 1'b0);
  endfunction

  function automatic void build_reset_mid();
    ack_mode = ACK_RANDOM;
    add_reset(0, 2, 0);
    for (int n = 0; n < 6; n++) begin
      int ta;
      add_random_frames(8, 100, 16'hFFFF, 16'hFFFF, 1'b0);
      // One more frame, cut by reset inside the decision window or in the cell
      add_frame(2, 14, '1, {$urandom, $urandom, $urandom, $urandom} | {16{8'h01}});
      ta = frame_te[frame_te.size()-1] - 14;
      add_reset(ta + ((n % 3 == 0) ? 1 : (n % 3 == 1) ? 2 : 7), $urandom_range(1, 3), n % 2);
    end
    add_random_frames(8, 100, 16'hFFFF, 16'hFFFF, 1'b0);
  endfunction

  // ---------------------------------------------------------------- checks after the run
  function automatic void check_rotations();
    foreach (rot_group[g]) begin
      int wins[PORTS];
      int wait_now[PORTS];
      int wait_max[PORTS];
      int frames;
      int winners;
      frames = 0;
      for (int p = 0; p < PORTS; p++) begin
        wins[p] = 0;
        wait_now[p] = 0;
        wait_max[p] = 0;
      end
      foreach (e2e.results[n]) begin
        if (e2e.results[n].ts < rot_lo[g] || e2e.results[n].ts >= rot_hi[g]) continue;
        frames++;
        for (int p = 0; p < PORTS; p++) begin
          bit won;
          if (!rot_group[g][p]) continue;
          won = 1'b0;
          for (int q = 0; q < PORTS; q++) if (e2e.results[n].delivered[q] == p) won = 1'b1;
          if (won) begin
            wins[p]++;
            wait_now[p] = 0;
          end else begin
            wait_now[p]++;
            if (wait_now[p] > wait_max[p]) wait_max[p] = wait_now[p];
          end
        end
      end
      winners = $countones(rot_winners[g]);
      // Each contention set in rot_group shares one arbitrated output; the expected share
      // per winner is the frame count over the winners in that set (spec: strict rotation)
      for (int p = 0; p < PORTS; p++) begin
        int set_winners;
        if (!rot_group[g][p]) continue;
        set_winners = $countones(rot_winners[g] & contention_set(g, p));
        if (!rot_winners[g][p]) begin
          if (wins[p] != 0) begin
            fail_test($sformatf(
                      "rotation %0d: input %0d has lower priority but won %0d frames", g, p, wins[p]
                      ));
          end
        end else if (wins[p] * set_winners != frames || wait_max[p] > ROTATION_MAX_WAIT) begin
          fail_test($sformatf(
                    "rotation %0d: input %0d won %0d of %0d frames, waited up to %0d",
                    g,
                    p,
                    wins[p],
                    frames,
                    wait_max[p]
                    ));
        end
        $display("METRIC %s rotation%0d_input%0d_wins %0d", test_name, g, p, wins[p]);
        $display("METRIC %s rotation%0d_input%0d_max_wait %0d", test_name, g, p, wait_max[p]);
      end
      if (frames == 0 || winners == 0) fail_test($sformatf("rotation %0d: no frame checked", g));
    end
  endfunction

  // The inputs of group g that compete with input p: same front for front rotation groups,
  // the whole group for a back rotation group (one input per front)
  function automatic bit [15:0] contention_set(int g, int p);
    bit [15:0] same_front;
    same_front = rot_group[g] & (16'hF << (4 * (p / 4)));
    return ($countones(same_front) > 1) ? same_front : rot_group[g];
  endfunction

  // ---------------------------------------------------------------- run
  int mismatches;
  int compared_edges;
  int edges_run;

  task automatic run_schedule();
    bit [127:0] exp_data;
    bit [ 15:0] exp_ack;
    bit [ 31:0] known;
    for (int t = 0; t < sched_rst.size(); t++) begin
      @(negedge clk);
      rst_n = sched_rst[t];
      frame_start = sched_fs[t];
      data_in = sched_din[t];
      ack_from_output = sched_ack[t];
      #1;
      if (!no_model) begin
        model.get_outputs(rst_n, exp_data, exp_ack);
        known = model.known_mask();
        for (int q = 0; q < PORTS; q++) begin
          if (known[q] && data_out[8*q+:8] !== exp_data[8*q+:8]) begin
            mismatches++;
            if (mismatches <= 10) begin
              $display("MISMATCH edge %0d data_out[%0d] = %h, model %h", t, q, data_out[8*q+:8],
                       exp_data[8*q+:8]);
            end
          end
          if (known[16+q] && ack_to_input[q] !== exp_ack[q]) begin
            mismatches++;
            if (mismatches <= 10) begin
              $display("MISMATCH edge %0d ack_to_input[%0d] = %b, model %b", t, q, ack_to_input[q],
                       exp_ack[q]);
            end
          end
        end
        if (known == '1) compared_edges++;
        model.step(rst_n, frame_start, data_in, ack_from_output);
      end
      e2e.sample(rst_n, frame_start, data_in, ack_from_output, data_out, ack_to_input);
      edges_run++;
      if (t - e2e.progress_edge() > WATCHDOG_IDLE_EDGES || t > WATCHDOG_MAX_EDGES) begin
        fail_test(
            $sformatf(
            "watchdog: no frame completed for %0d edges at edge %0d", t - e2e.progress_edge(), t));
        break;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    frame_start = 1'b0;
    data_in = '0;
    ack_from_output = '0;
    test_error = "";
    mismatches = 0;
    compared_edges = 0;
    edges_run = 0;
    next_fs_edge = 0;
    frame_no = 0;
    frames_built = 0;
    frames_dropped = 0;
    cells_planned = 0;
    bursty_ack = '1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 100;
    if (!$value$plusargs("frames=%d", frame_count)) frame_count = 300;
    no_model = $test$plusargs("no_model");
    process::self().srandom(seed);
    model = new();
    e2e   = new();
    case (test_name)
      "path": build_path();
      "boards": build_boards();
      "front_contention": build_front_contention();
      "back_contention": build_back_contention();
      "random": build_random();
      "reset_start": build_reset_start();
      "reset_mid": build_reset_mid();
      default: fail_test($sformatf("unknown test %s", test_name));
    endcase
    if (test_error == "") begin
      close_schedule();
      run_schedule();
      e2e.finish();
    end
    report();
  end

  task automatic report();
    int frames_expected;
    frames_expected = frames_built - frames_dropped;
    if (!no_model) begin
      $display("METRIC %s mismatches %0d", test_name, mismatches);
      $display("METRIC %s compared_edges %0d", test_name, compared_edges);
    end
    $display("METRIC %s edges %0d", test_name, edges_run);
    $display("METRIC %s e2e_errors %0d", test_name, e2e.errors);
    $display("METRIC %s e2e_frames %0d", test_name, e2e.frames_checked);
    $display("METRIC %s e2e_frames_active %0d", test_name, e2e.frames_active);
    $display("METRIC %s e2e_frames_cut %0d", test_name, e2e.frames_cut);
    $display("METRIC %s e2e_cells_sent %0d", test_name, e2e.cells_sent);
    $display("METRIC %s e2e_cells_delivered %0d", test_name, e2e.cells_delivered);
    $display("METRIC %s e2e_bytes_checked %0d", test_name, e2e.bytes_checked);
    $display("METRIC %s e2e_zero_bytes_checked %0d", test_name, e2e.zero_bytes_checked);
    $display("METRIC %s e2e_ack_edges_checked %0d", test_name, e2e.ack_edges_checked);
    $display("METRIC %s e2e_ack_positive %0d", test_name, e2e.ack_positive);
    $display("METRIC %s e2e_ack_previous_frame %0d", test_name, e2e.ack_previous_frame);
    $display("METRIC %s e2e_edges_skipped %0d", test_name, e2e.edges_skipped);
    // The end-to-end checker's own verdict comes first, then the model's, then the test's
    if (e2e.errors != 0) test_error = e2e.error_text();
    if (test_error == "" && !no_model && mismatches != 0) begin
      test_error = $sformatf("%0d pin mismatches against the model", mismatches);
    end
    if (test_error == "") begin
      if (e2e.frames_checked != frames_expected) begin
        fail_test(
            $sformatf(
            "end-to-end checker saw %0d frames, %0d were sent", e2e.frames_checked, frames_expected
            ));
      end
      if (e2e.cells_delivered == 0) fail_test("no cell was delivered");
      if (test_name inside {"path", "boards"} && e2e.cells_delivered != e2e.cells_sent) begin
        fail_test(
            $sformatf(
            "%0d of %0d cells without competitor delivered", e2e.cells_delivered, e2e.cells_sent));
      end
      if (test_name inside {"path", "boards"} && e2e.cells_sent != cells_planned) begin
        fail_test($sformatf(
                  "end-to-end checker saw %0d cells, %0d were sent", e2e.cells_sent, cells_planned
                  ));
      end
      if (test_name == "path" && e2e.ack_positive == 0) begin
        fail_test("no positive acknowledgement reached a delivered cell's input");
      end
      check_rotations();
    end
    if (test_error == "" && !no_model && compared_edges * 100 < edges_run * MIN_COMPARED_PERCENT) begin
      test_error = $sformatf("model compared only %0d of %0d edges", compared_edges, edges_run);
    end
    if (test_error == "") begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, test_error);
      $fatal(1);
    end
  endtask

endmodule
