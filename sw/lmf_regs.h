#ifndef LMF_REGS_H
#define LMF_REGS_H

/* GLOBAL REGISTERS */
#define LMF_ID                      0x0000u
#define LMF_ID_VALUE                0x4C4D4601u
#define LMF_STATUS                  0x0004u
#define LMF_STATUS_INIT_DONE        (1u << 0)
#define LMF_STATUS_IDLE             (1u << 1)
#define LMF_STATUS_FATAL            (1u << 2)
#define LMF_IRQ_STATUS              0x0008u
#define LMF_IRQ_MASK                0x000Cu
#define LMF_IRQ_DONE(c)             (1u << (c))
#define LMF_IRQ_FAULT(c)            (1u << (16 + (c)))
#define LMF_IRQ_CTRL                0x0010u
#define LMF_IRQ_CTRL_FATAL_EN       (1u << 0)
#define LMF_HALT                    0x0014u
#define LMF_HALT_CTX(c)             (1u << (c))
#define LMF_TW_INVAL                0x0200u
#define LMF_TW_INVAL_ALL            (1u << 0)

/* ERROR LOG AND FAULT COUNTERS */
#define LMF_ERRLOG_STATUS           0x0100u
#define LMF_ERRLOG_STATUS_COUNT     0x3Fu
#define LMF_ERRLOG_STATUS_OVERFLOW  (1u << 31)
#define LMF_ERRLOG_ENTRY            0x0104u
#define LMF_ERRLOG_ENTRY_SRC(v)     ((v) & 0xFu)
#define LMF_ERRLOG_ENTRY_CTX(v)     (((v) >> 8) & 0xFu)
#define LMF_ERRLOG_ENTRY_CODE(v)    (((v) >> 16) & 0xFFu)
#define LMF_ERRLOG_ENTRY_FATAL      (1u << 30)
#define LMF_ERRLOG_ENTRY_VALID      (1u << 31)
#define LMF_ERRLOG_INFO             0x0108u
#define LMF_ERRLOG_TIME             0x010Cu
#define LMF_ERRLOG_POP              0x0110u
#define LMF_ERRLOG_POP_ENTRY        (1u << 0)
#define LMF_ERRLOG_POP_OVERFLOW     (1u << 31)
#define LMF_ERRLOG_DEPTH            32
#define LMF_FAULT_COUNT(s)          (0x0140u + 4u * (s))

/* fault sources, the index of LMF_FAULT_COUNT */
#define LMF_SRC_HOST                0
#define LMF_SRC_CTX                 1
#define LMF_SRC_CMD                 2
#define LMF_SRC_SB                  3
#define LMF_SRC_MMU                 4
#define LMF_SRC_SPM                 5
#define LMF_SRC_DMA                 6
#define LMF_SRC_KEY                 7
#define LMF_SRC_MAU                 8
#define LMF_SRC_NTT                 9
#define LMF_SRC_PERM                10
#define LMF_SRC_SCALE               11
#define LMF_SRC_REL                 12
#define LMF_SOURCES                 13

/* SEQUENCE STORE WINDOW */
#define LMF_SEQ_WINDOW              0x8000u
#define LMF_SEQ_WINDOW_WORDS        8192

/* CONTEXT REGISTERS */
#define LMF_CTXS                    16
#define LMF_CTX_BASE(c)             (0x1000u + 0x100u * (c))
#define LMF_CTX_REG(c, offset)      (LMF_CTX_BASE(c) + (offset))

#define LMF_RING_BASE_LO            0x00u
#define LMF_RING_BASE_HI            0x04u
#define LMF_RING_SIZE               0x08u
#define LMF_RING_TAIL               0x0Cu
#define LMF_RING_HEAD               0x10u
#define LMF_CPL_BASE_LO             0x14u
#define LMF_CPL_BASE_HI             0x18u
#define LMF_CPL_SIZE                0x1Cu
#define LMF_CPL_INDEX               0x20u
#define LMF_CPL_HEAD                0x24u
#define LMF_QUOTA                   0x28u
#define LMF_WDOG_BUDGET             0x2Cu
#define LMF_RD_WIN_BASE_LO          0x30u
#define LMF_RD_WIN_BASE_HI          0x34u
#define LMF_RD_WIN_LIMIT_LO         0x38u
#define LMF_RD_WIN_LIMIT_HI         0x3Cu
#define LMF_WR_WIN_BASE_LO          0x40u
#define LMF_WR_WIN_BASE_HI          0x44u
#define LMF_WR_WIN_LIMIT_LO         0x48u
#define LMF_WR_WIN_LIMIT_HI         0x4Cu
#define LMF_ABORT                   0x50u
#define LMF_FAULT_CLEAR             0x54u
#define LMF_CTX_STATUS              0x58u
#define LMF_JOB_NUMBER              0x5Cu

#define LMF_RING_BASE_ALIGN         1024u
#define LMF_CPL_BASE_ALIGN          64u
#define LMF_WIN_ALIGN               64u
#define LMF_RING_LOG_MIN            4
#define LMF_RING_LOG_MAX            16
#define LMF_INDEX_MASK              0xFFFFu
#define LMF_CPL_INDEX_PHASE         (1u << 16)
#define LMF_QUOTA_MASK              0xFFFu
#define LMF_QUEUE_DEPTH             16

#define LMF_CTX_STATUS_STATE(v)     ((v) & 0x7u)
#define LMF_CTX_STATUS_HALTED       (1u << 3)
#define LMF_CTX_STATUS_FAULT(v)     (((v) >> 8) & 0xFFu)
#define LMF_CTX_STATUS_QUEUED(v)    (((v) >> 16) & 0x1Fu)

#define LMF_STATE_IDLE              0
#define LMF_STATE_QUEUED            1
#define LMF_STATE_PARAM             2
#define LMF_STATE_RUN               3
#define LMF_STATE_END               4
#define LMF_STATE_KILL              5
#define LMF_STATE_FAULTED           6
#define LMF_STATE_SKIP              7

/* DESCRIPTORS, sixteen 32-bit words each */
#define LMF_DESC_WORDS              16
#define LMF_DESC_BYTES              64

#define LMF_DESC_JOB_BEGIN          0x01u
#define LMF_DESC_JOB_END            0x02u
#define LMF_DESC_FENCE              0x03u
#define LMF_DESC_FREE               0x04u
#define LMF_DESC_LOAD               0x05u
#define LMF_DESC_STORE              0x06u
#define LMF_DESC_UOP                0x07u
#define LMF_DESC_CMULT              0x10u
#define LMF_DESC_ROTATE             0x11u
#define LMF_DESC_KEYSWITCH          0x12u
#define LMF_DESC_RESCALE            0x13u
#define LMF_DESC_MOD_RAISE          0x14u
#define LMF_DESC_MOD_LOWER          0x15u
#define LMF_DESC_CMUX               0x16u
#define LMF_DESC_EXT_PRODUCT        0x17u
#define LMF_DESC_BLIND_ROTATE       0x18u
#define LMF_DESC_LWE_KEYSWITCH      0x19u
#define LMF_DESC_SAMPLE_EXTRACT     0x1Au
#define LMF_DESC_PACK               0x1Bu

/* word 0 of every descriptor */
#define LMF_DESC_OPCODE(w0)         ((w0) & 0xFFu)

/* JOB_BEGIN */
#define LMF_JB_W_JOB_NUMBER         1
#define LMF_JB_W_PEAK               2
#define LMF_JB_PEAK_MASK            0xFFFu
#define LMF_JB_W_PARAM_LO           4
#define LMF_JB_W_PARAM_HI           5

/* UOP, LOAD, STORE, FREE and FENCE */
#define LMF_UD_W_FIELDS             1
#define LMF_UD_OP_SHIFT             0
#define LMF_UD_OP_MASK              0xFFu
#define LMF_UD_CNT_SHIFT            8
#define LMF_UD_CNT_MASK             0x7u
#define LMF_UD_LOGN_SHIFT           16
#define LMF_UD_LOGN_MASK            0x1Fu
#define LMF_UD_PIDX_SHIFT           24
#define LMF_UD_PIDX_MASK            0xFu
#define LMF_UD_W_HANDLES            2
#define LMF_UD_DST_SHIFT            0
#define LMF_UD_SRC0_SHIFT           8
#define LMF_UD_SRC1_SHIFT           16
#define LMF_UD_SRC2_SHIFT           24
#define LMF_UD_W_CNST               3
#define LMF_UD_W_IMM                4
#define LMF_UD_W_ADDR_LO            5
#define LMF_UD_W_ADDR_HI            6
#define LMF_UD_W_STRIDE             7

/* procedure commands */
#define LMF_PD_W_SEQ                1
#define LMF_PD_SEQ_MASK             0xFFFFu
#define LMF_PD_W_HANDLES_LO         2
#define LMF_PD_W_HANDLES_HI         3
#define LMF_PD_HANDLE_SHIFT(i)      (8 * ((i) & 3))
#define LMF_PD_W_HANDLE(i)          (LMF_PD_W_HANDLES_LO + ((i) >> 2))
#define LMF_PD_W_ADDR0_LO           4
#define LMF_PD_W_ADDR0_HI           5
#define LMF_PD_W_STRIDE0            6
#define LMF_PD_W_ADDR1_LO           7
#define LMF_PD_W_ADDR1_HI           8
#define LMF_PD_W_STRIDE1            9
#define LMF_PD_W_IMM0               10
#define LMF_PD_W_IMM1               11

/* MICRO-OPERATION OPCODES, for UOP descriptors */
#define LMF_OP_NOP                  0x00u
#define LMF_OP_FENCE                0x01u
#define LMF_OP_FREE                 0x02u
#define LMF_OP_JOB_END              0x03u
#define LMF_OP_ADD                  0x10u
#define LMF_OP_SUB                  0x11u
#define LMF_OP_NEG                  0x12u
#define LMF_OP_MUL                  0x13u
#define LMF_OP_SMUL                 0x14u
#define LMF_OP_MAC                  0x15u
#define LMF_OP_BCONV                0x16u
#define LMF_OP_COPY                 0x17u
#define LMF_OP_SADD                 0x18u
#define LMF_OP_MAC_BROADCAST        0x19u
#define LMF_OP_NTT_FWD              0x20u
#define LMF_OP_NTT_INV              0x21u
#define LMF_OP_AUTO_EVAL            0x30u
#define LMF_OP_AUTO_COEF            0x31u
#define LMF_OP_MONO                 0x32u
#define LMF_OP_MONO_SUB             0x33u
#define LMF_OP_EXTRACT              0x34u
#define LMF_OP_MONO_INDIRECT        0x35u
#define LMF_OP_MONO_SUB_INDIRECT    0x36u
#define LMF_OP_DECOMP               0x40u
#define LMF_OP_RDIV                 0x41u
#define LMF_OP_QREM                 0x42u
#define LMF_OP_LOAD                 0x50u
#define LMF_OP_STORE                0x51u
#define LMF_OP_KEY_LOAD             0x60u

/* PARAMETER BLOCK */
#define LMF_PB_W_LOGN               0
#define LMF_PB_W_PRIMES             1
#define LMF_PB_W_DECOMP_LOG         2
#define LMF_PB_W_DECOMP_LEVELS      3
#define LMF_PB_FIELD_MASK           0x1Fu
#define LMF_PB_PRIMES_MAX           16
#define LMF_PB_LOGN_MIN             10
#define LMF_PB_LOGN_MAX             16
#define LMF_PB_PRIME_BEAT(i)        (1 + (i))
#define LMF_PP_W_Q                  0
#define LMF_PP_W_QINV               1
#define LMF_PP_W_MU_LO              2
#define LMF_PP_W_MU_HI              3
#define LMF_PP_W_R2                 4
#define LMF_PP_W_NINV               5
#define LMF_PP_W_TW_FWD_LO          6
#define LMF_PP_W_TW_FWD_HI          7
#define LMF_PP_W_TW_INV_LO          8
#define LMF_PP_W_TW_INV_HI          9

/* COMPLETION RECORDS */
#define LMF_CR_W_STATUS             0
#define LMF_CR_STATUS(w0)           ((w0) & 0xFFu)
#define LMF_CR_FAULT(w0)            (((w0) >> 8) & 0xFFu)
#define LMF_CR_CTX(w0)              (((w0) >> 16) & 0xFu)
#define LMF_CR_PHASE                (1u << 31)
#define LMF_CR_W_JOB_NUMBER         1
#define LMF_CR_W_DESCRIPTORS        2
#define LMF_CR_W_RING_INDEX         3
#define LMF_CR_W_CYCLES             4
#define LMF_CR_W_PEAK               5

#define LMF_CR_STATUS_OK            0
#define LMF_CR_STATUS_QUOTA         1
#define LMF_CR_STATUS_FAULT         2

/* FAULT CODES */
#define LMF_FAULT_NONE              0x00u
#define LMF_FAULT_RESIDUE           0x01u
#define LMF_FAULT_UNCORR            0x02u
#define LMF_FAULT_DATA_BUS          0x03u
#define LMF_FAULT_KEY_BUS           0x04u
#define LMF_FAULT_WATCHDOG          0x05u
#define LMF_FAULT_OPCODE            0x06u
#define LMF_FAULT_HANDLE            0x07u
#define LMF_FAULT_PARAM             0x08u
#define LMF_FAULT_QUOTA             0x09u
#define LMF_FAULT_ADDR              0x0Au
#define LMF_FAULT_ABORT             0x0Bu
#define LMF_FAULT_CTRL_ECC          0x0Cu
#define LMF_FAULT_TWIDDLE           0x0Du
#define LMF_FAULT_RING_BUS          0x0Eu
#define LMF_FAULT_UNMAPPED          0x0Fu

#endif
