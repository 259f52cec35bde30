// Asynchronous FIFO: flop storage written by wr_clk, Gray pointers crossing through
// ucs_lib_sync, full and empty registered in their own domains, first-word fall-through
// read with a registered output. DEPTH is a power of two; the FIFO holds exactly DEPTH words.
module ucs_lib_async_fifo #(
    parameter integer WIDTH       = 9,
    parameter integer DEPTH       = 8,
    parameter integer SYNC_STAGES = 2
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty
);
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] LIB_FIFO_PTR_ONE = 1;
  // A pointer DEPTH ahead of another has the same Gray code with its two top bits inverted.
  localparam [PTR_W-1:0] LIB_FIFO_FULL_MASK = 3 << (PTR_W - 2);

  // Illegal geometry stops elaboration: Gray pointers need a power-of-two depth.
  if ((DEPTH < 2) || ((1 << ADDR_W) != DEPTH)) begin : g_illegal_depth
    ucs_lib_async_fifo_depth_must_be_a_power_of_two_of_at_least_two u_illegal ();
  end

  // Write domain state; the storage is written here and read by the read domain.
  reg  [WIDTH-1:0] lib_fifo_mem_q            [0:DEPTH-1];
  reg  [PTR_W-1:0] lib_fifo_wr_bin_q;
  reg  [PTR_W-1:0] lib_fifo_wr_gray_q;
  reg              lib_fifo_wr_full_q;
  wire [PTR_W-1:0] lib_fifo_rd_gray_sync;
  wire             lib_fifo_wr_write;
  wire [PTR_W-1:0] lib_fifo_wr_bin_inc;
  wire [PTR_W-1:0] lib_fifo_wr_gray_inc;
  wire [PTR_W-1:0] lib_fifo_wr_full_gray;
  wire             lib_fifo_wr_full_if_write;
  wire             lib_fifo_wr_full_if_hold;
  wire             lib_fifo_wr_full_d;

  // Read domain state.
  reg  [PTR_W-1:0] lib_fifo_rd_bin_q;
  reg  [PTR_W-1:0] lib_fifo_rd_gray_q;
  reg              lib_fifo_rd_empty_q;
  reg  [WIDTH-1:0] lib_fifo_rd_data_q;
  wire [PTR_W-1:0] lib_fifo_wr_gray_sync;
  wire             lib_fifo_rd_read;
  wire [PTR_W-1:0] lib_fifo_rd_bin_inc;
  wire [PTR_W-1:0] lib_fifo_rd_gray_inc;
  wire             lib_fifo_rd_avail_if_read;
  wire             lib_fifo_rd_avail_if_hold;
  wire             lib_fifo_rd_avail_d;
  wire             lib_fifo_rd_load;
  wire [WIDTH-1:0] lib_fifo_rd_word_next;
  wire [WIDTH-1:0] lib_fifo_rd_word_head;

  // ------------------------------------------------------------------ write domain
  // A write while full is dropped, so no input sequence can overrun the reader.
  assign lib_fifo_wr_write = wr_en & ~lib_fifo_wr_full_q;

  assign lib_fifo_wr_bin_inc = lib_fifo_wr_bin_q + LIB_FIFO_PTR_ONE;
  assign lib_fifo_wr_gray_inc = lib_fifo_wr_bin_inc ^ (lib_fifo_wr_bin_inc >> 1);
  assign lib_fifo_wr_full_gray = lib_fifo_rd_gray_sync ^ LIB_FIFO_FULL_MASK;

  // Both outcomes are compared from flops; the late enable only selects between them.
  assign lib_fifo_wr_full_if_write = (lib_fifo_wr_gray_inc == lib_fifo_wr_full_gray);
  assign lib_fifo_wr_full_if_hold = (lib_fifo_wr_gray_q == lib_fifo_wr_full_gray);
  assign lib_fifo_wr_full_d = lib_fifo_wr_write ? lib_fifo_wr_full_if_write :
      lib_fifo_wr_full_if_hold;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      lib_fifo_wr_bin_q  <= {PTR_W{1'b0}};
      lib_fifo_wr_gray_q <= {PTR_W{1'b0}};
      lib_fifo_wr_full_q <= 1'b0;
    end else begin
      if (lib_fifo_wr_write) begin
        lib_fifo_wr_bin_q  <= lib_fifo_wr_bin_inc;
        lib_fifo_wr_gray_q <= lib_fifo_wr_gray_inc;
      end
      lib_fifo_wr_full_q <= lib_fifo_wr_full_d;
    end
  end

  // Storage is pure data and is not reset.
  always @(posedge wr_clk) begin
    if (lib_fifo_wr_write) begin
      lib_fifo_mem_q[lib_fifo_wr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  // The read pointer, seen late in the write domain: full is only ever pessimistic.
  ucs_lib_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_rd_gray_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .sync_in (lib_fifo_rd_gray_q),
      .sync_out(lib_fifo_rd_gray_sync)
  );

  assign wr_full = lib_fifo_wr_full_q;

  // ------------------------------------------------------------------ read domain
  // A read while empty is ignored, so the reader never passes the writer.
  assign lib_fifo_rd_read = rd_en & ~lib_fifo_rd_empty_q;

  assign lib_fifo_rd_bin_inc = lib_fifo_rd_bin_q + LIB_FIFO_PTR_ONE;
  assign lib_fifo_rd_gray_inc = lib_fifo_rd_bin_inc ^ (lib_fifo_rd_bin_inc >> 1);

  // The word at the next head position is visible once the synchronized write pointer
  // has passed it; both cases come from flops and the late enable selects.
  assign lib_fifo_rd_avail_if_read = (lib_fifo_rd_gray_inc != lib_fifo_wr_gray_sync);
  assign lib_fifo_rd_avail_if_hold = (lib_fifo_rd_gray_q != lib_fifo_wr_gray_sync);
  assign lib_fifo_rd_avail_d = lib_fifo_rd_read ? lib_fifo_rd_avail_if_read :
      lib_fifo_rd_avail_if_hold;

  // Cross-domain read of the storage: only words the read side knows were written are
  // loaded, and the writer cannot reuse a slot until the read pointer has passed it, so
  // the word is stable while it is sampled.
  assign lib_fifo_rd_word_next = lib_fifo_mem_q[lib_fifo_rd_bin_inc[ADDR_W-1:0]];
  assign lib_fifo_rd_word_head = lib_fifo_mem_q[lib_fifo_rd_bin_q[ADDR_W-1:0]];
  assign lib_fifo_rd_load = lib_fifo_rd_read ? lib_fifo_rd_avail_if_read :
      (lib_fifo_rd_empty_q & lib_fifo_rd_avail_if_hold);

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      lib_fifo_rd_bin_q   <= {PTR_W{1'b0}};
      lib_fifo_rd_gray_q  <= {PTR_W{1'b0}};
      lib_fifo_rd_empty_q <= 1'b1;
    end else begin
      if (lib_fifo_rd_read) begin
        lib_fifo_rd_bin_q  <= lib_fifo_rd_bin_inc;
        lib_fifo_rd_gray_q <= lib_fifo_rd_gray_inc;
      end
      lib_fifo_rd_empty_q <= ~lib_fifo_rd_avail_d;
    end
  end

  // Output word is data: valid only while rd_empty is low, not reset.
  always @(posedge rd_clk) begin
    if (lib_fifo_rd_load) begin
      lib_fifo_rd_data_q <= lib_fifo_rd_read ? lib_fifo_rd_word_next : lib_fifo_rd_word_head;
    end
  end

  // The write pointer, seen late in the read domain: empty is only ever pessimistic.
  ucs_lib_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_wr_gray_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .sync_in (lib_fifo_wr_gray_q),
      .sync_out(lib_fifo_wr_gray_sync)
  );

  assign rd_data  = lib_fifo_rd_data_q;
  assign rd_empty = lib_fifo_rd_empty_q;

endmodule
