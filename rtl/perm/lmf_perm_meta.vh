// Row control layout of the permutation unit, included inside modules that define LANE_LOG and
// PIDX_W.

localparam M_SUBTRAHEND = 0;  // MONO_SUB source row, held for the subtraction
localparam M_EMIT = 1;  // the row produces a result row
localparam M_NEG = 2;  // virtual source row in the upper half, words are negated
localparam M_PARITY = 3;  // limb parity, selects the page tables
localparam M_LAST = 4;  // last group of its limb (AUTO_COEF reads)
localparam M_GROUP = 5;  // staging group (AUTO_COEF reads), 2 bits
localparam M_SLOT = 7;  // row within its group (AUTO_COEF reads), 2 bits
localparam M_BANK = 9;  // bank of the written row, 2 bits
localparam M_PIDX = 11;  // page index of the written row within its limb
localparam M_ROT = M_PIDX + PIDX_W;  // rotation amount
localparam M_SPLIT = M_ROT + LANE_LOG;  // lanes below this come from the previous row
localparam META_W = M_SPLIT + LANE_LOG;
