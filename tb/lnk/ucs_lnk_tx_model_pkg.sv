// Reference model of the fabric-link transmitter ucs_lnk_tx, written from the fabric link
// specification: cell format, routing byte, link CRC, settings check and the cycle model of
// the transmitter (one call of step per rising edge, outputs as seen after that edge).
package ucs_lnk_tx_model_pkg;

  localparam logic [7:0] LinkCrcPoly = 8'h07;  // x^8 + x^2 + x + 1, the x^8 term implied
  localparam logic [7:0] LinkCrcInit = 8'hFF;
  localparam logic [7:0] LinkCrcXorOut = 8'h00;
  // the transmitter bench's image uses it; other importers need not
  // verilator lint_off UNUSEDPARAM
  localparam int CellBytes = 57;  // routing byte .. CRC byte
  // verilator lint_on UNUSEDPARAM
  localparam int DataBytes = 52;  // header and payload, requested by index 0 .. 51
  localparam int CrcIndex = 56;
  localparam int LastRequest = 51;
  localparam int AckMax = 50;
  localparam int SettleEdges = 2;
  localparam int CellFullLen = 56;  // te - ta needed by a complete cell

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PEND,
    ST_RETRY
  } slot_state_e;

  typedef struct packed {
    logic        deploy;
    logic [7:0]  launch;
    logic [7:0]  ack;
    logic [15:0] frame_len;
    logic [7:0]  limit;
  } lnk_settings_t;

  // Bit-serial CRC-8 step, MSB first, straight from the generator polynomial.
  function automatic logic [7:0] crc8_step(logic [7:0] crc, logic [7:0] data);
    /*verilator no_inline_task*/  // a call, not a copy of the bit loop at every unrolled byte
    logic feedback;
    for (int bit_no = 7; bit_no >= 0; bit_no--) begin
      feedback = crc[7] ^ data[bit_no];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ LinkCrcPoly;
    end
    return crc;
  endfunction

  function automatic int deploy_delay(logic deploy);  // D: element frame-start delay
    return deploy ? 5 : 0;
  endfunction
  function automatic int deploy_decision(logic deploy);  // DEC: result decided at ta + DEC
    return deploy ? 52 : 55;
  endfunction
  function automatic int deploy_ack_min(logic deploy);
    return deploy ? 10 : 5;
  endfunction

  function automatic logic [7:0] routing_byte(logic deploy, logic [3:0] dest, logic prio);
    if (deploy) return {dest[1:0], prio, 1'b0, dest[3:2], prio, 1'b1};
    return {4'h0, dest[1:0], prio, 1'b1};
  endfunction

  function automatic logic [7:0] tag_byte(logic prio, logic [3:0] src);
    return {2'b00, src, prio, 1'b1};
  endfunction

  // the retry limit takes no part in the check
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit settings_valid(lnk_settings_t s);
    // verilator lint_on UNUSEDSIGNAL
    int delay = deploy_delay(s.deploy);
    if (int'(s.launch) < delay + 1) return 0;
    if (int'(s.launch) + CellFullLen > int'(s.frame_len) + delay) return 0;
    if (int'(s.ack) < deploy_ack_min(s.deploy) || int'(s.ack) > AckMax) return 0;
    return 1;
  endfunction

  // CRC over the tag and the 52 data bytes: the byte the cell carries at index 56.
  function automatic logic [7:0] cell_crc(logic [7:0] tag, logic [7:0] data[DataBytes]);
    /*verilator no_inline_task*/  // a call, not a copy of the bit loop at every unrolled byte
    logic [7:0] crc = crc8_step(LinkCrcInit, tag);
    foreach (data[k]) crc = crc8_step(crc, data[k]);
    return crc ^ LinkCrcXorOut;
  endfunction

  // verilator lint_off DECLFILENAME
  class lnk_tx_model;
    // verilator lint_on DECLFILENAME
    // the bench reads these through a handle, which the unused-signal check does not follow
    // verilator lint_off UNUSEDSIGNAL
    // registered state after the last edge
    logic [7:0] data;
    bit act;
    int idx;
    slot_state_e st;
    int settle, rem, cutmax, dec, ackp, lcnt;
    bit limited, trig, ackv;
    logic [7:0] tag, crc;
    // outputs after the last edge
    bit rd_en, launch_out, delivered, retry_out, dropped, cut_out, cfg_err;
    int rd_idx;
    // inputs of the previous edge and the settings pipeline
    bit prev_valid, prev_prio, prev_ack, prev_new;
    logic [3:0] prev_dest, prev_src;
    logic [7:0] prev_data;
    lnk_settings_t set_hist[3];  // settings(t-1), (t-2), (t-3)
    bit rst_hist[3];  // rst_n(t-1), (t-2), (t-3)
    // how often the rarer conditions of the cycle model were met (a measure of the stimulus)
    int n_cut_relaunch = 0, n_cut_drop = 0, n_tail_block = 0, n_settle_block = 0;
    int n_invalid_block = 0, n_replace = 0, n_retry_settle_block = 0;
    // verilator lint_on UNUSEDSIGNAL

    function new();
      reset_state();
    endfunction

    function void reset_state();
      data = 8'h00;
      act = 0;
      idx = 0;
      st = ST_IDLE;
      settle = 0;
      rem = 0;
      cutmax = 0;
      dec = 0;
      ackp = 0;
      lcnt = 0;
      limited = 0;
      trig = 0;
      ackv = 0;
      tag = 8'h00;
      crc = 8'h00;
      rd_en = 0;
      rd_idx = 0;
      launch_out = 0;
      delivered = 0;
      retry_out = 0;
      dropped = 0;
      cut_out = 0;
      cfg_err = 0;
    endfunction

    // One rising edge t: rst_n(t), frame_start(t), settings(t), offer(t), cell_data(t),
    // ack_to_input(t), and cell_new(t) of the offer (0 for a user that never replaces). Uses
    // the values of t-1 and t-3 kept from earlier calls.
    function void step(bit rst_n, bit fs, lnk_settings_t set_now, bit cell_valid, logic [3:0] dest,
                       bit prio, logic [3:0] src, logic [7:0] cell_data, bit ack_in,
                       bit cell_new = 1'b0);
      lnk_settings_t s;
      bit absent, absent_next, launch_pt, cut, decide, fail, drop, retry, slot, tail, launch;
      int delay, next_idx;
      slot_state_e old_st;
      bit sample;
      if (!rst_n) begin
        reset_state();
      end else begin
        s = set_hist[2];
        absent = !rst_hist[0] || !rst_hist[1] || !rst_hist[2];
        if (absent) s.launch = 8'd0;
        launch_pt = fs ? (s.launch <= 1) : trig;
        cut = fs && act && st == ST_PEND && idx <= cutmax;
        decide = act && st == ST_PEND && idx == dec && !cut;
        fail = cut || (decide && !ackv);
        drop = fail && limited && rem == 0;
        retry = fail && !drop;
        // after any result the slot waits for the user's next offer edge, except for the
        // resend at a cut LAUNCH 1 load edge
        slot = (st != ST_PEND && settle == 0) || (cut && !drop);
        tail = act && idx < CrcIndex && !cut;
        launch = launch_pt && prev_valid && !absent && settings_valid(s) && slot && !tail;
        if (launch && cut) n_cut_relaunch++;
        if (cut && drop) n_cut_drop++;
        if (launch_pt && prev_valid && !absent && settings_valid(s) && slot && tail) n_tail_block++;
        if (launch_pt && prev_valid && st == ST_IDLE && settle != 0) n_settle_block++;
        if (launch_pt && prev_valid && st == ST_RETRY && settle != 0) n_retry_settle_block++;
        if (launch && st == ST_RETRY && prev_new) n_replace++;
        if (launch_pt && prev_valid && !absent && !settings_valid(s)) n_invalid_block++;

        // launch point countdown (LAUNCH = 0 counts as 1)
        if (fs) begin
          trig = (s.launch == 8'd2);
          lcnt = (s.launch > 1 ? int'(s.launch) : 1) - 1;
        end else begin
          trig = (lcnt == 2);
          lcnt = lcnt > 0 ? lcnt - 1 : 0;
        end

        // results and the slot; every condition below reads the state of the last edge
        old_st = st;
        sample = act && st == ST_PEND && idx == ackp && !launch;
        delivered = decide && ackv;
        retry_out = retry;
        dropped = drop;
        cut_out = cut;
        launch_out = launch;
        if ((decide && ackv) || drop) st = ST_IDLE;
        if ((decide && ackv) || drop || (retry && !launch)) settle = SettleEdges;
        else settle = settle > 0 ? settle - 1 : 0;
        if (retry) begin
          st = ST_RETRY;
          if (limited) rem = rem - 1;
        end
        if (launch) begin
          // a first launch: from an empty slot, or a replacement of the retried cell
          if (old_st == ST_IDLE || (old_st == ST_RETRY && prev_new)) begin
            rem = int'(s.limit);
            limited = (s.limit != 8'd0);
          end
          st = ST_PEND;
          delay = deploy_delay(s.deploy);
          cutmax = 55 - delay;
          dec = deploy_decision(s.deploy);
          ackp = int'(s.ack) + 1;
        end

        // link byte
        if (sample) ackv = prev_ack;
        if (launch) begin
          data = routing_byte(s.deploy, prev_dest, prev_prio);
          act  = 1;
          idx  = 0;
          tag  = tag_byte(prev_prio, prev_src);
          ackv = 0;
        end else if (cut || !act || idx == CrcIndex) begin
          data = 8'h00;
          act  = 0;
        end else begin
          next_idx = idx + 1;
          if (next_idx == 3) begin
            data = tag;
            crc  = crc8_step(LinkCrcInit, tag);
          end else if (next_idx >= 4 && next_idx <= 55) begin
            data = prev_data;
            crc  = crc8_step(crc, prev_data);
          end else if (next_idx == CrcIndex) begin
            data = crc;
          end else begin
            data = 8'h00;
          end
          idx = next_idx;
        end
        rd_en = act && idx <= LastRequest;
        rd_idx = rd_en ? idx : 0;

        // lnk_tx_cfg_err(t+1): settings(t-2) invalid, 0 while they are absent
        absent_next = !rst_hist[0] || !rst_hist[1];
        cfg_err = !absent_next && !settings_valid(set_hist[1]);
      end
      // shift the histories
      set_hist[2] = set_hist[1];
      set_hist[1] = set_hist[0];
      set_hist[0] = set_now;
      rst_hist[2] = rst_hist[1];
      rst_hist[1] = rst_hist[0];
      rst_hist[0] = rst_n;
      prev_valid = cell_valid;
      prev_new = cell_new;
      prev_dest = dest;
      prev_prio = prio;
      prev_src = src;
      prev_data = cell_data;
      prev_ack = ack_in;
    endfunction
  endclass

endpackage
