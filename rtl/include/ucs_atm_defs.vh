// ATM cell and header layout shared by the port controllers and the traffic blocks (ITU-T
// I.361 "ATM layer specification", I.432 "Header error control"), included in the module
// body. The header word holds octets 1 to 4 with octet 1 in bits 31:24.
// verilator lint_off UNUSEDPARAM
localparam integer UCS_ATM_CELL_BYTES = 53;
localparam integer UCS_ATM_HEADER_BYTES = 4;
localparam integer UCS_ATM_HEC_BYTES = 1;
localparam integer UCS_ATM_PAYLOAD_BYTES = 48;
localparam integer UCS_ATM_HEADER_W = 32;
// Octet position of the HEC and of the first payload octet on the UTOPIA bus (0 = octet 1)
localparam integer UCS_ATM_HEC_IDX = 4;
localparam integer UCS_ATM_PAYLOAD_IDX = 5;
localparam integer UCS_ATM_LAST_IDX = 52;

// Header fields in the header word. UNI: GFC 31:28, VPI 27:20; NNI: VPI 31:20.
localparam integer UCS_ATM_GFC_MSB = 31;
localparam integer UCS_ATM_GFC_LSB = 28;
localparam integer UCS_ATM_GFC_W = 4;
localparam integer UCS_ATM_VPI_MSB = 27;
localparam integer UCS_ATM_VPI_LSB = 20;
localparam integer UCS_ATM_VPI_UNI_W = 8;
localparam integer UCS_ATM_VPI_NNI_MSB = 31;
localparam integer UCS_ATM_VPI_NNI_W = 12;
localparam integer UCS_ATM_VCI_MSB = 19;
localparam integer UCS_ATM_VCI_LSB = 4;
localparam integer UCS_ATM_VCI_W = 16;
localparam integer UCS_ATM_PT_MSB = 3;
localparam integer UCS_ATM_PT_LSB = 1;
localparam integer UCS_ATM_PT_W = 3;
localparam integer UCS_ATM_CLP_BIT = 0;

// Header formats, the port controllers' HDR_FORMAT parameter
localparam integer UCS_ATM_FORMAT_UNI = 0;
localparam integer UCS_ATM_FORMAT_NNI = 1;

// Unassigned cell, I.361's pre-assigned header: VPI 0, VCI 0 and CLP 0, the GFC bits (UNI)
// and the PT bits free, so a header is unassigned when it is zero under its format's mask.
localparam [UCS_ATM_HEADER_W-1:0] UCS_ATM_UNASSIGNED_MASK_UNI = 32'h0FFF_FFF1;
localparam [UCS_ATM_HEADER_W-1:0] UCS_ATM_UNASSIGNED_MASK_NNI = 32'hFFFF_FFF1;
// Idle cell (I.432): this header in both formats.
localparam [UCS_ATM_HEADER_W-1:0] UCS_ATM_IDLE_HEADER = 32'h0000_0001;
// verilator lint_on UNUSEDPARAM
