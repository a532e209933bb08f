// Burst ID table of the DMA and the streamer against a shadow of the bursts on the bus.
`include "lmf_defs.vh"

module lmf_dma_ids_formal #(
    parameter IDS = 8,
    parameter ID_W = 3
) (
    input wire            clk,
    input wire            rst_n,
    input wire            alloc_valid,
    input wire            alloc_write,  // the burst is a write and ends with its responses
    input wire            alloc_kind,
    input wire [     5:0] alloc_target,
    input wire            alloc_owned,
    input wire [     1:0] alloc_op,
    input wire [     3:0] alloc_ctx,
    input wire [     3:0] op_killed,
    input wire [     1:0] unowned_drop,
    input wire            r_last,
    input wire [     4:0] alloc_beats,
    input wire [     1:0] alloc_bursts,
    input wire            r_valid,
    input wire [ID_W-1:0] r_id,
    input wire            r_err,
    input wire            b_valid,
    input wire [ID_W-1:0] b_id,
    input wire            b_err
);

  wire            free_any;
  wire [ID_W-1:0] free_id;
  wire            r_done;
  wire            b_done;
  wire            busy;
  wire [ IDS-1:0] dead;
  wire [    15:0] ctx_bursts;
  wire            r_burst_failed;
  wire            r_dead;
  wire            b_dead;

  lmf_dma_ids #(
      .IDS     (IDS),
      .ID_W    (ID_W),
      .TARGET_W(6)
  ) u_ids (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_any    (free_any),
      .free_id     (free_id),
      .alloc_valid (alloc_valid),
      .alloc_kind  (alloc_kind),
      .alloc_target(alloc_target),
      .alloc_owned (alloc_owned),
      .alloc_op    (alloc_op),
      .alloc_ctx   (alloc_ctx),
      .alloc_beats (alloc_beats),
      .alloc_bursts(alloc_bursts),
      .op_killed   (op_killed),
      .unowned_drop(unowned_drop),
      .dead        (dead),
      .ctx_bursts  (ctx_bursts),
      .r_valid     (r_valid),
      .r_id        (r_id),
      .r_err       (r_err),
      .r_last      (r_last),
      .r_kind      (),
      .r_target    (),
      .r_op        (),
      .r_beat      (),
      .r_done      (r_done),
      .r_failed    (),
      .r_burst_failed(r_burst_failed),
      .r_dead      (r_dead),
      .b_valid     (b_valid),
      .b_id        (b_id),
      .b_err       (b_err),
      .b_op        (),
      .b_done      (b_done),
      .b_failed    (),
      .b_dead      (b_dead),
      .busy        (busy)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  reg live = 1'b0;
  always @(posedge clk) live <= rst_n;

  // BUS SHADOW
  // Beats and responses still owed on each ID, as the issuing units and an AXI slave keep them. A
  // read takes 1 to 16 beats and a write one or two bursts, and the slave answers only what is owed.
  reg [4:0] beats_owed [0:IDS-1];
  reg [1:0] bursts_owed[0:IDS-1];
  reg [IDS-1:0] owed;
  integer i;

  always @* begin
    for (i = 0; i < IDS; i = i + 1) owed[i] = (beats_owed[i] != 5'd0) || (bursts_owed[i] != 2'd0);
  end

  always @* begin
    if (rst_n) begin
      if (alloc_valid) assume (free_any);
      if (alloc_valid && !alloc_write) assume ((alloc_beats != 5'd0) && (alloc_beats <= 5'd16));
      if (alloc_valid && alloc_write) assume ((alloc_bursts == 2'd1) || (alloc_bursts == 2'd2));
      if (r_valid) assume (beats_owed[r_id] != 5'd0);
      if (b_valid) assume (bursts_owed[b_id] != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < IDS; i = i + 1) begin
        beats_owed[i]  <= 5'd0;
        bursts_owed[i] <= 2'd0;
      end
    end else begin
      if (r_valid) beats_owed[r_id] <= beats_owed[r_id] - 5'd1;
      if (b_valid) bursts_owed[b_id] <= bursts_owed[b_id] - 2'd1;
      if (alloc_valid) begin
        beats_owed[free_id]  <= alloc_write ? 5'd0 : alloc_beats;
        bursts_owed[free_id] <= alloc_write ? alloc_bursts : 2'd0;
      end
    end
  end

  // OWNER SHADOW
  // The operation and context of each burst, whether it was marked dead, and whether the read
  // burst now arriving on it has had an error. A burst is dead once its operation has been seen
  // killed while it is owed, or for an unowned burst once its target group has been dropped, and
  // stays dead until it drains.
  reg [IDS-1:0] owned_s;
  reg [IDS-1:0] group_s;
  reg [IDS-1:0] dead_s;
  reg [IDS-1:0] burst_err_s;
  reg [1:0] op_s[0:IDS-1];
  reg [3:0] ctx_s[0:IDS-1];
  reg [15:0] ctx_expect;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_s     <= {IDS{1'b0}};
      dead_s      <= {IDS{1'b0}};
      burst_err_s <= {IDS{1'b0}};
    end else begin
      for (i = 0; i < IDS; i = i + 1) begin
        if (owned_s[i] ? op_killed[op_s[i]] : unowned_drop[group_s[i]]) dead_s[i] <= 1'b1;
      end
      if (r_valid) burst_err_s[r_id] <= !r_last && (burst_err_s[r_id] || r_err);
      if (alloc_valid) begin
        owned_s[free_id]     <= alloc_owned;
        dead_s[free_id]      <= alloc_owned ? op_killed[alloc_op] : unowned_drop[alloc_target[5]];
        group_s[free_id]     <= alloc_target[5];
        burst_err_s[free_id] <= 1'b0;
        op_s[free_id]        <= alloc_op;
        ctx_s[free_id]       <= alloc_ctx;
      end
    end
  end

  always @* begin
    ctx_expect = 16'd0;
    for (c = 0; c < 16; c = c + 1) begin
      for (i = 0; i < IDS; i = i + 1) begin
        if (owed[i] && owned_s[i] && (ctx_s[i] == c)) ctx_expect[c] = 1'b1;
      end
    end
  end

  // INVARIANTS
  always @* begin
    if (live && rst_n) begin
      for (i = 0; i < IDS; i = i + 1) begin
        assert ((beats_owed[i] == 5'd0) || (bursts_owed[i] == 2'd0));
        if (beats_owed[i] != 5'd0) assert (beats_owed[i] == u_ids.beats_reg[i] - u_ids.beat_reg[i]);
        if (bursts_owed[i] != 2'd0) assert (bursts_owed[i] == u_ids.bursts_reg[i]);
        if (owed[i]) begin
          assert (u_ids.owned_reg[i] == owned_s[i]);
          assert (u_ids.op_reg[i] == op_s[i]);
          assert (u_ids.ctx_reg[i] == ctx_s[i]);
          assert (u_ids.burst_err_reg[i] == burst_err_s[i]);
          if (!owned_s[i]) assert (u_ids.target_reg[i][5] == group_s[i]);
        end
      end
    end
  end

  // PROPERTIES
  // An ID is handed out only when nothing is owed on it, stays busy exactly while something is
  // owed, and is returned by its last beat or response.
  always @* begin
    if (live && rst_n) begin
      if (alloc_valid) assert (!owed[free_id]);
      assert (u_ids.busy_reg == owed);
      assert (busy == (|owed));
      assert (free_any == !(&owed));
      assert (r_done == (r_valid && (beats_owed[r_id] == 5'd1)));
      assert (b_done == (b_valid && (bursts_owed[b_id] == 2'd1)));
      assert ((dead & owed) == (owed & dead_s));
      assert (ctx_bursts == ctx_expect);
      if (r_valid) assert (r_dead == dead_s[r_id]);
      if (r_valid) assert (r_burst_failed == (burst_err_s[r_id] || r_err));
      if (b_valid) assert (b_dead == dead_s[b_id]);
    end
  end

endmodule
