// Release-lane step issue of the memory manager's control pipeline under free step requests.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_sweep_hold_formal (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       bind_step_valid,
    input wire [`LMF_MMU_STEP_W-1:0] bind_step,
    input wire                       ret_step_valid,
    input wire [`LMF_MMU_STEP_W-1:0] ret_step,
    input wire                       sweep_step_valid,
    input wire [`LMF_MMU_STEP_W-1:0] sweep_step,
    input wire                       sweep_step_kill,
    input wire                       relq_ready
);

  localparam SWEEP_HOLD = 4;

  /* verilator lint_off UNUSEDSIGNAL */
  wire bind_step_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ret_step_ready;
  wire sweep_step_ready;

  lmf_mmu_ctl #(
      .VERSIONS(64)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (),
      .bind_step_valid (bind_step_valid),
      .bind_step_ready (bind_step_ready),
      .bind_step       (bind_step),
      .ret_step_valid  (ret_step_valid),
      .ret_step_ready  (ret_step_ready),
      .ret_step        (ret_step),
      .sweep_step_valid(sweep_step_valid),
      .sweep_step_ready(sweep_step_ready),
      .sweep_step      (sweep_step),
      .sweep_step_kill (sweep_step_kill),
      .bind_done_valid (),
      .bind_done_err   (),
      .bind_done_unmapped(),
      .bt_wr_valid     (),
      .bt_wr_addr      (),
      .bt_wr_code      (),
      .dclr_valid      (),
      .dclr_version    (),
      .dclr_ctx        (),
      .cset_valid      (),
      .cset_version    (),
      .vnew_valid      (),
      .vnew_ctx        (),
      .relq_valid      (),
      .relq_ready      (relq_ready),
      .relq_version    (),
      .busy            (),
      .stage_ctx       (),
      .decq_push_valid (),
      .decq_push_ctx   (),
      .decq_pop_valid  (),
      .decq_pop_ctx    (),
      .relq_push_valid (),
      .relq_push_ctx   (),
      .flt_event       (),
      .flt_event_ctx   (),
      .flt_event_info  (),
      .fatal_event     ()
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  reg live = 1'b0;
  always @(posedge clk) live <= rst_n;

  // REQUESTERS
  // A step request stays up until it is taken, as the sweep engine and the window hold theirs.
  reg sweep_held = 1'b0;
  always @(posedge clk) sweep_held <= rst_n && sweep_step_valid && !sweep_step_ready;
  reg sweep_kill_held = 1'b0;
  always @(posedge clk) sweep_kill_held <= sweep_step_kill;
  always @* if (live && sweep_held) assume (sweep_step_valid && (sweep_step_kill == sweep_kill_held));

  // PROPERTIES
  // A waiting sweep step is passed by at most SWEEP_HOLD retire steps, and goes in the first cycle
  // after them in which the release lane could take a retire step. A kill sweep step goes after one
  // retire step. Bind steps go in their own lane and do not count.
  wire      sweep_wait = sweep_step_valid && !sweep_step_ready;
  wire      window_take = ret_step_ready;
  reg [3:0] passed;

  always @(posedge clk) begin
    if (!rst_n || !sweep_wait) passed <= 4'd0;
    else if (window_take) passed <= passed + 4'd1;
  end

  always @* begin
    if (live && rst_n) begin
      if (sweep_wait && window_take) assert (passed < SWEEP_HOLD);
      if ((passed == SWEEP_HOLD) && u_ctl.window_room) assert (sweep_step_ready);
      if (sweep_step_kill && (passed >= 1) && u_ctl.window_room) assert (sweep_step_ready);
    end
  end

endmodule
