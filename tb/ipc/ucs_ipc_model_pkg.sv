// Reference model of the input port controller ucs_ipc, written from its specification: the
// line side's enable per line edge, the crossing by edge times, delineation, HEC with the
// I.432 modes, lookup, admission, queues, offer selection, registers and counters per clk
// edge; the fabric link itself comes from the transmitter's model.
package ucs_ipc_model_pkg;
  import ucs_ipc_tb_pkg::*;
  import ucs_lnk_tx_model_pkg::*;

  // Register map (specification, "Registers")
  localparam logic [11:0] RegId = 12'h000, RegCtrl = 12'h004, RegStatus = 12'h008;
  localparam logic [11:0] RegIrqEn = 12'h00C, RegLaunch = 12'h010, RegAck = 12'h014;
  localparam logic [11:0] RegFrameLen = 12'h018, RegRetryLimit = 12'h01C, RegClpTh = 12'h020;
  localparam logic [11:0] RegState = 12'h024, RegMissHdr = 12'h028, RegTblAddr = 12'h02C;
  localparam logic [11:0] RegTblData0 = 12'h030, RegTblData1 = 12'h034, RegQramAddr = 12'h038;
  localparam logic [11:0] RegQramData = 12'h03C, RegCntBase = 12'h040, RegMapEnd = 12'h080;
  localparam logic [31:0] IdValue = 32'h1C01_0100;
  localparam int NumCounters = 16;
  // counter index = (address - 0x040) / 4
  localparam int CntRxCells = 0, CntRxShort = 1, CntRxLong = 2, CntHecErr = 3, CntHecCorr = 4;
  localparam int CntUnassigned = 5, CntMiss = 6, CntQdropHi = 7, CntQdropLo = 8;
  localparam int CntClpDrop = 9, CntQueued = 10, CntLaunched = 11, CntDelivered = 12;
  localparam int CntRetries = 13, CntRetryDrops = 14, CntRxOrphan = 15;
  // STATUS bits
  localparam int StCfgErr = 0, StRxLen = 1, StHecErr = 2, StHecCorr = 3, StMiss = 4;
  // LINE_OVF (bit 9) is never set while f(line_clk) <= f(clk), the only supported ratio
  localparam int StQdrop = 5, StClpDrop = 6, StRetryDrop = 7, StCut = 8;
  localparam int StOrphan = 10;
  localparam int CellOctets = 53;
  localparam longint JudgeLatency = 8;  // judge edge J = R + 8
  localparam longint TableReadLatency = 5;  // table read of an HDR entry at R + 5
  localparam longint ReadLatency = 3;  // FIFO word readable at R1 + 3
  localparam int HistDepth = 8;
  localparam int SyncStages = 2;  // IPC_SYNC_STAGES of the crossing resets
  localparam int CrossingRelease = SyncStages + 1;  // edges with both pins high before release
  localparam int KeptLinePeriods = 9;  // a line reset this long after a deciding octet keeps it
  localparam int LogDepth = 256;  // queue RAM writes kept for the bench

  typedef struct {
    logic [31:0] ctrl, irq_en, launch, ack, frame_len, retry_limit, clp_th;
    logic [31:0] miss_hdr, tbl_addr, qram_addr, status;
    logic [31:0] cnt[NumCounters];
    // live state shown by STATE
    bit hec_detect, in_flight, offer_valid, offer_prio;
    int fill_hi, fill_lo;
  } regs_t;

  // one cell as the model keeps it
  typedef struct {
    int id;
    logic [31:0] hdr_out;
    logic [7:0] payload[48];
    logic [3:0] dest;
    bit prio;
    // the source port for its tag, taken from CTRL.PORT at the first selection that offers it
    bit src_taken;
    logic [3:0] src;
  } qcell_t;

  // entry of the delineation pipeline, judged at edge j_edge
  typedef enum int {
    EN_HDR,
    EN_DATA,
    EN_END,
    EN_ABORT_SHORT,
    EN_ABORT_LONG,
    EN_ORPHAN
  } entry_kind_e;

  typedef struct {
    entry_kind_e kind;
    longint j_edge;
    logic [31:0] hdr;
    logic [7:0] hec;
    logic [7:0] payload[48];
    int word_no;  // DATA: payload word 1 .. 12
    bit with_end;  // DATA 12 that also ends the cell (its 53rd octet carried last)
    longint ud_time;  // bus time of the octet of the word that made the entry
  } entry_t;

  typedef struct {
    longint at_edge;  // the edge at which the register loads
    int counter;  // -1: none
    int status_bit;  // -1: none
    logic [31:0] value;  // MISS_HDR with a miss
  } event_t;

  typedef struct {
    longint t_write;  // simulation time of the line edge that writes the word
    logic soc, last;
    logic [7:0] octet;
    longint r_edge;  // clk edge at which it is read, once known
    longint t_bus;  // time of the line edge at which the octet was on utp_rx_data
  } word_t;

  // one change of a reset pin, at a simulation time in ps
  typedef struct {
    longint t;
    bit value;
  } pin_change_t;

  typedef struct {
    longint g_edge;
    int index;
    logic [63:0] value;
  } tbl_write_t;

  typedef struct {
    bit rst_n, frame_start, ack_to_input;
    bit psel, penable, pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
  } clk_in_t;

  typedef struct {
    logic [7:0] data_out;
    logic pready, pslverr, irq;
    logic [31:0] prdata;
  } clk_out_t;

  localparam int ApbNone = 0, ApbReg = 1, ApbTbl = 2, ApbQram = 3;

  // verilator lint_off DECLFILENAME
  class ucs_ipc_model;
    // verilator lint_on DECLFILENAME
    // the bench reads these through a handle
    // verilator lint_off UNUSEDSIGNAL
    // parameters of the instance
    int hdr_format = 0, vpi_bits = 2, vci_bits = 6, hi_slots = 8, lo_slots = 8;
    int tbl_aw, qram_aw;
    // ---------------------------------------------------------------- line side
    bit l_enb_n = 1, l_exp = 0;
    int l_cnt = 0;
    // ---------------------------------------------------------------- resets
    // Every change of the two reset pins, announced by the bench before it happens: rst_n, and
    // line_rst_n twice, as the line side sees it and as the clk side's crossing reset sees it
    // (the same, except in a copy of the model that tries another instant for the fall of the
    // clk side's crossing reset inside the specification's window).
    pin_change_t rst_view[$], line_view_line[$], line_view_clk[$];
    longint line_period = 10000, clk_period = 2000;
    longint last_line_fall = -1;
    longint views_settled = 0;  // the latest announced change of any view
    int line_xcnt = 0, clk_xcnt = 0;  // edges since both pins high, up to CrossingRelease
    bit line_norm_hist[2];
    bit spec_invalid = 0;  // an outcome that the specification's window does not allow
    string invalid_why = "";
    longint clk_shift = 0;  // this copy's shift of the crossing fall on the clk side
    int n_line_resets = 0, n_clk_resets = 0, n_abandoned = 0, n_flushed_words = 0;
    int n_cut_cells = 0;  // cells open in delineation at a line reset (their rest never read)
    longint enable_time[$];  // clk edge times at which CTRL.ENABLE changed
    bit enable_value[$];
    word_t words[$];  // in the crossing, not yet read
    longint last_r = -100;
    int line_octets = 0, line_cells_started = 0;
    // ---------------------------------------------------------------- clk side
    longint edge_no = 0;
    longint edge_time = 0;
    regs_t regs;
    regs_t hist[HistDepth];  // registers after edges t, t-1, ..
    logic [31:0] staging;
    logic [63:0] table_mem[];
    bit table_known[];
    tbl_write_t tbl_log[$];
    // delineation
    longint tbl_reads[$];  // edges of the lookup's table reads
    int d_n = 0;
    bit popped_hi = 0, popped_lo = 0;  // a result's pop at this edge, per queue
    longint cur_t_bus = 0;
    bit d_long = 1;  // skip: words without a start flag discarded uncounted
    logic [7:0] d_octets[CellOctets];
    entry_t pipe[$];
    // judgement of the open cell
    bit c_admit, c_corr, c_hdr_seen;
    int c_outcome;
    logic [31:0] c_hdr_corr;
    bit c_prio, c_mode_after;
    qcell_t c_cell;
    bit mode_detect = 0;
    int next_id = 1;
    // queues and offer
    qcell_t q_hi[$], q_lo[$];
    bit offer_valid = 0, offer_new = 0;
    qcell_t offer_cell;
    bit in_flight = 0, held_retry = 0;
    qcell_t flight_cell;
    qcell_t held_cell;
    // link
    lnk_tx_model lnk = new();
    bit lnk_launch = 0, lnk_delivered = 0, lnk_retry = 0, lnk_dropped = 0, lnk_cut = 0;
    bit lnk_cfg_err = 0;
    bit rd_en_hist[2];
    int rd_idx_hist[2];
    qcell_t rd_cell_hist[2];
    // counter and status events, applied at their edge
    event_t events[$];
    int c_slot, hi_tail = 0, lo_tail = 0, hi_head = 0, lo_head = 0;
    bit commit_pending = 0;
    qcell_t commit_cell;
    int table_unknown = 0;
    string model_error = "";
    // queue RAM words as the writer left them, with the edge of the last write
    logic [31:0] qram[];
    longint qram_edge[];
    logic [31:0] qram_prev[];
    bit qram_prev_known[];
    bit miss_pending = 0;
    logic [31:0] miss_value;
    longint frame_t0 = -1000;
    // frame start at the last edge, and LAUNCH >= 4 in settings(t), (t-1), (t-2), (t-3) as the
    // transmitter takes them (0 at an edge in reset)
    bit fs_prev = 0;
    bit late_hist[4];
    bit irq_hist[3];
    // results for the bench
    qcell_t launched_cells[$];  // every launch, in order
    // edges at which the block shows them, for the directed tests' alignment checks: launches
    // (lnk_tx_launch), cuts (lnk_tx_cut), offers with cell_new, queue RAM writes (the latest
    // LogDepth), CTRL writes (completion), QRAM_DATA reads (setup and completion)
    longint launch_edges[$], cut_edges[$], new_offer_edges[$], qram_write_edges[$];
    longint ctrl_write_edges[$], qram_read_setups[$], qram_read_dones[$];
    // frame starts, commits (the END's judge edge, with the priority) and LAUNCH writes
    // (completion, with the value), the latest LogDepth of each
    longint fs_edges[$], commit_edges[$], launch_write_edges[$];
    bit commit_prios[$];
    logic [7:0] launch_write_values[$];
    int n_judged = 0, n_commits = 0, n_selections = 0, n_replacements = 0;
    // counter writes that met an increment of the same counter at their edge
    int n_clear_with_event = 0;
    int cleared_counter = -1;
    bit reset_seen = 0;
    // verilator lint_on UNUSEDSIGNAL

    function new(int hdr_format_p, int vpi_bits_p, int vci_bits_p, int hi_slots_p, int lo_slots_p);
      hdr_format = hdr_format_p;
      vpi_bits = vpi_bits_p;
      vci_bits = vci_bits_p;
      hi_slots = hi_slots_p;
      lo_slots = lo_slots_p;
      tbl_aw = vpi_bits + vci_bits;
      qram_aw = $clog2(16 * (hi_slots + lo_slots));
      table_mem = new[1 << tbl_aw];
      table_known = new[1 << tbl_aw];
      qram = new[1 << qram_aw];
      qram_edge = new[1 << qram_aw];
      qram_prev = new[1 << qram_aw];
      qram_prev_known = new[1 << qram_aw];
      foreach (qram_edge[k]) qram_edge[k] = -1;
      reset_clk();
    endfunction

    function void reset_regs();
      regs.ctrl = 32'h6;
      regs.irq_en = 0;
      regs.launch = 6;
      regs.ack = 37;
      regs.frame_len = 64;
      regs.retry_limit = 0;
      regs.clp_th = 32'hFFFF;
      regs.miss_hdr = 0;
      regs.tbl_addr = 0;
      regs.qram_addr = 0;
      regs.status = 0;
      foreach (regs.cnt[k]) regs.cnt[k] = 0;
      regs.hec_detect = 0;
      regs.in_flight = 0;
      regs.offer_valid = 0;
      regs.offer_prio = 0;
      regs.fill_hi = 0;
      regs.fill_lo = 0;
    endfunction

    function void reset_clk();
      reset_regs();
      words.delete();
      pipe.delete();
      d_n = 0;
      d_long = 1;
      c_hdr_seen = 0;
      mode_detect = 0;
      q_hi.delete();
      q_lo.delete();
      offer_valid = 0;
      offer_new   = 0;
      in_flight   = 0;
      held_retry  = 0;
      events.delete();
      hi_tail = 0;
      lo_tail = 0;
      hi_head = 0;
      lo_head = 0;
      commit_pending = 0;
      c_admit = 0;
      miss_pending = 0;
      last_r = -100;
      lnk_launch = 0;
      lnk_delivered = 0;
      lnk_retry = 0;
      lnk_dropped = 0;
      lnk_cut = 0;
      lnk_cfg_err = 0;
      rd_en_hist = '{0, 0};
      fs_prev = 0;
      late_hist = '{0, 0, 0, 0};
    endfunction

    // ---------------------------------------------------------------- reset pins
    // The pin's value just before time t (both pins are low from time zero).
    function bit pin_at(pin_change_t view[$], longint t);
      bit value = 0;
      foreach (view[k]) if (view[k].t < t) value = view[k].value;
      return value;
    endfunction

    // Low at any instant of (t0, t1]: the edge at t1 sees the value just before t1.
    function bit low_in(pin_change_t view[$], longint t0, longint t1);
      if (!pin_at(view, t0 + 1)) return 1;
      foreach (view[k]) if (!view[k].value && view[k].t > t0 && view[k].t < t1) return 1;
      return 0;
    endfunction

    // The first instant of (t0, t1] at which the pin is low.
    function longint first_low(pin_change_t view[$], longint t0, longint t1);
      if (!pin_at(view, t0 + 1)) return t0;
      foreach (view[k]) if (!view[k].value && view[k].t > t0 && view[k].t < t1) return view[k].t;
      return t1;
    endfunction

    function bit line_xlow(longint t0, longint t1);
      return low_in(rst_view, t0, t1) || low_in(line_view_line, t0, t1);
    endfunction

    function bit clk_xlow(longint t0, longint t1);
      return low_in(rst_view, t0, t1) || low_in(line_view_clk, t0, t1);
    endfunction

    // A low pulse of one pin from fall to rise (rise at a falling edge of the pin's own clock,
    // a synchronous release); shift moves the clk side's view of a line_rst_n fall.
    bit views_from_samples = 1;  // until the bench announces a pulse
    function void announce_pulse(bit line_pin, longint fall, longint rise, longint shift);
      longint clk_fall = fall + shift;
      longint clk_rise = rise > clk_fall ? rise : clk_fall + 1;
      views_from_samples = 0;
      if (!line_pin) begin
        rst_view.push_back('{fall, 1'b0});
        rst_view.push_back('{rise, 1'b1});
      end else begin
        line_view_line.push_back('{fall, 1'b0});
        line_view_line.push_back('{rise, 1'b1});
        line_view_clk.push_back('{clk_fall, 1'b0});
        line_view_clk.push_back('{clk_rise, 1'b1});
        last_line_fall = fall;
        clk_shift = shift;
      end
      if (rise > views_settled) views_settled = rise;
      if (clk_rise > views_settled) views_settled = clk_rise;
    endfunction

    // Count of edges with both pins high since the last low instant, up to the release.
    function int crossing_count(int count, pin_change_t line_view[$], longint t0, longint t1);
      if (!pin_at(rst_view, t1) || !pin_at(line_view, t1)) return 0;
      if (low_in(rst_view, t0, t1) || low_in(line_view, t0, t1)) return 1;
      return count < CrossingRelease ? count + 1 : count;
    endfunction

    // A cell or event lost by a line reset: the specification keeps every one whose deciding
    // octet was on the bus more than KeptLinePeriods line periods before the reset fell.
    function void abandon(longint ud_time, string what);
      n_abandoned++;
      if (last_line_fall - ud_time > KeptLinePeriods * line_period && !spec_invalid) begin
        spec_invalid = 1;
        invalid_why = $sformatf(
            "%s decided by the octet at %0d ps lost by the line reset at %0d ps",
            what,
            ud_time,
            last_line_fall
        );
      end
    endfunction

    // ---------------------------------------------------------------- line side
    // CTRL.ENABLE as its flop shows it at simulation time t.
    function bit enable_at(longint t);
      bit value = 0;
      foreach (enable_time[k]) if (enable_time[k] < t) value = enable_value[k];
      return value;
    endfunction

    // One line_clk edge u: inputs at u; t_u its time, t_prev that of u - 1, t_check the time
    // of the bench's look at the pin after u, t_next the time of edge u + 1, t_sync that of
    // edge u - 2 (when the synchronizer's first stage took ENABLE). Returns the enable pin at
    // t_check. The line side runs the cycle model at edges at which its crossing reset is
    // released (specification, "Reset domains") and holds its reset values otherwise.
    function bit line_step_at(bit clav, bit soc_pin, logic [7:0] data, longint t_u, longint t_prev,
                              longint t_check, longint t_next, longint t_sync);
      bit valid, soc, inflight, go, en, normal, enb_after;
      int base;
      normal = line_xcnt >= CrossingRelease && !line_xlow(t_prev, t_u);
      line_xcnt = crossing_count(line_xcnt, line_view_line, t_prev, t_u);
      en = normal && line_norm_hist[0] && line_norm_hist[1] && enable_at(t_sync);
      if (!normal) begin
        l_enb_n = 1;
        l_exp   = 0;
        l_cnt   = 0;
      end else begin
        valid = l_exp;
        soc = valid && soc_pin;
        inflight = !l_enb_n;
        base = soc ? 1 + int'(inflight) : l_cnt;
        if (base == 0 || base == CellOctets) begin
          go = en && clav;
          l_cnt = go ? 1 : 0;
          if (go) line_cells_started++;
        end else begin
          go = 1;
          l_cnt = base + 1;
        end
        // the push is registered: a crossing reset before u + 1 clears it
        if (valid && !line_xlow(t_u, t_next)) begin
          words.push_back('{t_next, soc, l_enb_n, data, -1, t_u});
          line_octets++;
        end
        l_enb_n = !go;
        l_exp   = inflight;
      end
      enb_after = l_enb_n;
      // a crossing reset falling after u raises the enable at once
      if (line_xlow(t_u, t_check)) enb_after = 1;
      line_norm_hist[1] = line_norm_hist[0];
      line_norm_hist[0] = normal;
      return enb_after;
    endfunction

    // The same for a bench that announces no reset pulse and drives its resets over several
    // edges: the pins as sampled at the edges stand for their changes (between two edges).
    longint last_t_next = -1;
    function bit line_step(bit line_rst_n, bit clav, bit soc_pin, logic [7:0] data, longint t_next,
                           longint t_sync);
      longint t_u = last_t_next >= 0 ? last_t_next : t_next - line_period;
      longint t_prev = t_u - line_period;
      last_t_next = t_next;
      if (views_from_samples && line_rst_n != pin_at(line_view_line, t_u)) begin
        line_view_line.push_back('{t_u - 1, line_rst_n});
        line_view_clk.push_back('{t_u - 1, line_rst_n});
      end
      return line_step_at(clav, soc_pin, data, t_u, t_prev, t_u + 1, t_next, t_sync);
    endfunction

    // ---------------------------------------------------------------- table
    // The entry as the RAM holds it at edge at_edge: writes at earlier edges applied.
    function logic [63:0] table_at(int index, longint at_edge, output bit known);
      logic [63:0] value = table_mem[index];
      known = table_known[index];
      foreach (tbl_log[k])
      if (tbl_log[k].g_edge < at_edge && tbl_log[k].index == index) begin
        value = tbl_log[k].value;
        known = 1;
      end
      return value;
    endfunction

    function void table_write(int index, logic [63:0] value, longint g_edge);
      tbl_log.push_back('{g_edge, index, value});
      // writes older than any lookup still to judge fold into the memory
      while (tbl_log.size() > 0 && tbl_log[0].g_edge < edge_no - 16) begin
        table_mem[tbl_log[0].index]   = tbl_log[0].value;
        table_known[tbl_log[0].index] = 1;
        void'(tbl_log.pop_front());
      end
    endfunction

    // ---------------------------------------------------------------- delineation at R
    function void emit(entry_kind_e kind, longint r_edge);
      entry_t e;
      e.kind = kind;
      e.j_edge = r_edge + JudgeLatency;
      e.hdr = {d_octets[0], d_octets[1], d_octets[2], d_octets[3]};
      e.hec = d_octets[4];
      for (int k = 0; k < 48; k++) e.payload[k] = d_octets[5+k];
      e.word_no  = 0;
      e.with_end = 0;
      e.ud_time  = cur_t_bus;
      pipe.push_back(e);
    endfunction

    function void delineate(word_t w);
      cur_t_bus = w.t_bus;
      if (w.soc) begin
        if (d_n == CellOctets) emit(EN_END, w.r_edge);
        else if (d_n >= 1) emit(EN_ABORT_SHORT, w.r_edge);
        d_n = 1;
        d_long = 0;
        d_octets[0] = w.octet;
        return;
      end
      if (d_n == 0) begin
        if (!d_long) emit(EN_ORPHAN, w.r_edge);
        return;
      end
      if (d_n == CellOctets) begin
        emit(EN_ABORT_LONG, w.r_edge);
        d_n = 0;
        d_long = 1;
        return;
      end
      d_octets[d_n] = w.octet;
      d_n++;
      if (d_n == 5) emit(EN_HDR, w.r_edge);
      if (d_n >= 9 && (d_n - 5) % 4 == 0) begin
        emit(EN_DATA, w.r_edge);
        pipe[$].word_no = (d_n - 5) / 4;
      end
      if (d_n == CellOctets && w.last) begin
        pipe[$].with_end = 1;
        d_n = 0;
      end
    endfunction

    // The clk side's crossing reset falls before the next edge, after this edge's reads: the
    // entries in stage s0 (emitted at this edge) and the words in the FIFO are lost, and
    // delineation restarts with skip. With the line pin alone, every deciding octet lost is
    // held against the specification's window.
    function void crossing_fall(bit line_alone);
      entry_t kept[$];
      int n = d_n;
      bit skip = d_long;
      foreach (pipe[k])
      if (pipe[k].j_edge == edge_no + JudgeLatency) begin
        if (line_alone && (pipe[k].kind != EN_HDR && (pipe[k].kind != EN_DATA || pipe[k].with_end)))
          abandon(pipe[k].ud_time, "an entry in stage s0");
        if (pipe[k].kind == EN_HDR)
          foreach (tbl_reads[r]) if (tbl_reads[r] == edge_no + TableReadLatency) tbl_reads[r] = -1;
      end else begin
        kept.push_back(pipe[k]);
      end
      pipe = kept;
      // the words' outcomes, had they been read
      foreach (words[k]) begin
        bit decides = 0;
        if (words[k].soc) begin
          decides = n >= 1;
          n = 1;
          skip = 0;
        end else if (n == 0) begin
          decides = !skip;
        end else if (n == CellOctets) begin
          decides = 1;
          n = 0;
          skip = 1;
        end else begin
          n++;
          if (n == CellOctets && words[k].last) begin
            decides = 1;
            n = 0;
          end
        end
        if (line_alone && decides) abandon(words[k].t_bus, "a word in the crossing");
      end
      n_flushed_words += words.size();
      if (line_alone && n > 0) n_cut_cells++;
      words.delete();
      d_n = 0;
      d_long = 1;  // skip until the next start flag
      last_r = -100;
    endfunction

    // ---------------------------------------------------------------- judgement
    function void add_event(longint at_edge, int counter, int status_bit);
      events.push_back('{at_edge, counter, status_bit, miss_value});
    endfunction

    // An HDR entry at its judge edge: HEC verdict, unassigned, lookup, admission. The fill is
    // the one held at the admission edge (specification, "Order of judgement"): a pop at the
    // same edge shows from the next edge, as every flop's load (the conventions of "Pins");
    // only the offer selection takes the fills after the edge's pop ("Offer and strict
    // priority").
    function void judge_hdr(entry_t e);
      logic [39:0] received = {e.hdr, e.hec};
      logic [31:0] h = e.hdr;
      // bits 62:61 of the entry are not stored
      // verilator lint_off UNUSEDSIGNAL
      logic [63:0] entry;
      // verilator lint_on UNUSEDSIGNAL
      logic [11:0] vpi, mvpi, ovpi;
      logic [15:0] vci, mvci, ovci;
      bit known, syn_zero, hit, clp;
      int err_bit, index, fill, slots, threshold;
      c_hdr_seen = 1;
      c_corr = 0;
      c_admit = 0;
      syn_zero = ucs_ipc_hec::header_ok(received);
      err_bit = syn_zero ? -1 : ucs_ipc_hec::single_bit_error(received);
      c_mode_after = !syn_zero;
      if (!syn_zero) begin
        if (err_bit >= 0 && !mode_detect && regs.ctrl[1]) begin
          c_corr = 1;
          if (err_bit >= 8) h[err_bit-8] = !h[err_bit-8];
        end else begin
          c_outcome = CntHecErr;
          return;
        end
      end
      c_hdr_corr = h;
      vpi = hdr_format != 0 ? h[31:20] : {4'h0, h[27:20]};
      vci = h[19:4];
      clp = h[0];
      // unassigned: VPI 0, VCI 0 and CLP 0, the GFC and PT bits free; idle: I.432's header
      if ((vpi == 0 && vci == 0 && !clp) || h == 32'h0000_0001) begin
        c_outcome = CntUnassigned;
        return;
      end
      index = 0;
      for (int b = vpi_bits - 1; b >= 0; b--) index = index * 2 + int'(vpi[b]);
      for (int b = vci_bits - 1; b >= 0; b--) index = index * 2 + int'(vci[b]);
      entry = table_at(index, e.j_edge - (JudgeLatency - TableReadLatency), known);
      if (!known) table_unknown++;
      mvci = entry[15:0];
      mvpi = entry[27:16];
      ovci = entry[47:32];
      ovpi = entry[59:48];
      hit  = entry[63] && mvpi == vpi && mvci == vci;
      if (!hit) begin
        c_outcome = CntMiss;
        return;
      end
      c_prio = entry[60];
      c_cell.id = next_id;
      c_cell.dest = entry[31:28];
      c_cell.prio = c_prio;
      c_cell.hdr_out = hdr_format != 0 ? {ovpi, ovci, h[3:0]} : {h[31:28], ovpi[7:0], ovci, h[3:0]};
      c_cell.src_taken = 0;
      c_cell.src = 4'h0;
      fill = c_prio ? q_hi.size() + int'(popped_hi) : q_lo.size() + int'(popped_lo);
      slots = c_prio ? hi_slots : lo_slots;
      threshold = c_prio ? int'(regs.clp_th[7:0]) : int'(regs.clp_th[15:8]);
      if (clp && fill >= threshold) c_outcome = CntClpDrop;
      else if (fill == slots) c_outcome = c_prio ? CntQdropHi : CntQdropLo;
      else begin
        c_outcome = CntQueued;
        c_admit = 1;
        c_slot = c_prio ? hi_tail : hi_slots + lo_tail;
      end
    endfunction

    // The end of a cell of 53 octets: counters, mode, commit.
    function void judge_end(entry_t e);
      longint at_edge = e.j_edge + 1;
      int status_bit;
      n_judged++;
      add_event(at_edge, CntRxCells, -1);
      if (!c_hdr_seen) begin
        model_error = "a cell of 53 octets without a header entry";
        return;
      end
      if (c_corr) add_event(at_edge, CntHecCorr, StHecCorr);
      case (c_outcome)
        CntHecErr: status_bit = StHecErr;
        CntMiss: status_bit = StMiss;
        CntQdropHi, CntQdropLo: status_bit = StQdrop;
        CntClpDrop: status_bit = StClpDrop;
        default: status_bit = -1;
      endcase
      miss_value = c_hdr_corr;
      add_event(at_edge, c_outcome, status_bit);
      mode_detect = c_mode_after;
      if (c_admit) begin
        c_cell.payload = e.payload;
        next_id++;
        commit_pending = 1;
        commit_cell = c_cell;
        commit_edges.push_back(edge_no);
        commit_prios.push_back(c_cell.prio);
        if (commit_edges.size() > LogDepth) begin
          void'(commit_edges.pop_front());
          void'(commit_prios.pop_front());
        end
      end
      c_hdr_seen = 0;
    endfunction

    function void judge(entry_t e);
      longint at_edge = e.j_edge + 1;
      case (e.kind)
        EN_HDR:  judge_hdr(e);
        EN_DATA: begin
          if (c_admit)
            qram_write(16 * c_slot + e.word_no, {
                       e.payload[4*e.word_no-4],
                       e.payload[4*e.word_no-3],
                       e.payload[4*e.word_no-2],
                       e.payload[4*e.word_no-1]
                       }, at_edge);
          if (e.with_end) judge_end(e);
        end
        EN_END:  judge_end(e);
        EN_ABORT_SHORT, EN_ABORT_LONG: begin
          add_event(at_edge, e.kind == EN_ABORT_SHORT ? CntRxShort : CntRxLong, StRxLen);
          c_hdr_seen = 0;
          c_admit = 0;
        end
        default: add_event(at_edge, CntRxOrphan, StOrphan);
      endcase
      if (e.kind == EN_HDR && c_admit) qram_write(16 * c_slot, c_cell.hdr_out, at_edge);
    endfunction

    function void qram_write(int addr, logic [31:0] value, longint at_edge);
      qram_write_edges.push_back(at_edge);
      if (qram_write_edges.size() > LogDepth) void'(qram_write_edges.pop_front());
      qram_prev[addr] = qram[addr];
      qram_prev_known[addr] = qram_edge[addr] >= 0;
      qram[addr] = value;
      qram_edge[addr] = at_edge;
    endfunction

    // A copy of the whole model state (the transmitter's model included), for another
    // outcome of a reset inside the specification's window.
    function ucs_ipc_model copy();
      ucs_ipc_model twin = new this;
      twin.lnk = new lnk;
      return twin;
    endfunction

    // The state that decides everything the model compares from here on (the queue RAM
    // window aside): two copies with the same signature behave alike.
    function string signature();
      string sig = $sformatf(
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          edge_no,
          d_n,
          d_long,
          mode_detect,
          c_admit,
          c_hdr_seen,
          next_id,
          n_commits,
          offer_valid,
          in_flight,
          held_retry,
          words.size(),
          events.size(),
          clk_xcnt,
          line_xcnt,
          hi_tail,
          lo_tail
      );
      foreach (regs.cnt[k]) sig = {sig, $sformatf(" %0h", regs.cnt[k])};
      sig = {sig, $sformatf(" %0h %0h", regs.status, regs.miss_hdr)};
      foreach (q_hi[k]) sig = {sig, $sformatf(" h%0d", q_hi[k].id)};
      foreach (q_lo[k]) sig = {sig, $sformatf(" l%0d", q_lo[k].id)};
      foreach (pipe[k]) sig = {sig, $sformatf(" p%0d.%0d", pipe[k].kind, pipe[k].j_edge)};
      return sig;
    endfunction

    // A value deposited into a counter flop by the bench between two clk edges (the
    // saturation test): the counter counts on from it.
    function void set_counter(int index, logic [31:0] value);
      if (index < 0 || index >= NumCounters) model_error = "deposit into no counter";
      else regs.cnt[index] = value;
    endfunction

    function logic [31:0] counter_add(logic [31:0] value);
      return value == 32'hFFFF_FFFF ? value : value + 1;
    endfunction

    function logic [7:0] cell_byte(qcell_t qc, int k);
      if (k < 4) return qc.hdr_out[31-8*k-:8];
      return qc.payload[k-4];
    endfunction

    // At edge t0 + 1 (before this edge's settings join late_hist): the frames that may start at
    // t0, t0 + 1 and t0 + 2 all take LAUNCH >= 4, from settings(t0 - 3), (t0 - 2) and (t0 - 1),
    // so that no offer edge of theirs lies at or before t0 + 1.
    function bit late_selection_allowed();
      return late_hist[1] && late_hist[2] && late_hist[3];
    endfunction

    function regs_t snapshot();
      regs_t r = regs;
      r.hec_detect = mode_detect;
      r.in_flight = in_flight;
      r.offer_valid = offer_valid;
      r.offer_prio = offer_valid && offer_cell.prio;
      r.fill_hi = q_hi.size();
      r.fill_lo = q_lo.size();
      return r;
    endfunction

    function logic [31:0] read_value(regs_t r, logic [11:0] addr);
      case (addr)
        RegId: return IdValue;
        RegCtrl: return r.ctrl;
        RegStatus: return r.status;
        RegIrqEn: return r.irq_en;
        RegLaunch: return r.launch;
        RegAck: return r.ack;
        RegFrameLen: return r.frame_len;
        RegRetryLimit: return r.retry_limit;
        RegClpTh: return r.clp_th;
        RegState:
        return {
          8'h00,
          8'(r.fill_lo),
          8'(r.fill_hi),
          4'h0,
          r.offer_prio,
          r.offer_valid,
          r.in_flight,
          r.hec_detect
        };
        RegMissHdr: return r.miss_hdr;
        RegTblAddr: return r.tbl_addr;
        RegQramAddr: return r.qram_addr;
        default: return r.cnt[4'((addr-RegCntBase)>>2)];
      endcase
    endfunction

    function bit addr_error(logic [11:0] addr, bit write);
      if (addr[1:0] != 2'b00 || addr >= RegMapEnd) return 1;
      if (write && (addr == RegId || addr == RegState || addr == RegMissHdr || addr == RegQramData))
        return 1;
      return 0;
    endfunction

    // APB: the setup edge, the expected completion and the transfer's effect at its edge
    int apb_kind = ApbNone;
    longint apb_setup = 0, apb_due = 0, apb_due_max = 0;
    int apb_transfers = 0, apb_reads_checked = 0, apb_waits = 0;

    function longint table_port_free(longint from_edge);
      longint g = from_edge;
      foreach (tbl_reads[k]) if (tbl_reads[k] == g) g++;
      return g;
    endfunction

    function string apb_edge(clk_in_t in, clk_out_t out);
      string what = "";
      logic [31:0] expect_data;
      bit err, rd_known;
      logic [63:0] entry;
      if (in.psel && !in.penable) begin
        apb_setup = edge_no;
        err = addr_error(in.paddr, in.pwrite);
        apb_kind = ApbReg;
        if (!err && (in.paddr == RegTblData0 || in.paddr == RegTblData1) &&
            !(in.pwrite && in.paddr == RegTblData0))
          apb_kind = ApbTbl;
        if (!err && in.paddr == RegQramData) apb_kind = ApbQram;
        apb_due = edge_no + 3;
        apb_due_max = apb_due;
        if (apb_kind == ApbTbl) begin
          apb_due = table_port_free(edge_no + 2) + 2;
          apb_due_max = apb_due;
        end else if (apb_kind == ApbQram) begin
          apb_due = edge_no + 4;
          apb_due_max = edge_no + 7;
        end
        if (out.pready === 1'b1) what = "PREADY high in the setup cycle";
        return what;
      end
      if (!(in.psel && in.penable)) begin
        if (out.pready !== 1'b0) what = "PREADY high outside a transfer";
        return what;
      end
      if (out.pready !== 1'b1) begin
        if (out.pready !== 1'b0) what = "PREADY unknown";
        else if (edge_no == apb_due_max)
          what = $sformatf(
              "PREADY low at edge %0d, the access of %0d completes there", edge_no, apb_setup
          );
        else if (edge_no > apb_due) apb_waits++;
        return what;
      end
      if (apb_kind == ApbQram) begin
        qram_read_setups.push_back(apb_setup);
        qram_read_dones.push_back(edge_no);
      end
      if (edge_no < apb_due || edge_no > apb_due_max)
        return $sformatf(
            "0x%03h completes at edge %0d, setup %0d, expected %0d",
            in.paddr,
            edge_no,
            apb_setup,
            apb_due
        );
      apb_transfers++;
      err = addr_error(in.paddr, in.pwrite);
      if (out.pslverr !== err)
        return $sformatf(
            "PSLVERR %b for 0x%03h (write %0d), expected %0d", out.pslverr, in.paddr, in.pwrite, err
        );
      if (err) begin
        if (!in.pwrite && out.prdata !== 32'h0)
          return $sformatf(
              "PRDATA %h for an error read of 0x%03h, expected 0", out.prdata, in.paddr
          );
        return "";
      end
      if (!in.pwrite) begin
        rd_known = 1;
        if (in.paddr == RegTblData0 || in.paddr == RegTblData1) begin
          entry = table_at(int'(regs.tbl_addr), edge_no - 2, rd_known);
          expect_data = in.paddr == RegTblData0 ? entry[31:0] : entry[63:32] & 32'h9FFF_FFFF;
          if (in.paddr == RegTblData1) regs.tbl_addr = (regs.tbl_addr + 1) & ((1 << tbl_aw) - 1);
        end else if (in.paddr == RegQramData) begin
          int addr = int'(regs.qram_addr);
          longint g = edge_no - 2;
          rd_known = 0;
          if (addr < qram.size() && qram_edge[addr] >= 0 && qram_edge[addr] < g) begin
            expect_data = qram[addr];
            rd_known = 1;
          end else if (addr < qram.size() && qram_edge[addr] >= g && qram_prev_known[addr]) begin
            expect_data = qram_prev[addr];
            rd_known = 1;
          end
          regs.qram_addr = (regs.qram_addr + 1) & ((1 << qram_aw) - 1);
        end else begin
          expect_data = read_value(hist[1], in.paddr);  // after edge w - 2
        end
        if (rd_known) begin
          logic [31:0] seen = out.prdata;
          apb_reads_checked++;
          if (seen !== expect_data)
            return $sformatf(
                "read of 0x%03h at edge %0d: %h, model %h",
                in.paddr,
                edge_no,
                out.prdata,
                expect_data
            );
        end
        return "";
      end
      // writes take effect at this edge; PRDATA is 0 at their completion
      if (out.prdata !== 32'h0)
        return $sformatf("PRDATA %h at the completion of a write of 0x%03h", out.prdata, in.paddr);
      case (in.paddr)
        RegCtrl: begin
          ctrl_write_edges.push_back(edge_no);
          if (in.pwdata[0] != regs.ctrl[0]) begin
            enable_time.push_back(edge_time);
            enable_value.push_back(in.pwdata[0]);
          end
          regs.ctrl = in.pwdata & 32'hF7;
        end
        RegStatus: regs.status = regs.status & ~in.pwdata;
        RegIrqEn: regs.irq_en = in.pwdata & 32'h7FF;
        RegLaunch: begin
          regs.launch = in.pwdata & 32'hFF;
          launch_write_edges.push_back(edge_no);
          launch_write_values.push_back(in.pwdata[7:0]);
          if (launch_write_edges.size() > LogDepth) begin
            void'(launch_write_edges.pop_front());
            void'(launch_write_values.pop_front());
          end
        end
        RegAck: regs.ack = in.pwdata & 32'hFF;
        RegFrameLen: regs.frame_len = in.pwdata & 32'hFFFF;
        RegRetryLimit: regs.retry_limit = in.pwdata & 32'hFF;
        RegClpTh: regs.clp_th = in.pwdata & 32'hFFFF;
        RegTblAddr: regs.tbl_addr = in.pwdata & ((1 << tbl_aw) - 1);
        RegQramAddr: regs.qram_addr = in.pwdata & ((1 << qram_aw) - 1);
        RegTblData0: staging = in.pwdata;
        RegTblData1: begin
          table_write(int'(regs.tbl_addr), {in.pwdata & 32'h9FFF_FFFF, staging}, edge_no - 2);
          regs.tbl_addr = (regs.tbl_addr + 1) & ((1 << tbl_aw) - 1);
        end
        default:
        if (in.paddr >= RegCntBase) begin
          regs.cnt[4'((in.paddr-RegCntBase)>>2)] = 0;
          cleared_counter = int'(4'((in.paddr - RegCntBase) >> 2));
        end
      endcase
      return "";
    endfunction

    // One clk edge t: the pins sampled at t (inputs and outputs), t_time its simulation time.
    // Returns the first mismatch of this edge, or "".
    function string step(clk_in_t in, clk_out_t out, longint t_time);
      string what = "";
      lnk_settings_t set_now;
      bit l_launch, l_delivered, l_retry, l_dropped, l_cut, l_cfg_err, sel, choose_valid;
      bit in_flight_now, rd_en_now;
      logic [7:0] l_data, data_byte;
      qcell_t choice;
      int rd_idx_now;
      bit crossing_normal;
      longint t_prev = edge_time;
      edge_no++;
      edge_time = t_time;
      if (views_from_samples && in.rst_n != pin_at(rst_view, t_time))
        rst_view.push_back('{t_time - 1, in.rst_n});
      // the clk side's crossing reset: released after CrossingRelease edges with both pins high
      crossing_normal = clk_xcnt >= CrossingRelease && !clk_xlow(t_prev, t_time);
      clk_xcnt = crossing_count(clk_xcnt, line_view_clk, t_prev, t_time);
      // outputs at t: data_out from the transmitter model's last step, irq from STATUS and
      // IRQ_EN at t - 1 (after edge t - 2)
      // an asynchronous reset before this edge shows at its outputs already
      l_data = in.rst_n ? lnk.data : 8'h00;
      if (!in.rst_n) begin
        hist[1].status = 0;
        hist[1].irq_en = 0;
      end
      if (out.data_out !== l_data) what = $sformatf("data_out %h, model %h", out.data_out, l_data);
      else if (out.irq !== ((hist[1].status & hist[1].irq_en) != 0))
        what = $sformatf("irq %b, model %b", out.irq, (hist[1].status & hist[1].irq_en) != 0);
      set_now = '0;
      if (!in.rst_n) begin
        if (regs.ctrl[0]) begin
          enable_time.push_back(t_time);
          enable_value.push_back(1'b0);
        end
        reset_clk();
        reset_seen = 1;
        lnk.step(1'b0, in.frame_start, set_now, 1'b0, 4'h0, 1'b0, 4'h0, 8'h00, in.ack_to_input,
                 1'b0);
        for (int k = HistDepth - 1; k > 0; k--) hist[k] = hist[k-1];
        hist[0]  = snapshot();
        apb_kind = ApbNone;
        if (what == "" && out.pready !== 1'b0) what = "PREADY high in reset";
        return what;
      end
      // the crossing: a word written before this edge is read three edges on (one per edge)
      foreach (words[k])
      if (words[k].r_edge < 0 && words[k].t_write < t_time) begin
        if (!crossing_normal) model_error = "a word crossed while the read side was in reset";
        words[k].r_edge = edge_no + ReadLatency > last_r + 1 ? edge_no + ReadLatency : last_r + 1;
        last_r = words[k].r_edge;
      end
      while (words.size() > 0 && words[0].r_edge == edge_no) begin
        int n_before = pipe.size();
        if (!crossing_normal) model_error = "a word read while the read side was in reset";
        delineate(words.pop_front());
        for (int k = n_before; k < pipe.size(); k++)
        if (pipe[k].kind == EN_HDR) tbl_reads.push_back(edge_no + TableReadLatency);
      end
      while (tbl_reads.size() > 0 && tbl_reads[0] < edge_no - 2) void'(tbl_reads.pop_front());
      // the transmitter's pulses at t
      l_launch = lnk.launch_out;
      l_delivered = lnk.delivered;
      l_retry = lnk.retry_out;
      l_dropped = lnk.dropped;
      l_cut = lnk.cut_out;
      l_cfg_err = lnk.cfg_err;
      // the transmitter at t: settings straight from the registers, the offer register with
      // the offered cell's own source port, the byte requested at t - 2
      set_now.deploy = regs.ctrl[2];
      set_now.launch = regs.launch[7:0];
      set_now.ack = regs.ack[7:0];
      set_now.frame_len = regs.frame_len[15:0];
      set_now.limit = regs.retry_limit[7:0];
      if (l_launch) launch_edges.push_back(edge_no);
      if (l_cut) cut_edges.push_back(edge_no);
      if (l_launch) begin
        flight_cell = offer_cell;
        launched_cells.push_back(offer_cell);
        if (held_retry && offer_cell.id != held_cell.id) n_replacements++;
      end
      data_byte  = rd_en_hist[1] ? cell_byte(rd_cell_hist[1], rd_idx_hist[1]) : 8'h00;
      rd_en_now  = lnk.rd_en;
      rd_idx_now = lnk.rd_idx;
      lnk.step(1'b1, in.frame_start, set_now, offer_valid, offer_cell.dest, offer_cell.prio,
               offer_cell.src, data_byte, in.ack_to_input, offer_new);
      rd_en_hist[1]   = rd_en_hist[0];
      rd_idx_hist[1]  = rd_idx_hist[0];
      rd_cell_hist[1] = rd_cell_hist[0];
      rd_en_hist[0]   = rd_en_now;
      rd_idx_hist[0]  = rd_idx_now;
      rd_cell_hist[0] = flight_cell;
      if (in.frame_start) begin
        frame_t0 = edge_no;
        fs_edges.push_back(edge_no);
        if (fs_edges.size() > LogDepth) void'(fs_edges.pop_front());
      end
      // results and the pop at the result's edge
      popped_hi = (l_delivered || l_dropped) && flight_cell.prio;
      popped_lo = (l_delivered || l_dropped) && !flight_cell.prio;
      if (l_delivered || l_dropped) begin
        if (flight_cell.prio) begin
          if (q_hi.size() == 0 || q_hi[0].id != flight_cell.id)
            model_error = "pop of a cell not at its head";
          else void'(q_hi.pop_front());
          hi_head = (hi_head + 1) % hi_slots;
        end else begin
          if (q_lo.size() == 0 || q_lo[0].id != flight_cell.id)
            model_error = "pop of a cell not at its head";
          else void'(q_lo.pop_front());
          lo_head = (lo_head + 1) % lo_slots;
        end
      end
      in_flight_now = in_flight || l_launch;
      // the transmitter holds a retried cell from a retry result until its next launch (a cut
      // resend of a LAUNCH 1 load edge is such a launch)
      if (l_launch) held_retry = 0;
      if (l_retry && !l_launch) begin
        held_retry = 1;
        held_cell  = flight_cell;
      end
      // judge
      while (pipe.size() > 0 && pipe[0].j_edge == edge_no) judge(pipe.pop_front());
      // selection of the offer
      sel = l_delivered || l_dropped || (l_retry && !l_launch);
      if (!offer_valid && !in_flight_now) sel = 1;
      if (fs_prev && late_selection_allowed() && !in_flight_now) sel = 1;
      fs_prev = in.frame_start;
      for (int k = 3; k > 0; k--) late_hist[k] = late_hist[k-1];
      late_hist[0] = set_now.launch >= 8'd4;
      if (sel) begin
        n_selections++;
        choose_valid = 0;
        // a cell takes CTRL.PORT (as it stands at this edge) at its first offer and keeps it
        // for every later offer: resends, a return after a replacement or after ENABLE
        if (regs.ctrl[0]) begin
          if (q_hi.size() > 0) begin
            if (!q_hi[0].src_taken) begin
              q_hi[0].src = regs.ctrl[7:4];
              q_hi[0].src_taken = 1;
            end
            choice = q_hi[0];
            choose_valid = 1;
          end else if (q_lo.size() > 0) begin
            if (!q_lo[0].src_taken) begin
              q_lo[0].src = regs.ctrl[7:4];
              q_lo[0].src_taken = 1;
            end
            choice = q_lo[0];
            choose_valid = 1;
          end
        end
        offer_valid = choose_valid;
        if (choose_valid) offer_cell = choice;
        offer_new = choose_valid && held_retry && choice.id != held_cell.id;
        if (offer_new) new_offer_edges.push_back(edge_no);
      end
      in_flight = in_flight_now && !(l_delivered || l_dropped || (l_retry && !l_launch));
      // commit at END's judge edge, seen from the next edge
      if (commit_pending) begin
        if (commit_cell.prio) begin
          q_hi.push_back(commit_cell);
          hi_tail = (hi_tail + 1) % hi_slots;
        end else begin
          q_lo.push_back(commit_cell);
          lo_tail = (lo_tail + 1) % lo_slots;
        end
        commit_pending = 0;
        n_commits++;
      end
      // link counters one edge after the pulse
      if (l_launch) add_event(edge_no + 1, CntLaunched, -1);
      if (l_delivered) add_event(edge_no + 1, CntDelivered, -1);
      if (l_retry) add_event(edge_no + 1, CntRetries, -1);
      if (l_dropped) add_event(edge_no + 1, CntRetryDrops, StRetryDrop);
      if (l_cut) add_event(edge_no + 1, -1, StCut);
      if (l_cfg_err) add_event(edge_no + 1, -1, StCfgErr);
      // the bus, then the hardware updates of this edge over a write
      cleared_counter = -1;
      if (what == "") what = apb_edge(in, out);
      else void'(apb_edge(in, out));
      begin
        event_t later[$];
        foreach (events[k])
        if (events[k].at_edge == edge_no) begin
          if (events[k].counter >= 0 && events[k].counter == cleared_counter) n_clear_with_event++;
          if (events[k].counter >= 0)
            regs.cnt[events[k].counter] = counter_add(regs.cnt[events[k].counter]);
          if (events[k].status_bit >= 0) regs.status[events[k].status_bit] = 1'b1;
          if (events[k].counter == CntMiss) regs.miss_hdr = events[k].value;
        end else begin
          later.push_back(events[k]);
        end
        events = later;
      end
      for (int k = HistDepth - 1; k > 0; k--) hist[k] = hist[k-1];
      hist[0] = snapshot();
      // A reset pulse that falls before the next edge clears what it clears now: the state
      // after this edge is its reset state (specification, "Reset").
      if (low_in(rst_view, t_time, t_time + clk_period)) begin
        if (regs.ctrl[0]) begin
          enable_time.push_back(first_low(rst_view, t_time, t_time + clk_period));
          enable_value.push_back(1'b0);
        end
        reset_clk();
        reset_seen = 1;
        n_clk_resets++;
        lnk.reset_state();
        lnk.rst_hist[0] = 0;
        foreach (hist[k]) hist[k] = snapshot();
        apb_kind = ApbNone;
      end else if (clk_xlow(t_time, t_time + clk_period) && clk_xcnt >= 1) begin
        // the line pin alone: the crossing parts of clk (once per fall)
        crossing_fall(1);
        n_line_resets++;
      end
      if (what == "" && model_error != "") what = model_error;
      return what;
    endfunction
  endclass

endpackage
