// Read sequencer of the permutation unit: source rows in operation order, credits and read port.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_gen #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation
    input wire                            op_accept,
    input wire                            op_start,
    input wire                            op_stop,
    input wire                            op_eval,
    input wire                            op_coef,
    input wire                            op_mono,
    input wire                            op_sub,
    input wire                            op_extract,
    input wire [          `LMF_CNT_W-1:0] op_cnt,
    input wire [                     3:0] op_rows_log,
    input wire [                    15:0] op_imm_low,
    input wire [                    15:0] op_c0,
    input wire [       $clog2(LANES)-1:0] op_kappa,
    input wire [       $clog2(LANES)-1:0] op_a_lane,
    input wire [`LMF_PERM_ROW_W(LANES):0] op_a_row,

    // page tables
    input  wire [                        1:0] buf_ready,
    input  wire [           2*`LMF_CNT_W-1:0] buf_limb,
    output wire                               src_buf,
    output wire [`LMF_PERM_PIDX_W(LANES)-1:0] src_idx,
    input  wire [            `LMF_PAGE_W-1:0] src_page,
    output wire [               `LMF_CNT_W:0] gen_limb,
    output wire [                        1:0] users_zero,
    input  wire                               users_dec,
    input  wire                               users_dec_parity,

    // write credits and staging groups
    input wire credit_ok,
    output wire credit_take,
    input wire alloc_ok,
    input wire [1:0] alloc_group,
    output wire alloc,

    // scratchpad read port
    output wire                   spm_req_valid,
    input  wire                   spm_req_ready,
    output wire [`LMF_BANK_W-1:0] spm_req_bank,
    output wire [`LMF_PAGE_W-1:0] spm_req_page,
    input  wire                   spm_rsp_valid,

    // arriving rows
    output wire                               rd_arrive,
    output wire [`LMF_PERM_META_W(LANES)-1:0] rd_meta,

    output wire gen_done,
    output wire busy
);

  localparam LANE_LOG = $clog2(LANES);
  localparam ROW_W = `LMF_PERM_ROW_W(LANES);
  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam CNT_W = `LMF_CNT_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam USERS_W = 7;
  localparam [LANE_LOG-1:0] LANE_LAST = {LANE_LOG{1'b1}};
  localparam [LANE_LOG-1:0] LANE_ZERO = {LANE_LOG{1'b0}};
  localparam [ROW_W:0] ROW_ONE = 1;

  /* verilator lint_off UNUSEDPARAM */
  // Each stage reads only its own fields of the row control.
  `include "lmf_perm_meta.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIFO_W = PAGE_W + BANK_W + META_W;

  // STATES
  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_LIMB = 3'd1;
  localparam [2:0] G_WAIT = 3'd2;
  localparam [2:0] G_STEP = 3'd3;
  localparam [2:0] G_DONE = 3'd4;

  function automatic [ROW_W-1:0] reverse_row;
    input [ROW_W-1:0] value;
    integer position;
    begin
      for (position = 0; position < ROW_W; position = position + 1) begin
        reverse_row[position] = value[ROW_W-1-position];
      end
    end
  endfunction

  // SEQUENCE STATE
  reg     [             2:0] state_reg;
  reg     [         CNT_W:0] limb_reg;
  reg     [         ROW_W:0] step_reg;
  reg     [         ROW_W:0] last_step_reg;
  reg     [         ROW_W:0] virtual_row_reg;
  reg                        descend_reg;
  reg                        prime_reg;
  reg                        subtrahend_reg;
  reg     [    LANE_LOG-1:0] rot_reg;
  reg     [    LANE_LOG-1:0] split_reg;

  // ADDRESS PIPELINE
  reg                        g1_valid_reg;
  reg     [      META_W-1:0] g1_meta_reg;
  reg     [       ROW_W-1:0] g1_row_reg;
  reg                        g2_valid_reg;
  reg     [      META_W-1:0] g2_meta_reg;
  reg     [       ROW_W-1:0] g2_row_reg;
  reg     [            15:0] g2_product_reg;
  reg                        g3_valid_reg;
  reg     [      META_W-1:0] g3_meta_reg;
  reg     [       ROW_W-1:0] g3_row_reg;

  // READ PORT
  reg                        req_valid_reg;
  reg     [      PAGE_W-1:0] req_page_reg;
  reg     [      BANK_W-1:0] req_bank_reg;
  reg     [      META_W-1:0] req_meta_reg;
  reg     [             1:0] group_reg;
  reg     [      RD_LAT-1:0] pipe_valid_reg;
  reg     [      META_W-1:0] pipe_meta_reg     [0:RD_LAT-1];

  // TABLE USERS
  reg     [     USERS_W-1:0] users_reg         [       0:1];

  wire    [       ROW_W-1:0] row_mask;
  wire    [         ROW_W:0] virtual_mask;
  wire    [            15:0] index_mask;
  wire    [            15:0] sample;
  wire                       limb_ready;
  wire                       room;
  wire                       launch;
  wire                       launch_subtrahend;
  wire                       launch_end;
  wire                       limb_end;
  wire    [       ROW_W-1:0] dst_row;
  wire    [       ROW_W-1:0] src_row;
  wire                       neg;
  wire                       emit;
  reg     [      META_W-1:0] launch_meta;
  wire    [            15:0] eval_sum;
  wire    [    LANE_LOG-1:0] eval_u;
  wire    [    LANE_LOG-1:0] eval_rot;
  wire    [       ROW_W-1:0] eval_src;
  wire    [      META_W-1:0] g3_meta_next;
  wire                       fifo_unused_ready;
  wire                       head_valid;
  wire    [      FIFO_W-1:0] head;
  wire    [FIFO_COUNT_W-1:0] fifo_count;
  wire    [      META_W-1:0] head_meta;
  wire                       need_credit;
  wire                       need_alloc;
  wire                       req_free;
  wire                       issue;
  wire                       drop;
  wire    [             1:0] in_flight;
  integer                    stage;
  integer                    parity;

  // MASKS
  assign row_mask = {ROW_W{1'b1}} >> (ROW_W[3:0] - op_rows_log);
  assign virtual_mask = {row_mask, 1'b1};
  assign index_mask = {row_mask, {LANE_LOG{1'b1}}};
  assign sample = (op_imm_low + {{(16 - CNT_W - 1) {1'b0}}, limb_reg}) & index_mask;

  // STEP FIELDS
  // MONO and EXTRACT read virtual rows modulo 2R; the upper half holds the negated limb. A
  // MONO_SUB step reads the unshifted source row of the result row before the row that ends it.
  assign limb_ready = buf_ready[limb_reg[0]]
      && (buf_limb[limb_reg[0]*CNT_W+:CNT_W] == limb_reg[CNT_W-1:0]);
  assign in_flight = {1'b0, g1_valid_reg} + {1'b0, g2_valid_reg} + {1'b0, g3_valid_reg};
  assign room = ({1'b0, fifo_count} + {{(FIFO_COUNT_W - 1) {1'b0}}, in_flight}) < FIFO_DEPTH;
  assign launch = (state_reg == G_STEP) && !op_stop && room;
  assign launch_subtrahend = subtrahend_reg;
  assign dst_row = prime_reg ? step_reg[ROW_W-1:0] - 1'b1 : step_reg[ROW_W-1:0];
  assign src_row = (op_mono || op_extract) ? (launch_subtrahend ? dst_row : (virtual_row_reg[ROW_W-1:0] & row_mask))
                                           : step_reg[ROW_W-1:0];
  assign neg = (op_mono || op_extract) && !launch_subtrahend && virtual_row_reg[op_rows_log];
  assign emit = !op_coef && !launch_subtrahend && ((step_reg != {(ROW_W + 1) {1'b0}}) || !prime_reg);
  assign launch_end = launch && !launch_subtrahend;
  assign limb_end = launch_end && (step_reg == last_step_reg);

  always @* begin
    launch_meta = {META_W{1'b0}};
    launch_meta[M_SUBTRAHEND] = launch_subtrahend;
    launch_meta[M_EMIT] = emit;
    launch_meta[M_NEG] = neg;
    launch_meta[M_PARITY] = limb_reg[0];
    launch_meta[M_LAST] = ((step_reg[ROW_W-1:0] | {{(ROW_W - 2) {1'b0}}, 2'b11}) == row_mask);
    launch_meta[M_SLOT+:2] = step_reg[1:0];
    launch_meta[M_BANK+:2] = dst_row[1:0];
    launch_meta[M_PIDX+:PIDX_W] = dst_row[ROW_W-1:2];
    launch_meta[M_ROT+:LANE_LOG] = launch_subtrahend ? LANE_ZERO : rot_reg;
    launch_meta[M_SPLIT+:LANE_LOG] = split_reg;
  end

  // SEQUENCE
  always @(posedge clk) begin
    if (!rst_n || op_accept) begin
      state_reg <= G_IDLE;
      limb_reg  <= {(CNT_W + 1) {1'b0}};
    end else begin
      case (state_reg)
        G_IDLE:  if (op_start) state_reg <= op_stop ? G_DONE : G_LIMB;
        G_LIMB:  state_reg <= op_stop ? G_DONE : G_WAIT;
        G_WAIT: begin
          if (op_stop) state_reg <= G_DONE;
          else if (limb_ready) state_reg <= G_STEP;
        end
        G_STEP: begin
          if (op_stop) begin
            state_reg <= G_DONE;
          end else if (limb_end) begin
            limb_reg  <= limb_reg + 1'b1;
            state_reg <= (limb_reg == {1'b0, op_cnt}) ? G_DONE : G_LIMB;
          end
        end
        G_DONE:  ;
        default: state_reg <= G_IDLE;
      endcase
    end
  end

  // Per-limb setup: the first virtual row, the direction and the priming read.
  always @(posedge clk) begin
    if (state_reg == G_LIMB) begin
      step_reg <= {(ROW_W + 1) {1'b0}};
      if (op_extract) begin
        prime_reg <= (sample[LANE_LOG-1:0] != LANE_LAST);
        split_reg <= (sample[LANE_LOG-1:0] != LANE_LAST) ? sample[LANE_LOG-1:0] + 1'b1 : LANE_ZERO;
        rot_reg <= sample[LANE_LOG-1:0];
        virtual_row_reg <= {1'b0, sample[15:LANE_LOG]};
        descend_reg <= 1'b1;
        last_step_reg <= {1'b0, row_mask} + ((sample[LANE_LOG-1:0] != LANE_LAST) ? ROW_ONE : {(ROW_W + 1) {1'b0}});
        subtrahend_reg <= 1'b0;
      end else if (op_mono) begin
        prime_reg <= (op_a_lane != LANE_ZERO);
        split_reg <= op_a_lane;
        rot_reg <= op_a_lane;
        virtual_row_reg <= ({(ROW_W + 1) {1'b0}} - op_a_row - ((op_a_lane != LANE_ZERO) ? ROW_ONE
                                                                                   : {(ROW_W + 1) {1'b0}}))
            & virtual_mask;
        descend_reg <= 1'b0;
        last_step_reg <= {1'b0, row_mask} + ((op_a_lane != LANE_ZERO) ? ROW_ONE : {(ROW_W + 1) {1'b0}});
        subtrahend_reg <= op_sub && (op_a_lane == LANE_ZERO);
      end else begin
        prime_reg <= 1'b0;
        split_reg <= LANE_ZERO;
        rot_reg <= LANE_ZERO;
        virtual_row_reg <= {(ROW_W + 1) {1'b0}};
        descend_reg <= 1'b0;
        last_step_reg <= {1'b0, row_mask};
        subtrahend_reg <= 1'b0;
      end
    end else if (launch) begin
      if (launch_subtrahend) begin
        subtrahend_reg <= 1'b0;
      end else begin
        step_reg <= step_reg + 1'b1;
        virtual_row_reg <= (descend_reg ? virtual_row_reg - ROW_ONE : virtual_row_reg + ROW_ONE) & virtual_mask;
        subtrahend_reg <= op_sub;
      end
    end
  end

  // ADDRESS PIPELINE
  // AUTO_EVAL reads, for result row j, source row brv(v) with v + u R = k brv(j) + (k - 1) / 2
  // modulo N, and rotates by -u k^-1. The left-aligned form brv(j) << (16 - log N) is the
  // reversal of j over the widest row index.
  assign eval_sum = g2_product_reg + op_c0;
  assign eval_u = eval_sum[15:ROW_W];
  assign eval_src = reverse_row(eval_sum[ROW_W-1:0]);
  assign eval_rot = LANE_ZERO - op_kappa * eval_u;

  assign g3_meta_next = op_eval ? {g2_meta_reg[META_W-1:M_ROT+LANE_LOG], eval_rot, g2_meta_reg[M_ROT-1:0]}
                                : g2_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_valid_reg <= 1'b0;
      g2_valid_reg <= 1'b0;
      g3_valid_reg <= 1'b0;
    end else begin
      g1_valid_reg <= launch;
      g2_valid_reg <= g1_valid_reg;
      g3_valid_reg <= g2_valid_reg;
    end
  end

  always @(posedge clk) begin
    g1_meta_reg <= launch_meta;
    g1_row_reg <= src_row;
    g2_meta_reg <= g1_meta_reg;
    g2_row_reg <= g1_row_reg;
    g2_product_reg <= op_imm_low * {{(16 - ROW_W) {1'b0}}, reverse_row(g1_row_reg)};
    g3_meta_reg <= g3_meta_next;
    g3_row_reg <= op_eval ? eval_src : g2_row_reg;
  end

  // SOURCE PAGE
  assign src_buf = !op_extract && g3_meta_reg[M_PARITY];
  assign src_idx = g3_row_reg[ROW_W-1:2];

  lmf_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_requests (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(g3_valid_reg),
      .s_ready(fifo_unused_ready),
      .s_data ({src_page, g3_row_reg[1:0], g3_meta_reg}),
      .m_valid(head_valid),
      .m_ready(issue || drop),
      .m_data (head),
      .count  (fifo_count)
  );

  // READ PORT
  // A row that ends a result row takes a write-buffer credit before it is read, and the first
  // row of an AUTO_COEF group takes a staging group.
  assign head_meta = head[META_W-1:0];
  assign need_credit = head_meta[M_EMIT];
  assign need_alloc = op_coef && (head_meta[M_SLOT+:2] == 2'b00);
  assign req_free = !req_valid_reg || spm_req_ready;
  assign issue = head_valid && !op_stop && req_free && (!need_credit || credit_ok)
      && (!need_alloc || alloc_ok);
  assign drop = head_valid && op_stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      group_reg <= 2'b00;
    end else begin
      if (issue) req_valid_reg <= 1'b1;
      else if (spm_req_ready) req_valid_reg <= 1'b0;
      if (op_start || op_stop) group_reg <= 2'b00;
      else if (issue && need_alloc) group_reg <= alloc_group;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      req_page_reg <= head[FIFO_W-1-:PAGE_W];
      req_bank_reg <= head[META_W+:BANK_W];
      req_meta_reg <= head_meta;
      req_meta_reg[M_GROUP+:2] <= need_alloc ? alloc_group : group_reg;
    end
  end

  // READ META PIPE
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {RD_LAT{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[RD_LAT-2:0], req_valid_reg && spm_req_ready};
    end
  end

  always @(posedge clk) begin
    pipe_meta_reg[0] <= req_meta_reg;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      pipe_meta_reg[stage] <= pipe_meta_reg[stage-1];
    end
  end

  // TABLE USERS
  always @(posedge clk) begin
    if (!rst_n || op_accept) begin
      users_reg[0] <= {USERS_W{1'b0}};
      users_reg[1] <= {USERS_W{1'b0}};
    end else begin
      for (parity = 0; parity < 2; parity = parity + 1) begin
        users_reg[parity] <= users_reg[parity]
            + ((launch && limb_reg[0] == parity[0]) ? {{(USERS_W - 1) {1'b0}}, 1'b1}
                                                    : {USERS_W{1'b0}})
            - ((users_dec && users_dec_parity == parity[0]) ? {{(USERS_W - 1) {1'b0}}, 1'b1}
                                                           : {USERS_W{1'b0}});
      end
    end
  end

  // OUTPUTS
  assign gen_limb = limb_reg;
  assign users_zero = {users_reg[1] == {USERS_W{1'b0}}, users_reg[0] == {USERS_W{1'b0}}};
  assign credit_take = issue && need_credit;
  assign alloc = issue && need_alloc;

  assign spm_req_valid = req_valid_reg;
  assign spm_req_bank = req_bank_reg;
  assign spm_req_page = req_page_reg;
  assign rd_arrive = spm_rsp_valid;
  assign rd_meta = pipe_meta_reg[RD_LAT-1];

  assign gen_done = (state_reg == G_DONE);
  assign busy = g1_valid_reg || g2_valid_reg || g3_valid_reg || head_valid || req_valid_reg
      || (|pipe_valid_reg);

endmodule
