// Private widths of the permutation unit.
`ifndef LMF_PERM_DEFS_VH
`define LMF_PERM_DEFS_VH

`define LMF_PERM_IDX_W          17     // word index modulo 2N, scaled up to 2^17
`define LMF_PERM_ROW_W(lanes)   (`LMF_LOGN_MAX - $clog2(lanes))
`define LMF_PERM_PIDX_W(lanes)  (`LMF_LOGN_MAX - $clog2(lanes) - 2)
`define LMF_PERM_TAG_W(lanes)   (`LMF_LOGN_MAX - $clog2(lanes))  // parity, sign and page index
`define LMF_PERM_META_W(lanes)  (`LMF_LOGN_MAX + $clog2(lanes) + 9)
`define LMF_PERM_PAGES_MAX(lanes) (1 << (`LMF_LOGN_MAX - $clog2(lanes) - 2))

`endif
