// Kill and job release sweeps of the memory manager under free pipeline turns and clean flags.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_kill_ack_formal (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       init_done,
    input wire                       jrel_valid,
    input wire [   `LMF_CTX_W-1:0]   jrel_ctx,
    input wire                       kill_valid,
    input wire [   `LMF_CTX_W-1:0]   kill_ctx,
    input wire                       bind_busy,
    input wire [   `LMF_CTX_W-1:0]   bind_busy_ctx,
    input wire                       bind_step_take,
    input wire [`LMF_MMU_STEP_W-1:0] bind_step,
    input wire [    `LMF_CTXS-1:0]   clean,
    input wire                       step_ready,
    input wire [   `LMF_CTX_W-1:0]   watch_ctx,
    input wire [ `LMF_HANDLE_W-1:0]  watch_handle
);

  localparam CTX_W = `LMF_CTX_W;
  localparam HANDLE_W = `LMF_HANDLE_W;

  wire                       jrel_ready;
  wire                       jrel_done;
  wire                       kill_ack;
  wire                       step_valid;
  wire [`LMF_MMU_STEP_W-1:0] step;

  lmf_mmu_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .jrel_valid    (jrel_valid),
      .jrel_ready    (jrel_ready),
      .jrel_ctx      (jrel_ctx),
      .jrel_done     (jrel_done),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_ack      (kill_ack),
      .bind_busy     (bind_busy),
      .bind_busy_ctx (bind_busy_ctx),
      .bind_step_take(bind_step_take),
      .bind_step     (bind_step),
      .clean         (clean),
      .closing       (),
      .kill_start    (),
      .kill_start_ctx(),
      .jrel_start    (),
      .jrel_start_ctx(),
      .step_valid    (step_valid),
      .step_ready    (step_ready),
      .step          (step),
      .step_kill     ()
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // WATCHED HANDLE
  // One handle of one context, chosen freely and held for the whole run, stands for all of them.
  reg [CTX_W-1:0] watch_ctx_held;
  reg [HANDLE_W-1:0] watch_handle_held;

  always @(posedge clk) begin
    watch_ctx_held    <= watch_ctx;
    watch_handle_held <= watch_handle;
  end

  always @* if (started) assume ((watch_ctx == watch_ctx_held) && (watch_handle == watch_handle_held));

  // KILL HANDSHAKE
  // The reliability unit holds a kill and its context until every unit acknowledges.
  reg kill_held;
  reg [CTX_W-1:0] kill_held_ctx;
  reg init_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_held     <= 1'b0;
      kill_held_ctx <= {CTX_W{1'b0}};
      init_seen     <= 1'b0;
    end else begin
      kill_held     <= kill_valid && !kill_ack;
      kill_held_ctx <= kill_ctx;
      init_seen     <= init_seen || init_done;
    end
  end

  always @* begin
    if (started && rst_n) begin
      if (kill_held) assume (kill_valid && (kill_ctx == kill_held_ctx));
      if (init_seen) assume (init_done);
    end
  end

  // DESTINATION BINDS
  // A closing context takes no bind step once its sweep has started, until the close ends.
  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_WAIT = 2'd1;
  localparam [1:0] E_RUN = 2'd2;
  wire dst = bind_step_take && (`LMF_MMU_STEP_KIND(bind_step) == `LMF_MMU_B_DST);
  wire mark = dst && !`LMF_MMU_STEP_FREE(bind_step);
  wire [CTX_W-1:0] dst_ctx = `LMF_MMU_STEP_CTX(bind_step);
  wire [HANDLE_W-1:0] dst_handle = `LMF_MMU_STEP_HANDLE(bind_step);
  wire kill_swept = u_sweep.kill_seen_reg && u_sweep.kill_swept_reg;
  wire jrel_swept = u_sweep.jrel_busy_reg && u_sweep.jrel_swept_reg;

  always @* begin
    if (started && rst_n && dst) begin
      assume (!((u_sweep.engine_reg == E_RUN) && (dst_ctx == u_sweep.engine_ctx_reg)));
      assume (!(kill_swept && (dst_ctx == u_sweep.kill_ctx_reg)));
      assume (!(jrel_swept && (dst_ctx == u_sweep.jrel_ctx_reg)));
    end
  end

  // STEPS
  wire step_take = step_valid && step_ready;
  wire [CTX_W-1:0] step_ctx = `LMF_MMU_STEP_CTX(step);
  wire [HANDLE_W-1:0] step_handle = `LMF_MMU_STEP_HANDLE(step);
  wire watch_step = step_take && (step_ctx == watch_ctx) && (step_handle == watch_handle);
  wire watch_mark = mark && (dst_ctx == watch_ctx) && (dst_handle == watch_handle);
  reg unswept;  // the watched handle was written and has not been swept since
  reg stepped;  // the running sweep has stepped the watched handle
  reg kill_waiting;  // the kill's sweep was pending with the engine idle

  always @(posedge clk) begin
    if (!rst_n) begin
      unswept      <= 1'b0;
      stepped      <= 1'b0;
      kill_waiting <= 1'b0;
    end else begin
      if (watch_step) unswept <= 1'b0;
      if (watch_mark) unswept <= 1'b1;
      if (u_sweep.engine_last) stepped <= 1'b0;
      else if (watch_step) stepped <= 1'b1;
      kill_waiting <= kill_held && kill_valid && (kill_ctx == kill_held_ctx) && u_sweep.kill_pend_reg &&
          (u_sweep.engine_reg == E_IDLE);
    end
  end

  reg swept_clean;  // the kill's sweep had ended and the context was clean in the cycle before

  always @(posedge clk) begin
    if (!rst_n || !init_done || !kill_valid || (kill_ctx != kill_held_ctx)) swept_clean <= 1'b0;
    else swept_clean <= kill_swept && (u_sweep.kill_ctx_reg == kill_ctx) && clean[kill_ctx];
  end

  // INVARIANTS
  // They tie the watched handle to the engine's record, so that induction closes.
  wire engine_on = (u_sweep.engine_reg != E_IDLE);
  wire engine_kill = engine_on && u_sweep.engine_kill_reg;
  wire engine_jrel = engine_on && !u_sweep.engine_kill_reg;
  wire watch_in_engine = (u_sweep.engine_reg == E_RUN) && u_sweep.handle_valid_reg &&
      (u_sweep.engine_ctx_reg == watch_ctx) && (u_sweep.handle_reg == watch_handle);
  wire watch_written = u_sweep.written_reg[{watch_ctx, watch_handle}];

  always @* begin
    if (started && rst_n) begin
      assert (u_sweep.engine_reg != 2'd3);
      if (u_sweep.kill_pend_reg) assert (u_sweep.kill_seen_reg && !u_sweep.kill_swept_reg);
      if (u_sweep.kill_seen_reg && !u_sweep.kill_swept_reg) begin
        assert (kill_held && (kill_held_ctx == u_sweep.kill_ctx_reg));
      end
      if (engine_kill) begin
        assert (u_sweep.kill_seen_reg && !u_sweep.kill_swept_reg && !u_sweep.kill_pend_reg);
        assert (u_sweep.engine_ctx_reg == u_sweep.kill_ctx_reg);
      end
      if (u_sweep.kill_ack_reg) assert (u_sweep.kill_seen_reg && u_sweep.kill_swept_reg);
      if (!init_seen && !init_done) assert (!engine_on && !u_sweep.kill_seen_reg && !u_sweep.jrel_busy_reg);
      if (u_sweep.engine_reg != E_RUN) assert (!u_sweep.handle_valid_reg && !stepped);
      if (engine_jrel) assert (u_sweep.jrel_busy_reg && !u_sweep.jrel_pend_reg && !u_sweep.jrel_swept_reg);
      if (engine_jrel) assert (u_sweep.engine_ctx_reg == u_sweep.jrel_ctx_reg);
      if (u_sweep.jrel_pend_reg) assert (u_sweep.jrel_busy_reg && !u_sweep.jrel_swept_reg);
      if (u_sweep.jrel_done_reg) assert (u_sweep.jrel_busy_reg && u_sweep.jrel_swept_reg);
      if (u_sweep.jrel_ready_reg) assert (!u_sweep.jrel_busy_reg);
      if (unswept) assert (watch_written || watch_in_engine);
      if (watch_in_engine) assert (!watch_written);
      if (stepped) assert ((u_sweep.engine_ctx_reg == watch_ctx) && !watch_written && !watch_in_engine);
      if (kill_swept && (u_sweep.kill_ctx_reg == watch_ctx)) assert (!watch_written && !watch_in_engine);
      if (jrel_swept && (u_sweep.jrel_ctx_reg == watch_ctx)) assert (!watch_written && !watch_in_engine);
    end
  end

  // PROPERTIES
  // A sweep steps each written handle once, and a kill waits behind at most the one sweep that was
  // running when it came. A kill is acknowledged, and a job release done, only when every written
  // handle of the context has been swept, and a kill in the cycle after the sweep has ended while
  // the context is clean.
  always @* begin
    if (started && rst_n && init_done) begin
      if (watch_step) assert (!stepped);
      if (kill_waiting && kill_held && kill_valid && (kill_ctx == kill_held_ctx)) assert (engine_kill);
      if (kill_ack && (kill_ctx == watch_ctx)) assert (!unswept);
      if (jrel_done && (u_sweep.jrel_ctx_reg == watch_ctx)) assert (!unswept);
      if (kill_held && swept_clean) assert (kill_ack);
    end
  end

endmodule
