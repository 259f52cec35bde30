// Trace capture and replay for one switching element's pins: the tap register, the capture,
// replay and compare engines, the APB3 register file, and the two one-port memories with the
// select between each engine and the indirect APB access (never both in one cycle).
module ucs_trace #(
    parameter integer CAP_DEPTH = 1024,
    parameter integer RPL_DEPTH = 1024,
    parameter integer REPEAT_W  = 22
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    input  wire        tap_frame_start,
    input  wire [31:0] tap_data_in,
    input  wire        tap_route_swap,
    input  wire [ 3:0] tap_ack_from_output,
    input  wire [31:0] tap_data_out,
    input  wire [ 3:0] tap_ack_to_input,
    output wire        drv_frame_start,
    output wire [31:0] drv_data_in,
    output wire        drv_route_swap,
    output wire [ 3:0] drv_ack_from_output,
    output wire        drv_valid
);
  `include "ucs_trace_defs.vh"

  localparam integer CAP_AW = $clog2(CAP_DEPTH);
  localparam integer RPL_AW = $clog2(RPL_DEPTH);
  localparam integer MEM_AW = (CAP_AW > RPL_AW) ? CAP_AW : RPL_AW;
  localparam integer WORD_W = UCS_TRC_VEC_W + REPEAT_W;

  wire [UCS_TRC_VEC_W-1:0] tap_vec;
  wire [UCS_TRC_VEC_W-1:0] tap_vec_s1;
  wire [UCS_TRC_VEC_W-1:0] tap_vec_s2;
  wire                     tap_chg_s2;
  wire [              1:0] cfg_cap_kind;
  wire                     cfg_cap_loop;
  wire [       CAP_AW-1:0] cfg_cap_pre;
  wire [             31:0] cfg_cap_post;
  wire [             31:0] cfg_cap_trig_n;
  wire [UCS_TRC_VEC_W-1:0] cfg_cap_pattern;
  wire [UCS_TRC_VEC_W-1:0] cfg_cap_mask;
  wire                     cfg_rpl_cont;
  wire                     cfg_cmp_en;
  wire [         RPL_AW:0] cfg_rpl_len;
  wire [             31:0] cfg_rpl_loops;
  wire [              3:0] cfg_cmp_delay;
  wire [             31:0] cfg_cmp_skip;
  wire [UCS_TRC_OUT_W-1:0] cfg_cmp_mask;
  wire                     cmd_cap_start;
  wire                     cmd_cap_stop;
  wire                     cmd_cap_trig;
  wire                     cmd_rpl_start;
  wire                     cmd_rpl_stop;
  wire                     apb_clr_vectors;
  wire                     apb_clr_mismatches;
  wire                     apb_clr_mismatch_st;
  wire                     st_mismatch_q;
  wire                     trg_hit_s2;
  wire                     cap_start_s1;
  wire                     cap_armed_s2;
  wire                     cap_first_q;
  wire                     cap_soft_s2;
  wire                     cap_wr_vld_q;
  wire [       CAP_AW-1:0] cap_wr_addr_q;
  wire [       WORD_W-1:0] cap_wr_data_q;
  wire                     cap_armed;
  wire                     cap_post;
  wire                     cap_mem_busy;
  wire [       CAP_AW-1:0] cap_start_ptr_q;
  wire [         CAP_AW:0] cap_count_q;
  wire [       CAP_AW-1:0] cap_trig_idx_q;
  wire                     cap_ev_triggered;
  wire                     cap_ev_done;
  wire                     cap_ev_full;
  wire                     cap_ev_err_busy;
  wire                     cap_ev_err_zero;
  wire                     rpl_rd_en;
  wire [       RPL_AW-1:0] rpl_rd_addr;
  wire [ UCS_TRC_IN_W-1:0] rpl_drv_q;
  wire                     rpl_valid_q;
  wire [UCS_TRC_OUT_W-1:0] rpl_exp_q;
  wire                     rpl_start_s1;
  wire                     rpl_run_q;
  wire                     rpl_busy;
  wire                     rpl_ev_done;
  wire                     rpl_ev_err_busy;
  wire                     rpl_ev_err_len;
  wire                     rpl_ev_err_zero;
  wire [             31:0] cmp_vectors_q;
  wire [             31:0] cmp_mismatches_q;
  wire [             31:0] cmp_first_idx_q;
  wire [UCS_TRC_OUT_W-1:0] cmp_first_exp_q;
  wire [UCS_TRC_OUT_W-1:0] cmp_first_act_q;
  wire                     cmp_ev_mismatch;
  wire                     apb_cap_mem_en;
  wire                     apb_rpl_mem_en;
  wire                     apb_mem_we_q;
  wire [       MEM_AW-1:0] apb_mem_addr_q;
  wire [       WORD_W-1:0] apb_mem_wdata;
  wire                     cap_ram_en;
  wire                     cap_ram_we;
  wire [       CAP_AW-1:0] cap_ram_addr;
  wire [       WORD_W-1:0] cap_ram_wdata;
  wire [       WORD_W-1:0] cap_ram_rdata;
  wire                     rpl_ram_en;
  wire                     rpl_ram_we;
  wire [       RPL_AW-1:0] rpl_ram_addr;
  wire [       WORD_W-1:0] rpl_ram_rdata;

  assign tap_vec = {
    tap_ack_to_input,
    tap_ack_from_output,
    tap_route_swap,
    tap_frame_start,
    tap_data_out,
    tap_data_in
  };
  assign drv_data_in = rpl_drv_q[31:0];
  assign drv_frame_start = rpl_drv_q[UCS_TRC_FS_BIT-32];
  assign drv_route_swap = rpl_drv_q[UCS_TRC_SWAP_BIT-32];
  assign drv_ack_from_output = rpl_drv_q[UCS_TRC_AFO_LSB-32+3:UCS_TRC_AFO_LSB-32];
  assign drv_valid = rpl_valid_q;

  ucs_trc_tap u_tap (
      .clk         (clk),
      .tap_vec     (tap_vec),
      .rpl_drv_q   (rpl_drv_q),
      .cfg_cap_loop(cfg_cap_loop),
      .tap_vec_s1  (tap_vec_s1),
      .tap_vec_s2  (tap_vec_s2),
      .tap_chg_s2  (tap_chg_s2)
  );

  ucs_trc_trig u_trig (
      .clk            (clk),
      .rst_n          (rst_n),
      .tap_vec_s1     (tap_vec_s1),
      .tap_vec_s2     (tap_vec_s2),
      .cfg_cap_kind   (cfg_cap_kind),
      .cfg_cap_pattern(cfg_cap_pattern),
      .cfg_cap_mask   (cfg_cap_mask),
      .cfg_cap_trig_n (cfg_cap_trig_n),
      .cap_start_s1   (cap_start_s1),
      .cap_armed_s2   (cap_armed_s2),
      .cap_first_q    (cap_first_q),
      .cap_soft_s2    (cap_soft_s2),
      .trg_hit_s2     (trg_hit_s2)
  );

  ucs_trc_cap #(
      .CAP_AW  (CAP_AW),
      .REPEAT_W(REPEAT_W)
  ) u_cap (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_cap_start   (cmd_cap_start),
      .cmd_cap_stop    (cmd_cap_stop),
      .cmd_cap_trig    (cmd_cap_trig),
      .cfg_cap_kind    (cfg_cap_kind),
      .cfg_cap_trig_n  (cfg_cap_trig_n),
      .cfg_cap_pre     (cfg_cap_pre),
      .cfg_cap_post    (cfg_cap_post),
      .tap_vec_s2      (tap_vec_s2),
      .tap_chg_s2      (tap_chg_s2),
      .trg_hit_s2      (trg_hit_s2),
      .cap_start_s1    (cap_start_s1),
      .cap_armed_s2    (cap_armed_s2),
      .cap_first_q     (cap_first_q),
      .cap_soft_s2     (cap_soft_s2),
      .cap_wr_vld_q    (cap_wr_vld_q),
      .cap_wr_addr_q   (cap_wr_addr_q),
      .cap_wr_data_q   (cap_wr_data_q),
      .cap_armed       (cap_armed),
      .cap_post        (cap_post),
      .cap_mem_busy    (cap_mem_busy),
      .cap_start_ptr_q (cap_start_ptr_q),
      .cap_count_q     (cap_count_q),
      .cap_trig_idx_q  (cap_trig_idx_q),
      .cap_ev_triggered(cap_ev_triggered),
      .cap_ev_done     (cap_ev_done),
      .cap_ev_full     (cap_ev_full),
      .cap_ev_err_busy (cap_ev_err_busy),
      .cap_ev_err_zero (cap_ev_err_zero)
  );

  ucs_trc_rpl #(
      .RPL_AW  (RPL_AW),
      .REPEAT_W(REPEAT_W)
  ) u_rpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_rpl_start  (cmd_rpl_start),
      .cmd_rpl_stop   (cmd_rpl_stop),
      .cfg_rpl_cont   (cfg_rpl_cont),
      .cfg_rpl_loops  (cfg_rpl_loops),
      .cfg_rpl_len    (cfg_rpl_len),
      .cfg_cmp_delay  (cfg_cmp_delay),
      .ram_rdata      (rpl_ram_rdata),
      .rpl_rd_en      (rpl_rd_en),
      .rpl_rd_addr    (rpl_rd_addr),
      .rpl_drv_q      (rpl_drv_q),
      .rpl_valid_q    (rpl_valid_q),
      .rpl_exp_q      (rpl_exp_q),
      .rpl_start_s1   (rpl_start_s1),
      .rpl_run_q      (rpl_run_q),
      .rpl_busy       (rpl_busy),
      .rpl_ev_done    (rpl_ev_done),
      .rpl_ev_err_busy(rpl_ev_err_busy),
      .rpl_ev_err_len (rpl_ev_err_len),
      .rpl_ev_err_zero(rpl_ev_err_zero)
  );

  ucs_trc_cmp u_cmp (
      .clk                (clk),
      .rst_n              (rst_n),
      .rpl_valid_q        (rpl_valid_q),
      .rpl_exp_q          (rpl_exp_q),
      .rpl_start_s1       (rpl_start_s1),
      .rpl_busy           (rpl_busy),
      .tap_vec_s1         (tap_vec_s1),
      .cfg_cmp_en         (cfg_cmp_en),
      .cfg_cmp_delay      (cfg_cmp_delay),
      .cfg_cmp_skip       (cfg_cmp_skip),
      .cfg_cmp_mask       (cfg_cmp_mask),
      .apb_clr_vectors    (apb_clr_vectors),
      .apb_clr_mismatches (apb_clr_mismatches),
      .apb_clr_mismatch_st(apb_clr_mismatch_st),
      .st_mismatch_q      (st_mismatch_q),
      .cmp_vectors_q      (cmp_vectors_q),
      .cmp_mismatches_q   (cmp_mismatches_q),
      .cmp_first_idx_q    (cmp_first_idx_q),
      .cmp_first_exp_q    (cmp_first_exp_q),
      .cmp_first_act_q    (cmp_first_act_q),
      .cmp_ev_mismatch    (cmp_ev_mismatch)
  );

  ucs_trc_apb #(
      .CAP_AW  (CAP_AW),
      .RPL_AW  (RPL_AW),
      .MEM_AW  (MEM_AW),
      .REPEAT_W(REPEAT_W)
  ) u_apb (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .cfg_cap_kind       (cfg_cap_kind),
      .cfg_cap_loop       (cfg_cap_loop),
      .cfg_cap_pre        (cfg_cap_pre),
      .cfg_cap_post       (cfg_cap_post),
      .cfg_cap_trig_n     (cfg_cap_trig_n),
      .cfg_cap_pattern    (cfg_cap_pattern),
      .cfg_cap_mask       (cfg_cap_mask),
      .cfg_rpl_cont       (cfg_rpl_cont),
      .cfg_cmp_en         (cfg_cmp_en),
      .cfg_rpl_len        (cfg_rpl_len),
      .cfg_rpl_loops      (cfg_rpl_loops),
      .cfg_cmp_delay      (cfg_cmp_delay),
      .cfg_cmp_skip       (cfg_cmp_skip),
      .cfg_cmp_mask       (cfg_cmp_mask),
      .cmd_cap_start      (cmd_cap_start),
      .cmd_cap_stop       (cmd_cap_stop),
      .cmd_cap_trig       (cmd_cap_trig),
      .cmd_rpl_start      (cmd_rpl_start),
      .cmd_rpl_stop       (cmd_rpl_stop),
      .apb_clr_vectors    (apb_clr_vectors),
      .apb_clr_mismatches (apb_clr_mismatches),
      .apb_clr_mismatch_st(apb_clr_mismatch_st),
      .st_mismatch_q      (st_mismatch_q),
      .cap_armed          (cap_armed),
      .cap_post           (cap_post),
      .cap_mem_busy       (cap_mem_busy),
      .rpl_run_q          (rpl_run_q),
      .rpl_busy           (rpl_busy),
      .cap_start_ptr_q    (cap_start_ptr_q),
      .cap_count_q        (cap_count_q),
      .cap_trig_idx_q     (cap_trig_idx_q),
      .cmp_vectors_q      (cmp_vectors_q),
      .cmp_mismatches_q   (cmp_mismatches_q),
      .cmp_first_idx_q    (cmp_first_idx_q),
      .cmp_first_exp_q    (cmp_first_exp_q),
      .cmp_first_act_q    (cmp_first_act_q),
      .cap_ev_triggered   (cap_ev_triggered),
      .cap_ev_done        (cap_ev_done),
      .cap_ev_full        (cap_ev_full),
      .rpl_ev_done        (rpl_ev_done),
      .cmp_ev_mismatch    (cmp_ev_mismatch),
      .ev_err_busy        (cap_ev_err_busy | rpl_ev_err_busy),
      .ev_err_len         (rpl_ev_err_len),
      .ev_err_zero        (cap_ev_err_zero | rpl_ev_err_zero),
      .apb_cap_mem_en     (apb_cap_mem_en),
      .apb_rpl_mem_en     (apb_rpl_mem_en),
      .apb_mem_we_q       (apb_mem_we_q),
      .apb_mem_addr_q     (apb_mem_addr_q),
      .apb_mem_wdata      (apb_mem_wdata),
      .cap_ram_rdata      (cap_ram_rdata),
      .rpl_ram_rdata      (rpl_ram_rdata)
  );

  // Port select: an engine owns its memory while it runs and the APB access waits for it, so
  // the two sources never drive a port in the same cycle (checked by the bound checker).
  assign cap_ram_en = cap_wr_vld_q | apb_cap_mem_en;
  assign cap_ram_we = cap_wr_vld_q | (apb_cap_mem_en & apb_mem_we_q);
  assign cap_ram_addr = cap_wr_vld_q ? cap_wr_addr_q : apb_mem_addr_q[CAP_AW-1:0];
  assign cap_ram_wdata = cap_wr_vld_q ? cap_wr_data_q : apb_mem_wdata;
  assign rpl_ram_en = rpl_rd_en | apb_rpl_mem_en;
  assign rpl_ram_we = apb_rpl_mem_en & apb_mem_we_q;
  assign rpl_ram_addr = rpl_rd_en ? rpl_rd_addr : apb_mem_addr_q[RPL_AW-1:0];

  ucs_lib_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (CAP_DEPTH),
      .ADDR_W(CAP_AW)
  ) u_cap_ram (
      .clk      (clk),
      .ram_en   (cap_ram_en),
      .ram_we   (cap_ram_we),
      .ram_addr (cap_ram_addr),
      .ram_wdata(cap_ram_wdata),
      .ram_rdata(cap_ram_rdata)
  );

  ucs_lib_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (RPL_DEPTH),
      .ADDR_W(RPL_AW)
  ) u_rpl_ram (
      .clk      (clk),
      .ram_en   (rpl_ram_en),
      .ram_we   (rpl_ram_we),
      .ram_addr (rpl_ram_addr),
      .ram_wdata(apb_mem_wdata),
      .ram_rdata(rpl_ram_rdata)
  );

endmodule
