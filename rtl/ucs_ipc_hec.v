// Input port controller, header error control (ITU-T I.432.1): syndrome of the header and
// its HEC in two CRC stages, the 40-way single-bit match, the corrected header, the
// unassigned/idle test and the table index; every entry passes through its four stages.
module ucs_ipc_hec #(
    parameter integer HDR_FORMAT   = 0,
    parameter integer TBL_VPI_BITS = 2,
    parameter integer TBL_VCI_BITS = 6,
    parameter integer TBL_AW       = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              hec_vld_s0,
    input  wire [       2:0] hec_kind_s0,
    input  wire [      31:0] hec_word_s0,
    input  wire [       7:0] hec_hec_s0,
    input  wire [       3:0] hec_widx_s0,
    output reg               hec_vld_s4,
    output reg  [       2:0] hec_kind_s4,
    output reg  [      31:0] hec_word_s4,
    output reg  [       3:0] hec_widx_s4,
    output reg  [       1:0] hec_class_s4,
    output reg               hec_unassigned_s4,
    output reg  [TBL_AW-1:0] hec_index_s4
);
  `include "ucs_atm_defs.vh"
  `include "ucs_lib_defs.vh"
  `include "ucs_ipc_defs.vh"

  localparam integer HEC_HDR_BITS = UCS_ATM_HEADER_W;
  localparam integer HEC_BITS = UCS_LIB_CRC8_W;
  localparam [HEC_BITS-1:0] HEC_ZERO = 8'h00;
  // Unassigned: zero under the mask of the block's header format
  localparam [HEC_HDR_BITS-1:0] HEC_UNASSIGNED_MASK = (HDR_FORMAT == UCS_ATM_FORMAT_NNI) ?
      UCS_ATM_UNASSIGNED_MASK_NNI : UCS_ATM_UNASSIGNED_MASK_UNI;

  // Syndrome of a single flipped header bit: the CRC of the word with only that bit set
  // (the coset cancels), computed bit-serially at elaboration.
  function automatic [HEC_BITS-1:0] hec_bit_syndrome(input integer bit_pos);
    integer                step;
    reg                    feedback;
    reg     [HEC_BITS-1:0] crc;
    begin
      crc = HEC_ZERO;
      for (step = HEC_HDR_BITS - 1; step >= 0; step = step - 1) begin
        feedback = crc[HEC_BITS-1] ^ (step == bit_pos);
        crc = {crc[HEC_BITS-2:0], 1'b0} ^ ({HEC_BITS{feedback}} & UCS_LIB_CRC8_POLY);
      end
      hec_bit_syndrome = crc;
    end
  endfunction

  // Stage s1: CRC of octets 1 and 2
  reg                     hec_vld_s1;
  reg  [   IPC_ENT_W-1:0] hec_kind_s1;
  reg  [            31:0] hec_word_s1;
  reg  [    HEC_BITS-1:0] hec_hec_s1;
  reg  [             3:0] hec_widx_s1;
  reg  [    HEC_BITS-1:0] hec_crc_s1;
  // Stage s2: syndrome
  reg                     hec_vld_s2;
  reg  [   IPC_ENT_W-1:0] hec_kind_s2;
  reg  [            31:0] hec_word_s2;
  reg  [             3:0] hec_widx_s2;
  reg  [    HEC_BITS-1:0] hec_syn_s2;
  // Stage s3: single-bit match and class
  reg                     hec_vld_s3;
  reg  [   IPC_ENT_W-1:0] hec_kind_s3;
  reg  [            31:0] hec_word_s3;
  reg  [             3:0] hec_widx_s3;
  reg  [            31:0] hec_mask_s3;
  reg  [   IPC_HEC_W-1:0] hec_class_s3;

  wire [    HEC_BITS-1:0] hec_crc_o1;
  wire [    HEC_BITS-1:0] hec_crc_o2;
  wire [    HEC_BITS-1:0] hec_crc_o3;
  wire [    HEC_BITS-1:0] hec_crc_o4;
  wire [HEC_HDR_BITS-1:0] hec_hdr_match;
  wire [    HEC_BITS-1:0] hec_hec_match;
  wire                    hec_single;
  reg  [   IPC_HEC_W-1:0] hec_class_d;
  wire [            31:0] hec_corr;
  wire [      TBL_AW-1:0] hec_index;
  wire                    hec_unassigned;
  genvar bit_i;

  ucs_lib_crc8 u_crc_o1 (
      .crc_in  (HEC_ZERO),
      .crc_data(hec_word_s0[31:24]),
      .crc_out (hec_crc_o1)
  );
  ucs_lib_crc8 u_crc_o2 (
      .crc_in  (hec_crc_o1),
      .crc_data(hec_word_s0[23:16]),
      .crc_out (hec_crc_o2)
  );
  ucs_lib_crc8 u_crc_o3 (
      .crc_in  (hec_crc_s1),
      .crc_data(hec_word_s1[15:8]),
      .crc_out (hec_crc_o3)
  );
  ucs_lib_crc8 u_crc_o4 (
      .crc_in  (hec_crc_o3),
      .crc_data(hec_word_s1[7:0]),
      .crc_out (hec_crc_o4)
  );

  for (bit_i = 0; bit_i < HEC_HDR_BITS; bit_i = bit_i + 1) begin : g_hdr_syn
    localparam [HEC_BITS-1:0] HEC_SYN = hec_bit_syndrome(bit_i);
    assign hec_hdr_match[bit_i] = (hec_syn_s2 == HEC_SYN);
  end
  for (bit_i = 0; bit_i < HEC_BITS; bit_i = bit_i + 1) begin : g_hec_syn
    localparam [HEC_BITS-1:0] HEC_SYN = 1 << bit_i;
    assign hec_hec_match[bit_i] = (hec_syn_s2 == HEC_SYN);
  end
  assign hec_single = (|hec_hdr_match) | (|hec_hec_match);

  always @(*) begin
    if (hec_syn_s2 == HEC_ZERO) begin
      hec_class_d = IPC_HEC_OK;
    end else if (hec_single) begin
      hec_class_d = IPC_HEC_SINGLE;
    end else begin
      hec_class_d = IPC_HEC_MULTI;
    end
  end

  // Corrected header (a mask of zero for no error, a multi-bit error, or a HEC-bit error)
  assign hec_corr = hec_word_s3 ^ hec_mask_s3;
  // Unassigned or idle: a masked zero test and a compare side by side, one compare deep
  assign hec_unassigned = ((hec_corr & HEC_UNASSIGNED_MASK) == {HEC_HDR_BITS{1'b0}}) |
      (hec_corr == UCS_ATM_IDLE_HEADER);
  // The index takes the low VPI bits (from bit 20 in both formats) above the low VCI bits.
  if (TBL_VPI_BITS == 0) begin : g_idx_vci
    assign hec_index = hec_corr[UCS_ATM_VCI_LSB+:TBL_VCI_BITS];
  end else if (TBL_VCI_BITS == 0) begin : g_idx_vpi
    assign hec_index = hec_corr[UCS_ATM_VPI_LSB+:TBL_VPI_BITS];
  end else begin : g_idx_both
    assign hec_index = {
      hec_corr[UCS_ATM_VPI_LSB+:TBL_VPI_BITS], hec_corr[UCS_ATM_VCI_LSB+:TBL_VCI_BITS]
    };
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hec_vld_s1 <= 1'b0;
      hec_vld_s2 <= 1'b0;
      hec_vld_s3 <= 1'b0;
      hec_vld_s4 <= 1'b0;
    end else begin
      hec_vld_s1 <= hec_vld_s0;
      hec_vld_s2 <= hec_vld_s1;
      hec_vld_s3 <= hec_vld_s2;
      hec_vld_s4 <= hec_vld_s3;
    end
  end

  // Entry fields are data, qualified by the valid bits.
  always @(posedge clk) begin
    hec_kind_s1       <= hec_kind_s0;
    hec_word_s1       <= hec_word_s0;
    hec_hec_s1        <= hec_hec_s0;
    hec_widx_s1       <= hec_widx_s0;
    hec_crc_s1        <= hec_crc_o2;
    hec_kind_s2       <= hec_kind_s1;
    hec_word_s2       <= hec_word_s1;
    hec_widx_s2       <= hec_widx_s1;
    hec_syn_s2        <= hec_crc_o4 ^ UCS_LIB_HEC_COSET ^ hec_hec_s1;
    hec_kind_s3       <= hec_kind_s2;
    hec_word_s3       <= hec_word_s2;
    hec_widx_s3       <= hec_widx_s2;
    hec_mask_s3       <= hec_hdr_match;
    hec_class_s3      <= hec_class_d;
    hec_kind_s4       <= hec_kind_s3;
    hec_widx_s4       <= hec_widx_s3;
    hec_class_s4      <= hec_class_s3;
    // A DATA entry keeps its word; a header entry carries the corrected header on
    hec_word_s4       <= (hec_kind_s3 == IPC_ENT_HDR) ? hec_corr : hec_word_s3;
    hec_unassigned_s4 <= hec_unassigned;
    hec_index_s4      <= hec_index;
  end

endmodule
