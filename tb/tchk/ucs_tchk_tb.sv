// Block bench of the traffic checker ucs_tchk: a link-side driver acting as generator and
// fabric, with an independent fault injector, a frame start plan and an APB3 master. The
// reference model scores every pin and read; the injector's own frame-level judge of what it
// put on each link is a second scoreboard of the counters, latency and first-error record.
// The saturate and wrap tests deposit values into design flops (section "deposits").

// The test program passes plain integers to the register helpers, which pack each field at its
// width, and indices use only their low bits: width and unused-bit warnings are off for that.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
module ucs_tchk_tb #(
    parameter int NUM_LINKS = 16
);
  import ucs_lnk_tx_model_pkg::*;
  import ucs_tcell_pkg::*;
  import ucs_tchk_model_pkg::*;

  localparam time HalfPeriod = 1ns;
  localparam int MaxPrinted = 10;
  localparam int ResetEdges = 4;
  localparam int WireBytes = 54;  // tag .. CRC as the element delivers them
  localparam int CrcPos = 53;
  // faults of the injector
  localparam int FaultNone = 0, FaultCrc = 1, FaultHeader = 2, FaultPayload = 3, FaultDrop = 4;
  localparam int FaultDup = 5, FaultHold = 6, FaultMisroute = 7, FaultLate = 8, FaultTag = 9;
  localparam int NumFaults = 10;
  // saturating counters and the latency statistics stop here
  localparam logic [31:0] CounterMax = 32'hFFFF_FFFF;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end
  // high at time zero and falling just after, so that the asynchronous reset acts on a random
  // power-up state before the first clock edge
  logic rst_n = 1'b1;
  initial #(HalfPeriod / 2) rst_n = 1'b0;
  logic frame_start = 1'b0;
  logic [NUM_LINKS*8-1:0] data_in = '0;
  wire [NUM_LINKS-1:0] ack_from_output;
  wire irq;

  ucs_apb_if apb (.pclk(clk));
  // Register accesses go through a virtual interface handle: Verilator then builds the APB
  // master's transfer task once, instead of inlining it at every access of the test program.
  virtual ucs_apb_if apb_handle = apb;

  ucs_tchk #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .ack_from_output(ack_from_output),
      .psel           (apb.psel),
      .penable        (apb.penable),
      .pwrite         (apb.pwrite),
      .paddr          (apb.paddr),
      .pwdata         (apb.pwdata),
      .prdata         (apb.prdata),
      .pready         (apb.pready),
      .pslverr        (apb.pslverr),
      .irq            (irq)
  );

  // ------------------------------------------------------------------ bookkeeping
  string test_name = "";
  int seed = 1;
  int errors = 0;
  string first_error = "";
  longint edge_no = 0;
  longint edge_budget = 400000;
  int covers[string];
  string required[$];

  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR: edge %0d: %s", edge_no, what);
  endfunction
  function automatic void hit(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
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

  // ------------------------------------------------------------------ model and sampling
  tchk_model model = new(NUM_LINKS);
  bit in_rst_n, in_fs, in_psel, in_penable, in_pwrite;
  realtime last_edge_at;  // the time of the last rising edge
  logic [NUM_LINKS*8-1:0] in_data;
  logic [11:0] in_paddr;
  logic [31:0] in_pwdata;
  // the reset is sampled as data for the model as well as driving the design's reset
  // verilator lint_off SYNCASYNCNET
  always @(posedge clk) begin
    in_rst_n     <= rst_n;
    last_edge_at <= $realtime;
    in_fs        <= frame_start;
    in_data      <= data_in;
    in_psel      <= apb.psel;
    in_penable   <= apb.penable;
    in_pwrite    <= apb.pwrite;
    in_paddr     <= apb.paddr;
    in_pwdata    <= apb.pwdata;
  end
  // verilator lint_on SYNCASYNCNET

  function automatic void compare_outputs();
    if (ack_from_output !== model.ack_from_output[NUM_LINKS-1:0])
      fail($sformatf(
           "ack_from_output %b, model %b", ack_from_output, model.ack_from_output[NUM_LINKS-1:0]));
    if (apb.pready !== model.pready)
      fail($sformatf("pready %b, model %b", apb.pready, model.pready));
    if (irq !== model.irq) fail($sformatf("irq %b, model %b", irq, model.irq));
    if (model.answer_valid) begin
      if (apb.pslverr !== model.pslverr)
        fail($sformatf("pslverr %b at 0x%03h, model %b", apb.pslverr, model.apb_addr, model.pslverr
             ));
      if (((apb.prdata ^ model.prdata) & model.prdata_care) != 0 || $isunknown(apb.prdata))
        fail($sformatf(
             "read 0x%03h: %h, model %h (bits %h)",
             model.apb_addr,
             apb.prdata,
             model.prdata,
             model.prdata_care
             ));
      if (model.pslverr) hit("pslverr");
    end
    if (irq === 1'b1) hit("irq");
  endfunction

  // ------------------------------------------------------------------ link-side driver
  // Frame start plan and the receivers' framing as the bench sets it up.
  int rx_offset = 11;
  int frame_min = 64, frame_max = 64;
  int early_pct = 0;  // a frame of R + 1 .. 56 edges: the cells in flight are truncated
  int held_pct = 0;  // frame start held high (model only: cancels frames)
  bit frames_on = 0;
  bit judge_on = 1;  // the injector's judge is exact while the framing is the bench's own
  longint next_fs = -1;
  int held_left = 0;
  longint frame_index = -1;  // frames started since reset, the checker's frame numbering
  // per-link traffic and fault knobs, percentages per frame
  int cell_pct = 90;
  int fault_pct[NumFaults];
  int stray_pct = 0;
  int lat_extra_max = 2;  // frames a first launch lies before the cell's first frame
  // the latency test's knobs: a random 32-bit first-launch frame (latencies of every size,
  // frames from the future among them), flows that jump ahead by up to 0x7FFF cells (gaps of
  // every size), misrouted cells also sent to lower links
  bit frame_field_random = 0;
  int seq_jump_pct = 0;
  bit misroute_down = 0;
  // schedule of link bytes: edge -> byte, per link
  logic [7:0] sched[NUM_LINKS][longint];
  // the generator: per flow (source, destination link) the pending cell
  logic [15:0] gen_seq[16][NUM_LINKS];
  longint gen_frame[16][NUM_LINKS];  // its first-launch frame, -1 before its first launch
  // what each link carries in the frame being judged
  typedef struct {
    bit            valid;
    tcell_fields_t f;
    int            fault;
    bit            trunc;
    bit            from_gen;   // the generator's own cell for its destination this frame
    int            gen_link;   // the destination the generator sent it to (misroute: another)
    longint        tag_edge;
    logic [7:0]    header[4];
    logic [15:0]   seq_wire;
    logic [7:0]    tag_wire;
  } wire_cell_t;
  wire_cell_t planned[NUM_LINKS];  // the frame just planned
  wire_cell_t judged[NUM_LINKS];  // the frame before it, judged at the next frame start
  wire_cell_t held[NUM_LINKS];  // a cell the fabric holds back for one frame (reorder)
  bit dup_next[NUM_LINKS];
  wire_cell_t last_wire[NUM_LINKS];
  wire_cell_t judged_drop[NUM_LINKS];
  bit held_pending[NUM_LINKS];
  longint held_release[NUM_LINKS];
  bit misrouted_in[NUM_LINKS];
  bit drop_pending[NUM_LINKS];
  bit draining = 0;
  bit level_log[MaxLinks][$];  // the level of every frame from the first, per link
  int strays_planned[NUM_LINKS];
  longint frame_b[NUM_LINKS];  // boundary of the frame being judged
  bit level_of[NUM_LINKS];
  int force_src[NUM_LINKS];
  // the injector's judge
  logic [15:0] judge_exp[16][NUM_LINKS];
  longint exp_cnt[NUM_LINKS][NumCounters];
  longint exp_lat_count[NUM_LINKS], exp_lat_min[NUM_LINKS], exp_lat_max[NUM_LINKS];
  longint exp_lat_sum  [NUM_LINKS];
  // first error the judge expects: commit edge, link, cell before stray
  longint fe_edge = -1;
  int fe_link, fe_cls, fe_src;
  logic [31:0] fe_header, fe_seq, fe_frame;
  bit fe_level_neg;
  int faults_done  [NumFaults];

  function automatic void judge_reset();
    foreach (judge_exp[s, k]) judge_exp[s][k] = 0;
    foreach (exp_cnt[k, c]) exp_cnt[k][c] = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      exp_lat_count[k] = 0;
      exp_lat_min[k]   = 32'hFFFF_FFFF;
      exp_lat_max[k]   = 0;
      exp_lat_sum[k]   = 0;
    end
    fe_edge = -1;
  endfunction
  function automatic void generator_reset();
    foreach (gen_seq[s, k]) begin
      gen_seq[s][k]   = 0;
      gen_frame[s][k] = -1;
    end
    for (int k = 0; k < NUM_LINKS; k++) begin
      planned[k].valid = 0;
      judged[k].valid = 0;
      held[k].valid = 0;
      held_pending[k] = 0;
      drop_pending[k] = 0;
      misrouted_in[k] = 0;
      last_wire[k].valid = 0;
      dup_next[k] = 0;
      strays_planned[k] = 0;
      force_src[k] = -1;
      sched[k].delete();
    end
  endfunction

  function automatic void expect_error(longint at_edge, int k, int cls, int src, bit level_neg,
                                       logic [31:0] header, logic [31:0] seq_word,
                                       logic [31:0] frame);
    // earliest commit; the lowest link at one edge; a cell before a stray byte of its link
    if (fe_edge >= 0 && (at_edge > fe_edge || (at_edge == fe_edge && k > fe_link) ||
                         (at_edge == fe_edge && k == fe_link && cls == ClsStray)))
      return;
    fe_edge = at_edge;
    fe_link = k;
    fe_cls = cls;
    fe_src = src;
    fe_level_neg = level_neg;
    fe_header = header;
    fe_seq = seq_word;
    fe_frame = frame;
  endfunction

  // The verdict of a cell that link k carried in frame n (generator's specification "Test
  // cell" for the fields, checker's specification "Verdict, in the order of judging").
  function automatic void judge_cell(int k, wire_cell_t w, longint n, bit level);
    int cls;
    logic [15:0] distance;
    longint latency;
    logic [3:0] s = w.tag_wire[5:2];  // a corrupted tag moves the flow it names
    logic [15:0] e_before = judge_exp[w.tag_wire[5:2]][k];
    longint commit_edge = w.tag_edge + 56;
    if (w.trunc) begin
      cls = ClsTrunc;
      commit_edge = frame_b[k] + 64'(frame_len_of(n)) + 3;
    end else if (w.fault == FaultCrc || w.fault == FaultTag) cls = ClsCrc;
    else if (w.fault == FaultHeader) cls = ClsHeader;
    else if (w.f.dest != 4'(k)) cls = ClsMisroute;
    else if (w.fault == FaultPayload) cls = ClsPayload;
    else if (!level) cls = ClsNack;
    else begin
      distance = w.f.seq - judge_exp[s][k];
      if (distance == 16'hFFFF) cls = ClsDup;
      else if (distance >= 16'h8000) cls = ClsOld;
      else if (distance != 0) cls = ClsGap;
      else cls = ClsGood;
    end
    case (cls)
      ClsTrunc: exp_cnt[k][CntTrunc]++;
      ClsCrc, ClsHeader, ClsPayload: begin
        exp_cnt[k][cls==ClsCrc?CntCrc : (cls==ClsHeader?CntHeader : CntPayload)]++;
        if (level) judge_exp[s][k]++;
      end
      ClsMisroute: exp_cnt[k][CntMisroute]++;
      ClsNack: exp_cnt[k][CntNack]++;
      ClsDup: exp_cnt[k][CntDup]++;
      ClsOld: exp_cnt[k][CntOld]++;
      default: begin
        exp_cnt[k][CntGood]++;
        if (cls == ClsGap) begin
          exp_cnt[k][CntGap]++;
          exp_cnt[k][CntLost] += longint'(distance);
        end
        judge_exp[s][k] = w.f.seq + 1;
        if (e_before == 16'hFFFF) hit("seq_wrap_accepted");
        // modulo 2^32 (checker specification, "Latency"): the frame numbers wrap
        latency = (n - longint'(w.f.frame)) & 64'hFFFF_FFFF;
        if (32'(n) < w.f.frame) hit("latency_across_frame_wrap");
        // once LAT_COUNT is at its maximum none of the four statistics changes
        if (exp_lat_count[k] < longint'(CounterMax)) begin
          exp_lat_count[k]++;
          if (latency < exp_lat_min[k]) exp_lat_min[k] = latency;
          if (latency > exp_lat_max[k]) exp_lat_max[k] = latency;
          exp_lat_sum[k] += latency;
        end
        hit($sformatf("latency_%0d", latency > 3 ? 4 : latency));
        if (latency > 64'h7FFF_FFFF) hit("latency_above_2_31");
        if (distance > 16'h00FF && distance < 16'h8000) hit("gap_above_255");
      end
    endcase
    hit($sformatf("verdict_%0d", cls));
    if (cls != ClsGood && cls != ClsNack)
      expect_error(commit_edge, k, cls, s, !level, {
                   w.header[0], w.header[1], w.header[2], w.header[3]}, {e_before, w.seq_wire},
                   32'(n));
  endfunction

  longint frame_len_hist[longint];
  function automatic int frame_len_of(longint n);
    return frame_len_hist.exists(n) ? int'(frame_len_hist[n]) : 64;
  endfunction

  // The bytes of a cell from the tag on, with the injector's fault applied.
  function automatic void wire_bytes(wire_cell_t w, output logic [7:0] bytes[WireBytes]);
    tcell_bytes_t data;
    logic [7:0] tag;
    int at;
    cell_data_bytes(w.f, data);
    if (w.fault == FaultHeader) data[2] = data[2] ^ 8'(1 << $urandom_range(7, 0));
    if (w.fault == FaultPayload) begin
      at = int'($urandom_range(DataBytes - 1, PrbsFirst));
      data[at] = data[at] ^ 8'(1 << $urandom_range(7, 0));
    end
    tag = tag_byte(w.f.prio, w.f.src);
    bytes[0] = tag;
    for (int i = 0; i < DataBytes; i++) bytes[1+i] = data[i];
    bytes[CrcPos] = cell_crc(tag, data);
    if (w.fault == FaultCrc) begin
      at = int'($urandom_range(CrcPos, 1));  // header, payload or the CRC byte itself
      bytes[at] = bytes[at] ^ 8'(1 << $urandom_range(7, 0));
    end
    // the tag's priority or source bits; bit 0 stays set so that the byte is still the tag
    if (w.fault == FaultTag) bytes[0] = bytes[0] ^ 8'(1 << $urandom_range(5, 1));
  endfunction

  // A new cell of flow (s, k) from the generator, or its pending retry.
  function automatic wire_cell_t gen_cell(int s, int k, longint n);
    wire_cell_t w;
    w.valid = 1;
    w.fault = FaultNone;
    w.trunc = 0;
    w.from_gen = 1;
    w.gen_link = k;
    if (gen_frame[s][k] < 0 && int'($urandom_range(99, 0)) < seq_jump_pct) begin
      gen_seq[s][k] += 16'($urandom_range(16'h7FFE, 2));
      hit("seq_jump");
    end
    if (gen_frame[s][k] < 0 && frame_field_random) gen_frame[s][k] = longint'($urandom());
    if (gen_frame[s][k] < 0) gen_frame[s][k] = n - longint'($urandom_range(lat_extra_max, 0));
    if (gen_frame[s][k] < 0) gen_frame[s][k] = 0;
    w.f = '{
        src: 4'(s),
        dest: 4'(k),
        prio: 1'(s % 2),
        seq: gen_seq[s][k],
        frame: 32'(gen_frame[s][k])
    };
    return w;
  endfunction

  // The generator's view of the frame just ended: delivered cells move their flow on.
  function automatic void resolve(int k);
    wire_cell_t w = judged[k];
    int dest;
    bit lv;
    if (!w.valid || !w.from_gen) return;
    dest = w.gen_link;
    lv   = level_of[w.fault==FaultMisroute?k : dest];
    if (lv && !w.trunc) begin
      gen_seq[w.f.src][dest]++;
      gen_frame[w.f.src][dest] = -1;
    end
  endfunction

  // Plans link k for the frame that starts at t0 = at (frame n, next frame start at next_at).
  function automatic void plan_link(int k, longint at, longint next_at, longint n);
    wire_cell_t w;
    longint b = at + rx_offset, b_next = next_at + rx_offset;
    int fault = FaultNone;
    int roll = int'($urandom_range(99, 0));
    int s;
    bit forced = 0;
    frame_b[k] = b;
    if (!misrouted_in[k]) planned[k].valid = 0;
    w.valid = 0;
    // the fabric's own cells first: a duplicate, a cell held back one frame
    if (draining) begin
      w.valid = 0;
    end else if (dup_next[k]) begin
      w = last_wire[k];
      w.from_gen = 0;
      w.fault = FaultNone;
      dup_next[k] = 0;
      faults_done[FaultDup]++;
    end else if (held[k].valid && !held_pending[k] && n >= held_release[k]) begin
      w = held[k];
      held[k].valid = 0;
      faults_done[FaultHold]++;
    end else if (force_src[k] >= 0 || int'($urandom_range(99, 0)) < cell_pct) begin
      forced = force_src[k] >= 0;
      s = forced ? force_src[k] : int'($urandom_range(15, 0));
      force_src[k] = -1;
      w = gen_cell(s, k, n);
      for (int f = 1; f < NumFaults && !forced; f++) begin
        if (roll < fault_pct[f]) begin
          fault = f;
          break;
        end
        roll -= fault_pct[f];
      end
      if (held[k].valid && (fault == FaultHold || fault == FaultDup)) fault = FaultNone;
      w.fault = fault;
    end
    // faults that take the cell off this link this frame
    if (w.valid && w.from_gen) begin
      case (w.fault)
        FaultDrop: begin
          faults_done[FaultDrop]++;
          drop_pending[k] = 1;
          judged_drop[k] = w;
          w.valid = 0;
        end
        FaultHold: begin
          held[k] = w;
          held[k].fault = FaultNone;
          held[k].from_gen = 0;
          held_pending[k] = 1;
          held_release[k] = n + 2;
          force_src[k] = int'(w.f.src);
          w.valid = 0;
        end
        FaultMisroute: begin
          misroute_cell(k, w, b, b_next);
          w.valid = 0;
        end
        FaultDup: begin
          dup_next[k] = 1;
          w.fault = FaultNone;
        end
        default: ;
      endcase
    end
    if (w.valid && !misrouted_in[k]) place(k, w, b, b_next);
    misrouted_in[k] = 0;
    add_strays(k, b, b_next, next_at, n);
  endfunction


  // A cell for link k sent to another link j; j carries it instead of its own this frame.
  function automatic void misroute_cell(int k, wire_cell_t w, longint b, longint b_next);
    int j;
    if (NUM_LINKS < 2) return;
    j = int'($urandom_range(NUM_LINKS - 1, 0));
    if (j == k) j = (k + 1) % NUM_LINKS;
    // misroute_down sends every other misrouted cell to a lower link, so that link 0 gets some
    if (misroute_down && k > 0 && $urandom_range(1, 0) != 0) j = int'($urandom_range(k - 1, 0));
    // link j carrying another misrouted cell, or planned already (unless misroute_down and it
    // has neither a cell nor a stray byte this frame): not sent this frame
    if (misrouted_in[j]) return;
    if (j < k && !(misroute_down && !planned[j].valid && strays_planned[j] == 0)) return;
    w.gen_link = k;
    planned[j].valid = 0;
    place(j, w, b, b_next);
    if (j > k) misrouted_in[j] = 1;
    else hit("misroute_to_lower_link");
    faults_done[FaultMisroute]++;
  endfunction

  function automatic void place(int k, wire_cell_t w, longint b, longint b_next);
    logic [7:0] bytes[WireBytes];
    longint tag_at;
    int room = int'(b_next - b) - 3 - WireBytes;
    wire_bytes(w, bytes);
    if (w.fault == FaultLate && b_next - b > 10) begin
      tag_at = b_next - longint'($urandom_range(CrcPos, 5));
      if (tag_at < b + 3) tag_at = b + 3;
      faults_done[FaultLate]++;
    end else if (room > 0 && $urandom_range(3, 0) == 0) begin
      tag_at = b + 3 + longint'($urandom_range(room, 0));
    end else begin
      tag_at = b + 3;
    end
    w.tag_edge = tag_at;
    w.trunc = tag_at + CrcPos >= b_next;
    // what the receiver gets: bytes at or after the boundary never arrive
    for (int i = 0; i < WireBytes; i++) if (tag_at + i >= b_next) bytes[i] = 8'h00;
    for (int i = 0; i < 4; i++) w.header[i] = bytes[1+i];
    w.seq_wire = {bytes[5], bytes[6]};
    w.tag_wire = bytes[0];
    if (w.fault == FaultTag) hit("fault_tag");
    for (int i = 0; i < WireBytes; i++) if (tag_at + i < b_next) sched[k][tag_at+i] = bytes[i];
    planned[k]   = w;
    last_wire[k] = w;
    if (w.fault == FaultCrc || w.fault == FaultHeader || w.fault == FaultPayload ||
        w.fault == FaultTag)
      faults_done[w.fault]++;
  endfunction

  // Stray bytes: before the tag (bit 0 clear inside the window) or after the CRC byte.
  function automatic void add_strays(int k, longint b, longint b_next, longint next_at, longint n);
    longint at;
    strays_planned[k] = 0;
    if (draining || int'($urandom_range(99, 0)) >= stray_pct) return;
    for (int tries = 0; tries < 4; tries++) begin
      at = b + longint'($urandom_range(int'(b_next - b) - 1, 0));
      if (sched[k].exists(at)) continue;
      if (planned[k].valid && at >= planned[k].tag_edge && at <= planned[k].tag_edge + CrcPos)
        continue;
      if (planned[k].valid && at < planned[k].tag_edge && at >= b + 3) sched[k][at] = 8'h02;
      else if (!planned[k].valid && at >= b + 3) sched[k][at] = 8'h40;  // bit 0 clear: no tag
      else sched[k][at] = 8'($urandom_range(255, 1));
      strays_planned[k]++;
      // its record's frame: FRAME_NUM at the stray pulse, two edges after the byte
      expect_error(at + 3, k, ClsStray, 0, 0, 0, 0, 32'(at + 2 >= next_at ? n + 1 : n));
      hit("stray_planned");
      break;
    end
    exp_cnt[k][CntStray] += strays_planned[k];
  endfunction

  // At each frame start: the frame before is judged and resolved, then the new one planned.
  function automatic void on_frame_start(longint at, longint next_at);
    frame_index++;
    frame_len_hist[frame_index] = next_at - at;
    if (frame_index > 0) begin
      for (int k = 0; k < NUM_LINKS; k++) begin
        judged[k] = planned[k];
        if (judge_on && judged[k].valid) judge_cell(k, judged[k], frame_index - 1, level_of[k]);
      end
      for (int k = 0; k < NUM_LINKS; k++) begin
        resolve(k);
        if (drop_pending[k]) begin
          // the fabric dropped the cell: the generator sees this link's level
          if (level_of[k]) begin
            gen_seq[judged_drop[k].f.src][k]++;
            gen_frame[judged_drop[k].f.src][k] = -1;
          end
          drop_pending[k] = 0;
        end
        if (held_pending[k]) begin
          // the generator saw the level of the frame it sent the held cell in
          if (level_of[k]) begin
            gen_seq[held[k].f.src][k]++;
            gen_frame[held[k].f.src][k] = -1;
          end else begin
            // not delivered: the generator resends it, and the fabric forgets its copy
            held[k].valid = 0;
            force_src[k]  = -1;
          end
          held_pending[k] = 0;
        end
      end
    end
    for (int k = 0; k < NUM_LINKS; k++) plan_link(k, at, next_at, frame_index);
  endfunction

  // ------------------------------------------------------------------ edge loop
  int reset_request = 0;
  bit in_reset = 1;
  // Reset pulses that the test program put between two edges, and those the model has taken:
  // the specification's "Reset" clears all control state as soon as rst_n falls, also between
  // edges, so the model steps the edge before such a pulse as an edge with rst_n low.
  int pulses_made = 0;
  int pulses_stepped = 0;

  function automatic int next_frame_len();
    if (int'($urandom_range(99, 0)) < early_pct) begin
      hit("frame_early");
      return int'($urandom_range(56, rx_offset + 2));
    end
    return int'($urandom_range(frame_max, frame_min));
  endfunction

  function automatic void drive_edge(longint t);  // values for edge t
    bit fs = 0;
    if (frames_on && held_left > 0) begin
      held_left--;
      fs = 1;
    end else if (frames_on && t == next_fs) begin
      fs = 1;
      next_fs = t + next_frame_len();
      if (int'($urandom_range(99, 0)) < held_pct) begin
        held_left = int'($urandom_range(4, 1));
        judge_on  = 0;
        hit("frame_start_held");
      end
      on_frame_start(t, next_fs);
    end
    frame_start = fs;
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (sched[k].exists(t)) begin
        data_in[8*k+:8] = sched[k][t];
        sched[k].delete(t);
      end else begin
        data_in[8*k+:8] = 8'h00;
      end
      if (frames_on && t == frame_b[k]) begin
        level_of[k] = ack_from_output[k];
        level_log[k].push_back(ack_from_output[k]);
      end
    end
  endfunction

  initial begin
    logic [7:0] link_bytes[MaxLinks];
    // the edge loop draws its own random values: seeded from the test's seed, apart from the
    // test program's
    static int loop_seed = 1;
    void'($value$plusargs("seed=%d", loop_seed));
    process::self().srandom(loop_seed * 7919 + 17);
    forever begin
      @(negedge clk);
      edge_no++;
      for (int k = 0; k < MaxLinks; k++) link_bytes[k] = k < NUM_LINKS ? in_data[8*k+:8] : 8'h00;
      // a reset pulse since the last edge that no edge sampled reset the block all the same
      model.step(in_rst_n && pulses_stepped == pulses_made, in_fs, link_bytes, in_psel, in_penable,
                 in_pwrite, in_paddr, in_pwdata);
      pulses_stepped = pulses_made;
      compare_outputs();
      if (reset_request > 0) begin
        rst_n = 1'b0;
        in_reset = 1;
        reset_request--;
        if (frames_on) hit("reset_in_operation");
        if (frame_index > 0) hit("reset_after_traffic");
        frame_index = -1;
        generator_reset();
        judge_reset();
        next_fs = edge_no + 6;
      end else if (in_reset) begin
        rst_n = 1'b1;
        in_reset = 0;
      end
      drive_edge(edge_no + 1);
      if (edge_no >= edge_budget) begin
        report();
        finish_test(0, $sformatf("cycle watchdog: %0d edges", edge_no));
      end
      if (errors > MaxPrinted) finish_test(0, "");
    end
  end

  // ------------------------------------------------------------------ deposits
  // The saturate and wrap tests start counters, the latency statistics, the frame number and
  // count and the flows' expected sequence numbers near their limits, which no run reaches by
  // counting (2^32 events, 2^16 cells of a flow). The hierarchical names in this section are
  // design and bound-checker names, used only for these deposits: a force and its release
  // between two edges leave a flop at the forced value until its next assignment (a word of
  // the flow store, an array, is written instead, which is a deposit as well). Each deposit
  // is told to the model, the injector's judge and the link-side generator at the same
  // moment; expected values stay theirs. The bound checkers of the counters and the latency
  // compare each edge with the edge before, and the verifier's checker keeps its own copy of
  // the flows in always_ff state, which a bench cannot deposit: their checks are paused
  // through their reset-pulse guards, for two edges after a counter or latency deposit, and
  // the verifier's for the whole of the wrap test.
  event deposit_go;
  bit dep_counter_on[NUM_LINKS][NumCounters];
  logic [31:0] dep_counter[NUM_LINKS][NumCounters];
  bit dep_lat_on[NUM_LINKS];
  logic [31:0] dep_lat_count[NUM_LINKS], dep_lat_min[NUM_LINKS], dep_lat_max[NUM_LINKS];
  logic [63:0] dep_lat_sum[NUM_LINKS];
  bit dep_flow_on[NUM_LINKS][16];
  logic [15:0] dep_flow[NUM_LINKS][16];
  int dep_pause_stats[NUM_LINKS], dep_pause_vfy[NUM_LINKS];
  bit dep_frame_num_on = 0, dep_frame_count_on = 0;
  logic [31:0] dep_frame_num, dep_frame_num_p1, dep_frame_count, dep_frame_count_p1;

  for (genvar k = 0; k < NUM_LINKS; k++) begin : g_deposit
    for (genvar c = 0; c < NumCounters; c++) begin : g_counter
      always @(deposit_go)
        if (dep_counter_on[k][c]) begin
          force dut.g_link[k].u_link.u_cnt.g_cnt[c].cnt_val_q = dep_counter[k][c];
          release dut.g_link[k].u_link.u_cnt.g_cnt[c].cnt_val_q;
        end
    end
    for (genvar src = 0; src < 16; src++) begin : g_flow
      always @(deposit_go)
        if (dep_flow_on[k][src])
          dut.g_link[k].u_link.u_seq.seq_store_q[src] = dep_flow[k][src];
    end
    always @(deposit_go) begin
      if (dep_lat_on[k]) begin
        force dut.g_link[k].u_link.u_lat.lat_count_q = dep_lat_count[k];
        release dut.g_link[k].u_link.u_lat.lat_count_q;
        force dut.g_link[k].u_link.u_lat.lat_min_q = dep_lat_min[k];
        release dut.g_link[k].u_link.u_lat.lat_min_q;
        force dut.g_link[k].u_link.u_lat.lat_max_q = dep_lat_max[k];
        release dut.g_link[k].u_link.u_lat.lat_max_q;
        force dut.g_link[k].u_link.u_lat.lat_sum_q = dep_lat_sum[k];
        release dut.g_link[k].u_link.u_lat.lat_sum_q;
      end
      if (dep_pause_stats[k] != 0) begin
        force dut.g_link[k].u_link.u_cnt.u_cnt_chk.u_guard.guard_edges_left_q = dep_pause_stats[k];
        release dut.g_link[k].u_link.u_cnt.u_cnt_chk.u_guard.guard_edges_left_q;
        force dut.g_link[k].u_link.u_lat.u_lat_chk.u_guard.guard_edges_left_q = dep_pause_stats[k];
        release dut.g_link[k].u_link.u_lat.u_lat_chk.u_guard.guard_edges_left_q;
      end
      if (dep_pause_vfy[k] != 0) begin
        force dut.g_link[k].u_link.u_vfy_chk.u_guard.guard_edges_left_q = dep_pause_vfy[k];
        release dut.g_link[k].u_link.u_vfy_chk.u_guard.guard_edges_left_q;
      end
    end
  end
  // The frame number and count registers hold their values and their successors.
  always @(deposit_go) begin
    if (dep_frame_num_on) begin
      force dut.u_regs.reg_frame_num_q = dep_frame_num;
      release dut.u_regs.reg_frame_num_q;
      force dut.u_regs.reg_frame_num_p1_q = dep_frame_num_p1;
      release dut.u_regs.reg_frame_num_p1_q;
    end
    if (dep_frame_count_on) begin
      force dut.u_regs.reg_frame_count_q = dep_frame_count;
      release dut.u_regs.reg_frame_count_q;
      force dut.u_regs.reg_frame_count_p1_q = dep_frame_count_p1;
      release dut.u_regs.reg_frame_count_p1_q;
    end
  end

  function automatic void deposits_none();
    foreach (dep_counter_on[k, c]) dep_counter_on[k][c] = 0;
    foreach (dep_flow_on[k, src]) dep_flow_on[k][src] = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      dep_lat_on[k] = 0;
      dep_pause_stats[k] = 0;
      dep_pause_vfy[k] = 0;
    end
    dep_frame_num_on   = 0;
    dep_frame_count_on = 0;
  endfunction
  // Edges of a pause: the counter and latency checks compare with the values of the edge
  // before.
  localparam int PauseEdges = 2;
  function automatic void plan_counter(int k, int c, logic [31:0] value);
    dep_counter_on[k][c] = 1;
    dep_counter[k][c] = value;
    dep_pause_stats[k] = PauseEdges;
  endfunction
  function automatic void plan_latency(int k, logic [31:0] count, logic [31:0] minimum,
                                       logic [31:0] maximum, logic [63:0] sum);
    dep_lat_on[k] = 1;
    dep_lat_count[k] = count;
    dep_lat_min[k] = minimum;
    dep_lat_max[k] = maximum;
    dep_lat_sum[k] = sum;
    dep_pause_stats[k] = PauseEdges;
  endfunction
  function automatic void plan_flow(int k, int src, logic [15:0] seq);
    dep_flow_on[k][src] = 1;
    dep_flow[k][src] = seq;
  endfunction
  function automatic void plan_pause_verifier(int k, int edges);
    dep_pause_vfy[k] = edges;
  endfunction
  function automatic void plan_frame_num(logic [31:0] value);
    dep_frame_num_on = 1;
    dep_frame_num = value;
    dep_frame_num_p1 = value + 1;
  endfunction
  function automatic void plan_frame_count(logic [31:0] value);
    dep_frame_count_on = 1;
    dep_frame_count = value;
    dep_frame_count_p1 = value == CounterMax ? value : value + 1;
  endfunction
  // Applies the planned deposits a quarter period after a falling edge: the edge loop has
  // stepped the model for the last rising edge, and the design has not seen the next one. The
  // tests call it with the frame starts stopped and every cell committed.
  task automatic apply_deposits();
    @(negedge clk);
    #(HalfPeriod / 2);
    for (int k = 0; k < NUM_LINKS; k++) begin
      for (int c = 0; c < NumCounters; c++)
      if (dep_counter_on[k][c]) begin
        model.links[k].deposit_counter(c, dep_counter[k][c]);
        exp_cnt[k][c] = longint'(dep_counter[k][c]);
      end
      if (dep_lat_on[k]) begin
        model.links[k].deposit_latency(dep_lat_count[k], dep_lat_min[k], dep_lat_max[k],
                                       dep_lat_sum[k]);
        exp_lat_count[k] = longint'(dep_lat_count[k]);
        exp_lat_min[k]   = longint'(dep_lat_min[k]);
        exp_lat_max[k]   = longint'(dep_lat_max[k]);
        exp_lat_sum[k]   = longint'(dep_lat_sum[k]);
      end
      for (int src = 0; src < 16; src++)
      if (dep_flow_on[k][src]) begin
        model.links[k].deposit_expected(src, dep_flow[k][src]);
        judge_exp[src][k] = dep_flow[k][src];
        gen_seq[src][k]   = dep_flow[k][src];
      end
    end
    if (dep_frame_num_on) begin
      model.deposit_frame_num(dep_frame_num);
      frame_index = longint'(dep_frame_num);
    end
    if (dep_frame_count_on) model.deposit_frame_count(dep_frame_count);
    ->deposit_go;
    #(HalfPeriod / 4);
    deposits_none();
    hit("deposit");
  endtask

  // ------------------------------------------------------------------ APB helpers
  logic [31:0] last_read;
  // The model judges every answer; the program keeps only the read data.
  task automatic wr(logic [11:0] addr, logic [31:0] data);
    logic err;
    apb_handle.write(addr, data, err);
  endtask
  task automatic rd(logic [11:0] addr);
    logic err;
    apb_handle.read(addr, last_read, err);
  endtask
  function automatic logic [11:0] lreg(int k, int off);
    return 12'(LinkBase + LinkStride * k + off);
  endfunction
  task automatic wait_edges(int n);
    repeat (n) @(negedge clk);
  endtask
  task automatic sweep();
    for (int a = 0; a <= int'(AddrFeFrame); a += 4) rd(12'(a));
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = 0; off <= OffAckSeed; off += 4) rd(lreg(k, off));
  endtask
  task automatic run_reading(int edges);
    longint until_edge = edge_no + longint'(edges);
    while (edge_no < until_edge) begin
      if ($urandom_range(1, 0) != 0) rd(12'($urandom_range(int'(AddrFeFrame) / 4, 0) * 4));
      else rd(lreg(int'($urandom_range(NUM_LINKS - 1, 0)), int'($urandom_range(18, 0)) * 4));
      wait_edges(int'($urandom_range(30, 0)));
    end
  endtask
  task automatic do_reset(int edges);
    reset_request = edges;
    wait_edges(edges + 2);
  endtask
  function automatic logic [31:0] ack_cfg(int mode, int k_val, int m_val, int prob);
    return {8'(prob), 8'(m_val), 8'(k_val), 6'h0, 2'(mode)};
  endfunction
  task automatic start_frames(int len_min, int len_max);
    frame_min = len_min;
    frame_max = len_max;
    if (!frames_on) next_fs = edge_no + 4;
    frames_on = 1;
  endtask
  task automatic set_offset(int offset);
    rx_offset = offset;
    wr(AddrRxOffset, offset);
  endtask

  // A counter's value for a count of events since its clear: it saturates.
  function automatic logic [31:0] saturated(longint events);
    return events >= longint'(CounterMax) ? CounterMax : 32'(events);
  endfunction

  // The judge's tally against the counters, latency and first-error record read back.
  task automatic check_tally();
    logic [31:0] value;
    if (!judge_on) return;
    for (int k = 0; k < NUM_LINKS; k++) begin
      for (int c = 0; c < NumCounters; c++) begin
        rd(lreg(k, 4 * c));
        if (last_read != saturated(exp_cnt[k][c]))
          fail($sformatf(
               "injector: link %0d counter 0x%02h is %0d, injected %0d",
               k,
               4 * c,
               last_read,
               exp_cnt[k][c]
               ));
        if (exp_cnt[k][c] > 0) hit($sformatf("counter_%02h", 4 * c));
      end
      rd(lreg(k, OffLatCount));
      value = last_read;
      if (value != 32'(exp_lat_count[k]))
        fail($sformatf("injector: link %0d LAT_COUNT %0d, sent %0d", k, value, exp_lat_count[k]));
      rd(lreg(k, OffLatMin));
      if (last_read != 32'(exp_lat_min[k]))
        fail($sformatf("injector: link %0d LAT_MIN %0d, sent %0d", k, last_read, exp_lat_min[k]));
      rd(lreg(k, OffLatMax));
      if (last_read != 32'(exp_lat_max[k]))
        fail($sformatf("injector: link %0d LAT_MAX %0d, sent %0d", k, last_read, exp_lat_max[k]));
      rd(lreg(k, OffLatSumLo));
      if (last_read != exp_lat_sum[k][31:0])
        fail($sformatf("injector: link %0d LAT_SUM_LO %0d, sent %0d", k, last_read, exp_lat_sum[k]
             ));
      rd(lreg(k, OffLatSumHi));
      if (last_read != exp_lat_sum[k][63:32])
        fail($sformatf("injector: link %0d LAT_SUM_HI %0d, sent %0d", k, last_read, exp_lat_sum[k]
             ));
    end
    rd(AddrFeInfo);
    if (fe_edge < 0) begin
      if (last_read[31])
        fail($sformatf("injector: first-error record %h, none injected", last_read));
    end else begin
      if (last_read[31] !== 1'b1 || int'(last_read[3:0]) != fe_cls || int'(last_read[11:8]) != fe_link ||
          int'(last_read[23:20]) != fe_src || last_read[16] != fe_level_neg)
        fail($sformatf(
             "injector: first error %h, injected class %0d on link %0d from %0d",
             last_read,
             fe_cls,
             fe_link,
             fe_src
             ));
      rd(AddrFeHeader);
      if (last_read != fe_header)
        fail($sformatf("injector: first error header %h, injected %h", last_read, fe_header));
      rd(AddrFeSeq);
      if (last_read != fe_seq)
        fail($sformatf("injector: first error sequence %h, injected %h", last_read, fe_seq));
      rd(AddrFeFrame);
      if (last_read != fe_frame)
        fail($sformatf("injector: first error frame %h, injected %h", last_read, fe_frame));
      hit("first_error_checked");
    end
  endtask

  task automatic report();
    int cls_total[16];
    foreach (cls_total[c]) cls_total[c] = 0;
    for (int k = 0; k < NUM_LINKS; k++)
      foreach (cls_total[c]) cls_total[c] += model.links[k].n_cls[c];
    $display(
        "tchk bench: test %s seed %0d NUM_LINKS %0d: %0d edges, %0d frames, %0d reads, %0d writes, %0d errors answered, %0d wait states last",
        test_name, seed, NUM_LINKS, edge_no, frame_index + 1, model.n_reads, model.n_writes,
        model.n_pslverr, apb.last_wait_cycles);
    $display(
        "model verdicts: good %0d nack %0d trunc %0d crc %0d header %0d misroute %0d payload %0d gap %0d dup %0d old %0d stray %0d",
        cls_total[ClsGood], cls_total[ClsNack], cls_total[ClsTrunc], cls_total[ClsCrc],
        cls_total[ClsHeader], cls_total[ClsMisroute], cls_total[ClsPayload], cls_total[ClsGap],
        cls_total[ClsDup], cls_total[ClsOld], cls_total[ClsStray]);
    $display(
        "injected: tag %0d crc %0d header %0d payload %0d drop %0d dup %0d hold %0d misroute %0d late %0d",
        faults_done[FaultTag], faults_done[FaultCrc], faults_done[FaultHeader],
        faults_done[FaultPayload], faults_done[FaultDrop], faults_done[FaultDup],
        faults_done[FaultHold], faults_done[FaultMisroute], faults_done[FaultLate]);
    $display("METRIC tchk %s.%0d edges=%0d frames=%0d", test_name, seed, edge_no, frame_index + 1);
    if (model.n_cfg_err > 0) covers["cfg_err"] = model.n_cfg_err;
    if (model.n_fe_records > 0) covers["fe_record"] = model.n_fe_records;
    if (model.n_commit_same_edge > 0) covers["cell_and_stray_same_edge"] = model.n_commit_same_edge;
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (model.links[k].n_restart > 0) hit("pattern_restart");
      if (model.links[k].n_neg > 0) hit("level_negative");
      if (model.links[k].n_pos > 0) hit("level_positive");
    end
    foreach (cls_total[c]) if (cls_total[c] > 0) covers[$sformatf("class_%0d", c)] = cls_total[c];
    foreach (covers[name]) $display("cover %s %0d", name, covers[name]);
  endtask

  // ------------------------------------------------------------------ reset pulses in transfers
  // The pulse window, other_than and pulse_in_transfer, shared with the traffic generator bench;
  // check_reset_pins below names this block's output pins.
  `include "ucs_apb_pulse.svh"

  localparam int PulseRounds = 8;
  localparam int PulseRegs = 3;  // registers the rounds write in turn
  localparam logic [31:0] RxOffsetReset = 32'd11;
  localparam logic [31:0] FrameNumReset = 32'hFFFF_FFFF;

  // Register p of the rounds (link registers of link k), its bits and its reset value, from the
  // checker specification's register map.
  function automatic void pulse_reg(int p, int k, output logic [11:0] addr,
                                    output logic [31:0] bits, output logic [31:0] reset_value);
    case (p)
      0: begin
        addr = AddrIrqEn;
        bits = 32'h7FF;
        reset_value = 32'h0;
      end
      1: begin
        addr = lreg(k, OffAckCfg);
        bits = 32'hFFFF_FF03;
        reset_value = 32'h8002_0101;  // ALWAYS, K 1, M 2, P 0x80
      end
      default: begin
        addr = lreg(k, OffAckSeed);
        bits = 32'h7FFF_FFFF;
        reset_value = 32'h0123_4567;
      end
    endcase
  endfunction
  // The output pins at their reset values (checker specification, "Pins").
  function automatic void check_reset_pins();
    if (ack_from_output !== '0 || apb.pready !== 1'b0 || apb.pslverr !== 1'b0 ||
        apb.prdata !== 32'h0 || irq !== 1'b0)
      fail($sformatf(
           "reset pulse: with rst_n low ack_from_output %b pready %b pslverr %b prdata %h irq %b, reset values 0",
           ack_from_output,
           apb.pready,
           apb.pslverr,
           apb.prdata,
           irq
           ));
  endfunction

  // Rounds of: RX_OFFSET and another register written with values other than their reset
  // values and read back, a write to that register ended by a pulse, then that register,
  // RX_OFFSET, FRAME_NUM and ID read back at their reset values. No frames run, so the
  // injector's judge and the link-side generator hold nothing that the pulses would clear.
  task automatic test_apb_pulse(bit in_access);
    logic [11:0] addr;
    logic [31:0] bits, reset_value, value, offset_value;
    int first = int'($urandom_range(PulseRegs - 1, 0));
    for (int round = 0; round < PulseRounds; round++) begin
      pulse_reg((first + round) % PulseRegs, int'($urandom_range(NUM_LINKS - 1, 0)), addr, bits,
                reset_value);
      offset_value = other_than(32'hFF, RxOffsetReset);
      value = other_than(bits, reset_value);
      wr(AddrRxOffset, offset_value);
      wr(addr, value);
      rd(AddrRxOffset);
      if (last_read !== offset_value)
        fail($sformatf(
             "reset pulse: RX_OFFSET %h before the pulse, written %h", last_read, offset_value));
      rd(addr);
      if (last_read !== value)
        fail($sformatf("reset pulse: 0x%03h %h before the pulse, written %h", addr, last_read, value
             ));
      wait_edges(int'($urandom_range(3, 0)));
      pulse_in_transfer(in_access, addr, other_than(bits, reset_value));
      rd(addr);
      if (last_read !== reset_value)
        fail($sformatf(
             "reset pulse: 0x%03h reads %h after it, reset value %h", addr, last_read, reset_value
             ));
      rd(AddrRxOffset);
      if (last_read !== RxOffsetReset)
        fail($sformatf(
             "reset pulse: RX_OFFSET reads %h after it, reset value %h", last_read, RxOffsetReset));
      rd(AddrFrameNum);
      if (last_read !== FrameNumReset)
        fail($sformatf(
             "reset pulse: FRAME_NUM reads %h after it, reset value %h", last_read, FrameNumReset));
      rd(AddrId);
      if (last_read !== IdValue)
        fail($sformatf("reset pulse: ID reads %h after it, specified %h", last_read, IdValue));
    end
  endtask

  // ------------------------------------------------------------------ tests
  task automatic test_regs();
    logic [11:0] addr;
    sweep();
    start_frames(60, 70);
    for (int pass = 0; pass < 3; pass++) begin
      logic [31:0] pattern = pass == 0 ? 32'hFFFF_FFFF : (pass == 1 ? 32'h0 : $urandom());
      wr(AddrIrqEn, pattern);
      for (int k = 0; k < NUM_LINKS; k++) begin
        wr(lreg(k, OffAckCfg), pattern);
        wr(lreg(k, OffAckSeed), pattern);
      end
      sweep();
    end
    wr(AddrRxOffset, 3);
    rd(AddrRxOffset);
    wr(AddrId, 32'hFFFF_FFFF);
    wr(AddrFrameNum, 32'hFFFF_FFFF);
    wr(AddrFeHeader, 32'h1);
    wr(AddrFeSeq, 32'h1);
    wr(AddrFeFrame, 32'h1);
    for (int i = 0; i < 200; i++) begin
      addr = 12'($urandom());
      if ($urandom_range(1, 0) != 0) wr(addr, $urandom());
      else rd(addr);
    end
    for (int a = int'(AddrFeFrame) + 4; a < LinkBase; a += 64) rd(12'(a));
    for (int k = 0; k < NUM_LINKS; k++)
      for (int off = OffAckSeed + 4; off < LinkStride; off += 4) rd(lreg(k, off));
    if (NUM_LINKS < 16) begin
      rd(lreg(NUM_LINKS, 0));
      wr(lreg(NUM_LINKS, 0), 32'h1);
    end
    rd(12'h801);
    wr(12'h006, 32'h1);
    wr(AddrFrameCount, 0);
    wr(AddrCtrl, 32'h1);
    wr(AddrFeInfo, 0);
    sweep();
    judge_on = 0;
  endtask

  task automatic traffic(int frames);
    run_reading(frames * (frame_min + frame_max) / 2);
  endtask
  // No new cells; the frames already planned are judged at the frame starts that follow.
  task automatic drain();
    draining = 1;
    repeat (3) @(posedge frame_start);
    frames_on = 0;
    wait_edges(200);
    draining = 0;
  endtask

  // The fault mix of the faults test: every class of verdict on every link.
  function automatic void faults_for_every_class();
    fault_pct[FaultCrc] = 3;
    fault_pct[FaultHeader] = 3;
    fault_pct[FaultPayload] = 3;
    fault_pct[FaultDrop] = 3;
    fault_pct[FaultDup] = 3;
    fault_pct[FaultHold] = 3;
    fault_pct[FaultMisroute] = 3;
    fault_pct[FaultLate] = 3;
    fault_pct[FaultTag] = 2;
    stray_pct = 3;
  endfunction

  // What CTRL.CLEAR does to the judge's tally: counters, statistics and the first-error
  // record, not the flows.
  function automatic void judge_clear();
    foreach (exp_cnt[k, c]) exp_cnt[k][c] = 0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      exp_lat_count[k] = 0;
      exp_lat_min[k]   = CounterMax;
      exp_lat_max[k]   = 0;
      exp_lat_sum[k]   = 0;
    end
    fe_edge = -1;
  endfunction
  function automatic void judge_clear_if(bit cleared);
    if (cleared) judge_clear();
  endfunction

  // Counters of the saturate test: every kind on every link but the kind k mod 12, which counts
  // from 0 beside the saturating ones.
  function automatic bit saturated_kind(int k, int c);
    return c != k % NumCounters;
  endfunction

  // Saturation: each counter kind reaches 0xFFFF_FFFF and stays there with more events on at
  // least one link (the injector sends misrouted cells to higher links only, so link 0 never
  // counts one), every deposited counter that saw events at its maximum reads it, and the
  // latency statistics freeze once LAT_COUNT is at its maximum. The events are the model's
  // count of increments that reached the maximum and that found it there.
  task automatic saturate_check();
    int reached_and_held;
    bit frozen = 0, carried = 0;
    for (int c = 0; c < NumCounters; c++) begin
      reached_and_held = 0;
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (!saturated_kind(k, c)) continue;
        if (model.links[k].n_sat_reached[c] > 0 && model.links[k].n_sat_held[c] > 0)
          reached_and_held++;
        if (model.links[k].n_sat_held[c] == 0) continue;
        rd(lreg(k, 4 * c));
        if (last_read !== CounterMax)
          fail($sformatf(
               "saturate: link %0d counter 0x%02h reads %h after events at its maximum",
               k,
               4 * c,
               last_read
               ));
        else hit("counter_held_at_max");
      end
      if (reached_and_held == 0)
        fail($sformatf("saturate: counter 0x%02h reached and held its maximum on no link", 4 * c));
    end
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (model.links[k].n_sum_carry > 0) carried = 1;
      if (model.links[k].n_lat_reached == 0 || model.links[k].n_lat_frozen == 0) continue;
      frozen = 1;
      rd(lreg(k, OffLatCount));
      if (last_read !== CounterMax)
        fail($sformatf(
             "saturate: link %0d LAT_COUNT reads %h after cells at its maximum", k, last_read));
    end
    if (frozen) hit("latency_frozen");
    if (carried) hit("latency_sum_carry");
  endtask

  function automatic void faults_off();
    foreach (fault_pct[f]) fault_pct[f] = 0;
  endfunction

  initial begin
    static int frames = 200;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("edges=%d", edge_budget));
    process::self().srandom(seed);
    deposits_none();
    faults_off();
    generator_reset();
    judge_reset();
    wait_edges(ResetEdges + 2);
    case (test_name)
      "regs": begin
        test_regs();
        required = '{"pslverr"};
      end
      "patterns": begin
        // the acknowledgement examples of the checker's specification, on the pins: the reset
        // seed and the generator's worked seed at P = 0x80, and K = 2 of M = 3
        static bit seed_reset[8] = '{1, 1, 0, 0, 1, 0, 1, 0};
        static bit seed_worked[6] = '{1, 0, 0, 1, 1, 1};
        static bit km_2_3[6] = '{1, 1, 0, 1, 1, 0};
        wr(lreg(0, OffAckCfg), ack_cfg(AckRandom, 0, 0, 128));
        if (NUM_LINKS > 1) begin
          wr(lreg(1, OffAckSeed), 32'h5A40_4085);
          wr(lreg(1, OffAckCfg), ack_cfg(AckRandom, 0, 0, 128));
        end
        if (NUM_LINKS > 2) wr(lreg(2, OffAckCfg), ack_cfg(AckKm, 2, 3, 0));
        start_frames(64, 64);
        traffic(12);
        foreach (seed_reset[j])
        if (level_log[0].size() <= j || level_log[0][j] !== seed_reset[j])
          fail($sformatf("pattern example: link 0 level %0d differs from the specification", j));
        if (NUM_LINKS > 1)
          foreach (seed_worked[j])
          if (level_log[1].size() <= j || level_log[1][j] !== seed_worked[j])
            fail($sformatf("pattern example: link 1 level %0d differs from the specification", j));
        if (NUM_LINKS > 2)
          foreach (km_2_3[j])
          if (level_log[2].size() <= j || level_log[2][j] !== km_2_3[j])
            fail($sformatf("pattern example: link 2 level %0d differs from the specification", j));
        hit("pattern_examples");
        required = '{"pattern_examples", "verdict_15", "verdict_0"};
      end
      "clean": begin
        // well-formed cells on every link, every frame positive: good cells and latency
        start_frames(57, 80);
        traffic(frames);
        required = '{"verdict_0", "latency_0", "latency_2", "counter_00"};
      end
      "acks": begin
        // acknowledgement patterns, restarted while frames run: NACK, retried copies good
        for (int k = 0; k < NUM_LINKS; k++)
        case (k % 4)
          0: wr(lreg(k, OffAckCfg), ack_cfg(AckKm, 2, 3, 0));
          1: wr(lreg(k, OffAckCfg), ack_cfg(AckRandom, 0, 0, 96));
          2: wr(lreg(k, OffAckCfg), ack_cfg(AckNever, 0, 0, 0));
          default: wr(lreg(k, OffAckCfg), ack_cfg(AckKm, 1, 0, 0));
        endcase
        wr(AddrIrqEn, 32'h200);
        start_frames(57, 70);
        traffic(frames / 2);
        for (int k = 0; k < NUM_LINKS; k++) begin
          wr(lreg(k, OffAckSeed), $urandom());
          wr(lreg(k, OffAckCfg), ack_cfg(
             $urandom_range(
                 3, 0
             ),
             $urandom_range(
                 4, 0
             ),
             $urandom_range(
                 5, 0
             ),
             $urandom_range(
                 255, 0)
             ));
        end
        traffic(frames / 2);
        required = '{
            "verdict_15",
            "verdict_0",
            "level_negative",
            "level_positive",
            "pattern_restart",
            "irq",
            "counter_04"
        };
      end
      "faults": begin
        // the injector: each fault alone on a flow, every class counted as exactly that
        faults_for_every_class();
        for (int k = 0; k < NUM_LINKS; k += 3) wr(lreg(k, OffAckCfg), ack_cfg(AckKm, 5, 6, 0));
        wr(AddrIrqEn, 32'h1FF);
        start_frames(57, 90);
        traffic(frames);
        required = '{
            "verdict_1",
            "verdict_2",
            "verdict_3",
            "verdict_4",
            "verdict_5",
            "verdict_6",
            "verdict_7",
            "verdict_8",
            "verdict_15",
            "stray_planned",
            "counter_08",
            "counter_0c",
            "counter_10",
            "counter_14",
            "counter_18",
            "counter_1c",
            "counter_20",
            "counter_24",
            "counter_28",
            "counter_2c",
            "first_error_checked"
        };
        if (NUM_LINKS < 2)
          required = '{
              "verdict_1",
              "verdict_2",
              "verdict_3",
              "verdict_5",
              "verdict_6",
              "verdict_7",
              "verdict_8",
              "stray_planned",
              "first_error_checked"
          };
      end
      "trunc": begin
        // frame starts that come early truncate every cell in flight; late cells as well
        early_pct = 10;
        fault_pct[FaultLate] = 5;
        start_frames(57, 64);
        traffic(frames);
        required = '{"verdict_1", "frame_early", "verdict_0"};
      end
      "element": begin
        // the 4x4 element's receiver offset
        set_offset(3);
        fault_pct[FaultCrc] = 4;
        fault_pct[FaultMisroute] = 4;
        fault_pct[FaultDrop] = 4;
        stray_pct = 4;
        for (int k = 0; k < NUM_LINKS; k++) wr(lreg(k, OffAckCfg), ack_cfg(AckRandom, 0, 0, 200));
        start_frames(57, 64);
        traffic(frames);
        required = '{"verdict_0", "verdict_2", "verdict_6", "verdict_15", "stray_planned"};
      end
      "offset": begin
        // receiver offsets at both ends of their range, invalid ones, changed while running (the
        // frame that spans a change is the model's alone)
        judge_on = 0;
        set_offset(2);
        start_frames(57, 64);
        traffic(frames / 4);
        set_offset(56);
        traffic(frames / 4);
        judge_on = 0;
        wr(AddrIrqEn, 32'h400);
        wr(AddrRxOffset, 1);
        traffic(frames / 8);
        wr(AddrRxOffset, 57);
        traffic(frames / 8);
        wr(AddrStatus, 32'h400);
        wr(AddrRxOffset, 20);
        traffic(frames / 8);
        wr(AddrStatus, 32'h7FF);
        wr(AddrRxOffset, 0);
        wr(AddrRxOffset, 11);
        traffic(frames / 8);
        required = '{"cfg_err", "class_0", "irq"};
      end
      "frames": begin
        // frame starts held high and frames of odd lengths: the model alone
        held_pct  = 5;
        early_pct = 5;
        stray_pct = 5;
        start_frames(57, 100);
        traffic(frames);
        required = '{"frame_start_held", "class_0", "class_9"};
      end
      "reset": begin
        // resets in operation; the flows and frame numbers start again with the checker's
        fault_pct[FaultCrc] = 3;
        fault_pct[FaultDrop] = 3;
        stray_pct = 2;
        for (int round = 0; round < 4; round++) begin
          for (int k = 0; k < NUM_LINKS; k++) wr(lreg(k, OffAckCfg), ack_cfg(AckRandom, 0, 0, 180));
          start_frames(57, 80);
          traffic(frames / 4);
          // every other reset lands while cells arrive; the others after a drain, with the
          // injector's tally read back first
          if (round % 2 == 1) begin
            drain();
            check_tally();
          end
          do_reset(int'($urandom_range(3, 1)));
        end
        start_frames(57, 80);
        traffic(frames / 4);
        required = '{"reset_in_operation", "reset_after_traffic", "verdict_0", "verdict_2"};
      end
      "apb_pulse_setup", "apb_pulse_access": begin
        // reset pulses between two edges that end an APB write after its setup edge or after
        // its first access edge, with the block idle
        test_apb_pulse(test_name == "apb_pulse_access");
        required.push_back(
            test_name == "apb_pulse_access" ? "pulse_after_access_edge" : "pulse_after_setup_edge");
      end
      "random": begin
        foreach (fault_pct[f]) fault_pct[f] = f == 0 ? 0 : int'($urandom_range(4, 0));
        stray_pct = 3;
        early_pct = 3;
        for (int k = 0; k < NUM_LINKS; k++) begin
          wr(lreg(k, OffAckSeed), $urandom());
          wr(lreg(k, OffAckCfg), ack_cfg(
             $urandom_range(
                 3, 1
             ),
             $urandom_range(
                 4, 0
             ),
             $urandom_range(
                 5, 0
             ),
             $urandom_range(
                 255, 100)
             ));
        end
        // one link in K of M, so that negative frames come in every seed
        wr(lreg(0, OffAckCfg), ack_cfg(AckKm, 1, 2, 0));
        wr(AddrIrqEn, $urandom());
        start_frames(57, 100);
        traffic(frames);
        required = '{"verdict_0", "verdict_1", "verdict_15"};
      end
      "saturate": begin
        // Every counter of every link but one kind per link (saturated_kind) one below
        // 0xFFFF_FFFF, LOST too, and the latency statistics three cells below their freeze
        // with the sum's low half at 0xFFFF_FFFF; the injector's faults and K of 6
        // acknowledgements give every verdict. Then the clears from saturation, and
        // FRAME_COUNT two frame starts below its maximum.
        faults_for_every_class();
        for (int k = 0; k < NUM_LINKS; k += 3) wr(lreg(k, OffAckCfg), ack_cfg(AckKm, 5, 6, 0));
        for (int k = 0; k < NUM_LINKS; k++) begin
          for (int c = 0; c < NumCounters; c++)
          if (saturated_kind(k, c)) plan_counter(k, c, CounterMax - 1);
          plan_latency(k, CounterMax - 3, 1, 1, 64'h0000_0002_FFFF_FFFF);
        end
        apply_deposits();
        sweep();
        start_frames(57, 90);
        traffic(frames);
        drain();
        check_tally();
        saturate_check();
        // any write clears a counter, a write to any LAT_* register the five statistics
        for (int c = 0; c < NumCounters; c++) begin
          wr(lreg(0, 4 * c), $urandom());
          exp_cnt[0][c] = 0;
        end
        wr(lreg(0, OffLatMax), $urandom());
        exp_lat_count[0] = 0;
        exp_lat_min[0]   = CounterMax;
        exp_lat_max[0]   = 0;
        exp_lat_sum[0]   = 0;
        check_tally();
        // CTRL.CLEAR: every counter, the statistics and the first-error record
        wr(AddrCtrl, 32'h1);
        judge_clear();
        check_tally();
        // FRAME_COUNT two below its maximum: it reaches it and stays, then clears by a write,
        // and from its maximum again by CTRL.CLEAR
        for (int round = 0; round < 2; round++) begin
          plan_frame_count(CounterMax - 2);
          apply_deposits();
          start_frames(57, 64);
          traffic(5);
          drain();
          rd(AddrFrameCount);
          if (last_read !== CounterMax)
            fail($sformatf(
                 "saturate: FRAME_COUNT %h after frame starts from %h", last_read, CounterMax - 2));
          else hit("frame_count_held_at_max");
          if (round == 0) wr(AddrFrameCount, $urandom());
          else wr(AddrCtrl, 32'h1);
          judge_clear_if(round != 0);
          rd(AddrFrameCount);
        end
        required = '{
            "deposit",
            "counter_held_at_max",
            "latency_frozen",
            "latency_sum_carry",
            "frame_count_held_at_max",
            "verdict_15"
        };
      end
      "wrap": begin
        // FRAME_NUM eight frame starts below its wrap and every flow of every link one or two
        // cells below the wrap of its sequence number, with drops, duplicates and reordering at
        // a low rate: the model and the judge see no error but those injected, across both
        // wraps. The verifier's checker cannot follow the deposit of its own flow copies and is
        // paused for the test.
        fault_pct[FaultDrop] = 2;
        fault_pct[FaultDup]  = 2;
        fault_pct[FaultHold] = 2;
        plan_frame_num(32'hFFFF_FFF8);
        for (int k = 0; k < NUM_LINKS; k++) begin
          for (int src = 0; src < 16; src++) plan_flow(k, src, 16'hFFFF - 16'(src % 2));
          plan_pause_verifier(k, 32'h7FFF_FFFF);
        end
        apply_deposits();
        sweep();
        start_frames(57, 80);
        traffic(frames / 2);
        drain();
        rd(AddrFrameNum);
        if (last_read !== 32'(frame_index))
          fail($sformatf("wrap: FRAME_NUM %h, frame starts give %h", last_read, 32'(frame_index)));
        if (frame_index <= longint'(CounterMax))
          fail("wrap: the frame number did not pass its wrap");
        required = '{"deposit", "seq_wrap_accepted", "latency_across_frame_wrap", "verdict_0"};
      end
      "latency": begin
        // Latencies of every size: first-launch frames drawn at random over 32 bits (frames
        // from the future give A - F modulo 2^32, checker specification "Latency"), the
        // statistics deposited with high sums first; flows that jump ahead by up to 0x7FFF
        // cells (GAP and LOST of every size), misrouted cells to lower links as well (link 0
        // too), duplicates and held cells; link 0 in K = 250 of M = 255, so that its pattern
        // phase passes 128 before its restart. The model and the injector's judge score it;
        // the statistics are cleared by a write between the halves.
        frame_field_random = 1;
        seq_jump_pct = 8;
        misroute_down = 1;
        cell_pct = 60;
        fault_pct[FaultMisroute] = 6;
        fault_pct[FaultDup] = 5;
        fault_pct[FaultHold] = 2;
        fault_pct[FaultCrc] = 2;
        wr(lreg(0, OffAckCfg), ack_cfg(AckKm, 250, 255, 0));
        for (int k = 0; k < NUM_LINKS; k++) begin
          automatic logic [31:0] a = $urandom(), c = $urandom();
          plan_latency(k, $urandom_range(1000, 1), a < c ? a : c, a < c ? c : a, {
                       $urandom_range(32'hFFFF_0000, 0), $urandom()});
        end
        apply_deposits();
        sweep();
        start_frames(57, 64);
        traffic(frames * 2 / 5);
        drain();
        check_tally();
        for (int k = 0; k < NUM_LINKS; k++) begin
          wr(lreg(k, OffLatCount + 4 * int'($urandom_range(4, 0))), $urandom());
          exp_lat_count[k] = 0;
          exp_lat_min[k]   = CounterMax;
          exp_lat_max[k]   = 0;
          exp_lat_sum[k]   = 0;
        end
        check_tally();
        start_frames(57, 64);
        traffic(frames * 2 / 5);
        if (model.links[0].phase >= 128) hit("ack_phase_128_or_more");
        drain();
        check_tally();
        // the restart takes the pattern phase back to 0
        wr(lreg(0, OffAckCfg), ack_cfg(AckAlways, 1, 2, 128));
        required = '{
            "latency_above_2_31",
            "gap_above_255",
            "seq_jump",
            "verdict_4",
            "verdict_6",
            "verdict_7",
            "ack_phase_128_or_more",
            "first_error_checked"
        };
        if (NUM_LINKS > 1) required.push_back("misroute_to_lower_link");
        else
          required = '{
              "latency_above_2_31",
              "gap_above_255",
              "seq_jump",
              "verdict_6",
              "verdict_7",
              "ack_phase_128_or_more",
              "first_error_checked"
          };
      end
      "clears": begin
        // Clears and write-1-to-clear registers while cells commit on every link (checker
        // specification, "Register map"): ERR_LINKS and STATUS with random masks, FE_INFO (the
        // first-error record captures the next error), CTRL.CLEAR, single counters, the latency
        // statistics, FRAME_COUNT and IRQ_EN; an invalid receiver offset with its high bits
        // set, then the valid one again. The framing then leaves the bench's own, so the
        // model alone scores it: every read, pin and irq.
        faults_for_every_class();
        stray_pct = 10;
        fault_pct[FaultHeader] = 6;
        fault_pct[FaultCrc] = 6;
        misroute_down = 1;
        judge_on = 0;
        // the frame number and every flow's expected number from random values, so that the
        // first-error records carry frame and sequence fields of every size; the verifier's
        // checker cannot follow the deposit of its own flow copies and is paused for the test
        plan_frame_num($urandom());
        for (int k = 0; k < NUM_LINKS; k++) begin
          for (int src = 0; src < 16; src++) plan_flow(k, src, 16'($urandom()));
          plan_pause_verifier(k, 32'h7FFF_FFFF);
        end
        apply_deposits();
        wr(AddrIrqEn, 32'h7FF);
        start_frames(57, 70);
        for (int block = 0; block < frames / 4; block++) begin
          run_reading(2 * 64);
          // the record captures the next error after each clear
          rd(AddrFeInfo);
          if (last_read[31]) wr(AddrFeInfo, $urandom());
          case ($urandom_range(
              7, 0
          ))
            0: begin
              wr(AddrErrLinks, $urandom());
              hit("err_links_written");
            end
            1: begin
              wr(AddrFeInfo, $urandom());
              hit("fe_info_written");
            end
            2: begin
              wr(AddrCtrl, 32'h1);
              hit("clear_while_running");
            end
            3: wr(AddrStatus, $urandom());
            4:
            wr(lreg(int'($urandom_range(NUM_LINKS - 1, 0)), 4 * int'($urandom_range(16, 0))),
               $urandom());
            5: wr(AddrFrameCount, $urandom());
            6: wr(AddrIrqEn, $urandom());
            default: begin
              rd(AddrFeInfo);
              rd(AddrFeHeader);
              rd(AddrFeSeq);
              rd(AddrFeFrame);
              rd(AddrErrLinks);
            end
          endcase
        end
        wr(AddrRxOffset, 32'hFF);
        traffic(4);
        wr(AddrRxOffset, 32'h4B);
        traffic(4);
        wr(AddrRxOffset, 11);
        traffic(8);
        required = '{
            "err_links_written",
            "fe_info_written",
            "clear_while_running",
            "fe_record",
            "cfg_err",
            "class_2",
            "class_9"
        };
      end
      default: finish_test(0, $sformatf("unknown test '%s'", test_name));
    endcase
    if (frames_on) drain();
    sweep();
    check_tally();
    report();
    foreach (required[i])
    if (!covers.exists(required[i])) fail($sformatf("cover point %s not hit", required[i]));
    if (model.n_reads == 0) fail("no register was read");
    finish_test(1, "");
  end
endmodule
