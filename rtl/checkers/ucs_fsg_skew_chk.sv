// Bound checker of the skew unit: one commit exactly seven cycles after every frame end and
// none otherwise, frames far enough apart for the pipeline, the snapshot stable in between,
// and the reduction against the checker's own earliest, latest and counts of the snapshot.
module ucs_fsg_skew_chk #(
    parameter int NUM_LINKS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tmr_meas_end_q,
    input logic [   NUM_LINKS-1:0] skw_snap_valid_q,
    input logic [NUM_LINKS*16-1:0] skw_snap_off_q,
    input logic [   NUM_LINKS-1:0] skw_snap_edge_q,
    input logic [             7:0] skw_snap_skew_tol_q,
    input logic                    skw_commit_q,
    input logic [            15:0] skw_early_q,
    input logic [            15:0] skw_late_q,
    input logic [            15:0] skw_skew_q,
    input logic [             5:0] skw_arrived_q,
    input logic [             5:0] skw_edges_q,
    input logic [            16:0] skw_thr_q
);
  `include "ucs_fsgen_defs.vh"

  logic [15:0] skw_chk_min;
  logic [15:0] skw_chk_max;
  logic [ 5:0] skw_chk_arrived;
  logic [ 5:0] skw_chk_edges;
  localparam logic [5:0] SKW_CHK_LINKS = 6'(NUM_LINKS);

  // Edges since reset, saturating, cleared asynchronously also by a pulse between edges:
  // the edge after a reset checks nothing that spans it, and the commit check looks seven
  // edges back, so it waits until that history is all from after the reset.
  logic [2:0] skw_chk_age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skw_chk_age_q <= '0;
    else if (skw_chk_age_q != 3'd7) skw_chk_age_q <= skw_chk_age_q + 3'd1;
  end

  // Plain loops over the snapshot, independent of the unit's tree.
  always_comb begin
    skw_chk_min = 16'hFFFF;
    skw_chk_max = 16'h0000;
    skw_chk_arrived = '0;
    skw_chk_edges = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (skw_snap_valid_q[link]) begin
        skw_chk_arrived++;
        if (skw_snap_off_q[16*link+:16] < skw_chk_min) skw_chk_min = skw_snap_off_q[16*link+:16];
        if (skw_snap_off_q[16*link+:16] > skw_chk_max) skw_chk_max = skw_snap_off_q[16*link+:16];
      end
      if (skw_snap_edge_q[link]) skw_chk_edges++;
    end
    if (skw_chk_arrived == '0) begin
      skw_chk_min = '0;
      skw_chk_max = '0;
    end
  end

  default clocking skw_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || skw_chk_age_q == '0);
  // verilator lint_on SYNCASYNCNET

  a_skw_commit_after_end :
  assert property (tmr_meas_end_q |-> ##(FSG_COMMIT_LATENCY-1) skw_commit_q)
  else $error("frame end not committed %0d cycles later", FSG_COMMIT_LATENCY - 1);

  a_skw_commit_needs_end :
  assert property (skw_chk_age_q == 3'd7 && skw_commit_q |-> $past(
      tmr_meas_end_q, FSG_COMMIT_LATENCY - 1
  ))
  else $error("commit without a frame end %0d cycles earlier", FSG_COMMIT_LATENCY - 1);

  // The pipeline holds one frame at a time: frame ends are at least a minimum frame apart.
  a_skw_frames_apart :
  assert property (tmr_meas_end_q |=> !tmr_meas_end_q [* (FSG_LEN_MIN - 1)])
  else $error("two frame ends closer than the minimum frame length");

  a_skw_snapshot_stable :
  assert property (!tmr_meas_end_q |=> $stable(
      {skw_snap_valid_q, skw_snap_off_q, skw_snap_edge_q, skw_snap_skew_tol_q}
  ))
  else $error("snapshot changed between frame ends");

  a_skw_earliest :
  assert property (skw_commit_q |-> skw_early_q == skw_chk_min)
  else $error("earliest arrival %0d, expected %0d", skw_early_q, skw_chk_min);

  a_skw_latest :
  assert property (skw_commit_q |-> skw_late_q == skw_chk_max)
  else $error("latest arrival %0d, expected %0d", skw_late_q, skw_chk_max);

  a_skw_skew :
  assert property (skw_commit_q |-> skw_skew_q == skw_chk_max - skw_chk_min)
  else $error("skew %0d, expected %0d", skw_skew_q, skw_chk_max - skw_chk_min);

  a_skw_counts :
  assert property (skw_commit_q |-> skw_arrived_q == skw_chk_arrived &&
                   skw_edges_q == skw_chk_edges && skw_arrived_q <= SKW_CHK_LINKS)
  else
    $error(
        "arrived %0d / edge %0d links, expected %0d / %0d",
        skw_arrived_q,
        skw_edges_q,
        skw_chk_arrived,
        skw_chk_edges
    );

  a_skw_threshold :
  assert property (skw_commit_q && skw_chk_arrived != '0 |->
                   skw_thr_q == {1'b0, skw_chk_min} + {9'h000, skw_snap_skew_tol_q})
  else $error("skew threshold %0d is not earliest + SKEW_TOL", skw_thr_q);

  c_skw_commit :
  cover property (skw_commit_q);
  c_skw_no_arrival :
  cover property (skw_commit_q && skw_chk_arrived == '0);
  c_skw_all_arrived :
  cover property (skw_commit_q && skw_chk_arrived == SKW_CHK_LINKS);
  c_skw_edge_active :
  cover property (skw_commit_q && skw_chk_edges != '0);
endmodule
