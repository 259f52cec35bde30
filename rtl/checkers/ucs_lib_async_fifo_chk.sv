// Bound checker of the asynchronous FIFO: the user never writes when full, never reads when
// empty and never resets one side alone; the Gray pointers move one bit per edge of their
// own clock; the FIFO never holds more than DEPTH words nor fewer than none. A reset pulse
// between two edges clears a pointer unseen by its clock: its step check skips the next edge.
`ifndef UCS_LIB_ASYNC_FIFO_CHK_SV
`define UCS_LIB_ASYNC_FIFO_CHK_SV
module ucs_lib_async_fifo_chk #(
    parameter int DEPTH = 8,
    parameter int PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic             wr_full,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic             rd_empty,
    input logic [PTR_W-1:0] lib_fifo_wr_bin_q,
    input logic [PTR_W-1:0] lib_fifo_wr_gray_q,
    input logic [PTR_W-1:0] lib_fifo_rd_bin_q,
    input logic [PTR_W-1:0] lib_fifo_rd_gray_q
);
  localparam logic [PTR_W-1:0] LIB_FIFO_CHK_DEPTH = PTR_W'(DEPTH);

  logic [PTR_W-1:0] lib_fifo_chk_words;
  logic             lib_fifo_chk_armed;  // both resets seen released together once
  logic             lib_fifo_chk_any_low;  // a reset low since both were last high
  logic             lib_fifo_chk_joint;  // both resets low at the same time since then

  // A Gray step looks one edge back.
  localparam int LibFifoHistoryDepth = 1;
  logic lib_fifo_chk_wr_history_ok;
  logic lib_fifo_chk_rd_history_ok;
  ucs_chk_pulse_guard #(
      .HISTORY_DEPTH(LibFifoHistoryDepth)
  ) u_wr_pulse_guard (
      .clk           (wr_clk),
      .rst_n         (wr_rst_n),
      .chk_history_ok(lib_fifo_chk_wr_history_ok)
  );
  ucs_chk_pulse_guard #(
      .HISTORY_DEPTH(LibFifoHistoryDepth)
  ) u_rd_pulse_guard (
      .clk           (rd_clk),
      .rst_n         (rd_rst_n),
      .chk_history_ok(lib_fifo_chk_rd_history_ok)
  );
  wire lib_fifo_chk_wr_step_off = !wr_rst_n || !lib_fifo_chk_wr_history_ok;
  wire lib_fifo_chk_rd_step_off = !rd_rst_n || !lib_fifo_chk_rd_history_ok;

  // Words held, modulo 2 * DEPTH: a reader past the writer shows as more than DEPTH.
  assign lib_fifo_chk_words = lib_fifo_wr_bin_q - lib_fifo_rd_bin_q;

  initial begin
    lib_fifo_chk_armed   = 1'b0;
    lib_fifo_chk_any_low = 1'b0;
    lib_fifo_chk_joint   = 1'b0;
  end

  // Reset history, on every change of either reset: a release of both must follow a time at
  // which both were low. Power-up is not judged (the check arms once both are seen high).
  always @(wr_rst_n or rd_rst_n) begin
    if (!$isunknown({wr_rst_n, rd_rst_n})) begin
      if (!wr_rst_n && !rd_rst_n) lib_fifo_chk_joint = 1'b1;
      if (!wr_rst_n || !rd_rst_n) lib_fifo_chk_any_low = 1'b1;
      if (wr_rst_n && rd_rst_n) begin
        if (lib_fifo_chk_armed && lib_fifo_chk_any_low) begin
          a_fifo_joint_reset :
          assert (lib_fifo_chk_joint)
          else $error("FIFO: one side was reset while the other was not");
        end
        lib_fifo_chk_armed   = 1'b1;
        lib_fifo_chk_any_low = 1'b0;
        lib_fifo_chk_joint   = 1'b0;
      end
    end
  end

  // Assertions sample the asynchronous resets at the clocks only to switch themselves off.
  // verilator lint_off SYNCASYNCNET

  // User: the cell drops these, but relying on that loses a word or hides a bug upstream.
  a_fifo_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !(wr_en && wr_full))
  else $error("FIFO: write while full, word dropped");

  a_fifo_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !(rd_en && rd_empty))
  else $error("FIFO: read while empty");

  // Design: each Gray pointer is its binary pointer's code and moves one bit per own edge.
  a_fifo_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      lib_fifo_wr_gray_q == (lib_fifo_wr_bin_q ^ (lib_fifo_wr_bin_q >> 1)))
  else
    $error(
        "FIFO: write Gray pointer %h is not the code of %h", lib_fifo_wr_gray_q, lib_fifo_wr_bin_q
    );

  a_fifo_rd_gray_code :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      lib_fifo_rd_gray_q == (lib_fifo_rd_bin_q ^ (lib_fifo_rd_bin_q >> 1)))
  else
    $error(
        "FIFO: read Gray pointer %h is not the code of %h", lib_fifo_rd_gray_q, lib_fifo_rd_bin_q
    );

  a_fifo_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (lib_fifo_chk_wr_step_off) $countones(
      lib_fifo_wr_gray_q ^ $past(lib_fifo_wr_gray_q)
  ) <= 1)
  else $error("FIFO: write Gray pointer changed in more than one bit");

  a_fifo_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (lib_fifo_chk_rd_step_off) $countones(
      lib_fifo_rd_gray_q ^ $past(lib_fifo_rd_gray_q)
  ) <= 1)
  else $error("FIFO: read Gray pointer changed in more than one bit");

  // Design: never more than DEPTH words, never a read past the writer, at either clock.
  a_fifo_words_wr :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
      lib_fifo_chk_words <= LIB_FIFO_CHK_DEPTH)
  else
    $error(
        "FIFO: %0d words held, more than %0d or a read past the writer", lib_fifo_chk_words, DEPTH
    );

  a_fifo_words_rd :
  assert property (@(posedge rd_clk) disable iff (!wr_rst_n || !rd_rst_n)
      lib_fifo_chk_words <= LIB_FIFO_CHK_DEPTH)
  else
    $error(
        "FIFO: %0d words held, more than %0d or a read past the writer", lib_fifo_chk_words, DEPTH
    );

  // Design: the flags are conservative.
  a_fifo_not_full_has_room :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
      !wr_full |-> lib_fifo_chk_words < LIB_FIFO_CHK_DEPTH)
  else $error("FIFO: not full with %0d words", lib_fifo_chk_words);

  a_fifo_not_empty_has_word :
  assert property (@(posedge rd_clk) disable iff (!wr_rst_n || !rd_rst_n)
      !rd_empty |-> lib_fifo_chk_words != '0)
  else $error("FIFO: not empty with no word");

  // verilator lint_on SYNCASYNCNET
endmodule
`endif
