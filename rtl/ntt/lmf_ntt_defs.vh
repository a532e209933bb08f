// Private widths, latencies and bus layouts of the NTT unit.
`ifndef LMF_NTT_DEFS_VH
`define LMF_NTT_DEFS_VH

// =====================================================================
// PIPELINE LATENCIES
// =====================================================================
`define LMF_NTT_MUL_LAT     9      // lmf_modmul_lane, input to output
`define LMF_NTT_BFLY_LAT    14     // lmf_bfly_r2, input to output
`define LMF_NTT_EARLY_LAT   4      // trigger accept to first chunk extraction
`define LMF_NTT_TW_RD_LAT   2      // tw_rd_valid to tw_rd_data

// =====================================================================
// BUFFER SIZES
// =====================================================================
`define LMF_NTT_GATHER_ROWS 16     // four radix-4 groups or eight radix-2 groups
`define LMF_NTT_WB_ENTRIES  32     // write buffer rows
`define LMF_NTT_WB_IDX_W    5
`define LMF_NTT_RF_DEPTH    8      // row-factor records ahead of the read issuer
`define LMF_NTT_ROW_W       12     // row index within a limb, at most 4,096 rows
`define LMF_NTT_PASS_W      3
`define LMF_NTT_GROUP_W     11     // group index within a pass
`define LMF_NTT_TW_BEAT_W   8

// =====================================================================
// TWIDDLE WORDS (word and residue)
// =====================================================================
`define LMF_NTT_TW_W        39

// =====================================================================
// GROUP DESCRIPTOR (read issuer to chunk pipeline)
// =====================================================================
`define LMF_NTT_GD_OP       0      // op slot
`define LMF_NTT_GD_R4       1      // radix-4 group, else radix-2
`define LMF_NTT_GD_INV      2      // transposed wiring, inverse butterflies
`define LMF_NTT_GD_SCALE    3      // data scaled by CNST in the twiddle multipliers
`define LMF_NTT_GD_LBUF     4      // lane-vector buffer
`define LMF_NTT_GD_GBASE    5      // first gather row, 4 bits
`define LMF_NTT_GD_WBASE    9      // first write-buffer entry, 5 bits
`define LMF_NTT_GD_P0       14     // row factors, 39 bits each
`define LMF_NTT_GD_P1       53
`define LMF_NTT_GD_P2       92
`define LMF_NTT_GD_W        131

// chunk control adds the chunk number and a last-chunk flag
`define LMF_NTT_CC_T        131
`define LMF_NTT_CC_LAST     134
`define LMF_NTT_CC_W        135

`endif
