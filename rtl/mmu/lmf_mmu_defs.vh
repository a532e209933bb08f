// Step, table and fault-detail encodings of the memory manager.
`ifndef LMF_MMU_DEFS_VH
`define LMF_MMU_DEFS_VH

`define LMF_MMU_VER_W        12     // version number, wider than LMF_VER_W

// =====================================================================
// CONTROL PIPELINE STEPS
// =====================================================================
`define LMF_MMU_CTL_STAGES   6      // bind-lane and release-lane stages reported to reservations
`define LMF_MMU_KIND_W       3
`define LMF_MMU_B_SRC        3'd0   // bind one source limb
`define LMF_MMU_B_DST        3'd1   // bind one destination limb
`define LMF_MMU_B_SCR        3'd2   // bind one scratch limb
`define LMF_MMU_R_SRC        3'd3   // drop a source binding
`define LMF_MMU_R_DST        3'd4   // commit or discard a destination limb
`define LMF_MMU_R_SCR        3'd5   // drop a scratch binding
`define LMF_MMU_SWEEP        3'd6   // unmap one handle of a closing context
`define LMF_MMU_DEC          3'd7   // deferred reference drop

`define LMF_MMU_STEP_KIND_LSB    0
`define LMF_MMU_STEP_CTX_LSB     3
`define LMF_MMU_STEP_HANDLE_LSB  7
`define LMF_MMU_STEP_SLOT_LSB    15
`define LMF_MMU_STEP_OPND_LSB    20
`define LMF_MMU_STEP_LIMB_LSB    23
`define LMF_MMU_STEP_VER_LSB     26
`define LMF_MMU_STEP_LOGN_LSB    38
`define LMF_MMU_STEP_PIDX_LSB    43
`define LMF_MMU_STEP_COMMIT_LSB  47
`define LMF_MMU_STEP_FREE_LSB    48
`define LMF_MMU_STEP_W           49

`define LMF_MMU_STEP_KIND(s)     s[`LMF_MMU_STEP_KIND_LSB +: `LMF_MMU_KIND_W]
`define LMF_MMU_STEP_CTX(s)      s[`LMF_MMU_STEP_CTX_LSB +: `LMF_CTX_W]
`define LMF_MMU_STEP_HANDLE(s)   s[`LMF_MMU_STEP_HANDLE_LSB +: `LMF_HANDLE_W]
`define LMF_MMU_STEP_SLOT(s)     s[`LMF_MMU_STEP_SLOT_LSB +: `LMF_TAG_W]
`define LMF_MMU_STEP_OPND(s)     s[`LMF_MMU_STEP_OPND_LSB +: `LMF_OPND_W]
`define LMF_MMU_STEP_LIMB(s)     s[`LMF_MMU_STEP_LIMB_LSB +: `LMF_CNT_W]
`define LMF_MMU_STEP_VER(s)      s[`LMF_MMU_STEP_VER_LSB +: `LMF_MMU_VER_W]
`define LMF_MMU_STEP_LOGN(s)     s[`LMF_MMU_STEP_LOGN_LSB +: `LMF_LOGN_W]
`define LMF_MMU_STEP_PIDX(s)     s[`LMF_MMU_STEP_PIDX_LSB +: `LMF_PRIME_IDX_W]
`define LMF_MMU_STEP_COMMIT(s)   s[`LMF_MMU_STEP_COMMIT_LSB]
`define LMF_MMU_STEP_FREE(s)     s[`LMF_MMU_STEP_FREE_LSB]

// =====================================================================
// WINDOW SLOTS
// =====================================================================
`define LMF_MMU_SLOT_FREE      3'd0
`define LMF_MMU_SLOT_BINDING   3'd1
`define LMF_MMU_SLOT_BOUND     3'd2
`define LMF_MMU_SLOT_UNDO      3'd3   // bind failed, its partial bindings wait to be dropped
`define LMF_MMU_SLOT_RETIRING  3'd4
`define LMF_MMU_SLOT_STATE_W   3

`define LMF_MMU_OPNDS          5      // SRC0, SRC1, SRC2, DST, SCRATCH
`define LMF_MMU_COUNT_W        4      // limbs of one operand, 0 to 8
`define LMF_MMU_NEED_W         16     // pages charged to one writer

// =====================================================================
// FAULT DETAIL (flt_info[31:28], index in flt_info[15:0])
// =====================================================================
`define LMF_MMU_TBL_LATEST     4'd1
`define LMF_MMU_TBL_COMMITTED  4'd2
`define LMF_MMU_TBL_BIND       4'd3
`define LMF_MMU_TBL_REFCOUNT   4'd4
`define LMF_MMU_TBL_DIR        4'd5
`define LMF_MMU_TBL_BLOCK      4'd6
`define LMF_MMU_TBL_OWNER      4'd7
`define LMF_MMU_TBL_FREE       4'd8
`define LMF_MMU_TBL_VERSION    4'd9

`endif
