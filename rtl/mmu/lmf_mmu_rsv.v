// Per-context reservations: admission of declared peaks, writer charges and page accounting.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_rsv #(
    parameter PAGES = 2048
) (
    input wire clk,
    input wire rst_n,

    input wire init_done,
    input wire fatal,

    // context manager
    input  wire                  adm_req_valid,
    output wire                  adm_req_ready,
    input  wire [`LMF_CTX_W-1:0] adm_req_ctx,
    input  wire [          11:0] adm_req_pages,

    // scoreboard
    input  wire                  rsv_req_valid,
    output wire                  rsv_req_ready,
    input  wire [`LMF_TAG_W-1:0] rsv_req_tag,
    output wire                  rsv_rsp_valid,
    output wire                  rsv_rsp_fit,
    output wire                  rsv_rsp_final,

    input  wire [`LMF_WINDOW*`LMF_MMU_SLOT_STATE_W-1:0] slot_state_flat,
    input  wire [           `LMF_WINDOW*`LMF_CTX_W-1:0] slot_ctx_flat,
    input  wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] slot_need_flat,
    output wire                                         charge_valid,
    output wire [                       `LMF_TAG_W-1:0] charge_tag,

    // accounting events
    input wire                       refund_valid,
    input wire [     `LMF_CTX_W-1:0] refund_ctx,
    // A refund never exceeds the context's peak, which fits in 13 bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_MMU_NEED_W-1:0] refund_pages,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       took_valid,
    input wire [     `LMF_CTX_W-1:0] took_ctx,
    input wire [                3:0] took_count,
    input wire                       gave_valid,
    input wire [     `LMF_CTX_W-1:0] gave_ctx,
    input wire [                3:0] gave_count,
    input wire                       vnew_valid,
    input wire [     `LMF_CTX_W-1:0] vnew_ctx,
    input wire                       vdone_valid,
    input wire [     `LMF_CTX_W-1:0] vdone_ctx,

    // releases still under way
    input wire [           `LMF_MMU_CTL_STAGES-1:0] stage_busy,
    input wire [`LMF_MMU_CTL_STAGES*`LMF_CTX_W-1:0] stage_ctx,
    input wire [                               1:0] decq_push_valid,
    input wire [                  2*`LMF_CTX_W-1:0] decq_push_ctx,
    input wire                                      decq_pop_valid,
    input wire [                    `LMF_CTX_W-1:0] decq_pop_ctx,
    input wire                                      relq_push_valid,
    input wire [                    `LMF_CTX_W-1:0] relq_push_ctx,
    input wire                                      prel_valid,
    input wire [                    `LMF_CTX_W-1:0] prel_ctx,
    input wire [                               2:0] prel_last,

    // closing contexts
    input wire [ `LMF_CTXS-1:0] closing,
    input wire                  kill_start,
    input wire [`LMF_CTX_W-1:0] kill_start_ctx,
    input wire                  jrel_start,
    input wire [`LMF_CTX_W-1:0] jrel_start_ctx,

    output wire [`LMF_CTXS-1:0] clean,
    output wire [         12:0] unreserved
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam NEED_W = `LMF_MMU_NEED_W;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam COUNT_W = 13;  // up to PAGES
  localparam VCOUNT_W = `LMF_MMU_VER_W + 1;
  localparam SLOTS = `LMF_WINDOW;
  localparam DEC_W = 4;  // deferred drops, at most 12 in two queues
  localparam POOL_W = 6;  // pages in the pool's release queue, at most 32
  localparam integer PAGES_INDEX = PAGES;
  localparam [COUNT_W-1:0] PAGES_COUNT = PAGES_INDEX[COUNT_W-1:0];

  integer                     c;

  // Per-context counters are flat vectors, context c in bits [c*W +: W].
  reg     [ CTXS*COUNT_W-1:0] peak_reg;
  reg     [ CTXS*COUNT_W-1:0] used_reg;
  reg     [ CTXS*COUNT_W-1:0] pages_reg;
  reg     [CTXS*VCOUNT_W-1:0] versions_reg;
  reg     [      COUNT_W-1:0] unreserved_reg;

  // ADMISSION
  // Ready is computed one cycle ahead from the held request. The unreserved count trails the peaks
  // by two cycles, and only an admission lowers it, so a request is looked at only once the last
  // admission has reached the count. The answer then still holds when ready is seen.
  // The request of a closing context is answered at once with nothing reserved, whatever the free
  // pages, because its kill acknowledge waits for the answer and the pages it waits for may belong
  // to a context whose own kill is queued behind it.
  localparam SETTLE_W = 2;
  reg                 adm_ready_reg;
  reg                 adm_void_reg;  // the answer reserves nothing
  reg  [SETTLE_W-1:0] adm_recent_reg;
  wire                adm_answer = adm_req_valid && adm_ready_reg;
  wire                adm_take = adm_answer && !adm_void_reg;
  wire                adm_closing = closing[adm_req_ctx];

  always @(posedge clk) begin
    if (!rst_n) begin
      adm_ready_reg  <= 1'b0;
      adm_void_reg   <= 1'b0;
      adm_recent_reg <= {SETTLE_W{1'b0}};
    end else begin
      adm_recent_reg <= {adm_recent_reg[SETTLE_W-2:0], adm_answer};
      adm_ready_reg <= adm_req_valid && !adm_ready_reg && !adm_answer && (adm_recent_reg == {SETTLE_W{1'b0}}) &&
          init_done && (adm_closing || (!fatal && ({1'b0, adm_req_pages} <= unreserved_reg)));
      adm_void_reg <= adm_closing;
    end
  end

  assign adm_req_ready = adm_ready_reg;

  // WRITER CHARGE
  // The answer is registered and the charge lands one cycle later. A request of the context
  // charged in that cycle waits one cycle so that it sees the new use.
  wire head_valid;
  wire head_take;
  wire [TAG_W-1:0] head_tag;
  wire [STATE_W-1:0] head_state = slot_state_flat[head_tag*STATE_W+:STATE_W];
  wire [CTX_W-1:0] head_ctx = slot_ctx_flat[head_tag*CTX_W+:CTX_W];
  wire [NEED_W-1:0] head_need = slot_need_flat[head_tag*NEED_W+:NEED_W];
  wire [  NEED_W:0] head_total = {{(NEED_W + 1 - COUNT_W) {1'b0}}, used_reg[head_ctx*COUNT_W+:COUNT_W]} + {1'b0, head_need};
  wire              head_fit = (head_state == `LMF_MMU_SLOT_BOUND) &&
      (head_total <= {{(NEED_W + 1 - COUNT_W) {1'b0}}, peak_reg[head_ctx*COUNT_W+:COUNT_W]});
  reg rsp_valid_reg;
  reg rsp_fit_reg;
  reg rsp_final_reg;
  reg [TAG_W-1:0] rsp_tag_reg;
  reg [CTX_W-1:0] rsp_ctx_reg;
  reg [COUNT_W-1:0] rsp_need_reg;
  wire charge_now = rsp_valid_reg && rsp_fit_reg;
  wire [CTXS-1:0] settled;

  lmf_skid #(
      .WIDTH(TAG_W)
  ) u_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsv_req_valid),
      .s_ready(rsv_req_ready),
      .s_data (rsv_req_tag),
      .m_valid(head_valid),
      .m_ready(head_take),
      .m_data (head_tag)
  );

  // A request of a context whose release starts in this cycle waits one cycle and is answered
  // against the shrunken peak. A fit taken now would be charged after the peak had shrunk without
  // it, and the writer's refund would later take the peak below zero.
  wire head_closing = (kill_start && (kill_start_ctx == head_ctx)) || (jrel_start && (jrel_start_ctx == head_ctx));

  assign head_take = head_valid && !(charge_now && (rsp_ctx_reg == head_ctx)) && !head_closing;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_fit_reg   <= 1'b0;
      rsp_final_reg <= 1'b0;
      rsp_tag_reg   <= {TAG_W{1'b0}};
      rsp_ctx_reg   <= {CTX_W{1'b0}};
      rsp_need_reg  <= {COUNT_W{1'b0}};
    end else begin
      rsp_valid_reg <= head_take;
      rsp_fit_reg   <= head_take && head_fit;
      rsp_final_reg <= head_take && settled[head_ctx];
      rsp_tag_reg   <= head_tag;
      rsp_ctx_reg   <= head_ctx;
      rsp_need_reg  <= head_need[COUNT_W-1:0];
    end
  end

  assign rsv_rsp_valid = rsp_valid_reg;
  assign rsv_rsp_fit   = rsp_fit_reg;
  assign rsv_rsp_final = rsp_final_reg;
  assign charge_valid  = charge_now;
  assign charge_tag    = rsp_tag_reg;

  // COUNTERS
  reg [      COUNT_W-1:0] plus;
  reg [      COUNT_W-1:0] minus;
  reg [      COUNT_W-1:0] add;
  reg [      COUNT_W-1:0] used_now;
  reg [      COUNT_W-1:0] peak_now;
  reg [      COUNT_W-1:0] used_after;
  reg [      COUNT_W-1:0] peak_after;
  reg [      COUNT_W-1:0] pages_now;
  reg [     VCOUNT_W-1:0] versions_now;
  reg [ CTXS*COUNT_W-1:0] peak_next;
  reg [ CTXS*COUNT_W-1:0] used_next;
  reg [ CTXS*COUNT_W-1:0] pages_next;
  reg [CTXS*VCOUNT_W-1:0] versions_next;
  reg                     start;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      used_now = used_reg[c*COUNT_W+:COUNT_W];
      peak_now = peak_reg[c*COUNT_W+:COUNT_W];
      plus = (charge_now && (rsp_ctx_reg == c[CTX_W-1:0])) ? rsp_need_reg : {COUNT_W{1'b0}};
      minus = ((refund_valid && (refund_ctx == c[CTX_W-1:0])) ? refund_pages[COUNT_W-1:0] : {COUNT_W{1'b0}}) +
          ((gave_valid && (gave_ctx == c[CTX_W-1:0])) ? {{(COUNT_W - 4) {1'b0}}, gave_count} : {COUNT_W{1'b0}});
      add = (adm_take && (adm_req_ctx == c[CTX_W-1:0])) ? {1'b0, adm_req_pages} : {COUNT_W{1'b0}};
      start = (kill_start && (kill_start_ctx == c[CTX_W-1:0])) || (jrel_start && (jrel_start_ctx == c[CTX_W-1:0]));
      used_after = used_now + plus - minus;
      // A closing context keeps only what it still uses, and gives pages back as they return.
      if (start) begin
        peak_after = used_after + add;
      end else if (closing[c]) begin
        peak_after = peak_now - minus + add;
      end else begin
        peak_after = peak_now + add;
      end
      used_next[c*COUNT_W+:COUNT_W] = used_after;
      peak_next[c*COUNT_W+:COUNT_W] = peak_after;

      pages_now = pages_reg[c*COUNT_W+:COUNT_W];
      pages_next[c*COUNT_W+:COUNT_W] = pages_now +
          ((took_valid && (took_ctx == c[CTX_W-1:0])) ? {{(COUNT_W - 4) {1'b0}}, took_count} : {COUNT_W{1'b0}}) -
          ((gave_valid && (gave_ctx == c[CTX_W-1:0])) ? {{(COUNT_W - 4) {1'b0}}, gave_count} : {COUNT_W{1'b0}});
      versions_now = versions_reg[c*VCOUNT_W+:VCOUNT_W];
      versions_next[c*VCOUNT_W+:VCOUNT_W] = versions_now +
          ((vnew_valid && (vnew_ctx == c[CTX_W-1:0])) ? {{(VCOUNT_W - 1) {1'b0}}, 1'b1} : {VCOUNT_W{1'b0}}) -
          ((vdone_valid && (vdone_ctx == c[CTX_W-1:0])) ? {{(VCOUNT_W - 1) {1'b0}}, 1'b1} : {VCOUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg     <= {CTXS * COUNT_W{1'b0}};
      used_reg     <= {CTXS * COUNT_W{1'b0}};
      pages_reg    <= {CTXS * COUNT_W{1'b0}};
      versions_reg <= {CTXS * VCOUNT_W{1'b0}};
    end else begin
      peak_reg <= peak_next;
      used_reg <= used_next;
      pages_reg <= pages_next;
      versions_reg <= versions_next;
    end
  end

  // UNRESERVED PAGES
  // The pages left to admit are PAGES minus every peak, summed over two registered stages so that
  // no adder chain runs across all sixteen contexts. Admission waits for the sum to catch up.
  localparam PARTS = 4;
  reg     [PARTS*COUNT_W-1:0] part_reg;
  reg     [      COUNT_W-1:0] part_sum;
  integer                     q;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_reg       <= {PARTS * COUNT_W{1'b0}};
      unreserved_reg <= PAGES_COUNT;
    end else begin
      for (q = 0; q < PARTS; q = q + 1) begin
        part_reg[q*COUNT_W+:COUNT_W] <= peak_reg[(4*q)*COUNT_W+:COUNT_W] + peak_reg[(4*q+1)*COUNT_W+:COUNT_W] +
            peak_reg[(4*q+2)*COUNT_W+:COUNT_W] + peak_reg[(4*q+3)*COUNT_W+:COUNT_W];
      end
      unreserved_reg <= PAGES_COUNT - part_sum;
    end
  end

  always @* begin
    part_sum = {COUNT_W{1'b0}};
    for (q = 0; q < PARTS; q = q + 1) part_sum = part_sum + part_reg[q*COUNT_W+:COUNT_W];
  end

  // CLEAN CONTEXTS
  // A slot that is bound, undone or retiring still counts. Its retire may wait in the queue
  // behind other contexts' retires after every page of the context has returned, and a kill
  // acknowledged in that gap would let the late commit land on a reused context.
  reg     [CTXS-1:0] occupied;
  integer            o;

  always @* begin
    occupied = {CTXS{1'b0}};
    for (o = 0; o < SLOTS; o = o + 1) begin
      if (slot_state_flat[o*STATE_W+:STATE_W] != `LMF_MMU_SLOT_FREE)
        occupied[slot_ctx_flat[o*CTX_W+:CTX_W]] = 1'b1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_clean
      assign clean[g] = !occupied[g] && (peak_reg[g*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) &&
          (used_reg[g*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) && (pages_reg[g*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) &&
          (versions_reg[g*VCOUNT_W+:VCOUNT_W] == {VCOUNT_W{1'b0}});
    end
  endgenerate

  // SETTLED CONTEXTS
  // A context is settled when nothing already retired can still lower its use: no retire queued,
  // no step of it in the control pipeline, no deferred drop, no version being walked and no page
  // waiting to be pushed. A refusal given to a settled context stands until it retires more work.
  reg     [   CTXS*DEC_W-1:0] dec_pend_reg;
  reg     [CTXS*VCOUNT_W-1:0] rel_pend_reg;
  reg     [  CTXS*POOL_W-1:0] pool_pend_reg;
  reg     [   CTXS*DEC_W-1:0] dec_pend_next;
  reg     [CTXS*VCOUNT_W-1:0] rel_pend_next;
  reg     [  CTXS*POOL_W-1:0] pool_pend_next;
  reg     [         CTXS-1:0] retiring;
  reg     [         CTXS-1:0] in_pipe;
  reg     [      STATE_W-1:0] slot_state;
  integer                     s;

  always @* begin
    retiring = {CTXS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_state = slot_state_flat[s*STATE_W+:STATE_W];
      if ((slot_state == `LMF_MMU_SLOT_RETIRING) || (slot_state == `LMF_MMU_SLOT_UNDO)) begin
        retiring[slot_ctx_flat[s*CTX_W+:CTX_W]] = 1'b1;
      end
    end
    in_pipe = {CTXS{1'b0}};
    for (s = 0; s < `LMF_MMU_CTL_STAGES; s = s + 1) begin
      if (stage_busy[s]) in_pipe[stage_ctx[s*CTX_W+:CTX_W]] = 1'b1;
    end
    if (relq_push_valid) in_pipe[relq_push_ctx] = 1'b1;
    for (c = 0; c < CTXS; c = c + 1) begin
      dec_pend_next[c*DEC_W+:DEC_W] = dec_pend_reg[c*DEC_W+:DEC_W] +
          ((decq_push_valid[0] && (decq_push_ctx[0+:CTX_W] == c[CTX_W-1:0])) ? {{(DEC_W - 1) {1'b0}}, 1'b1} : {DEC_W{1'b0}}) +
          ((decq_push_valid[1] && (decq_push_ctx[CTX_W+:CTX_W] == c[CTX_W-1:0])) ? {{(DEC_W - 1) {1'b0}}, 1'b1} : {DEC_W{1'b0}}) -
          ((decq_pop_valid && (decq_pop_ctx == c[CTX_W-1:0])) ? {{(DEC_W - 1) {1'b0}}, 1'b1} : {DEC_W{1'b0}});
      rel_pend_next[c*VCOUNT_W+:VCOUNT_W] = rel_pend_reg[c*VCOUNT_W+:VCOUNT_W] +
          ((relq_push_valid && (relq_push_ctx == c[CTX_W-1:0])) ? {{(VCOUNT_W - 1) {1'b0}}, 1'b1} : {VCOUNT_W{1'b0}}) -
          ((vdone_valid && (vdone_ctx == c[CTX_W-1:0])) ? {{(VCOUNT_W - 1) {1'b0}}, 1'b1} : {VCOUNT_W{1'b0}});
      pool_pend_next[c*POOL_W+:POOL_W] = pool_pend_reg[c*POOL_W+:POOL_W] +
          ((prel_valid && (prel_ctx == c[CTX_W-1:0])) ? {{(POOL_W - 3) {1'b0}}, prel_last} + 6'd1 : {POOL_W{1'b0}}) -
          ((gave_valid && (gave_ctx == c[CTX_W-1:0])) ? {{(POOL_W - 4) {1'b0}}, gave_count} : {POOL_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_pend_reg  <= {CTXS * DEC_W{1'b0}};
      rel_pend_reg  <= {CTXS * VCOUNT_W{1'b0}};
      pool_pend_reg <= {CTXS * POOL_W{1'b0}};
    end else begin
      dec_pend_reg  <= dec_pend_next;
      rel_pend_reg  <= rel_pend_next;
      pool_pend_reg <= pool_pend_next;
    end
  end

  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_settled
      assign settled[g] = !retiring[g] && !in_pipe[g] && (dec_pend_reg[g*DEC_W+:DEC_W] == {DEC_W{1'b0}}) &&
          (rel_pend_reg[g*VCOUNT_W+:VCOUNT_W] == {VCOUNT_W{1'b0}}) &&
          (pool_pend_reg[g*POOL_W+:POOL_W] == {POOL_W{1'b0}});
    end
  endgenerate

  assign unreserved = unreserved_reg;

endmodule
