// Twiddle loader: reads the table slot, fills lane vectors and queues row factors.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_twl #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // reading operation
    input  wire                   rd_start,
    input  wire                   rd_slot,
    input  wire                   rd_inverse,
    input  wire [`LMF_LOGN_W-1:0] rd_logn,
    input  wire [ `LMF_CNT_W-1:0] rd_cnt,
    input  wire                   rd_tw_slot,
    input  wire                   rd_done,
    input  wire [`LMF_WORD_W-1:0] rd_q,
    input  wire [`LMF_WORD_W-1:0] rd_qinv,
    output wire [            1:0] err_residue,
    output wire [            1:0] err_twiddle,
    output wire                   halted,

    // twiddle slot reads
    output wire                          tw_rd_valid,
    output wire                          tw_rd_slot,
    output wire [`LMF_NTT_TW_BEAT_W-1:0] tw_rd_beat,
    input  wire [   `LMF_AXI_DATA_W-1:0] tw_rd_data,
    input  wire [     16*`LMF_RES_W-1:0] tw_rd_res,
    input  wire                          tw_rd_uncorr,

    // read issuer
    input  wire [  `LMF_NTT_PASS_W-1:0] seq_pass,
    input  wire [                  1:0] lane_busy,
    output wire [                  1:0] lane_valid,
    output wire [2*`LMF_NTT_PASS_W-1:0] lane_pass,
    output wire                         rf_valid,
    output wire [  3*`LMF_NTT_TW_W-1:0] rf_data,
    input  wire                         rf_pop,

    // lane-vector writes
    output wire                        lw_valid,
    output wire                        lw_buffer,
    output wire                        lw_vector,
    output wire [                 3:0] lw_block,
    output wire [16*`LMF_NTT_TW_W-1:0] lw_data
);

  localparam LANE_LOG = $clog2(LANES);
  localparam BLOCKS = LANES / 16;
  localparam [3:0] BLOCK_LAST = BLOCKS[3:0] - 4'd1;
  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam TW_W = `LMF_NTT_TW_W;
  localparam PASS_W = `LMF_NTT_PASS_W;
  localparam GROUP_W = `LMF_NTT_GROUP_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam BEAT_W = `LMF_NTT_TW_BEAT_W;
  localparam WORDS = 16;
  localparam RD_LAT = `LMF_NTT_TW_RD_LAT;
  localparam RF_DEPTH = `LMF_NTT_RF_DEPTH;
  localparam RF_W = 3 * TW_W;
  localparam [3:0] RF_FULL = RF_DEPTH;
  localparam [3:0] LANE_LOG_BITS = LANE_LOG[3:0];
  localparam META_W = 2 * TW_W + 2;

  // READ KINDS
  localparam [1:0] K_HEADER = 2'd0;
  localparam [1:0] K_LANE = 2'd1;
  localparam [1:0] K_ROW = 2'd2;

  // OPERATION
  reg                       active_reg;
  reg                       op_reg;
  reg                       inverse_reg;
  reg     [`LMF_LOGN_W-1:0] logn_reg;
  reg     [      CNT_W-1:0] cnt_reg;
  reg                       slot_reg;
  reg     [            3:0] rows_log_reg;
  reg                       epoch_reg;

  // HEADER
  reg                       header_sent_reg;
  reg                       iota_valid_reg;
  reg     [       TW_W-1:0] iota_reg;

  // LANE LOADS
  reg     [     PASS_W-1:0] load_pass_reg;
  reg                       load_busy_reg;
  reg                       load_vector_reg;
  reg     [            3:0] load_block_reg;
  reg                       loads_done_reg;
  reg     [            1:0] lane_valid_reg;
  reg     [     PASS_W-1:0] lane_pass_reg                                 [         0:1];

  // ROW RECORDS
  reg     [     PASS_W-1:0] row_pass_reg;
  reg     [      CNT_W-1:0] row_limb_reg;
  reg     [    GROUP_W-1:0] row_group_reg;
  reg                       rows_done_reg;
  reg     [            3:0] rf_credit_reg;  // records stored or in flight

  // READ PIPELINE
  reg     [     RD_LAT-1:0] rd_valid_reg;
  reg     [            1:0] rd_kind_reg                                   [  0:RD_LAT-1];
  reg     [            5:0] rd_info_reg                                   [  0:RD_LAT-1];
  reg     [     RD_LAT-1:0] rd_epoch_reg;
  reg     [     RD_LAT-1:0] rd_op_reg;

  // ROW-FACTOR FIFO
  reg     [       RF_W-1:0] rf_mem_reg                                    [0:RF_DEPTH-1];
  reg     [            2:0] rf_head_reg;
  reg     [            2:0] rf_tail_reg;
  reg     [            3:0] rf_count_reg;

  reg     [            1:0] err_reg;
  reg     [            1:0] twiddle_err_reg;
  reg                       halted_reg;  // an uncorrectable beat was read

  wire    [     PASS_W-1:0] last_pass;
  wire    [            3:0] load_unused_count;
  wire                      load_unused_supported;
  wire                      load_unused_radix4;
  wire    [            3:0] load_unused_stage;
  wire    [            7:0] load_unused_row_base;
  wire    [            3:0] load_unused_row_log;
  wire    [            7:0] load_unused_total;
  wire                      row_unused_supported;
  wire    [            3:0] row_unused_count;
  wire    [            3:0] row_unused_stage;
  wire    [            7:0] row_unused_lane_base;
  wire    [            2:0] row_unused_lane_log;
  wire    [            7:0] row_unused_total;
  wire    [     PASS_W-1:0] load_fwd;
  wire    [     PASS_W-1:0] row_fwd;
  wire    [            7:0] load_lane_base;
  wire    [            2:0] load_lane_log;
  wire                      row_radix4;
  wire    [            7:0] row_base;
  wire    [            3:0] row_log;
  wire                      load_can_start;
  wire                      want_header;
  wire                      want_row;
  wire                      want_lane;
  wire                      issue_header;
  wire                      issue_row;
  wire                      issue_lane;
  wire    [     BEAT_W-1:0] lane_beat;
  wire    [     BEAT_W-1:0] row_beat;
  wire    [    GROUP_W-1:0] row_h;
  wire    [    GROUP_W-1:0] row_last_group;
  wire                      row_step_end;
  wire                      data_valid;
  wire    [            1:0] data_kind;
  wire    [            5:0] data_info;
  wire                      data_current;
  wire    [WORDS*RES_W-1:0] word_res;
  wire    [     WORD_W-1:0] p0_word;
  wire    [     WORD_W-1:0] p1_word;
  wire    [      RES_W-1:0] p0_res;
  wire    [      RES_W-1:0] p1_res;
  wire                      mul_in_valid;
  wire                      mul_out_valid;
  wire    [     WORD_W-1:0] mul_p;
  wire    [      RES_W-1:0] mul_p_res;
  wire    [     META_W-1:0] mul_meta;
  wire                      mul_err;
  wire                      mul_current;
  wire                      rf_push;
  wire                      rf_pop_fire;
  wire                      flush;
  wire    [    16*TW_W-1:0] lane_words;

  integer                   index;
  genvar word;

  assign flush = rd_start || rd_done;

  // PLANS FOR THE LOADING PASS AND THE ROW PASS
  assign last_pass = logn_reg[PASS_W:1] + {{(PASS_W - 1) {1'b0}}, logn_reg[0]} - 1'b1;
  assign load_fwd = inverse_reg ? last_pass - load_pass_reg : load_pass_reg;
  assign row_fwd = inverse_reg ? last_pass - row_pass_reg : row_pass_reg;

  lmf_ntt_plan #(
      .LANES(LANES)
  ) u_load_plan (
      .logn          (logn_reg),
      .pass          (load_fwd),
      .supported     (load_unused_supported),
      .pass_count    (load_unused_count),
      .radix4        (load_unused_radix4),
      .stage         (load_unused_stage),
      .lane_base     (load_lane_base),
      .lane_beats_log(load_lane_log),
      .row_base      (load_unused_row_base),
      .row_log       (load_unused_row_log),
      .total_beats   (load_unused_total)
  );

  lmf_ntt_plan #(
      .LANES(LANES)
  ) u_row_plan (
      .logn          (logn_reg),
      .pass          (row_fwd),
      .supported     (row_unused_supported),
      .pass_count    (row_unused_count),
      .radix4        (row_radix4),
      .stage         (row_unused_stage),
      .lane_base     (row_unused_lane_base),
      .lane_beats_log(row_unused_lane_log),
      .row_base      (row_base),
      .row_log       (row_log),
      .total_beats   (row_unused_total)
  );

  // PORT ARBITRATION
  // The header goes first because every row record waits for iota, then row records, then
  // lane vectors, which have a whole pass to arrive.
  assign load_can_start = !loads_done_reg && !load_busy_reg
      && ({1'b0, load_pass_reg} <= {1'b0, seq_pass} + 4'd1) && !lane_busy[load_pass_reg[0]];
  assign want_header = active_reg && !halted_reg && !header_sent_reg;
  assign want_row = active_reg && !halted_reg && iota_valid_reg && !rows_done_reg && (rf_credit_reg < RF_FULL);
  assign want_lane = active_reg && !halted_reg && (load_busy_reg || load_can_start);
  assign issue_header = want_header;
  assign issue_row = want_row && !want_header;
  assign issue_lane = want_lane && !want_header && !want_row;

  assign lane_beat = load_lane_base
      + ({7'd0, load_vector_reg} << load_lane_log)
      + ({4'd0, load_block_reg} & ((8'd1 << load_lane_log) - 8'd1));
  assign row_h = row_group_reg & ((11'd1 << row_log) - 11'd1);
  assign row_beat = row_base + row_h[10:3];
  assign row_last_group = {GROUP_W{1'b1}} >> (GROUP_W - (rows_log_reg - (row_radix4 ? 4'd2 : 4'd1)));
  assign row_step_end = (row_group_reg == row_last_group);

  assign tw_rd_valid = issue_header || issue_row || issue_lane;
  assign tw_rd_slot = slot_reg;
  assign tw_rd_beat = issue_header ? {BEAT_W{1'b0}} : (issue_row ? row_beat : lane_beat);

  // SEQUENCING
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      op_reg <= 1'b0;
      inverse_reg <= 1'b0;
      logn_reg <= `LMF_LOGN_MIN;
      cnt_reg <= {CNT_W{1'b0}};
      slot_reg <= 1'b0;
      rows_log_reg <= 4'd2;
      header_sent_reg <= 1'b0;
      load_pass_reg <= {PASS_W{1'b0}};
      load_busy_reg <= 1'b0;
      load_vector_reg <= 1'b0;
      load_block_reg <= 4'd0;
      loads_done_reg <= 1'b0;
      row_pass_reg <= {PASS_W{1'b0}};
      row_limb_reg <= {CNT_W{1'b0}};
      row_group_reg <= {GROUP_W{1'b0}};
      rows_done_reg <= 1'b0;
    end else if (flush) begin
      active_reg <= rd_start;
      op_reg <= rd_slot;
      inverse_reg <= rd_inverse;
      logn_reg <= rd_logn;
      cnt_reg <= rd_cnt;
      slot_reg <= rd_tw_slot;
      rows_log_reg <= rd_logn[3:0] - LANE_LOG_BITS;
      header_sent_reg <= 1'b0;
      load_pass_reg <= {PASS_W{1'b0}};
      load_busy_reg <= 1'b0;
      load_vector_reg <= 1'b0;
      load_block_reg <= 4'd0;
      loads_done_reg <= 1'b0;
      row_pass_reg <= {PASS_W{1'b0}};
      row_limb_reg <= {CNT_W{1'b0}};
      row_group_reg <= {GROUP_W{1'b0}};
      rows_done_reg <= 1'b0;
    end else begin
      if (issue_header) header_sent_reg <= 1'b1;

      if (issue_lane) begin
        load_busy_reg <= 1'b1;
        if (load_block_reg != BLOCK_LAST) begin
          load_block_reg <= load_block_reg + 4'd1;
        end else begin
          load_block_reg  <= 4'd0;
          load_vector_reg <= !load_vector_reg;
          if (load_vector_reg) begin
            load_busy_reg <= 1'b0;
            if (load_pass_reg == last_pass) loads_done_reg <= 1'b1;
            else load_pass_reg <= load_pass_reg + 1'b1;
          end
        end
      end

      if (issue_row) begin
        if (!row_step_end) begin
          row_group_reg <= row_group_reg + 1'b1;
        end else begin
          row_group_reg <= {GROUP_W{1'b0}};
          if (row_limb_reg != cnt_reg) begin
            row_limb_reg <= row_limb_reg + 1'b1;
          end else begin
            row_limb_reg <= {CNT_W{1'b0}};
            if (row_pass_reg == last_pass) rows_done_reg <= 1'b1;
            else row_pass_reg <= row_pass_reg + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
    end else if (flush) begin
      epoch_reg <= !epoch_reg;
    end
  end

  // READ PIPELINE
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {RD_LAT{1'b0}};
    end else begin
      rd_valid_reg <= {rd_valid_reg[RD_LAT-2:0], tw_rd_valid};
    end
  end

  always @(posedge clk) begin
    rd_kind_reg[0] <= issue_header ? K_HEADER : (issue_row ? K_ROW : K_LANE);
    rd_info_reg[0] <= issue_row ? {3'd0, row_h[2:0]}
                                : {load_pass_reg[0], load_vector_reg, load_block_reg};
    rd_epoch_reg[0] <= epoch_reg;
    rd_op_reg[0] <= op_reg;
    for (index = 1; index < RD_LAT; index = index + 1) begin
      rd_kind_reg[index]  <= rd_kind_reg[index-1];
      rd_info_reg[index]  <= rd_info_reg[index-1];
      rd_epoch_reg[index] <= rd_epoch_reg[index-1];
      rd_op_reg[index]    <= rd_op_reg[index-1];
    end
  end

  assign data_valid = rd_valid_reg[RD_LAT-1];
  assign data_kind = rd_kind_reg[RD_LAT-1];
  assign data_info = rd_info_reg[RD_LAT-1];
  assign data_current = data_valid && (rd_epoch_reg[RD_LAT-1] == epoch_reg) && !flush;

  // WORD RESIDUES
  // Twiddle words come with the residues the streamer formed at its decoder, and keep them through
  // the lane buffers and row-factor queue up to the multiplier operand checks.
  assign word_res = tw_rd_res;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      assign lane_words[word*TW_W+:TW_W] = {
        word_res[word*RES_W+:RES_W], tw_rd_data[word*WORD_W+:WORD_W]
      };
    end
  endgenerate

  // HEADER AND LANE DATA
  always @(posedge clk) begin
    if (!rst_n) begin
      iota_valid_reg <= 1'b0;
      lane_valid_reg <= 2'b00;
    end else if (flush) begin
      iota_valid_reg <= 1'b0;
      lane_valid_reg <= 2'b00;
    end else begin
      if (data_current && data_kind == K_HEADER) iota_valid_reg <= 1'b1;
      if (issue_lane && !load_busy_reg) lane_valid_reg[load_pass_reg[0]] <= 1'b0;
      if (data_current && data_kind == K_LANE && data_info[4] && data_info[3:0] == BLOCK_LAST) begin
        lane_valid_reg[data_info[5]] <= 1'b1;
      end
    end
  end

  // The pass number is taken when the load starts, so it names the pass whose beats follow.
  always @(posedge clk) begin
    if (issue_lane && !load_busy_reg) lane_pass_reg[load_pass_reg[0]] <= load_pass_reg;
  end

  always @(posedge clk) begin
    if (data_current && data_kind == K_HEADER) iota_reg <= lane_words[TW_W-1:0];
  end

  assign lw_valid = data_current && (data_kind == K_LANE);
  assign lw_buffer = data_info[5];
  assign lw_vector = data_info[4];
  assign lw_block = data_info[3:0];
  assign lw_data = lane_words;

  // ROW RECORDS
  assign p0_word = tw_rd_data[{data_info[2:0], 1'b0}*WORD_W+:WORD_W];
  assign p1_word = tw_rd_data[{data_info[2:0], 1'b1}*WORD_W+:WORD_W];
  assign p0_res = word_res[{data_info[2:0], 1'b0}*RES_W+:RES_W];
  assign p1_res = word_res[{data_info[2:0], 1'b1}*RES_W+:RES_W];
  assign mul_in_valid = data_current && (data_kind == K_ROW);

  lmf_modmul_lane #(
      .META_WIDTH(META_W)
  ) u_iota_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .in_a     (p1_word),
      .in_a_res (p1_res),
      .in_b     (iota_reg[WORD_W-1:0]),
      .in_b_res (iota_reg[TW_W-1:WORD_W]),
      .in_q     (rd_q),
      .in_qinv  (rd_qinv),
      .in_meta  ({epoch_reg, op_reg, p1_res, p1_word, p0_res, p0_word}),
      .out_valid(mul_out_valid),
      .out_p    (mul_p),
      .out_p_res(mul_p_res),
      .out_meta (mul_meta),
      .out_err  (mul_err)
  );

  assign mul_current = mul_out_valid && (mul_meta[META_W-1] == epoch_reg) && !flush;
  assign rf_push = mul_current;
  assign rf_pop_fire = rf_pop && (rf_count_reg != 4'd0);

  // ROW-FACTOR QUEUE
  always @(posedge clk) begin
    if (!rst_n) begin
      rf_head_reg   <= 3'd0;
      rf_tail_reg   <= 3'd0;
      rf_count_reg  <= 4'd0;
      rf_credit_reg <= 4'd0;
    end else if (flush) begin
      rf_head_reg   <= 3'd0;
      rf_tail_reg   <= 3'd0;
      rf_count_reg  <= 4'd0;
      rf_credit_reg <= 4'd0;
    end else begin
      if (rf_push) rf_tail_reg <= rf_tail_reg + 3'd1;
      if (rf_pop_fire) rf_head_reg <= rf_head_reg + 3'd1;
      rf_count_reg  <= rf_count_reg + (rf_push ? 4'd1 : 4'd0) - (rf_pop_fire ? 4'd1 : 4'd0);
      rf_credit_reg <= rf_credit_reg + (issue_row ? 4'd1 : 4'd0) - (rf_pop_fire ? 4'd1 : 4'd0);
    end
  end

  always @(posedge clk) begin
    if (rf_push) rf_mem_reg[rf_tail_reg] <= {mul_p_res, mul_p, mul_meta[2*TW_W-1:0]};
  end

  assign rf_valid = (rf_count_reg != 4'd0);
  assign rf_data  = rf_mem_reg[rf_head_reg];

  // ERRORS
  // The streamer invalidates a slot that returned an uncorrectable beat, so reading stops there
  // and the read issuer ends the operation at its next group.
  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg <= 1'b0;
    end else if (flush) begin
      halted_reg <= 1'b0;
    end else if (data_current && tw_rd_uncorr) begin
      halted_reg <= 1'b1;
    end
  end

  assign halted = halted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 2'b00;
      twiddle_err_reg <= 2'b00;
    end else begin
      err_reg <= 2'b00;
      twiddle_err_reg <= 2'b00;
      if (data_current && tw_rd_uncorr) twiddle_err_reg[rd_op_reg[RD_LAT-1]] <= 1'b1;
      if (mul_current && mul_err) err_reg[mul_meta[META_W-2]] <= 1'b1;
    end
  end

  assign err_residue = err_reg;
  assign err_twiddle = twiddle_err_reg;
  assign lane_valid  = lane_valid_reg;
  assign lane_pass   = {lane_pass_reg[1], lane_pass_reg[0]};

endmodule
