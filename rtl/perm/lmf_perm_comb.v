// Row merge of the permutation unit, then a checked negation and a checked subtraction per lane.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_comb #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation
    input wire                   op_coef,
    input wire                   op_sub,
    input wire [`LMF_WORD_W-1:0] op_q,

    // rotated rows
    input wire                                    in_valid,
    input wire [           LANES*`LMF_LANE_W-1:0] in_lanes,
    input wire [LANES*`LMF_PERM_TAG_W(LANES)-1:0] in_side,
    input wire [     `LMF_PERM_META_W(LANES)-1:0] in_meta,

    // results
    output wire                                     out_valid,
    output wire [            LANES*`LMF_LANE_W-1:0] out_lanes,
    output wire [LANES*`LMF_PERM_PIDX_W(LANES)-1:0] out_pidx,
    output wire [                            LANES-1:0] out_drop,
    output wire [      `LMF_PERM_META_W(LANES)-1:0] out_meta,
    output wire                                     err,
    output wire                                     busy
);

  localparam LANE_LOG = $clog2(LANES);
  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam TAG_W = `LMF_PERM_TAG_W(LANES);
  localparam LANE_W = `LMF_LANE_W;
  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam POISON = LANE_W - 1;
  localparam FIRST_META_W = 2 + PIDX_W + LANE_W;
  localparam SECOND_META_W = 2 + PIDX_W;

  /* verilator lint_off UNUSEDPARAM */
  // Each stage reads only its own fields of the row control.
  `include "lmf_perm_meta.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [ROW_BITS-1:0] prev_reg;
  reg                 prev_neg_reg;
  reg  [ROW_BITS-1:0] hold_reg;
  reg  [         2:0] row_valid_reg;
  reg  [  META_W-1:0] row_meta_reg  [0:2];
  reg                 emit_reg;
  reg                 err_reg;
  reg  [   LANES-1:0] tag_bad_reg;

  wire                emit;
  wire [   LANES-1:0] below;
  wire [   LANES-1:0] lane_err;

  assign emit  = in_valid && in_meta[M_EMIT];
  assign below = ~({LANES{1'b1}} << in_meta[M_SPLIT+:LANE_LOG]);

  // HELD ROWS
  // The previous rotated row supplies the lanes below the split. A MONO_SUB source row is held
  // until the row that completes its result arrives, which is always the next data row.
  always @(posedge clk) begin
    if (in_valid && in_meta[M_SUBTRAHEND]) begin
      hold_reg <= in_lanes;
    end
    if (in_valid && !in_meta[M_SUBTRAHEND]) begin
      prev_reg <= in_lanes;
      prev_neg_reg <= in_meta[M_NEG];
    end
  end

  // LANES
  // The merge cycle registers the operands of both subtractors, which take their inputs
  // straight into their adders.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire lower = !op_coef && below[lane];
      wire [       LANE_W-1:0] word = lower ? prev_reg[lane*LANE_W+:LANE_W]
                                            : in_lanes[lane*LANE_W+:LANE_W];
      wire [TAG_W-1:0] tag = in_side[lane*TAG_W+:TAG_W];
      wire tag_bad = op_coef && (^tag);
      wire neg = op_coef ? tag[TAG_W-2] : (lower ? prev_neg_reg : in_meta[M_NEG]);
      reg [WORD_W-1:0] a_reg;
      reg [RES_W-1:0] a_res_reg;
      reg [WORD_W-1:0] b_reg;
      reg [RES_W-1:0] b_res_reg;
      reg [FIRST_META_W-1:0] meta_reg;
      wire first_valid;
      wire [WORD_W-1:0] first_result;
      wire [RES_W-1:0] first_res;
      wire [FIRST_META_W-1:0] first_meta;
      wire first_err;
      wire [LANE_W-1:0] first_held = first_meta[LANE_W-1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      // Result rows are tracked by the row control, which also carries the rows without results.
      wire second_valid;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WORD_W-1:0] second_result;
      wire [RES_W-1:0] second_res;
      wire [SECOND_META_W-1:0] second_meta;
      wire second_err;

      // x - 0, or 0 - x for a negated word; the held word is s for MONO_SUB and 0 otherwise
      always @(posedge clk) begin
        a_reg <= neg ? {WORD_W{1'b0}} : word[WORD_W-1:0];
        a_res_reg <= neg ? {RES_W{1'b0}} : word[WORD_W+:RES_W];
        b_reg <= neg ? word[WORD_W-1:0] : {WORD_W{1'b0}};
        b_res_reg <= neg ? word[WORD_W+:RES_W] : {RES_W{1'b0}};
        meta_reg <= {
          word[POISON],
          tag_bad,
          tag[PIDX_W-1:0],
          op_sub ? hold_reg[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}}
        };
      end

      lmf_modsub #(
          .STAGES    (1),
          .META_WIDTH(FIRST_META_W)
      ) u_negate (
          .clk           (clk),
          .rst_n         (rst_n),
          .in_valid      (emit_reg),
          .in_a          (a_reg),
          .in_a_res      (a_res_reg),
          .in_b          (b_reg),
          .in_b_res      (b_res_reg),
          .in_q          (op_q),
          .in_meta       (meta_reg),
          .out_valid     (first_valid),
          .out_result    (first_result),
          .out_result_res(first_res),
          .out_meta      (first_meta),
          .out_err       (first_err)
      );

      // t - s
      lmf_modsub #(
          .STAGES    (1),
          .META_WIDTH(SECOND_META_W)
      ) u_subtract (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(first_valid),
          .in_a(first_result),
          .in_a_res(first_res),
          .in_b(first_held[WORD_W-1:0]),
          .in_b_res(first_held[WORD_W+:RES_W]),
          .in_q(op_q),
          .in_meta({
            first_meta[FIRST_META_W-1] | first_held[POISON], first_meta[LANE_W+:PIDX_W+1]
          }),
          .out_valid(second_valid),
          .out_result(second_result),
          .out_result_res(second_res),
          .out_meta(second_meta),
          .out_err(second_err)
      );

      assign out_lanes[lane*LANE_W+:LANE_W] = {
        second_meta[SECOND_META_W-1], second_res, second_result
      };
      assign out_pidx[lane*PIDX_W+:PIDX_W] = second_meta[PIDX_W-1:0];
      assign out_drop[lane] = second_meta[PIDX_W];
      // TAG PARITY
      // The sign and page of an AUTO_COEF word cross the network and the rotator without a
      // residue, so a parity bit rides with them and is checked where they enter the subtractor.
      // A lane with a bad tag fails the operation and is not written, because its page index may
      // name a page outside the destination.
      always @(posedge clk) begin
        if (!rst_n) tag_bad_reg[lane] <= 1'b0;
        else tag_bad_reg[lane] <= emit && tag_bad;
      end

      assign lane_err[lane] = first_err || second_err || tag_bad_reg[lane];
    end
  endgenerate

  // ROW CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 3'b000;
      emit_reg <= 1'b0;
      err_reg <= 1'b0;
    end else begin
      row_valid_reg <= {row_valid_reg[1:0], in_valid};
      emit_reg <= emit;
      err_reg <= |lane_err;
    end
  end

  always @(posedge clk) begin
    row_meta_reg[0] <= in_meta;
    row_meta_reg[1] <= row_meta_reg[0];
    row_meta_reg[2] <= row_meta_reg[1];
  end

  assign out_valid = row_valid_reg[2];
  assign out_meta = row_meta_reg[2];
  assign err = err_reg;
  assign busy = |row_valid_reg;

endmodule
