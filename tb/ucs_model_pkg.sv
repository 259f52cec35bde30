// Frame-level reference models of the switching element and of the 16x16 fabric, written
// from the specification's pin tables (frame timing, routing byte, arbitration, reset and
// power-up, fabric). They consume the pins edge by edge and predict every output pin.
package ucs_model_pkg;

  // Timestamp of the pseudo frame that stands for "before the first frame start"
  localparam int UCS_MODEL_NEVER = -(1 << 30);
  // Winner-set bit meaning "no winner" (bits 0..3 are the inputs)
  localparam int UCS_MODEL_NONE = 4;

  // Frame state of the element model
  localparam int UCS_MODEL_IDLE = 0;  // after reset, until the first delayed frame start
  localparam int UCS_MODEL_WAIT = 1;  // inside a frame, no active bit yet
  localparam int UCS_MODEL_DECIDED = 2;  // decision taken at ta
  localparam int UCS_MODEL_LOST = 3;  // frame timing unknown (power-up or an unknown active bit)

  // Port index of the bench-facing API, checked
  function automatic bit [1:0] ucs_model_port(int index);
    if (index < 0 || index > 3) $fatal(1, "ucs_model_pkg: port index %0d out of range", index);
    return index[1:0];
  endfunction

  // One record per delayed frame start, plus one pseudo frame after reset or power-up.
  // The record governing output edge t is the latest one with ts <= t-3 (strip data, acks)
  // or ts <= t-4 (forward data): that is how the frames' output intervals tile.
  typedef struct packed {
    int ts;
    int ta;  // -1 while the frame has no active bit
    bit unknown;  // frame timing unknown: every output over its interval is unknown
    bit [3:0][4:0] win_set;  // per output: the inputs that may have won it, bit 4 = none
    bit [3:0][4:0] hold_set;  // per input: the outputs it may hold, bit 4 = none
  } ucs_model_frame_t;

  // Behavioural model of one switching element (any parameter combination)
  // Both model classes live in this one package file.
  // verilator lint_off DECLFILENAME
  class ucs_element_model;
    local int fs_delay_p;
    local int nibble_sel_p;
    local int strip_route_p;
    local int route_swap_en_p;

    // Index of the edge that get_outputs describes and step consumes next
    local int now;
    // Frame start delay line: fs_line[k] = frame_start(now-1-k), cleared by reset
    local bit [15:0] fs_line;
    // Pin history indexed by edge modulo 4, with the known bits of each sample
    local bit [31:0] din_hist[4];
    local bit [31:0] din_known_hist[4];
    local bit [3:0] ack_hist[4];
    local bit [3:0] ack_known_hist[4];

    local int frame_state;
    local ucs_model_frame_t frames[$];
    local int cur_ta;
    local bit commit_done;
    // Round-robin pointer of each output as the set of values it may hold (one-hot = known)
    local bit [3:0] last_set[4];
    local bit [3:0] pend_last_set[4];

    // rst_n handed to get_outputs at the current edge, so that known_mask agrees with it
    local int query_edge;
    local bit query_rst_n;
    // Latest prediction
    local bit [31:0] pred_data;
    local bit [31:0] pred_data_known;
    local bit [3:0] pred_ack;
    local bit [3:0] pred_ack_known;

    // Statistics: the model's own view
    local int n_frames_started;
    local int n_frames_active;
    local int n_frames_committed;
    local int n_frames_cut;
    local int n_wins[4][4];
    local int last_winner_q[4];
    local int decision_winner_q[4];
    local bit evt_frame_start;
    local bit evt_decide;
    local bit evt_commit;
    local bit evt_cut;

    function new(int fs_delay = 0, int nibble_sel = 0, int strip_route = 1, int route_swap_en = 0);
      if (fs_delay < 0 || fs_delay > 15) $fatal(1, "ucs_element_model: FS_DELAY %0d", fs_delay);
      fs_delay_p = fs_delay;
      nibble_sel_p = nibble_sel;
      strip_route_p = strip_route;
      route_swap_en_p = route_swap_en;
      now = 0;
      query_edge = -1;
      query_rst_n = 1'b1;
      for (int k = 0; k < 4; k++) begin
        din_hist[k] = '0;
        din_known_hist[k] = '0;
        ack_hist[k] = '0;
        ack_known_hist[k] = '0;
      end
      clear_stats();
      reset_state();
    endfunction

    // ---------------------------------------------------------------- state changes

    // The reset state of the specification's reset section
    local function void reset_state();
      ucs_model_frame_t idle_frame;
      fs_line = '0;
      idle_frame = empty_frame(UCS_MODEL_NEVER);
      frames.delete();
      frames.push_back(idle_frame);
      frame_state = UCS_MODEL_IDLE;
      cur_ta = -1;
      commit_done = 1'b1;
      for (int o = 0; o < 4; o++) begin
        last_set[o] = 4'b1000;
        pend_last_set[o] = 4'b1000;
        last_winner_q[o] = -1;
        decision_winner_q[o] = -1;
      end
    endfunction

    // Arbitrary register contents, no reset: call before the first step
    function void power_up_unknown();
      ucs_model_frame_t lost_frame;
      fs_line = '0;
      lost_frame = empty_frame(UCS_MODEL_NEVER);
      lost_frame.unknown = 1'b1;
      frames.delete();
      frames.push_back(lost_frame);
      frame_state = UCS_MODEL_LOST;
      cur_ta = -1;
      commit_done = 1'b1;
      for (int o = 0; o < 4; o++) begin
        last_set[o] = 4'b1111;
        pend_last_set[o] = 4'b1111;
        last_winner_q[o] = -1;
        decision_winner_q[o] = -1;
      end
    endfunction

    function void clear_stats();
      n_frames_started = 0;
      n_frames_active = 0;
      n_frames_committed = 0;
      n_frames_cut = 0;
      for (int i = 0; i < 4; i++) for (int o = 0; o < 4; o++) n_wins[i][o] = 0;
      evt_frame_start = 1'b0;
      evt_decide = 1'b0;
      evt_commit = 1'b0;
      evt_cut = 1'b0;
    endfunction

    local function ucs_model_frame_t empty_frame(int ts);
      ucs_model_frame_t frame;
      frame.ts = ts;
      frame.ta = -1;
      frame.unknown = 1'b0;
      for (int k = 0; k < 4; k++) begin
        frame.win_set[k]  = 5'b10000;
        frame.hold_set[k] = 5'b10000;
      end
      return frame;
    endfunction

    // First eligible input in the order last+1, last+2, last+3, last
    local function bit [1:0] round_robin(bit [3:0] eligible, bit [1:0] last);
      for (int k = 1; k <= 4; k++) begin
        bit [1:0] cand;
        cand = last + 2'(k);
        if (eligible[cand]) return cand;
      end
      return last;
    endfunction

    // Decision at ta from the routing bytes and the swap pin sampled at this edge
    local function void decide(bit [31:0] data_in, bit [31:0] data_known, bit route_swap);
      // status[j][o]: bit 0 input j may not request o, bit 1 may request o at low priority,
      // bit 2 may request o at high priority
      bit [2:0] status[4][4];
      bit swap_on;
      ucs_model_frame_t frame;
      swap_on = (route_swap_en_p != 0) && route_swap;
      for (int j = 0; j < 4; j++) begin
        bit active_v;
        bit active_k;
        bit [3:1] nib_v;
        bit [3:1] nib_k;
        bit [3:0] route_poss;
        bit low_ok;
        bit high_ok;
        active_v = data_in[8*j];
        active_k = data_known[8*j];
        // nibble bit 0 is the active bit (first nibble) or unused (second nibble)
        nib_v = (nibble_sel_p != 0) ? data_in[8*j+5+:3] : data_in[8*j+1+:3];
        nib_k = (nibble_sel_p != 0) ? data_known[8*j+5+:3] : data_known[8*j+1+:3];
        for (int r = 0; r < 4; r++) begin
          bit [1:0] route_r;
          route_r = 2'(r);
          route_poss[r] = ((route_r ^ nib_v[3:2]) & nib_k[3:2]) == 2'b00;
        end
        low_ok  = !nib_k[1] || !nib_v[1];
        high_ok = !nib_k[1] || nib_v[1];
        for (int o = 0; o < 4; o++) begin
          int r;
          r = swap_on ? (o ^ 2) : o;
          if (active_k && !active_v) begin
            status[j][o] = 3'b001;
          end else begin
            status[j][o][0] = !active_k || ((route_poss & ~(4'b0001 << r)) != 4'b0000);
            status[j][o][1] = route_poss[r] && low_ok;
            status[j][o][2] = route_poss[r] && high_ok;
          end
        end
      end
      frame = frames[frames.size()-1];
      frame.ta = now;
      for (int o = 0; o < 4; o++) begin
        bit [4:0] win;
        bit [3:0] next_last;
        win = '0;
        next_last = '0;
        // Every combination of the four inputs' status towards o (one in normal operation)
        for (int combo = 0; combo < 81; combo++) begin
          int rest;
          bit [3:0] req;
          bit [3:0] high;
          bit [3:0] eligible;
          bit possible;
          rest = combo;
          req = '0;
          high = '0;
          possible = 1'b1;
          for (int j = 0; j < 4; j++) begin
            int choice;
            choice = rest % 3;
            rest   = rest / 3;
            if (!status[j][o][choice]) possible = 1'b0;
            if (choice >= 1) req[j] = 1'b1;
            if (choice == 2) high[j] = 1'b1;
          end
          if (possible) begin
            eligible = (high != 4'b0000) ? high : req;
            for (int last = 0; last < 4; last++) begin
              if (last_set[o][last]) begin
                if (eligible == 4'b0000) begin
                  win[UCS_MODEL_NONE] = 1'b1;
                  next_last[last] = 1'b1;
                end else begin
                  bit [1:0] winner;
                  winner = round_robin(eligible, 2'(last));
                  win[{1'b0, winner}] = 1'b1;
                  next_last[winner] = 1'b1;
                end
              end
            end
          end
        end
        frame.win_set[o] = win;
        pend_last_set[o] = next_last;
        decision_winner_q[o] = single_winner(win);
      end
      for (int i = 0; i < 4; i++) begin
        bit surely_holds;
        surely_holds = 1'b0;
        for (int o = 0; o < 4; o++) begin
          frame.hold_set[i][o] = frame.win_set[o][i];
          if (frame.win_set[o] == (5'b00001 << i)) surely_holds = 1'b1;
        end
        frame.hold_set[i][UCS_MODEL_NONE] = !surely_holds;
      end
      frames[frames.size()-1] = frame;
      cur_ta = now;
      commit_done = 1'b0;
      frame_state = UCS_MODEL_DECIDED;
      n_frames_active++;
      evt_decide = 1'b1;
    endfunction

    // Winner if the set names exactly one input, else -1 (none or unknown)
    local function int single_winner(bit [4:0] win);
      for (int i = 0; i < 4; i++) begin
        if (win == (5'b00001 << i)) return i;
      end
      return -1;
    endfunction

    local function void commit();
      for (int o = 0; o < 4; o++) begin
        int winner;
        last_set[o] = pend_last_set[o];
        winner = single_winner(frames[frames.size()-1].win_set[o]);
        last_winner_q[o] = winner;
        if (winner >= 0) n_wins[winner][o]++;
      end
      commit_done = 1'b1;
      n_frames_committed++;
      evt_commit = 1'b1;
    endfunction

    // Consume the pins sampled at edge now, with the known bits of the data and ack inputs
    // (all ones for an element driven from pins; the fabric passes unknown link bits).
    function void step_x(input bit rst_n, input bit frame_start, input bit [31:0] data_in,
                         input bit [31:0] data_known, input bit [3:0] ack_from_output,
                         input bit [3:0] ack_known, input bit route_swap);
      bit fs_dly;
      din_hist[now&3] = data_in;
      din_known_hist[now&3] = data_known;
      ack_hist[now&3] = ack_from_output;
      ack_known_hist[now&3] = ack_known;
      evt_frame_start = 1'b0;
      evt_decide = 1'b0;
      evt_commit = 1'b0;
      evt_cut = 1'b0;
      if (!rst_n) begin
        reset_state();
      end else begin
        fs_dly  = (fs_delay_p == 0) ? frame_start : fs_line[fs_delay_p-1];
        fs_line = {fs_line[14:0], frame_start};
        if (fs_dly) begin
          // te of the running frame; a frame start at ta+1 or ta+2 cuts the decision
          if (frame_state == UCS_MODEL_DECIDED && !commit_done) begin
            n_frames_cut++;
            evt_cut = 1'b1;
          end
          frames.push_back(empty_frame(now));
          frame_state = UCS_MODEL_WAIT;
          commit_done = 1'b1;
          n_frames_started++;
          evt_frame_start = 1'b1;
        end else if (frame_state == UCS_MODEL_WAIT) begin
          bit any_active;
          bit any_unknown;
          any_active  = 1'b0;
          any_unknown = 1'b0;
          for (int j = 0; j < 4; j++) begin
            if (data_known[8*j] && data_in[8*j]) any_active = 1'b1;
            if (!data_known[8*j]) any_unknown = 1'b1;
          end
          if (any_active) begin
            decide(data_in, data_known, route_swap);
          end else if (any_unknown) begin
            // Whether this edge is ta is unknown: lose the frame and every pointer
            ucs_model_frame_t frame;
            frame = frames[frames.size()-1];
            frame.unknown = 1'b1;
            frames[frames.size()-1] = frame;
            frame_state = UCS_MODEL_LOST;
            for (int o = 0; o < 4; o++) begin
              last_set[o] = 4'b1111;
              last_winner_q[o] = -1;
              decision_winner_q[o] = -1;
            end
          end
        end else if (frame_state == UCS_MODEL_DECIDED && !commit_done && now == cur_ta + 2) begin
          // no frame start at ta+1 (the frame would have ended) nor at ta+2 (this branch)
          commit();
        end
      end
      now++;
      // Drop records that no output edge from now on can select
      while (frames.size() > 1 && frames[1].ts <= now - 4) void'(frames.pop_front());
    endfunction

    function void step(input bit rst_n, input bit frame_start, input bit [31:0] data_in,
                       input bit [3:0] ack_from_output, input bit route_swap);
      step_x(rst_n, frame_start, data_in, '1, ack_from_output, '1, route_swap);
    endfunction

    // ---------------------------------------------------------------- predictions

    // Index of the latest record with ts <= limit; -1 if none (then nothing is known)
    local function int governing_index(int limit);
      for (int k = frames.size() - 1; k >= 0; k--) begin
        if (frames[k].ts <= limit) return k;
      end
      return -1;
    endfunction

    // Value and known bits of one data output over the window: the candidate winners'
    // bytes agree bit by bit where known (none = 0x00)
    local function void merge_byte(input bit [4:0] win, input bit [31:0] bytes,
                                   input bit [31:0] known, output bit [7:0] value,
                                   output bit [7:0] value_known);
      bit first;
      first = 1'b1;
      value = '0;
      value_known = '0;
      for (int w = 0; w <= UCS_MODEL_NONE; w++) begin
        if (win[w]) begin
          bit [7:0] cand_v;
          bit [7:0] cand_k;
          cand_v = (w == UCS_MODEL_NONE) ? 8'h00 : bytes[8*w+:8];
          cand_k = (w == UCS_MODEL_NONE) ? 8'hff : known[8*w+:8];
          if (first) begin
            value = cand_v;
            value_known = cand_k;
            first = 1'b0;
          end else begin
            value_known = value_known & cand_k & ~(value ^ cand_v);
          end
        end
      end
    endfunction

    local function void merge_ack(input bit [4:0] hold, input bit [3:0] acks, input bit [3:0] known,
                                  output bit value, output bit value_known);
      bit first;
      first = 1'b1;
      value = 1'b0;
      value_known = 1'b0;
      for (int o = 0; o <= UCS_MODEL_NONE; o++) begin
        if (hold[o]) begin
          bit cand_v;
          bit cand_k;
          cand_v = (o == UCS_MODEL_NONE) ? 1'b0 : acks[o];
          cand_k = (o == UCS_MODEL_NONE) ? 1'b1 : known[o];
          if (first) begin
            value = cand_v;
            value_known = cand_k;
            first = 1'b0;
          end else begin
            value_known = value_known & cand_k & (value == cand_v);
          end
        end
      end
    endfunction

    // Outputs at edge now and their known bits (data per bit, acks per input), into the
    // pred_* members
    local function void predict(bit rst_n);
      int strip_idx;
      int data_idx;
      int window_open;
      int lag;
      pred_data = '0;
      pred_ack = '0;
      pred_data_known = '1;
      pred_ack_known = '1;
      if (!rst_n) return;
      strip_idx = governing_index(now - 3);
      if (strip_route_p != 0) begin
        data_idx = strip_idx;
        window_open = 5;
        lag = 2;
      end else begin
        data_idx = governing_index(now - 4);
        window_open = 3;
        lag = 3;
      end
      for (int o = 0; o < 4; o++) begin
        if (data_idx < 0 || frames[data_idx].unknown) begin
          pred_data_known[8*o+:8] = '0;
        end else if (frames[data_idx].ta >= 0 && now >= frames[data_idx].ta + window_open) begin
          bit [7:0] value;
          bit [7:0] value_known;
          merge_byte(frames[data_idx].win_set[o], din_hist[(now-lag)&3],
                     din_known_hist[(now-lag)&3], value, value_known);
          pred_data[8*o+:8] = value;
          pred_data_known[8*o+:8] = value_known;
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (strip_idx < 0 || frames[strip_idx].unknown) begin
          pred_ack_known[i] = 1'b0;
        end else if (frames[strip_idx].ta >= 0 && now >= frames[strip_idx].ta + 5) begin
          bit value;
          bit value_known;
          merge_ack(frames[strip_idx].hold_set[i], ack_hist[(now-2)&3], ack_known_hist[(now-2)&3],
                    value, value_known);
          pred_ack[i] = value;
          pred_ack_known[i] = value_known;
        end
      end
    endfunction

    // Outputs at edge now with their known bits, for composed models
    function void predict_x(input bit rst_n, output bit [31:0] data_out,
                            output bit [31:0] data_known, output bit [3:0] ack_to_input,
                            output bit [3:0] ack_known);
      predict(rst_n);
      data_out = pred_data;
      data_known = pred_data_known;
      ack_to_input = pred_ack;
      ack_known = pred_ack_known;
    endfunction

    function void get_outputs(input bit rst_n, output bit [31:0] data_out,
                              output bit [3:0] ack_to_input);
      query_edge  = now;
      query_rst_n = rst_n;
      predict(rst_n);
      data_out = pred_data;
      ack_to_input = pred_ack;
    endfunction

    // Byte-level known mask at edge now; honours the rst_n last handed to get_outputs
    // at this edge (outputs in reset are known)
    function bit [7:0] known_mask();
      bit [7:0] mask;
      predict((query_edge == now) ? query_rst_n : 1'b1);
      for (int o = 0; o < 4; o++) mask[o] = &pred_data_known[8*o+:8];
      mask[7:4] = pred_ack_known;
      return mask;
    endfunction

    // ---------------------------------------------------------------- statistics

    function int edge_index();
      return now;
    endfunction
    function int frames_started();
      return n_frames_started;
    endfunction
    function int frames_active();
      return n_frames_active;
    endfunction
    function int frames_committed();
      return n_frames_committed;
    endfunction
    function int frames_cut();
      return n_frames_cut;
    endfunction
    // Committed wins of input i on output o since construction or clear_stats
    function int wins(int i, int o);
      return n_wins[ucs_model_port(i)][ucs_model_port(o)];
    endfunction
    // Winner of o in the latest committed decision since reset: -1 none or unknown
    function int last_winner(int o);
      return last_winner_q[ucs_model_port(o)];
    endfunction
    // Winner of o in the latest decision, committed or not: -1 none or unknown
    function int decision_winner(int o);
      return decision_winner_q[ucs_model_port(o)];
    endfunction
    // Round-robin pointer last(o): -1 while unknown
    function int pointer(int o);
      bit [1:0] port;
      port = ucs_model_port(o);
      for (int k = 0; k < 4; k++) if (last_set[port] == (4'b0001 << k)) return k;
      return -1;
    endfunction
    // Events of the edge consumed by the latest step
    function bit frame_start_event();
      return evt_frame_start;
    endfunction
    function bit decide_event();
      return evt_decide;
    endfunction
    function bit commit_event();
      return evt_commit;
    endfunction
    function bit cut_event();
      return evt_cut;
    endfunction
  endclass

  // Behavioural model of the 16x16 fabric: eight element models wired as the
  // specification's fabric section. Elements 0..3 are fronts, 4..7 backs.
  class ucs_fabric_model;
    local ucs_element_model elements[8];
    local int query_edge;
    local bit query_rst_n;
    local int now;
    // Latest prediction
    local bit [127:0] pred_data;
    local bit [127:0] pred_data_known;
    local bit [15:0] pred_ack;
    local bit [15:0] pred_ack_known;

    function new();
      for (int f = 0; f < 4; f++) elements[f] = new(5, 0, 0, 1);
      for (int b = 0; b < 4; b++) elements[4+b] = new(8, 1, 1, 0);
      query_edge = -1;
      query_rst_n = 1'b1;
      now = 0;
    endfunction

    function void power_up_unknown();
      for (int e = 0; e < 8; e++) elements[e].power_up_unknown();
    endfunction

    // The element models, for their statistics
    function ucs_element_model front(int f);
      return elements[{1'b0, ucs_model_port(f)}];
    endfunction
    function ucs_element_model back(int b);
      return elements[{1'b1, ucs_model_port(b)}];
    endfunction

    // Fabric outputs and known bits at edge now (data per bit, acks per port)
    local function void predict(bit rst_n);
      for (int e = 0; e < 8; e++) begin
        bit [31:0] elem_data;
        bit [31:0] elem_data_known;
        bit [ 3:0] elem_ack;
        bit [ 3:0] elem_ack_known;
        elements[e].predict_x(rst_n, elem_data, elem_data_known, elem_ack, elem_ack_known);
        if (e < 4) begin
          pred_ack[4*e+:4] = elem_ack;
          pred_ack_known[4*e+:4] = elem_ack_known;
        end else begin
          pred_data[32*(e-4)+:32] = elem_data;
          pred_data_known[32*(e-4)+:32] = elem_data_known;
        end
      end
    endfunction

    function void predict_x(input bit rst_n, output bit [127:0] data_out,
                            output bit [127:0] data_known, output bit [15:0] ack_to_input,
                            output bit [15:0] ack_known);
      predict(rst_n);
      data_out = pred_data;
      data_known = pred_data_known;
      ack_to_input = pred_ack;
      ack_known = pred_ack_known;
    endfunction

    function void get_outputs(input bit rst_n, output bit [127:0] data_out,
                              output bit [15:0] ack_to_input);
      query_edge  = now;
      query_rst_n = rst_n;
      predict(rst_n);
      data_out = pred_data;
      ack_to_input = pred_ack;
    endfunction

    function bit [31:0] known_mask();
      bit [31:0] mask;
      predict((query_edge == now) ? query_rst_n : 1'b1);
      for (int q = 0; q < 16; q++) mask[q] = &pred_data_known[8*q+:8];
      mask[31:16] = pred_ack_known;
      return mask;
    endfunction

    function void step(input bit rst_n, input bit frame_start, input bit [127:0] data_in,
                       input bit [15:0] ack_from_output);
      bit [31:0] elem_data[8];
      bit [31:0] elem_data_known[8];
      bit [3:0] elem_ack[8];
      bit [3:0] elem_ack_known[8];
      // Every element's pins at this edge come from its state, before any element steps
      for (int e = 0; e < 8; e++) begin
        elements[e].predict_x(rst_n, elem_data[e], elem_data_known[e], elem_ack[e],
                              elem_ack_known[e]);
      end
      // Front f = 2h+f' on board h: output b' (< 2) to back 2h+b' input f'; output 2+b'
      // through connector link 2f'+b' to back 2(1-h)+b' input 2+f'
      for (int f = 0; f < 4; f++) begin
        bit board;
        bit local_front;
        bit [3:0] ack_in;
        bit [3:0] ack_in_known;
        board = f[1];
        local_front = f[0];
        for (int o = 0; o < 4; o++) begin
          bit [2:0] back_elem;
          bit [1:0] back_input;
          // o[1] set: the connector, so the other board
          back_elem = {1'b1, board ^ o[1], o[0]};
          back_input = {o[1], local_front};
          ack_in[o] = elem_ack[back_elem][back_input];
          ack_in_known[o] = elem_ack_known[back_elem][back_input];
        end
        elements[f].step_x(rst_n, frame_start, data_in[32*f+:32], '1, ack_in, ack_in_known, board);
      end
      for (int b = 0; b < 4; b++) begin
        bit board;
        bit local_back;
        bit [31:0] din;
        bit [31:0] din_known;
        board = b[1];
        local_back = b[0];
        for (int j = 0; j < 4; j++) begin
          bit [2:0] front_elem;
          bit [1:0] front_output;
          // j[1] set: from the connector, so a front of the other board
          front_elem = {1'b0, board ^ j[1], j[0]};
          front_output = {j[1], local_back};
          din[8*j+:8] = elem_data[front_elem][8*front_output+:8];
          din_known[8*j+:8] = elem_data_known[front_elem][8*front_output+:8];
        end
        elements[4+b].step_x(rst_n, frame_start, din, din_known, ack_from_output[4*b+:4], '1, 1'b0);
      end
      now++;
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

endpackage
