// Edge-by-edge reference model of ucs_trace, written from its specification: APB3 slave timing
// and register file, capture coder (run-length entries, triggers, circular pre-trigger buffer,
// post-trigger length, stop on full), replay expander and comparator, status and irq.
// The package holds the model class and the types and constants its benches share.
// verilator lint_off DECLFILENAME
package ucs_trace_model_pkg;

  localparam int UCS_TRC_CMP_DELAY_MAX = 15;
  localparam bit [31:0] UCS_TRC_ID_VALUE = 32'h1C06_0100;
  localparam longint UCS_TRC_U32_MAX = 64'hFFFF_FFFF;

  // The register map and field constants; each bench uses a part of them
  // verilator lint_off UNUSEDPARAM
  // Register offsets (specification, "Registers")
  localparam bit [11:0] UCS_TRC_ID = 12'h000;
  localparam bit [11:0] UCS_TRC_CTRL = 12'h004;
  localparam bit [11:0] UCS_TRC_STATUS = 12'h008;
  localparam bit [11:0] UCS_TRC_IRQ_EN = 12'h00C;
  localparam bit [11:0] UCS_TRC_STATE = 12'h010;
  localparam bit [11:0] UCS_TRC_PARAMS = 12'h014;
  localparam bit [11:0] UCS_TRC_CAP_CFG = 12'h020;
  localparam bit [11:0] UCS_TRC_CAP_PRE = 12'h024;
  localparam bit [11:0] UCS_TRC_CAP_POST = 12'h028;
  localparam bit [11:0] UCS_TRC_CAP_TRIG_N = 12'h02C;
  localparam bit [11:0] UCS_TRC_CAP_PAT0 = 12'h030;
  localparam bit [11:0] UCS_TRC_CAP_PAT1 = 12'h034;
  localparam bit [11:0] UCS_TRC_CAP_PAT2 = 12'h038;
  localparam bit [11:0] UCS_TRC_CAP_MASK0 = 12'h03C;
  localparam bit [11:0] UCS_TRC_CAP_MASK1 = 12'h040;
  localparam bit [11:0] UCS_TRC_CAP_MASK2 = 12'h044;
  localparam bit [11:0] UCS_TRC_CAP_START = 12'h048;
  localparam bit [11:0] UCS_TRC_CAP_COUNT = 12'h04C;
  localparam bit [11:0] UCS_TRC_CAP_TRIG_IDX = 12'h050;
  localparam bit [11:0] UCS_TRC_RPL_CFG = 12'h060;
  localparam bit [11:0] UCS_TRC_RPL_LEN = 12'h064;
  localparam bit [11:0] UCS_TRC_RPL_LOOPS = 12'h068;
  localparam bit [11:0] UCS_TRC_CMP_DELAY = 12'h080;
  localparam bit [11:0] UCS_TRC_CMP_SKIP = 12'h084;
  localparam bit [11:0] UCS_TRC_CMP_MASK0 = 12'h088;
  localparam bit [11:0] UCS_TRC_CMP_MASK1 = 12'h08C;
  localparam bit [11:0] UCS_TRC_CMP_VECTORS = 12'h090;
  localparam bit [11:0] UCS_TRC_CMP_MISMATCHES = 12'h094;
  localparam bit [11:0] UCS_TRC_CMP_FIRST_IDX = 12'h098;
  localparam bit [11:0] UCS_TRC_CMP_FIRST_EXP0 = 12'h09C;
  localparam bit [11:0] UCS_TRC_CMP_FIRST_EXP1 = 12'h0A0;
  localparam bit [11:0] UCS_TRC_CMP_FIRST_ACT0 = 12'h0A4;
  localparam bit [11:0] UCS_TRC_CMP_FIRST_ACT1 = 12'h0A8;
  localparam bit [11:0] UCS_TRC_MEM_ADDR = 12'h0C0;
  localparam bit [11:0] UCS_TRC_MEM_DATA0 = 12'h0C4;
  localparam bit [11:0] UCS_TRC_MEM_DATA1 = 12'h0C8;
  localparam bit [11:0] UCS_TRC_MEM_DATA2 = 12'h0CC;

  // CTRL command bits
  localparam int UCS_TRC_CMD_CAP_START = 0;
  localparam int UCS_TRC_CMD_CAP_STOP = 1;
  localparam int UCS_TRC_CMD_CAP_TRIG = 2;
  localparam int UCS_TRC_CMD_RPL_START = 4;
  localparam int UCS_TRC_CMD_RPL_STOP = 5;
  // STATUS bits
  localparam int UCS_TRC_ST_TRIGGERED = 0;
  localparam int UCS_TRC_ST_CAP_DONE = 1;
  localparam int UCS_TRC_ST_CAP_FULL = 2;
  localparam int UCS_TRC_ST_RPL_DONE = 3;
  localparam int UCS_TRC_ST_MISMATCH = 4;
  localparam int UCS_TRC_ST_ERR_BUSY = 5;
  localparam int UCS_TRC_ST_ERR_LEN = 6;
  localparam int UCS_TRC_ST_ERR_ZERO = 7;
  // STATE bits
  localparam int UCS_TRC_STATE_ARMED = 0;
  localparam int UCS_TRC_STATE_POST = 1;
  localparam int UCS_TRC_STATE_CAP_BUSY = 2;
  localparam int UCS_TRC_STATE_RPL_RUN = 4;
  localparam int UCS_TRC_STATE_RPL_BUSY = 5;
  // Trigger kinds
  localparam int UCS_TRC_KIND_IMMEDIATE = 0;
  localparam int UCS_TRC_KIND_FRAME = 1;
  localparam int UCS_TRC_KIND_PATTERN = 2;
  localparam int UCS_TRC_KIND_SOFTWARE = 3;
  // Replay start to first driven vector, and compare to count update (specification, Replay
  // and Compare)
  localparam int UCS_TRC_RPL_LEAD = 5;
  localparam int UCS_TRC_CMP_LAG = 3;
  // The comparator's saturating counters, as the saturate test names them to the model and to
  // the bench's deposit process
  localparam int UCS_TRC_COUNTER_VECTORS = 0;
  localparam int UCS_TRC_COUNTER_MISMATCHES = 1;
  localparam int UCS_TRC_COUNTER_STREAM_IDX = 2;
  // verilator lint_on UNUSEDPARAM

  // Pins of the block at one rising edge, as the model consumes them
  typedef struct packed {
    bit rst_n;
    bit psel;
    bit penable;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [73:0] tap;  // the 74 tap pins in vector bit order
  } ucs_trc_pins_t;

  // Outputs at one rising edge, with the parts the model can predict
  typedef struct packed {
    bit [37:0] drv;  // {ack_from_output, route_swap, frame_start, data_in}
    bit drv_valid;
    bit irq;
    bit pready;
    bit pslverr;
    bit [31:0] prdata;
    bit prdata_known;
  } ucs_trc_outs_t;

  typedef struct {
    int at_edge;
    longint k;
    bit [35:0] expected;
  } ucs_trc_driven_t;

  typedef struct {
    int at_edge;
    longint k;
    bit mismatch;
    bit [35:0] expected;
    bit [35:0] actual;
  } ucs_trc_result_t;

  // Field helpers of the vector and the memory word (specification, "The vector and the entry");
  // each selects its part of the vector
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit [37:0] ucs_trc_inputs(bit [73:0] vec);
    return {vec[69:64], vec[31:0]};
  endfunction

  function automatic bit [35:0] ucs_trc_outputs(bit [73:0] vec);
    return {vec[73:70], vec[63:32]};
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic bit [73:0] ucs_trc_vector(bit [37:0] inputs, bit [35:0] outputs);
    return {outputs[35:32], inputs[37:32], outputs[31:0], inputs[31:0]};
  endfunction

  // Bench side of one APB bus: each transfer is one method call, so that the benches' many
  // register accesses share one copy of the bus master's code
  class ucs_trace_apb;
    virtual ucs_apb_if vif;

    function new(virtual ucs_apb_if bus);
      vif = bus;
    endfunction

    task write(input bit [11:0] addr, input bit [31:0] data, output bit err);
      logic resp;
      vif.write(addr, data, resp);
      err = resp;
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, output bit err);
      logic resp;
      logic [31:0] value;
      vif.read(addr, value, resp);
      data = value;
      err  = resp;
    endtask

    function int unsigned last_wait_cycles();
      return vif.last_wait_cycles;
    endfunction
  endclass

  class ucs_trace_model;
    // Instance parameters
    int cap_depth;
    int rpl_depth;
    int repeat_w;
    int cap_aw;
    int rpl_aw;
    int mem_aw;
    longint run_max;  // vectors in a saturated entry, 2^REPEAT_W
    bit [95:0] word_mask;

    // Edge last consumed: the state is that of cycle now
    int now;
    string errors[$];  // the model could not predict (bench misuse), reported by the bench

    // Memories, with the words the model knows
    bit [95:0] cap_mem[];
    bit cap_known[];
    int cap_write_edge[];
    bit [95:0] rpl_mem[];
    bit rpl_known[];

    // Register file
    bit [7:0] status;
    bit [7:0] irq_en;
    bit [1:0] cap_kind;
    bit cap_loop;
    int unsigned cap_pre;
    int unsigned cap_post;
    int unsigned cap_trig_n;
    bit [73:0] cap_pat;
    bit [73:0] cap_mask;
    int unsigned cap_start_reg;
    int unsigned cap_count_reg;
    int unsigned cap_trig_idx_reg;
    bit cap_trig_idx_known;
    bit rpl_cont;
    bit rpl_cmp_en;
    int unsigned rpl_len;
    int unsigned rpl_loops;
    int unsigned cmp_delay;
    int unsigned cmp_skip;
    bit [35:0] cmp_mask;
    longint cmp_vectors;
    longint cmp_mismatches;
    bit [31:0] first_idx;
    bit [35:0] first_exp;
    bit [35:0] first_act;
    bit mem_sel;
    int unsigned mem_addr;
    bit [31:0] stage0;
    bit [31:0] stage1;

    // Capture engine of the latest capture since reset
    bit cap_started;
    bit cap_ended;
    bit cap_triggered;
    bit cap_full;
    bit cap_open;
    int cap_a;
    int cap_g;
    int cap_e;
    bit [73:0] open_vec;
    longint open_count;
    int total_closed;  // entries closed in this capture; entry m goes to address m mod depth
    int kept;  // after the trigger: kept entries
    longint post_count;
    longint fs_count;
    int run_of_ones;  // closed entries of one vector in a row

    // Replay engine of the latest replay since reset
    bit rpl_started;
    int rpl_a;
    longint rpl_end;  // E of the specification; -1 while not known (continuous, not stopped)
    int rpl_d;
    bit rpl_cmp;
    int unsigned rpl_skip_l;
    bit [35:0] rpl_mask_l;
    int unsigned rpl_len_l;
    int cur_entry;
    longint cur_left;
    longint rpl_k;
    ucs_trc_driven_t driven[$];
    ucs_trc_result_t results[$];
    bit [7:0] err_next;

    // APB slave transfer in progress
    bit xfer_active;
    int xfer_first;  // access cycle 1
    bit xfer_write;
    bit [11:0] xfer_addr;
    bit [31:0] xfer_wdata;
    bit xfer_mem_access;
    bit xfer_refused;
    int xfer_done_edge;
    bit xfer_err;

    // Output registers: their values show on the pins at edge now+1
    bit pready_q;
    bit pslverr_q;
    bit [31:0] prdata_q;
    bit prdata_known_q;
    bit [37:0] drv_q;
    bit drv_valid_q;

    // Cover counts (events the model saw)
    int cov_trig_kind[4];
    int cov_trig_soft;
    int cov_trig_with_start;
    int cov_pre_zero;
    int cov_pre_one;
    int cov_pre_mid;
    int cov_pre_full;
    int cov_pre_partial;
    int cov_end_post;
    int cov_end_post_one;
    int cov_end_post_exact_fill;  // post-trigger end on the entry that fills the memory: not full
    int cov_end_full;
    int cov_end_stop_armed;
    int cov_end_stop_post;
    int cov_post_zero;
    int cov_saturated;
    int cov_saturated_same;
    int cov_cap_run_of_ones;  // longest run of one-vector entries in a capture
    int cov_rpl_once;
    int cov_rpl_loops;
    int cov_rpl_cont_stop;
    int cov_rpl_stop_early;
    int cov_rpl_stop_mid;
    int cov_rpl_run_of_ones;
    int cov_rpl_sat_entries;
    int cov_err_busy_cap;
    int cov_err_busy_rpl;
    int cov_err_len;
    int cov_err_zero_rpl;
    int cov_err_zero_cap;
    int cov_compared;
    int cov_mismatch;
    int cov_masked_diff;
    int cov_record_load;
    int cov_record_reload;
    int cov_record_at_clear;  // a mismatch at the edge of the write that clears CMP_MISMATCH
    int cov_skip;
    int cov_delay[16];
    int cov_clear_collision;
    int cov_mem_refused_cap;
    int cov_mem_refused_rpl;
    int cov_mem_refused_write;
    int cov_mem_refused_in_row;  // a refused memory transfer right after a refused one
    // refused in each engine state: capture armed, capture post-trigger, capture ending (owned,
    // neither armed nor post), replay with CONT = 0, replay with CONT = 1
    int cov_mem_refused_state[5];
    // per memory (MEM_ADDR.SEL): access cycle 1 in the engine's last owned cycle, and in the
    // first free cycle after it
    int cov_mem_refused_last[2];
    int cov_mem_served_first[2];
    int cov_mem_served_other;  // served while the engine of the other memory owns it
    int cov_mem_read_idle;
    bit last_mem_refused;
    int cov_mem_write;
    int cov_reset_cap_running;
    int cov_reset_rpl_running;
    int cov_reset_pulses;  // resets between two edges that no edge sampled
    int cov_pslverr;
    int cov_loop_capture;
    int cov_stop_over_trigger;
    int cov_counter_deposit[3];  // values deposited by the bench, per counter
    int cov_counter_held[3];  // events counted while the counter stood at 2^32 - 1
    int rpl_ones_run;
    int loads_this_run;

    function new(int cap_depth_p, int rpl_depth_p, int repeat_w_p);
      cap_depth = cap_depth_p;
      rpl_depth = rpl_depth_p;
      repeat_w = repeat_w_p;
      cap_aw = $clog2(cap_depth);
      rpl_aw = $clog2(rpl_depth);
      mem_aw = (cap_aw > rpl_aw) ? cap_aw : rpl_aw;
      run_max = longint'(1) << repeat_w;
      word_mask = (96'h1 << (74 + repeat_w)) - 96'h1;
      cap_mem = new[cap_depth];
      cap_known = new[cap_depth];
      cap_write_edge = new[cap_depth];
      rpl_mem = new[rpl_depth];
      rpl_known = new[rpl_depth];
      foreach (cap_known[k]) begin
        cap_known[k] = 1'b0;
        cap_write_edge[k] = -1;
      end
      foreach (rpl_known[k]) rpl_known[k] = 1'b0;
      now = 0;
      clear_covers();
      reset_state();
    endfunction

    function void clear_covers();
      foreach (cov_trig_kind[k]) cov_trig_kind[k] = 0;
      foreach (cov_delay[k]) cov_delay[k] = 0;
      foreach (cov_counter_deposit[k]) cov_counter_deposit[k] = 0;
      foreach (cov_counter_held[k]) cov_counter_held[k] = 0;
      cov_trig_soft = 0;
      cov_trig_with_start = 0;
      cov_pre_zero = 0;
      cov_pre_one = 0;
      cov_pre_mid = 0;
      cov_pre_full = 0;
      cov_pre_partial = 0;
      cov_end_post = 0;
      cov_end_post_one = 0;
      cov_end_post_exact_fill = 0;
      cov_end_full = 0;
      cov_end_stop_armed = 0;
      cov_end_stop_post = 0;
      cov_post_zero = 0;
      cov_saturated = 0;
      cov_saturated_same = 0;
      cov_cap_run_of_ones = 0;
      cov_rpl_once = 0;
      cov_rpl_loops = 0;
      cov_rpl_cont_stop = 0;
      cov_rpl_stop_early = 0;
      cov_rpl_stop_mid = 0;
      cov_rpl_run_of_ones = 0;
      cov_rpl_sat_entries = 0;
      cov_err_busy_cap = 0;
      cov_err_busy_rpl = 0;
      cov_err_len = 0;
      cov_err_zero_rpl = 0;
      cov_err_zero_cap = 0;
      cov_compared = 0;
      cov_mismatch = 0;
      cov_masked_diff = 0;
      cov_record_load = 0;
      cov_record_reload = 0;
      cov_record_at_clear = 0;
      cov_skip = 0;
      cov_clear_collision = 0;
      cov_mem_refused_cap = 0;
      cov_mem_refused_rpl = 0;
      cov_mem_refused_write = 0;
      cov_mem_refused_in_row = 0;
      foreach (cov_mem_refused_state[k]) cov_mem_refused_state[k] = 0;
      foreach (cov_mem_refused_last[k]) cov_mem_refused_last[k] = 0;
      foreach (cov_mem_served_first[k]) cov_mem_served_first[k] = 0;
      cov_mem_served_other = 0;
      cov_mem_read_idle = 0;
      last_mem_refused = 1'b0;
      cov_mem_write = 0;
      cov_reset_cap_running = 0;
      cov_reset_rpl_running = 0;
      cov_reset_pulses = 0;
      cov_pslverr = 0;
      cov_loop_capture = 0;
      cov_stop_over_trigger = 0;
      rpl_ones_run = 0;
      loads_this_run = 0;
    endfunction

    // The reset of the specification's reset section: control state only, memories kept
    function void reset_state();
      status = '0;
      irq_en = '0;
      cap_kind = '0;
      cap_loop = 1'b0;
      cap_pre = 0;
      cap_post = 0;
      cap_trig_n = 1;
      cap_pat = '0;
      cap_mask = '0;
      cap_start_reg = 0;
      cap_count_reg = 0;
      cap_trig_idx_reg = 0;
      cap_trig_idx_known = 1'b1;
      rpl_cont = 1'b0;
      rpl_cmp_en = 1'b0;
      rpl_len = 0;
      rpl_loops = 1;
      cmp_delay = 0;
      cmp_skip = 0;
      cmp_mask = '0;
      cmp_vectors = 0;
      cmp_mismatches = 0;
      first_idx = 0;
      first_exp = '0;
      first_act = '0;
      mem_sel = 1'b0;
      mem_addr = 0;
      stage0 = '0;
      stage1 = '0;
      cap_started = 1'b0;
      cap_ended = 1'b0;
      cap_triggered = 1'b0;
      cap_full = 1'b0;
      cap_open = 1'b0;
      cap_a = 0;
      cap_g = 0;
      cap_e = 0;
      rpl_started = 1'b0;
      rpl_a = 0;
      rpl_end = -1;
      rpl_d = 0;
      driven.delete();
      results.delete();
      err_next = '0;
      xfer_active = 1'b0;
      pready_q = 1'b0;
      pslverr_q = 1'b0;
      prdata_q = '0;
      prdata_known_q = 1'b1;
      drv_q = '0;
      drv_valid_q = 1'b0;
    endfunction

    // The asynchronous reset (specification, "Reset"), acting on the state of cycle now: the
    // capture RAM writes from edge first_cut on are cut off.
    local function void reset_from(int first_cut);
      if (cap_mem_busy(now)) cov_reset_cap_running++;
      if (rpl_busy(now)) cov_reset_rpl_running++;
      foreach (cap_write_edge[k]) if (cap_write_edge[k] >= first_cut) cap_known[k] = 1'b0;
      reset_state();
    endfunction

    // A reset pulse that fell and rose after edge now, before the next edge: no edge samples
    // it, and it clears the same state as a reset at that edge.
    function void reset_between_edges();
      reset_from(now + 1);
      cov_reset_pulses++;
    endfunction

    local function void model_error(string msg);
      if (errors.size() < 8) errors.push_back($sformatf("edge %0d: %s", now, msg));
    endfunction

    // A counter value that the bench deposited in the design's counter flop in cycle now: the
    // model takes it at the same moment. Predictable only at a quiet moment: no comparator
    // result on its way to the counters, and for the stream index, a replay started whose first
    // vector is not driven yet (the start has cleared the index, no vector has used it)
    function void deposit_counter(int counter, bit [31:0] value);
      if (counter < UCS_TRC_COUNTER_VECTORS || counter > UCS_TRC_COUNTER_STREAM_IDX) begin
        model_error($sformatf("deposit in an unknown counter %0d", counter));
        return;
      end
      if (results.size() != 0) begin
        model_error("counter deposit while comparator results are on their way");
        return;
      end
      cov_counter_deposit[counter]++;
      case (counter)
        UCS_TRC_COUNTER_VECTORS: cmp_vectors = longint'(value);
        UCS_TRC_COUNTER_MISMATCHES: cmp_mismatches = longint'(value);
        default: begin
          if (!rpl_run(
                  now
              ) || driven.size() != 0 || rpl_k != 0 || now + 1 >= rpl_a + UCS_TRC_RPL_LEAD)
            model_error("stream index deposit outside the lead of a replay");
          rpl_k = longint'(value);
        end
      endcase
    endfunction

    // ------------------------------------------------------------ state bits of cycle c
    function bit cap_armed(int c);
      return cap_started && c >= cap_a + 1 && (!cap_triggered || c <= cap_g + 1) &&
          (!cap_ended || c <= cap_e + 2);
    endfunction

    function bit cap_post_state(int c);
      return cap_started && cap_triggered && c >= cap_g + 2 && (!cap_ended || c <= cap_e + 2);
    endfunction

    function bit cap_mem_busy(int c);
      return cap_started && c >= cap_a + 1 && (!cap_ended || c <= cap_e + 3);
    endfunction

    function bit rpl_run(int c);
      return rpl_started && c >= rpl_a + 1 && (rpl_end < 0 || longint'(c) <= rpl_end - 2);
    endfunction

    function bit rpl_busy(int c);
      return rpl_started && c >= rpl_a + 1 &&
          (rpl_end < 0 || longint'(c) <= rpl_end + longint'(rpl_d) + 1);
    endfunction

    function bit mem_owned(bit sel, int c);
      return sel ? cap_mem_busy(c) : rpl_run(c);
    endfunction

    function bit [31:0] state_word(int c);
      bit [31:0] word = '0;
      word[UCS_TRC_STATE_ARMED] = cap_armed(c);
      word[UCS_TRC_STATE_POST] = cap_post_state(c);
      word[UCS_TRC_STATE_CAP_BUSY] = cap_mem_busy(c);
      word[UCS_TRC_STATE_RPL_RUN] = rpl_run(c);
      word[UCS_TRC_STATE_RPL_BUSY] = rpl_busy(c);
      return word;
    endfunction

    // Is the capture or replay engine doing anything (for the reset-in-operation covers)
    function bit capture_running();
      return cap_mem_busy(now);
    endfunction

    function bit replay_running();
      return rpl_busy(now);
    endfunction

    // ------------------------------------------------------------ APB decode
    local function bit is_mem_data(bit [11:0] addr);
      return addr == UCS_TRC_MEM_DATA0 || addr == UCS_TRC_MEM_DATA1 || addr == UCS_TRC_MEM_DATA2;
    endfunction

    local function bit is_ro(bit [11:0] addr);
      case (addr)
        UCS_TRC_ID, UCS_TRC_STATE, UCS_TRC_PARAMS, UCS_TRC_CAP_START, UCS_TRC_CAP_COUNT,
        UCS_TRC_CAP_TRIG_IDX, UCS_TRC_CMP_FIRST_IDX, UCS_TRC_CMP_FIRST_EXP0,
        UCS_TRC_CMP_FIRST_EXP1, UCS_TRC_CMP_FIRST_ACT0, UCS_TRC_CMP_FIRST_ACT1:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    local function bit is_cap_cfg(bit [11:0] addr);
      return addr >= UCS_TRC_CAP_CFG && addr <= UCS_TRC_CAP_MASK2;
    endfunction

    local function bit is_rpl_cfg(bit [11:0] addr);
      case (addr)
        UCS_TRC_RPL_CFG, UCS_TRC_RPL_LEN, UCS_TRC_RPL_LOOPS, UCS_TRC_CMP_DELAY, UCS_TRC_CMP_SKIP,
        UCS_TRC_CMP_MASK0, UCS_TRC_CMP_MASK1:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    local function bit is_mapped(bit [11:0] addr);
      if (addr[1:0] != 2'b00) return 1'b0;
      if (addr <= UCS_TRC_PARAMS) return 1'b1;
      if (addr >= UCS_TRC_CAP_CFG && addr <= UCS_TRC_CAP_TRIG_IDX) return 1'b1;
      if (addr >= UCS_TRC_RPL_CFG && addr <= UCS_TRC_RPL_LOOPS) return 1'b1;
      if (addr >= UCS_TRC_CMP_DELAY && addr <= UCS_TRC_CMP_FIRST_ACT1) return 1'b1;
      if (addr >= UCS_TRC_MEM_ADDR && addr <= UCS_TRC_MEM_DATA2) return 1'b1;
      return 1'b0;
    endfunction

    // Cover counts of a memory transfer whose access cycle 1 is cycle c
    local function void mem_access_cover(int c);
      bit refused = mem_owned(mem_sel, c);
      if (refused) begin
        if (mem_sel) begin
          cov_mem_refused_cap++;
          if (cap_armed(c)) cov_mem_refused_state[0]++;
          else if (cap_post_state(c)) cov_mem_refused_state[1]++;
          else cov_mem_refused_state[2]++;
        end else begin
          cov_mem_refused_rpl++;
          cov_mem_refused_state[rpl_cont?4 : 3]++;
        end
        if (xfer_write) cov_mem_refused_write++;
        if (last_mem_refused) cov_mem_refused_in_row++;
        if (!mem_owned(mem_sel, c + 1)) cov_mem_refused_last[mem_sel]++;
      end else begin
        if (!xfer_write) cov_mem_read_idle++;
        if (mem_owned(mem_sel, c - 1)) cov_mem_served_first[mem_sel]++;
        if (mem_owned(!mem_sel, c)) cov_mem_served_other++;
      end
      last_mem_refused = refused;
    endfunction

    local function int unsigned mem_index(bit sel);
      return sel ? (mem_addr % cap_depth) : (mem_addr % rpl_depth);
    endfunction

    // PSLVERR and read data of the transfer, from the registers of cycle now
    local function void decide(output bit err, output bit [31:0] rdata, output bit known);
      int c = now;
      bit [11:0] addr = xfer_addr;
      err   = 1'b0;
      rdata = '0;
      known = 1'b1;
      if (!is_mapped(addr)) begin
        err = 1'b1;
        return;
      end
      if (xfer_write) begin
        if (is_ro(addr)) err = 1'b1;
        else if (is_cap_cfg(addr) && cap_mem_busy(c)) err = 1'b1;
        else if (is_rpl_cfg(addr) && rpl_busy(c)) err = 1'b1;
        return;
      end
      case (addr)
        UCS_TRC_ID: rdata = UCS_TRC_ID_VALUE;
        UCS_TRC_CTRL: rdata = '0;
        UCS_TRC_STATUS: rdata = {24'h0, status};
        UCS_TRC_IRQ_EN: rdata = {24'h0, irq_en};
        UCS_TRC_STATE: rdata = state_word(c);
        UCS_TRC_PARAMS:
        rdata = {
          4'h0, 4'(UCS_TRC_CMP_DELAY_MAX), 3'h0, 5'(repeat_w), 3'h0, 5'(rpl_aw), 3'h0, 5'(cap_aw)
        };
        UCS_TRC_CAP_CFG: rdata = {27'h0, cap_loop, 2'b00, cap_kind};
        UCS_TRC_CAP_PRE: rdata = cap_pre;
        UCS_TRC_CAP_POST: rdata = cap_post;
        UCS_TRC_CAP_TRIG_N: rdata = cap_trig_n;
        UCS_TRC_CAP_PAT0: rdata = cap_pat[31:0];
        UCS_TRC_CAP_PAT1: rdata = cap_pat[63:32];
        UCS_TRC_CAP_PAT2: rdata = {22'h0, cap_pat[73:64]};
        UCS_TRC_CAP_MASK0: rdata = cap_mask[31:0];
        UCS_TRC_CAP_MASK1: rdata = cap_mask[63:32];
        UCS_TRC_CAP_MASK2: rdata = {22'h0, cap_mask[73:64]};
        UCS_TRC_CAP_START: begin
          rdata = cap_start_reg;
          known = !cap_mem_busy(c);
        end
        UCS_TRC_CAP_COUNT: begin
          rdata = cap_count_reg;
          known = !cap_mem_busy(c);
        end
        UCS_TRC_CAP_TRIG_IDX: begin
          rdata = cap_trig_idx_reg;
          known = !cap_mem_busy(c) && cap_trig_idx_known;
        end
        UCS_TRC_RPL_CFG: rdata = {27'h0, rpl_cmp_en, 3'b000, rpl_cont};
        UCS_TRC_RPL_LEN: rdata = rpl_len;
        UCS_TRC_RPL_LOOPS: rdata = rpl_loops;
        UCS_TRC_CMP_DELAY: rdata = cmp_delay;
        UCS_TRC_CMP_SKIP: rdata = cmp_skip;
        UCS_TRC_CMP_MASK0: rdata = cmp_mask[31:0];
        UCS_TRC_CMP_MASK1: rdata = {28'h0, cmp_mask[35:32]};
        UCS_TRC_CMP_VECTORS: rdata = 32'(cmp_vectors);
        UCS_TRC_CMP_MISMATCHES: rdata = 32'(cmp_mismatches);
        UCS_TRC_CMP_FIRST_IDX: rdata = first_idx;
        UCS_TRC_CMP_FIRST_EXP0: rdata = first_exp[31:0];
        UCS_TRC_CMP_FIRST_EXP1: rdata = {28'h0, first_exp[35:32]};
        UCS_TRC_CMP_FIRST_ACT0: rdata = first_act[31:0];
        UCS_TRC_CMP_FIRST_ACT1: rdata = {28'h0, first_act[35:32]};
        UCS_TRC_MEM_ADDR: rdata = {mem_sel, 31'(mem_addr)};
        UCS_TRC_MEM_DATA0, UCS_TRC_MEM_DATA1, UCS_TRC_MEM_DATA2: begin
          int unsigned idx = mem_index(mem_sel);
          bit [95:0] word = mem_sel ? cap_mem[idx] : rpl_mem[idx];
          known = mem_sel ? cap_known[idx] : rpl_known[idx];
          if (addr == UCS_TRC_MEM_DATA0) rdata = word[31:0];
          else if (addr == UCS_TRC_MEM_DATA1) rdata = word[63:32];
          else rdata = word[95:64];
        end
        default: rdata = '0;
      endcase
    endfunction

    // ------------------------------------------------------------ capture engine
    local function void close_entry(int write_edge);
      int addr = total_closed % cap_depth;
      cap_mem[addr] = {22'(open_count - 1), open_vec} & word_mask;
      cap_known[addr] = 1'b1;
      cap_write_edge[addr] = write_edge;
      if (open_count == run_max) cov_saturated++;
      if (open_count == 1) begin
        run_of_ones++;
        if (run_of_ones > cov_cap_run_of_ones) cov_cap_run_of_ones = run_of_ones;
      end else begin
        run_of_ones = 0;
      end
      total_closed++;
      cap_open = 1'b0;
    endfunction

    local function void end_capture(int last_edge, bit full);
      int first;
      if (cap_open) begin
        close_entry(last_edge + 4);
        if (cap_triggered) kept++;
      end
      if (!cap_triggered) kept = (total_closed < int'(cap_pre)) ? total_closed : int'(cap_pre);
      cap_ended = 1'b1;
      cap_e = last_edge;
      cap_full = full;
      first = total_closed - kept;
      cap_start_reg = first % cap_depth;
      cap_count_reg = kept;
      // Words this capture wrote outside its kept entries are not part of the result
      for (int m = (total_closed > cap_depth) ? total_closed - cap_depth : 0; m < first; m++)
      cap_known[m%cap_depth] = 1'b0;
    endfunction

    local function bit starts_entry(bit [73:0] vec);
      if (!cap_open) return 1'b1;
      if (vec != open_vec) return 1'b1;
      if (open_count == run_max) begin
        cov_saturated_same++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    local function void open_entry(bit [73:0] vec);
      cap_open   = 1'b1;
      open_vec   = vec;
      open_count = 1;
    endfunction

    // Stream vector at edge t of a running capture, with the command tags of a CTRL write
    // completing at t
    local function void capture_vector(int t, bit [73:0] vec, bit stop_tag, bit trig_tag);
      int stream_idx = t - cap_a;
      if (!cap_started || cap_ended) return;
      if (stop_tag && stream_idx > 0) begin
        bit auto_fire;
        auto_fire = !cap_triggered && (trig_tag || auto_trigger(vec, stream_idx, 1'b0));
        if (auto_fire) cov_stop_over_trigger++;
        if (cap_triggered) cov_end_stop_post++;
        else cov_end_stop_armed++;
        end_capture(t - 1, 1'b0);
        return;
      end
      if (!cap_triggered) begin
        bit fire = auto_trigger(vec, stream_idx, 1'b1);
        if (trig_tag && !fire) cov_trig_soft++;
        else if (fire) cov_trig_kind[cap_kind]++;
        if (trig_tag && stream_idx == 0) cov_trig_with_start++;
        if (fire || trig_tag) begin
          int pre_entries;
          if (cap_open) close_entry(t + 3);
          pre_entries = total_closed;
          kept = (pre_entries < int'(cap_pre)) ? pre_entries : int'(cap_pre);
          if (pre_entries < int'(cap_pre)) cov_pre_partial++;
          if (kept == 0) cov_pre_zero++;
          else if (kept == 1) cov_pre_one++;
          else if (kept == cap_depth - 1) cov_pre_full++;
          else cov_pre_mid++;
          cap_trig_idx_reg = kept;
          cap_triggered = 1'b1;
          cap_g = t;
          open_entry(vec);
          post_count = 1;
          if (cap_post == 0) cov_post_zero++;
          if (cap_post == 1) begin
            cov_end_post_one++;
            cov_end_post++;
            end_capture(t, 1'b0);
          end
          return;
        end
        if (starts_entry(vec)) begin
          if (cap_open) close_entry(t + 3);
          open_entry(vec);
        end else begin
          open_count++;
        end
        return;
      end
      if (starts_entry(vec)) begin
        if (kept == cap_depth - 1) begin
          cov_end_full++;
          end_capture(t - 1, 1'b1);
          return;
        end
        close_entry(t + 3);
        kept++;
        open_entry(vec);
      end else begin
        open_count++;
      end
      post_count++;
      if (cap_post != 0 && post_count == longint'(cap_post)) begin
        cov_end_post++;
        end_capture(t, 1'b0);
        if (kept == cap_depth) cov_end_post_exact_fill++;
      end
    endfunction

    // Automatic trigger condition of an armed capture; count says whether frame starts count
    local function bit auto_trigger(bit [73:0] vec, int stream_idx, bit count);
      case (cap_kind)
        2'(UCS_TRC_KIND_IMMEDIATE): return stream_idx == 0;
        2'(UCS_TRC_KIND_FRAME): begin
          longint seen = fs_count + (vec[64] ? 1 : 0);
          if (count) fs_count = seen;
          return vec[64] && seen == longint'(cap_trig_n);
        end
        2'(UCS_TRC_KIND_PATTERN): return ((vec ^ cap_pat) & cap_mask) == '0;
        default: return 1'b0;
      endcase
    endfunction

    local function void start_capture(int t, bit [73:0] vec, bit trig_tag);
      cap_started = 1'b1;
      cap_ended = 1'b0;
      cap_triggered = 1'b0;
      cap_full = 1'b0;
      cap_open = 1'b0;
      cap_a = t;
      total_closed = 0;
      kept = 0;
      post_count = 0;
      fs_count = 0;
      run_of_ones = 0;
      cap_start_reg = 0;
      cap_count_reg = 0;
      cap_trig_idx_reg = 0;
      if (cap_loop) cov_loop_capture++;
      capture_vector(t, vec, 1'b0, trig_tag);
    endfunction

    // ------------------------------------------------------------ replay engine
    local function longint entry_runs(int idx);
      bit [21:0] field = rpl_mem[idx][95:74] & 22'((32'h1 << repeat_w) - 1);
      return longint'(field) + 1;
    endfunction

    local function void start_replay(int t);
      longint per_loop = 0;
      for (int i = 0; i < int'(rpl_len); i++) begin
        if (!rpl_known[i]) begin
          model_error($sformatf("replay started over replay RAM word %0d that was never written", i
                      ));
          return;
        end
        per_loop += entry_runs(i);
      end
      rpl_started = 1'b1;
      rpl_a = t;
      rpl_d = int'(cmp_delay);
      rpl_cmp = rpl_cmp_en;
      rpl_skip_l = cmp_skip;
      rpl_mask_l = cmp_mask;
      rpl_len_l = rpl_len;
      if (rpl_cont) rpl_end = -1;
      else rpl_end = longint'(t) + longint'(UCS_TRC_RPL_LEAD) + per_loop * longint'(rpl_loops);
      cur_entry = 0;
      cur_left = entry_runs(0);
      rpl_k = 0;
      rpl_ones_run = 0;
      loads_this_run = 0;
      if (!rpl_cont && rpl_loops == 1) cov_rpl_once++;
      if (!rpl_cont && rpl_loops > 1) cov_rpl_loops++;
      cov_delay[rpl_d]++;
      if (cmp_skip != 0 && rpl_cmp_en) cov_skip++;
    endfunction

    // Drive registers for the pin edge p
    local function void drive(int p);
      drv_q = '0;
      drv_valid_q = 1'b0;
      if (!rpl_started || p < rpl_a + UCS_TRC_RPL_LEAD) return;
      if (rpl_end >= 0 && longint'(p) > rpl_end - 1) return;
      begin
        bit [73:0] vec = rpl_mem[cur_entry][73:0];
        ucs_trc_driven_t rec;
        drv_q = ucs_trc_inputs(vec);
        drv_valid_q = 1'b1;
        rec.at_edge = p;
        rec.k = rpl_k;
        rec.expected = ucs_trc_outputs(vec);
        driven.push_back(rec);
        if (rpl_k < UCS_TRC_U32_MAX) rpl_k++;
        else cov_counter_held[UCS_TRC_COUNTER_STREAM_IDX]++;
        cur_left--;
        if (cur_left == 0) begin
          if (entry_runs(cur_entry) == 1) begin
            rpl_ones_run++;
            if (rpl_ones_run > cov_rpl_run_of_ones) cov_rpl_run_of_ones = rpl_ones_run;
          end else begin
            rpl_ones_run = 0;
          end
          if (entry_runs(cur_entry) == run_max) cov_rpl_sat_entries++;
          cur_entry = (cur_entry + 1 == int'(rpl_len_l)) ? 0 : cur_entry + 1;
          cur_left  = entry_runs(cur_entry);
        end
      end
    endfunction

    // ------------------------------------------------------------ one edge
    function ucs_trc_outs_t outputs(bit rst_n);
      ucs_trc_outs_t outs;
      outs.drv = rst_n ? drv_q : '0;
      outs.drv_valid = rst_n ? drv_valid_q : 1'b0;
      outs.irq = rst_n ? |(status & irq_en) : 1'b0;
      outs.pready = rst_n ? pready_q : 1'b0;
      outs.pslverr = rst_n ? pslverr_q : 1'b0;
      outs.prdata = rst_n ? prdata_q : '0;
      outs.prdata_known = rst_n ? prdata_known_q : 1'b1;
      return outs;
    endfunction

    function void step(ucs_trc_pins_t pins);
      int t = now + 1;
      bit completes = 1'b0;
      bit next_pready = 1'b0;
      bit next_err = 1'b0;
      bit [31:0] next_rdata = '0;
      bit next_known = 1'b1;
      bit [7:0] set_bits = '0;
      bit [7:0] clear_bits = '0;
      bit stop_cap = 1'b0;
      bit trig_cap = 1'b0;
      bit [31:0] ctrl = '0;
      bit clr_vectors = 1'b0;
      bit clr_mismatches = 1'b0;
      bit [73:0] vec;

      if (!pins.rst_n) begin
        reset_from(t);
        now = t;
        return;
      end

      // APB: transfer phases, with decisions taken from the registers of cycle t-1
      if (pins.psel && pins.penable) begin
        if (!xfer_active) begin
          xfer_active = 1'b1;
          xfer_first = t - 1;
          xfer_write = pins.pwrite;
          xfer_addr = pins.paddr;
          xfer_wdata = pins.pwdata;
          // A memory read or DATA2 write is refused (PSLVERR in access cycle 2, no effect)
          // when the selected memory is owned by its engine in access cycle 1, and served in
          // access cycle 4 when it is free (specification, "Indirect memory access")
          xfer_mem_access = is_mem_data(pins.paddr) &&
              (!pins.pwrite || pins.paddr == UCS_TRC_MEM_DATA2);
          xfer_refused = xfer_mem_access && mem_owned(mem_sel, xfer_first);
          xfer_done_edge = (xfer_mem_access && !xfer_refused) ? t + 3 : t + 1;
          if (xfer_mem_access) mem_access_cover(xfer_first);
        end else if (pready_q) begin
          completes = 1'b1;
        end
      end else if (xfer_active) begin
        model_error("APB transfer abandoned before PREADY");
        xfer_active = 1'b0;
      end
      if (xfer_active && !completes) begin
        if (t == xfer_done_edge - 1) begin
          if (xfer_refused) begin
            xfer_err   = 1'b1;
            next_rdata = '0;
            next_known = 1'b1;
          end else begin
            decide(xfer_err, next_rdata, next_known);
          end
          next_pready = 1'b1;
          next_err = xfer_err;
          if (xfer_write || xfer_err) begin
            next_rdata = '0;
            next_known = 1'b1;
          end
          if (xfer_err) cov_pslverr++;
        end
      end

      // Write effects at the completing edge
      if (completes) begin
        xfer_active = 1'b0;
        if (xfer_write && !xfer_err) begin
          bit [31:0] wd = xfer_wdata;
          case (xfer_addr)
            UCS_TRC_CTRL: ctrl = wd;
            UCS_TRC_STATUS: clear_bits = wd[7:0];
            UCS_TRC_IRQ_EN: irq_en = wd[7:0];
            UCS_TRC_CAP_CFG: begin
              cap_kind = wd[1:0];
              cap_loop = wd[4];
            end
            UCS_TRC_CAP_PRE: cap_pre = wd & ((32'h1 << cap_aw) - 1);
            UCS_TRC_CAP_POST: cap_post = wd;
            UCS_TRC_CAP_TRIG_N: cap_trig_n = wd;
            UCS_TRC_CAP_PAT0: cap_pat[31:0] = wd;
            UCS_TRC_CAP_PAT1: cap_pat[63:32] = wd;
            UCS_TRC_CAP_PAT2: cap_pat[73:64] = wd[9:0];
            UCS_TRC_CAP_MASK0: cap_mask[31:0] = wd;
            UCS_TRC_CAP_MASK1: cap_mask[63:32] = wd;
            UCS_TRC_CAP_MASK2: cap_mask[73:64] = wd[9:0];
            UCS_TRC_RPL_CFG: begin
              rpl_cont   = wd[0];
              rpl_cmp_en = wd[4];
            end
            UCS_TRC_RPL_LEN: rpl_len = wd & ((32'h1 << (rpl_aw + 1)) - 1);
            UCS_TRC_RPL_LOOPS: rpl_loops = wd;
            UCS_TRC_CMP_DELAY: cmp_delay = 32'(wd[3:0]);
            UCS_TRC_CMP_SKIP: cmp_skip = wd;
            UCS_TRC_CMP_MASK0: cmp_mask[31:0] = wd;
            UCS_TRC_CMP_MASK1: cmp_mask[35:32] = wd[3:0];
            UCS_TRC_CMP_VECTORS: clr_vectors = 1'b1;
            UCS_TRC_CMP_MISMATCHES: clr_mismatches = 1'b1;
            UCS_TRC_MEM_ADDR: begin
              mem_sel  = wd[31];
              mem_addr = wd & ((32'h1 << mem_aw) - 1);
            end
            UCS_TRC_MEM_DATA0: stage0 = wd;
            UCS_TRC_MEM_DATA1: stage1 = wd;
            UCS_TRC_MEM_DATA2: begin
              int unsigned idx = mem_index(mem_sel);
              bit [95:0] word = {wd, stage1, stage0} & word_mask;
              if (mem_sel) begin
                cap_mem[idx] = word;
                cap_known[idx] = 1'b1;
                cap_write_edge[idx] = t;
              end else begin
                rpl_mem[idx]   = word;
                rpl_known[idx] = 1'b1;
              end
              mem_addr = (mem_addr + 1) % (32'h1 << mem_aw);
              cov_mem_write++;
            end
            default: ;
          endcase
        end else if (!xfer_write && !xfer_err && xfer_addr == UCS_TRC_MEM_DATA2) begin
          mem_addr = (mem_addr + 1) % (32'h1 << mem_aw);
        end
      end
      stop_cap = ctrl[UCS_TRC_CMD_CAP_STOP];
      trig_cap = ctrl[UCS_TRC_CMD_CAP_TRIG];

      // Status events of this edge
      set_bits = err_next;
      err_next = '0;
      if (cap_started && cap_triggered && t == cap_g + 2) set_bits[UCS_TRC_ST_TRIGGERED] = 1'b1;
      if (cap_started && cap_ended && t == cap_e + 3) begin
        set_bits[UCS_TRC_ST_CAP_DONE] = 1'b1;
        if (cap_full) set_bits[UCS_TRC_ST_CAP_FULL] = 1'b1;
      end
      if (rpl_started && rpl_end >= 0 && longint'(t) == rpl_end + longint'(rpl_d) + 2)
        set_bits[UCS_TRC_ST_RPL_DONE] = 1'b1;
      // Comparator results counted at this edge; a clearing write wins
      while (results.size() > 0 && results[0].at_edge <= t) begin
        ucs_trc_result_t res = results.pop_front();
        if (clr_vectors || clr_mismatches) cov_clear_collision++;
        if (!clr_vectors && cmp_vectors == UCS_TRC_U32_MAX)
          cov_counter_held[UCS_TRC_COUNTER_VECTORS]++;
        if (!clr_vectors && cmp_vectors < UCS_TRC_U32_MAX) cmp_vectors++;
        if (res.mismatch) begin
          if (!clr_mismatches && cmp_mismatches == UCS_TRC_U32_MAX)
            cov_counter_held[UCS_TRC_COUNTER_MISMATCHES]++;
          if (!clr_mismatches && cmp_mismatches < UCS_TRC_U32_MAX) cmp_mismatches++;
          if (!status[UCS_TRC_ST_MISMATCH] || clear_bits[UCS_TRC_ST_MISMATCH]) begin
            if (loads_this_run > 0) cov_record_reload++;
            if (status[UCS_TRC_ST_MISMATCH]) cov_record_at_clear++;
            loads_this_run++;
            first_idx = 32'(res.k);
            first_exp = res.expected;
            first_act = res.actual;
            cov_record_load++;
          end
          set_bits[UCS_TRC_ST_MISMATCH] = 1'b1;
        end
      end
      if (clr_vectors) cmp_vectors = 0;
      if (clr_mismatches) cmp_mismatches = 0;

      // Capture: the vector of this edge (input bits from the drive pins in loop mode)
      vec = pins.tap;
      if (cap_loop) begin
        vec[31:0]  = drv_q[31:0];
        vec[69:64] = drv_q[37:32];
      end
      capture_vector(t, vec, stop_cap, trig_cap);

      // Replay stop, then the starts, each against the state of cycle t
      if (ctrl[UCS_TRC_CMD_RPL_STOP] && rpl_run(t)) begin
        if (rpl_end >= 0 && longint'(t) + 2 == rpl_end) begin
          // a stop on the last vector's edge cuts nothing
        end else begin
          if (t + 1 < rpl_a + UCS_TRC_RPL_LEAD) cov_rpl_stop_early++;
          else cov_rpl_stop_mid++;
          if (rpl_end < 0) cov_rpl_cont_stop++;
        end
        rpl_end = longint'(t) + 2;
      end
      if (ctrl[UCS_TRC_CMD_CAP_START]) begin
        if (cap_mem_busy(t)) begin
          err_next[UCS_TRC_ST_ERR_BUSY] = 1'b1;
          cov_err_busy_cap++;
        end else if (cap_kind == 2'(UCS_TRC_KIND_FRAME) && cap_trig_n == 0) begin
          err_next[UCS_TRC_ST_ERR_ZERO] = 1'b1;
          cov_err_zero_cap++;
        end else begin
          start_capture(t, vec, trig_cap);
        end
      end
      if (ctrl[UCS_TRC_CMD_RPL_START]) begin
        if (rpl_busy(t)) begin
          err_next[UCS_TRC_ST_ERR_BUSY] = 1'b1;
          cov_err_busy_rpl++;
        end else begin
          bit bad_len = rpl_len == 0 || rpl_len > rpl_depth;
          bit bad_loops = !rpl_cont && rpl_loops == 0;
          if (bad_len) begin
            err_next[UCS_TRC_ST_ERR_LEN] = 1'b1;
            cov_err_len++;
          end
          if (bad_loops) begin
            err_next[UCS_TRC_ST_ERR_ZERO] = 1'b1;
            cov_err_zero_rpl++;
          end
          if (!bad_len && !bad_loops) start_replay(t);
        end
      end

      status = (status & ~clear_bits) | set_bits;

      // Comparator: the actual outputs of this edge against the vector driven D edges earlier
      while (driven.size() > 0 && driven[0].at_edge + rpl_d <= t) begin
        ucs_trc_driven_t rec = driven.pop_front();
        if (rec.at_edge + rpl_d == t && rpl_cmp && rec.k >= longint'(rpl_skip_l)) begin
          ucs_trc_result_t res;
          bit [35:0] actual = ucs_trc_outputs(pins.tap);
          bit [35:0] diff = rec.expected ^ actual;
          res.at_edge = t + UCS_TRC_CMP_LAG;
          res.k = rec.k;
          res.expected = rec.expected;
          res.actual = actual;
          res.mismatch = (diff & ~rpl_mask_l) != '0;
          if (diff != '0 && !res.mismatch) cov_masked_diff++;
          if (res.mismatch) cov_mismatch++;
          cov_compared++;
          results.push_back(res);
        end
      end

      drive(t + 1);

      pready_q = next_pready;
      pslverr_q = next_err;
      prdata_q = next_rdata;
      prdata_known_q = next_known;
      now = t;
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
