// End-to-end cell checker of the 16x16 fabric, written from the specification's fabric section.
// It never uses the element model: it sees only the fabric pins, finds each frame at the front
// elements and checks every fabric output byte and acknowledgement against the cells that entered.
package ucs_fabric_e2e_pkg;

  localparam int E2E_PORTS = 16;
  localparam int E2E_BACKS = 4;
  localparam int E2E_LINKS = 4;

  // Offsets, all from the specification's frame timing and fabric sections. ts and ta are taken
  // at the front elements: ts is the external frame start plus the front frame-start delay.
  localparam int E2E_FRONT_FS_DELAY = 5;
  // Data: the front forwards data_in(ta..te) over [ta+3, te+4) with latency 3; the back's frame
  // starts 3 edges later, so its own ta and te are ta+3 and te+3, and it strips with latency 2
  // over [ta_b+5, te_b+3). End to end: data_in(t-5) over [ta+8, te+6), 0x00 over [ts+6, ta+8)
  // and over [ts+6, te+6) of an inactive or cut frame.
  localparam int E2E_DATA_LATENCY = 5;
  localparam int E2E_DATA_OPEN = 8;
  localparam int E2E_DATA_CLOSE = 6;
  // Acknowledgements: both element types return ack_from_output(t-2) over [ta+5, te+3) of their
  // own frame to the input that won the output, 0 otherwise. The back's ack_to_input is the
  // front's ack_from_output on the same link. At the fabric pins, for front winner p on link
  // (front f, back b), at edge t in [ta+5, te+3):
  //   ack_to_input[p](t) = back_ack(link, t-2)
  //   back_ack(link, u)  = ack_from_output[q'](u-2) if u lies in the back window [ta_m+8, te_m+6)
  //                        of a frame m in which that link won back output q', else 0.
  // For the current frame this gives ack_from_output[q](t-4) over [ta+10, te+3) for a delivered
  // cell. When ta < ts+3 the front's window [ta+5, ts+8) still sees the back's previous-frame
  // window on the same link, so the previous frame's output ack reaches this frame's front
  // winner for up to two edges; the lookup over earlier frames covers it.
  localparam int E2E_ACK_START = 3;
  localparam int E2E_ACK_OPEN = 5;
  localparam int E2E_ACK_CLOSE = 3;
  localparam int E2E_ACK_HOP = 2;
  // A decision commits unless te is ta+1 or ta+2 (the decision window), at both element types
  localparam int E2E_MIN_DECIDED = 3;
  localparam int E2E_HISTORY_FRAMES = 8;
  // Skewed injection. Each front has its own ta (its first active bit); ta and the offsets above
  // are per front. A front forwards its routing byte even when its own frame is cut, so a routing
  // byte for back b arrives from front f at ta_f+3 whenever an input of f active at ta_f names b.
  // The back's ta is the earliest arrival, ta_b = min(ta_f)+3 over those fronts; a front whose
  // routing byte arrives later is a late input at the back (no request, acks 0, bytes dropped).
  // Back b's data window is [ta_b+5, te+6), and its ack window [ta_b+5, te+6) on the winning link.
  // Port-controller acknowledgement window [ta+10, te+3) of the fabric section: the ack to an
  // input there is ack_from_output[q](t-4) if its cell was delivered on q, 0 otherwise.
  localparam int E2E_PC_OPEN = 10;
  localparam int E2E_PC_LATENCY = 4;

  typedef struct {
    int ts;
    int ta;  // earliest ta of any front, -1 for an inactive frame
    int te;
    bit decided;  // some front's decision committed
    int ta_front[E2E_BACKS];  // ta of each front element, -1 for none
    bit [3:0] front_decided;
    int ta_back[E2E_BACKS];  // front ta of the earliest routing byte for each back, -1 for none
    bit [3:0] back_decided;
    bit [15:0] active;
    int delivered[E2E_PORTS];  // input port delivered on each output, -1 for none
  } ucs_e2e_frame_t;

  // verilator lint_off DECLFILENAME
  // The checker class is the package's only content and takes the package file's name
  class ucs_fabric_e2e_checker;
    // verilator lint_on DECLFILENAME
    // Pin histories, indexed by edge
    local bit rst_hist[$];
    local bit [127:0] din_hist[$];
    local bit [15:0] ackin_hist[$];
    local bit [127:0] dout_hist[$];
    local bit [15:0] ackout_hist[$];
    local int ts_pending[$];
    local ucs_e2e_frame_t recent[$];
    local bit armed;
    local int data_cursor;
    local int ack_cursor;
    local string label;

    ucs_e2e_frame_t results[$];
    int errors;
    local string first_error;
    int frames_checked;
    int frames_active;
    int frames_cut;
    int cells_sent;
    int cells_delivered;
    int bytes_checked;
    int zero_bytes_checked;
    int ack_edges_checked;
    int ack_positive;
    int ack_previous_frame;
    // Skewed injection and the port-controller acknowledgement check
    int frames_skewed;
    int inputs_late_front;
    int links_late_back;
    int cells_lost_front;
    int cells_lost_back;
    int cells_acked;
    int cells_refused;
    int cells_ack_toggled;
    int pc_ack_edges_checked;
    int resets_async;
    local bit lookup_previous;
    int edges_skipped;
    local int last_progress;

    function new(string name = "end-to-end checker");
      label = name;
      armed = 1'b0;
      data_cursor = 0;
      ack_cursor = 0;
      errors = 0;
      first_error = "";
      frames_checked = 0;
      frames_active = 0;
      frames_cut = 0;
      cells_sent = 0;
      cells_delivered = 0;
      bytes_checked = 0;
      zero_bytes_checked = 0;
      ack_edges_checked = 0;
      ack_positive = 0;
      ack_previous_frame = 0;
      frames_skewed = 0;
      inputs_late_front = 0;
      links_late_back = 0;
      cells_lost_front = 0;
      cells_lost_back = 0;
      cells_acked = 0;
      cells_refused = 0;
      cells_ack_toggled = 0;
      pc_ack_edges_checked = 0;
      resets_async = 0;
      lookup_previous = 1'b0;
      edges_skipped = 0;
      last_progress = 0;
    endfunction

    function string error_text();
      return first_error;
    endfunction

    // Last edge at which a frame was checked or a reset seen: the bench's watchdog reads it
    function int progress_edge();
      return last_progress;
    endfunction

    local function void fail(string msg);
      errors++;
      if (errors == 1) first_error = $sformatf("%s: %s", label, msg);
      if (errors <= 10) $display("ERROR %s: %s", label, msg);
    endfunction

    local function bit [7:0] in_byte(int edge_idx, int port);
      return din_hist[edge_idx][8*port+:8];
    endfunction

    local function bit [7:0] out_byte(int edge_idx, int port);
      return dout_hist[edge_idx][8*port+:8];
    endfunction

    // One edge of the fabric pins, as the next rising edge samples them. reset_before: rst_n
    // was high at this edge but pulsed low since the previous one, so every flop starts this
    // edge from its reset value and this edge's inputs (frame start included) are live.
    function void sample (input bit rst_n, input bit frame_start, input bit [127:0] data_in,
                          input bit [15:0] ack_from_output, input bit [127:0] data_out,
                          input bit [15:0] ack_to_input, input bit reset_before = 1'b0);
      int now;
      now = rst_hist.size();
      rst_hist.push_back(rst_n);
      din_hist.push_back(data_in);
      ackin_hist.push_back(ack_from_output);
      dout_hist.push_back(data_out);
      ackout_hist.push_back(ack_to_input);
      if (!rst_n || reset_before) begin
        // Reset clears every element: frames in flight are dropped and their edges skipped
        if (data_out != '0 || ack_to_input != '0) begin
          fail($sformatf("edge %0d: outputs not at their reset value during reset", now));
        end
        if (armed) edges_skipped += (now > data_cursor) ? now - data_cursor : 0;
        ts_pending.delete();
        recent.delete();
        armed = 1'b1;
        data_cursor = now + 1;
        ack_cursor = now + 1;
        last_progress = now;
        if (reset_before) resets_async++;
        if (!rst_n) return;
      end
      if (!armed) return;
      if (frame_start) ts_pending.push_back(now + E2E_FRONT_FS_DELAY);
      while (ts_pending.size() >= 2 && now >= ts_pending[1] + E2E_DATA_CLOSE - 1) begin
        check_frame(ts_pending[0], ts_pending[1]);
        void'(ts_pending.pop_front());
        last_progress = now;
      end
    endfunction

    local function int find_ta(int ts, int te, int first_port, int ports);
      for (int t = ts + 1; t < te; t++) begin
        for (int p = first_port; p < first_port + ports; p++) begin
          if (in_byte(t, p) [0]) return t;
        end
      end
      return -1;
    endfunction

    // Ack that back b returns at edge u on the link from front f (see the derivation above)
    local function bit back_ack(int front, int back, int u);
      lookup_previous = 1'b0;
      foreach (recent[m]) begin
        if (recent[m].back_decided[back] && u >= recent[m].ta_back[back] + E2E_DATA_OPEN &&
            u < recent[m].te + E2E_DATA_CLOSE) begin
          for (int o = 0; o < E2E_LINKS; o++) begin
            int d;
            d = recent[m].delivered[4*back+o];
            if (d >= 0 && d / 4 == front) begin
              lookup_previous = (m != 0);
              return ackin_hist[u-E2E_ACK_HOP][4*back+o];
            end
          end
          return 1'b0;
        end
      end
      return 1'b0;
    endfunction

    local function void check_frame(int ts, int te);
      ucs_e2e_frame_t fr;
      bit [7:0] route[E2E_PORTS];
      int win_status[E2E_PORTS];  // 1 front winner, 0 not, -1 not decidable from the outputs
      bit [15:0] eligible;
      bit [3:0] on_time[E2E_BACKS];  // bit f: front f's routing byte for this back is on time
      int ta;
      int window_open;
      fr.ts = ts;
      fr.te = te;
      ta = find_ta(ts, te, 0, E2E_PORTS);
      fr.ta = ta;
      fr.active = '0;
      fr.front_decided = '0;
      fr.back_decided = '0;
      for (int q = 0; q < E2E_PORTS; q++) fr.delivered[q] = -1;
      // Each front decides from its own first active bit
      for (int f = 0; f < E2E_BACKS; f++) begin
        fr.ta_front[f] = find_ta(ts, te, 4 * f, 4);
        fr.front_decided[f] = (fr.ta_front[f] >= 0) && (te - fr.ta_front[f] >= E2E_MIN_DECIDED);
      end
      for (int p = 0; p < E2E_PORTS; p++) begin
        int ta_f;
        ta_f = fr.ta_front[p/4];
        route[p] = (ta_f >= 0) ? in_byte(ta_f, p) : 8'h00;
        fr.active[p] = (ta_f >= 0) && route[p][0];
        // An input whose active bit rises after its front's ta makes no request
        if (ta_f >= 0 && !fr.active[p] && find_ta(ta_f, te, p, 1) >= 0) inputs_late_front++;
      end
      // Each back's ta is the earliest routing byte forwarded to it; later fronts are late there
      for (int b = 0; b < E2E_BACKS; b++) begin
        fr.ta_back[b] = -1;
        on_time[b] = '0;
        for (int f = 0; f < E2E_BACKS; f++) begin
          if (link_group(fr, route, f, b) == '0) continue;
          if (fr.ta_back[b] < 0 || fr.ta_front[f] < fr.ta_back[b]) fr.ta_back[b] = fr.ta_front[f];
        end
        fr.back_decided[b] = (fr.ta_back[b] >= 0) && (te - fr.ta_back[b] >= E2E_MIN_DECIDED);
        for (int f = 0; f < E2E_BACKS; f++) begin
          if (link_group(fr, route, f, b) == '0) continue;
          if (fr.ta_front[f] == fr.ta_back[b]) on_time[b][f] = 1'b1;
          else if (fr.front_decided[f]) links_late_back++;
        end
      end
      fr.decided = |fr.front_decided;
      frames_checked++;
      if (ta >= 0) frames_active++;
      for (int f = 0; f < E2E_BACKS; f++) begin
        if (fr.ta_front[f] >= 0 && fr.ta_front[f] != ta) begin
          frames_skewed++;
          break;
        end
      end
      for (int f = 0; f < E2E_BACKS; f++) begin
        if (fr.ta_front[f] >= 0 && !fr.front_decided[f]) begin
          frames_cut++;
          break;
        end
      end
      for (int p = 0; p < E2E_PORTS; p++) if (fr.active[p] && fr.front_decided[p/4]) cells_sent++;

      // Data: zero up to the back's window, then exactly one whole on-time cell or zero
      for (int q = 0; q < E2E_PORTS; q++) begin
        int match_count;
        int match_port;
        bit all_zero;
        bit [1:0] back;
        back = 2'(q / E2E_LINKS);
        window_open = fr.back_decided[back] ? fr.ta_back[back] + E2E_DATA_OPEN : te + E2E_DATA_CLOSE;
        for (int t = data_cursor; t < window_open; t++) begin
          zero_bytes_checked++;
          if (out_byte(t, q) != 8'h00) begin
            fail($sformatf(
                 "output %0d edge %0d: 0x%02h outside any cell window (frame ts=%0d, first ta for this back %0d, te=%0d)%s",
                 q,
                 t,
                 out_byte(
                     t, q
                 ),
                 ts,
                 fr.ta_back[back],
                 te,
                 source_of(
                     t, q
                 )
                 ));
            break;
          end
        end
        if (!fr.back_decided[back]) continue;
        match_count = 0;
        match_port = -1;
        all_zero = 1'b1;
        for (int t = window_open; t < te + E2E_DATA_CLOSE; t++) begin
          if (out_byte(t, q) != 8'h00) all_zero = 1'b0;
        end
        for (int p = 0; p < E2E_PORTS; p++) begin
          bit same;
          if (!fr.active[p] || dest(route[p]) != q || !on_time[back][p/4]) continue;
          same = 1'b1;
          for (int t = window_open; t < te + E2E_DATA_CLOSE; t++) begin
            if (out_byte(t, q) != in_byte(t - E2E_DATA_LATENCY, p)) same = 1'b0;
          end
          if (same) begin
            match_count++;
            match_port = p;
          end
        end
        if (match_count > 1 || (match_count == 1 && all_zero)) begin
          fail($sformatf(
               "stimulus: cells for output %0d in frame ts=%0d are not distinguishable", q, ts));
        end else if (match_count == 1) begin
          fr.delivered[q] = match_port;
          cells_delivered++;
          bytes_checked += te + E2E_DATA_CLOSE - window_open;
        end else if (!all_zero) begin
          for (int t = window_open; t < te + E2E_DATA_CLOSE; t++) begin
            if (out_byte(t, q) != 8'h00) begin
              fail($sformatf(
                   "output %0d edge %0d: 0x%02h is not a whole on-time cell routed to it (frame ts=%0d, first ta for this back %0d, te=%0d)%s",
                   q,
                   t,
                   out_byte(
                       t, q
                   ),
                   ts,
                   fr.ta_back[back],
                   te,
                   source_of(
                       t, q
                   )
                   ));
              break;
            end
          end
        end else begin
          zero_bytes_checked += te + E2E_DATA_CLOSE - window_open;
        end
      end
      data_cursor = te + E2E_DATA_CLOSE;

      // Grants: one cell per front link, priority at both stages, no idle output with an on-time
      // request
      eligible = '0;
      for (int p = 0; p < E2E_PORTS; p++) win_status[p] = 0;
      for (int f = 0; f < E2E_BACKS; f++) begin
        // A cut front commits nothing and its ack window is empty
        if (!fr.front_decided[f]) continue;
        for (int b = 0; b < E2E_BACKS; b++) begin
          bit [15:0] group;
          bit any_high;
          int delivered_count;
          bit reachable;
          group = link_group(fr, route, f, b);
          if (group == '0) continue;
          any_high = 1'b0;
          for (int p = 4 * f; p < 4 * f + 4; p++) begin
            if (group[p] && route[p][1]) any_high = 1'b1;
          end
          for (int p = 4 * f; p < 4 * f + 4; p++) begin
            if (group[p] && (route[p][1] || !any_high)) eligible[p] = 1'b1;
          end
          delivered_count = 0;
          reachable = 1'b0;
          for (int p = 4 * f; p < 4 * f + 4; p++) begin
            if (!group[p]) continue;
            if (fr.delivered[dest(route[p])] == p) begin
              delivered_count++;
              if (!eligible[p]) begin
                fail($sformatf(
                     "input %0d (low front priority) delivered over a high-priority cell for back %0d (frame ts=%0d)",
                     p,
                     b,
                     ts
                     ));
              end
            end
            if (eligible[p] && fr.delivered[dest(route[p])] >= 0) reachable = 1'b1;
          end
          if (delivered_count > 1) begin
            fail($sformatf(
                 "front %0d delivered %0d cells over its one link to back %0d (frame ts=%0d)",
                 f,
                 delivered_count,
                 b,
                 ts
                 ));
          end
          // The front winner requests one of the eligible cells' back outputs, which then has a
          // winner if the request is on time and the back's decision commits
          if (!reachable && on_time[b][f] && fr.back_decided[b]) begin
            fail($sformatf(
                 "front %0d has cells for back %0d but none of their outputs carries a cell (frame ts=%0d)",
                 f,
                 b,
                 ts
                 ));
          end
          for (int p = 4 * f; p < 4 * f + 4; p++) begin
            if (!group[p]) continue;
            if (fr.delivered[dest(route[p])] == p) win_status[p] = 1;
            else if (delivered_count > 0 || !eligible[p]) win_status[p] = 0;
            else if ($countones(group & eligible) == 1) win_status[p] = 1;
            else win_status[p] = -1;
            if (win_status[p] == 0) cells_lost_front++;
            if (win_status[p] == 1 && fr.delivered[dest(
                    route[p]
                )] != p && on_time[b][f] && fr.back_decided[b]) begin
              cells_lost_back++;
            end
          end
        end
      end
      // Back priority: an on-time front whose every eligible cell asks for output q at high back
      // priority certainly presents a high request to q, so a low one cannot win q.
      for (int q = 0; q < E2E_PORTS; q++) begin
        int d;
        d = fr.delivered[q];
        if (d < 0 || route[d][5]) continue;
        for (int f = 0; f < E2E_BACKS; f++) begin
          bit [15:0] elig_group;
          bit certain_high;
          if (f == d / 4 || !on_time[q/4][f] || !fr.front_decided[f]) continue;
          elig_group = link_group(fr, route, f, q / 4) & eligible;
          if (elig_group == '0) continue;
          certain_high = 1'b1;
          for (int p = 4 * f; p < 4 * f + 4; p++) begin
            if (elig_group[p] && (dest(route[p]) != q || !route[p][5])) certain_high = 1'b0;
          end
          if (certain_high) begin
            fail($sformatf(
                 "input %0d (low back priority) won output %0d over front %0d's high-priority request (frame ts=%0d)",
                 d,
                 q,
                 f,
                 ts
                 ));
          end
        end
      end

      // Acknowledgements: 0 up to the front's ta+5, then the front winner's link ack, 0 for
      // everyone else
      recent.push_front(fr);
      if (recent.size() > E2E_HISTORY_FRAMES) void'(recent.pop_back());
      for (int t = ack_cursor; t < te + E2E_ACK_CLOSE; t++) begin
        for (int p = 0; p < E2E_PORTS; p++) begin
          bit got;
          bit link_ack;
          int ta_f;
          ta_f = fr.ta_front[p/4];
          got  = ackout_hist[t][p];
          ack_edges_checked++;
          if (!fr.front_decided[p/4] || t < ta_f + E2E_ACK_OPEN || t < ts + E2E_ACK_START ||
              !fr.active[p] || win_status[p] == 0) begin
            if (got) begin
              fail($sformatf(
                   "ack to input %0d edge %0d: 1 where no acknowledgement may pass (frame ts=%0d ta=%0d te=%0d)",
                   p,
                   t,
                   ts,
                   ta_f,
                   te
                   ));
            end
            continue;
          end
          link_ack = back_ack(p / 4, int'(route[p][3:2]), t - E2E_ACK_HOP);
          if (got != link_ack && !(win_status[p] < 0 && !got)) begin
            fail($sformatf(
                 "ack to input %0d edge %0d: %0b, expected %0b from its link to back %0d (frame ts=%0d ta=%0d te=%0d)",
                 p,
                 t,
                 got,
                 link_ack,
                 route[p][3:2],
                 ts,
                 ta_f,
                 te
                 ));
          end
          if (got && fr.delivered[dest(route[p])] == p) ack_positive++;
          if (got && lookup_previous) ack_previous_frame++;
        end
      end
      ack_cursor = te + E2E_ACK_CLOSE;
      check_pc_acks(fr);
      results.push_back(fr);
    endfunction

    // The port controller's view over [ta+10, te+3) of each front: a positive ack means the cell
    // was delivered on the output it names while that output acknowledged it, four edges
    // earlier; a cell lost anywhere (front, back, late at the back) sees only 0 there.
    local function void check_pc_acks(ucs_e2e_frame_t fr);
      for (int p = 0; p < E2E_PORTS; p++) begin
        int out_port;
        int high_edges;
        int window_edges;
        int ta_f;
        ta_f = fr.ta_front[p/4];
        if (ta_f < 0) continue;
        out_port = -1;
        for (int q = 0; q < E2E_PORTS; q++) if (fr.delivered[q] == p) out_port = q;
        high_edges   = 0;
        window_edges = 0;
        for (int t = ta_f + E2E_PC_OPEN; t < fr.te + E2E_ACK_CLOSE; t++) begin
          bit expected;
          bit got;
          expected = (out_port >= 0) && ackin_hist[t-E2E_PC_LATENCY][out_port];
          got = ackout_hist[t][p];
          pc_ack_edges_checked++;
          window_edges++;
          if (expected) high_edges++;
          if (got != expected) begin
            fail($sformatf(
                 "port-controller ack to input %0d edge %0d: %0b, but its cell was %s (frame ts=%0d ta=%0d te=%0d)",
                 p,
                 t,
                 got,
                 (out_port < 0) ? "not delivered" : $sformatf(
                     "delivered on output %0d with ack_from_output %0b at edge %0d",
                     out_port,
                     expected,
                     t - E2E_PC_LATENCY
                 ),
                 fr.ts,
                 ta_f,
                 fr.te
                 ));
          end
        end
        if (out_port < 0 || window_edges == 0) continue;
        if (high_edges == window_edges) cells_acked++;
        else if (high_edges == 0) cells_refused++;
        else cells_ack_toggled++;
      end
    endfunction

    local function bit [15:0] link_group(ucs_e2e_frame_t fr, bit [7:0] route[E2E_PORTS], int front,
                                         int back);
      bit [15:0] group;
      group = '0;
      for (int p = 4 * front; p < 4 * front + 4; p++) begin
        if (fr.active[p] && int'(route[p][3:2]) == back) group[p] = 1'b1;
      end
      return group;
    endfunction

    // Fabric output named by the two nibbles: back element from bits 3:2, its output from 7:6
    // verilator lint_off UNUSEDSIGNAL
    // The routing byte is passed whole; only its two route fields name the output
    static function int dest(bit [7:0] route);
      return 4 * int'(route[3:2]) + int'(route[7:6]);
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // Names an input byte that equals a stray output byte, to point at the misrouted source
    local function string source_of(int t, int q);
      string found;
      found = "";
      if (t - E2E_DATA_LATENCY < 0) return found;
      for (int p = 0; p < E2E_PORTS; p++) begin
        if (in_byte(t - E2E_DATA_LATENCY, p) == out_byte(t, q)) begin
          found = {found, $sformatf(" [= input %0d at edge %0d]", p, t - E2E_DATA_LATENCY)};
        end
      end
      return found;
    endfunction

    // End of the run: the window_open frame must be quiet up to its window, every closed frame checked
    function void finish();
      int last;
      int ts;
      int ta;
      last = rst_hist.size();
      if (!armed) begin
        fail("no reset seen, nothing was checked");
        return;
      end
      if (ts_pending.size() > 1) begin
        fail($sformatf(
             "%0d frames ended too close to the end of the run to be checked", ts_pending.size() - 1
             ));
      end
      if (ts_pending.size() == 0) return;
      ts = ts_pending[0];
      ta = (last > ts + 1) ? find_ta(ts, last, 0, E2E_PORTS) : -1;
      for (int t = data_cursor; t < last && (ta < 0 || t < ta + E2E_DATA_OPEN); t++) begin
        for (int q = 0; q < E2E_PORTS; q++) begin
          zero_bytes_checked++;
          if (out_byte(t, q) != 8'h00) begin
            fail($sformatf(
                 "output %0d edge %0d: 0x%02h in the quiet tail of the run", q, t, out_byte(t, q)));
          end
        end
      end
      for (int t = ack_cursor; t < last && (ta < 0 || t < ta + E2E_ACK_OPEN); t++) begin
        if (ackout_hist[t] != '0) fail($sformatf("edge %0d: ack in the quiet tail of the run", t));
      end
    endfunction
  endclass

endpackage
