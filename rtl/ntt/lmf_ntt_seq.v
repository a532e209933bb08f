// Read issuer of the NTT unit: walks passes, limbs and groups and issues scratchpad reads.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_seq #(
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
    input  wire [ `LMF_TAG_W-1:0] rd_tag,
    input  wire                   rd_stop,
    output wire                   rd_done,
    output wire [            1:0] err_uncorr,
    output wire [            1:0] err_xlt,

    // translation
    output wire                                    xlt_req_valid,
    input  wire                                    xlt_req_ready,
    output wire [                  `LMF_TAG_W-1:0] xlt_req_tag,
    output wire [                 `LMF_OPND_W-1:0] xlt_req_opnd,
    output wire [                  `LMF_CNT_W-1:0] xlt_req_limb,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    input  wire                                    xlt_rsp_valid,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    input  wire                                    xlt_rsp_err,

    // scratchpad read port
    output wire                         spm_req_valid,
    input  wire                         spm_req_ready,
    output wire [      `LMF_BANK_W-1:0] spm_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_req_page,
    input  wire                         spm_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the poison bits are read here; the rows go straight to the gather buffer.
    input  wire [LANES*`LMF_LANE_W-1:0] spm_rsp_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // gather rows
    output wire       gather_write,
    output wire [3:0] gather_row,
    input  wire       gather_free_valid,
    input  wire [3:0] gather_free_base,
    input  wire       gather_free_radix4,

    // twiddle loader
    output wire [  `LMF_NTT_PASS_W-1:0] seq_pass,
    output wire [                  1:0] lane_busy,
    input  wire [                  1:0] lane_valid,
    input  wire [2*`LMF_NTT_PASS_W-1:0] lane_pass,
    input  wire                         rf_valid,
    input  wire [  3*`LMF_NTT_TW_W-1:0] rf_data,
    output wire                         rf_pop,

    // write buffer
    input  wire [  `LMF_NTT_WB_IDX_W:0] wb_free,
    input  wire [`LMF_NTT_WB_IDX_W-1:0] wb_tail,
    output wire                         wb_alloc_valid,
    output wire                         wb_alloc_radix4,
    output wire                         wb_alloc_pad,
    output wire [    4*`LMF_PAGE_W-1:0] wb_alloc_page,
    output wire [    4*`LMF_BANK_W-1:0] wb_alloc_bank,
    output wire                         wb_alloc_op,
    output wire [       `LMF_CNT_W-1:0] wb_alloc_limb,
    output wire [  `LMF_NTT_PASS_W-1:0] wb_alloc_pass,
    input  wire                         wb_done_valid,
    input  wire                         wb_done_op,
    input  wire [       `LMF_CNT_W-1:0] wb_done_limb,
    input  wire [  `LMF_NTT_PASS_W-1:0] wb_done_pass,

    // early chunk control
    output wire                     ec_valid,
    output wire [`LMF_NTT_CC_W-1:0] ec_data
);

  localparam LANE_LOG = $clog2(LANES);
  localparam [3:0] LANE_LOG_BITS = LANE_LOG[3:0];
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam ROW_W = `LMF_NTT_ROW_W;
  localparam PASS_W = `LMF_NTT_PASS_W;
  localparam GROUP_W = `LMF_NTT_GROUP_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam TW_W = `LMF_NTT_TW_W;
  localparam GD_W = `LMF_NTT_GD_W;
  localparam WB_IDX_W = `LMF_NTT_WB_IDX_W;
  localparam STEP_W = PASS_W + CNT_W + 1;
  localparam TABLE_PAGES = 16384 / LANES;  // pages of the largest limb
  localparam TABLE_W = $clog2(TABLE_PAGES);
  localparam TABLE_ENTRIES = 4 * TABLE_PAGES;
  localparam GATHER_ROWS = `LMF_NTT_GATHER_ROWS;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam EARLY_STAGES = `LMF_NTT_EARLY_LAT - 1;
  localparam MUL_LAT = `LMF_NTT_MUL_LAT;
  localparam BFLY_LAT = `LMF_NTT_BFLY_LAT;
  localparam [5:0] MODE_GAP = ((MUL_LAT > BFLY_LAT) ? MUL_LAT : BFLY_LAT) + 8;
  localparam [5:0] SPACE_R4 = 6'd8;
  localparam [5:0] SPACE_R2 = 6'd2;
  localparam [5:0] SINCE_MAX = 6'd63;
  localparam [2:0] CHUNKS_R4_LAST = 3'd7;
  localparam [2:0] CHUNKS_R2_LAST = 3'd1;

  // STATES
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_RUN = 2'd1;
  localparam [1:0] S_FINISH = 2'd2;

  // OPERATION
  reg     [                     1:0] state_reg;
  reg                                op_reg;
  reg                                inverse_reg;
  reg     [         `LMF_LOGN_W-1:0] logn_reg;
  reg     [               CNT_W-1:0] cnt_reg;
  reg     [          `LMF_TAG_W-1:0] tag_reg;
  reg     [                     3:0] rows_log_reg;
  reg                                rd_done_reg;

  // READ POSITION
  reg     [              PASS_W-1:0] pass_reg;
  reg     [               CNT_W-1:0] limb_reg;
  reg     [             GROUP_W-1:0] group_reg;
  reg     [                     1:0] row_reg;
  reg     [              STEP_W-1:0] step_reg;
  reg                                steps_done_reg;

  // CURRENT GROUP
  reg     [                     3:0] group_gbase_reg;
  reg     [            WB_IDX_W-1:0] group_wbase_reg;
  reg     [              3*TW_W-1:0] group_factors_reg;
  reg     [                     2:0] half_slot_reg;
  reg     [         GATHER_ROWS-1:0] gather_busy_reg;

  // TRIGGER SPACING
  reg     [                     5:0] since_reg;
  reg                                last_radix4_reg;
  reg                                last_scale_reg;

  // LANE BUFFER USE
  reg     [                     5:0] lane_users_reg        [           0:1];

  // DEPENDENCY COUNTERS
  reg     [          (1<<CNT_W)-1:0] dep_valid_reg;
  reg     [              PASS_W-1:0] dep_pass_reg          [0:(1<<CNT_W)-1];
  reg     [                 ROW_W:0] dep_rows_reg          [0:(1<<CNT_W)-1];

  // PAGE TABLES
  wire    [TABLE_ENTRIES*PAGE_W-1:0] page_table;
  wire    [                     1:0] table_ready;
  wire    [              STEP_W-1:0] xstep;
  wire                               xsteps_done;
  wire                               xlt_failed;
  wire                               xlt_quiet;

  // READ REQUEST REGISTER
  reg                                req_valid_reg;
  reg     [              PAGE_W-1:0] req_page_reg;
  reg     [              BANK_W-1:0] req_bank_reg;
  reg     [                     3:0] req_grow_reg;
  reg                                req_last_reg;
  reg     [                GD_W-1:0] req_gd_reg;

  // RESPONSE ROUTING
  reg     [              RD_LAT-1:0] rsp_valid_reg;
  reg     [                     3:0] rsp_grow_reg          [    0:RD_LAT-1];
  reg     [              RD_LAT-1:0] rsp_op_reg;
  reg     [                     1:0] uncorr_reg;
  reg     [                     1:0] xlt_err_reg;

  // CHUNK COUNTER
  reg                                ec_valid_reg;
  reg     [                GD_W-1:0] ec_gd_reg;
  reg     [                     2:0] ec_t_reg;

  // PLAN
  wire                               plan_radix4;
  wire    [                     3:0] plan_unused_row_log;
  wire    [                     3:0] plan_unused_count;
  wire                               plan_unused_supported;
  wire    [                     3:0] plan_unused_stage;
  wire    [                     7:0] plan_unused_lane_base;
  wire    [                     2:0] plan_unused_lane_log;
  wire    [                     7:0] plan_unused_row_base;
  wire    [                     7:0] plan_unused_total;
  wire                               prev_radix4;
  wire    [                     3:0] prev_unused_count;
  wire                               prev_unused_supported;
  wire    [                     3:0] prev_unused_stage;
  wire    [                     7:0] prev_unused_lane_base;
  wire    [                     2:0] prev_unused_lane_log;
  wire    [                     7:0] prev_unused_row_base;
  wire    [                     3:0] prev_unused_row_log;
  wire    [                     7:0] prev_unused_total;
  wire    [              PASS_W-1:0] fwd_pass;
  wire    [              PASS_W-1:0] prev_fwd_pass;
  wire    [              PASS_W-1:0] last_pass;

  // DERIVED
  wire                               running;
  wire                               stopping;
  wire                               radix4;
  wire                               scale;
  wire    [                     1:0] radix_log;
  wire    [                     3:0] spread_log;
  wire    [             GROUP_W-1:0] last_group;
  wire    [                     1:0] last_row;
  wire    [               ROW_W-1:0] read_row;
  wire    [               ROW_W-1:0] write_row             [           0:3];
  wire                               table_sel;
  wire                               step_ready;
  wire                               lane_ready;
  wire    [                     2:0] start_half;
  wire    [         GATHER_ROWS-1:0] start_rows;
  wire                               gather_ok;
  wire                               pad;
  wire    [              WB_IDX_W:0] wb_need;
  wire                               wb_ok;
  wire                               start_ok;
  wire    [                 ROW_W:0] prev_seq;
  wire                               dep_ok;
  wire                               space_ok;
  wire    [                     6:0] since_ahead;
  wire                               req_free;
  wire                               load;
  wire                               group_end;
  wire                               step_end;
  wire                               trigger;
  wire    [                GD_W-1:0] gd_next;
  wire                               delayed_valid;
  wire    [                GD_W-1:0] delayed_gd;
  wire                               ec_last;
  wire    [         GATHER_ROWS-1:0] freed_rows;
  wire                               ec_lbuf;
  wire    [               LANES-1:0] rsp_poison;

  integer                            index;
  genvar row;

  assign running = (state_reg == S_RUN);
  assign stopping = rd_stop || xlt_failed;

  // PASS PLAN
  assign last_pass = logn_reg[PASS_W:1] + {{(PASS_W - 1) {1'b0}}, logn_reg[0]} - 1'b1;
  assign fwd_pass = inverse_reg ? last_pass - pass_reg : pass_reg;
  assign prev_fwd_pass = inverse_reg ? last_pass - pass_reg + 1'b1 : pass_reg - 1'b1;

  lmf_ntt_plan #(
      .LANES(LANES)
  ) u_plan (
      .logn          (logn_reg),
      .pass          (fwd_pass),
      .supported     (plan_unused_supported),
      .pass_count    (plan_unused_count),
      .radix4        (plan_radix4),
      .stage         (plan_unused_stage),
      .lane_base     (plan_unused_lane_base),
      .lane_beats_log(plan_unused_lane_log),
      .row_base      (plan_unused_row_base),
      .row_log       (plan_unused_row_log),
      .total_beats   (plan_unused_total)
  );

  lmf_ntt_plan #(
      .LANES(LANES)
  ) u_prev_plan (
      .logn          (logn_reg),
      .pass          (prev_fwd_pass),
      .supported     (prev_unused_supported),
      .pass_count    (prev_unused_count),
      .radix4        (prev_radix4),
      .stage         (prev_unused_stage),
      .lane_base     (prev_unused_lane_base),
      .lane_beats_log(prev_unused_lane_log),
      .row_base      (prev_unused_row_base),
      .row_log       (prev_unused_row_log),
      .total_beats   (prev_unused_total)
  );

  assign radix4 = plan_radix4;
  assign scale = inverse_reg && (pass_reg == last_pass);
  assign radix_log = radix4 ? 2'd2 : 2'd1;
  assign spread_log = rows_log_reg - {2'b00, radix_log};
  assign last_group = ({GROUP_W{1'b1}} >> (GROUP_W - spread_log));
  assign last_row = radix4 ? 2'd3 : 2'd1;
  assign group_end = (row_reg == last_row);
  assign step_end = group_end && (group_reg == last_group);

  // ROW ADDRESSES
  // Forward passes read rows R/G apart and write consecutive rows; inverse passes the opposite.
  assign read_row = inverse_reg
      ? (({{(ROW_W - GROUP_W) {1'b0}}, group_reg} << radix_log) | {{(ROW_W - 2) {1'b0}}, row_reg})
      : ({{(ROW_W - GROUP_W) {1'b0}}, group_reg} | ({{(ROW_W - 2) {1'b0}}, row_reg} << spread_log));

  generate
    for (row = 0; row < 4; row = row + 1) begin : g_write_row
      localparam [1:0] ROW_INDEX = row;
      assign write_row[row] = inverse_reg
          ? ({{(ROW_W - GROUP_W) {1'b0}}, group_reg} | ({{(ROW_W - 2) {1'b0}}, ROW_INDEX} << spread_log))
          : (({{(ROW_W - GROUP_W) {1'b0}}, group_reg} << radix_log) | {{(ROW_W - 2) {1'b0}}, ROW_INDEX});
      assign wb_alloc_page[row*PAGE_W+:PAGE_W] =
          page_table[{1'b1, table_sel, write_row[row][TABLE_W+1:2]}*PAGE_W+:PAGE_W];
      assign wb_alloc_bank[row*BANK_W+:BANK_W] = write_row[row][1:0];
    end
  endgenerate

  // DEPENDENCY ON THE PREVIOUS PASS
  // Row x of an inverse pass was written at position rotl(x, log G') by the pass before, because
  // that pass wrote its groups spread; a forward pass wrote row x at position x.
  assign prev_seq = inverse_reg
      ? ((({1'b0, read_row} << (prev_radix4 ? 2 : 1))
          | ({1'b0, read_row} >> (rows_log_reg - (prev_radix4 ? 4'd2 : 4'd1))))
         & ~({(ROW_W + 1) {1'b1}} << rows_log_reg))
      : {1'b0, read_row};
  assign dep_ok = stopping || (pass_reg == {PASS_W{1'b0}})
      || (dep_valid_reg[limb_reg] && (dep_pass_reg[limb_reg] == pass_reg
          || (dep_pass_reg[limb_reg] == pass_reg - 1'b1 && prev_seq < dep_rows_reg[limb_reg])));

  // GROUP START CONDITIONS
  assign table_sel = step_reg[0];
  assign step_ready = (xstep > step_reg || xsteps_done) && table_ready[table_sel];
  assign lane_ready = lane_valid[pass_reg[0]]
      && (lane_pass[pass_reg[0]*PASS_W+:PASS_W] == pass_reg);
  // Gather rows are used in pairs; a radix-4 group starts on an even pair.
  assign start_half = (radix4 && half_slot_reg[0]) ? half_slot_reg + 3'd1 : half_slot_reg;
  assign start_rows = (radix4 ? {{(GATHER_ROWS - 4) {1'b0}}, 4'hf}
                              : {{(GATHER_ROWS - 2) {1'b0}}, 2'h3}) << {start_half, 1'b0};
  assign gather_ok = ((gather_busy_reg & start_rows) == {GATHER_ROWS{1'b0}});
  assign pad = radix4 && wb_tail[1];
  assign wb_need = radix4 ? (pad ? 6'd6 : 6'd4) : 6'd2;
  assign wb_ok = (wb_free >= wb_need);
  assign start_ok = step_ready && lane_ready && rf_valid && gather_ok && wb_ok
      && (lane_users_reg[pass_reg[0]] != 6'd63);

  // TRIGGER SPACING
  assign since_ahead = {1'b0, since_reg} + 7'd2;
  assign space_ok = !(req_valid_reg && req_last_reg)
      && (((radix4 == last_radix4_reg) && (scale == last_scale_reg))
          ? (since_ahead >= {1'b0, (last_radix4_reg ? SPACE_R4 : SPACE_R2)})
          : (since_ahead >= {1'b0, MODE_GAP}));

  // LOAD THE NEXT READ
  assign req_free = !req_valid_reg || spm_req_ready;
  assign load = running && !steps_done_reg && req_free && dep_ok
      && ((row_reg == 2'd0) ? (start_ok && !stopping) : 1'b1)
      && (group_end ? space_ok : 1'b1);
  assign trigger = req_valid_reg && spm_req_ready && req_last_reg;

  assign gd_next[`LMF_NTT_GD_OP] = op_reg;
  assign gd_next[`LMF_NTT_GD_R4] = radix4;
  assign gd_next[`LMF_NTT_GD_INV] = inverse_reg;
  assign gd_next[`LMF_NTT_GD_SCALE] = scale;
  assign gd_next[`LMF_NTT_GD_LBUF] = pass_reg[0];
  assign gd_next[`LMF_NTT_GD_GBASE+:4] = (row_reg == 2'd0) ? {start_half, 1'b0} : group_gbase_reg;
  assign gd_next[`LMF_NTT_GD_WBASE+:WB_IDX_W] = (row_reg == 2'd0)
      ? (wb_tail + (pad ? 5'd2 : 5'd0)) : group_wbase_reg;
  assign gd_next[`LMF_NTT_GD_P0+:3*TW_W] = (row_reg == 2'd0) ? rf_data : group_factors_reg;

  // RUN CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      op_reg <= 1'b0;
      inverse_reg <= 1'b0;
      logn_reg <= `LMF_LOGN_MIN;
      cnt_reg <= {CNT_W{1'b0}};
      tag_reg <= {`LMF_TAG_W{1'b0}};
      rows_log_reg <= 4'd2;
      rd_done_reg <= 1'b0;
      pass_reg <= {PASS_W{1'b0}};
      limb_reg <= {CNT_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
      row_reg <= 2'd0;
      step_reg <= {STEP_W{1'b0}};
      steps_done_reg <= 1'b0;
      half_slot_reg <= 3'd0;
      group_gbase_reg <= 4'd0;
      group_wbase_reg <= {WB_IDX_W{1'b0}};
    end else begin
      rd_done_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (rd_start) begin
            state_reg <= S_RUN;
            op_reg <= rd_slot;
            inverse_reg <= rd_inverse;
            logn_reg <= rd_logn;
            cnt_reg <= rd_cnt;
            tag_reg <= rd_tag;
            rows_log_reg <= rd_logn[3:0] - LANE_LOG_BITS;
            pass_reg <= {PASS_W{1'b0}};
            limb_reg <= {CNT_W{1'b0}};
            group_reg <= {GROUP_W{1'b0}};
            row_reg <= 2'd0;
            step_reg <= {STEP_W{1'b0}};
            steps_done_reg <= 1'b0;
          end
        end
        S_RUN: begin
          if (load) begin
            if (row_reg == 2'd0) begin
              group_gbase_reg <= {start_half, 1'b0};
              group_wbase_reg <= wb_tail + (pad ? 5'd2 : 5'd0);
              half_slot_reg   <= start_half + (radix4 ? 3'd2 : 3'd1);
            end
            if (!group_end) begin
              row_reg <= row_reg + 2'd1;
            end else begin
              row_reg <= 2'd0;
              if (!step_end) begin
                group_reg <= group_reg + 1'b1;
              end else begin
                group_reg <= {GROUP_W{1'b0}};
                step_reg  <= step_reg + 1'b1;
                if (limb_reg != cnt_reg) begin
                  limb_reg <= limb_reg + 1'b1;
                end else begin
                  limb_reg <= {CNT_W{1'b0}};
                  if (pass_reg == last_pass) steps_done_reg <= 1'b1;
                  else pass_reg <= pass_reg + 1'b1;
                end
              end
            end
          end

          // A stop ends the operation at a group boundary, once the request register and the
          // translation port are empty.
          if ((steps_done_reg || (stopping && row_reg == 2'd0)) && !req_valid_reg && xlt_quiet)
          begin
            state_reg <= S_FINISH;
          end
        end
        S_FINISH: begin
          state_reg   <= S_IDLE;
          rd_done_reg <= 1'b1;
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (load && row_reg == 2'd0) group_factors_reg <= rf_data;
  end

  assign rf_pop = load && (row_reg == 2'd0);

  // WRITE BUFFER ALLOCATION
  assign wb_alloc_valid = load && (row_reg == 2'd0);
  assign wb_alloc_radix4 = radix4;
  assign wb_alloc_pad = pad;
  assign wb_alloc_op = op_reg;
  assign wb_alloc_limb = limb_reg;
  assign wb_alloc_pass = pass_reg;

  // READ REQUEST REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_last_reg  <= 1'b0;
    end else begin
      if (load) begin
        req_valid_reg <= 1'b1;
        req_last_reg  <= group_end;
      end else if (spm_req_ready) begin
        req_valid_reg <= 1'b0;
        req_last_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      req_page_reg <= page_table[{1'b0, table_sel, read_row[TABLE_W+1:2]}*PAGE_W+:PAGE_W];
      req_bank_reg <= read_row[1:0];
      req_grow_reg <= ((row_reg == 2'd0) ? {start_half, 1'b0} : group_gbase_reg) + {2'b00, row_reg};
      req_gd_reg <= gd_next;
    end
  end

  assign spm_req_valid = req_valid_reg;
  assign spm_req_page = req_page_reg;
  assign spm_req_bank = req_bank_reg;

  // GATHER ROW OCCUPANCY
  assign freed_rows = gather_free_valid
      ? ((gather_free_radix4 ? {{(GATHER_ROWS - 4) {1'b0}}, 4'hf}
                             : {{(GATHER_ROWS - 2) {1'b0}}, 2'h3}) << gather_free_base)
      : {GATHER_ROWS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_busy_reg <= {GATHER_ROWS{1'b0}};
    end else begin
      gather_busy_reg <= (gather_busy_reg & ~freed_rows)
          | ((load && row_reg == 2'd0) ? start_rows : {GATHER_ROWS{1'b0}});
    end
  end

  // LANE BUFFER USERS
  // A group holds its lane buffer from allocation until its last chunk enters the multipliers.
  assign ec_lbuf = ec_gd_reg[`LMF_NTT_GD_LBUF];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_users_reg[0] <= 6'd0;
      lane_users_reg[1] <= 6'd0;
    end else begin
      for (index = 0; index < 2; index = index + 1) begin
        lane_users_reg[index] <= lane_users_reg[index]
            + ((load && row_reg == 2'd0 && pass_reg[0] == index[0]) ? 6'd1 : 6'd0)
            - ((ec_valid_reg && ec_last && ec_lbuf == index[0]) ? 6'd1 : 6'd0);
      end
    end
  end

  assign lane_busy = {lane_users_reg[1] != 6'd0, lane_users_reg[0] != 6'd0};
  assign seq_pass  = pass_reg;

  // TRIGGER SPACING STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg <= SINCE_MAX;
      last_radix4_reg <= 1'b1;
      last_scale_reg <= 1'b0;
    end else begin
      if (trigger) begin
        since_reg <= 6'd0;
        last_radix4_reg <= req_gd_reg[`LMF_NTT_GD_R4];
        last_scale_reg <= req_gd_reg[`LMF_NTT_GD_SCALE];
      end else if (since_reg != SINCE_MAX) begin
        since_reg <= since_reg + 6'd1;
      end
    end
  end

  // DEPENDENCY COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      dep_valid_reg <= {(1 << CNT_W) {1'b0}};
    end else if (rd_start) begin
      dep_valid_reg <= {(1 << CNT_W) {1'b0}};
    end else if (wb_done_valid && wb_done_op == op_reg && running) begin
      dep_valid_reg[wb_done_limb] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wb_done_valid && wb_done_op == op_reg && running) begin
      if (!dep_valid_reg[wb_done_limb] || dep_pass_reg[wb_done_limb] != wb_done_pass) begin
        dep_pass_reg[wb_done_limb] <= wb_done_pass;
        dep_rows_reg[wb_done_limb] <= {{ROW_W{1'b0}}, 1'b1};
      end else begin
        dep_rows_reg[wb_done_limb] <= dep_rows_reg[wb_done_limb] + 1'b1;
      end
    end
  end

  // RESPONSE ROUTING
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {RD_LAT{1'b0}};
      rsp_op_reg <= {RD_LAT{1'b0}};
      uncorr_reg <= 2'b00;
      xlt_err_reg <= 2'b00;
    end else begin
      rsp_valid_reg <= {rsp_valid_reg[RD_LAT-2:0], req_valid_reg && spm_req_ready};
      rsp_op_reg <= {rsp_op_reg[RD_LAT-2:0], req_gd_reg[`LMF_NTT_GD_OP]};
      uncorr_reg <= 2'b00;
      xlt_err_reg <= 2'b00;
      if (gather_write && |rsp_poison) begin
        uncorr_reg[rsp_op_reg[RD_LAT-1]] <= 1'b1;
      end
      if (xlt_rsp_valid && xlt_rsp_err) begin
        uncorr_reg[op_reg]  <= 1'b1;
        xlt_err_reg[op_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rsp_grow_reg[0] <= req_grow_reg;
    for (index = 1; index < RD_LAT; index = index + 1) begin
      rsp_grow_reg[index] <= rsp_grow_reg[index-1];
    end
  end

  generate
    for (row = 0; row < LANES; row = row + 1) begin : g_poison
      assign rsp_poison[row] = spm_rsp_rdata[row*`LMF_LANE_W+`LMF_LANE_W-1];
    end
  endgenerate

  // Read data is taken only in the cycle it is due, so a stray response cannot land in a row.
  assign gather_write = spm_rsp_valid && rsp_valid_reg[RD_LAT-1];
  assign gather_row = rsp_grow_reg[RD_LAT-1];
  assign err_uncorr = uncorr_reg;
  assign err_xlt = xlt_err_reg;
  assign rd_done = rd_done_reg;

  // CHUNK COUNTER
  lmf_ntt_delay #(
      .WIDTH(GD_W),
      .DEPTH(EARLY_STAGES)
  ) u_trigger_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trigger),
      .in_data  (req_gd_reg),
      .out_valid(delayed_valid),
      .out_data (delayed_gd)
  );

  assign ec_last = ec_gd_reg[`LMF_NTT_GD_R4] ? (ec_t_reg == CHUNKS_R4_LAST)
                                             : (ec_t_reg == CHUNKS_R2_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      ec_valid_reg <= 1'b0;
      ec_t_reg <= 3'd0;
    end else begin
      if (delayed_valid) begin
        ec_valid_reg <= 1'b1;
        ec_t_reg <= 3'd0;
      end else if (ec_valid_reg && !ec_last) begin
        ec_t_reg <= ec_t_reg + 3'd1;
      end else begin
        ec_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (delayed_valid) ec_gd_reg <= delayed_gd;
  end

  assign ec_valid = ec_valid_reg;
  assign ec_data  = {ec_last, ec_t_reg, ec_gd_reg};

  // TRANSLATION PREFETCH
  lmf_ntt_pages #(
      .LANES(LANES)
  ) u_pages (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (rd_start),
      .running         (running),
      .stopping        (stopping),
      .cnt             (cnt_reg),
      .tag             (tag_reg),
      .rows_log        (rows_log_reg),
      .last_pass       (last_pass),
      .step            (step_reg),
      .xlt_req_valid   (xlt_req_valid),
      .xlt_req_ready   (xlt_req_ready),
      .xlt_req_tag     (xlt_req_tag),
      .xlt_req_opnd    (xlt_req_opnd),
      .xlt_req_limb    (xlt_req_limb),
      .xlt_req_block   (xlt_req_block),
      .xlt_rsp_valid   (xlt_rsp_valid),
      .xlt_rsp_pages   (xlt_rsp_pages),
      .xlt_rsp_err     (xlt_rsp_err),
      .page_table      (page_table),
      .table_ready     (table_ready),
      .table_step      (xstep),
      .table_steps_done(xsteps_done),
      .failed          (xlt_failed),
      .quiet           (xlt_quiet)
  );

endmodule
