// Bound checker of the input port controller's queues: fills within their slots and equal to
// the pointer distance, no pop of an empty queue and no commit to a full one, one user of
// the queue RAM port per edge, writes at least four edges apart, link reads at least two
// apart, the writer and the link reader on at most 3 of any 4 edges, and the APB window
// served within three edges.
module ucs_ipc_queue_chk #(
    parameter int HI_SLOTS = 8,
    parameter int LO_SLOTS = 8,
    parameter int SLOT_W   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              que_wr_vld,
    input logic              que_tx_gnt,
    input logic              que_apb_req,
    input logic              que_apb_gnt,
    input logic              que_commit_hi,
    input logic              que_commit_lo,
    input logic              que_pop_hi,
    input logic              que_pop_lo,
    input logic [SLOT_W-1:0] que_head_hi_q,
    input logic [SLOT_W-1:0] que_tail_hi_q,
    input logic [       7:0] que_fill_hi_q,
    input logic [SLOT_W-1:0] que_head_lo_q,
    input logic [SLOT_W-1:0] que_tail_lo_q,
    input logic [       7:0] que_fill_lo_q
);
  // History checks pause after a reset pulse that no edge sampled.
  logic ipc_que_chk_history_ok;
  ucs_chk_pulse_guard u_que_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(ipc_que_chk_history_ok)
  );

  // The pointers and fills as integers, for the range and distance checks
  int fill_hi;
  int fill_lo;
  int head_hi;
  int tail_hi;
  int head_lo;
  int tail_lo;
  assign fill_hi = int'(que_fill_hi_q);
  assign fill_lo = int'(que_fill_lo_q);
  assign head_hi = int'(que_head_hi_q);
  assign tail_hi = int'(que_tail_hi_q);
  assign head_lo = int'(que_head_lo_q);
  assign tail_lo = int'(que_tail_lo_q);

  // Pointer distance of a queue, its fill modulo its slots
  function automatic int que_dist(input int head, input int tail, input int first, input int n);
    return ((tail - first) - (head - first) + n) % n;
  endfunction

  // The writer or the link reader on the port at each of the last three edges
  logic       ipc_que_chk_busy;
  logic [2:0] ipc_que_chk_busy_q;
  assign ipc_que_chk_busy = que_wr_vld || que_tx_gnt;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ipc_que_chk_busy_q <= 3'b000;
    else ipc_que_chk_busy_q <= {ipc_que_chk_busy_q[1:0], ipc_que_chk_busy};
  end

  default clocking ipc_que_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !ipc_que_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  a_que_fill_range :
  assert property ((fill_hi <= HI_SLOTS) && (fill_lo <= LO_SLOTS))
  else $error("ipc: queue fill beyond its slots");

  a_que_ptr_range :
  assert property ((head_hi < HI_SLOTS) && (tail_hi < HI_SLOTS) &&
                   (head_lo >= HI_SLOTS) && (head_lo < HI_SLOTS + LO_SLOTS) &&
                   (tail_lo >= HI_SLOTS) && (tail_lo < HI_SLOTS + LO_SLOTS))
  else $error("ipc: queue pointer outside its slot range");

  a_que_fill_hi_ptrs :
  assert property ((fill_hi % HI_SLOTS) == que_dist(head_hi, tail_hi, 0, HI_SLOTS))
  else $error("ipc: high queue fill disagrees with its pointers");

  a_que_fill_lo_ptrs :
  assert property ((fill_lo % LO_SLOTS) == que_dist(head_lo, tail_lo, HI_SLOTS, LO_SLOTS))
  else $error("ipc: low queue fill disagrees with its pointers");

  a_que_no_pop_empty :
  assert property (!(que_pop_hi && (fill_hi == 0)) && !(que_pop_lo && (fill_lo == 0)))
  else $error("ipc: pop of an empty queue");

  a_que_no_commit_full :
  assert property (!(que_commit_hi && (fill_hi == HI_SLOTS)) &&
                   !(que_commit_lo && (fill_lo == LO_SLOTS)))
  else $error("ipc: commit to a full queue");

  a_que_one_user :
  assert property ($onehot0({que_wr_vld, que_tx_gnt, que_apb_gnt}))
  else $error("ipc: two users of the queue RAM port at one edge");

  a_que_write_spacing :
  assert property (que_wr_vld |=> !que_wr_vld [* 3])
  else $error("ipc: queue RAM writes closer than four edges");

  a_que_read_spacing :
  assert property (que_tx_gnt |=> !que_tx_gnt)
  else $error("ipc: link reads of the queue RAM at two consecutive edges");

  a_que_port_three_of_four :
  assert property (!(ipc_que_chk_busy && (ipc_que_chk_busy_q == 3'b111)))
  else $error("ipc: writer and link reader on the queue RAM port at four consecutive edges");

  a_que_apb_served :
  assert property (que_apb_req |-> ##[0:3] que_apb_gnt)
  else $error("ipc: APB window on the queue RAM waited more than three edges");

  c_que_hi_full :
  cover property (fill_hi == HI_SLOTS);
  c_que_lo_full :
  cover property (fill_lo == LO_SLOTS);
  c_que_commit_and_pop :
  cover property ((que_commit_hi && que_pop_hi) || (que_commit_lo && que_pop_lo));
  c_que_apb_waits :
  cover property (que_apb_req && !que_apb_gnt);
endmodule
