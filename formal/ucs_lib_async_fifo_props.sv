// Formal harness of the asynchronous FIFO: two free clocks, free enables and data, both resets
// asserted together and released in any order at edges of their own clocks. Monitor logic
// counts accepted words on each side and follows one freely chosen word through the FIFO; the
// properties are one-expression assertions on it (library cells specification, section 3).
module ucs_lib_async_fifo_props #(
    parameter integer WIDTH       = 2,
    parameter integer DEPTH       = 4,
    parameter integer SYNC_STAGES = 2
) (
    input wire             wr_clk,
    input wire             rd_clk,
    input wire             rst_req,
    input wire             wr_release,
    input wire             rd_release,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_en,
    // Chooses, at an accepted write, the word whose way through the FIFO is followed.
    input wire             track_pick
);
  localparam integer FV_ADDR_W = $clog2(DEPTH);
  localparam integer FV_PTR_W = FV_ADDR_W + 1;
  // Word counters count modulo four times DEPTH: wide enough that an overflow or an
  // underflow shows as a count outside [0, DEPTH] before it can wrap back into it.
  localparam integer FV_CNT_W = FV_PTR_W + 1;
  localparam [FV_CNT_W-1:0] FV_DEPTH = FV_CNT_W'(DEPTH);

  reg              wr_rst_n;
  reg              rd_rst_n;
  wire             wr_full;
  wire [WIDTH-1:0] rd_data;
  wire             rd_empty;

  ucs_lib_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_data),
      .rd_empty(rd_empty)
  );

  // ------------------------------------------------------------------------------------------
  // Environment: the integrator's reset synchronizers. rst_req asserts both resets together,
  // asynchronously (section 3, "Reset": one side reset alone is not supported); each side is
  // released at an edge of its own clock of the solver's choosing, in any order. Both start
  // in reset; the rest of the state starts arbitrary.
  initial wr_rst_n = 1'b0;
  initial rd_rst_n = 1'b0;
  always @(posedge wr_clk or posedge rst_req)
    if (rst_req) wr_rst_n <= 1'b0;
    else if (wr_release) wr_rst_n <= 1'b1;
  always @(posedge rd_clk or posedge rst_req)
    if (rst_req) rd_rst_n <= 1'b0;
    else if (rd_release) rd_rst_n <= 1'b1;

  // ------------------------------------------------------------------------------------------
  // Monitor: accepted words per side, the cycle model's "wr_write" and "rd_read".
  wire                wr_accept = wr_en && !wr_full;
  wire                rd_accept = rd_en && !rd_empty;
  reg  [FV_CNT_W-1:0] fv_wr_cnt_q;
  reg  [FV_CNT_W-1:0] fv_rd_cnt_q;
  always @(posedge wr_clk or negedge wr_rst_n)
    if (!wr_rst_n) fv_wr_cnt_q <= {FV_CNT_W{1'b0}};
    else fv_wr_cnt_q <= fv_wr_cnt_q + {{(FV_CNT_W - 1) {1'b0}}, wr_accept};
  always @(posedge rd_clk or negedge rd_rst_n)
    if (!rd_rst_n) fv_rd_cnt_q <= {FV_CNT_W{1'b0}};
    else fv_rd_cnt_q <= fv_rd_cnt_q + {{(FV_CNT_W - 1) {1'b0}}, rd_accept};
  // Words held: written and not yet read.
  wire [FV_CNT_W-1:0] fv_held = fv_wr_cnt_q - fv_rd_cnt_q;

  // The tracked word: its value and its number among the words written since reset.
  reg                 fv_trk_valid_q;
  reg  [   WIDTH-1:0] fv_trk_data_q;
  reg  [FV_CNT_W-1:0] fv_trk_pos_q;
  always @(posedge wr_clk or negedge wr_rst_n)
    if (!wr_rst_n) fv_trk_valid_q <= 1'b0;
    else if (wr_accept && track_pick && !fv_trk_valid_q) fv_trk_valid_q <= 1'b1;
  always @(posedge wr_clk)
    if (wr_accept && track_pick && !fv_trk_valid_q) begin
      fv_trk_data_q <= wr_data;
      fv_trk_pos_q  <= fv_wr_cnt_q;
    end

  // The read that takes the tracked word must deliver its value; sticky error flag.
  reg fv_trk_done_q;
  reg fv_order_err_q;
  wire fv_trk_read = rd_accept && fv_trk_valid_q && !fv_trk_done_q && (fv_rd_cnt_q == fv_trk_pos_q);
  always @(posedge rd_clk or negedge rd_rst_n)
    if (!rd_rst_n) begin
      fv_trk_done_q  <= 1'b0;
      fv_order_err_q <= 1'b0;
    end else if (fv_trk_read) begin
      fv_trk_done_q  <= 1'b1;
      fv_order_err_q <= fv_order_err_q || (rd_data != fv_trk_data_q);
    end

  // Gray codes before the last edge of their own clock.
  reg [FV_PTR_W-1:0] fv_wr_gray_last_q;
  reg [FV_PTR_W-1:0] fv_rd_gray_last_q;
  always @(posedge wr_clk or negedge wr_rst_n)
    if (!wr_rst_n) fv_wr_gray_last_q <= {FV_PTR_W{1'b0}};
    else fv_wr_gray_last_q <= dut.lib_fifo_wr_gray_q;
  always @(posedge rd_clk or negedge rd_rst_n)
    if (!rd_rst_n) fv_rd_gray_last_q <= {FV_PTR_W{1'b0}};
    else fv_rd_gray_last_q <= dut.lib_fifo_rd_gray_q;

  wire [FV_PTR_W-1:0] fv_wr_gray_step = dut.lib_fifo_wr_gray_q ^ fv_wr_gray_last_q;
  wire [FV_PTR_W-1:0] fv_rd_gray_step = dut.lib_fifo_rd_gray_q ^ fv_rd_gray_last_q;
  wire [FV_PTR_W-1:0] fv_ptr_diff = dut.lib_fifo_wr_bin_q - dut.lib_fifo_rd_bin_q;

  // ------------------------------------------------------------------------------------------
  // Properties, checked at every step of the solver.
  always @* begin
    // No overflow, no underflow: never more than DEPTH words, never a read beyond the writes.
    assert (fv_held <= FV_DEPTH);
    // The flags are conservative: full low means room, empty low means a word.
    assert (wr_full || (fv_held < FV_DEPTH));
    assert (rd_empty || (fv_held != {FV_CNT_W{1'b0}}));
    // Words come out in the order written, each exactly once.
    assert (!fv_order_err_q);
    // Gray pointers change in at most one bit per edge of their own clock.
    assert ((fv_wr_gray_step & (fv_wr_gray_step - 1'b1)) == {FV_PTR_W{1'b0}});
    assert ((fv_rd_gray_step & (fv_rd_gray_step - 1'b1)) == {FV_PTR_W{1'b0}});
    // The pointers agree with the words held, and each Gray code is its pointer's.
    assert (fv_ptr_diff == fv_held[FV_PTR_W-1:0]);
    assert (dut.lib_fifo_wr_gray_q == (dut.lib_fifo_wr_bin_q ^ (dut.lib_fifo_wr_bin_q >> 1)));
    assert (dut.lib_fifo_rd_gray_q == (dut.lib_fifo_rd_bin_q ^ (dut.lib_fifo_rd_bin_q >> 1)));
  end

  // ------------------------------------------------------------------------------------------
  // Reachability: full, empty after full, a pointer wrap on each side, the tracked word read,
  // a writer filling the FIFO while the reader is still in reset.
  reg fv_was_full_q;
  always @(posedge rd_clk or negedge rd_rst_n)
    if (!rd_rst_n) fv_was_full_q <= 1'b0;
    else if (fv_held == FV_DEPTH) fv_was_full_q <= 1'b1;
  reg fv_wr_wrapped_q;
  reg fv_rd_wrapped_q;
  always @(posedge wr_clk or negedge wr_rst_n)
    if (!wr_rst_n) fv_wr_wrapped_q <= 1'b0;
    else if (wr_accept && (&dut.lib_fifo_wr_bin_q)) fv_wr_wrapped_q <= 1'b1;
  always @(posedge rd_clk or negedge rd_rst_n)
    if (!rd_rst_n) fv_rd_wrapped_q <= 1'b0;
    else if (rd_accept && (&dut.lib_fifo_rd_bin_q)) fv_rd_wrapped_q <= 1'b1;

  always @* begin
    cover (wr_full && wr_rst_n && rd_rst_n);
    cover (fv_was_full_q && rd_empty && (fv_held == {FV_CNT_W{1'b0}}) && rd_rst_n && wr_rst_n);
    cover (fv_wr_wrapped_q && fv_rd_wrapped_q && rd_empty);
    cover (fv_trk_done_q);
    cover (wr_full && !rd_rst_n);
  end

endmodule
