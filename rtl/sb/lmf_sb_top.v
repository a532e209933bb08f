// Dependency scoreboard: 32-entry window from dispatch to retire, issue to six unit kinds.
`include "lmf_defs.vh"

module lmf_sb_top (
    input wire clk,
    input wire rst_n,

    // dispatch
    input  wire                  disp_valid,
    output wire                  disp_ready,
    input  wire [`LMF_UOP_W-1:0] disp_uop,
    output wire [ `LMF_CTXS-1:0] sb_ctx_credit,
    output wire [ `LMF_CTXS-1:0] sb_ctx_empty,

    // modular arithmetic unit
    output wire                     mau_iss_valid,
    input  wire                     mau_iss_ready,
    output wire [   `LMF_UOP_W-1:0] mau_iss_uop,
    output wire [   `LMF_TAG_W-1:0] mau_iss_tag,
    output wire                     mau_iss_retry,
    input  wire                     mau_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] mau_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] mau_cpl_status,

    // NTT unit
    output wire                     ntt_iss_valid,
    input  wire                     ntt_iss_ready,
    output wire [   `LMF_UOP_W-1:0] ntt_iss_uop,
    output wire [   `LMF_TAG_W-1:0] ntt_iss_tag,
    output wire                     ntt_iss_retry,
    input  wire                     ntt_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] ntt_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] ntt_cpl_status,

    // permutation unit
    output wire                     perm_iss_valid,
    input  wire                     perm_iss_ready,
    output wire [   `LMF_UOP_W-1:0] perm_iss_uop,
    output wire [   `LMF_TAG_W-1:0] perm_iss_tag,
    output wire                     perm_iss_retry,
    input  wire                     perm_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] perm_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] perm_cpl_status,

    // scaling and decomposition unit
    output wire                     scale_iss_valid,
    input  wire                     scale_iss_ready,
    output wire [   `LMF_UOP_W-1:0] scale_iss_uop,
    output wire [   `LMF_TAG_W-1:0] scale_iss_tag,
    output wire                     scale_iss_retry,
    input  wire                     scale_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] scale_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] scale_cpl_status,

    // data DMA
    output wire                     dma_iss_valid,
    input  wire                     dma_iss_ready,
    output wire [   `LMF_UOP_W-1:0] dma_iss_uop,
    output wire [   `LMF_TAG_W-1:0] dma_iss_tag,
    output wire                     dma_iss_retry,
    input  wire                     dma_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] dma_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] dma_cpl_status,

    // key and twiddle streamer
    output wire                     key_iss_valid,
    input  wire                     key_iss_ready,
    output wire [   `LMF_UOP_W-1:0] key_iss_uop,
    output wire [   `LMF_TAG_W-1:0] key_iss_tag,
    output wire                     key_iss_retry,
    input  wire                     key_cpl_valid,
    input  wire [   `LMF_TAG_W-1:0] key_cpl_tag,
    input  wire [`LMF_STATUS_W-1:0] key_cpl_status,

    // memory manager
    output wire                    bind_valid,
    input  wire                    bind_ready,
    output wire [  `LMF_TAG_W-1:0] bind_tag,
    output wire [  `LMF_UOP_W-1:0] bind_uop,
    input  wire                    bound_valid,
    input  wire [  `LMF_TAG_W-1:0] bound_tag,
    input  wire                    bind_err,
    input  wire [`LMF_FAULT_W-1:0] bind_err_code,
    output wire                    rsv_req_valid,
    input  wire                    rsv_req_ready,
    output wire [  `LMF_TAG_W-1:0] rsv_req_tag,
    input  wire                    rsv_rsp_valid,
    input  wire                    rsv_rsp_fit,
    input  wire                    rsv_rsp_final,
    output wire                    ret_valid,
    output wire [  `LMF_TAG_W-1:0] ret_tag,
    output wire                    ret_commit,

    // context manager
    output wire                  jend_valid,
    output wire [`LMF_CTX_W-1:0] jend_ctx,

    // reliability unit
    input  wire                    kill_valid,
    input  wire [  `LMF_CTX_W-1:0] kill_ctx,
    output wire                    kill_ack,
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info,
    output wire                    evt_retry,
    output wire                    evt_retire_clean
);

  localparam SLOTS = `LMF_WINDOW;
  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam UOP_W = `LMF_UOP_W;
  localparam STATUS_W = `LMF_STATUS_W;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam PORTS = `LMF_UNIT_KINDS - 1;
  localparam CREDIT = `LMF_CTX_CREDIT;
  localparam COUNT_W = 4;  // entries of one context, 0 to CREDIT

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer CREDIT_VALUE = CREDIT;
  localparam [COUNT_W-1:0] COUNT_FULL = CREDIT_VALUE[COUNT_W-1:0];

  function [TAG_W-1:0] encode;
    input [SLOTS-1:0] one_hot;
    integer i;
    begin
      encode = {TAG_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (one_hot[i]) encode = encode | i[TAG_W-1:0];
      end
    end
  endfunction

  // PORT BUNDLES
  wire [         PORTS-1:0] iss_valid;
  wire [         PORTS-1:0] iss_ready;
  wire [   PORTS*UOP_W-1:0] iss_uop;
  wire [   PORTS*TAG_W-1:0] iss_tag;
  wire [         PORTS-1:0] iss_retry;
  wire [         PORTS-1:0] cpl_valid;
  wire [   PORTS*TAG_W-1:0] cpl_tag;
  wire [PORTS*STATUS_W-1:0] cpl_status;

  assign iss_ready = {
    key_iss_ready, dma_iss_ready, scale_iss_ready, perm_iss_ready, ntt_iss_ready, mau_iss_ready
  };
  assign cpl_valid = {
    key_cpl_valid, dma_cpl_valid, scale_cpl_valid, perm_cpl_valid, ntt_cpl_valid, mau_cpl_valid
  };
  assign cpl_tag = {
    key_cpl_tag, dma_cpl_tag, scale_cpl_tag, perm_cpl_tag, ntt_cpl_tag, mau_cpl_tag
  };
  assign cpl_status = {
    key_cpl_status,
    dma_cpl_status,
    scale_cpl_status,
    perm_cpl_status,
    ntt_cpl_status,
    mau_cpl_status
  };

  assign mau_iss_valid = iss_valid[0];
  assign mau_iss_uop = iss_uop[0*UOP_W+:UOP_W];
  assign mau_iss_tag = iss_tag[0*TAG_W+:TAG_W];
  assign mau_iss_retry = iss_retry[0];
  assign ntt_iss_valid = iss_valid[1];
  assign ntt_iss_uop = iss_uop[1*UOP_W+:UOP_W];
  assign ntt_iss_tag = iss_tag[1*TAG_W+:TAG_W];
  assign ntt_iss_retry = iss_retry[1];
  assign perm_iss_valid = iss_valid[2];
  assign perm_iss_uop = iss_uop[2*UOP_W+:UOP_W];
  assign perm_iss_tag = iss_tag[2*TAG_W+:TAG_W];
  assign perm_iss_retry = iss_retry[2];
  assign scale_iss_valid = iss_valid[3];
  assign scale_iss_uop = iss_uop[3*UOP_W+:UOP_W];
  assign scale_iss_tag = iss_tag[3*TAG_W+:TAG_W];
  assign scale_iss_retry = iss_retry[3];
  assign dma_iss_valid = iss_valid[4];
  assign dma_iss_uop = iss_uop[4*UOP_W+:UOP_W];
  assign dma_iss_tag = iss_tag[4*TAG_W+:TAG_W];
  assign dma_iss_retry = iss_retry[4];
  assign key_iss_valid = iss_valid[5];
  assign key_iss_uop = iss_uop[5*UOP_W+:UOP_W];
  assign key_iss_tag = iss_tag[5*TAG_W+:TAG_W];
  assign key_iss_retry = iss_retry[5];

  // INPUT REGISTERS
  // Completions and the kill are taken one cycle late, so every decision of the window is made
  // from registered state.
  reg [         PORTS-1:0] cpl_valid_reg;
  reg [   PORTS*TAG_W-1:0] cpl_tag_reg;
  reg [PORTS*STATUS_W-1:0] cpl_status_reg;
  reg                      kill_valid_reg;
  reg [         CTX_W-1:0] kill_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg  <= {PORTS{1'b0}};
      cpl_tag_reg    <= {(PORTS * TAG_W) {1'b0}};
      cpl_status_reg <= {(PORTS * STATUS_W) {1'b0}};
      kill_valid_reg <= 1'b0;
      kill_ctx_reg   <= {CTX_W{1'b0}};
    end else begin
      cpl_valid_reg  <= cpl_valid;
      cpl_tag_reg    <= cpl_tag;
      cpl_status_reg <= cpl_status;
      kill_valid_reg <= kill_valid;
      kill_ctx_reg   <= kill_ctx;
    end
  end

  // SLOT STATE VECTORS
  wire [             SLOTS-1:0] slot_valid;
  wire [       SLOTS*UOP_W-1:0] slot_uop;
  wire [       SLOTS*CTX_W-1:0] slot_ctx;
  wire [        SLOTS*CTXS-1:0] slot_ctx_hot;
  wire [       SLOTS*PORTS-1:0] slot_port;
  wire [             SLOTS-1:0] slot_writes;
  wire [             SLOTS-1:0] slot_barrier;
  wire [             SLOTS-1:0] slot_job_end;
  wire [    SLOTS*HANDLE_W-1:0] slot_dst_lo;
  wire [SLOTS*(HANDLE_W+1)-1:0] slot_dst_hi;
  wire [             SLOTS-1:0] slot_issuable;
  wire [             SLOTS-1:0] slot_in_retry;
  wire [             SLOTS-1:0] slot_done;
  wire [             SLOTS-1:0] slot_commit;
  wire [             SLOTS-1:0] slot_clean;
  wire [             SLOTS-1:0] slot_tried;
  wire [             SLOTS-1:0] slot_need_rsv;
  wire [             SLOTS-1:0] slot_can_ask;
  wire [             SLOTS-1:0] slot_retire_seen;
  wire [             SLOTS-1:0] slot_blocked;
  wire [             SLOTS-1:0] slot_killed;
  wire [             SLOTS-1:0] slot_ctx_retire;
  wire [             SLOTS-1:0] dep_clear;
  wire [             SLOTS-1:0] oldest;
  wire [       SLOTS*SLOTS-1:0] older;
  wire [              CTXS-1:0] ctx_blocked;
  wire [              CTXS-1:0] fault_pending;

  // DISPATCH
  wire [             PORTS-1:0] new_port;
  wire                          new_barrier;
  wire                          new_job_end;
  wire                          new_writes;
  wire                          new_allocates;
  wire                          new_read0;
  wire                          new_read1;
  wire                          new_read2;
  wire [          HANDLE_W-1:0] new_src0_lo;
  wire [            HANDLE_W:0] new_src0_hi;
  wire [          HANDLE_W-1:0] new_src1_lo;
  wire [            HANDLE_W:0] new_src1_hi;
  wire [          HANDLE_W-1:0] new_src2_lo;
  wire [            HANDLE_W:0] new_src2_hi;
  wire [          HANDLE_W-1:0] new_dst_lo;
  wire [            HANDLE_W:0] new_dst_hi;
  wire [             CTX_W-1:0] new_ctx;

  lmf_sb_decode u_decode (
      .uop      (disp_uop),
      .port     (new_port),
      .barrier  (new_barrier),
      .job_end  (new_job_end),
      .writes   (new_writes),
      .allocates(new_allocates),
      .read0    (new_read0),
      .read1    (new_read1),
      .read2    (new_read2),
      .src0_lo  (new_src0_lo),
      .src0_hi  (new_src0_hi),
      .src1_lo  (new_src1_lo),
      .src1_hi  (new_src1_hi),
      .src2_lo  (new_src2_lo),
      .src2_hi  (new_src2_hi),
      .dst_lo   (new_dst_lo),
      .dst_hi   (new_dst_hi)
  );

  assign new_ctx = `LMF_UOP_CTX(disp_uop);

  // FREE SLOT
  // Slots are taken round robin. The memory manager closes a slot's record a few cycles after its
  // retire pulse, and a new binding of that slot waits for it, so a slot that has just left the
  // window is the last one to be reused.
  wire [SLOTS-1:0] free_slot;
  wire             alloc;

  lmf_rr_arb #(
      .N(SLOTS)
  ) u_alloc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(~slot_valid),
      .advance(alloc),
      .grant  (free_slot)
  );

  reg  [ CTXS-1:0] credit_reg;
  reg  [ CTXS-1:0] empty_reg;
  reg              bind_valid_reg;
  reg  [TAG_W-1:0] bind_tag_reg;
  reg  [UOP_W-1:0] bind_uop_reg;
  wire [SLOTS-1:0] alloc_slot;

  // The bind port is one register, so dispatch stalls while bind_ready is low. The credit is
  // looked up only with a dispatch offered, because the context field is unknown before the first.
  // The binding result comes back later by tag, and the entry waits in the bind phase until then.
  // A dispatch of the context under kill is taken and dropped without a slot, because with the
  // window full of other contexts' work it would otherwise hold the kill until one of them retires.
  wire             disp_killed;

  assign disp_killed = disp_valid && kill_valid_reg && (new_ctx == kill_ctx_reg);
  assign disp_ready = rst_n && (disp_killed || ((|free_slot) && (!disp_valid ||
      credit_reg[new_ctx]) && (!bind_valid_reg || bind_ready)));
  assign alloc = disp_valid && disp_ready && !disp_killed;
  assign alloc_slot = alloc ? free_slot : {SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      bind_valid_reg <= 1'b0;
      bind_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      if (alloc) begin
        bind_valid_reg <= 1'b1;
        bind_tag_reg   <= encode(free_slot);
      end else if (bind_ready) begin
        bind_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) bind_uop_reg <= disp_uop;
  end

  assign bind_valid = bind_valid_reg;
  assign bind_tag   = bind_tag_reg;
  assign bind_uop   = bind_uop_reg;

  // BINDING RESULT
  wire [SLOTS-1:0] check_slot;
  wire [SLOTS-1:0] bind_ok;
  wire [SLOTS-1:0] bind_fail;

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_check
      localparam [TAG_W-1:0] INDEX = i;
      assign check_slot[i] = bound_valid && (bound_tag == INDEX);
      assign bind_ok[i] = check_slot[i] && !bind_err;
      assign bind_fail[i] = check_slot[i] && bind_err;
    end
  endgenerate

  // RETIRE
  // One entry leaves per cycle through the retire port. Its hazard bits clear at the same edge
  // that loads ret_valid, so the memory manager sees a retire before any dependant issues.
  wire [SLOTS-1:0] retire_grant;
  wire [SLOTS-1:0] leave;
  reg              ret_valid_reg;
  reg  [TAG_W-1:0] ret_tag_reg;
  reg              ret_commit_reg;
  reg  [CTX_W-1:0] ret_ctx_reg;
  reg              jend_valid_reg;
  reg              evt_clean_reg;

  lmf_rr_arb #(
      .N(SLOTS)
  ) u_retire_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(slot_done),
      .advance(1'b1),
      .grant  (retire_grant)
  );

  assign leave = retire_grant | bind_fail;

  reg     [CTX_W-1:0] retire_ctx;
  reg                 retire_commit;
  reg                 retire_job_end;
  reg                 retire_clean;
  integer             r;
  always @* begin
    retire_ctx     = {CTX_W{1'b0}};
    retire_commit  = 1'b0;
    retire_job_end = 1'b0;
    retire_clean   = 1'b0;
    for (r = 0; r < SLOTS; r = r + 1) begin
      if (retire_grant[r]) begin
        retire_ctx     = retire_ctx | slot_ctx[r*CTX_W+:CTX_W];
        retire_commit  = retire_commit | slot_commit[r];
        retire_job_end = retire_job_end | slot_job_end[r];
        retire_clean   = retire_clean | slot_clean[r];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg  <= 1'b0;
      ret_tag_reg    <= {TAG_W{1'b0}};
      ret_commit_reg <= 1'b0;
      ret_ctx_reg    <= {CTX_W{1'b0}};
      jend_valid_reg <= 1'b0;
      evt_clean_reg  <= 1'b0;
    end else begin
      ret_valid_reg  <= |retire_grant;
      ret_tag_reg    <= encode(retire_grant);
      ret_commit_reg <= retire_commit;
      ret_ctx_reg    <= retire_ctx;
      jend_valid_reg <= (|retire_grant) && retire_job_end && retire_commit;
      evt_clean_reg  <= (|retire_grant) && retire_clean;
    end
  end

  assign ret_valid = ret_valid_reg;
  assign ret_tag = ret_tag_reg;
  assign ret_commit = ret_commit_reg;
  assign jend_valid = jend_valid_reg;
  assign jend_ctx = ret_ctx_reg;
  assign evt_retire_clean = evt_clean_reg;

  // CONTEXT OCCUPANCY
  reg [CTX_W-1:0] fail_ctx;
  integer b;
  always @* begin
    fail_ctx = {CTX_W{1'b0}};
    for (b = 0; b < SLOTS; b = b + 1) begin
      if (check_slot[b]) fail_ctx = fail_ctx | slot_ctx[b*CTX_W+:CTX_W];
    end
  end

  wire [CTXS-1:0] leave_ctx;
  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_count
      localparam [CTX_W-1:0] CTX_INDEX = c;
      reg  [COUNT_W-1:0] count_reg;
      reg  [COUNT_W-1:0] count_next;
      wire               add;
      wire               sub_retire;
      wire               sub_fail;

      assign add = alloc && (new_ctx == CTX_INDEX);
      assign sub_retire = (|retire_grant) && (retire_ctx == CTX_INDEX);
      assign sub_fail = bound_valid && bind_err && (fail_ctx == CTX_INDEX);
      assign leave_ctx[c] = sub_retire || sub_fail;

      always @* begin
        count_next = count_reg;
        if (add) count_next = count_next + COUNT_ONE;
        if (sub_retire) count_next = count_next - COUNT_ONE;
        if (sub_fail) count_next = count_next - COUNT_ONE;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg     <= {COUNT_W{1'b0}};
          credit_reg[c] <= 1'b1;
          empty_reg[c]  <= 1'b1;
        end else begin
          count_reg     <= count_next;
          credit_reg[c] <= (count_next < COUNT_FULL);
          empty_reg[c]  <= (count_next == {COUNT_W{1'b0}});
        end
      end
    end
  endgenerate

  assign sb_ctx_credit = credit_reg;
  assign sb_ctx_empty  = empty_reg;

  // KILL
  // The context is acknowledged once it holds no entry, its last retire pulse has been sent and
  // its fault report has left. Its dispatches are dropped from the registered kill on.
  wire kill_match;
  assign kill_match = kill_valid && kill_valid_reg && (kill_ctx == kill_ctx_reg);
  assign kill_ack = rst_n && kill_match && empty_reg[kill_ctx_reg] &&
      !fault_pending[kill_ctx_reg] && !(ret_valid_reg && (ret_ctx_reg == kill_ctx_reg));

  wire [CTXS-1:0] unblock;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_unblock
      localparam [CTX_W-1:0] CTX_INDEX = c;
      assign unblock[c] = kill_ack && (kill_ctx_reg == CTX_INDEX);
    end
  endgenerate

  // REISSUE TOKEN
  // One entry in the retry phase is made ready per cycle, so at most one reissue is picked per
  // cycle and evt_retry counts every one.
  wire [SLOTS-1:0] token_grant;
  reg  [SLOTS-1:0] token_reg;

  lmf_rr_arb #(
      .N(SLOTS)
  ) u_token_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(slot_in_retry & ~slot_blocked),
      .advance(1'b1),
      .grant  (token_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) token_reg <= {SLOTS{1'b0}};
    else token_reg <= token_grant;
  end

  // SLOTS
  wire [SLOTS-1:0] pick;
  wire [SLOTS-1:0] launch;
  wire [SLOTS-1:0] rsv_ask;
  wire [SLOTS-1:0] rsv_answer;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      wire    [   CTX_W-1:0] ctx;
      reg                    hit;
      reg     [STATUS_W-1:0] status;
      integer                k;

      localparam [TAG_W-1:0] INDEX = i;
      always @* begin
        hit    = 1'b0;
        status = {STATUS_W{1'b0}};
        for (k = 0; k < PORTS; k = k + 1) begin
          if (cpl_valid_reg[k] && (cpl_tag_reg[k*TAG_W+:TAG_W] == INDEX)) begin
            hit    = 1'b1;
            status = status | cpl_status_reg[k*STATUS_W+:STATUS_W];
          end
        end
      end

      assign ctx = slot_ctx[i*CTX_W+:CTX_W];
      assign slot_killed[i] = kill_valid_reg && (ctx == kill_ctx_reg);
      assign slot_blocked[i] = ctx_blocked[ctx] || slot_killed[i];
      assign slot_ctx_retire[i] = leave_ctx[ctx];

      for (c = 0; c < CTXS; c = c + 1) begin : g_hot
        localparam [CTX_W-1:0] CTX_INDEX = c;
        assign slot_ctx_hot[i*CTXS+c] = (ctx == CTX_INDEX);
      end

      lmf_sb_slot u_slot (
          .clk            (clk),
          .rst_n          (rst_n),
          .alloc          (alloc_slot[i]),
          .alloc_uop      (disp_uop),
          .alloc_port     (new_port),
          .alloc_writes   (new_writes),
          .alloc_allocates(new_allocates),
          .alloc_barrier  (new_barrier),
          .alloc_job_end  (new_job_end),
          .alloc_dst_lo   (new_dst_lo),
          .alloc_dst_hi   (new_dst_hi),
          .bind_ok        (bind_ok[i]),
          .bind_fail      (bind_fail[i]),
          .pick           (pick[i]),
          .launch         (launch[i]),
          .cpl_hit        (hit),
          .cpl_status     (status),
          .killed         (slot_killed[i]),
          .blocked        (slot_blocked[i]),
          .dep_clear      (dep_clear[i]),
          .rsv_ask        (rsv_ask[i]),
          .rsv_answer     (rsv_answer[i]),
          .rsv_fit        (rsv_rsp_fit),
          .rsv_final      (rsv_rsp_final),
          .ctx_retire     (slot_ctx_retire[i]),
          .retire         (retire_grant[i]),
          .valid          (slot_valid[i]),
          .uop            (slot_uop[i*UOP_W+:UOP_W]),
          .ctx            (slot_ctx[i*CTX_W+:CTX_W]),
          .port           (slot_port[i*PORTS+:PORTS]),
          .writes         (slot_writes[i]),
          .barrier        (slot_barrier[i]),
          .job_end        (slot_job_end[i]),
          .dst_lo         (slot_dst_lo[i*HANDLE_W+:HANDLE_W]),
          .dst_hi         (slot_dst_hi[i*(HANDLE_W+1)+:HANDLE_W+1]),
          .issuable       (slot_issuable[i]),
          .in_retry       (slot_in_retry[i]),
          .done           (slot_done[i]),
          .commit         (slot_commit[i]),
          .clean          (slot_clean[i]),
          .tried          (slot_tried[i]),
          .need_rsv       (slot_need_rsv[i]),
          .can_ask        (slot_can_ask[i]),
          .retire_seen    (slot_retire_seen[i])
      );
    end
  endgenerate

  // ORDER
  lmf_sb_order u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_slot  (alloc_slot),
      .new_ctx     (new_ctx),
      .new_barrier (new_barrier),
      .new_writes  (new_writes),
      .new_read0   (new_read0),
      .new_read1   (new_read1),
      .new_read2   (new_read2),
      .new_src0_lo (new_src0_lo),
      .new_src0_hi (new_src0_hi),
      .new_src1_lo (new_src1_lo),
      .new_src1_hi (new_src1_hi),
      .new_src2_lo (new_src2_lo),
      .new_src2_hi (new_src2_hi),
      .new_dst_lo  (new_dst_lo),
      .new_dst_hi  (new_dst_hi),
      .slot_valid  (slot_valid),
      .slot_ctx    (slot_ctx),
      .slot_writes (slot_writes),
      .slot_barrier(slot_barrier),
      .slot_dst_lo (slot_dst_lo),
      .slot_dst_hi (slot_dst_hi),
      .leave       (leave),
      .older       (older),
      .dep_clear   (dep_clear),
      .oldest      (oldest)
  );

  // ISSUE
  wire [SLOTS-1:0] ready;
  assign ready = slot_issuable & (~slot_in_retry | token_reg);

  lmf_sb_issue u_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready    (ready),
      .retry    (slot_in_retry),
      .slot_port(slot_port),
      .slot_ctx (slot_ctx_hot),
      .older    (older),
      .slot_uop (slot_uop),
      .killed   (slot_killed),
      .pick     (pick),
      .launch   (launch),
      .evt_retry(evt_retry),
      .iss_valid(iss_valid),
      .iss_ready(iss_ready),
      .iss_uop  (iss_uop),
      .iss_tag  (iss_tag),
      .iss_retry(iss_retry)
  );

  // RESERVATIONS
  wire             quota_valid;
  wire [TAG_W-1:0] quota_tag;

  lmf_sb_rsv u_rsv (
      .clk          (clk),
      .rst_n        (rst_n),
      .need_rsv     (slot_need_rsv),
      .can_ask      (slot_can_ask),
      .older        (older),
      .oldest       (oldest),
      .retire_seen  (slot_retire_seen),
      .ctx_retire   (slot_ctx_retire),
      .blocked      (slot_blocked),
      .ask          (rsv_ask),
      .answer       (rsv_answer),
      .quota_valid  (quota_valid),
      .quota_tag    (quota_tag),
      .rsv_req_valid(rsv_req_valid),
      .rsv_req_ready(rsv_req_ready),
      .rsv_req_tag  (rsv_req_tag),
      .rsv_rsp_valid(rsv_rsp_valid),
      .rsv_rsp_fit  (rsv_rsp_fit),
      .rsv_rsp_final(rsv_rsp_final)
  );

  // FAULT SOURCES
  lmf_sb_faults u_faults (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_valid    (cpl_valid_reg),
      .cpl_tag      (cpl_tag_reg),
      .cpl_status   (cpl_status_reg),
      .kill_valid   (kill_valid_reg),
      .kill_ctx     (kill_ctx_reg),
      .slot_ctx     (slot_ctx),
      .slot_uop     (slot_uop),
      .slot_tried   (slot_tried),
      .check_valid  (bound_valid),
      .check_tag    (bound_tag),
      .bind_err     (bind_err),
      .bind_err_code(bind_err_code),
      .fail_ctx     (fail_ctx),
      .quota_valid  (quota_valid),
      .quota_tag    (quota_tag),
      .unblock      (unblock),
      .blocked      (ctx_blocked),
      .pending      (fault_pending),
      .flt_valid    (flt_valid),
      .flt_ctx      (flt_ctx),
      .flt_code     (flt_code),
      .flt_info     (flt_info)
  );

endmodule
