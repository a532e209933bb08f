// Shared widths, codes and bus layouts of the Lomami-FHE block.
`ifndef LMF_DEFS_VH
`define LMF_DEFS_VH

// =====================================================================
// DATA WORDS AND CODES
// =====================================================================
`define LMF_WORD_W          32
`define LMF_RES_W           7      // residue modulo 127
`define LMF_ECC_W           7
`define LMF_CODE_W          39     // SECDED codeword
`define LMF_LANE_W          40     // word, residue and poison as carried between units
`define LMF_RES_MOD         127
`define LMF_MONT_R_RES      16     // 2^32 mod 127
`define LMF_MUL_LATENCY     9      // lmf_modmul_lane input to output
`define LMF_MODE_FORWARD    1'b0   // butterfly mode: Cooley-Tukey
`define LMF_MODE_INVERSE    1'b1   // butterfly mode: Gentleman-Sande

// =====================================================================
// SCRATCHPAD GEOMETRY
// =====================================================================
`define LMF_LANES_FULL      256
`define LMF_PAGES_FULL      2048
`define LMF_BANKS           4      // one bank per row position in a page
`define LMF_BANK_W          2
`define LMF_ROWS_PER_PAGE   4
`define LMF_PAGE_W          11     // page number, sized for the full configuration
`define LMF_PAGE_IDX_W      10     // page index within a limb: 64 at full size, more at reduced lane counts
`define LMF_BLOCK_PAGES     8      // pages per page-list block
`define LMF_BLOCK_IDX_W     7      // block index within a limb, so LANES = 16 still holds N = 65,536
`define LMF_BLOCK_ID_W      11     // page-list block number

// =====================================================================
// CONTEXTS, HANDLES, WINDOW
// =====================================================================
`define LMF_CTXS            16
`define LMF_CTX_W           4
`define LMF_HANDLES         256
`define LMF_HANDLE_W        8
`define LMF_WINDOW          32
`define LMF_TAG_W           5
`define LMF_CTX_CREDIT      8      // window entries per context
`define LMF_VER_W           11     // version number
`define LMF_CNT_W           3      // limbs in a run, minus one
`define LMF_LOGN_W          5
`define LMF_LOGN_MIN        10
`define LMF_LOGN_MAX        16
`define LMF_PRIMES          16     // primes per parameter set
`define LMF_PRIME_IDX_W     4
`define LMF_MU_W            64     // floor(2^64 / q)

// =====================================================================
// HOST MEMORY AND AXI
// =====================================================================
`define LMF_ADDR_W          48
`define LMF_AXI_DATA_W      512
`define LMF_AXI_STRB_W      64
`define LMF_AXI_ID_W        6
`define LMF_AXI_LEN_W       8
`define LMF_BURST_BEATS     16     // 1 KB burst
`define LMF_DATA_SLOTS      32     // data bursts in flight, IDs 0 to 31
`define LMF_RING_ID_BASE    32     // ring reads 32 to 63, records 32 to 47
`define LMF_KEY_SLOTS       32
`define LMF_AXIL_ADDR_W     16
`define LMF_AXIL_DATA_W     32
`define LMF_DESC_W          512    // one descriptor is one beat

`define LMF_AXI_RESP_OKAY   2'b00
`define LMF_AXI_RESP_EXOKAY 2'b01
`define LMF_AXI_RESP_SLVERR 2'b10
`define LMF_AXI_RESP_DECERR 2'b11

// =====================================================================
// MICRO-OPERATION OPCODES (unit class in [7:4], function in [3:0])
// =====================================================================
`define LMF_OP_W            8
`define LMF_UNIT_W          4
`define LMF_FUNC_W          4

`define LMF_UNIT_CTRL       4'd0
`define LMF_UNIT_MAU        4'd1
`define LMF_UNIT_NTT        4'd2
`define LMF_UNIT_PERM       4'd3
`define LMF_UNIT_SCALE      4'd4
`define LMF_UNIT_DMA        4'd5
`define LMF_UNIT_KEY        4'd6
`define LMF_UNIT_KINDS      7

// control, executed by the scoreboard
`define LMF_OP_NOP          8'h00
`define LMF_OP_FENCE        8'h01
`define LMF_OP_FREE         8'h02
`define LMF_OP_JOB_END      8'h03

// modular arithmetic unit
`define LMF_OP_ADD          8'h10  // dst = src0 + src1
`define LMF_OP_SUB          8'h11  // dst = src0 - src1
`define LMF_OP_NEG          8'h12  // dst = -src0
`define LMF_OP_MUL          8'h13  // dst = src0 * src1 * R^-1
`define LMF_OP_SMUL         8'h14  // dst = src0 * cnst * R^-1
`define LMF_OP_MAC          8'h15  // dst = src2 + src0 * src1 * R^-1
`define LMF_OP_BCONV        8'h16  // dst = src2 + src0 * cnst * R^-1, src0 of another prime
`define LMF_OP_COPY         8'h17  // dst = src0
`define LMF_OP_SADD         8'h18  // dst = src0 + cnst
`define LMF_OP_MAC_BROADCAST 8'h19  // dst = src2 + w * src1 * R^-1, w word imm mod N of src0

// NTT unit
`define LMF_OP_NTT_FWD      8'h20
`define LMF_OP_NTT_INV      8'h21

// permutation unit
`define LMF_OP_AUTO_EVAL    8'h30  // X -> X^imm, evaluation form
`define LMF_OP_AUTO_COEF    8'h31  // X -> X^imm, coefficient form
`define LMF_OP_MONO         8'h32  // dst = X^imm * src0
`define LMF_OP_MONO_SUB     8'h33  // dst = X^imm * src0 - src0
`define LMF_OP_EXTRACT      8'h34  // dst = LWE mask of sample imm of src0
`define LMF_OP_MONO_INDIRECT 8'h35  // dst = X^e * src0, e word imm mod N of src1
`define LMF_OP_MONO_SUB_INDIRECT 8'h36  // dst = X^e * src0 - src0

// scaling and decomposition unit
`define LMF_OP_DECOMP       8'h40  // dst..dst+levels-1 = signed gadget digits of src0
`define LMF_OP_RDIV         8'h41  // dst = floor((src0 * imm + floor(q/2)) / q)
`define LMF_OP_QREM         8'h42  // dst = floor(src0 * imm / q), dst+1 = remainder

// data DMA
`define LMF_OP_LOAD         8'h50  // handles dst..dst+cnt from addr, limb stride
`define LMF_OP_STORE        8'h51  // handles src0..src0+cnt to addr, limb stride

// key and twiddle streamer
`define LMF_OP_KEY_LOAD     8'h60  // handles dst..dst+cnt from the key master

// =====================================================================
// MICRO-OPERATION BUS (expander to scoreboard, scoreboard to units)
// =====================================================================
`define LMF_UOP_CTX_LSB     0
`define LMF_UOP_OP_LSB      4
`define LMF_UOP_CNT_LSB     12
`define LMF_UOP_LOGN_LSB    15
`define LMF_UOP_DST_LSB     20
`define LMF_UOP_SRC0_LSB    28
`define LMF_UOP_SRC1_LSB    36
`define LMF_UOP_SRC2_LSB    44
`define LMF_UOP_PIDX_LSB    52
`define LMF_UOP_Q_LSB       56
`define LMF_UOP_QINV_LSB    88
`define LMF_UOP_MU_LSB      120
`define LMF_UOP_CNST_LSB    184
`define LMF_UOP_IMM_LSB     216
`define LMF_UOP_ADDR_LSB    248
`define LMF_UOP_STRIDE_LSB  296
`define LMF_UOP_QRES_LSB    328
`define LMF_UOP_MRES_LSB    335
`define LMF_UOP_CRES_LSB    342
`define LMF_UOP_IRES_LSB    349
`define LMF_UOP_W           356

`define LMF_UOP_CTX(u)      u[`LMF_UOP_CTX_LSB +: `LMF_CTX_W]
`define LMF_UOP_OP(u)       u[`LMF_UOP_OP_LSB +: `LMF_OP_W]
`define LMF_UOP_UNIT(u)     u[`LMF_UOP_OP_LSB + `LMF_FUNC_W +: `LMF_UNIT_W]
`define LMF_UOP_CNT(u)      u[`LMF_UOP_CNT_LSB +: `LMF_CNT_W]
`define LMF_UOP_LOGN(u)     u[`LMF_UOP_LOGN_LSB +: `LMF_LOGN_W]
`define LMF_UOP_DST(u)      u[`LMF_UOP_DST_LSB +: `LMF_HANDLE_W]
`define LMF_UOP_SRC0(u)     u[`LMF_UOP_SRC0_LSB +: `LMF_HANDLE_W]
`define LMF_UOP_SRC1(u)     u[`LMF_UOP_SRC1_LSB +: `LMF_HANDLE_W]
`define LMF_UOP_SRC2(u)     u[`LMF_UOP_SRC2_LSB +: `LMF_HANDLE_W]
`define LMF_UOP_PIDX(u)     u[`LMF_UOP_PIDX_LSB +: `LMF_PRIME_IDX_W]
`define LMF_UOP_Q(u)        u[`LMF_UOP_Q_LSB +: `LMF_WORD_W]
`define LMF_UOP_QINV(u)     u[`LMF_UOP_QINV_LSB +: `LMF_WORD_W]
`define LMF_UOP_MU(u)       u[`LMF_UOP_MU_LSB +: `LMF_MU_W]
`define LMF_UOP_CNST(u)     u[`LMF_UOP_CNST_LSB +: `LMF_WORD_W]
`define LMF_UOP_IMM(u)      u[`LMF_UOP_IMM_LSB +: `LMF_WORD_W]
`define LMF_UOP_ADDR(u)     u[`LMF_UOP_ADDR_LSB +: `LMF_ADDR_W]
`define LMF_UOP_STRIDE(u)   u[`LMF_UOP_STRIDE_LSB +: `LMF_WORD_W]
`define LMF_UOP_QRES(u)     u[`LMF_UOP_QRES_LSB +: `LMF_RES_W]    // Q mod 127
`define LMF_UOP_MRES(u)     u[`LMF_UOP_MRES_LSB +: `LMF_RES_W]    // MU mod 127
`define LMF_UOP_CRES(u)     u[`LMF_UOP_CRES_LSB +: `LMF_RES_W]    // CNST mod 127
`define LMF_UOP_IRES(u)     u[`LMF_UOP_IRES_LSB +: `LMF_RES_W]    // IMM mod 127

// operand slots of a window entry, as named in translation requests
`define LMF_OPND_W          3
`define LMF_OPND_SRC0       3'd0
`define LMF_OPND_SRC1       3'd1
`define LMF_OPND_SRC2       3'd2
`define LMF_OPND_DST        3'd3
`define LMF_OPND_SCRATCH    3'd4

// =====================================================================
// COMPLETION STATUS (unit to scoreboard)
// =====================================================================
`define LMF_STATUS_W        3
`define LMF_ST_CLEAN        3'd0
`define LMF_ST_RESIDUE      3'd1   // residue or write-port check failed
`define LMF_ST_UNCORR       3'd2   // an operand word was poisoned
`define LMF_ST_BUSERR       3'd3   // AXI error response on the operation's bursts
`define LMF_ST_ABORTED      3'd4   // stopped by a context kill
`define LMF_ST_ADDR         3'd5   // host address outside the context's window
`define LMF_ST_TWIDDLE      3'd6   // uncorrectable word read from a twiddle slot

// =====================================================================
// FAULT CODES (context status and completion records)
// =====================================================================
`define LMF_FAULT_W         8
`define LMF_FAULT_NONE      8'h00
`define LMF_FAULT_RESIDUE   8'h01  // second residue failure
`define LMF_FAULT_UNCORR    8'h02  // uncorrectable operand or committed page
`define LMF_FAULT_DATA_BUS  8'h03  // error response on the data master
`define LMF_FAULT_KEY_BUS   8'h04  // error response on the key master
`define LMF_FAULT_WATCHDOG  8'h05
`define LMF_FAULT_OPCODE    8'h06  // unknown descriptor opcode
`define LMF_FAULT_HANDLE    8'h07  // handle out of range
`define LMF_FAULT_PARAM     8'h08  // degree or prime mismatch
`define LMF_FAULT_QUOTA     8'h09  // peak above quota, or under-declared peak
`define LMF_FAULT_ADDR      8'h0a  // host address outside the context's window
`define LMF_FAULT_ABORT     8'h0b  // host abort
`define LMF_FAULT_CTRL_ECC  8'h0c  // double error in a per-context control entry
`define LMF_FAULT_TWIDDLE   8'h0d  // uncorrectable twiddle word, reissue failed too
`define LMF_FAULT_RING_BUS  8'h0e  // error response on a descriptor or parameter fetch
`define LMF_FAULT_UNMAPPED  8'h0f  // source handle with no version at binding

// =====================================================================
// FAULT SOURCES (per-unit counters and error log)
// =====================================================================
`define LMF_SRC_W           4
`define LMF_SRC_HOST        4'd0
`define LMF_SRC_CTX         4'd1
`define LMF_SRC_CMD         4'd2
`define LMF_SRC_SB          4'd3
`define LMF_SRC_MMU         4'd4
`define LMF_SRC_SPM         4'd5
`define LMF_SRC_DMA         4'd6
`define LMF_SRC_KEY         4'd7
`define LMF_SRC_MAU         4'd8
`define LMF_SRC_NTT         4'd9
`define LMF_SRC_PERM        4'd10
`define LMF_SRC_SCALE       4'd11
`define LMF_SRC_REL         4'd12
`define LMF_SOURCES         13

// =====================================================================
// SCRATCHPAD PORTS
// =====================================================================
`define LMF_SPM_PORTS       13
`define LMF_SPM_P_MAU_RD0   0
`define LMF_SPM_P_MAU_RD1   1
`define LMF_SPM_P_MAU_RD2   2
`define LMF_SPM_P_MAU_WR    3
`define LMF_SPM_P_NTT_RD    4
`define LMF_SPM_P_NTT_WR    5
`define LMF_SPM_P_PERM_RD   6
`define LMF_SPM_P_PERM_WR   7
`define LMF_SPM_P_SCALE_RD  8
`define LMF_SPM_P_SCALE_WR  9
`define LMF_SPM_P_DMA_RD    10
`define LMF_SPM_P_DMA_WR    11
`define LMF_SPM_P_KEY_WR    12
`define LMF_SPM_RD_LATENCY  3      // accept to read data, including SECDED decode
`define LMF_SPM_WR_LATENCY  2      // accept to write-port check result

// translation ports of the memory manager, one per unit
`define LMF_XLT_PORTS       6
`define LMF_XLT_P_MAU       0
`define LMF_XLT_P_NTT       1
`define LMF_XLT_P_PERM      2
`define LMF_XLT_P_SCALE     3
`define LMF_XLT_P_DMA       4
`define LMF_XLT_P_KEY       5

`endif
