// Entry, stream and port orderings of the reliability unit.
`ifndef LMF_REL_DEFS_VH
`define LMF_REL_DEFS_VH

// =====================================================================
// ERROR LOG ENTRY
// =====================================================================
`define LMF_REL_E_SRC_LSB     0
`define LMF_REL_E_CTX_LSB     4
`define LMF_REL_E_CODE_LSB    8
`define LMF_REL_E_FATAL_LSB   16
`define LMF_REL_E_INFO_LSB    17
`define LMF_REL_E_TIME_LSB    49
`define LMF_REL_ENTRY_W       81
`define LMF_REL_TICKET_W      8      // intake cycle bits that order the log
`define LMF_REL_LOG_DEPTH     32
`define LMF_REL_HELD_W        6

// =====================================================================
// LOG INTAKE STREAMS (lower index first within a cycle)
// =====================================================================
`define LMF_REL_STREAMS       7
`define LMF_REL_S_CTX         0
`define LMF_REL_S_CMD         1
`define LMF_REL_S_SB          2
`define LMF_REL_S_MMU         3
`define LMF_REL_S_SCRUB       4
`define LMF_REL_S_WDOG        5
`define LMF_REL_S_FATAL       6

// =====================================================================
// KILL ACKNOWLEDGE ORDER (bits of kill_ack_units)
// =====================================================================
`define LMF_REL_KILL_UNITS    10
`define LMF_REL_KU_CTX        0
`define LMF_REL_KU_CMD        1
`define LMF_REL_KU_SB         2
`define LMF_REL_KU_MMU        3
`define LMF_REL_KU_DMA        4
`define LMF_REL_KU_KEY        5
`define LMF_REL_KU_MAU        6
`define LMF_REL_KU_NTT        7
`define LMF_REL_KU_PERM       8
`define LMF_REL_KU_SCALE      9

// =====================================================================
// COMPLETION TAPS (scoreboard issue port order)
// =====================================================================
`define LMF_REL_CPL_PORTS     6
`define LMF_REL_CPL_MAU       0
`define LMF_REL_CPL_NTT       1
`define LMF_REL_CPL_PERM      2
`define LMF_REL_CPL_SCALE     3
`define LMF_REL_CPL_DMA       4
`define LMF_REL_CPL_KEY       5

// =====================================================================
// SCOREBOARD FAULT DETAIL
// =====================================================================
`define LMF_REL_SB_OP_LSB     8
`define LMF_REL_SB_CAUSE_LSB  20
`define LMF_REL_SB_CAUSE_W    2
`define LMF_REL_SB_CPL        2'd0
`define LMF_REL_SB_BIND       2'd1
`define LMF_REL_SB_QUOTA      2'd2

`endif
