// Control pipeline: handle table, bind table and reference counts, in a bind lane and a release lane.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_ctl #(
    parameter VERSIONS = 3072
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // step sources
    input  wire                       bind_step_valid,
    output wire                       bind_step_ready,
    input  wire [`LMF_MMU_STEP_W-1:0] bind_step,
    input  wire                       ret_step_valid,
    output wire                       ret_step_ready,
    input  wire [`LMF_MMU_STEP_W-1:0] ret_step,
    input  wire                       sweep_step_valid,
    output wire                       sweep_step_ready,
    input  wire [`LMF_MMU_STEP_W-1:0] sweep_step,
    input  wire                       sweep_step_kill,

    // bind results, one per bind step
    output wire bind_done_valid,
    output wire bind_done_err,
    output wire bind_done_unmapped, // the failed step read no version

    // side effects for the other tables
    output wire                      bt_wr_valid,
    output wire [              10:0] bt_wr_addr,
    output wire [              19:0] bt_wr_code,
    output wire                      dclr_valid,
    output wire [`LMF_MMU_VER_W-1:0] dclr_version,
    output wire [    `LMF_CTX_W-1:0] dclr_ctx,
    output wire                      cset_valid,
    output wire [`LMF_MMU_VER_W-1:0] cset_version,
    output wire                      vnew_valid,
    output wire [    `LMF_CTX_W-1:0] vnew_ctx,

    // versions whose last reference dropped
    output wire                      relq_valid,
    input  wire                      relq_ready,
    output wire [`LMF_MMU_VER_W-1:0] relq_version,

    // work that can still lower a context's use, for final reservation answers
    output wire [           `LMF_MMU_CTL_STAGES-1:0] busy,
    output wire [`LMF_MMU_CTL_STAGES*`LMF_CTX_W-1:0] stage_ctx,
    output wire [                               1:0] decq_push_valid,  // bind lane, release lane
    output wire [                  2*`LMF_CTX_W-1:0] decq_push_ctx,
    output wire                                      decq_pop_valid,
    output wire [                    `LMF_CTX_W-1:0] decq_pop_ctx,
    output wire                                      relq_push_valid,
    output wire [                    `LMF_CTX_W-1:0] relq_push_ctx,

    // control-table double errors
    output wire                  flt_event,
    output wire [`LMF_CTX_W-1:0] flt_event_ctx,
    output wire [          31:0] flt_event_info,
    output wire                  fatal_event
);

  localparam CTX_W = `LMF_CTX_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam STEP_W = `LMF_MMU_STEP_W;
  localparam CTXS = `LMF_CTXS;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam HANDLES = `LMF_HANDLES;
  localparam HADDR_W = CTX_W + HANDLE_W;
  localparam LATEST_W = 1 + VER_W + `LMF_LOGN_W + `LMF_PRIME_IDX_W;
  localparam LATEST_CODE_W = LATEST_W + 7;
  localparam COMMITTED_W = 1 + VER_W;
  localparam COMMITTED_CODE_W = COMMITTED_W + 7;
  localparam BT_W = 1 + VER_W;
  localparam BT_CODE_W = BT_W + 7;
  localparam BT_DEPTH = `LMF_WINDOW * `LMF_MMU_OPNDS * 8;
  localparam REF_W = 8;
  localparam RELQ_DEPTH = 16;
  localparam DECQ_DEPTH = 8;
  localparam SWEEPQ_DEPTH = 4;
  localparam RELQ_CREDIT = 5;  // issued step and four stages
  localparam DECQ_CREDIT = 3;  // issued step and two stages
  localparam RELQ_SWEEP = 2;  // queued versions above which the sweep waits
  localparam [2:0] SWEEP_HOLD = 3'd4;  // retire steps after which a waiting sweep step goes
  localparam [2:0] KILL_HOLD = 3'd1;  // the same for a kill sweep
  localparam integer HANDLE_LAST_INDEX = HANDLES - 1;
  localparam [HANDLE_W-1:0] HANDLE_ONE = 1;
  localparam [HANDLE_W-1:0] HANDLE_LAST = HANDLE_LAST_INDEX[HANDLE_W-1:0];
  localparam [REF_W-1:0] REF_WRITER = 8'd2;  // latest mapping and writer binding
  localparam [REF_W-1:0] REF_SCRATCH = 8'd1;  // writer binding only

  // INIT
  // The handle table is banked by context so that all banks are cleared together after reset. The
  // clear takes 256 cycles and ends before the scratchpad's at 256 pages and more.
  reg [HANDLE_W-1:0] init_addr_reg;
  reg                init_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg <= {HANDLE_W{1'b0}};
      init_busy_reg <= 1'b1;
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + HANDLE_ONE;
      if (init_addr_reg == HANDLE_LAST) init_busy_reg <= 1'b0;
    end
  end

  assign init_done = !init_busy_reg;

  // QUEUES
  // Deferred drops come from the bind lane (the version a destination bind replaces or a FREE
  // unmaps) and from sweep steps that find two versions on one handle. Each source has its own
  // queue, so that both can push in one cycle. Drops commute, so their order does not matter.
  wire               decq_valid;
  wire [  VER_W-1:0] decq_version;
  wire [  CTX_W-1:0] decq_ctx;
  wire               decq_pop;
  wire [        3:0] decq_count;
  reg                decq_push;
  reg  [  VER_W-1:0] decq_push_version;
  wire               unused_decq_ready;
  wire               sweepq_valid;
  wire [  VER_W-1:0] sweepq_version;
  wire [  CTX_W-1:0] sweepq_ctx;
  wire               sweepq_pop;
  wire [        2:0] unused_sweepq_count;
  reg                sweepq_push;
  reg  [  VER_W-1:0] sweepq_push_version;
  wire               unused_sweepq_ready;
  wire [        4:0] relq_count;
  wire [  VER_W-1:0] relq_push_version;
  wire               ref_bad;
  wire [        1:0] ref_busy;
  wire [2*CTX_W-1:0] ref_stage_ctx;
  wire               unused_relq_ready;
  wire [  CTX_W-1:0] b_s1_ctx;
  wire [  CTX_W-1:0] r_s1_ctx;

  lmf_fifo #(
      .WIDTH(CTX_W + VER_W),
      .DEPTH(DECQ_DEPTH)
  ) u_decq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(decq_push),
      .s_ready(unused_decq_ready),
      .s_data ({b_s1_ctx, decq_push_version}),
      .m_valid(decq_valid),
      .m_ready(decq_pop),
      .m_data ({decq_ctx, decq_version}),
      .count  (decq_count)
  );

  lmf_fifo #(
      .WIDTH(CTX_W + VER_W),
      .DEPTH(SWEEPQ_DEPTH)
  ) u_sweepq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sweepq_push),
      .s_ready(unused_sweepq_ready),
      .s_data ({r_s1_ctx, sweepq_push_version}),
      .m_valid(sweepq_valid),
      .m_ready(sweepq_pop),
      .m_data ({sweepq_ctx, sweepq_version}),
      .count  (unused_sweepq_count)
  );

  lmf_fifo #(
      .WIDTH(VER_W),
      .DEPTH(RELQ_DEPTH)
  ) u_relq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(relq_push_valid),
      .s_ready(unused_relq_ready),
      .s_data (relq_push_version),
      .m_valid(relq_valid),
      .m_ready(relq_ready),
      .m_data (relq_version),
      .count  (relq_count)
  );

  // ISSUE
  // The bind lane takes one bind step per cycle. The release lane takes deferred drops first, then
  // retire steps, then sweep steps.
  // Retire steps go ahead of the sweep, because the next writer of a running context waits for the
  // pages they free, so a kill would otherwise slow every other context. The sweep of a large
  // context also frees versions faster than the release engine walks them. It waits while more
  // than RELQ_SWEEP versions are queued, because a full queue would close the release lane to every
  // other context and put their freed pages behind the whole sweep. After SWEEP_HOLD retire steps
  // taken past a waiting sweep step, that step goes anyway, so a steady stream of other contexts'
  // retires cannot hold a kill off for long. A kill sweep step goes after one retire step, because
  // several contexts faulting together beside a steady stream of retires must each get their pages
  // back within the kill budget, and only a job release sweep waits for four.
  // A sweep step may run beside bind steps, because a context's handle bank is only swept after
  // its last bind step has left the bind lane, and it takes no bind step until the sweep ends.
  reg               b_s0_valid_reg;
  reg  [STEP_W-1:0] b_s0_step_reg;
  reg               r_s0_valid_reg;
  reg  [STEP_W-1:0] r_s0_step_reg;
  reg  [       2:0] sweep_held_reg;  // retire steps taken past the waiting sweep step
  wire              sweep_due = sweep_step_kill ? (sweep_held_reg >= KILL_HOLD) : (sweep_held_reg == SWEEP_HOLD);
  wire              relq_room = relq_count <= (RELQ_DEPTH - RELQ_CREDIT);
  wire              sweep_room = (relq_count <= RELQ_SWEEP) || sweep_due;
  wire              decq_room = decq_count <= (DECQ_DEPTH - DECQ_CREDIT);
  wire              release_open = !init_busy_reg && relq_room;
  wire              drop_any = decq_valid || sweepq_valid;
  wire              take_dec = release_open && drop_any;
  wire              window_room = release_open && !drop_any;
  wire              sweep_go = sweep_due || !ret_step_valid;
  wire              take_sweep = window_room && sweep_room && sweep_step_valid && sweep_go;
  wire              take_ret = window_room && !take_sweep && ret_step_valid;
  wire              take_bind = !init_busy_reg && decq_room && bind_step_valid;
  reg  [STEP_W-1:0] dec_step;

  // A sweep step is taken only with both drop queues empty, and at most two more are in flight
  // then, so the sweep queue cannot fill.
  assign sweepq_pop = take_dec && sweepq_valid;
  assign decq_pop   = take_dec && !sweepq_valid;

  always @* begin
    dec_step = {STEP_W{1'b0}};
    `LMF_MMU_STEP_KIND(dec_step) = `LMF_MMU_DEC;
    `LMF_MMU_STEP_CTX(dec_step) = sweepq_valid ? sweepq_ctx : decq_ctx;
    `LMF_MMU_STEP_VER(dec_step) = sweepq_valid ? sweepq_version : decq_version;
  end

  assign sweep_step_ready = take_sweep;
  assign ret_step_ready   = take_ret;
  assign bind_step_ready  = take_bind;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_s0_valid_reg <= 1'b0;
      b_s0_step_reg  <= {STEP_W{1'b0}};
      r_s0_valid_reg <= 1'b0;
      r_s0_step_reg  <= {STEP_W{1'b0}};
      sweep_held_reg <= 3'd0;
    end else begin
      b_s0_valid_reg <= take_bind;
      if (take_bind) b_s0_step_reg <= bind_step;

      r_s0_valid_reg <= take_dec || take_sweep || take_ret;
      if (take_dec) r_s0_step_reg <= dec_step;
      else if (take_sweep) r_s0_step_reg <= sweep_step;
      else if (take_ret) r_s0_step_reg <= ret_step;

      if (take_sweep || !sweep_step_valid) sweep_held_reg <= 3'd0;
      else if (take_ret && !sweep_due) sweep_held_reg <= sweep_held_reg + 3'd1;
    end
  end

  // STAGE 0: TABLE READS
  wire [`LMF_MMU_KIND_W-1:0] b_s0_kind = `LMF_MMU_STEP_KIND(b_s0_step_reg);
  wire [CTX_W-1:0] b_s0_ctx = `LMF_MMU_STEP_CTX(b_s0_step_reg);
  wire [HANDLE_W-1:0] b_s0_handle = `LMF_MMU_STEP_HANDLE(b_s0_step_reg);
  wire b_s0_latest_read = b_s0_valid_reg && ((b_s0_kind == `LMF_MMU_B_SRC) || (b_s0_kind == `LMF_MMU_B_DST));

  wire [`LMF_MMU_KIND_W-1:0] r_s0_kind = `LMF_MMU_STEP_KIND(r_s0_step_reg);
  wire [CTX_W-1:0] r_s0_ctx = `LMF_MMU_STEP_CTX(r_s0_step_reg);
  wire [HANDLE_W-1:0] r_s0_handle = `LMF_MMU_STEP_HANDLE(r_s0_step_reg);
  wire r_s0_latest_read = r_s0_valid_reg && (r_s0_kind == `LMF_MMU_SWEEP);
  wire r_s0_committed_read = r_s0_valid_reg && (((r_s0_kind == `LMF_MMU_R_DST) &&
  `LMF_MMU_STEP_COMMIT(r_s0_step_reg)
  ) || (r_s0_kind == `LMF_MMU_SWEEP));
  wire r_s0_bt_read = r_s0_valid_reg && ((r_s0_kind == `LMF_MMU_R_SRC) || (r_s0_kind == `LMF_MMU_R_SCR) ||
      ((r_s0_kind == `LMF_MMU_R_DST) && !
  `LMF_MMU_STEP_FREE(r_s0_step_reg)
  ));

  function [10:0] bt_address;
    input [`LMF_TAG_W-1:0] slot;
    input [`LMF_OPND_W-1:0] opnd;
    input [`LMF_CNT_W-1:0] limb;
    begin
      bt_address = {1'b0, slot, 5'd0} + {3'd0, slot, 3'd0} + {5'd0, opnd, 3'd0} + {8'd0, limb};
    end
  endfunction

  wire [10:0] r_s0_bt_addr = bt_address(
      `LMF_MMU_STEP_SLOT(r_s0_step_reg),
      `LMF_MMU_STEP_OPND(r_s0_step_reg),
      `LMF_MMU_STEP_LIMB(r_s0_step_reg)
  );

  // STAGE 1 REGISTERS
  // Bind steps carry no commit flag, and release steps no degree or prime.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [STEP_W-1:0] b_s1_step_reg;
  reg [STEP_W-1:0] r_s1_step_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg b_s1_valid_reg;
  reg b_s1_latest_read_reg;
  reg r_s1_valid_reg;
  reg r_s1_latest_read_reg;
  reg r_s1_committed_read_reg;
  reg r_s1_bt_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_s1_valid_reg          <= 1'b0;
      b_s1_step_reg           <= {STEP_W{1'b0}};
      b_s1_latest_read_reg    <= 1'b0;
      r_s1_valid_reg          <= 1'b0;
      r_s1_step_reg           <= {STEP_W{1'b0}};
      r_s1_latest_read_reg    <= 1'b0;
      r_s1_committed_read_reg <= 1'b0;
      r_s1_bt_read_reg        <= 1'b0;
    end else begin
      b_s1_valid_reg          <= b_s0_valid_reg;
      b_s1_step_reg           <= b_s0_step_reg;
      b_s1_latest_read_reg    <= b_s0_latest_read;
      r_s1_valid_reg          <= r_s0_valid_reg;
      r_s1_step_reg           <= r_s0_step_reg;
      r_s1_latest_read_reg    <= r_s0_latest_read;
      r_s1_committed_read_reg <= r_s0_committed_read;
      r_s1_bt_read_reg        <= r_s0_bt_read;
    end
  end

  wire [`LMF_MMU_KIND_W-1:0] b_s1_kind = `LMF_MMU_STEP_KIND(b_s1_step_reg);
  wire [`LMF_MMU_KIND_W-1:0] r_s1_kind = `LMF_MMU_STEP_KIND(r_s1_step_reg);
  wire [HADDR_W-1:0] b_s1_haddr = {
    `LMF_MMU_STEP_CTX(b_s1_step_reg), `LMF_MMU_STEP_HANDLE(b_s1_step_reg)
  };
  wire [HADDR_W-1:0] r_s1_haddr = {
    `LMF_MMU_STEP_CTX(r_s1_step_reg), `LMF_MMU_STEP_HANDLE(r_s1_step_reg)
  };

  assign b_s1_ctx = `LMF_MMU_STEP_CTX(b_s1_step_reg);
  assign r_s1_ctx = `LMF_MMU_STEP_CTX(r_s1_step_reg);

  // TABLES
  reg                         b_latest_we;
  reg  [        LATEST_W-1:0] b_latest_wdata;
  wire [   LATEST_CODE_W-1:0] b_latest_wcode;
  reg                         r_latest_we;  // a sweep clears both words
  reg                         r_committed_we;
  reg  [     COMMITTED_W-1:0] r_committed_wdata;
  wire [COMMITTED_CODE_W-1:0] r_committed_wcode;
  wire [       BT_CODE_W-1:0] bt_rcode;
  reg                         bt_we;
  reg  [                10:0] bt_waddr;
  reg  [            BT_W-1:0] bt_wdata;
  wire [       BT_CODE_W-1:0] bt_wcode;

  lmf_mmu_ecc_enc #(
      .WIDTH(LATEST_W)
  ) u_latest_enc (
      .data(b_latest_wdata),
      .code(b_latest_wcode)
  );

  lmf_mmu_ecc_enc #(
      .WIDTH(COMMITTED_W)
  ) u_committed_enc (
      .data(r_committed_wdata),
      .code(r_committed_wcode)
  );

  // handle table banks
  // The latest word of a bank is read and written by the bind lane, or by the release lane while
  // a sweep of that context runs. The committed word belongs to the release lane.
  wire [   CTXS*LATEST_CODE_W-1:0] latest_bank_rcode;
  wire [CTXS*COMMITTED_CODE_W-1:0] committed_bank_rcode;
  reg  [                CTX_W-1:0] b_read_ctx_reg;
  reg  [                CTX_W-1:0] r_read_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_read_ctx_reg <= {CTX_W{1'b0}};
      r_read_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      if (b_s0_latest_read) b_read_ctx_reg <= b_s0_ctx;
      if (r_s0_latest_read || r_s0_committed_read) r_read_ctx_reg <= r_s0_ctx;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < CTXS; bank = bank + 1) begin : g_handle
      localparam [CTX_W-1:0] BANK_CTX = bank;
      wire sweep_read = r_s0_latest_read && (r_s0_ctx == BANK_CTX);
      wire sweep_write = r_latest_we && (r_s1_ctx == BANK_CTX);

      lmf_ram_1r1w #(
          .DEPTH(HANDLES),
          .WIDTH(LATEST_CODE_W)
      ) u_latest (
          .clk(clk),
          .re(sweep_read || (b_s0_latest_read && (b_s0_ctx == BANK_CTX))),
          .raddr(sweep_read ? r_s0_handle : b_s0_handle),
          .rdata(latest_bank_rcode[bank*LATEST_CODE_W+:LATEST_CODE_W]),
          .we(init_busy_reg || sweep_write || (b_latest_we && (b_s1_ctx == BANK_CTX))),
          .waddr(init_busy_reg ? init_addr_reg : sweep_write ? r_s1_haddr[HANDLE_W-1:0] : b_s1_haddr[HANDLE_W-1:0]),
          .wdata((init_busy_reg || sweep_write) ? {LATEST_CODE_W{1'b0}} : b_latest_wcode)
      );

      lmf_ram_1r1w #(
          .DEPTH(HANDLES),
          .WIDTH(COMMITTED_CODE_W)
      ) u_committed (
          .clk  (clk),
          .re   (r_s0_committed_read && (r_s0_ctx == BANK_CTX)),
          .raddr(r_s0_handle),
          .rdata(committed_bank_rcode[bank*COMMITTED_CODE_W+:COMMITTED_CODE_W]),
          .we   (init_busy_reg || (r_committed_we && (r_s1_ctx == BANK_CTX))),
          .waddr(init_busy_reg ? init_addr_reg : r_s1_haddr[HANDLE_W-1:0]),
          .wdata(init_busy_reg ? {COMMITTED_CODE_W{1'b0}} : r_committed_wcode)
      );
    end
  endgenerate

  lmf_mmu_ecc_enc #(
      .WIDTH(BT_W)
  ) u_bt_enc (
      .data(bt_wdata),
      .code(bt_wcode)
  );

  lmf_ram_1r1w #(
      .DEPTH(BT_DEPTH),
      .WIDTH(BT_CODE_W)
  ) u_bt (
      .clk  (clk),
      .re   (r_s0_bt_read),
      .raddr(r_s0_bt_addr),
      .rdata(bt_rcode),
      .we   (bt_we),
      .waddr(bt_waddr),
      .wdata(bt_wcode)
  );

  // STAGE 1: LAST HANDLE WRITES
  // A step reads its handle in the cycle in which the step ahead of it in the same lane writes, so
  // the RAM word is stale (undefined in the macro) and the written word is forwarded instead.
  reg                        b_fwd_valid_reg;
  reg [         HADDR_W-1:0] b_fwd_addr_reg;
  reg [   LATEST_CODE_W-1:0] b_fwd_code_reg;
  reg                        r_fwd_valid_reg;  // both words, a sweep wrote zeros to the latest
  reg                        r_fwd_sweep_reg;
  reg [         HADDR_W-1:0] r_fwd_addr_reg;
  reg [COMMITTED_CODE_W-1:0] r_fwd_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_fwd_valid_reg <= 1'b0;
      b_fwd_addr_reg  <= {HADDR_W{1'b0}};
      b_fwd_code_reg  <= {LATEST_CODE_W{1'b0}};
      r_fwd_valid_reg <= 1'b0;
      r_fwd_sweep_reg <= 1'b0;
      r_fwd_addr_reg  <= {HADDR_W{1'b0}};
      r_fwd_code_reg  <= {COMMITTED_CODE_W{1'b0}};
    end else begin
      b_fwd_valid_reg <= b_latest_we;
      b_fwd_addr_reg  <= b_s1_haddr;
      b_fwd_code_reg  <= b_latest_wcode;
      r_fwd_valid_reg <= r_committed_we;
      r_fwd_sweep_reg <= r_latest_we;
      r_fwd_addr_reg  <= r_s1_haddr;
      r_fwd_code_reg  <= r_committed_wcode;
    end
  end

  wire b_forward = b_fwd_valid_reg && (b_fwd_addr_reg == b_s1_haddr);
  wire r_forward = r_fwd_valid_reg && (r_fwd_addr_reg == r_s1_haddr);
  wire [LATEST_CODE_W-1:0] b_latest_rcode = b_forward ? b_fwd_code_reg :
      latest_bank_rcode[b_read_ctx_reg*LATEST_CODE_W+:LATEST_CODE_W];
  wire [LATEST_CODE_W-1:0] r_latest_rcode = (r_forward && r_fwd_sweep_reg) ? {LATEST_CODE_W{1'b0}} :
      latest_bank_rcode[r_read_ctx_reg*LATEST_CODE_W+:LATEST_CODE_W];
  wire [COMMITTED_CODE_W-1:0] committed_rcode = r_forward ? r_fwd_code_reg :
      committed_bank_rcode[r_read_ctx_reg*COMMITTED_CODE_W+:COMMITTED_CODE_W];

  wire [LATEST_W-1:0] latest_entry;
  wire latest_bad_raw;
  wire unused_latest_corrected;
  wire [LATEST_W-1:0] r_latest_entry;
  wire r_latest_bad_raw;
  wire unused_r_latest_corrected;
  wire [COMMITTED_W-1:0] committed_entry;
  wire committed_bad_raw;
  wire unused_committed_corrected;
  wire [BT_W-1:0] bt_entry;
  wire bt_bad_raw;
  wire unused_bt_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(LATEST_W)
  ) u_latest_dec (
      .code         (b_latest_rcode),
      .data         (latest_entry),
      .corrected    (unused_latest_corrected),
      .uncorrectable(latest_bad_raw)
  );

  lmf_mmu_ecc_dec #(
      .WIDTH(LATEST_W)
  ) u_r_latest_dec (
      .code         (r_latest_rcode),
      .data         (r_latest_entry),
      .corrected    (unused_r_latest_corrected),
      .uncorrectable(r_latest_bad_raw)
  );

  lmf_mmu_ecc_dec #(
      .WIDTH(COMMITTED_W)
  ) u_committed_dec (
      .code         (committed_rcode),
      .data         (committed_entry),
      .corrected    (unused_committed_corrected),
      .uncorrectable(committed_bad_raw)
  );

  lmf_mmu_ecc_dec #(
      .WIDTH(BT_W)
  ) u_bt_dec (
      .code         (bt_rcode),
      .data         (bt_entry),
      .corrected    (unused_bt_corrected),
      .uncorrectable(bt_bad_raw)
  );

  wire latest_bad = b_s1_latest_read_reg && latest_bad_raw;
  wire r_latest_bad = r_s1_latest_read_reg && r_latest_bad_raw;
  wire committed_bad = r_s1_committed_read_reg && committed_bad_raw;
  wire bt_bad = r_s1_bt_read_reg && bt_bad_raw;

  // entry fields
  wire latest_valid = latest_entry[LATEST_W-1] && !latest_bad;
  wire [VER_W-1:0] latest_version = latest_entry[`LMF_LOGN_W+`LMF_PRIME_IDX_W+:VER_W];
  wire [`LMF_LOGN_W-1:0] latest_logn = latest_entry[`LMF_PRIME_IDX_W+:`LMF_LOGN_W];
  wire [`LMF_PRIME_IDX_W-1:0] latest_pidx = latest_entry[`LMF_PRIME_IDX_W-1:0];
  wire r_latest_valid = r_latest_entry[LATEST_W-1] && !r_latest_bad;
  wire [VER_W-1:0] r_latest_version = r_latest_entry[`LMF_LOGN_W+`LMF_PRIME_IDX_W+:VER_W];
  wire committed_valid = committed_entry[COMMITTED_W-1] && !committed_bad;
  wire [VER_W-1:0] committed_version = committed_entry[VER_W-1:0];
  wire bt_valid = bt_entry[BT_W-1] && !bt_bad;
  wire [VER_W-1:0] bt_version = bt_entry[VER_W-1:0];

  // unused decoded fields of the sweep's latest word
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_r_latest = ^r_latest_entry[`LMF_LOGN_W+`LMF_PRIME_IDX_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // BIND LANE STAGE 1
  wire [VER_W-1:0] b_s1_version = `LMF_MMU_STEP_VER(b_s1_step_reg);
  wire b_s1_free = `LMF_MMU_STEP_FREE(b_s1_step_reg);
  wire [10:0] b_s1_bt_addr = bt_address(
      `LMF_MMU_STEP_SLOT(b_s1_step_reg),
      `LMF_MMU_STEP_OPND(b_s1_step_reg),
      `LMF_MMU_STEP_LIMB(b_s1_step_reg)
  );

  reg bop_valid;
  reg bop_set;
  reg [VER_W-1:0] bop_version;
  reg [REF_W-1:0] bop_value;
  reg check_ok;
  reg b_lost;  // a reference can no longer be found

  // The bind lane never lowers a count. The version that a destination bind replaces, or that a
  // FREE unmaps, is dropped later by the release lane, so that lane alone can release a version.
  always @* begin
    b_latest_we = 1'b0;
    b_latest_wdata = {LATEST_W{1'b0}};
    bt_we = 1'b0;
    bt_waddr = b_s1_bt_addr;
    bt_wdata = {BT_W{1'b0}};
    bop_valid = 1'b0;
    bop_set = 1'b0;
    bop_version = b_s1_version;
    bop_value = {REF_W{1'b0}};
    decq_push = 1'b0;
    decq_push_version = latest_version;
    check_ok = 1'b1;
    b_lost = 1'b0;
    if (b_s1_valid_reg) begin
      case (b_s1_kind)
        `LMF_MMU_B_SRC: begin
          check_ok = latest_valid && (latest_logn ==
          `LMF_MMU_STEP_LOGN(b_s1_step_reg)
          ) && (latest_pidx ==
          `LMF_MMU_STEP_PIDX(b_s1_step_reg)
          );
          bt_we = 1'b1;
          bt_wdata = {check_ok, latest_version};
          bop_valid = check_ok;
          bop_version = latest_version;
        end
        `LMF_MMU_B_DST: begin
          b_latest_we = 1'b1;
          if (!b_s1_free) begin
            b_latest_wdata = {
              1'b1,
              b_s1_version,
              `LMF_MMU_STEP_LOGN(b_s1_step_reg),
              `LMF_MMU_STEP_PIDX(b_s1_step_reg)
            };
            bt_we = 1'b1;
            bt_wdata = {1'b1, b_s1_version};
            bop_valid = 1'b1;
            bop_set = 1'b1;
            bop_value = REF_WRITER;
          end
          decq_push = latest_valid;
          b_lost = latest_bad;
        end
        default: begin
          bt_we = 1'b1;
          bt_wdata = {1'b1, b_s1_version};
          bop_valid = 1'b1;
          bop_set = 1'b1;
          bop_value = REF_SCRATCH;
        end
      endcase
    end
  end

  wire b_creates = b_s1_valid_reg && (((b_s1_kind == `LMF_MMU_B_DST) && !b_s1_free) || (b_s1_kind == `LMF_MMU_B_SCR));

  assign bind_done_valid = b_s1_valid_reg;
  assign bind_done_err = b_s1_valid_reg && !check_ok;
  assign bind_done_unmapped = b_s1_valid_reg && (b_s1_kind == `LMF_MMU_B_SRC) && !latest_valid;

  // RELEASE LANE STAGE 1
  wire [VER_W-1:0] r_s1_version = `LMF_MMU_STEP_VER(r_s1_step_reg);
  wire r_s1_commit = `LMF_MMU_STEP_COMMIT(r_s1_step_reg);
  wire r_s1_free = `LMF_MMU_STEP_FREE(r_s1_step_reg);
  wire [10:0] r_s1_bt_addr = bt_address(
      `LMF_MMU_STEP_SLOT(r_s1_step_reg),
      `LMF_MMU_STEP_OPND(r_s1_step_reg),
      `LMF_MMU_STEP_LIMB(r_s1_step_reg)
  );

  reg rop_valid;
  reg rop_two;
  reg [VER_W-1:0] rop_version;
  reg r_lost;

  always @* begin
    r_latest_we = 1'b0;
    r_committed_we = 1'b0;
    r_committed_wdata = {COMMITTED_W{1'b0}};
    rop_valid = 1'b0;
    rop_two = 1'b0;
    rop_version = r_s1_version;
    sweepq_push = 1'b0;
    sweepq_push_version = committed_version;
    r_lost = 1'b0;
    if (r_s1_valid_reg) begin
      case (r_s1_kind)
        `LMF_MMU_R_SRC, `LMF_MMU_R_SCR: begin
          rop_valid = bt_valid;
          rop_version = bt_version;
          r_lost = bt_bad;
        end
        `LMF_MMU_R_DST: begin
          if (r_s1_commit) begin
            r_committed_we = 1'b1;
            r_committed_wdata = r_s1_free ? {COMMITTED_W{1'b0}} : {bt_valid, bt_version};
            rop_valid = committed_valid;
            rop_version = committed_version;
            r_lost = committed_bad || bt_bad;
          end else if (!r_s1_free) begin
            rop_valid = bt_valid;
            rop_version = bt_version;
            r_lost = bt_bad;
          end
        end
        `LMF_MMU_SWEEP: begin
          r_latest_we = 1'b1;
          r_committed_we = 1'b1;
          if (r_latest_valid && committed_valid && (r_latest_version == committed_version)) begin
            rop_valid = 1'b1;
            rop_two = 1'b1;
            rop_version = r_latest_version;
          end else if (r_latest_valid) begin
            rop_valid   = 1'b1;
            rop_version = r_latest_version;
            sweepq_push = committed_valid;
          end else begin
            rop_valid   = committed_valid;
            rop_version = committed_version;
          end
          r_lost = r_latest_bad || committed_bad;
        end
        default: begin
          rop_valid = 1'b1;
        end
      endcase
    end
  end

  // side effects, registered so the other tables see them one cycle after the bind table
  reg             bt_out_valid_reg;
  reg [     10:0] bt_out_addr_reg;
  reg [     19:0] bt_out_code_reg;
  reg             dclr_valid_reg;
  reg [VER_W-1:0] dclr_version_reg;
  reg [CTX_W-1:0] dclr_ctx_reg;
  reg             cset_valid_reg;
  reg [VER_W-1:0] cset_version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bt_out_valid_reg <= 1'b0;
      bt_out_addr_reg  <= 11'd0;
      bt_out_code_reg  <= 20'd0;
      dclr_valid_reg   <= 1'b0;
      dclr_version_reg <= {VER_W{1'b0}};
      dclr_ctx_reg     <= {CTX_W{1'b0}};
      cset_valid_reg   <= 1'b0;
      cset_version_reg <= {VER_W{1'b0}};
    end else begin
      bt_out_valid_reg <= bt_we;
      bt_out_addr_reg <= bt_waddr;
      bt_out_code_reg <= bt_wcode;
      dclr_valid_reg <= b_creates;
      dclr_version_reg <= b_s1_version;
      dclr_ctx_reg <= b_s1_ctx;
      cset_valid_reg   <= r_s1_valid_reg && (r_s1_kind == `LMF_MMU_R_DST) && r_s1_commit && !r_s1_free && bt_valid;
      cset_version_reg <= bt_version;
    end
  end

  // The xlt copy of the bind table is written one cycle after this one. Translations only follow
  // the bind result, which waits for that write.
  assign bt_wr_valid  = bt_out_valid_reg;
  assign bt_wr_addr   = bt_out_addr_reg;
  assign bt_wr_code   = bt_out_code_reg;
  assign dclr_valid   = dclr_valid_reg;
  assign dclr_version = dclr_version_reg;
  assign dclr_ctx     = dclr_ctx_reg;
  assign cset_valid   = cset_valid_reg;
  assign cset_version = cset_version_reg;
  assign vnew_valid   = b_creates;
  assign vnew_ctx     = b_s1_ctx;

  // REFERENCE COUNTS
  // A source bind increments the version that the handle's latest mapping holds, and that mapping
  // is only dropped through the drop queue or the sweep, which reach the counts at least four
  // cycles after the bind. So a version is never released ahead of an increment bound to it.
  lmf_mmu_ref #(
      .VERSIONS(VERSIONS)
  ) u_counts (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy_reg),
      .init_addr        (init_addr_reg),
      .bop_valid        (bop_valid),
      .bop_set          (bop_set),
      .bop_version      (bop_version),
      .bop_value        (bop_value),
      .rop_valid        (rop_valid),
      .rop_two          (rop_two),
      .rop_version      (rop_version),
      .rop_ctx          (r_s1_ctx),
      .relq_push_valid  (relq_push_valid),
      .relq_push_version(relq_push_version),
      .relq_push_ctx    (relq_push_ctx),
      .ref_bad          (ref_bad),
      .busy             (ref_busy),
      .stage_ctx        (ref_stage_ctx)
  );

  // ERRORS
  // A bad handle word seen by a source bind only fails the bind. Any other bad word loses a
  // reference, so pages can no longer return and admission has to stop. When both lanes see a
  // bad word in one cycle the bind lane's is reported, because the release lane's is fatal anyway.
  wire b_error = latest_bad;
  wire r_error = r_latest_bad || committed_bad || bt_bad;
  wire [15:0] b_index = {4'd0, b_s1_haddr};
  wire [15:0] r_index = (r_latest_bad || committed_bad) ? {4'd0, r_s1_haddr} : {5'd0, r_s1_bt_addr};
  wire [3:0] r_table = r_latest_bad ? `LMF_MMU_TBL_LATEST : committed_bad ? `LMF_MMU_TBL_COMMITTED :
      `LMF_MMU_TBL_BIND;

  assign flt_event = b_error || r_error;
  assign flt_event_ctx = b_error ? b_s1_ctx : r_s1_ctx;
  assign flt_event_info = b_error ? {`LMF_MMU_TBL_LATEST, 12'd0, b_index} : {r_table, 12'd0, r_index};
  assign fatal_event = (b_s1_valid_reg && b_lost) || (r_s1_valid_reg && r_lost) || ref_bad;

  assign busy = {b_s0_valid_reg, b_s1_valid_reg, r_s0_valid_reg, r_s1_valid_reg, ref_busy};
  assign stage_ctx = {b_s0_ctx, b_s1_ctx, r_s0_ctx, r_s1_ctx, ref_stage_ctx};
  assign decq_push_valid = {sweepq_push, decq_push};
  assign decq_push_ctx = {r_s1_ctx, b_s1_ctx};
  assign decq_pop_valid = take_dec;
  assign decq_pop_ctx = sweepq_valid ? sweepq_ctx : decq_ctx;

endmodule
