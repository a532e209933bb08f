// Control pipeline: handle table, bind table and reference counts, one step per cycle.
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
    output wire                                      decq_push_valid,
    output wire [                    `LMF_CTX_W-1:0] decq_push_ctx,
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
  localparam HANDLE_CODE_W = LATEST_CODE_W + COMMITTED_CODE_W;
  localparam BT_W = 1 + VER_W;
  localparam BT_CODE_W = BT_W + 7;
  localparam BT_DEPTH = `LMF_WINDOW * `LMF_MMU_OPNDS * 8;
  localparam REF_W = 8;
  localparam RELQ_DEPTH = 16;
  localparam DECQ_DEPTH = 8;
  localparam RELQ_CREDIT = 5;  // issued step and four stages
  localparam DECQ_CREDIT = 3;  // issued step and two stages
  localparam RELQ_SWEEP = 2;  // queued versions above which the sweep waits
  localparam [2:0] SWEEP_HOLD = 3'd4;  // window steps after which a waiting sweep step goes
  localparam integer HANDLE_LAST_INDEX = HANDLES - 1;
  localparam [HANDLE_W-1:0] HANDLE_ONE = 1;
  localparam [HANDLE_W-1:0] HANDLE_LAST = HANDLE_LAST_INDEX[HANDLE_W-1:0];

  // REFERENCE OPERATIONS
  localparam [1:0] OP_INC = 2'd0;
  localparam [1:0] OP_DEC1 = 2'd1;
  localparam [1:0] OP_DEC2 = 2'd2;
  localparam [1:0] OP_SET = 2'd3;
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
  wire               decq_valid;
  wire [  VER_W-1:0] decq_version;
  wire [  CTX_W-1:0] decq_ctx;
  wire               decq_pop;
  wire [        3:0] decq_count;
  reg                decq_push;
  reg  [  VER_W-1:0] decq_push_version;
  wire               unused_decq_ready;
  wire [        4:0] relq_count;
  wire [  VER_W-1:0] relq_push_version;
  wire               ref_bad;
  wire [        1:0] ref_busy;
  wire [2*CTX_W-1:0] ref_stage_ctx;
  wire               unused_relq_ready;

  lmf_fifo #(
      .WIDTH(CTX_W + VER_W),
      .DEPTH(DECQ_DEPTH)
  ) u_decq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(decq_push),
      .s_ready(unused_decq_ready),
      .s_data ({decq_push_ctx, decq_push_version}),
      .m_valid(decq_valid),
      .m_ready(decq_pop),
      .m_data ({decq_ctx, decq_version}),
      .count  (decq_count)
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
  // Deferred drops go first, then the sweep and the window sources take turns. Retire steps go
  // ahead of bind steps because a bind may be waiting for its slot to be retired.
  // The sweep of a large context frees versions faster than the release engine walks them. It
  // waits while more than RELQ_SWEEP versions are queued, because a full queue would close the
  // pipeline to every other context and put their freed pages behind the whole sweep. After
  // SWEEP_HOLD window steps taken past a waiting sweep step, that step goes anyway, so a steady
  // stream of other contexts' releases cannot hold a kill off for long.
  reg               s0_valid_reg;
  reg  [STEP_W-1:0] s0_step_reg;
  reg               sweep_turn_reg;
  reg  [       2:0] sweep_held_reg;  // window steps taken past the waiting sweep step
  wire              sweep_due = (sweep_held_reg == SWEEP_HOLD);
  wire              relq_room = relq_count <= (RELQ_DEPTH - RELQ_CREDIT);
  wire              sweep_room = (relq_count <= RELQ_SWEEP) || sweep_due;
  wire              decq_room = decq_count <= (DECQ_DEPTH - DECQ_CREDIT);
  wire              open = !init_busy_reg && relq_room;
  wire              take_dec = open && decq_valid;
  wire              window_room = open && !decq_valid && decq_room;
  wire              window_any = ret_step_valid || bind_step_valid;
  wire              sweep_go = sweep_turn_reg || !window_any;
  wire              take_sweep = window_room && sweep_room && sweep_step_valid && sweep_go;
  wire              take_ret = window_room && !take_sweep && ret_step_valid;
  wire              take_bind = window_room && !take_sweep && !ret_step_valid && bind_step_valid;
  reg  [STEP_W-1:0] dec_step;

  always @* begin
    dec_step = {STEP_W{1'b0}};
    `LMF_MMU_STEP_KIND(dec_step) = `LMF_MMU_DEC;
    `LMF_MMU_STEP_CTX(dec_step) = decq_ctx;
    `LMF_MMU_STEP_VER(dec_step) = decq_version;
  end

  assign decq_pop         = take_dec;
  assign sweep_step_ready = take_sweep;
  assign ret_step_ready   = take_ret;
  assign bind_step_ready  = take_bind;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg   <= 1'b0;
      s0_step_reg    <= {STEP_W{1'b0}};
      sweep_turn_reg <= 1'b0;
      sweep_held_reg <= 3'd0;
    end else begin
      s0_valid_reg <= take_dec || take_sweep || take_ret || take_bind;
      if (take_dec) s0_step_reg <= dec_step;
      else if (take_sweep) s0_step_reg <= sweep_step;
      else if (take_ret) s0_step_reg <= ret_step;
      else if (take_bind) s0_step_reg <= bind_step;
      if (take_sweep) sweep_turn_reg <= 1'b0;
      else if (take_ret || take_bind) sweep_turn_reg <= 1'b1;

      if (take_sweep || !sweep_step_valid) sweep_held_reg <= 3'd0;
      else if ((take_ret || take_bind) && !sweep_due) sweep_held_reg <= sweep_held_reg + 3'd1;
    end
  end

  // STAGE 0: TABLE READS
  wire [`LMF_MMU_KIND_W-1:0] s0_kind = `LMF_MMU_STEP_KIND(s0_step_reg);
  wire [CTX_W-1:0] s0_ctx = `LMF_MMU_STEP_CTX(s0_step_reg);
  wire [HANDLE_W-1:0] s0_handle = `LMF_MMU_STEP_HANDLE(s0_step_reg);
  wire s0_latest_read = s0_valid_reg && ((s0_kind == `LMF_MMU_B_SRC) || (s0_kind == `LMF_MMU_B_DST) ||
      (s0_kind == `LMF_MMU_SWEEP));
  wire s0_committed_read = s0_valid_reg && (((s0_kind == `LMF_MMU_R_DST) &&
  `LMF_MMU_STEP_COMMIT(s0_step_reg)
  ) || (s0_kind == `LMF_MMU_SWEEP));
  wire s0_bt_read = s0_valid_reg && ((s0_kind == `LMF_MMU_R_SRC) || (s0_kind == `LMF_MMU_R_SCR) ||
      ((s0_kind == `LMF_MMU_R_DST) && !
  `LMF_MMU_STEP_FREE(s0_step_reg)
  ));

  function [10:0] bt_address;
    input [`LMF_TAG_W-1:0] slot;
    input [`LMF_OPND_W-1:0] opnd;
    input [`LMF_CNT_W-1:0] limb;
    begin
      bt_address = {1'b0, slot, 5'd0} + {3'd0, slot, 3'd0} + {5'd0, opnd, 3'd0} + {8'd0, limb};
    end
  endfunction

  wire [10:0] s0_bt_addr = bt_address(
      `LMF_MMU_STEP_SLOT(s0_step_reg),
      `LMF_MMU_STEP_OPND(s0_step_reg),
      `LMF_MMU_STEP_LIMB(s0_step_reg)
  );

  // STAGE 1 REGISTERS
  reg s1_valid_reg;
  reg [STEP_W-1:0] s1_step_reg;
  reg s1_latest_read_reg;
  reg s1_committed_read_reg;
  reg s1_bt_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg          <= 1'b0;
      s1_step_reg           <= {STEP_W{1'b0}};
      s1_latest_read_reg    <= 1'b0;
      s1_committed_read_reg <= 1'b0;
      s1_bt_read_reg        <= 1'b0;
    end else begin
      s1_valid_reg          <= s0_valid_reg;
      s1_step_reg           <= s0_step_reg;
      s1_latest_read_reg    <= s0_latest_read;
      s1_committed_read_reg <= s0_committed_read;
      s1_bt_read_reg        <= s0_bt_read;
    end
  end

  wire [`LMF_MMU_KIND_W-1:0] s1_kind = `LMF_MMU_STEP_KIND(s1_step_reg);
  wire [HADDR_W-1:0] s1_haddr = {`LMF_MMU_STEP_CTX(s1_step_reg), `LMF_MMU_STEP_HANDLE(s1_step_reg)};

  // TABLES
  wire [HANDLE_CODE_W-1:0] handle_rcode;
  wire [HANDLE_CODE_W-1:0] handle_wcode;
  wire [LATEST_CODE_W-1:0] latest_rcode;
  reg latest_we;
  reg [LATEST_W-1:0] latest_wdata;
  wire [LATEST_CODE_W-1:0] latest_wcode;
  wire [COMMITTED_CODE_W-1:0] committed_rcode;
  reg committed_we;
  reg [COMMITTED_W-1:0] committed_wdata;
  wire [COMMITTED_CODE_W-1:0] committed_wcode;
  wire [BT_CODE_W-1:0] bt_rcode;
  reg bt_we;
  reg [10:0] bt_waddr;
  reg [BT_W-1:0] bt_wdata;
  wire [BT_CODE_W-1:0] bt_wcode;

  // One row holds both words of a handle, each with its own check bits. A step that changes one
  // word writes the other back exactly as read, so an error in it stays visible.
  lmf_mmu_ecc_enc #(
      .WIDTH(LATEST_W)
  ) u_latest_enc (
      .data(latest_wdata),
      .code(latest_wcode)
  );

  lmf_mmu_ecc_enc #(
      .WIDTH(COMMITTED_W)
  ) u_committed_enc (
      .data(committed_wdata),
      .code(committed_wcode)
  );

  assign handle_wcode = {
    latest_we ? latest_wcode : latest_rcode, committed_we ? committed_wcode : committed_rcode
  };

  // handle table banks
  wire                          handle_re = s0_latest_read || s0_committed_read;
  wire                          handle_we = latest_we || committed_we;
  wire [             CTX_W-1:0] s1_ctx = `LMF_MMU_STEP_CTX(s1_step_reg);
  wire [CTXS*HANDLE_CODE_W-1:0] bank_rcode;
  reg  [             CTX_W-1:0] read_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ctx_reg <= {CTX_W{1'b0}};
    end else if (handle_re) begin
      read_ctx_reg <= s0_ctx;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < CTXS; bank = bank + 1) begin : g_handle
      localparam [CTX_W-1:0] BANK_CTX = bank;
      lmf_ram_1r1w #(
          .DEPTH(HANDLES),
          .WIDTH(HANDLE_CODE_W)
      ) u_handle (
          .clk  (clk),
          .re   (handle_re && (s0_ctx == BANK_CTX)),
          .raddr(s0_handle),
          .rdata(bank_rcode[bank*HANDLE_CODE_W+:HANDLE_CODE_W]),
          .we   (init_busy_reg || (handle_we && (s1_ctx == BANK_CTX))),
          .waddr(init_busy_reg ? init_addr_reg : s1_haddr[HANDLE_W-1:0]),
          .wdata(init_busy_reg ? {HANDLE_CODE_W{1'b0}} : handle_wcode)
      );
    end
  endgenerate

  assign handle_rcode = bank_rcode[read_ctx_reg*HANDLE_CODE_W+:HANDLE_CODE_W];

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
      .re   (s0_bt_read),
      .raddr(s0_bt_addr),
      .rdata(bt_rcode),
      .we   (bt_we),
      .waddr(bt_waddr),
      .wdata(bt_wcode)
  );

  // STAGE 1: HANDLE AND BIND TABLE UPDATE
  // Last handle write. A step reads its handle in the cycle in which the step ahead of it writes,
  // so the RAM word is stale (undefined in the macro) and the written row is forwarded instead.
  reg                     handle_fwd_valid_reg;
  reg [      HADDR_W-1:0] handle_fwd_addr_reg;
  reg [HANDLE_CODE_W-1:0] handle_fwd_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      handle_fwd_valid_reg <= 1'b0;
      handle_fwd_addr_reg  <= {HADDR_W{1'b0}};
      handle_fwd_code_reg  <= {HANDLE_CODE_W{1'b0}};
    end else begin
      handle_fwd_valid_reg <= latest_we || committed_we;
      handle_fwd_addr_reg  <= s1_haddr;
      handle_fwd_code_reg  <= handle_wcode;
    end
  end

  wire handle_forward = handle_fwd_valid_reg && (handle_fwd_addr_reg == s1_haddr);
  wire [HANDLE_CODE_W-1:0] handle_code = handle_forward ? handle_fwd_code_reg : handle_rcode;

  assign latest_rcode    = handle_code[HANDLE_CODE_W-1-:LATEST_CODE_W];
  assign committed_rcode = handle_code[COMMITTED_CODE_W-1:0];

  wire [   LATEST_W-1:0] latest_entry;
  wire                   latest_bad_raw;
  wire                   unused_latest_corrected;
  wire [COMMITTED_W-1:0] committed_entry;
  wire                   committed_bad_raw;
  wire                   unused_committed_corrected;
  wire [       BT_W-1:0] bt_entry;
  wire                   bt_bad_raw;
  wire                   unused_bt_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(LATEST_W)
  ) u_latest_dec (
      .code         (latest_rcode),
      .data         (latest_entry),
      .corrected    (unused_latest_corrected),
      .uncorrectable(latest_bad_raw)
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

  wire latest_bad = s1_latest_read_reg && latest_bad_raw;
  wire committed_bad = s1_committed_read_reg && committed_bad_raw;
  wire bt_bad = s1_bt_read_reg && bt_bad_raw;

  // latest entry fields
  wire latest_valid = latest_entry[LATEST_W-1] && !latest_bad;
  wire [VER_W-1:0] latest_version = latest_entry[`LMF_LOGN_W+`LMF_PRIME_IDX_W+:VER_W];
  wire [`LMF_LOGN_W-1:0] latest_logn = latest_entry[`LMF_PRIME_IDX_W+:`LMF_LOGN_W];
  wire [`LMF_PRIME_IDX_W-1:0] latest_pidx = latest_entry[`LMF_PRIME_IDX_W-1:0];
  wire committed_valid = committed_entry[COMMITTED_W-1] && !committed_bad;
  wire [VER_W-1:0] committed_version = committed_entry[VER_W-1:0];
  wire bt_valid = bt_entry[BT_W-1] && !bt_bad;
  wire [VER_W-1:0] bt_version = bt_entry[VER_W-1:0];

  wire [VER_W-1:0] s1_version = `LMF_MMU_STEP_VER(s1_step_reg);
  wire s1_commit = `LMF_MMU_STEP_COMMIT(s1_step_reg);
  wire s1_free = `LMF_MMU_STEP_FREE(s1_step_reg);
  wire [10:0] s1_bt_addr = bt_address(
      `LMF_MMU_STEP_SLOT(s1_step_reg),
      `LMF_MMU_STEP_OPND(s1_step_reg),
      `LMF_MMU_STEP_LIMB(s1_step_reg)
  );

  reg op_valid;
  reg [1:0] op_kind;
  reg [VER_W-1:0] op_version;
  reg [REF_W-1:0] op_value;
  reg check_ok;
  reg lost;  // a reference can no longer be found

  always @* begin
    latest_we = 1'b0;
    latest_wdata = {LATEST_W{1'b0}};
    committed_we = 1'b0;
    committed_wdata = {COMMITTED_W{1'b0}};
    bt_we = 1'b0;
    bt_waddr = s1_bt_addr;
    bt_wdata = {BT_W{1'b0}};
    op_valid = 1'b0;
    op_kind = OP_DEC1;
    op_version = s1_version;
    op_value = {REF_W{1'b0}};
    decq_push = 1'b0;
    decq_push_version = committed_version;
    check_ok = 1'b1;
    lost = 1'b0;
    if (s1_valid_reg) begin
      case (s1_kind)
        `LMF_MMU_B_SRC: begin
          check_ok = latest_valid && (latest_logn ==
          `LMF_MMU_STEP_LOGN(s1_step_reg)
          ) && (latest_pidx ==
          `LMF_MMU_STEP_PIDX(s1_step_reg)
          );
          bt_we = 1'b1;
          bt_wdata = {check_ok, latest_version};
          op_valid = check_ok;
          op_kind = OP_INC;
          op_version = latest_version;
        end
        `LMF_MMU_B_DST: begin
          latest_we = 1'b1;
          if (!s1_free) begin
            latest_wdata = {
              1'b1, s1_version, `LMF_MMU_STEP_LOGN(s1_step_reg), `LMF_MMU_STEP_PIDX(s1_step_reg)
            };
            bt_we = 1'b1;
            bt_wdata = {1'b1, s1_version};
            op_valid = 1'b1;
            op_kind = OP_SET;
            op_value = REF_WRITER;
            decq_push = latest_valid;
            decq_push_version = latest_version;
          end else begin
            op_valid   = latest_valid;
            op_version = latest_version;
          end
          lost = latest_bad;
        end
        `LMF_MMU_B_SCR: begin
          bt_we = 1'b1;
          bt_wdata = {1'b1, s1_version};
          op_valid = 1'b1;
          op_kind = OP_SET;
          op_value = REF_SCRATCH;
        end
        `LMF_MMU_R_SRC, `LMF_MMU_R_SCR: begin
          op_valid = bt_valid;
          op_version = bt_version;
          lost = bt_bad;
        end
        `LMF_MMU_R_DST: begin
          if (s1_commit) begin
            committed_we = 1'b1;
            committed_wdata = s1_free ? {COMMITTED_W{1'b0}} : {bt_valid, bt_version};
            op_valid = committed_valid;
            op_version = committed_version;
            lost = committed_bad || bt_bad;
          end else if (!s1_free) begin
            op_valid = bt_valid;
            op_version = bt_version;
            lost = bt_bad;
          end
        end
        `LMF_MMU_SWEEP: begin
          latest_we = 1'b1;
          committed_we = 1'b1;
          if (latest_valid && committed_valid && (latest_version == committed_version)) begin
            op_valid = 1'b1;
            op_kind = OP_DEC2;
            op_version = latest_version;
          end else if (latest_valid) begin
            op_valid   = 1'b1;
            op_version = latest_version;
            decq_push  = committed_valid;
          end else begin
            op_valid   = committed_valid;
            op_version = committed_version;
          end
          lost = latest_bad || committed_bad;
        end
        default: begin
          op_valid = 1'b1;
        end
      endcase
    end
  end

  wire s1_creates = s1_valid_reg && (((s1_kind == `LMF_MMU_B_DST) && !s1_free) || (s1_kind == `LMF_MMU_B_SCR));
  wire s1_bind = s1_valid_reg && ((s1_kind == `LMF_MMU_B_SRC) || (s1_kind == `LMF_MMU_B_DST) ||
      (s1_kind == `LMF_MMU_B_SCR));

  assign bind_done_valid = s1_bind;
  assign bind_done_err = s1_bind && !check_ok;
  assign bind_done_unmapped = s1_valid_reg && (s1_kind == `LMF_MMU_B_SRC) && !latest_valid;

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
      dclr_valid_reg <= s1_creates;
      dclr_version_reg <= s1_version;
      dclr_ctx_reg <= `LMF_MMU_STEP_CTX(s1_step_reg);
      cset_valid_reg   <= s1_valid_reg && (s1_kind == `LMF_MMU_R_DST) && s1_commit && !s1_free && bt_valid;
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
  assign vnew_valid   = s1_creates;
  assign vnew_ctx     = `LMF_MMU_STEP_CTX(s1_step_reg);

  // REFERENCE COUNTS
  lmf_mmu_ref #(
      .VERSIONS(VERSIONS)
  ) u_counts (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (s1_valid_reg && op_valid),
      .op_kind          (op_kind),
      .op_version       (op_version),
      .op_value         (op_value),
      .op_ctx           (`LMF_MMU_STEP_CTX(s1_step_reg)),
      .relq_push_valid  (relq_push_valid),
      .relq_push_version(relq_push_version),
      .relq_push_ctx    (relq_push_ctx),
      .ref_bad          (ref_bad),
      .busy             (ref_busy),
      .stage_ctx        (ref_stage_ctx)
  );

  // ERRORS
  // A bad handle word seen by a source bind only fails the bind. Any other bad word loses a
  // reference, so pages can no longer return and admission has to stop.
  wire [15:0] s1_index = (latest_bad || committed_bad) ? {4'd0, s1_haddr} : {5'd0, s1_bt_addr};
  wire [ 3:0] s1_table = latest_bad ? `LMF_MMU_TBL_LATEST : committed_bad ? `LMF_MMU_TBL_COMMITTED :
      `LMF_MMU_TBL_BIND;
  wire s1_error = latest_bad || committed_bad || bt_bad;

  assign flt_event = s1_error;
  assign flt_event_ctx = `LMF_MMU_STEP_CTX(s1_step_reg);
  assign flt_event_info = {s1_table, 12'd0, s1_index};
  assign fatal_event = (s1_valid_reg && lost) || ref_bad;

  assign decq_push_ctx = `LMF_MMU_STEP_CTX(s1_step_reg);
  assign busy = {s0_valid_reg, s1_valid_reg, ref_busy};
  assign stage_ctx = {
    `LMF_MMU_STEP_CTX(s0_step_reg), `LMF_MMU_STEP_CTX(s1_step_reg), ref_stage_ctx
  };
  assign decq_push_valid = decq_push;
  assign decq_pop_valid = decq_pop;
  assign decq_pop_ctx = decq_ctx;

endmodule
