// Scaling unit operation decode, parameter checks and per-operation constants.
`include "lmf_defs.vh"

module lmf_scale_ctrl #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Handles, QINV, the high bits of MU, CNST, ADDR, STRIDE and CRES are not needed here.
    input  wire [   `LMF_UOP_W-1:0] iss_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    output wire                     cpl_valid,
    output wire [   `LMF_TAG_W-1:0] cpl_tag,
    output wire [`LMF_STATUS_W-1:0] cpl_status,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // operation being accepted
    output wire                   new_valid,
    output wire                   new_slot,
    output wire                   new_halt,
    output wire [`LMF_LOGN_W-1:0] new_rows_log,
    output wire [ `LMF_CNT_W-1:0] new_last_limb,
    output wire [ `LMF_TAG_W-1:0] new_tag,

    // slots
    output wire [1:0] slot_valid,
    output wire slot_older,
    output wire [1:0] slot_halt,
    output wire [1:0] slot_ready,
    output wire [2*`LMF_LOGN_W-1:0] slot_rows_log,
    output wire [2*`LMF_CNT_W-1:0] slot_last_limb,
    output wire [2*`LMF_TAG_W-1:0] slot_tag,
    output wire [1:0] slot_fixed,  // SRC0 is one limb, read once per output limb
    output wire [2*2-1:0] slot_kind,
    output wire [2*`LMF_WORD_W-1:0] slot_q,
    output wire [2*`LMF_RES_W-1:0] slot_q_res,
    output wire [2*`LMF_WORD_W-1:0] slot_imm,
    output wire [2*`LMF_RES_W-1:0] slot_imm_res,
    output wire [2*`LMF_WORD_W-1:0] slot_half,
    output wire [2*`LMF_RES_W-1:0] slot_half_res,
    output wire [2*44-1:0] slot_mu,
    output wire [2*12-1:0] slot_m,
    output wire [2*`LMF_WORD_W-1:0] slot_offset,
    output wire [2*`LMF_RES_W-1:0] slot_offset_res,
    output wire [2*5-1:0] slot_window_bits,
    output wire [2*`LMF_RES_W-1:0] slot_wrap_res,
    output wire [2*5-1:0] slot_base_log,
    output wire [2*5-1:0] slot_levels,
    output wire [2*`LMF_WORD_W-1:0] slot_half_base,
    output wire [2*`LMF_RES_W-1:0] slot_half_base_res,

    // progress and errors, per slot
    input wire [1:0] streams_fin,
    input wire [1:0] busy,
    input wire [1:0] set_residue,
    input wire [1:0] set_uncorr,
    input wire [1:0] set_fatal
);

  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam LOGN_W = `LMF_LOGN_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam MU_W = 44;  // floor(2^64 / q) for q above 2^20
  localparam M_W = 12;
  localparam FIELD_W = 5;
  localparam DIGITS_MAX = 8;
  localparam SETUP_STAGES = 2;
  localparam integer LANE_LOG = $clog2(LANES);
  localparam [LOGN_W-1:0] LANE_LOG_W = LANE_LOG[LOGN_W-1:0];
  localparam [LOGN_W-1:0] ROWS_LOG_MIN = 2;
  localparam [LOGN_W-1:0] LOGN_MIN = `LMF_LOGN_MIN;
  localparam [LOGN_W-1:0] LOGN_MAX = `LMF_LOGN_MAX;
  localparam [FIELD_W-1:0] BASE_LOG_MAX = 21;  // B/2 stays below every q, which is above 2^20
  localparam [2*FIELD_W-1:0] WINDOW_MAX = 31;  // B^l fits the 32-bit multiplier
  localparam [CNT_W-1:0] QREM_CNT = 1;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [FIELD_W-1:0] FIELD_ONE = 1;

  // OPERATION KINDS
  localparam [1:0] KIND_RDIV = 2'd0;
  localparam [1:0] KIND_QREM = 2'd1;
  localparam [1:0] KIND_DECOMP = 2'd2;

  reg     [      LOGN_W-1:0] rows_log_reg        [0:1];
  reg     [       CNT_W-1:0] last_limb_reg       [0:1];
  reg     [             1:0] kind_reg            [0:1];
  reg     [      WORD_W-1:0] q_reg               [0:1];
  reg     [      WORD_W-1:0] imm_reg             [0:1];
  reg     [        MU_W-1:0] mu_reg              [0:1];
  reg     [     FIELD_W-1:0] base_log_reg        [0:1];
  reg     [     FIELD_W-1:0] levels_reg          [0:1];
  reg     [     FIELD_W-1:0] window_bits_reg     [0:1];
  reg     [       RES_W-1:0] q_res_reg           [0:1];
  reg     [      WORD_W-1:0] imm_eff_reg         [0:1];
  reg     [       RES_W-1:0] imm_res_reg         [0:1];
  reg     [      WORD_W-1:0] half_reg            [0:1];
  reg     [       RES_W-1:0] half_res_reg        [0:1];
  reg     [      WORD_W-1:0] offset_reg          [0:1];
  reg     [       RES_W-1:0] offset_res_reg      [0:1];
  reg     [       RES_W-1:0] wrap_res_reg        [0:1];
  reg     [      WORD_W-1:0] half_base_reg       [0:1];
  reg     [       RES_W-1:0] half_base_res_reg   [0:1];

  // RESIDUES CARRIED FROM THE EXPANDER
  reg     [       RES_W-1:0] q_carried_reg       [0:1];
  reg     [       RES_W-1:0] mu_carried_reg      [0:1];
  reg     [       RES_W-1:0] imm_carried_reg     [0:1];
  reg     [             1:0] guard_err_reg;

  // SETUP PIPELINE
  reg     [SETUP_STAGES-1:0] setup_valid_reg;
  reg     [SETUP_STAGES-1:0] setup_slot_reg;
  reg     [      WORD_W-1:0] setup_imm_reg;
  reg     [      WORD_W-1:0] setup_half_reg;
  reg     [      WORD_W-1:0] setup_offset_reg;
  reg     [      WORD_W-1:0] setup_wrap_reg;
  reg     [      WORD_W-1:0] setup_half_base_reg;

  wire                       accept;
  wire                       accept_slot;
  wire                       accept_halt;
  wire    [   `LMF_OP_W-1:0] op;
  wire    [      LOGN_W-1:0] logn;
  wire    [       CNT_W-1:0] cnt;
  wire    [      WORD_W-1:0] imm;
  wire    [     FIELD_W-1:0] base_log;
  wire    [     FIELD_W-1:0] levels;
  wire    [   2*FIELD_W-1:0] window;
  wire    [            63:0] mu;
  reg                        op_known;
  reg     [             1:0] op_kind;
  wire                       decomp_ok;
  wire                       supported;
  integer                    digit;
  integer                    base_value;

  // DECODE
  assign op = `LMF_UOP_OP(iss_uop);
  assign logn = `LMF_UOP_LOGN(iss_uop);
  assign cnt = `LMF_UOP_CNT(iss_uop);
  assign imm = `LMF_UOP_IMM(iss_uop);
  assign mu = `LMF_UOP_MU(iss_uop);
  assign base_log = imm[FIELD_W-1:0];
  assign levels = imm[8+:FIELD_W];
  assign window = base_log * levels;

  always @* begin
    op_known = 1'b1;
    op_kind  = KIND_RDIV;
    case (op)
      `LMF_OP_RDIV:   op_kind = KIND_RDIV;
      `LMF_OP_QREM:   op_kind = KIND_QREM;
      `LMF_OP_DECOMP: op_kind = KIND_DECOMP;
      default:        op_known = 1'b0;
    endcase
  end

  // The digit count is the length of the destination run, so IMM must agree with CNT.
  assign decomp_ok = (base_log != {FIELD_W{1'b0}}) && (base_log <= BASE_LOG_MAX)
      && (levels == {2'b00, cnt} + 5'd1) && (window <= WINDOW_MAX);

  assign supported = op_known && (logn >= LOGN_MIN) && (logn <= LOGN_MAX)
      && (logn >= LANE_LOG_W + ROWS_LOG_MIN) && (mu[63:MU_W] == {(64 - MU_W) {1'b0}})
      && ((op_kind != KIND_QREM) || (cnt == QREM_CNT))
      && ((op_kind != KIND_DECOMP) || decomp_ok);

  // SLOTS
  lmf_mau_slots u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .iss_valid  (iss_valid),
      .iss_ready  (iss_ready),
      .iss_ctx    (`LMF_UOP_CTX(iss_uop)),
      .iss_tag    (iss_tag),
      .iss_bad    (!supported),
      .cpl_valid  (cpl_valid),
      .cpl_tag    (cpl_tag),
      .cpl_status (cpl_status),
      .kill_valid (kill_valid),
      .kill_ctx   (kill_ctx),
      .kill_ack   (kill_ack),
      .accept     (accept),
      .accept_slot(accept_slot),
      .accept_halt(accept_halt),
      .setup_done (setup_valid_reg[SETUP_STAGES-1]),
      .setup_slot (setup_slot_reg[SETUP_STAGES-1]),
      .setup_err  (1'b0),
      .slot_valid (slot_valid),
      .slot_older (slot_older),
      .slot_halt  (slot_halt),
      .slot_ready (slot_ready),
      .slot_tag   (slot_tag),
      .streams_fin(streams_fin),
      .busy       (busy),
      .set_residue(set_residue | guard_err_reg),
      .set_uncorr (set_uncorr),
      .set_fatal  (set_fatal)
  );

  // NEW OPERATION
  assign new_valid = accept;
  assign new_slot = accept_slot;
  assign new_halt = accept_halt;
  assign new_rows_log = logn - LANE_LOG_W;
  assign new_last_limb = cnt;
  assign new_tag = iss_tag;

  always @(posedge clk) begin
    if (accept) begin
      rows_log_reg[accept_slot] <= new_rows_log;
      last_limb_reg[accept_slot] <= cnt;
      kind_reg[accept_slot] <= op_kind;
      q_reg[accept_slot] <= `LMF_UOP_Q(iss_uop);
      q_carried_reg[accept_slot] <= `LMF_UOP_QRES(iss_uop);
      mu_carried_reg[accept_slot] <= `LMF_UOP_MRES(iss_uop);
      imm_carried_reg[accept_slot] <= `LMF_UOP_IRES(iss_uop);
      imm_reg[accept_slot] <= imm;
      mu_reg[accept_slot] <= mu[MU_W-1:0];
      base_log_reg[accept_slot] <= base_log;
      levels_reg[accept_slot] <= levels;
      window_bits_reg[accept_slot] <= (op_kind == KIND_DECOMP) ? window[FIELD_W-1:0]
                                                                : {FIELD_W{1'b0}};
    end
  end

  // CONSTANT SETUP
  // For decomposition IMM becomes B^l, and H holds B/2 in each of the l digit positions, so
  // that the digits of v + H less B/2 are the signed digits of v.
  wire               early_slot = setup_slot_reg[0];
  wire [        1:0] early_kind = kind_reg[early_slot];
  wire [FIELD_W-1:0] early_base = base_log_reg[early_slot];
  wire [FIELD_W-1:0] early_levels = levels_reg[early_slot];
  wire [FIELD_W-1:0] early_window_bits = window_bits_reg[early_slot];
  reg  [ WORD_W-1:0] offset_next;
  wire               late_slot = setup_slot_reg[1];
  wire [  RES_W-1:0] late_q_res = q_carried_reg[late_slot];
  wire [  RES_W-1:0] imm_res;
  wire [  RES_W-1:0] window_imm_res;
  reg  [  RES_W-1:0] half_res;
  wire [  RES_W-1:0] offset_res;
  wire [  RES_W-1:0] wrap_res;
  wire [  RES_W-1:0] half_base_res;

  always @* begin
    offset_next = {WORD_W{1'b0}};
    base_value  = {{(32 - FIELD_W) {1'b0}}, early_base};
    for (digit = 0; digit < DIGITS_MAX; digit = digit + 1) begin
      if (digit < early_levels) begin
        offset_next = offset_next | (WORD_ONE << (base_value * digit + base_value - 1));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_valid_reg <= {SETUP_STAGES{1'b0}};
    end else begin
      setup_valid_reg <= {setup_valid_reg[SETUP_STAGES-2:0], accept};
    end
  end

  always @(posedge clk) begin
    setup_slot_reg <= {setup_slot_reg[SETUP_STAGES-2:0], accept_slot};
    setup_imm_reg <= (early_kind == KIND_DECOMP) ? (WORD_ONE << early_window_bits)
                                                  : imm_reg[early_slot];
    setup_half_reg <= (early_kind == KIND_QREM) ? {WORD_W{1'b0}} : (q_reg[early_slot] >> 1);
    setup_offset_reg <= (early_kind == KIND_DECOMP) ? offset_next : {WORD_W{1'b0}};
    setup_wrap_reg <= WORD_ONE << early_window_bits;
    setup_half_base_reg <= WORD_ONE << (early_base - FIELD_ONE);
  end

  // The multiplier of RDIV and QREM keeps the residue carried with IMM. Only B^l of a
  // decomposition is formed here, from the guarded field registers.
  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_window_imm_res (
      .value  (setup_imm_reg),
      .residue(window_imm_res)
  );

  assign imm_res = (kind_reg[late_slot] == KIND_DECOMP) ? window_imm_res
                                                         : imm_carried_reg[late_slot];

  // floor(q/2) of an odd q has the residue (res(q) - 1) * 64, because 64 is the inverse of 2
  // modulo 127. Taking it from the carried residue leaves the half register checked too.
  reg [RES_W+5:0] half_scaled;
  reg [  RES_W:0] half_sum;

  always @* begin
    half_scaled = {((late_q_res == {RES_W{1'b0}}) ? 7'd126 : (late_q_res - 7'd1)), 6'd0};
    half_sum = {1'b0, half_scaled[RES_W-1:0]} + {2'b00, half_scaled[RES_W+:RES_W-1]};
    half_res = half_sum[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, half_sum[RES_W]};
    if (half_res == 7'd127) half_res = {RES_W{1'b0}};
    if (kind_reg[late_slot] == KIND_QREM) half_res = {RES_W{1'b0}};
  end

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_offset_res (
      .value  (setup_offset_reg),
      .residue(offset_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_wrap_res (
      .value  (setup_wrap_reg),
      .residue(wrap_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_half_base_res (
      .value  (setup_half_base_reg),
      .residue(half_base_res)
  );

  always @(posedge clk) begin
    if (setup_valid_reg[SETUP_STAGES-1]) begin
      q_res_reg[late_slot]         <= late_q_res;
      imm_eff_reg[late_slot]       <= setup_imm_reg;
      imm_res_reg[late_slot]       <= imm_res;
      half_reg[late_slot]          <= setup_half_reg;
      half_res_reg[late_slot]      <= half_res;
      offset_reg[late_slot]        <= setup_offset_reg;
      offset_res_reg[late_slot]    <= offset_res;
      wrap_res_reg[late_slot]      <= wrap_res;
      half_base_reg[late_slot]     <= setup_half_base_reg;
      half_base_res_reg[late_slot] <= half_base_res;
    end
  end

  // CONSTANT GUARD
  // Held constants are compared with the residues carried from the expander, and the decomposition
  // fields, which are copies of IMM bits, with the IMM register itself. A mismatch fails the
  // operation in the cycle after next.
  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_guard
      wire [    RES_W-1:0] held_q_res;
      wire [    RES_W-1:0] held_mu_res;
      wire [    RES_W-1:0] held_imm_res;
      wire [2*FIELD_W-1:0] held_window;
      wire                 fields_bad;

      lmf_res127 #(
          .WIDTH(WORD_W)
      ) u_held_q_res (
          .value  (q_reg[index]),
          .residue(held_q_res)
      );

      lmf_res127 #(
          .WIDTH(MU_W)
      ) u_held_mu_res (
          .value  (mu_reg[index]),
          .residue(held_mu_res)
      );

      lmf_res127 #(
          .WIDTH(WORD_W)
      ) u_held_imm_res (
          .value  (imm_reg[index]),
          .residue(held_imm_res)
      );

      assign held_window = base_log_reg[index] * levels_reg[index];
      assign fields_bad = (base_log_reg[index] != imm_reg[index][FIELD_W-1:0])
          || (levels_reg[index] != imm_reg[index][8+:FIELD_W])
          || ({{FIELD_W{1'b0}}, window_bits_reg[index]} != ((kind_reg[index] == KIND_DECOMP) ?
                                          held_window : {(2 * FIELD_W) {1'b0}}));

      always @(posedge clk) begin
        if (!rst_n) begin
          guard_err_reg[index] <= 1'b0;
        end else begin
          guard_err_reg[index] <= slot_valid[index] && ((held_q_res != q_carried_reg[index])
              || (held_mu_res != mu_carried_reg[index]) || (held_imm_res != imm_carried_reg[index])
              || fields_bad);
        end
      end
    end
  endgenerate

  // SLOT OUTPUTS
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_slot
      assign slot_rows_log[index*LOGN_W+:LOGN_W]      = rows_log_reg[index];
      assign slot_last_limb[index*CNT_W+:CNT_W]       = last_limb_reg[index];
      assign slot_fixed[index]                        = (kind_reg[index] != KIND_RDIV);
      assign slot_kind[index*2+:2]                    = kind_reg[index];
      assign slot_q[index*WORD_W+:WORD_W]             = q_reg[index];
      assign slot_q_res[index*RES_W+:RES_W]           = q_res_reg[index];
      assign slot_imm[index*WORD_W+:WORD_W]           = imm_eff_reg[index];
      assign slot_imm_res[index*RES_W+:RES_W]         = imm_res_reg[index];
      assign slot_half[index*WORD_W+:WORD_W]          = half_reg[index];
      assign slot_half_res[index*RES_W+:RES_W]        = half_res_reg[index];
      assign slot_mu[index*MU_W+:MU_W]                = mu_reg[index];
      assign slot_m[index*M_W+:M_W]                   = mu_reg[index][MU_W-1:MU_W-M_W];
      assign slot_offset[index*WORD_W+:WORD_W]        = offset_reg[index];
      assign slot_offset_res[index*RES_W+:RES_W]      = offset_res_reg[index];
      assign slot_window_bits[index*FIELD_W+:FIELD_W] = window_bits_reg[index];
      assign slot_wrap_res[index*RES_W+:RES_W]        = wrap_res_reg[index];
      assign slot_base_log[index*FIELD_W+:FIELD_W]    = base_log_reg[index];
      assign slot_levels[index*FIELD_W+:FIELD_W]      = levels_reg[index];
      assign slot_half_base[index*WORD_W+:WORD_W]     = half_base_reg[index];
      assign slot_half_base_res[index*RES_W+:RES_W]   = half_base_res_reg[index];
    end
  endgenerate

endmodule
