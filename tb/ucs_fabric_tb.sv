// Testbench of the 16x16 fabric: sixteen input port drivers, sixteen output ack drivers, the
// composed element model as scoreboard on every pin and edge, and the end-to-end cell checker.

// The bench's stimulus plan lives in the bench's file, in a package so that the bench module
// stays the flattened top it would be without a class
// verilator lint_off DECLFILENAME
package ucs_fabric_plan_pkg;
  // verilator lint_on DECLFILENAME
  import ucs_fabric_e2e_pkg::*;

  // Half a clock period in time units: fine enough to place a reset pulse inside a cycle
  localparam int CLK_HALF = 50;
  localparam int CLK_PERIOD = 2 * CLK_HALF;
  // Inputs change at the falling edge; outputs are compared just before the rising edge, where
  // they are the values that edge samples, also after a reset pulse inside the cycle
  localparam int SAMPLE_DELAY = CLK_HALF - 1;
  // Time from a reset pulse's fall to the check that every output took its reset value
  localparam int RESET_CHECK_DELAY = 1;
  localparam int PORTS = 16;
  // The routing byte is placed relative to the front elements' delayed frame start
  localparam int FRONT_FS_DELAY = 5;
  localparam int BACK_FS_DELAY = 8;
  // Edges after the closing frame start: the last closed frame's outputs run to te+6
  localparam int TAIL_EDGES = 24;

  localparam int ACK_HIGH = 0;
  localparam int ACK_RANDOM = 1;
  localparam int ACK_BURSTY = 2;
  // Per frame and per output: held high, held low, or toggling at random
  localparam int ACK_PER_FRAME = 3;

  // The stimulus plan: the schedule of every pin, one entry per edge, and the records that the
  // checks after the run read, built before the run by the test's builder. As class methods
  // the builders stay functions of their own in the generated C++; module functions would be
  // inlined at every call site into the one initial block. A call never takes two random draws
  // as arguments: they are drawn into locals first, in a fixed order, because the generated C++
  // may evaluate a call's arguments in any order.
  class ucs_fabric_plan;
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
    bit [15:0] frame_ack_high;
    bit [15:0] frame_ack_toggle;
    int cells_planned;
    int late_cells_planned;

    // Asynchronous reset pulses, one record each, in edge order. Pulse n falls pulse_fall[n] time
    // units after rising edge pulse_edge[n]-1. A short one rises again pulse_rise[n] units after
    // that edge, before edge pulse_edge[n]: rst_n is high at every edge, yet the flops start edge
    // pulse_edge[n] from their reset values, one edge earlier than a reset sampled low there. A
    // long one holds rst_n low at pulse_long[n] edges from pulse_edge[n] and is released at the
    // falling edge, as from a reset synchronizer: half a period from either rising edge.
    int pulse_edge[$];
    int pulse_fall[$];
    int pulse_rise[$];
    int pulse_long[$];
    // Per edge: a pulse follows this edge (the model steps it in reset); a short pulse came
    // before this edge (the end-to-end checker restarts here); rst_n low here comes from a pulse
    bit pulse_after_edge[int];
    bit pulse_before_edge[int];
    bit pulse_holds_edge[int];
    // Pulses placed inside the decision window
    int pulses_in_decision_window;

    int rot_lo[$];
    int rot_hi[$];
    bit [15:0] rot_group[$];
    bit [15:0] rot_winners[$];

    function new();
      next_fs_edge = 0;
      frame_no = 0;
      frames_built = 0;
      frames_dropped = 0;
      cells_planned = 0;
      late_cells_planned = 0;
      bursty_ack = '1;
      frame_ack_high = '1;
      frame_ack_toggle = '0;
      pulses_in_decision_window = 0;
    endfunction

    // ---------------------------------------------------------------- stimulus helpers
    function bit [7:0] any_byte();
      return 8'($urandom);
    endfunction

    // A byte that is not a routing byte: active bit clear
    function bit [7:0] idle_byte();
      return {7'($urandom), 1'b0};
    endfunction

    function bit [15:0] next_ack();
      case (ack_mode)
        ACK_HIGH: return '1;
        ACK_RANDOM: return 16'($urandom) | 16'($urandom);
        ACK_PER_FRAME: return frame_ack_high | (frame_ack_toggle & 16'($urandom));
        default: begin
          if ($urandom_range(0, 9) == 0) bursty_ack = 16'($urandom);
          return bursty_ack;
        end
      endcase
    endfunction

    function void grow(int edges);
      while (sched_rst.size() < edges) begin
        sched_rst.push_back(1'b1);
        sched_fs.push_back(1'b0);
        sched_din.push_back({$urandom, $urandom, $urandom, $urandom});
        sched_ack.push_back(next_ack());
      end
    endfunction

    // Cell byte k of port p in frame n: byte 3 (the first one delivered) names the port and the
    // frame, the others are a hash of all three; never 0x00, so a delivered cell is never silent.
    function bit [7:0] payload(int port, int frame, int index);
      bit [31:0] mix;
      if (index == 3) return {4'(port), 3'(frame), 1'b1};
      mix = port * 32'h9E37_79B1 ^ frame * 32'h85EB_CA77 ^ index * 32'hC2B2_AE3D;
      mix = mix ^ (mix >> 15);
      mix = mix * 32'h2C1B_3C6D;
      mix = mix ^ (mix >> 13);
      return (mix[7:0] == 8'h00) ? 8'hA5 : mix[7:0];
    endfunction

    // Routing byte: bit 0 active, bit 1 front priority, 3:2 global back, 5 back priority, 7:6 output
    function bit [7:0] route_byte(int dest_port, bit front_high, bit back_high);
      bit [1:0] back;
      bit [1:0] out;
      back = 2'(dest_port / 4);
      out  = 2'(dest_port % 4);
      return {out, back_high, 1'($urandom), back, front_high, 1'b1};
    endfunction

    // One frame: the external frame start at next_fs_edge, ts five edges later, the routing bytes
    // at ta = ts + ta_offset on every port with a cell, the cell up to te = ta + cell_len.
    function void add_frame(int ta_offset, int cell_len, bit [15:0] valid, bit [127:0] routes);
      int start[PORTS];
      for (int p = 0; p < PORTS; p++) start[p] = ta_offset;
      add_frame_skewed(start, ta_offset + cell_len, valid, routes);
      if (cell_len >= 3) cells_planned += $countones(valid);
    endfunction

    // The same with a routing byte at ts + start[p] for each port p with a cell, and te = ts +
    // te_offset. A front's ta is its earliest start; a later start on that front is a late input.
    function void add_frame_skewed(int start[PORTS], int te_offset, bit [15:0] valid,
                                   bit [127:0] routes);
      int ts;
      int te;
      int front_ta[4];
      ts = next_fs_edge + FRONT_FS_DELAY;
      te = ts + te_offset;
      grow(te + 1);
      sched_fs[next_fs_edge] = 1'b1;
      for (int f = 0; f < 4; f++) begin
        front_ta[f] = -1;
        for (int p = 4 * f; p < 4 * f + 4; p++) begin
          if (valid[p] && (front_ta[f] < 0 || ts + start[p] < front_ta[f]))
            front_ta[f] = ts + start[p];
        end
      end
      for (int t = ts + 1; t <= te; t++) begin
        for (int p = 0; p < PORTS; p++) begin
          bit [7:0] value;
          if (valid[p] && t == ts + start[p]) value = routes[8*p+:8];
          else if (valid[p] && t > ts + start[p]) value = payload(p, frame_no, t - ts - start[p]);
          // Late active bits on ports of an active front go nowhere; the byte at te belongs to
          // the next frame's ts and is never a routing byte
          else if (t == te || (front_ta[p/4] >= 0 && t > front_ta[p/4])) value = any_byte();
          else value = idle_byte();
          sched_din[t][8*p+:8] = value;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (valid[p] && ts + start[p] > front_ta[p/4] && ts + start[p] < te) late_cells_planned++;
      end
      frame_te.push_back(te);
      next_fs_edge = te - FRONT_FS_DELAY;
      frame_no++;
      frames_built++;
    endfunction

    function void add_idle_frame(int frame_len);
      add_frame(frame_len, 0, '0, '0);
    endfunction

    // Reset asserted at edge first_edge for edges edges; the next frame starts gap edges after it
    function void add_reset(int first_edge, int edges, int gap);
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


    function void add_async_reset(int reset_edge, int long_edges, int gap);
      int fall;
      // The fall leaves time for the reset-value check before the next rising edge
      fall = $urandom_range(1, SAMPLE_DELAY + CLK_HALF - RESET_CHECK_DELAY);
      pulse_edge.push_back(reset_edge);
      pulse_fall.push_back(fall);
      pulse_long.push_back(long_edges);
      pulse_after_edge[reset_edge-1] = 1'b1;
      if (long_edges == 0) begin
        pulse_rise.push_back($urandom_range(fall + RESET_CHECK_DELAY, CLK_PERIOD - 1));
        pulse_before_edge[reset_edge] = 1'b1;
      end else begin
        pulse_rise.push_back(0);
        for (int t = reset_edge; t < reset_edge + long_edges; t++) pulse_holds_edge[t] = 1'b1;
      end
      add_reset(reset_edge, long_edges, gap);
    endfunction

    function void close_schedule();
      grow(next_fs_edge + 1);
      sched_fs[next_fs_edge] = 1'b1;
      grow(next_fs_edge + FRONT_FS_DELAY + TAIL_EDGES);
    endfunction

    function int front_ts();
      return next_fs_edge + FRONT_FS_DELAY;
    endfunction

    // A routing byte with random priorities, the back one drawn first: that order fixes the plan
    // of each seed
    function bit [7:0] random_route(int dest_port);
      bit back_high;
      bit front_high;
      back_high  = 1'($urandom);
      front_high = 1'($urandom);
      return route_byte(dest_port, front_high, back_high);
    endfunction

    // A frame of cells with no competitor anywhere: at most one cell per front link and per output
    function void add_uncontended(bit [15:0] sources, bit [3:0] backs, int ta_offset, int cell_len);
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
          routes[8*p+:8] = random_route(q);
          break;
        end
      end
      add_frame(ta_offset, cell_len, valid, routes);
    endfunction

    function int random_ta_offset();
      return ($urandom_range(0, 7) == 0) ? $urandom_range(5, 8) : $urandom_range(1, 4);
    endfunction

    // ---------------------------------------------------------------- tests
    function void build_path();
      ack_mode = ACK_HIGH;
      add_reset(0, 4, 0);
      // Every input/output pair alone in its frame
      for (int p = 0; p < PORTS; p++) begin
        for (int q = 0; q < PORTS; q++) begin
          bit [ 15:0] valid;
          bit [127:0] routes;
          int         ta_offset;
          valid = '0;
          routes = '0;
          valid[p] = 1'b1;
          routes[8*p+:8] = random_route(q);
          ta_offset = $urandom_range(1, 4);
          add_frame(ta_offset, $urandom_range(8, 13), valid, routes);
        end
      end
      // Sixteen full permutations: input 4f+k goes to back (k+r0)%4, output (f+r1)%4 of it, so
      // every front sends one cell per back, every back output gets one cell, all pairs covered
      for (int r = 0; r < PORTS; r++) begin
        bit [127:0] routes;
        int ta_offset;
        for (int p = 0; p < PORTS; p++) begin
          int back;
          int out;
          back = (p % 4 + r % 4) % 4;
          out = (p / 4 + r / 4) % 4;
          routes[8*p+:8] = random_route(4 * back + out);
        end
        ta_offset = $urandom_range(1, 4);
        add_frame(ta_offset, $urandom_range(8, 16), '1, routes);
      end
    endfunction

    // Board 0 fronts route straight, board 1 fronts through the swap strap: every source board
    // to every destination board, then both at once
    function void build_boards();
      ack_mode = ACK_RANDOM;
      add_reset(0, 3, 2);
      for (int src = 0; src < 3; src++) begin
        for (int dst = 0; dst < 3; dst++) begin
          bit [15:0] sources;
          bit [ 3:0] backs;
          sources = (src == 0) ? 16'h00FF : (src == 1) ? 16'hFF00 : 16'hFFFF;
          backs   = (dst == 0) ? 4'b0011 : (dst == 1) ? 4'b1100 : 4'b1111;
          for (int n = 0; n < 12; n++) begin
            int ta_offset;
            ta_offset = random_ta_offset();
            add_uncontended(sources, backs, ta_offset, $urandom_range(3, 14));
          end
        end
      end
    endfunction


    // Cells from group that always contend; winners must rotate (only those in winners win)
    function void add_rotation(bit [15:0] group, bit [15:0] winners, int frames,
                               bit [127:0] routes);
      rot_lo.push_back(front_ts());
      for (int n = 0; n < frames; n++) begin
        int ta_offset;
        ta_offset = $urandom_range(1, 4);
        add_frame(ta_offset, $urandom_range(3, 12), group, routes);
      end
      rot_hi.push_back(front_ts());
      rot_group.push_back(group);
      rot_winners.push_back(winners);
    endfunction

    function void add_random_frames(int frames, int load, bit [15:0] sources, bit [15:0] dests,
                                    bit allow_short);
      for (int n = 0; n < frames; n++) begin
        bit [15:0] valid;
        bit [127:0] routes;
        int kind;
        int ta_offset;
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
          routes[8*p+:8] = random_route(q);
        end
        ta_offset = random_ta_offset();
        if (allow_short && kind < 18) add_frame(ta_offset, $urandom_range(1, 3), valid, routes);
        else add_frame(ta_offset, $urandom_range(4, 24), valid, routes);
      end
    endfunction

    function void build_front_contention();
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

    function void build_back_contention();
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

    function void build_random(int frames, int load);
      ack_mode = ACK_BURSTY;
      add_reset(0, 2, $urandom_range(0, 3));
      add_random_frames(frames, load, 16'hFFFF, 16'hFFFF, 1'b1);
    endfunction

    function void build_reset_start();
      ack_mode = ACK_HIGH;
      // Frame start on the first edge after reset, routing bytes at the earliest ta (ts+1)
      add_reset(0, 3, 0);
      for (int n = 0; n < 6; n++) add_uncontended(16'hFFFF, 4'hF, 1, $urandom_range(3, 12));
      // Again after a second reset, now with contention
      add_reset(next_fs_edge + 2, 5, 0);
      ack_mode = ACK_RANDOM;
      add_random_frames(20, 100, 16'hFFFF, 16'hFFFF, 1'b0);
    endfunction

    function void build_reset_mid();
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

    // Asynchronous reset pulses, short and long, in every place of a frame: in the cell, inside
    // the decision window, and with a frame start in the front or only in the back delay line.
    // Random bytes with active bits run between the reset and the next frame start, so a frame
    // start left in a delay line would start a frame that decides on them.
    function void build_async_reset(bit long_only);
      ack_mode = ACK_RANDOM;
      add_reset(0, 3, 1);
      for (int n = 0; n < 24; n++) begin
        int place;
        int long_edges;
        int reset_edge;
        add_random_frames(4, 100, 16'hFFFF, 16'hFFFF, 1'b0);
        place = n % 4;
        long_edges = (n % 8 < 4 && !long_only) ? 0 : $urandom_range(1, 5);
        if (place < 2) begin
          int ta;
          add_frame(2, 14, '1, {$urandom, $urandom, $urandom, $urandom} | {16{8'h01}});
          ta = frame_te[frame_te.size()-1] - 14;
          // Edges ta+1 and ta+2 start from reset: the decision window; else in the cell
          reset_edge = (place == 0) ? ta + $urandom_range(1, 2) : ta + $urandom_range(3, 16);
          if (place == 0) pulses_in_decision_window++;
        end else begin
          // A frame start at edge next_fs_edge, then the pulse while it is in a delay line
          grow(next_fs_edge + 1);
          sched_fs[next_fs_edge] = 1'b1;
          reset_edge = next_fs_edge + ((place == 2) ? $urandom_range(1, FRONT_FS_DELAY) :
                                       $urandom_range(FRONT_FS_DELAY + 1, BACK_FS_DELAY));
        end
        add_async_reset(reset_edge, long_edges, (n % 3 == 0) ? 0 : $urandom_range(1, 12));
      end
      add_random_frames(8, 100, 16'hFFFF, 16'hFFFF, 1'b0);
    endfunction

    // Skewed injection: every front has its own ta, and inputs of one front start in different
    // cycles (the late ones make no request). The output side refuses or accepts per frame and
    // output, held over the frame or toggling.
    function void add_skewed_frames(int frames, int load);
      for (int n = 0; n < frames; n++) begin
        int start[PORTS];
        int front_ta[4];
        int earliest;
        int latest;
        int te_offset;
        int kind;
        bit [15:0] valid;
        bit [127:0] routes;
        int dest_port;
        valid = '0;
        routes = '0;
        // Half the frames share one base ta over the fronts, the rest draw one per front
        earliest = $urandom_range(1, 5);
        for (int f = 0; f < 4; f++) begin
          front_ta[f] = ($urandom_range(0, 1) == 0) ? earliest : earliest + $urandom_range(0, 4);
        end
        latest = earliest;
        for (int p = 0; p < PORTS; p++) begin
          if ($urandom_range(0, 99) >= load) continue;
          valid[p] = 1'b1;
          dest_port = $urandom_range(0, PORTS - 1);
          routes[8*p+:8] = random_route(dest_port);
          // One input in five starts late on its front
          start[p] = front_ta[p/4] + (($urandom_range(0, 4) == 0) ? $urandom_range(1, 4) : 0);
          if (start[p] > latest) latest = start[p];
        end
        kind = $urandom_range(0, 9);
        // Mostly long enough for every front; sometimes cut at the earliest or the latest front
        if (kind == 0) te_offset = earliest + $urandom_range(1, 2);
        else if (kind == 1) te_offset = latest + $urandom_range(1, 2);
        else te_offset = latest + $urandom_range(3, 20);
        for (int q = 0; q < PORTS; q++) begin
          int mode;
          mode = $urandom_range(0, 9);
          frame_ack_high[q] = mode < 4;
          frame_ack_toggle[q] = mode >= 7;
        end
        add_frame_skewed(start, te_offset, valid, routes);
      end
    endfunction

    function void build_skew(int frames, int load);
      ack_mode = ACK_PER_FRAME;
      add_reset(0, 3, 1);
      add_skewed_frames(frames, load);
    endfunction

  endclass
endpackage

module ucs_fabric_tb;
  import ucs_model_pkg::*;
  import ucs_fabric_e2e_pkg::*;
  import ucs_fabric_plan_pkg::*;

  // Cycle watchdog: a frame must complete at least this often, and the run must end
  localparam int WATCHDOG_IDLE_EDGES = 2000;
  localparam int WATCHDOG_MAX_EDGES = 400000;
  // Share of compared edges (in percent) below which the scoreboard counts as not run
  localparam int MIN_COMPARED_PERCENT = 95;
  localparam int ROTATION_MAX_WAIT = 3;

  logic clk;
  // rst_n is the bench's synchronous reset (driven at falling edges with the other inputs)
  // combined with the asynchronous pulses placed inside a cycle
  logic rst_n_sync;
  logic rst_n_pulse;
  wire  rst_n;
  assign rst_n = rst_n_sync & rst_n_pulse;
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


  string test_name;
  int seed;
  bit no_model;
  bit long_pulses_only;
  int load_percent;
  int frame_count;
  string test_error;

  ucs_fabric_plan plan;
  ucs_fabric_model model;
  ucs_fabric_e2e_checker e2e;

  function automatic void fail_test(string msg);
    if (test_error == "") test_error = msg;
    $display("ERROR %s", msg);
  endfunction

  // Cover counts of the pulses as driven
  int pulses_short;
  int pulses_long;
  int pulses_cleared_live;
  int pulses_fs_in_front_line;
  int pulses_fs_in_back_line;
  int pulses_fs_next_edge;

  // ---------------------------------------------------------------- checks after the run
  function automatic void check_rotations();
    foreach (plan.rot_group[g]) begin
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
        if (e2e.results[n].ts < plan.rot_lo[g] || e2e.results[n].ts >= plan.rot_hi[g]) continue;
        frames++;
        for (int p = 0; p < PORTS; p++) begin
          bit won;
          if (!plan.rot_group[g][p]) continue;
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
      winners = $countones(plan.rot_winners[g]);
      // Each contention set in rot_group shares one arbitrated output; the expected share
      // per winner is the frame count over the winners in that set (spec: strict rotation)
      for (int p = 0; p < PORTS; p++) begin
        int set_winners;
        if (!plan.rot_group[g][p]) continue;
        set_winners = $countones(plan.rot_winners[g] & contention_set(g, p));
        if (!plan.rot_winners[g][p]) begin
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
    same_front = plan.rot_group[g] & (16'hF << (4 * (p / 4)));
    return ($countones(same_front) > 1) ? same_front : plan.rot_group[g];
  endfunction

  function automatic void require_cover(string what, int count);
    if (count == 0) fail_test($sformatf("cover: %s never happened", what));
  endfunction

  // Each case a run exists for must have happened in it
  function automatic void check_case_covers();
    if (test_name == "async_reset") begin
      if (!long_pulses_only) require_cover("short reset pulse", pulses_short);
      require_cover("long reset pulse", pulses_long);
      require_cover("reset pulse on live outputs", pulses_cleared_live);
      require_cover("reset pulse with a frame start in the front delay line",
                    pulses_fs_in_front_line);
      require_cover("reset pulse with a frame start only in the back delay line",
                    pulses_fs_in_back_line);
      if (!long_pulses_only) begin
        require_cover("frame start on the edge after a short pulse", pulses_fs_next_edge);
      end
      require_cover("reset pulse inside the decision window", plan.pulses_in_decision_window);
      if (e2e.resets_async != pulses_short) begin
        fail_test($sformatf(
                  "end-to-end checker restarted after %0d of %0d short pulses",
                  e2e.resets_async,
                  pulses_short
                  ));
      end
      if (pulses_short + pulses_long != plan.pulse_edge.size()) begin
        fail_test(
            $sformatf(
            "%0d of %0d reset pulses driven", pulses_short + pulses_long, plan.pulse_edge.size()));
      end
    end
    if (test_name == "skew") begin
      require_cover("fronts with different ta in one frame", e2e.frames_skewed);
      require_cover("late input at a front", plan.late_cells_planned);
      require_cover("late input at a front seen at the pins", e2e.inputs_late_front);
      require_cover("front link late at its back", e2e.links_late_back);
      require_cover("cell lost at the front", e2e.cells_lost_front);
      require_cover("cell lost at the back", e2e.cells_lost_back);
      require_cover("delivered cell acknowledged", e2e.cells_acked);
      require_cover("delivered cell refused by its output", e2e.cells_refused);
      require_cover("delivered cell with a toggling output acknowledgement", e2e.cells_ack_toggled);
    end
  endfunction

  // ---------------------------------------------------------------- run
  int mismatches;
  int compared_edges;
  int edges_run;

  task automatic run_schedule();
    bit [127:0] exp_data;
    bit [15:0] exp_ack;
    bit [31:0] known;
    bit rst_edge;
    for (int t = 0; t < plan.sched_rst.size(); t++) begin
      @(negedge clk);
      rst_n_sync = plan.sched_rst[t] | plan.pulse_holds_edge.exists(t);
      frame_start = plan.sched_fs[t];
      data_in = plan.sched_din[t];
      ack_from_output = plan.sched_ack[t];
      #(SAMPLE_DELAY);
      // rst_n as edge t samples it; the pulser drives the pin, the schedule says what it is
      rst_edge = plan.sched_rst[t];
      if (!no_model) begin
        model.get_outputs(rst_edge, exp_data, exp_ack);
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
        // A pulse before the next edge leaves the reset state for it, as a reset at this edge does
        model.step(rst_edge && !plan.pulse_after_edge.exists(t), frame_start, data_in,
                   ack_from_output);
      end
      e2e.sample(rst_edge, frame_start, data_in, ack_from_output, data_out, ack_to_input,
                 plan.pulse_before_edge.exists(t));
      edges_run++;
      if (t - e2e.progress_edge() > WATCHDOG_IDLE_EDGES || t > WATCHDOG_MAX_EDGES) begin
        fail_test(
            $sformatf(
            "watchdog: no frame completed for %0d edges at edge %0d", t - e2e.progress_edge(), t));
        break;
      end
    end
  endtask

  // Asynchronous reset pulses at their planned times; checks that every output pin takes its
  // reset value at once, before the next rising edge
  bit schedule_ready;

  // verilator lint_off ZERODLY
  // The pulse times come from the plan; each delay is positive by construction
  initial begin : reset_pulser
    rst_n_pulse = 1'b1;
    wait (schedule_ready);
    foreach (plan.pulse_edge[n]) begin
      longint edge_time;
      int reset_edge;
      int release_edge;
      reset_edge = plan.pulse_edge[n];
      // Rising edge t is at (t+1) periods; the pulse lies between edges reset_edge-1 and reset_edge
      edge_time  = longint'(reset_edge) * longint'(CLK_PERIOD);
      #(edge_time + longint'(plan.pulse_fall[n]) - $time);
      if (data_out !== '0 || ack_to_input !== '0) pulses_cleared_live++;
      $display("reset pulse between edges %0d and %0d, %0d time units after the first, %s",
               reset_edge - 1, reset_edge, plan.pulse_fall[n],
               (plan.pulse_long[n] == 0) ? "short" : $sformatf("held for %0d edges",
                                                               plan.pulse_long[n]));
      rst_n_pulse = 1'b0;
      #(RESET_CHECK_DELAY);
      if (data_out !== '0 || ack_to_input !== '0) begin
        fail_test($sformatf(
                  "reset pulse before edge %0d: outputs not at their reset value %0d after the fall",
                  reset_edge,
                  RESET_CHECK_DELAY
                  ));
      end
      // The frame start delay lines hold the frame starts of the last 5 (front) and 8 (back)
      // edges before the pulse
      for (int lag = 1; lag <= BACK_FS_DELAY; lag++) begin
        if (reset_edge - lag >= 0 && plan.sched_fs[reset_edge-lag]) begin
          if (lag <= FRONT_FS_DELAY) pulses_fs_in_front_line++;
          else pulses_fs_in_back_line++;
          break;
        end
      end
      if (plan.pulse_long[n] == 0) begin
        pulses_short++;
        if (reset_edge < plan.sched_fs.size() && plan.sched_fs[reset_edge]) pulses_fs_next_edge++;
        #(edge_time + longint'(plan.pulse_rise[n]) - $time);
      end else begin
        pulses_long++;
        release_edge = reset_edge + plan.pulse_long[n];
        #(longint'(release_edge) * longint'(CLK_PERIOD) + longint'(CLK_HALF) - $time);
      end
      rst_n_pulse = 1'b1;
    end
  end
  // verilator lint_on ZERODLY

  initial begin
    rst_n_sync = 1'b0;
    schedule_ready = 1'b0;
    pulses_short = 0;
    pulses_long = 0;
    pulses_cleared_live = 0;
    pulses_fs_in_front_line = 0;
    pulses_fs_in_back_line = 0;
    pulses_fs_next_edge = 0;
    frame_start = 1'b0;
    data_in = '0;
    ack_from_output = '0;
    test_error = "";
    mismatches = 0;
    compared_edges = 0;
    edges_run = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 100;
    if (!$value$plusargs("frames=%d", frame_count)) frame_count = 300;
    no_model = $test$plusargs("no_model");
    long_pulses_only = $test$plusargs("long_pulses");
    // Built before the seed is set, so that nothing it does at construction draws on the stream
    plan = new();
    process::self().srandom(seed);
    model = new();
    e2e   = new();
    case (test_name)
      "path": plan.build_path();
      "boards": plan.build_boards();
      "front_contention": plan.build_front_contention();
      "back_contention": plan.build_back_contention();
      "random": plan.build_random(frame_count, load_percent);
      "reset_start": plan.build_reset_start();
      "reset_mid": plan.build_reset_mid();
      "async_reset": plan.build_async_reset(long_pulses_only);
      "skew": plan.build_skew(frame_count, load_percent);
      default: fail_test($sformatf("unknown test %s", test_name));
    endcase
    if (test_error == "") begin
      plan.close_schedule();
      schedule_ready = 1'b1;
      run_schedule();
      e2e.finish();
    end
    report();
  end

  task automatic report();
    int frames_expected;
    frames_expected = plan.frames_built - plan.frames_dropped;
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
    $display("METRIC %s e2e_pc_ack_edges_checked %0d", test_name, e2e.pc_ack_edges_checked);
    // Cover counts of the skewed-injection and reset cases (a run that must see one fails
    // below when it did not)
    $display("METRIC %s cover_frames_skewed %0d", test_name, e2e.frames_skewed);
    $display("METRIC %s cover_cells_delivered_acked %0d", test_name, e2e.cells_acked);
    $display("METRIC %s cover_cells_delivered_refused %0d", test_name, e2e.cells_refused);
    $display("METRIC %s cover_cells_delivered_ack_toggled %0d", test_name, e2e.cells_ack_toggled);
    $display("METRIC %s cover_cells_lost_front %0d", test_name, e2e.cells_lost_front);
    $display("METRIC %s cover_cells_lost_back %0d", test_name, e2e.cells_lost_back);
    $display("METRIC %s cover_links_late_at_back %0d", test_name, e2e.links_late_back);
    $display("METRIC %s cover_inputs_late_at_front %0d", test_name, e2e.inputs_late_front);
    $display("METRIC %s late_cells_planned %0d", test_name, plan.late_cells_planned);
    // Pulse cover counts only where pulses were planned, the short-pulse ones only where short
    // pulses were planned
    if (plan.pulse_edge.size() != 0) begin
      if (!long_pulses_only) begin
        $display("METRIC %s cover_reset_pulses_short %0d", test_name, pulses_short);
        $display("METRIC %s cover_reset_pulses_fs_next_edge %0d", test_name, pulses_fs_next_edge);
        $display("METRIC %s e2e_restarts_after_pulse %0d", test_name, e2e.resets_async);
      end
      $display("METRIC %s cover_reset_pulses_long %0d", test_name, pulses_long);
      $display("METRIC %s cover_reset_pulses_cleared_live_outputs %0d", test_name,
               pulses_cleared_live);
      $display("METRIC %s cover_reset_pulses_fs_in_front_line %0d", test_name,
               pulses_fs_in_front_line);
      $display("METRIC %s cover_reset_pulses_fs_in_back_line %0d", test_name,
               pulses_fs_in_back_line);
      $display("METRIC %s cover_reset_pulses_in_decision_window %0d", test_name,
               plan.pulses_in_decision_window);
    end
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
      if (test_name inside {"path", "boards"} && e2e.cells_sent != plan.cells_planned) begin
        fail_test(
            $sformatf(
            "end-to-end checker saw %0d cells, %0d were sent", e2e.cells_sent, plan.cells_planned));
      end
      if (test_name == "path" && e2e.ack_positive == 0) begin
        fail_test("no positive acknowledgement reached a delivered cell's input");
      end
      check_rotations();
      check_case_covers();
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
