// Stimulus planner and pin-level analyser of the switching element testbench.
// Frames are planned in delayed frame-start time; the analyser reads recorded pins only.
// The bench's classes live in this one package file
// verilator lint_off DECLFILENAME
package ucs_element_tb_pkg;

  // Half clock period in bench time units: fine enough to place a reset edge anywhere in a cycle
  localparam int UCS_TB_HALF_PERIOD = 500;

  // One planned edge; fs_dly is the delayed frame start wanted at this edge, rst_n the pin at
  // this edge. arst_fall (non-zero) pulls rst_n low that many time units after this edge, before
  // the next one; arst_check is the delay after the fall at which the outputs are checked.
  // fs_pin is an extra frame start on the pin, which a reset must clear before it leaves the
  // delay line.
  typedef struct {
    bit        rst_n;
    bit        fs_dly;
    bit [31:0] data_in;
    bit [3:0]  ack_from_output;
    bit        route_swap;
    int        arst_fall;
    int        arst_check;
    bit        fs_pin;
  } ucs_tb_cycle_t;

  // One recorded edge: the pins as driven and as read at the falling edge
  typedef struct {
    bit        rst_n;
    bit        frame_start;
    bit [31:0] data_in;
    bit [3:0]  ack_from_output;
    bit        route_swap;
    bit [31:0] data_out;
    bit [3:0]  ack_to_input;
  } ucs_tb_pins_t;

  // One frame as the stimulus wants it, offsets counted from its delayed frame start
  class ucs_tb_frame;
    // The planner reads these through handles, which the unused-signal check does not follow
    // verilator lint_off UNUSEDSIGNAL
    int len;  // te - ts, at least 1
    int ta_off;  // ta - ts; 0 makes an inactive frame
    bit [3:0] req;  // inputs whose active bit is high at ta
    bit [1:0] dest[4];  // output each requester must reach (after any swap)
    bit [3:0] high;  // high-priority requesters
    bit swap;  // route_swap pin at ta
    int late_off[4];  // offset at which a non-requester's active bit rises, 0 = never
    bit [3:0] ts_active;  // inputs whose byte at ts carries an active bit
    bit [3:0] ack_high;  // ack_from_output bits held high over the frame
    int cut_at;  // 0: whole frame; k: only offsets below k are driven
    // verilator lint_on UNUSEDSIGNAL

    function new(int len_cycles = 8, int ta_offset = 0);
      len = len_cycles;
      ta_off = ta_offset;
      req = 4'h0;
      high = 4'h0;
      swap = 1'b0;
      ts_active = 4'h0;
      ack_high = 4'h0;
      cut_at = 0;
      for (int i = 0; i < 4; i++) begin
        dest[i] = 2'(i);
        late_off[i] = 0;
      end
    endfunction
  endclass

  class ucs_tb_stim;
    int fs_delay;
    int nibble_sel;
    int route_swap_en;
    bit random_b0;  // payload bytes carry a random active bit instead of 1
    ucs_tb_cycle_t plan[$];
    bit [31:0] tail;  // byte at te of the last frame, driven at the next frame's ts
    bit [63:0] rng;
    string plan_error;

    function new(int fs_dly, int nib_sel, int swap_en, int unsigned seed);
      fs_delay = fs_dly;
      nibble_sel = nib_sel;
      route_swap_en = swap_en;
      random_b0 = 1'b0;
      tail = 32'h0;
      plan_error = "";
      rng = {32'h9e3779b9, seed} ^ 64'h2545f4914f6cdd1d;
      if (rng == 64'h0) rng = 64'h1;
      void'(rnd());
    endfunction

    // xorshift64*: the stimulus is independent of the simulator's generator
    function bit [31:0] rnd();
      bit [63:0] prod;
      rng ^= rng >> 12;
      rng ^= rng << 25;
      rng ^= rng >> 27;
      prod = rng * 64'h2545f4914f6cdd1d;
      return prod[63:32] ^ prod[31:0];
    endfunction

    function int below(int bound);
      return rnd() % bound;
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    // Byte of input i that the analyser can attribute: bits 2:1 carry the input index.
    // Index arguments are ints of which only the low bits count; raw bits 2:1 are replaced.
    // verilator lint_off UNUSEDSIGNAL
    function bit [7:0] tag_byte(int i, bit [7:0] raw);
      bit [1:0] idx = 2'(i);
      return {raw[7:3], idx, raw[0]};
    endfunction

    // Byte without an active bit, zero half of the time
    function bit [7:0] quiet_byte();
      bit [7:0] r = 8'(rnd());
      return r[7] ? 8'h00 : {r[6:0], 1'b0};
    endfunction

    // Cell byte n after the routing byte: bit 7 set, byte index in 6:3, input in 2:1
    function bit [7:0] payload(int i, int n);
      bit r = 1'(rnd());
      bit [3:0] idx = 4'(n);
      return tag_byte(i, {1'b1, idx, 2'b00, random_b0 ? r : 1'b1});
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // Routing byte with the route field and priority in the selected nibble (assumption A1)
    function bit [7:0] routing_byte(bit [1:0] route, bit high_prio);
      bit [3:0] r = 4'(rnd());
      if (nibble_sel != 0) return {route, high_prio, r, 1'b1};
      return {r, route, high_prio, 1'b1};
    endfunction

    function void add_reset(int cycles);
      for (int k = 0; k < cycles; k++) begin
        ucs_tb_cycle_t c;
        bit [4:0] r = 5'(rnd());
        c.rst_n = 1'b0;
        c.fs_dly = 1'b0;
        c.arst_fall = 0;
        c.arst_check = 0;
        c.fs_pin = 1'b0;
        c.data_in = rnd();
        c.ack_from_output = r[3:0];
        c.route_swap = r[4];
        plan.push_back(c);
      end
      tail = 32'h0;
    endfunction

    // Cycles with no frame start; only meaningful while the element is idle
    function void add_gap(int cycles, bit active_noise);
      for (int k = 0; k < cycles; k++) begin
        ucs_tb_cycle_t c;
        bit [8:0] r = 9'(rnd());
        c.rst_n = 1'b1;
        c.fs_dly = 1'b0;
        c.arst_fall = 0;
        c.arst_check = 0;
        c.fs_pin = 1'b0;
        c.ack_from_output = r[3:0];
        c.route_swap = r[4];
        for (int i = 0; i < 4; i++) begin
          bit [1:0] route = 2'(below(4));
          c.data_in[8*i+:8] = (active_noise && chance(50)) ? routing_byte(route, r[5+i]) :
              quiet_byte();
        end
        if (k == 0) c.data_in = tail;
        plan.push_back(c);
      end
      tail = 32'h0;
    endfunction

    // Byte of input i at offset k (1 .. len) of frame f
    function bit [7:0] frame_byte(ucs_tb_frame f, int i, int k);
      bit swap_eff = route_swap_en != 0 && f.swap;
      bit [1:0] route = f.dest[i] ^ (swap_eff ? 2'b10 : 2'b00);
      if (f.ta_off == 0 || k < f.ta_off) return quiet_byte();
      if (k == f.ta_off) return f.req[i] ? routing_byte(route, f.high[i]) : quiet_byte();
      if (f.req[i]) return payload(i, k - f.ta_off);
      if (f.late_off[i] > f.ta_off && k >= f.late_off[i]) begin
        if (k == f.late_off[i]) return tag_byte(i, routing_byte(route, f.high[i]));
        return payload(i, k - f.late_off[i]);
      end
      return chance(50) ? 8'h00 : tag_byte(i, quiet_byte());
    endfunction

    function void add_frame(ucs_tb_frame f);
      bit [31:0] bytes;
      if (f.len < 1) begin
        plan_error = "frame shorter than one cycle";
        return;
      end
      for (int k = 0; k <= f.len; k++) begin
        ucs_tb_cycle_t c;
        bit [11:0] r = 12'(rnd());
        if (f.cut_at != 0 && k >= f.cut_at) begin
          tail = 32'h0;
          return;
        end
        for (int i = 0; i < 4; i++) begin
          if (k == 0) bytes[8*i+:8] = f.ts_active[i] ? tag_byte(i, {r[11:5], 1'b1}) : tail[8*i+:8];
          else bytes[8*i+:8] = frame_byte(f, i, k);
        end
        if (k == f.len) begin
          tail = bytes;
          return;
        end
        c.rst_n = 1'b1;
        c.fs_dly = (k == 0);
        c.arst_fall = 0;
        c.arst_check = 0;
        c.fs_pin = 1'b0;
        c.data_in = bytes;
        c.ack_from_output = r[3:0] | f.ack_high;
        c.route_swap = (f.ta_off != 0 && k == f.ta_off) ? f.swap : r[4];
        plan.push_back(c);
      end
    endfunction

    // Frame-start pin at edge t: the delayed frame start planned FS_DELAY edges later, or an
    // extra one that a reset clears
    function bit frame_start_pin(int t);
      if (plan[t].fs_pin) return 1'b1;
      if (t + fs_delay >= plan.size()) return 1'b0;
      return plan[t+fs_delay].fs_dly;
    endfunction

    // Reset as the flops see it at edge t: the pin low at the edge, or an asynchronous pulse
    // after it, which leaves the reset state for edge t+1 just as a low pin at edge t does
    function bit reset_at(int t);
      return !plan[t].rst_n || plan[t].arst_fall != 0;
    endfunction

    // Every planned delayed frame start must be producible from the pin (bench self-check)
    function string check_plan();
      if (plan_error != "") return plan_error;
      if (plan.size() < 50) return $sformatf("plan of %0d cycles is too short", plan.size());
      for (int t = 0; t < plan.size(); t++) begin
        bit cleared = 1'b0;
        if (plan[t].arst_fall != 0) begin
          if (!plan[t].rst_n || t + 1 >= plan.size())
            return $sformatf(
                "asynchronous reset after edge %0d: pin already low or no next edge", t
            );
          if (plan[t].arst_fall > UCS_TB_HALF_PERIOD && plan[t+1].rst_n)
            return $sformatf("reset falling late after edge %0d is not low at the next edge", t);
          if (plan[t].arst_fall + plan[t].arst_check > 2 * UCS_TB_HALF_PERIOD - 2)
            return $sformatf("reset check after edge %0d is not inside the cycle", t);
        end
        if (plan[t].fs_pin) begin
          for (int k = t; k <= t + fs_delay && k < plan.size(); k++) cleared |= reset_at(k);
          if (!cleared) return $sformatf("extra frame start at edge %0d is never cleared", t);
        end
        if (!plan[t].fs_dly) continue;
        if (t < fs_delay) return $sformatf("frame start planned at edge %0d before the delay", t);
        for (int k = t - fs_delay; k <= t; k++)
        if (reset_at(k)) return $sformatf("frame start planned at edge %0d lost in a reset", t);
      end
      return "";
    endfunction

    // ------------------------------------------------------------ frame helpers
    function ucs_tb_frame make_frame(int len_cycles, int ta_offset);
      ucs_tb_frame f = new(len_cycles, ta_offset);
      bit [4:0] r = 5'(rnd());
      f.high = r[3:0];
      f.swap = r[4];
      return f;
    endfunction

    // All four inputs on one output
    // verilator lint_off UNUSEDSIGNAL
    // the output index is an int of which only the low bits count
    function ucs_tb_frame all_on_one(int len_cycles, int ta_offset, int out_idx);
      ucs_tb_frame f = make_frame(len_cycles, ta_offset);
      f.req = 4'hf;
      for (int i = 0; i < 4; i++) f.dest[i] = 2'(out_idx);
      return f;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // Each input on its own output, in a random permutation
    function ucs_tb_frame permutation(int len_cycles, int ta_offset);
      ucs_tb_frame f = make_frame(len_cycles, ta_offset);
      f.req = 4'hf;
      for (int i = 0; i < 4; i++) f.dest[i] = 2'(i);
      for (int i = 3; i > 0; i--) begin
        bit [1:0] j = 2'(below(i + 1));
        bit [1:0] tmp = f.dest[i];
        f.dest[i] = f.dest[j];
        f.dest[j] = tmp;
      end
      return f;
    endfunction

    function ucs_tb_frame random_frame(int len_cycles, int ta_offset);
      ucs_tb_frame f = make_frame(len_cycles, ta_offset);
      bit [6:0] r = 7'(rnd());
      f.req = r[3:0];
      if (f.req == 4'h0) f.req = 4'(1 << below(4));
      if (r[4]) begin
        for (int i = 0; i < 4; i++) f.dest[i] = r[6:5];
      end else begin
        for (int i = 0; i < 4; i++) f.dest[i] = 2'(below(4));
      end
      return f;
    endfunction

    function void begin_with_reset();
      add_reset(2 + below(3));
      add_gap(fs_delay + 1 + below(3), 1'b1);
    endfunction

    // A closing inactive frame, long enough for the last active frame to drain
    function void flush();
      ucs_tb_frame f = new(8, 0);
      add_frame(f);
    endfunction

    // ------------------------------------------------------------ directed tests
    function void build_first_edge();
      for (int rep = 0; rep < 4; rep++) begin
        add_reset(2 + rep);
        // the pin frame start then sits on the first edge after reset
        add_gap(fs_delay, 1'b1);
        add_frame(permutation(7 + below(4), 1 + rep % 2));
        add_frame(permutation(6 + below(4), 1 + below(3)));
        add_frame(random_frame(6 + below(4), 1 + below(3)));
      end
      flush();
    endfunction

    function void build_inactive();
      begin_with_reset();
      for (int n = 0; n < 40; n++) begin
        if (n % 6 == 5) begin
          add_frame(permutation(6 + below(5), 1 + below(3)));
        end else begin
          ucs_tb_frame f = make_frame(1 + below(12), 0);
          f.ts_active = chance(30) ? 4'(rnd()) : 4'h0;
          add_frame(f);
        end
      end
      flush();
    endfunction

    function void build_mixed_prio();
      begin_with_reset();
      for (int rep = 0; rep < 2; rep++)
      for (int o = 0; o < 4; o++)
      for (int combo = 0; combo < 16; combo++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = all_on_one(ta_offset + 3 + below(5), ta_offset, o);
        f.high = 4'(combo);
        add_frame(f);
      end
      flush();
    endfunction

    function void build_all_pairs();
      begin_with_reset();
      for (int i = 0; i < 4; i++)
      for (int o = 0; o < 4; o++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = make_frame(ta_offset + 3 + below(5), ta_offset);
        f.req = 4'(1 << i);
        f.dest[i] = 2'(o);
        add_frame(f);
      end
      for (int shift = 0; shift < 4; shift++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = make_frame(ta_offset + 3 + below(5), ta_offset);
        f.req = 4'hf;
        for (int i = 0; i < 4; i++) f.dest[i] = 2'(i + shift);
        add_frame(f);
      end
      flush();
    endfunction

    function void build_contest_all();
      begin_with_reset();
      // every output busy at once, through all 24 permutations
      for (int n = 0; n < 24; n++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = make_frame(ta_offset + 3 + below(4), ta_offset);
        int pool[$] = '{0, 1, 2, 3};
        int code = n;
        f.req = 4'hf;
        for (int i = 0; i < 4; i++) begin
          int pick = code % (4 - i);
          code = code / (4 - i);
          f.dest[i] = 2'(pool[pick]);
          pool.delete(pick);
        end
        add_frame(f);
      end
      // two outputs contested at once, every ordered pair, every 2+2 split
      for (int a = 0; a < 4; a++)
      for (int b = 0; b < 4; b++) begin
        if (a == b) continue;
        for (int split = 0; split < 3; split++) begin
          int ta_offset = 1 + below(3);
          ucs_tb_frame f = make_frame(ta_offset + 3 + below(4), ta_offset);
          f.req = 4'hf;
          f.dest[0] = 2'(a);
          for (int i = 1; i < 4; i++) f.dest[i] = 2'((i == split + 1) ? a : b);
          add_frame(f);
        end
      end
      // three on one output, one elsewhere
      for (int o = 0; o < 4; o++)
      for (int lone = 0; lone < 4; lone++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = all_on_one(ta_offset + 3 + below(4), ta_offset, o);
        f.dest[lone] = 2'(o + 1 + below(3));
        add_frame(f);
      end
      flush();
    endfunction

    function void build_swap();
      bit swap_level = 1'b0;
      begin_with_reset();
      for (int rep = 0; rep < 2; rep++)
      for (int route = 0; route < 4; route++)
      for (int i = 0; i < 4; i++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = make_frame(ta_offset + 3 + below(4), ta_offset);
        bit swap_eff;
        f.swap = swap_level;
        swap_eff = route_swap_en != 0 && swap_level;
        f.req = 4'(1 << i);
        f.dest[i] = 2'(route) ^ (swap_eff ? 2'b10 : 2'b00);
        add_frame(f);
        swap_level = !swap_level;
      end
      for (int n = 0; n < 16; n++) begin
        ucs_tb_frame f = (n % 2 == 0) ? permutation(
            7, 1 + below(3)
        ) : random_frame(
            7, 1 + below(3)
        );
        f.swap = swap_level;
        add_frame(f);
        swap_level = !swap_level;
      end
      flush();
    endfunction

    function void build_short_frames();
      begin_with_reset();
      for (int rep = 0; rep < 4; rep++)
      for (int after_ta = 1; after_ta <= 5; after_ta++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = chance(
            50
        ) ? all_on_one(
            ta_offset + after_ta, ta_offset, below(4)
        ) : permutation(
            ta_offset + after_ta, ta_offset
        );
        add_frame(f);
        if (rep % 2 == 1) add_frame(all_on_one(8, 1 + below(3), below(4)));
      end
      flush();
    endfunction

    // ------------------------------------------------------------ bad input
    function void build_bad_cut();
      begin_with_reset();
      for (int rep = 0; rep < 12; rep++) begin
        int o = below(4);
        int ta_offset = 1 + below(3);
        add_frame(all_on_one(ta_offset + 1 + rep % 2, ta_offset, o));
        add_frame(all_on_one(ta_offset + 4 + below(3), ta_offset, o));
        if (rep % 3 == 2) add_frame(permutation(ta_offset + 1 + below(2), ta_offset));
      end
      flush();
    endfunction

    function void build_bad_held();
      begin_with_reset();
      for (int held = 2; held <= 7; held++) begin
        add_frame(all_on_one(8 + below(3), 1 + below(3), below(4)));
        for (int k = 0; k < held - 1; k++) begin
          ucs_tb_frame f = new(1, 0);
          f.ts_active = 4'(rnd());
          add_frame(f);
        end
        add_frame(all_on_one(7 + below(3), 1 + below(3), below(4)));
        add_frame(permutation(7, 1));
      end
      flush();
    endfunction

    function void build_bad_late();
      begin_with_reset();
      for (int n = 0; n < 24; n++) begin
        int ta_offset = 1 + below(3);
        ucs_tb_frame f = random_frame(ta_offset + 6 + below(4), ta_offset);
        if (n % 4 == 0) f.req = 4'(1 << below(4));
        for (int i = 0; i < 4; i++) begin
          if (!f.req[i]) f.late_off[i] = ta_offset + 1 + below(5);
          // a late input asking for a requested output must not disturb it
          if (!f.req[i] && chance(50)) f.dest[i] = f.dest[(i+1)%4];
        end
        add_frame(f);
      end
      flush();
    endfunction

    function void build_bad_early();
      for (int rep = 0; rep < 4; rep++) begin
        add_reset(1 + rep);
        add_gap(fs_delay + 4 + below(4), 1'b1);
        add_frame(all_on_one(8, 1 + below(3), below(4)));
        add_frame(permutation(8, 1 + below(3)));
      end
      flush();
    endfunction

    function void build_bad_ts_active();
      begin_with_reset();
      for (int n = 0; n < 30; n++) begin
        ucs_tb_frame f;
        int ta_offset = 1 + below(3);
        case (n % 3)
          0: f = make_frame(2 + below(8), 0);
          1: f = random_frame(ta_offset + 3 + below(5), ta_offset);
          default: f = all_on_one(ta_offset + 3 + below(5), ta_offset, below(4));
        endcase
        f.ts_active = 4'(rnd());
        if (f.ts_active == 4'h0) f.ts_active = 4'hf;
        add_frame(f);
      end
      flush();
    endfunction

    // Very long frames: the frame counters must saturate, not wrap
    function void build_bad_long();
      begin_with_reset();
      for (int n = 0; n < 6; n++) begin
        int ta_offset = 1 + below(3);
        add_frame(all_on_one(ta_offset + 60 + below(300), ta_offset, below(4)));
        add_frame(permutation(ta_offset + 5, ta_offset));
        add_frame(make_frame(200 + below(100), 0));
      end
      flush();
    endfunction

    // ------------------------------------------------------------ reset in operation
    function void build_reset_mid();
      begin_with_reset();
      for (int point = 0; point < 8; point++)
      for (int rep = 0; rep < 2; rep++) begin
        int ta_offset = 1 + below(3);
        int len_cycles = ta_offset + 8;
        int cut_points[8] = '{
            1,
            ta_offset,
            ta_offset + 1,
            ta_offset + 2,
            ta_offset + 3,
            ta_offset + 5,
            len_cycles - 1,
            len_cycles
        };
        ucs_tb_frame f = all_on_one(len_cycles, ta_offset, below(4));
        if (rep == 1) f = permutation(len_cycles, ta_offset);
        f.cut_at = cut_points[point];
        add_frame(f);
        add_reset(1 + below(3));
        add_gap(fs_delay + below(3), 1'b1);
        add_frame(all_on_one(7 + below(3), 1 + below(2), below(4)));
      end
      flush();
    endfunction

    // ------------------------------------------------------------ asynchronous reset
    // Reset pulse that falls at a random point of the cycle after the last planned edge and
    // holds the pin low over low_edges rising edges. A fall in the first half is released at
    // the next falling edge when low_edges is 0, spanning no rising edge; a fall in the second
    // half comes after the bench drove that falling edge, so the pin is low at the next rising
    // edge already. The fall keeps clear of the falling edge and of the last units before the
    // rising edge, where the bench reads the pins.
    function void add_arst(bit second_half, int low_edges);
      int last = plan.size() - 1;
      int fall = second_half ? UCS_TB_HALF_PERIOD + 2 + below(
          UCS_TB_HALF_PERIOD - 24
      ) : 1 + below(
          UCS_TB_HALF_PERIOD - 3
      );
      plan[last].arst_fall  = fall;
      plan[last].arst_check = 1 + below(20);
      add_reset((second_half && low_edges < 1) ? 1 : low_edges);
    endfunction

    // Frames cut by asynchronous reset pulses of every kind, mostly in the data window, a
    // third of them with a frame start still in the delay line; after each, active bytes
    // without a frame start, which the idle element must ignore, and a normal frame.
    function void build_arst();
      random_b0 = 1'b1;
      begin_with_reset();
      for (int n = 0; n < 48; n++) begin
        int ta_offset = 1 + below(3);
        int len_cycles = ta_offset + 6 + below(6);
        int kind = n % 4;
        ucs_tb_frame f = (n % 2 == 0) ? all_on_one(
            len_cycles, ta_offset, below(4)
        ) : permutation(
            len_cycles, ta_offset
        );
        f.ack_high = 4'(rnd());
        f.cut_at = (n % 3 == 2) ? 2 + below(len_cycles - 1) :
            ta_offset + 5 + below(len_cycles - ta_offset - 4);
        add_frame(f);
        if ((n / 4) % 3 == 1) plan[plan.size()-1-below((fs_delay>0)?fs_delay : 1)].fs_pin = 1'b1;
        case (kind)
          0: add_arst(1'b0, 0);
          1: add_arst(1'b1, 1);
          2: add_arst(1'b0, 1 + below(4));
          default: add_arst(1'b1, 2 + below(3));
        endcase
        add_gap(fs_delay + 8 + below(3), 1'b1);
        add_frame(all_on_one(7 + below(3), 1 + below(2), below(4)));
      end
      flush();
    endfunction

    // ------------------------------------------------------------ random streams
    function void add_random_frames(int frames, bit allow_reset);
      for (int n = 0; n < frames; n++) begin
        int kind = below(100);
        int ta_offset = 1 + below(4);
        ucs_tb_frame f;
        if (kind < 8) begin
          f = make_frame(1 + below(10), 0);
        end else if (kind < 14) begin
          int held = 2 + below(4);
          for (int k = 0; k < held - 1; k++) begin
            ucs_tb_frame h = new(1, 0);
            h.ts_active = chance(50) ? 4'(rnd()) : 4'h0;
            add_frame(h);
          end
          f = random_frame(ta_offset + 3 + below(8), ta_offset);
        end else if (kind < 26) begin
          f = random_frame(ta_offset + 1 + below(2), ta_offset);
        end else if (kind < 34) begin
          f = random_frame(ta_offset + 3, ta_offset);
        end else begin
          f = random_frame(ta_offset + 3 + below(10), ta_offset);
        end
        if (f.ta_off != 0) begin
          for (int i = 0; i < 4; i++)
          if (!f.req[i] && chance(15)) f.late_off[i] = ta_offset + 1 + below(4);
        end
        if (chance(10)) f.ts_active = 4'(rnd());
        if (chance(25)) f.ack_high = 4'(rnd());
        if (allow_reset && chance(3)) begin
          f.cut_at = 1 + below(f.len + 1);
          add_frame(f);
          add_reset(1 + below(3));
          add_gap(fs_delay + below(3), 1'b1);
        end else begin
          add_frame(f);
        end
      end
    endfunction

    function void build_random();
      random_b0 = 1'b1;
      begin_with_reset();
      add_random_frames(300, 1'b1);
      flush();
    endfunction

    function void build_rand_init();
      random_b0 = 1'b1;
      add_reset(2);
      add_gap(fs_delay + 1, 1'b1);
      add_random_frames(80, 1'b0);
      flush();
    endfunction

    // No reset at all: the pin frame start stays low until the first planned frame
    function void build_no_reset();
      random_b0 = 1'b1;
      add_gap(fs_delay + 3 + below(6), 1'b1);
      add_random_frames(120, 1'b0);
      flush();
    endfunction

    function void build_fairness(int out_idx, int frames);
      begin_with_reset();
      for (int n = 0; n < frames; n++) begin
        int ta_offset = 1 + below(2);
        ucs_tb_frame f = all_on_one(ta_offset + 3 + below(2), ta_offset, out_idx);
        f.high = chance(50) ? 4'hf : 4'h0;
        f.ack_high = 4'(1 << out_idx);
        add_frame(f);
      end
      begin
        ucs_tb_frame f = new(8, 0);
        f.ack_high = 4'(1 << out_idx);
        add_frame(f);
      end
    endfunction
  endclass

  // Frame timing, requests and winners measured from the pins (independent of the model)
  class ucs_tb_analyser;
    int fs_delay;
    int nibble_sel;
    int strip_route;
    int route_swap_en;
    int fair_out;  // output under the fairness measurement, -1 for none

    // cover counts
    int win[4][4];
    int high_beats_low;
    int cut_ta1;
    int cut_ta2;
    int fs_held;
    int late_active;
    int after_ta[6];
    int reset_in_frame;
    int reset_in_window;
    int swap_route[4];
    int noswap_route[4];
    int early_active;
    int active_at_ts;
    int active_at_ts_inactive;
    int inactive_frames;
    int all_busy;
    int contested[4];
    int first_edge;
    int first_edge_full;
    int committed;
    int longest_after_ta;
    // checks
    int winner_violations;
    int priority_checked;
    int priority_violations;
    int ack_violations;
    // fairness
    int fair_frames;
    int fair_wins[4];
    int fair_max_wait;
    int fair_violations;
    string notes[$];

    local int first_edge_ts[$];
    local int wait_count[4];

    function new(int fs_dly, int nib_sel, int strip, int swap_en);
      fs_delay = fs_dly;
      nibble_sel = nib_sel;
      strip_route = strip;
      route_swap_en = swap_en;
      fair_out = -1;
      high_beats_low = 0;
      cut_ta1 = 0;
      cut_ta2 = 0;
      fs_held = 0;
      late_active = 0;
      reset_in_frame = 0;
      reset_in_window = 0;
      early_active = 0;
      active_at_ts = 0;
      active_at_ts_inactive = 0;
      inactive_frames = 0;
      all_busy = 0;
      first_edge = 0;
      first_edge_full = 0;
      committed = 0;
      longest_after_ta = 0;
      winner_violations = 0;
      priority_checked = 0;
      priority_violations = 0;
      ack_violations = 0;
      fair_frames = 0;
      fair_max_wait = 0;
      fair_violations = 0;
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) win[a][b] = 0;
        swap_route[a] = 0;
        noswap_route[a] = 0;
        contested[a] = 0;
        fair_wins[a] = 0;
        wait_count[a] = 0;
      end
      for (int k = 0; k < 6; k++) after_ta[k] = 0;
    endfunction

    local function void note(string msg);
      if (notes.size() < 8) notes.push_back(msg);
    endfunction

    // Only the active bit of each byte matters here
    // verilator lint_off UNUSEDSIGNAL
    local function bit any_active(bit [31:0] bytes);
      return bytes[0] | bytes[8] | bytes[16] | bytes[24];
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // Delayed frame start by the specification's convention section
    local function bit delayed_fs(const ref ucs_tb_pins_t rec[$], int t);
      if (!rec[t].rst_n) return 1'b0;
      if (t < fs_delay) return 1'b0;
      for (int k = t - fs_delay; k < t; k++) if (!rec[k].rst_n) return 1'b0;
      return rec[t-fs_delay].frame_start;
    endfunction

    function void analyse(const ref ucs_tb_pins_t rec[$]);
      bit in_frame = 1'b0;
      bit idle_after_reset = 1'b0;
      int ts = 0;
      int ta = -1;

      bit fs_dly_prev = 1'b0;
      for (int t = 0; t < rec.size(); t++) begin
        bit fs_dly = delayed_fs(rec, t);
        if (!rec[t].rst_n) begin
          if (in_frame) reset_in_frame++;
          if (in_frame && ta >= 0 && (t == ta + 1 || t == ta + 2)) reset_in_window++;
          in_frame = 1'b0;
          idle_after_reset = 1'b1;
          fs_dly_prev = 1'b0;
          continue;
        end
        if (t > 0 && !rec[t-1].rst_n && rec[t].frame_start) begin
          first_edge++;
          first_edge_ts.push_back(t + fs_delay);
        end
        if (fs_dly) begin
          if (in_frame) close_frame(rec, ts, ta, t);
          if (fs_dly_prev) fs_held++;
          in_frame = 1'b1;
          idle_after_reset = 1'b0;
          ts = t;
          ta = -1;
        end else if (in_frame && ta < 0 && any_active(rec[t].data_in)) begin
          ta = t;
        end else if (!in_frame && idle_after_reset && any_active(rec[t].data_in)) begin
          early_active++;
        end
        fs_dly_prev = fs_dly;
      end
    endfunction

    local function void close_frame(const ref ucs_tb_pins_t rec[$], input int ts, input int ta,
                                    input int te);
      bit [3:0] req_of[4];
      bit [3:0] high_of[4];
      int winner[4];
      int lat = (strip_route != 0) ? 2 : 3;
      int t_obs = ta + 5;
      bit fair_frame;
      if (any_active(rec[ts].data_in)) begin
        active_at_ts++;
        if (ta < 0) active_at_ts_inactive++;
      end
      if (ta < 0) begin
        inactive_frames++;
        return;
      end
      if (te - ta <= 5) after_ta[te-ta]++;
      if (te - ta > longest_after_ta) longest_after_ta = te - ta;
      if (te - ta == 1) cut_ta1++;
      if (te - ta == 2) cut_ta2++;
      for (int o = 0; o < 4; o++) begin
        req_of[o]  = 4'h0;
        high_of[o] = 4'h0;
      end
      for (int i = 0; i < 4; i++) begin
        bit active = rec[ta].data_in[8*i];
        bit [1:0] route = rec[ta].data_in[8*i+((nibble_sel!=0)?6 : 2)+:2];
        bit prio = rec[ta].data_in[8*i+((nibble_sel!=0)?5 : 1)];
        bit swapped = route_swap_en != 0 && rec[ta].route_swap;
        bit [1:0] out_idx = route ^ (swapped ? 2'b10 : 2'b00);
        if (!active) begin
          for (int t = ta + 1; t < te; t++)
          if (rec[t].data_in[8*i]) begin
            late_active++;
            break;
          end
          continue;
        end
        req_of[out_idx][i]  = 1'b1;
        high_of[out_idx][i] = prio;
        if (rec[ta].route_swap) swap_route[route]++;
        else noswap_route[route]++;
      end
      // A frame cut in the decision window commits nothing
      if (te - ta < 3) return;
      if (t_obs >= rec.size()) return;
      for (int t = ta; t <= t_obs; t++) if (!rec[t].rst_n) return;
      committed++;
      for (int o = 0; o < 4; o++) begin
        bit [7:0] seen = rec[t_obs].data_out[8*o+:8];
        bit [3:0] eligible = (high_of[o] != 0) ? high_of[o] : req_of[o];
        winner[o] = -1;
        if (seen != 8'h00) begin
          winner[o] = int'(seen[2:1]);
          if (rec[t_obs-lat].data_in[8*winner[o]+:8] != seen) begin
            note($sformatf(
                 "frame ts %0d ta %0d: output %0d byte %02x at edge %0d is no input's",
                 ts,
                 ta,
                 o,
                 seen,
                 t_obs
                 ));
            winner_violations++;
            winner[o] = -2;
          end
        end
        if ($countones(req_of[o]) >= 2) contested[o]++;
        if (req_of[o] == 4'h0) begin
          if (winner[o] != -1) begin
            note($sformatf(
                 "frame ts %0d ta %0d: output %0d carries data with no requester", ts, ta, o));
            winner_violations++;
          end
        end else if (winner[o] < 0 || !eligible[winner[o]]) begin
          note($sformatf(
               "frame ts %0d ta %0d: output %0d winner %0d not eligible (req %b high %b)",
               ts,
               ta,
               o,
               winner[o],
               req_of[o],
               high_of[o]
               ));
          winner_violations++;
        end
        if (high_of[o] != 0) begin
          priority_checked++;
          if (winner[o] < 0 || !high_of[o][winner[o]]) priority_violations++;
        end
        if (winner[o] >= 0) begin
          win[o][winner[o]]++;
          if (high_of[o] != 0 && (req_of[o] & ~high_of[o]) != 0 && high_of[o][winner[o]])
            high_beats_low++;
        end
      end
      if (winner[0] >= 0 && winner[1] >= 0 && winner[2] >= 0 && winner[3] >= 0) all_busy++;
      foreach (first_edge_ts[k])
      if (first_edge_ts[k] == ts && winner[0] >= 0 && winner[1] >= 0 && winner[2] >= 0 &&
          winner[3] >= 0)
        first_edge_full++;
      // acknowledgement of the first window edge, from the winners seen on the data pins
      for (int i = 0; i < 4; i++) begin
        bit expect_ack = 1'b0;
        for (int o = 0; o < 4; o++)
        if (winner[o] == i) expect_ack = rec[t_obs-2].ack_from_output[o];
        if (rec[t_obs].ack_to_input[i] != expect_ack) begin
          note($sformatf(
               "frame ts %0d ta %0d: ack_to_input[%0d] is %0d at edge %0d, pins imply %0d",
               ts,
               ta,
               i,
               rec[t_obs].ack_to_input[i],
               t_obs,
               expect_ack
               ));
          ack_violations++;
        end
      end
      // fairness: four equal-priority requesters on the measured output
      fair_frame = fair_out >= 0 && req_of[fair_out] == 4'hf &&
          (high_of[fair_out] == 4'h0 || high_of[fair_out] == 4'hf);
      if (fair_frame) begin
        int w = winner[fair_out];
        fair_frames++;
        // with its output's acknowledgement high, the winner alone must see it
        if (w < 0 || (rec[t_obs-2].ack_from_output[fair_out] &&
                      rec[t_obs].ack_to_input != 4'(1 << w))) begin
          fair_violations++;
        end else begin
          fair_wins[w]++;
          for (int i = 0; i < 4; i++) begin
            if (i == w) begin
              wait_count[i] = 0;
            end else begin
              wait_count[i]++;
              if (wait_count[i] > fair_max_wait) fair_max_wait = wait_count[i];
            end
          end
        end
      end
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
