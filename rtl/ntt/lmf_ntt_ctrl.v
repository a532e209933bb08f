// Operation slots of the NTT unit: issue, twiddle-table requests, kill and completion.
`include "lmf_defs.vh"

module lmf_ntt_ctrl #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    input  wire [   `LMF_UOP_W-1:0] iss_uop,
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    output wire                     cpl_valid,
    output wire [   `LMF_TAG_W-1:0] cpl_tag,
    output wire [`LMF_STATUS_W-1:0] cpl_status,

    // twiddle service, request side
    output wire                   tw_req_valid,
    input  wire                   tw_req_ready,
    output wire [ `LMF_CTX_W-1:0] tw_req_ctx,
    output wire [`LMF_ADDR_W-1:0] tw_req_addr,
    output wire [            7:0] tw_req_beats,
    output wire [`LMF_WORD_W-1:0] tw_req_q,
    output wire [`LMF_LOGN_W-1:0] tw_req_logn,
    input  wire                   tw_rsp_valid,
    input  wire                   tw_rsp_slot,
    input  wire [            1:0] tw_slot_ready,
    input  wire [            1:0] tw_slot_err,
    output wire                   tw_release_valid,
    output wire                   tw_release_slot,
    output wire [ `LMF_CTX_W-1:0] tw_release_ctx,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // reading operation
    output wire                   rd_start,
    output wire                   rd_slot,
    output wire                   rd_inverse,
    output wire [`LMF_LOGN_W-1:0] rd_logn,
    output wire [ `LMF_CNT_W-1:0] rd_cnt,
    output wire [ `LMF_TAG_W-1:0] rd_tag,
    output wire                   rd_tw_slot,
    output wire                   rd_stop,
    input  wire                   rd_done,

    // per-slot constants and status
    output wire [2*`LMF_WORD_W-1:0] op_q,
    output wire [2*`LMF_WORD_W-1:0] op_qinv,
    output wire [2*`LMF_WORD_W-1:0] op_cnst,
    output wire [ 2*`LMF_RES_W-1:0] op_cnst_res,
    output wire [              1:0] op_drop,
    input  wire [              1:0] err_residue,
    input  wire [              1:0] err_uncorr,
    input  wire [              1:0] err_xlt,
    input  wire [              1:0] err_twiddle,
    input  wire [              1:0] wb_busy
);

  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam SLOTS = 2;

  // PHASES
  localparam [1:0] PH_QUEUED = 2'd0;
  localparam [1:0] PH_READING = 2'd1;
  localparam [1:0] PH_DRAINING = 2'd2;

  // SLOT STATE
  reg     [        SLOTS-1:0] valid_reg;
  reg     [              1:0] phase_reg                                            [0:SLOTS-1];
  reg     [   `LMF_CTX_W-1:0] ctx_reg                                              [0:SLOTS-1];
  reg     [   `LMF_TAG_W-1:0] tag_reg                                              [0:SLOTS-1];
  reg     [        SLOTS-1:0] inverse_reg;
  reg     [  `LMF_LOGN_W-1:0] logn_reg                                             [0:SLOTS-1];
  reg     [   `LMF_CNT_W-1:0] cnt_reg                                              [0:SLOTS-1];
  reg     [       WORD_W-1:0] q_reg                                                [0:SLOTS-1];
  reg     [       WORD_W-1:0] qinv_reg                                             [0:SLOTS-1];
  reg     [       WORD_W-1:0] cnst_reg                                             [0:SLOTS-1];
  reg     [        RES_W-1:0] q_res_reg                                            [0:SLOTS-1];
  reg     [        RES_W-1:0] cnst_res_reg                                         [0:SLOTS-1];
  reg     [        SLOTS-1:0] guard_err_reg;
  reg     [  `LMF_ADDR_W-1:0] addr_reg                                             [0:SLOTS-1];
  reg     [              7:0] beats_reg                                            [0:SLOTS-1];
  reg     [        SLOTS-1:0] supported_reg;
  reg     [        SLOTS-1:0] killed_reg;
  reg     [        SLOTS-1:0] xlt_failed_reg;
  reg     [        SLOTS-1:0] residue_reg;
  reg     [        SLOTS-1:0] uncorr_reg;
  reg     [        SLOTS-1:0] tw_uncorr_reg;
  reg     [        SLOTS-1:0] buserr_reg;
  reg     [        SLOTS-1:0] tw_sent_reg;
  reg     [        SLOTS-1:0] tw_got_reg;
  reg     [        SLOTS-1:0] tw_slot_reg;
  reg                         head_reg;  // older slot when both are valid
  // REQUEST AND RESPONSE ORDER
  reg                         req_valid_reg;
  reg                         req_owner_reg;
  reg     [              1:0] rsp_count_reg;
  reg     [        SLOTS-1:0] rsp_order_reg;  // entry 0 is the oldest open request

  // OUTPUT REGISTERS
  reg                         iss_ready_reg;
  reg                         cpl_valid_reg;
  reg     [   `LMF_TAG_W-1:0] cpl_tag_reg;
  reg     [`LMF_STATUS_W-1:0] cpl_status_reg;
  reg                         release_valid_reg;
  reg                         release_slot_reg;
  reg                         kill_ack_reg;
  reg                         rd_start_reg;
  reg                         rd_active_reg;
  reg                         rd_slot_reg;

  wire                        accept;
  wire                        new_slot;
  wire    [  `LMF_LOGN_W-1:0] iss_logn;
  wire                        iss_supported;
  wire    [              7:0] iss_beats;
  wire    [              3:0] plan_unused_count;
  wire                        plan_unused_radix4;
  wire    [              3:0] plan_unused_stage;
  wire    [              7:0] plan_unused_lane_base;
  wire    [              2:0] plan_unused_lane_log;
  wire    [              7:0] plan_unused_row_base;
  wire    [              3:0] plan_unused_row_log;
  wire    [   `LMF_UOP_W-1:0] uop_unused;
  wire                        req_fire;
  wire                        want_request;
  wire                        want_owner;
  wire                        rsp_owner;
  reg     [        SLOTS-1:0] kill_hit;
  reg     [        SLOTS-1:0] table_ok;
  reg     [        SLOTS-1:0] table_bad;
  reg     [        SLOTS-1:0] may_complete;
  reg                         start_valid;
  reg                         start_slot;
  reg                         done_valid;
  reg                         done_slot;
  reg     [`LMF_STATUS_W-1:0] done_status;
  reg     [        SLOTS-1:0] valid_next;
  reg     [        SLOTS-1:0] holds_killed;
  integer                     slot;

  // ACCEPT
  assign accept = iss_valid && iss_ready_reg;
  assign new_slot = valid_reg[0] ? 1'b1 : 1'b0;
  assign iss_logn = `LMF_UOP_LOGN(iss_uop);
  assign uop_unused = iss_uop;  // handles, MU, IMM, STRIDE and their residues are not needed here

  lmf_ntt_plan #(
      .LANES(LANES)
  ) u_plan (
      .logn          (iss_logn),
      .pass          (3'd0),
      .supported     (iss_supported),
      .pass_count    (plan_unused_count),
      .radix4        (plan_unused_radix4),
      .stage         (plan_unused_stage),
      .lane_base     (plan_unused_lane_base),
      .lane_beats_log(plan_unused_lane_log),
      .row_base      (plan_unused_row_base),
      .row_log       (plan_unused_row_log),
      .total_beats   (iss_beats)
  );

  // KILL AND TABLE STATE
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      kill_hit[slot] = valid_reg[slot] && kill_valid && (ctx_reg[slot] == kill_ctx);
      table_ok[slot] = tw_got_reg[slot] && tw_slot_ready[tw_slot_reg[slot]]
          && !tw_slot_err[tw_slot_reg[slot]];
      table_bad[slot] = tw_got_reg[slot] && tw_slot_err[tw_slot_reg[slot]];
    end
  end

  // TABLE REQUESTS
  // Requests go out in acceptance order, so the oldest slot without a request is served first.
  assign want_owner = (valid_reg[head_reg] && !tw_sent_reg[head_reg] && !killed_reg[head_reg]
      && supported_reg[head_reg]) ? head_reg : !head_reg;
  assign want_request = valid_reg[want_owner] && !tw_sent_reg[want_owner]
      && !killed_reg[want_owner] && supported_reg[want_owner]
      && !(want_owner != head_reg && valid_reg[head_reg] && !tw_sent_reg[head_reg]
           && !killed_reg[head_reg] && supported_reg[head_reg]);
  assign req_fire = req_valid_reg && tw_req_ready;
  assign rsp_owner = rsp_order_reg[0];

  // READ START
  // One operation reads at a time, the older first.
  always @* begin
    start_valid = 1'b0;
    start_slot  = head_reg;
    if (!rd_active_reg && !rd_start_reg) begin
      if (valid_reg[head_reg] && phase_reg[head_reg] == PH_QUEUED) begin
        start_slot = head_reg;
      end else begin
        start_slot = !head_reg;
      end
      start_valid = valid_reg[start_slot] && (phase_reg[start_slot] == PH_QUEUED)
          && !killed_reg[start_slot] && table_ok[start_slot];
    end
  end

  // COMPLETION
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      may_complete[slot] = valid_reg[slot] && (phase_reg[slot] == PH_DRAINING) && !wb_busy[slot]
          && (!tw_sent_reg[slot] || tw_got_reg[slot])
          && !(req_valid_reg && req_owner_reg == slot[0]);
    end
    done_valid = 1'b0;
    done_slot  = head_reg;
    if (may_complete[head_reg]) begin
      done_valid = 1'b1;
    end else if (may_complete[!head_reg]) begin
      done_valid = 1'b1;
      done_slot  = !head_reg;
    end
    if (killed_reg[done_slot]) done_status = `LMF_ST_ABORTED;
    else if (buserr_reg[done_slot]) done_status = `LMF_ST_BUSERR;
    else if (uncorr_reg[done_slot]) done_status = `LMF_ST_UNCORR;
    else if (tw_uncorr_reg[done_slot]) done_status = `LMF_ST_TWIDDLE;
    else if (residue_reg[done_slot]) done_status = `LMF_ST_RESIDUE;
    else done_status = `LMF_ST_CLEAN;
  end

  // OCCUPANCY
  always @* begin
    valid_next = valid_reg;
    if (done_valid) valid_next[done_slot] = 1'b0;
    if (accept) valid_next[new_slot] = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (accept && new_slot == slot[0]) begin
        holds_killed[slot] = (`LMF_UOP_CTX(iss_uop) == kill_ctx);
      end else begin
        holds_killed[slot] = valid_next[slot] && (ctx_reg[slot] == kill_ctx);
      end
    end
  end

  // SLOT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
      head_reg <= 1'b0;
      killed_reg <= {SLOTS{1'b0}};
      xlt_failed_reg <= {SLOTS{1'b0}};
      residue_reg <= {SLOTS{1'b0}};
      uncorr_reg <= {SLOTS{1'b0}};
      tw_uncorr_reg <= {SLOTS{1'b0}};
      buserr_reg <= {SLOTS{1'b0}};
      tw_sent_reg <= {SLOTS{1'b0}};
      tw_got_reg <= {SLOTS{1'b0}};
      tw_slot_reg <= {SLOTS{1'b0}};
      inverse_reg <= {SLOTS{1'b0}};
      supported_reg <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        phase_reg[slot] <= PH_QUEUED;
      end
    end else begin
      valid_reg <= valid_next;

      // oldest slot
      if (done_valid && done_slot == head_reg) begin
        head_reg <= !head_reg;
      end else if (!valid_reg[head_reg] && accept) begin
        head_reg <= new_slot;
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (kill_hit[slot]) killed_reg[slot] <= 1'b1;
        if (err_residue[slot] || guard_err_reg[slot]) residue_reg[slot] <= 1'b1;
        if (err_uncorr[slot]) uncorr_reg[slot] <= 1'b1;
        if (err_xlt[slot]) xlt_failed_reg[slot] <= 1'b1;
        if (err_twiddle[slot]) tw_uncorr_reg[slot] <= 1'b1;

        // queued operations that can never run go straight to draining
        if (valid_reg[slot] && phase_reg[slot] == PH_QUEUED) begin
          if (killed_reg[slot] || !supported_reg[slot]) begin
            phase_reg[slot] <= PH_DRAINING;
            if (!supported_reg[slot]) uncorr_reg[slot] <= 1'b1;
          end else if (table_bad[slot]) begin
            phase_reg[slot]  <= PH_DRAINING;
            buserr_reg[slot] <= 1'b1;
          end
        end
      end

      if (start_valid) phase_reg[start_slot] <= PH_READING;
      if (rd_done) phase_reg[rd_slot_reg] <= PH_DRAINING;

      if (req_fire) tw_sent_reg[req_owner_reg] <= 1'b1;
      if (tw_rsp_valid) begin
        tw_got_reg[rsp_owner]  <= 1'b1;
        tw_slot_reg[rsp_owner] <= tw_rsp_slot;
      end

      if (accept) begin
        phase_reg[new_slot] <= PH_QUEUED;
        inverse_reg[new_slot] <= (`LMF_UOP_OP(iss_uop) == `LMF_OP_NTT_INV);
        supported_reg[new_slot] <= iss_supported;
        killed_reg[new_slot] <= kill_valid && (`LMF_UOP_CTX(iss_uop) == kill_ctx);
        xlt_failed_reg[new_slot] <= 1'b0;
        residue_reg[new_slot] <= 1'b0;
        uncorr_reg[new_slot] <= 1'b0;
        tw_uncorr_reg[new_slot] <= 1'b0;
        buserr_reg[new_slot] <= 1'b0;
        tw_sent_reg[new_slot] <= 1'b0;
        tw_got_reg[new_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_reg[new_slot] <= `LMF_UOP_CTX(iss_uop);
      tag_reg[new_slot] <= iss_tag;
      logn_reg[new_slot] <= iss_logn;
      cnt_reg[new_slot] <= `LMF_UOP_CNT(iss_uop);
      q_reg[new_slot] <= `LMF_UOP_Q(iss_uop);
      qinv_reg[new_slot] <= `LMF_UOP_QINV(iss_uop);
      cnst_reg[new_slot] <= `LMF_UOP_CNST(iss_uop);
      q_res_reg[new_slot] <= `LMF_UOP_QRES(iss_uop);
      cnst_res_reg[new_slot] <= `LMF_UOP_CRES(iss_uop);
      addr_reg[new_slot] <= `LMF_UOP_ADDR(iss_uop);
      beats_reg[new_slot] <= iss_beats;
    end
  end

  // MODULUS GUARD
  // The held q feeds the twiddle tag, the multipliers and the butterflies, whose own checks start
  // at their ports, so it is compared with the residue carried from the expander.
  genvar guard;
  generate
    for (guard = 0; guard < SLOTS; guard = guard + 1) begin : g_guard
      wire [RES_W-1:0] held_q_res;

      lmf_res127 #(
          .WIDTH(WORD_W)
      ) u_held_q_res (
          .value  (q_reg[guard]),
          .residue(held_q_res)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          guard_err_reg[guard] <= 1'b0;
        end else begin
          guard_err_reg[guard] <= valid_reg[guard] && (held_q_res != q_res_reg[guard]);
        end
      end
    end
  endgenerate

  // TABLE REQUEST AND RESPONSE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_owner_reg <= 1'b0;
      rsp_count_reg <= 2'd0;
      rsp_order_reg <= {SLOTS{1'b0}};
    end else begin
      if (req_fire) begin
        req_valid_reg <= 1'b0;
      end else if (!req_valid_reg && want_request) begin
        req_valid_reg <= 1'b1;
        req_owner_reg <= want_owner;
      end

      case ({
        req_fire, tw_rsp_valid
      })
        2'b10: begin
          rsp_order_reg[rsp_count_reg[0]] <= req_owner_reg;
          rsp_count_reg <= rsp_count_reg + 2'd1;
        end
        2'b01: begin
          rsp_order_reg[0] <= rsp_order_reg[1];
          rsp_count_reg <= rsp_count_reg - 2'd1;
        end
        2'b11: begin
          if (rsp_count_reg == 2'd1) begin
            rsp_order_reg[0] <= req_owner_reg;
          end else begin
            rsp_order_reg[0] <= rsp_order_reg[1];
            rsp_order_reg[1] <= req_owner_reg;
          end
        end
        default: ;
      endcase
    end
  end

  // READ CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_start_reg  <= 1'b0;
      rd_active_reg <= 1'b0;
      rd_slot_reg   <= 1'b0;
    end else begin
      rd_start_reg <= start_valid;
      if (start_valid) begin
        rd_active_reg <= 1'b1;
        rd_slot_reg   <= start_slot;
      end else if (rd_done) begin
        rd_active_reg <= 1'b0;
      end
    end
  end

  // COMPLETION, RELEASE, ISSUE READY, KILL ACK
  reg [`LMF_CTX_W-1:0] release_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg <= 1'b0;
      cpl_tag_reg <= {`LMF_TAG_W{1'b0}};
      cpl_status_reg <= `LMF_ST_CLEAN;
      release_valid_reg <= 1'b0;
      release_slot_reg <= 1'b0;
      release_ctx_reg <= {`LMF_CTX_W{1'b0}};
      iss_ready_reg <= 1'b0;
      kill_ack_reg <= 1'b0;
    end else begin
      cpl_valid_reg <= done_valid;
      release_valid_reg <= done_valid && tw_got_reg[done_slot];
      if (done_valid) begin
        cpl_tag_reg <= tag_reg[done_slot];
        cpl_status_reg <= done_status;
        release_slot_reg <= tw_slot_reg[done_slot];
        release_ctx_reg <= ctx_reg[done_slot];
      end
      iss_ready_reg <= !(&valid_next);
      kill_ack_reg  <= kill_valid && !(holds_killed[0] || holds_killed[1]);
    end
  end

  // OUTPUTS
  assign iss_ready = iss_ready_reg;
  assign cpl_valid = cpl_valid_reg;
  assign cpl_tag = cpl_tag_reg;
  assign cpl_status = cpl_status_reg;

  assign tw_req_valid = req_valid_reg;
  assign tw_req_ctx = ctx_reg[req_owner_reg];
  assign tw_req_addr = addr_reg[req_owner_reg];
  assign tw_req_beats = beats_reg[req_owner_reg];
  assign tw_req_q = q_reg[req_owner_reg];
  assign tw_req_logn = logn_reg[req_owner_reg];
  assign tw_release_valid = release_valid_reg;
  assign tw_release_slot = release_slot_reg;
  assign tw_release_ctx = release_ctx_reg;
  assign kill_ack = kill_ack_reg;

  assign rd_start = rd_start_reg;
  assign rd_slot = rd_slot_reg;
  assign rd_inverse = inverse_reg[rd_slot_reg];
  assign rd_logn = logn_reg[rd_slot_reg];
  assign rd_cnt = cnt_reg[rd_slot_reg];
  assign rd_tag = tag_reg[rd_slot_reg];
  assign rd_tw_slot = tw_slot_reg[rd_slot_reg];
  // A failed translation stops the operation as a kill does, but its status stays ST_UNCORR.
  assign rd_stop = killed_reg[rd_slot_reg] || xlt_failed_reg[rd_slot_reg];

  assign op_q = {q_reg[1], q_reg[0]};
  assign op_qinv = {qinv_reg[1], qinv_reg[0]};
  assign op_cnst = {cnst_reg[1], cnst_reg[0]};
  assign op_cnst_res = {cnst_res_reg[1], cnst_res_reg[0]};
  assign op_drop = (killed_reg | xlt_failed_reg) & valid_reg;

endmodule
