// Operation table of the DMA and the streamer against a shadow of each operation's chunks.
`include "lmf_defs.vh"

module lmf_dma_drain_formal #(
    parameter DONE_SOURCES = 4,
    parameter BUS_SOURCES = 2,
    parameter COUNT_W = 7
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      iss_valid,
    input wire [    `LMF_CTX_W-1:0] iss_ctx,
    input wire [    `LMF_TAG_W-1:0] iss_tag,
    input wire [               7:0] iss_payload,
    input wire                      plan_ready,
    input wire                      issued_valid,
    input wire [               1:0] issued_op,
    input wire                      chunk_start,
    input wire [               1:0] chunk_start_op,
    input wire [  DONE_SOURCES-1:0] done_valid,
    input wire [DONE_SOURCES*2-1:0] done_op,
    input wire                      bus_start,
    input wire [               1:0] bus_start_op,
    input wire [ BUS_SOURCES-1:0]   bus_end_valid,
    input wire [BUS_SOURCES*2-1:0]  bus_end_op,
    input wire [               3:0] set_buserr,
    input wire [               3:0] set_uncorr,
    input wire [               3:0] set_residue,
    input wire                      kill_valid,
    input wire [    `LMF_CTX_W-1:0] kill_ctx,
    input wire                      kill_other_busy
);

  localparam OPS = 4;

  wire                     iss_ready;
  wire                     plan_valid;
  wire [              1:0] plan_op;
  wire [              3:0] op_stop;
  wire                     cpl_valid;
  wire [   `LMF_TAG_W-1:0] cpl_tag;
  wire [`LMF_STATUS_W-1:0] cpl_status;
  wire                     kill_ack;
  wire [    `LMF_CTXS-1:0] ctx_bursts;

  lmf_dma_ops #(
      .PAYLOAD_W   (8),
      .DONE_SOURCES(DONE_SOURCES),
      .BUS_SOURCES (BUS_SOURCES),
      .COUNT_W     (COUNT_W)
  ) u_ops (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_valid     (iss_valid),
      .iss_ready     (iss_ready),
      .iss_ctx       (iss_ctx),
      .iss_tag       (iss_tag),
      .iss_payload   (iss_payload),
      .plan_valid    (plan_valid),
      .plan_ready    (plan_ready),
      .plan_op       (plan_op),
      .plan_payload  (),
      .issued_valid  (issued_valid),
      .issued_op     (issued_op),
      .chunk_start   (chunk_start),
      .chunk_start_op(chunk_start_op),
      .done_valid    (done_valid),
      .done_op       (done_op),
      .bus_start     (bus_start),
      .bus_start_op  (bus_start_op),
      .bus_end_valid (bus_end_valid),
      .bus_end_op    (bus_end_op),
      .set_buserr    (set_buserr),
      .set_uncorr    (set_uncorr),
      .set_residue   (set_residue),
      .op_stop       (op_stop),
      .op_killed     (),
      .op_ctx        (),
      .cpl_valid     (cpl_valid),
      .cpl_tag       (cpl_tag),
      .cpl_status    (cpl_status),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_other_busy(kill_other_busy),
      .kill_ack      (kill_ack),
      .ctx_bursts    (ctx_bursts),
      .busy          ()
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // SHADOW
  // Each operation's context, the chunks it has started and not finished, and those of them that
  // hold a burst on the bus. The planner takes operations in order and starts chunks of the one it
  // holds until it marks it issued, and never of a stopped one. A chunk takes the bus at most once
  // and finishes no earlier than its bus end, in the same cycle when its operation is stopped. When
  // a killed entry is freed, its bursts on the bus pass to the ID table, which reports none of their
  // ends here, so the shadow drops them.
  reg [OPS-1:0] live;
  reg [OPS-1:0] taken;
  reg [OPS-1:0] planned;
  reg [OPS-1:0] reported;
  reg [`LMF_CTX_W-1:0] owner[0:OPS-1];
  reg [COUNT_W-1:0] open[0:OPS-1];
  reg [COUNT_W-1:0] bus[0:OPS-1];
  reg [COUNT_W-1:0] closing[0:OPS-1];
  reg [COUNT_W-1:0] bus_closing[0:OPS-1];
  reg [COUNT_W-1:0] opening[0:OPS-1];
  reg [COUNT_W-1:0] bus_opening[0:OPS-1];
  integer op, source, c;

  always @* begin
    for (op = 0; op < OPS; op = op + 1) begin
      closing[op] = {COUNT_W{1'b0}};
      for (source = 0; source < DONE_SOURCES; source = source + 1) begin
        if (done_valid[source] && (done_op[source*2+:2] == op)) closing[op] = closing[op] + 1'b1;
      end
      bus_closing[op] = {COUNT_W{1'b0}};
      for (source = 0; source < BUS_SOURCES; source = source + 1) begin
        if (bus_end_valid[source] && (bus_end_op[source*2+:2] == op)) bus_closing[op] = bus_closing[op] + 1'b1;
      end
      opening[op] = (chunk_start && (chunk_start_op == op)) ? 1 : 0;
      bus_opening[op] = (bus_start && (bus_start_op == op)) ? 1 : 0;
    end
  end

  always @* begin
    if (started && rst_n) begin
      if (chunk_start) assume (live[chunk_start_op] && taken[chunk_start_op] && !planned[chunk_start_op] &&
                               !op_stop[chunk_start_op] && (&open[chunk_start_op] == 1'b0));
      if (issued_valid) assume (live[issued_op] && taken[issued_op] && !planned[issued_op]);
      if (plan_ready) assume (plan_valid);
      if (bus_start) assume (live[bus_start_op] && !op_stop[bus_start_op]);
      for (op = 0; op < OPS; op = op + 1) begin
        assume (closing[op] <= open[op]);
        assume (bus_closing[op] <= bus[op]);
        assume (open[op] - closing[op] + opening[op] >= bus[op] - bus_closing[op] + bus_opening[op]);
        assume (!(live[op] && (open[op] - closing[op] + opening[op] == 7'h7f)));
        if (op_stop[op]) assume (closing[op] >= bus_closing[op]);
      end
    end
  end

  wire [1:0] accepted_op = u_ops.new_op;
  wire       accept = u_ops.accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      live     <= {OPS{1'b0}};
      taken    <= {OPS{1'b0}};
      planned  <= {OPS{1'b0}};
      reported <= {OPS{1'b0}};
      for (op = 0; op < OPS; op = op + 1) begin
        open[op] <= {COUNT_W{1'b0}};
        bus[op]  <= {COUNT_W{1'b0}};
      end
    end else begin
      for (op = 0; op < OPS; op = op + 1) begin
        open[op] <= open[op] - closing[op] + opening[op];
        bus[op]  <= bus[op] - bus_closing[op] + bus_opening[op];
        if (plan_valid && plan_ready && (plan_op == op)) taken[op] <= 1'b1;
        if (issued_valid && (issued_op == op)) planned[op] <= 1'b1;
        if (u_ops.finish_any && (u_ops.finish_op == op)) reported[op] <= 1'b1;
        if (u_ops.release_entry[op]) begin
          live[op] <= 1'b0;
          open[op] <= {COUNT_W{1'b0}};
          bus[op]  <= {COUNT_W{1'b0}};
        end
      end
      if (accept) begin
        live[accepted_op]     <= 1'b1;
        taken[accepted_op]    <= 1'b0;
        planned[accepted_op]  <= 1'b0;
        reported[accepted_op] <= 1'b0;
        owner[accepted_op]    <= iss_ctx;
        open[accepted_op]     <= {COUNT_W{1'b0}};
        bus[accepted_op]      <= {COUNT_W{1'b0}};
      end
    end
  end

  // PROPERTIES
  // An operation completes once, when it is planned and none of its chunks is open, or, once
  // killed, when only chunks on the bus are left and the planner has ended it or never taken it.
  // Its entry is freed only when it has completed and the planner has ended it, and then with
  // every chunk finished or, once killed, with only chunks on the bus left. The table acknowledges a
  // kill only when every operation of the context has completed, an operation of a killed context
  // completes as aborted, and ctx_bursts shows every context with an operation not completed.
  reg [OPS-1:0] killed;

  always @(posedge clk) begin
    if (!rst_n) killed <= {OPS{1'b0}};
    else begin
      for (op = 0; op < OPS; op = op + 1) begin
        if (kill_valid && live[op] && (owner[op] == kill_ctx)) killed[op] <= 1'b1;
      end
      if (accept) killed[accepted_op] <= kill_valid && (iss_ctx == kill_ctx);
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert (u_ops.valid_reg == live);
      for (op = 0; op < OPS; op = op + 1) begin
        if (live[op]) begin
          assert (u_ops.count_reg[op] == open[op]);
          assert (u_ops.bus_reg[op] == bus[op]);
          assert (bus[op] <= open[op]);
          assert (u_ops.issued_reg[op] == planned[op]);
          assert (u_ops.started_reg[op] == taken[op]);
          assert (u_ops.reported_reg[op] == reported[op]);
          assert (u_ops.ctx_reg[op] == owner[op]);
          assert (u_ops.killed_reg[op] == killed[op]);
          if (!taken[op]) assert (!planned[op] && (open[op] == {COUNT_W{1'b0}}));
          if (planned[op]) assert (taken[op]);
          if (reported[op]) assert (killed[op]);
          if (reported[op]) assert (open[op] == bus[op]);
          if (!reported[op]) assert (ctx_bursts[owner[op]]);
          if (!reported[op] && (owner[op] == kill_ctx)) assert (!kill_ack);
        end else begin
          assert (open[op] == {COUNT_W{1'b0}});
          assert (bus[op] == {COUNT_W{1'b0}});
        end
        if (u_ops.finish_any && (u_ops.finish_op == op)) begin
          assert (live[op] && !reported[op]);
          assert ((planned[op] && (open[op] == {COUNT_W{1'b0}})) ||
                  (killed[op] && (planned[op] || !taken[op]) && (open[op] == bus[op])));
        end
        if (u_ops.release_entry[op]) begin
          assert (planned[op]);
          assert ((open[op] == {COUNT_W{1'b0}}) || (killed[op] && reported[op] && (open[op] == bus[op])));
          assert (reported[op] || (u_ops.finish_any && (u_ops.finish_op == op)));
        end
      end
      for (c = 0; c < `LMF_CTXS; c = c + 1) begin
        if (ctx_bursts[c]) assert ((live[0] && owner[0] == c) || (live[1] && owner[1] == c) ||
                                   (live[2] && owner[2] == c) || (live[3] && owner[3] == c));
      end
      if (u_ops.finish_any && killed[u_ops.finish_op]) assert (u_ops.finish_status == `LMF_ST_ABORTED);
    end
  end

endmodule
