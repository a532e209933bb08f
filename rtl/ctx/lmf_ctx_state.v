// Job and fault state of one context.
`include "lmf_defs.vh"

module lmf_ctx_state (
    input wire clk,
    input wire rst_n,

    // host controls
    input wire        halt,
    input wire        abort_write,
    input wire        clear,
    input wire        cpl_reset,
    input wire [ 4:0] cpl_log,
    input wire [15:0] cpl_head,
    input wire [31:0] now,

    // dispatch
    input wire        ev_hit,
    input wire [ 2:0] ev_kind,
    input wire        begin_hit,
    input wire [31:0] begin_job,
    input wire [11:0] begin_peak,
    input wire [41:0] begin_addr,

    // JOB_BEGIN check and admission
    input wire chk_hit,
    input wire chk_over_quota,
    input wire chk_addr_bad,
    input wire grant_hit,

    // parameter block
    input wire       prm_beat_hit,
    input wire       rsp_last,
    input wire       rsp_err,
    input wire       p2_hit,
    input wire       p2_header,
    input wire       p2_param_bad,
    input wire       p2_addr_bad,
    input wire       p2_last,
    input wire [4:0] p2_count,
    input wire       psrc_take,

    // records and release
    input wire rsrc_take,
    input wire rec_rsp_hit,
    input wire jend_hit,
    input wire rel_take,
    input wire rel_done_hit,

    // faults
    input wire                    kill_hit,
    input wire [`LMF_FAULT_W-1:0] kill_code,
    input wire                    kdone_hit,
    input wire                    fault_wait,
    input wire                    bursts,
    input wire                    ring_held,      // a ring request of the context not yet accepted
    input wire                    fetch_err_hit,
    input wire [            15:0] ring_head,
    input wire [            15:0] ring_consumed,
    input wire                    flt_take,

    // activity
    input wire ring_quiet,
    input wire fetch_busy,
    input wire desc_busy,
    input wire cmd_idle,
    input wire sb_empty,

    // state
    output wire [2:0] visible_state,
    output wire [1:0] mode,
    output wire       fetch_enable,
    output wire       dead,
    output wire       drop,
    output wire       clear_accept,
    output wire       job_active,
    output wire       halted,
    output wire       config_ok,
    output wire       enq,
    output wire       ack_ok,

    // job data
    output wire [`LMF_FAULT_W-1:0] fault_code,
    output wire [            31:0] job_number,
    output wire [            11:0] peak,
    output wire [            41:0] prm_addr,
    output wire [             4:0] prm_beat,
    output wire [             4:0] prm_count,
    output wire                    prm_live,
    output wire                    psrc_want,
    output wire                    psrc_header,

    // record
    output wire                    rsrc_want,
    output wire [             1:0] rec_status,
    output wire [`LMF_FAULT_W-1:0] rec_code,
    output wire [            31:0] desc_count,
    output wire [            31:0] cycles,
    output wire [            15:0] cpl_index,
    output wire                    cpl_phase,
    output wire                    rec_evt,
    output wire                    rec_evt_fault,

    // release and fault report
    output wire                    rel_want,
    output wire                    flt_pend,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info
);

  localparam FAULT_W = `LMF_FAULT_W;
  localparam STATE_W = 4;
  localparam INDEX_W = 16;

  // STATES
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_CHECK = 4'd1;
  localparam [STATE_W-1:0] S_QUEUED = 4'd2;
  localparam [STATE_W-1:0] S_PRM_HDR = 4'd3;
  localparam [STATE_W-1:0] S_PRM_BODY = 4'd4;
  localparam [STATE_W-1:0] S_RUN = 4'd5;
  localparam [STATE_W-1:0] S_END = 4'd6;
  localparam [STATE_W-1:0] S_REL = 4'd7;
  localparam [STATE_W-1:0] S_REC = 4'd8;
  localparam [STATE_W-1:0] S_SKIP = 4'd9;
  localparam [STATE_W-1:0] S_DEAD = 4'd10;
  localparam [STATE_W-1:0] S_FREC = 4'd11;
  localparam [STATE_W-1:0] S_FAULTED = 4'd12;

  // host-visible states
  localparam [2:0] V_IDLE = 3'd0;
  localparam [2:0] V_QUEUED = 3'd1;
  localparam [2:0] V_PARAM = 3'd2;
  localparam [2:0] V_RUN = 3'd3;
  localparam [2:0] V_END = 3'd4;
  localparam [2:0] V_KILL = 3'd5;
  localparam [2:0] V_FAULTED = 3'd6;
  localparam [2:0] V_SKIP = 3'd7;

  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_RUN = 2'd1;
  localparam [1:0] MODE_BEGIN = 2'd2;
  localparam [1:0] MODE_SKIP = 2'd3;
  localparam [2:0] EV_SEND = 3'd0;
  localparam [2:0] EV_SEND_END = 3'd1;
  localparam [2:0] EV_BEGIN = 3'd2;
  localparam [2:0] EV_SKIP_END = 3'd4;
  localparam [2:0] EV_BAD = 3'd5;
  localparam [1:0] REC_OK = 2'd0;
  localparam [1:0] REC_QUOTA = 2'd1;
  localparam [1:0] REC_FAULT = 2'd2;
  localparam [INDEX_W-1:0] INDEX_ONES = 16'hFFFF;
  localparam [INDEX_W-1:0] INDEX_ONE = 16'd1;
  localparam [4:0] BEAT_ONE = 5'd1;
  localparam [31:0] COUNT_ONE = 32'd1;

  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg                stop_reg;  // own fault reported, kill not yet seen
  reg                killed_reg;  // kill seen, fault record not yet written
  reg                kdone_reg;
  reg                rec_quota_reg;
  reg                rec_sent_reg;
  reg                prm_out_reg;
  reg  [        4:0] prm_beat_reg;
  reg  [        4:0] prm_count_reg;
  reg  [       41:0] prm_addr_reg;
  reg  [       31:0] job_number_reg;
  reg  [       11:0] peak_reg;
  reg  [       31:0] desc_count_reg;
  reg  [       31:0] start_reg;
  reg  [       31:0] cycles_reg;
  reg  [FAULT_W-1:0] fault_code_reg;
  reg  [INDEX_W-1:0] cpl_index_reg;
  reg                cpl_phase_reg;
  reg                rel_sent_reg;
  reg                rel_dead_reg;  // a reservation granted after the kill must be returned
  reg                drop_reg;  // a cycle after the kill, to keep the kill path off the fetch pick
  reg                flt_pend_reg;
  reg  [FAULT_W-1:0] flt_code_reg;
  reg  [       31:0] flt_info_reg;

  wire               alive;
  wire               in_prm;
  wire               in_dead;
  wire               admitted;
  wire [INDEX_W-1:0] cpl_mask;
  wire [INDEX_W-1:0] cpl_next;
  wire               room;

  assign alive = !stop_reg && !killed_reg && !fault_wait;
  assign in_prm = (state_reg == S_PRM_HDR) || (state_reg == S_PRM_BODY);
  assign in_dead = (state_reg == S_DEAD) || (state_reg == S_FREC) || (state_reg == S_FAULTED);
  assign admitted = in_prm || (state_reg == S_RUN) || (state_reg == S_END);
  assign cpl_mask = ~(INDEX_ONES << cpl_log);
  assign cpl_next = (cpl_index_reg + INDEX_ONE) & cpl_mask;
  assign room = (cpl_next != cpl_head);

  // OWN FAULTS
  reg               raise;
  reg [FAULT_W-1:0] raise_code;
  reg [       31:0] raise_info;

  always @* begin
    raise      = 1'b1;
    raise_code = `LMF_FAULT_NONE;
    raise_info = 32'd0;
    if (fetch_err_hit) begin
      raise_code = `LMF_FAULT_RING_BUS;
      raise_info = {16'd0, ring_head};
    end else if (ev_hit && (ev_kind == EV_BAD)) begin
      raise_code = `LMF_FAULT_OPCODE;
      raise_info = {16'd0, ring_consumed};
    end else if (chk_hit && (state_reg == S_CHECK) && !chk_over_quota && chk_addr_bad) begin
      raise_code = `LMF_FAULT_ADDR;
      raise_info = {begin_addr[25:0], 6'd0};
    end else if (p2_hit && in_prm && p2_param_bad) begin
      raise_code = `LMF_FAULT_PARAM;
      raise_info = {prm_addr_reg[25:0], 6'd0};
    end else if (p2_hit && in_prm && p2_addr_bad) begin
      raise_code = `LMF_FAULT_ADDR;
      raise_info = {prm_addr_reg[25:0], 6'd0};
    end else if (prm_beat_hit && in_prm && rsp_err) begin
      raise_code = `LMF_FAULT_RING_BUS;
      raise_info = {prm_addr_reg[25:0], 6'd0};
    end else if (rec_rsp_hit && (state_reg == S_REC) && rsp_err) begin
      raise_code = `LMF_FAULT_RING_BUS;
      raise_info = {16'd0, cpl_index_reg};
    end else if (abort_write) begin
      raise_code = `LMF_FAULT_ABORT;
    end else begin
      raise = 1'b0;
    end
    raise = raise && alive && !in_dead && !kill_hit;
  end

  // STATE
  reg state_enq;
  reg kill_new;
  reg enter_dead;

  always @* begin
    state_next = state_reg;
    state_enq  = 1'b0;
    case (state_reg)
      S_IDLE: if (ev_hit && (ev_kind == EV_BEGIN)) state_next = S_CHECK;
      S_CHECK: begin
        if (chk_hit) begin
          if (!alive || (chk_addr_bad && !chk_over_quota)) begin
            state_next = S_IDLE;
          end else if (chk_over_quota) begin
            state_next = S_REC;
          end else begin
            state_next = S_QUEUED;
            state_enq  = 1'b1;
          end
        end
      end
      S_QUEUED: if (grant_hit) state_next = S_PRM_HDR;
      S_PRM_HDR: begin
        if (p2_hit && p2_header && !p2_param_bad && !p2_addr_bad && alive) begin
          state_next = S_PRM_BODY;
        end
      end
      S_PRM_BODY: begin
        if (p2_hit && !p2_header && !p2_param_bad && p2_last && alive) state_next = S_RUN;
      end
      S_RUN: if (ev_hit && (ev_kind == EV_SEND_END)) state_next = S_END;
      // A job whose fault has been raised completes with the fault record only.
      S_END: if (jend_hit) state_next = alive ? S_REL : S_DEAD;
      S_REL: if (rel_done_hit) state_next = S_REC;
      S_REC: begin
        if (rec_rsp_hit) begin
          if (killed_reg) begin
            state_next = S_DEAD;
          end else if (rec_quota_reg && !rsp_err) begin
            state_next = S_SKIP;
          end else begin
            state_next = S_IDLE;
          end
        end
      end
      S_SKIP: if (ev_hit && (ev_kind == EV_SKIP_END)) state_next = S_IDLE;
      // A ring request still held at the port has no burst yet, so it is waited for as well.
      S_DEAD: if (kdone_reg && !bursts && !ring_held) state_next = S_FREC;
      S_FREC: if (rec_rsp_hit) state_next = S_FAULTED;
      S_FAULTED: if (clear) state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase

    // JOB_END retirement in the same cycle as a kill is taken first, so the job completes.
    kill_new = kill_hit && !killed_reg && (state_next != S_FAULTED);
    if (kill_new && (state_next != S_REL) && (state_next != S_REC)) begin
      state_next = S_DEAD;
    end
    enter_dead = (state_next == S_DEAD) && (state_reg != S_DEAD);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      stop_reg       <= 1'b0;
      killed_reg     <= 1'b0;
      kdone_reg      <= 1'b0;
      rec_quota_reg  <= 1'b0;
      rec_sent_reg   <= 1'b0;
      prm_out_reg    <= 1'b0;
      prm_beat_reg   <= 5'd0;
      prm_count_reg  <= 5'd0;
      prm_addr_reg   <= 42'd0;
      job_number_reg <= 32'd0;
      peak_reg       <= 12'd0;
      desc_count_reg <= 32'd0;
      start_reg      <= 32'd0;
      cycles_reg     <= 32'd0;
      fault_code_reg <= `LMF_FAULT_NONE;
      cpl_index_reg  <= {INDEX_W{1'b0}};
      cpl_phase_reg  <= 1'b1;
      rel_sent_reg   <= 1'b0;
      rel_dead_reg   <= 1'b0;
      flt_pend_reg   <= 1'b0;
      flt_code_reg   <= `LMF_FAULT_NONE;
      flt_info_reg   <= 32'd0;
      drop_reg       <= 1'b0;
    end else begin
      state_reg <= state_next;
      drop_reg  <= enter_dead || kill_new;

      // job capture
      if (ev_hit && (ev_kind == EV_BEGIN) && (state_reg == S_IDLE)) begin
        desc_count_reg <= COUNT_ONE;
        cycles_reg     <= 32'd0;
      end
      if (ev_hit && ((ev_kind == EV_SEND) || (ev_kind == EV_SEND_END)) && (state_reg == S_RUN)) begin
        desc_count_reg <= desc_count_reg + COUNT_ONE;
      end
      if (begin_hit && (state_reg == S_CHECK)) begin
        job_number_reg <= begin_job;
        peak_reg       <= begin_peak;
        prm_addr_reg   <= begin_addr;
      end
      if (chk_hit && (state_reg == S_CHECK)) begin
        rec_quota_reg <= chk_over_quota;
      end
      if (rel_done_hit && (state_reg == S_REL)) begin
        rec_quota_reg <= 1'b0;
      end

      // admission and parameter block
      if (grant_hit && (state_reg == S_QUEUED)) begin
        start_reg    <= now;
        prm_beat_reg <= 5'd0;
        prm_out_reg  <= 1'b0;
      end
      if (grant_hit && ((state_reg != S_QUEUED) || kill_new)) begin
        rel_dead_reg <= 1'b1;
      end
      if (psrc_take) begin
        prm_out_reg <= 1'b1;
      end
      if (prm_beat_hit && in_prm) begin
        prm_beat_reg <= prm_beat_reg + BEAT_ONE;
        if (rsp_last) prm_out_reg <= 1'b0;
      end
      if (p2_hit && p2_header && (state_reg == S_PRM_HDR)) begin
        prm_count_reg <= p2_count;
      end

      // completion
      if (jend_hit && (state_reg == S_END)) begin
        cycles_reg <= now - start_reg;
      end
      if (rel_take) begin
        rel_sent_reg <= 1'b1;
      end
      if (rel_done_hit) begin
        rel_sent_reg <= 1'b0;
        rel_dead_reg <= 1'b0;
      end
      if (rsrc_take) begin
        rec_sent_reg <= 1'b1;
      end
      if (rec_rsp_hit) begin
        rec_sent_reg <= 1'b0;
        if (!rsp_err) begin
          cpl_index_reg <= cpl_next;
          if (cpl_next == {INDEX_W{1'b0}}) cpl_phase_reg <= !cpl_phase_reg;
        end
      end
      if (cpl_reset) begin
        cpl_index_reg <= {INDEX_W{1'b0}};
        cpl_phase_reg <= 1'b1;
      end

      // faults
      if (raise) begin
        stop_reg     <= 1'b1;
        flt_pend_reg <= 1'b1;
        flt_code_reg <= raise_code;
        flt_info_reg <= raise_info;
      end else if (flt_take) begin
        flt_pend_reg <= 1'b0;
      end
      if (kill_new) begin
        killed_reg     <= 1'b1;
        fault_code_reg <= kill_code;
        if (admitted) cycles_reg <= now - start_reg;
      end
      if (kdone_hit && (killed_reg || kill_new)) begin
        kdone_reg <= 1'b1;
      end
      if (enter_dead) begin
        prm_out_reg <= 1'b0;
      end
      if ((state_reg == S_FREC) && rec_rsp_hit) begin
        killed_reg <= 1'b0;
        kdone_reg  <= 1'b0;
      end
      if ((state_reg == S_FAULTED) && clear) begin
        stop_reg       <= 1'b0;
        fault_code_reg <= `LMF_FAULT_NONE;
      end
    end
  end

  // OUTPUTS
  reg [2:0] visible;

  always @* begin
    case (state_reg)
      S_IDLE, S_CHECK: visible = V_IDLE;
      S_QUEUED: visible = V_QUEUED;
      S_PRM_HDR, S_PRM_BODY: visible = V_PARAM;
      S_RUN: visible = V_RUN;
      S_END, S_REL: visible = V_END;
      S_REC: visible = rec_quota_reg ? V_SKIP : V_END;
      S_SKIP: visible = V_SKIP;
      S_FAULTED: visible = V_FAULTED;
      default: visible = V_KILL;
    endcase
    if (!alive && (state_reg != S_FAULTED)) visible = V_KILL;
  end

  assign visible_state = visible;
  assign mode = !alive ? MODE_NONE : (state_reg == S_RUN) ? MODE_RUN :
      (state_reg == S_IDLE) ? MODE_BEGIN : (state_reg == S_SKIP) ? MODE_SKIP : MODE_NONE;
  assign fetch_enable = !halt && alive && !in_dead;
  assign dead = killed_reg || in_dead;
  assign drop = drop_reg;
  assign clear_accept = (state_reg == S_FAULTED) && clear;
  assign job_active = admitted && !killed_reg;
  assign halted = halt && !fetch_busy && !prm_out_reg && !rec_sent_reg && !desc_busy && cmd_idle &&
      sb_empty && ((state_reg == S_FAULTED) || (alive && (state_reg != S_CHECK) &&
      (state_reg != S_REL) && (state_reg != S_REC) && (state_reg != S_DEAD) &&
      (state_reg != S_FREC)));
  assign config_ok = (state_reg == S_FAULTED) || ((state_reg == S_IDLE) && alive && ring_quiet);
  // The enqueue is raised in S_CHECK only, where a new kill always wins. Its kill term is taken
  // straight from the kill input so that the dispatch event never reaches the admission queue.
  assign enq = state_enq && !(kill_hit && !killed_reg);
  // A kill that finds an earlier job's record due is acknowledged while the record waits, because
  // a full completion ring can hold the record for any time.
  assign ack_ok = (in_dead || ((state_reg == S_REC) && killed_reg)) && !rel_dead_reg &&
      !rel_sent_reg && !desc_busy;

  assign fault_code = fault_code_reg;
  assign job_number = job_number_reg;
  assign peak = peak_reg;
  assign prm_addr = prm_addr_reg;
  assign prm_beat = prm_beat_reg;
  assign prm_count = prm_count_reg;
  assign prm_live = in_prm && alive;
  assign psrc_want = alive && !halt && !prm_out_reg &&
      (((state_reg == S_PRM_HDR) && (prm_beat_reg == 5'd0)) ||
      ((state_reg == S_PRM_BODY) && (prm_beat_reg == BEAT_ONE)));
  assign psrc_header = (state_reg == S_PRM_HDR);

  assign rsrc_want = ((state_reg == S_REC) || (state_reg == S_FREC)) && !rec_sent_reg && room;
  assign rec_status = (state_reg == S_FREC) ? REC_FAULT : rec_quota_reg ? REC_QUOTA : REC_OK;
  assign rec_code = (state_reg == S_FREC) ? fault_code_reg :
      rec_quota_reg ? `LMF_FAULT_QUOTA : `LMF_FAULT_NONE;
  assign desc_count = desc_count_reg;
  assign cycles = cycles_reg;
  assign cpl_index = cpl_index_reg;
  assign cpl_phase = cpl_phase_reg;
  assign rec_evt = rec_rsp_hit && (((state_reg == S_REC) && !rsp_err) || (state_reg == S_FREC));
  assign rec_evt_fault = (state_reg == S_FREC);

  assign rel_want = ((state_reg == S_REL) || rel_dead_reg) && !rel_sent_reg;
  assign flt_pend = flt_pend_reg;
  assign flt_code = flt_code_reg;
  assign flt_info = flt_info_reg;

endmodule
