// Bound checker of the input port controller's transmit side: every byte the transmitter
// takes comes from the word of its own cell (a shadow of the head word and the ring, fed by
// the grants, naming each cell by its slot and the pops of that slot), no read at a cut's
// result edge and none of the cut launch's ring after it, the offer holds while a cell is in
// flight, and cell_new only replaces a retried cell.
module ucs_ipc_tx_chk #(
    parameter int SLOT_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tx_rd_req,
    input logic              tx_rd_gnt,
    input logic [SLOT_W-1:0] tx_rd_slot_q,
    input logic [       3:0] tx_rd_word_q,
    input logic              tx_rq_vld_s1,
    input logic [       5:0] tx_rq_idx_s1,
    input logic              tx_in_flight_q,
    input logic [SLOT_W-1:0] tx_infl_slot_q,
    input logic              tx_result,
    input logic              tx_pop,
    input logic              tx_cut,
    input logic              tx_held_q,
    input logic              tx_off_vld_q,
    input logic              tx_off_prio_q,
    input logic [SLOT_W-1:0] tx_off_slot_q,
    input logic [       3:0] tx_off_dest_q,
    input logic              tx_off_new_q
);
  // History checks pause after a reset pulse that no edge sampled.
  logic ipc_tx_chk_history_ok;
  ucs_chk_pulse_guard u_tx_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(ipc_tx_chk_history_ok)
  );

  // Shadow of what the head word and the two ring entries hold: slot and word of the last
  // landing read (a read lands one edge after its grant)
  logic              ipc_tx_chk_land_q;
  logic [SLOT_W-1:0] ipc_tx_chk_land_slot_q;
  logic [       3:0] ipc_tx_chk_land_word_q;
  logic              ipc_tx_chk_head_ok_q;
  logic [SLOT_W-1:0] ipc_tx_chk_head_slot_q;
  logic [       1:0] ipc_tx_chk_ring_ok_q;
  logic [SLOT_W-1:0] ipc_tx_chk_ring_slot_q    [          2];
  logic [       3:0] ipc_tx_chk_ring_word_q    [          2];
  logic [       3:0] ipc_tx_chk_word;
  logic              ipc_tx_chk_entry;
  int                ipc_tx_chk_infl_pops;
  logic [      25:0] ipc_tx_chk_offer;
  // Which occupant of a slot a word came from: the pops of that slot before its read. A cell
  // stays in its slot until its pop, so the cell in flight is the occupant that the pops of
  // its slot name now.
  int                ipc_tx_chk_pops_q         [1 << SLOT_W];
  int                ipc_tx_chk_land_pops_q;
  int                ipc_tx_chk_head_pops_q;
  int                ipc_tx_chk_ring_pops_q    [          2];
  // From a cut's result edge to the next ring read, which must be word 1 of a new launch
  logic              ipc_tx_chk_ring_stopped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ipc_tx_chk_land_q         <= 1'b0;
      ipc_tx_chk_head_ok_q      <= 1'b0;
      ipc_tx_chk_ring_ok_q      <= 2'b00;
      ipc_tx_chk_ring_stopped_q <= 1'b0;
      foreach (ipc_tx_chk_pops_q[k]) ipc_tx_chk_pops_q[k] <= 0;
    end else begin
      ipc_tx_chk_land_q      <= tx_rd_req && tx_rd_gnt;
      ipc_tx_chk_land_slot_q <= tx_rd_slot_q;
      ipc_tx_chk_land_word_q <= tx_rd_word_q;
      ipc_tx_chk_land_pops_q <= ipc_tx_chk_pops_q[tx_rd_slot_q];
      if (tx_pop) ipc_tx_chk_pops_q[tx_infl_slot_q] <= ipc_tx_chk_pops_q[tx_infl_slot_q] + 1;
      if (ipc_tx_chk_land_q) begin
        if (ipc_tx_chk_land_word_q == 4'd0) begin
          ipc_tx_chk_head_ok_q   <= 1'b1;
          ipc_tx_chk_head_slot_q <= ipc_tx_chk_land_slot_q;
          ipc_tx_chk_head_pops_q <= ipc_tx_chk_land_pops_q;
        end else begin
          ipc_tx_chk_ring_ok_q[ipc_tx_chk_land_word_q[0]]   <= 1'b1;
          ipc_tx_chk_ring_slot_q[ipc_tx_chk_land_word_q[0]] <= ipc_tx_chk_land_slot_q;
          ipc_tx_chk_ring_word_q[ipc_tx_chk_land_word_q[0]] <= ipc_tx_chk_land_word_q;
          ipc_tx_chk_ring_pops_q[ipc_tx_chk_land_word_q[0]] <= ipc_tx_chk_land_pops_q;
        end
      end
      if (tx_cut) ipc_tx_chk_ring_stopped_q <= 1'b1;
      else if (tx_rd_req && tx_rd_gnt && (tx_rd_word_q != 4'd0)) ipc_tx_chk_ring_stopped_q <= 1'b0;
    end
  end

  assign ipc_tx_chk_word = tx_rq_idx_s1[5:2];
  assign ipc_tx_chk_entry = ipc_tx_chk_word[0];
  assign ipc_tx_chk_infl_pops = ipc_tx_chk_pops_q[tx_infl_slot_q];
  assign ipc_tx_chk_offer = {
    {(19 - SLOT_W) {1'b0}}, tx_off_vld_q, tx_off_prio_q, tx_off_slot_q, tx_off_dest_q, tx_off_new_q
  };

  default clocking ipc_tx_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !ipc_tx_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  a_tx_head_byte_own_cell :
  assert property ((tx_rq_vld_s1 && (ipc_tx_chk_word == 4'd0)) |->
                   (ipc_tx_chk_head_ok_q && (ipc_tx_chk_head_slot_q == tx_infl_slot_q) &&
                    (ipc_tx_chk_head_pops_q == ipc_tx_chk_infl_pops)))
  else $error("ipc: header byte from a head word of another cell");

  a_tx_ring_byte_own_word :
  assert property ((tx_rq_vld_s1 && (ipc_tx_chk_word != 4'd0)) |->
                   (ipc_tx_chk_ring_ok_q[ipc_tx_chk_entry] &&
                    (ipc_tx_chk_ring_slot_q[ipc_tx_chk_entry] == tx_infl_slot_q) &&
                    (ipc_tx_chk_ring_word_q[ipc_tx_chk_entry] == ipc_tx_chk_word) &&
                    (ipc_tx_chk_ring_pops_q[ipc_tx_chk_entry] == ipc_tx_chk_infl_pops)))
  else $error("ipc: byte %0d taken from a ring entry that does not hold its word", tx_rq_idx_s1);

  // At a cut's result edge the pending read is withdrawn, the port left to the writer or APB
  a_tx_cut_no_read :
  assert property (tx_cut |-> !(tx_rd_req && tx_rd_gnt))
  else $error("ipc: queue RAM read at the result edge of a cut launch");

  // After a cut the ring reads nothing more of the cut launch: its next ring read is word 1
  a_tx_cut_ring_stops :
  assert property ((ipc_tx_chk_ring_stopped_q && !tx_cut && tx_rd_req && tx_rd_gnt &&
                    (tx_rd_word_q != 4'd0)) |-> (tx_rd_word_q == 4'd1))
  else $error("ipc: ring word %0d of a cut launch read after its cut", tx_rd_word_q);

  a_tx_offer_held_in_flight :
  assert property ((tx_in_flight_q && !tx_result) |=> $stable(ipc_tx_chk_offer))
  else $error("ipc: offer changed while its cell was in flight");

  a_tx_new_only_over_retry :
  assert property ((tx_off_vld_q && tx_off_new_q && !tx_in_flight_q) |-> tx_held_q)
  else $error("ipc: cell_new offered while the transmitter holds no retried cell");

  c_tx_replacement :
  cover property (tx_off_vld_q && tx_off_new_q && !tx_in_flight_q);
  c_tx_read_waits :
  cover property (tx_rd_req && !tx_rd_gnt);
endmodule
