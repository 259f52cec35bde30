// Synchronizer: STAGES flops in series on each bit, clocked and reset by the destination
// domain. Single bits and Gray codes only; the input comes straight from a source flop.
module ucs_lib_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);
  localparam integer CHAIN_W = (STAGES - 1) * WIDTH;

  // First stage: the only flops whose D input comes from another clock domain (the
  // crossing constraints and a CDC review find them by this name).
  reg  [       WIDTH-1:0] lib_sync_meta_q;
  // Later stages give the first one a period of resolution time each.
  reg  [     CHAIN_W-1:0] lib_sync_chain_q;
  wire [STAGES*WIDTH-1:0] lib_sync_pipe;

  // Fewer than two stages is no synchronizer: stop elaboration.
  if (STAGES < 2) begin : g_illegal_stages
    ucs_lib_sync_stages_must_be_at_least_two u_illegal ();
  end

  assign lib_sync_pipe = {lib_sync_chain_q, lib_sync_meta_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lib_sync_meta_q  <= {WIDTH{1'b0}};
      lib_sync_chain_q <= {CHAIN_W{1'b0}};
    end else begin
      lib_sync_meta_q  <= sync_in;
      lib_sync_chain_q <= lib_sync_pipe[CHAIN_W-1:0];
    end
  end

  assign sync_out = lib_sync_pipe[STAGES*WIDTH-1-:WIDTH];

endmodule
