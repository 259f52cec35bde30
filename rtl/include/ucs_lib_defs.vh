// Shared constants of the library cells and their users, included inside each module body.
// CRC-8 of the ATM HEC and the fabric link CRC: generator x^8 + x^2 + x + 1, MSB first.
// Each user takes a subset of these constants, so unused ones are expected here.
// verilator lint_off UNUSEDPARAM
localparam integer UCS_LIB_CRC8_W = 8;
// Generator polynomial without its implied x^8 term.
localparam [UCS_LIB_CRC8_W-1:0] UCS_LIB_CRC8_POLY = 8'h07;
// HEC (ITU-T I.432, "Header error control"): CRC-8 of the four header octets from 0x00,
// XORed with the coset 01010101.
localparam [UCS_LIB_CRC8_W-1:0] UCS_LIB_HEC_INIT = 8'h00;
localparam [UCS_LIB_CRC8_W-1:0] UCS_LIB_HEC_COSET = 8'h55;
// verilator lint_on UNUSEDPARAM
