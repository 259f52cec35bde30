// Cycle-level reference model of the frame start generator, written from its specification:
// frame timer, frame start outputs and test modes, skew measurement, register map, register
// access timing and reset. It consumes the pins edge by edge and predicts every output pin.
package ucs_fsgen_model_pkg;

  localparam int FSG_MAX_OUTPUTS = 8;
  localparam int FSG_MAX_LINKS = 32;
  localparam int FSG_LINK_BITS = 8 * FSG_MAX_LINKS;
  localparam int FSG_LEN_MIN = 57;
  // The timer samples a frame's settings in cycle t0-4 and is busy from cycle t0-3
  localparam int FSG_SETTINGS_LEAD = 4;
  localparam int FSG_BUSY_LEAD = 3;
  localparam int FSG_CUT_ERR_LEAD = 2;
  // Results of a frame are committed at edge E+8, E = t0+L
  localparam int FSG_COMMIT_LATENCY = 8;
  // One wait state: a transfer set up at edge s completes at s+2; irq lags STATUS by 2
  localparam int FSG_APB_LATENCY = 2;

  localparam bit [31:0] FSG_ID_VALUE = 32'h1C03_0100;
  localparam bit [31:0] FSG_COUNTER_MAX = 32'hFFFF_FFFF;
  // The saturating counters by index: the three frame counters, then LINK_COUNT of each link
  localparam int FSG_SAT_FRAME = 0;
  localparam int FSG_SAT_MEAS = 1;
  localparam int FSG_SAT_EDGE = 2;
  localparam int FSG_SAT_LINK = 3;
  localparam int FSG_SAT_NUM = FSG_SAT_LINK + FSG_MAX_LINKS;

  // Register addresses
  localparam bit [11:0] FSG_ADDR_ID = 12'h000;
  localparam bit [11:0] FSG_ADDR_CTRL = 12'h004;
  localparam bit [11:0] FSG_ADDR_STATUS = 12'h008;
  localparam bit [11:0] FSG_ADDR_IRQ_EN = 12'h00C;
  localparam bit [11:0] FSG_ADDR_FRAME_LEN = 12'h010;
  localparam bit [11:0] FSG_ADDR_TAPS = 12'h014;
  localparam bit [11:0] FSG_ADDR_TEST = 12'h018;
  localparam bit [11:0] FSG_ADDR_LAUNCH = 12'h01C;
  localparam bit [11:0] FSG_ADDR_EXPECT = 12'h020;
  localparam bit [11:0] FSG_ADDR_TOL = 12'h024;
  localparam bit [11:0] FSG_ADDR_FRAME_COUNT = 12'h028;
  localparam bit [11:0] FSG_ADDR_MEAS_COUNT = 12'h02C;
  localparam bit [11:0] FSG_ADDR_EDGE_COUNT = 12'h030;
  localparam bit [11:0] FSG_ADDR_RES_FRAME = 12'h034;
  localparam bit [11:0] FSG_ADDR_RES_SPAN = 12'h038;
  localparam bit [11:0] FSG_ADDR_RES_SKEW = 12'h03C;
  localparam bit [11:0] FSG_ADDR_RES_ARRIVED = 12'h040;
  localparam bit [11:0] FSG_ADDR_RES_EDGE = 12'h044;
  localparam bit [11:0] FSG_ADDR_LINK_SKEW_ERR = 12'h048;
  localparam bit [11:0] FSG_ADDR_LINK_EXPECT_ERR = 12'h04C;
  localparam bit [11:0] FSG_ADDR_LINK_BASE = 12'h100;
  localparam int FSG_LINK_STRIDE = 16;
  localparam bit [3:0] FSG_LINK_LAST = 4'h0;
  localparam bit [3:0] FSG_LINK_MINMAX = 4'h4;
  localparam bit [3:0] FSG_LINK_COUNT = 4'h8;

  // CTRL bits
  localparam int FSG_CTRL_ENABLE = 0;
  localparam int FSG_CTRL_SINGLE = 1;
  localparam int FSG_CTRL_CLEAR = 2;
  localparam int FSG_CTRL_HOLD_EN = 4;
  localparam int FSG_CTRL_CUT_EN = 5;
  localparam int FSG_CTRL_BUSY = 8;

  // STATUS and IRQ_EN bits
  localparam int FSG_ST_FRAME_DONE = 0;
  localparam int FSG_ST_SKEW = 1;
  localparam int FSG_ST_EXPECT = 2;
  localparam int FSG_ST_EDGE = 3;
  localparam int FSG_ST_LEN_ERR = 4;
  localparam int FSG_ST_SINGLE_ERR = 5;
  localparam int FSG_ST_CUT_ERR = 6;
  localparam int FSG_ST_W = 7;

  // Reset values of the settings fields
  localparam int FSG_RST_FRAME_LEN = 64;
  localparam int FSG_RST_HOLD_LEN = 2;
  localparam int FSG_RST_CUT_N = 1;
  localparam int FSG_RST_LAUNCH = 6;
  localparam int FSG_RST_ELEM_FS_DELAY = 5;
  localparam int FSG_RST_EXPECT = 6;
  localparam int FSG_MIN_EMPTY = 65535;

  // Events the model saw, counted for the benches' cover points
  typedef enum int {
    FSG_EV_FRAME,            // a generated frame start (t0)
    FSG_EV_COMMIT,           // a frame's results committed
    FSG_EV_HOLD_FRAME,       // a frame held high for more than one position
    FSG_EV_HOLD_FULL,        // a frame held high for all its positions
    FSG_EV_CUT_PULSE,        // a frame with an extra frame start
    FSG_EV_CUT_DECISION,     // extra frame start at position LAUNCH-ELEM_FS_DELAY+1 or +2
    FSG_EV_CUT_ERR,          // a frame with CUT_EN and C outside the frame
    FSG_EV_SINGLE_START,     // a frame started by SINGLE
    FSG_EV_SINGLE_ERR,       // SINGLE ignored, timer busy
    FSG_EV_LEN_ERR,          // FRAME_LEN write refused
    FSG_EV_STOP,             // the timer stopped after a frame
    FSG_EV_TAP_CHANGE,       // consecutive frames with different taps
    FSG_EV_SETTING_BUSY,     // a frame setting written while the timer was busy
    FSG_EV_OVERLAP,          // pulses of two frames on one output edge
    FSG_EV_ARRIVAL_FIRST,    // an arrival at offset 1
    FSG_EV_ARRIVAL_LAST,     // an arrival at offset L-1
    FSG_EV_EDGE_ACTIVE,      // a link active at the frame-start edge
    FSG_EV_LINK_NEVER,       // a committed frame where some links arrived and some did not
    FSG_EV_NONE_ARRIVED,     // a committed frame without any arrival
    FSG_EV_ALL_ARRIVED,      // a committed frame where every link arrived
    FSG_EV_ALIGNED,          // a committed frame with arrivals and skew 0
    FSG_EV_SKEW_ERR,         // a commit that set a skew error
    FSG_EV_EXPECT_LATE,      // a commit with an arrival above EXPECT + EXPECT_TOL
    FSG_EV_EXPECT_EARLY,     // a commit with an arrival below EXPECT - EXPECT_TOL
    FSG_EV_RESET_DROP,       // reset with a frame scheduled, running or not yet committed
    FSG_EV_RESET_PULSES,     // reset with pulses still in the delay lines
    FSG_EV_ERR_UNMAPPED,     // PSLVERR for an unmapped or unaligned address
    FSG_EV_ERR_RO,           // PSLVERR for a write to a read-only register
    FSG_EV_CLEAR_AT_COUNT,   // FRAME_COUNT cleared at the edge it increments
    FSG_EV_CLEAR_AT_COMMIT,  // a counter, link register or CLEAR at a commit edge
    FSG_EV_W1C_AT_SET,       // a STATUS bit written 1 at the edge it is set
    FSG_EV_CLEAR_CMD,        // CTRL.CLEAR
    FSG_EV_IRQ,              // irq high
    FSG_EV_GAP_START,        // a frame started from idle after an earlier frame
    FSG_EV_NUM
  } ucs_fsg_event_e;

  // Settings of one frame, sampled from the registers in cycle t0-4
  typedef struct packed {
    int len;
    bit [31:0] taps;
    bit hold_en;
    int hold_len;
    bit cut_en;
    int cut_n;
    int launch;
    int elem_fs_delay;
    int expect_ofs;
    int skew_tol;
    int expect_tol;
  } ucs_fsg_settings_t;

  function automatic int fsg_tap(bit [31:0] taps, int output_index);
    return int'(taps[4*output_index+:4]);
  endfunction

  // Extra frame start position of a frame: C = LAUNCH - ELEM_FS_DELAY + CUT_N
  function automatic int fsg_cut_position(int launch, int elem_fs_delay, int cut_n);
    return launch - elem_fs_delay + cut_n;
  endfunction

  // One frame of the timer, from its scheduling in cycle t0-4 to its commit at E+8
  // Both classes live in this one package file.
  // verilator lint_off DECLFILENAME
  class ucs_fsg_frame;
    // The model and the benches read these through handles, which the unused-signal check
    // does not follow
    // verilator lint_off UNUSEDSIGNAL
    int index;  // scheduling order since construction
    int t0;
    ucs_fsg_settings_t settings;
    bit by_single;
    bit numbered;
    bit [31:0] number;
    bit [FSG_MAX_LINKS-1:0] edge_mask;
    bit [FSG_MAX_LINKS-1:0] arrived;
    int offset[FSG_MAX_LINKS];
    bit [7:0] arrival_byte[FSG_MAX_LINKS];
    // verilator lint_on UNUSEDSIGNAL

    function new(int frame_index, int start_edge, ucs_fsg_settings_t frame_settings,
                 bit single_frame);
      index = frame_index;
      t0 = start_edge;
      settings = frame_settings;
      by_single = single_frame;
      numbered = 1'b0;
      number = '0;
      edge_mask = '0;
      arrived = '0;
      for (int k = 0; k < FSG_MAX_LINKS; k++) begin
        offset[k] = 0;
        arrival_byte[k] = '0;
      end
    endfunction

    function int len();
      return settings.len;
    endfunction
    // E: the edge after the frame's last position
    function int end_edge();
      return t0 + settings.len;
    endfunction
    function int last_busy_cycle();
      return t0 + settings.len - FSG_SETTINGS_LEAD;
    endfunction
    function int commit_edge();
      return t0 + settings.len + FSG_COMMIT_LATENCY;
    endfunction
  endclass

  class ucs_fsgen_model;
    local int num_outputs_p;
    local int num_links_p;
    local bit [FSG_MAX_LINKS-1:0] link_mask;
    local bit [31:0] taps_mask;

    // Index of the edge that get_outputs describes and step consumes next
    local int now;

    // Registers, contents in the latest cycle
    local bit enable;
    local bit hold_en;
    local bit cut_en;
    local bit [FSG_ST_W-1:0] status;
    local bit [FSG_ST_W-1:0] irq_en;
    local int frame_len;
    local bit [31:0] taps;
    local int hold_len;
    local int cut_n;
    local int launch;
    local int elem_fs_delay;
    local int expect_ofs;
    local int skew_tol;
    local int expect_tol;
    local bit [31:0] frame_count;
    local bit [31:0] meas_count;
    local bit [31:0] edge_count;
    local bit [31:0] res_frame;
    local int res_earliest;
    local int res_latest;
    local bit [5:0] res_arrived_count;
    local bit [5:0] res_edge_count;
    local bit [FSG_MAX_LINKS-1:0] res_arrived;
    local bit [FSG_MAX_LINKS-1:0] res_edge;
    local bit [FSG_MAX_LINKS-1:0] link_skew_err;
    local bit [FSG_MAX_LINKS-1:0] link_expect_err;
    local bit [FSG_MAX_LINKS-1:0] last_arrived;
    local int last_offset[FSG_MAX_LINKS];
    local bit [7:0] last_byte[FSG_MAX_LINKS];
    local int link_min[FSG_MAX_LINKS];
    local int link_max[FSG_MAX_LINKS];
    local bit [31:0] link_count[FSG_MAX_LINKS];

    // Frames scheduled and not yet committed, in t0 order
    local ucs_fsg_frame frames[$];
    local int frames_scheduled_n;
    local bit [31:0] prev_taps;
    local bit prev_taps_valid;
    local bit ever_stopped;
    // Output pulses still to come: edge -> output mask
    local bit [FSG_MAX_OUTPUTS-1:0] pulses[int];
    // Pulses contributed per edge and output, to see two frames meet
    local int pulse_owner[int];
    // STATUS bits set at a later edge: edge -> bits
    local bit [FSG_ST_W-1:0] status_due[int];

    // APB transfer in flight
    local bit apb_busy;
    local int apb_setup_edge;
    local bit apb_write;
    local bit [11:0] apb_addr;
    local bit [31:0] apb_wdata;
    local bit [31:0] apb_rdata;
    local bit apb_err;

    // |(STATUS & IRQ_EN) one and two cycles back
    local bit irq_level_1;
    local bit irq_level_2;

    // Statistics
    local int n_frames_started;
    local int n_frames_committed;
    local int n_frames_dropped;
    local int unsigned event_counts[FSG_EV_NUM];
    local bit [FSG_EV_NUM-1:0] step_events;
    // Per saturating counter: increments that reached 0xFFFF_FFFF and that found it there
    int unsigned sat_reached[FSG_SAT_NUM];
    int unsigned sat_held[FSG_SAT_NUM];

    function new(int num_outputs = 4, int num_links = 16);
      if (num_outputs < 1 || num_outputs > FSG_MAX_OUTPUTS)
        $fatal(1, "ucs_fsgen_model: NUM_OUTPUTS %0d", num_outputs);
      if (num_links < 1 || num_links > FSG_MAX_LINKS)
        $fatal(1, "ucs_fsgen_model: NUM_LINKS %0d", num_links);
      num_outputs_p = num_outputs;
      num_links_p = num_links;
      link_mask = '0;
      for (int k = 0; k < num_links; k++) link_mask[k] = 1'b1;
      taps_mask = '0;
      for (int k = 0; k < num_outputs; k++) taps_mask[4*k+:4] = 4'hF;
      now = 0;
      frames_scheduled_n = 0;
      n_frames_started = 0;
      n_frames_committed = 0;
      n_frames_dropped = 0;
      for (int e = 0; e < FSG_EV_NUM; e++) event_counts[e] = 0;
      step_events = '0;
      foreach (sat_reached[c]) begin
        sat_reached[c] = 0;
        sat_held[c] = 0;
      end
      reset_state();
    endfunction

    // ---------------------------------------------------------------- state changes

    // An int index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    local function void note(ucs_fsg_event_e event_id);
      step_events[int'(event_id)] = 1'b1;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    local function void clear_links();
      last_arrived = '0;
      link_skew_err = '0;
      link_expect_err = '0;
      for (int k = 0; k < FSG_MAX_LINKS; k++) begin
        last_offset[k] = 0;
        last_byte[k] = '0;
        link_min[k] = FSG_MIN_EMPTY;
        link_max[k] = 0;
        link_count[k] = '0;
      end
    endfunction

    // CTRL.CLEAR: counters, results, link registers and per-link errors; not STATUS
    local function void clear_all();
      frame_count = '0;
      meas_count = '0;
      edge_count = '0;
      res_frame = '0;
      res_earliest = 0;
      res_latest = 0;
      res_arrived_count = '0;
      res_edge_count = '0;
      res_arrived = '0;
      res_edge = '0;
      clear_links();
    endfunction

    local function void reset_state();
      if (frames.size() != 0) note(FSG_EV_RESET_DROP);
      foreach (frames[j]) if (frames[j].t0 < now) n_frames_dropped++;
      foreach (pulses[edge_key]) begin
        if (edge_key >= now && pulses[edge_key] != '0) note(FSG_EV_RESET_PULSES);
      end
      enable = 1'b0;
      hold_en = 1'b0;
      cut_en = 1'b0;
      status = '0;
      irq_en = '0;
      frame_len = FSG_RST_FRAME_LEN;
      taps = '0;
      hold_len = FSG_RST_HOLD_LEN;
      cut_n = FSG_RST_CUT_N;
      launch = FSG_RST_LAUNCH;
      elem_fs_delay = FSG_RST_ELEM_FS_DELAY;
      expect_ofs = FSG_RST_EXPECT;
      skew_tol = 0;
      expect_tol = 0;
      clear_all();
      frames.delete();
      pulses.delete();
      pulse_owner.delete();
      status_due.delete();
      prev_taps_valid = 1'b0;
      ever_stopped = 1'b0;
      apb_busy = 1'b0;
      apb_setup_edge = 0;
      apb_write = 1'b0;
      apb_addr = '0;
      apb_wdata = '0;
      apb_rdata = '0;
      apb_err = 1'b0;
      irq_level_1 = 1'b0;
      irq_level_2 = 1'b0;
    endfunction

    // A STATUS bit set by the hardware at a later edge
    // An int index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    local function void set_due(int edge_at, int bit_index);
      if (!status_due.exists(edge_at)) status_due[edge_at] = '0;
      status_due[edge_at][bit_index] = 1'b1;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // which: the counter, FSG_SAT_FRAME .. FSG_SAT_LINK + link (saturation events); an int
    // index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    local function bit [31:0] sat_inc(bit [31:0] value, int which);
      if (value == FSG_COUNTER_MAX) sat_held[which]++;
      else if (value == FSG_COUNTER_MAX - 32'd1) sat_reached[which]++;
      return (value == FSG_COUNTER_MAX) ? value : value + 32'd1;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    local function ucs_fsg_settings_t current_settings();
      ucs_fsg_settings_t settings;
      settings.len = frame_len;
      settings.taps = taps;
      settings.hold_en = hold_en;
      settings.hold_len = hold_len;
      settings.cut_en = cut_en;
      settings.cut_n = cut_n;
      settings.launch = launch;
      settings.elem_fs_delay = elem_fs_delay;
      settings.expect_ofs = expect_ofs;
      settings.skew_tol = skew_tol;
      settings.expect_tol = expect_tol;
      return settings;
    endfunction

    // A frame decided in the current cycle: its settings now, its pulses into the outputs
    local function void schedule(int t0, bit single_frame);
      ucs_fsg_frame frame;
      ucs_fsg_settings_t settings;
      int positions[$];
      int held;
      settings = current_settings();
      frame = new(frames_scheduled_n, t0, settings, single_frame);
      frames_scheduled_n++;
      frames.push_back(frame);
      held = 1;
      if (settings.hold_en) begin
        held = (settings.hold_len < 1) ? 1 : settings.hold_len;
        if (held > settings.len) held = settings.len;
        if (held > 1) note(FSG_EV_HOLD_FRAME);
        if (held == settings.len) note(FSG_EV_HOLD_FULL);
      end
      for (int p = 0; p < held; p++) positions.push_back(p);
      if (settings.cut_en) begin
        int cut_pos;
        cut_pos = fsg_cut_position(settings.launch, settings.elem_fs_delay, settings.cut_n);
        if (cut_pos >= 1 && cut_pos <= settings.len - 1) begin
          positions.push_back(cut_pos);
          note(FSG_EV_CUT_PULSE);
          if (cut_pos == settings.launch - settings.elem_fs_delay + 1 ||
              cut_pos == settings.launch - settings.elem_fs_delay + 2)
            note(FSG_EV_CUT_DECISION);
        end else begin
          set_due(t0 - FSG_CUT_ERR_LEAD, FSG_ST_CUT_ERR);
          note(FSG_EV_CUT_ERR);
        end
      end
      for (int k = 0; k < num_outputs_p; k++) begin
        foreach (positions[j]) begin
          int edge_at;
          edge_at = t0 + positions[j] + fsg_tap(settings.taps, k);
          if (pulse_owner.exists(
                  edge_at * FSG_MAX_OUTPUTS + k
              ) && pulse_owner[edge_at*FSG_MAX_OUTPUTS+k] != frame.index)
            note(FSG_EV_OVERLAP);
          pulse_owner[edge_at*FSG_MAX_OUTPUTS+k] = frame.index;
          if (!pulses.exists(edge_at)) pulses[edge_at] = '0;
          pulses[edge_at][k] = 1'b1;
        end
      end
      if (prev_taps_valid && prev_taps != (settings.taps & taps_mask)) note(FSG_EV_TAP_CHANGE);
      if (ever_stopped) note(FSG_EV_GAP_START);
      if (single_frame) note(FSG_EV_SINGLE_START);
      prev_taps = settings.taps & taps_mask;
      prev_taps_valid = 1'b1;
    endfunction

    // The timer in the current cycle: start from idle, follow back to back, or stop
    local function void timer_cycle(bit single_cmd);
      bit busy_now;
      ucs_fsg_frame deciding;
      busy_now = busy();
      deciding = null;
      foreach (frames[j]) begin
        if (frames[j].last_busy_cycle() == now) deciding = frames[j];
      end
      if (!busy_now) begin
        if (enable || single_cmd) schedule(now + FSG_SETTINGS_LEAD, single_cmd && !enable);
      end else begin
        if (single_cmd) begin
          set_due(now + 1, FSG_ST_SINGLE_ERR);
          note(FSG_EV_SINGLE_ERR);
        end
        if (deciding != null) begin
          if (enable) begin
            schedule(deciding.end_edge(), 1'b0);
          end else begin
            ever_stopped = 1'b1;
            note(FSG_EV_STOP);
          end
        end
      end
    endfunction

    local function void sample_links(bit [FSG_LINK_BITS-1:0] link_data);
      foreach (frames[j]) begin
        ucs_fsg_frame frame;
        frame = frames[j];
        if (now == frame.t0) begin
          for (int k = 0; k < num_links_p; k++) frame.edge_mask[k] = link_data[8*k];
          if (frame.edge_mask != '0) note(FSG_EV_EDGE_ACTIVE);
        end else if (now > frame.t0 && now < frame.end_edge()) begin
          for (int k = 0; k < num_links_p; k++) begin
            if (!frame.arrived[k] && link_data[8*k]) begin
              frame.arrived[k] = 1'b1;
              frame.offset[k] = now - frame.t0;
              frame.arrival_byte[k] = link_data[8*k+:8];
              if (frame.offset[k] == 1) note(FSG_EV_ARRIVAL_FIRST);
              if (frame.offset[k] == frame.len() - 1) note(FSG_EV_ARRIVAL_LAST);
            end
          end
        end
      end
    endfunction

    // Every result and update of a frame at once; returns the STATUS bits it sets
    local function bit [FSG_ST_W-1:0] commit(ucs_fsg_frame frame);
      bit [FSG_ST_W-1:0] status_set;
      int earliest;
      int latest;
      bit any_skew;
      bit any_expect;
      int frame_len_f;
      int skew_tol_f;
      int expect_lo;
      int expect_hi;
      bit [FSG_MAX_LINKS-1:0] arrived;
      frame_len_f = frame.settings.len;
      skew_tol_f = frame.settings.skew_tol;
      expect_lo = frame.settings.expect_ofs - frame.settings.expect_tol;
      expect_hi = frame.settings.expect_ofs + frame.settings.expect_tol;
      arrived = frame.arrived & link_mask;
      earliest = 0;
      latest = 0;
      if (arrived != '0) begin
        earliest = frame_len_f;
        for (int k = 0; k < num_links_p; k++) begin
          if (arrived[k]) begin
            if (frame.offset[k] < earliest) earliest = frame.offset[k];
            if (frame.offset[k] > latest) latest = frame.offset[k];
          end
        end
      end
      res_frame = frame.number;
      res_earliest = earliest;
      res_latest = latest;
      res_arrived = arrived;
      res_arrived_count = 6'($countones(arrived));
      res_edge = frame.edge_mask & link_mask;
      res_edge_count = 6'($countones(res_edge));
      any_skew = 1'b0;
      any_expect = 1'b0;
      for (int k = 0; k < num_links_p; k++) begin
        if (arrived[k]) begin
          int ofs;
          ofs = frame.offset[k];
          last_arrived[k] = 1'b1;
          last_offset[k] = ofs;
          last_byte[k] = frame.arrival_byte[k];
          if (ofs < link_min[k]) link_min[k] = ofs;
          if (ofs > link_max[k]) link_max[k] = ofs;
          link_count[k] = sat_inc(link_count[k], FSG_SAT_LINK + k);
          if (ofs - earliest > skew_tol_f) begin
            link_skew_err[k] = 1'b1;
            any_skew = 1'b1;
          end
          if (ofs > expect_hi) begin
            link_expect_err[k] = 1'b1;
            any_expect = 1'b1;
            note(FSG_EV_EXPECT_LATE);
          end
          if (ofs < expect_lo) begin
            link_expect_err[k] = 1'b1;
            any_expect = 1'b1;
            note(FSG_EV_EXPECT_EARLY);
          end
        end else begin
          last_arrived[k] = 1'b0;
          last_offset[k] = 0;
          last_byte[k] = '0;
        end
      end
      meas_count = sat_inc(meas_count, FSG_SAT_MEAS);
      if (res_edge != '0) edge_count = sat_inc(edge_count, FSG_SAT_EDGE);
      status_set = '0;
      status_set[FSG_ST_FRAME_DONE] = 1'b1;
      status_set[FSG_ST_SKEW] = any_skew;
      status_set[FSG_ST_EXPECT] = any_expect;
      status_set[FSG_ST_EDGE] = res_edge != '0;
      status = status | status_set;
      n_frames_committed++;
      note(FSG_EV_COMMIT);
      if (any_skew) note(FSG_EV_SKEW_ERR);
      if (arrived == '0) note(FSG_EV_NONE_ARRIVED);
      else if (arrived == link_mask) note(FSG_EV_ALL_ARRIVED);
      else note(FSG_EV_LINK_NEVER);
      if (arrived != '0 && latest == earliest) note(FSG_EV_ALIGNED);
      return status_set;
    endfunction

    // Address decode: read-only, mapped, and the read value in the current cycle
    local function void decode(input bit [11:0] addr, input bit write, output bit err,
                               output bit [31:0] value, output bit read_only);
      err = 1'b0;
      read_only = 1'b0;
      value = '0;
      if (addr[1:0] != 2'b00) begin
        err = 1'b1;
      end else if (addr >= FSG_ADDR_LINK_BASE) begin
        int link;
        bit [3:0] field;
        link  = (int'(addr) - int'(FSG_ADDR_LINK_BASE)) / FSG_LINK_STRIDE;
        field = addr[3:0];
        if (link >= num_links_p) begin
          err = 1'b1;
        end else begin
          case (field)
            FSG_LINK_LAST: begin
              read_only = 1'b1;
              value = {7'b0, last_arrived[link], last_byte[link], 16'(last_offset[link])};
            end
            FSG_LINK_MINMAX: value = {16'(link_max[link]), 16'(link_min[link])};
            FSG_LINK_COUNT: value = link_count[link];
            default: err = 1'b1;
          endcase
        end
      end else begin
        case (addr)
          FSG_ADDR_ID: begin
            read_only = 1'b1;
            value = FSG_ID_VALUE;
          end
          FSG_ADDR_CTRL: begin
            value[FSG_CTRL_ENABLE] = enable;
            value[FSG_CTRL_HOLD_EN] = hold_en;
            value[FSG_CTRL_CUT_EN] = cut_en;
            value[FSG_CTRL_BUSY] = busy();
          end
          FSG_ADDR_STATUS: value = 32'(status);
          FSG_ADDR_IRQ_EN: value = 32'(irq_en);
          FSG_ADDR_FRAME_LEN: value = frame_len;
          FSG_ADDR_TAPS: value = taps & taps_mask;
          FSG_ADDR_TEST: value = {16'b0, 8'(cut_n), 8'(hold_len)};
          FSG_ADDR_LAUNCH: value = {20'b0, 4'(elem_fs_delay), 8'(launch)};
          FSG_ADDR_EXPECT: value = expect_ofs;
          FSG_ADDR_TOL: value = {16'b0, 8'(expect_tol), 8'(skew_tol)};
          FSG_ADDR_FRAME_COUNT: value = frame_count;
          FSG_ADDR_MEAS_COUNT: value = meas_count;
          FSG_ADDR_EDGE_COUNT: value = edge_count;
          FSG_ADDR_RES_FRAME: begin
            read_only = 1'b1;
            value = res_frame;
          end
          FSG_ADDR_RES_SPAN: begin
            read_only = 1'b1;
            value = {16'(res_latest), 16'(res_earliest)};
          end
          FSG_ADDR_RES_SKEW: begin
            read_only = 1'b1;
            value = {2'b0, res_edge_count, 2'b0, res_arrived_count, 16'(res_latest - res_earliest)};
          end
          FSG_ADDR_RES_ARRIVED: begin
            read_only = 1'b1;
            value = res_arrived;
          end
          FSG_ADDR_RES_EDGE: begin
            read_only = 1'b1;
            value = res_edge;
          end
          FSG_ADDR_LINK_SKEW_ERR: value = link_skew_err;
          FSG_ADDR_LINK_EXPECT_ERR: value = link_expect_err;
          default: err = 1'b1;
        endcase
      end
      if (write && read_only) err = 1'b1;
      if (err) value = '0;
    endfunction

    // A write completing at edge now, before the hardware updates of the same edge; the link
    // index is an int of which only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    local function void apply_write(input bit [11:0] addr, input bit [31:0] data,
                                    output bit single_cmd, output bit cleared_at);
      single_cmd = 1'b0;
      cleared_at = 1'b0;
      if (busy() && addr inside {FSG_ADDR_FRAME_LEN, FSG_ADDR_TAPS, FSG_ADDR_TEST, FSG_ADDR_LAUNCH,
                                 FSG_ADDR_EXPECT, FSG_ADDR_TOL})
        note(FSG_EV_SETTING_BUSY);
      if (addr >= FSG_ADDR_LINK_BASE) begin
        int link;
        link = (int'(addr) - int'(FSG_ADDR_LINK_BASE)) / FSG_LINK_STRIDE;
        if (addr[3:0] == FSG_LINK_MINMAX) begin
          link_min[link] = FSG_MIN_EMPTY;
          link_max[link] = 0;
        end else begin
          link_count[link] = '0;
        end
        cleared_at = 1'b1;
        return;
      end
      case (addr)
        FSG_ADDR_CTRL: begin
          enable = data[FSG_CTRL_ENABLE];
          hold_en = data[FSG_CTRL_HOLD_EN];
          cut_en = data[FSG_CTRL_CUT_EN];
          single_cmd = data[FSG_CTRL_SINGLE];
          if (data[FSG_CTRL_CLEAR]) begin
            clear_all();
            cleared_at = 1'b1;
            note(FSG_EV_CLEAR_CMD);
          end
        end
        FSG_ADDR_STATUS: status = status & ~data[FSG_ST_W-1:0];
        FSG_ADDR_IRQ_EN: irq_en = data[FSG_ST_W-1:0];
        FSG_ADDR_FRAME_LEN: begin
          if (int'(data[15:0]) < FSG_LEN_MIN) begin
            status[FSG_ST_LEN_ERR] = 1'b1;
            note(FSG_EV_LEN_ERR);
          end else begin
            frame_len = int'(data[15:0]);
          end
        end
        FSG_ADDR_TAPS: taps = data & taps_mask;
        FSG_ADDR_TEST: begin
          hold_len = int'(data[7:0]);
          cut_n = int'(data[15:8]);
        end
        FSG_ADDR_LAUNCH: begin
          launch = int'(data[7:0]);
          elem_fs_delay = int'(data[11:8]);
        end
        FSG_ADDR_EXPECT: expect_ofs = int'(data[15:0]);
        FSG_ADDR_TOL: begin
          skew_tol   = int'(data[7:0]);
          expect_tol = int'(data[15:8]);
        end
        FSG_ADDR_FRAME_COUNT: frame_count = '0;
        FSG_ADDR_MEAS_COUNT: begin
          meas_count = '0;
          cleared_at = 1'b1;
        end
        FSG_ADDR_EDGE_COUNT: begin
          edge_count = '0;
          cleared_at = 1'b1;
        end
        FSG_ADDR_LINK_SKEW_ERR: begin
          link_skew_err = link_skew_err & ~data[FSG_MAX_LINKS-1:0];
          cleared_at = 1'b1;
        end
        FSG_ADDR_LINK_EXPECT_ERR: begin
          link_expect_err = link_expect_err & ~data[FSG_MAX_LINKS-1:0];
          cleared_at = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // verilator lint_on UNUSEDSIGNAL

    // Consume the pins sampled at edge now
    function void step(input bit rst_n, input bit psel, input bit penable, input bit pwrite,
                       input bit [11:0] paddr, input bit [31:0] pwdata,
                       input bit [FSG_LINK_BITS-1:0] link_data);
      bit single_cmd;
      bit cleared_at;
      bit [FSG_ST_W-1:0] status_written;
      bit count_cleared;
      step_events = '0;
      if (!rst_n) begin
        reset_state();
        finish_step();
        return;
      end
      single_cmd = 1'b0;
      cleared_at = 1'b0;
      status_written = '0;
      count_cleared = 1'b0;
      // 1. A transfer completing at this edge; the write applies before every update
      if (apb_busy && now == apb_setup_edge + FSG_APB_LATENCY) begin
        if (apb_write && !apb_err) begin
          apply_write(apb_addr, apb_wdata, single_cmd, cleared_at);
          if (apb_addr == FSG_ADDR_STATUS) status_written = apb_wdata[FSG_ST_W-1:0];
          if (apb_addr == FSG_ADDR_FRAME_COUNT ||
              (apb_addr == FSG_ADDR_CTRL && apb_wdata[FSG_CTRL_CLEAR]))
            count_cleared = 1'b1;
        end
        apb_busy = 1'b0;
      end
      // 2. Hardware updates of this edge, onto the written values
      if (status_due.exists(now)) begin
        if ((status_due[now] & status_written) != '0) note(FSG_EV_W1C_AT_SET);
        status = status | status_due[now];
        status_due.delete(now);
      end
      foreach (frames[j]) begin
        if (frames[j].t0 == now) begin
          n_frames_started++;
          note(FSG_EV_FRAME);
        end
        if (frames[j].t0 + 1 == now) begin
          if (count_cleared) note(FSG_EV_CLEAR_AT_COUNT);
          frame_count = sat_inc(frame_count, FSG_SAT_FRAME);
          frames[j].numbered = 1'b1;
          frames[j].number = frame_count;
        end
      end
      sample_links(link_data);
      if (frames.size() != 0 && frames[0].commit_edge() == now) begin
        ucs_fsg_frame done_frame;
        done_frame = frames.pop_front();
        if (cleared_at) note(FSG_EV_CLEAR_AT_COMMIT);
        if ((commit(done_frame) & status_written) != '0) note(FSG_EV_W1C_AT_SET);
      end
      // 3. The timer's decision in this cycle
      timer_cycle(single_cmd);
      // 4. A transfer set up at this edge: decode it and take the read data from this cycle
      if (psel && !penable && !apb_busy) begin
        bit read_only;
        apb_busy = 1'b1;
        apb_setup_edge = now;
        apb_write = pwrite;
        apb_addr = paddr;
        apb_wdata = pwdata;
        decode(paddr, pwrite, apb_err, apb_rdata, read_only);
        if (apb_err && read_only) note(FSG_EV_ERR_RO);
        else if (apb_err) note(FSG_EV_ERR_UNMAPPED);
        if (pwrite) apb_rdata = '0;
      end
      // irq(t) = |(STATUS & IRQ_EN) of cycle t-2: a two-stage history
      if (irq_level_2) note(FSG_EV_IRQ);
      irq_level_2 = irq_level_1;
      irq_level_1 = |(status & irq_en);
      finish_step();
    endfunction

    // A reset pulse that falls and rises between two edges (specification, "Reset"): the block
    // is in its reset state for the next edge, which samples its inputs as the first edge after
    // a reset does. The edge count goes on.
    function void reset_between_edges();
      step_events = '0;
      reset_state();
      for (int e = 0; e < FSG_EV_NUM; e++) if (step_events[e]) event_counts[e]++;
      step_events = '0;
    endfunction

    local function void finish_step();
      if (pulses.exists(now)) pulses.delete(now);
      for (int k = 0; k < FSG_MAX_OUTPUTS; k++) begin
        if (pulse_owner.exists(now * FSG_MAX_OUTPUTS + k))
          pulse_owner.delete(now * FSG_MAX_OUTPUTS + k);
      end
      for (int e = 0; e < FSG_EV_NUM; e++) if (step_events[e]) event_counts[e]++;
      now++;
    endfunction

    // ---------------------------------------------------------------- predictions

    // Outputs at edge now (before step consumes it). With rst_n low every output is at its
    // reset value. read_valid: a read completes at this edge (prdata is specified).
    function void get_outputs(input bit rst_n, output bit [FSG_MAX_OUTPUTS-1:0] frame_start_out,
                              output bit irq, output bit pready, output bit pslverr,
                              output bit [31:0] prdata, output bit read_valid);
      frame_start_out = '0;
      irq = 1'b0;
      pready = 1'b0;
      pslverr = 1'b0;
      prdata = '0;
      read_valid = 1'b0;
      if (!rst_n) return;
      if (pulses.exists(now)) frame_start_out = pulses[now];
      irq = irq_level_2;
      if (apb_busy && now == apb_setup_edge + FSG_APB_LATENCY) begin
        pready = 1'b1;
        pslverr = apb_err;
        prdata = apb_rdata;
        read_valid = !apb_write;
      end
    endfunction

    // ---------------------------------------------------------------- bench queries

    // Frame start outputs at edge now, as get_outputs predicts them
    function bit [FSG_MAX_OUTPUTS-1:0] frame_starts(bit rst_n);
      if (!rst_n || !pulses.exists(now)) return '0;
      return pulses[now];
    endfunction

    function int edge_index();
      return now;
    endfunction
    // The timer is busy in the latest cycle (section "Frame timer")
    function bit busy();
      foreach (frames[j]) begin
        if (frames[j].t0 - FSG_BUSY_LEAD <= now && now <= frames[j].last_busy_cycle()) return 1'b1;
      end
      return 1'b0;
    endfunction
    // Frames scheduled, started or measuring, not yet committed
    function int frames_pending();
      return frames.size();
    endfunction
    // The frame whose positions cover edge (t0 <= edge < E), or null; a frame is known from
    // cycle t0-4 on
    function ucs_fsg_frame frame_at(int edge_at);
      foreach (frames[j]) begin
        if (frames[j].t0 <= edge_at && edge_at < frames[j].end_edge()) return frames[j];
      end
      return null;
    endfunction
    // The latest scheduled frame, or null
    function ucs_fsg_frame newest_frame();
      if (frames.size() == 0) return null;
      return frames[frames.size()-1];
    endfunction
    function int frames_scheduled();
      return frames_scheduled_n;
    endfunction
    function int frames_started();
      return n_frames_started;
    endfunction
    function int frames_committed();
      return n_frames_committed;
    endfunction
    // Frames started (t0 passed) that a reset dropped before their commit
    function int frames_dropped();
      return n_frames_dropped;
    endfunction
    // An int index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    function int unsigned event_count(ucs_fsg_event_e event_id);
      return event_counts[event_id];
    endfunction
    // verilator lint_on UNUSEDSIGNAL
    function bit enabled();
      return enable;
    endfunction
    function int frame_length();
      return frame_len;
    endfunction
    function bit [31:0] frame_counter();
      return frame_count;
    endfunction
    function bit [31:0] meas_counter();
      return meas_count;
    endfunction

    // A value the bench deposits into the design's counter at the same edge (saturate test):
    // the counter's contents from the latest cycle on.
    // An int index: only the bits that select an entry are read
    // verilator lint_off UNUSEDSIGNAL
    function void deposit_counter(int which, bit [31:0] value);
      if (which == FSG_SAT_FRAME) frame_count = value;
      else if (which == FSG_SAT_MEAS) meas_count = value;
      else if (which == FSG_SAT_EDGE) edge_count = value;
      else link_count[which-FSG_SAT_LINK] = value;
    endfunction
    // verilator lint_on UNUSEDSIGNAL
  endclass
  // verilator lint_on DECLFILENAME

endpackage
