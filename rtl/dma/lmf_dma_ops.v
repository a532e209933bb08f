// Operation table shared by the DMA and the streamer, with issue order, status and kill.
`include "lmf_defs.vh"

module lmf_dma_ops #(
    parameter PAYLOAD_W = 64,
    parameter DONE_SOURCES = 2,
    parameter BUS_SOURCES = 1,
    parameter COUNT_W = 7
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // issue
    input  wire                      iss_valid,
    output wire                      iss_ready,
    input  wire [    `LMF_CTX_W-1:0] iss_ctx,
    input  wire [    `LMF_TAG_W-1:0] iss_tag,
    input  wire [     PAYLOAD_W-1:0] iss_payload,
    // planner
    output wire                      plan_valid,
    input  wire                      plan_ready,
    output wire [               1:0] plan_op,
    output wire [     PAYLOAD_W-1:0] plan_payload,
    input  wire                      issued_valid,
    input  wire [               1:0] issued_op,
    input  wire                      chunk_start,
    input  wire [               1:0] chunk_start_op,
    input  wire [  DONE_SOURCES-1:0] done_valid,
    input  wire [DONE_SOURCES*2-1:0] done_op,
    // bursts on the bus
    input  wire                      bus_start,
    input  wire [               1:0] bus_start_op,
    input  wire [   BUS_SOURCES-1:0] bus_end_valid,
    input  wire [ BUS_SOURCES*2-1:0] bus_end_op,
    // status events, one bit per operation
    input  wire [               3:0] set_buserr,
    input  wire [               3:0] set_uncorr,
    input  wire [               3:0] set_residue,
    output wire [               3:0] op_stop,
    output wire [               3:0] op_killed,
    output wire [  4*`LMF_CTX_W-1:0] op_ctx,
    // completion
    output wire                      cpl_valid,
    output wire [    `LMF_TAG_W-1:0] cpl_tag,
    output wire [ `LMF_STATUS_W-1:0] cpl_status,
    // kill
    input  wire                      kill_valid,
    input  wire [    `LMF_CTX_W-1:0] kill_ctx,
    input  wire                      kill_other_busy,
    output wire                      kill_ack,
    output wire [     `LMF_CTXS-1:0] ctx_bursts,
    output wire                      busy
);

  localparam OPS = 4;
  localparam OP_W = 2;
  localparam ORDER_W = OP_W + PAYLOAD_W;
  localparam CTXS = `LMF_CTXS;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg     [          OPS-1:0] valid_reg;
  reg     [          OPS-1:0] valid_next;
  reg     [          OPS-1:0] issued_reg;
  reg     [          OPS-1:0] killed_reg;
  reg     [          OPS-1:0] buserr_reg;
  reg     [          OPS-1:0] uncorr_reg;
  reg     [          OPS-1:0] residue_reg;
  reg     [          OPS-1:0] started_reg;
  reg     [          OPS-1:0] reported_reg;
  reg     [   `LMF_CTX_W-1:0] ctx_reg           [0:OPS-1];
  reg     [   `LMF_TAG_W-1:0] tag_reg           [0:OPS-1];
  reg     [      COUNT_W-1:0] count_reg         [0:OPS-1];
  reg     [      COUNT_W-1:0] count_next        [0:OPS-1];
  reg     [      COUNT_W-1:0] bus_reg           [0:OPS-1];
  reg     [      COUNT_W-1:0] bus_next          [0:OPS-1];
  reg                         iss_ready_reg;
  reg                         cpl_valid_reg;
  reg     [   `LMF_TAG_W-1:0] cpl_tag_reg;
  reg     [`LMF_STATUS_W-1:0] cpl_status_reg;
  reg                         kill_ack_reg;
  reg     [   `LMF_CTX_W-1:0] kill_ack_ctx_reg;

  reg     [         OP_W-1:0] new_op;
  reg     [          OPS-1:0] finish;
  reg     [          OPS-1:0] release_entry;
  reg                         finish_any;
  reg     [         OP_W-1:0] finish_op;
  reg     [`LMF_STATUS_W-1:0] finish_status;
  reg     [          OPS-1:0] kill_hit;
  reg                         ctx_busy;
  reg     [      COUNT_W-1:0] done_count;
  reg     [      COUNT_W-1:0] end_count;
  reg     [         CTXS-1:0] ctx_bursts_vector;
  wire                        accept;
  wire    [      ORDER_W-1:0] order_out;

  integer                     op;
  integer                     source;
  integer                     ctx;

  assign accept = iss_valid && iss_ready_reg && rst_n;

  // FREE ENTRY AND FINISHED ENTRY
  always @* begin
    new_op = {OP_W{1'b0}};
    for (op = OPS - 1; op >= 0; op = op - 1) begin
      if (!valid_reg[op]) new_op = op[OP_W-1:0];
    end

    // A killed operation completes once only its bursts on the bus are left. One taken by the
    // planner waits for the planner to end it, because its translation requests carry the window
    // tag.
    finish = {OPS{1'b0}};
    for (op = 0; op < OPS; op = op + 1) begin
      finish[op] = valid_reg[op] && !reported_reg[op] &&
          ((issued_reg[op] && (count_reg[op] == {COUNT_W{1'b0}})) ||
          (killed_reg[op] && (issued_reg[op] || !started_reg[op]) &&
          (count_reg[op] == bus_reg[op])));
    end
    finish_any = |finish;
    finish_op  = {OP_W{1'b0}};
    for (op = OPS - 1; op >= 0; op = op - 1) begin
      if (finish[op]) finish_op = op[OP_W-1:0];
    end

    // A killed entry is freed in the cycle after its completion, even with bursts still on the
    // bus. By then the ID table has marked those bursts dead, and their ends no longer reach this
    // table. An entry still in the issue order FIFO stays until the planner has ended it, so the
    // FIFO never names a reused entry.
    for (op = 0; op < OPS; op = op + 1) begin
      release_entry[op] = valid_reg[op] && issued_reg[op] &&
          (((count_reg[op] == {COUNT_W{1'b0}}) &&
          (reported_reg[op] || (finish_any && (finish_op == op[OP_W-1:0])))) ||
          (killed_reg[op] && reported_reg[op]));
    end

    if (killed_reg[finish_op]) finish_status = `LMF_ST_ABORTED;
    else if (buserr_reg[finish_op]) finish_status = `LMF_ST_BUSERR;
    else if (uncorr_reg[finish_op]) finish_status = `LMF_ST_UNCORR;
    else if (residue_reg[finish_op]) finish_status = `LMF_ST_RESIDUE;
    else finish_status = `LMF_ST_CLEAN;
  end

  // OCCUPANCY AND CHUNK COUNTS
  always @* begin
    valid_next = valid_reg & ~release_entry;
    if (accept) valid_next[new_op] = 1'b1;

    for (op = 0; op < OPS; op = op + 1) begin
      done_count = {COUNT_W{1'b0}};
      for (source = 0; source < DONE_SOURCES; source = source + 1) begin
        if (done_valid[source] && done_op[source*OP_W+:OP_W] == op[OP_W-1:0]) begin
          done_count = done_count + COUNT_ONE;
        end
      end
      count_next[op] = count_reg[op] - done_count;
      if (chunk_start && chunk_start_op == op[OP_W-1:0]) begin
        count_next[op] = count_next[op] + COUNT_ONE;
      end

      end_count = {COUNT_W{1'b0}};
      for (source = 0; source < BUS_SOURCES; source = source + 1) begin
        if (bus_end_valid[source] && bus_end_op[source*OP_W+:OP_W] == op[OP_W-1:0]) begin
          end_count = end_count + COUNT_ONE;
        end
      end
      bus_next[op] = bus_reg[op] - end_count;
      if (bus_start && bus_start_op == op[OP_W-1:0]) begin
        bus_next[op] = bus_next[op] + COUNT_ONE;
      end
      kill_hit[op] = kill_valid && valid_reg[op] && (ctx_reg[op] == kill_ctx);
    end

    ctx_busy = (accept && iss_ctx == kill_ctx) || kill_other_busy;
    for (op = 0; op < OPS; op = op + 1) begin
      if (valid_reg[op] && !reported_reg[op] && ctx_reg[op] == kill_ctx) ctx_busy = 1'b1;
    end

    // Bursts left by a completed operation are shown by the ID table.
    ctx_bursts_vector = {CTXS{1'b0}};
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin
      for (op = 0; op < OPS; op = op + 1) begin
        if (valid_reg[op] && !reported_reg[op] && (ctx_reg[op] == ctx[`LMF_CTX_W-1:0])) begin
          ctx_bursts_vector[ctx] = 1'b1;
        end
      end
    end
  end

  // ENTRY STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {OPS{1'b0}};
      issued_reg <= {OPS{1'b0}};
      killed_reg <= {OPS{1'b0}};
      buserr_reg <= {OPS{1'b0}};
      uncorr_reg <= {OPS{1'b0}};
      residue_reg <= {OPS{1'b0}};
      started_reg <= {OPS{1'b0}};
      reported_reg <= {OPS{1'b0}};
      for (op = 0; op < OPS; op = op + 1) begin
        count_reg[op] <= {COUNT_W{1'b0}};
        bus_reg[op]   <= {COUNT_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      for (op = 0; op < OPS; op = op + 1) begin
        count_reg[op] <= count_next[op];
        bus_reg[op]   <= bus_next[op];
      end
      killed_reg  <= killed_reg | kill_hit;
      buserr_reg  <= buserr_reg | (set_buserr & valid_reg);
      uncorr_reg  <= uncorr_reg | (set_uncorr & valid_reg);
      residue_reg <= residue_reg | (set_residue & valid_reg);
      if (issued_valid) issued_reg[issued_op] <= 1'b1;
      if (plan_valid && plan_ready) started_reg[plan_op] <= 1'b1;
      if (finish_any) reported_reg[finish_op] <= 1'b1;
      if (accept) begin
        issued_reg[new_op]   <= 1'b0;
        started_reg[new_op]  <= 1'b0;
        reported_reg[new_op] <= 1'b0;
        bus_reg[new_op]      <= {COUNT_W{1'b0}};
        killed_reg[new_op]   <= kill_valid && (iss_ctx == kill_ctx);
        buserr_reg[new_op]   <= 1'b0;
        uncorr_reg[new_op]   <= 1'b0;
        residue_reg[new_op]  <= 1'b0;
        count_reg[new_op]    <= {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_reg[new_op] <= iss_ctx;
      tag_reg[new_op] <= iss_tag;
    end
  end

  // ISSUE ORDER
  // The FIFO has one place per table entry, so it has room whenever the table does.
  wire       unused_order_ready;
  wire [2:0] unused_order_count;

  lmf_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(OPS)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(unused_order_ready),
      .s_data ({new_op, iss_payload}),
      .m_valid(plan_valid),
      .m_ready(plan_ready),
      .m_data (order_out),
      .count  (unused_order_count)
  );

  // COMPLETION, ISSUE READY, KILL ACK
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg  <= 1'b0;
      cpl_tag_reg    <= {`LMF_TAG_W{1'b0}};
      cpl_status_reg <= `LMF_ST_CLEAN;
      iss_ready_reg  <= 1'b0;
      kill_ack_reg   <= 1'b0;
    end else begin
      cpl_valid_reg <= finish_any;
      if (finish_any) begin
        cpl_tag_reg    <= tag_reg[finish_op];
        cpl_status_reg <= finish_status;
      end
      iss_ready_reg <= !(&valid_next);
      kill_ack_reg  <= kill_valid && !ctx_busy;
    end
  end

  always @(posedge clk) begin
    kill_ack_ctx_reg <= kill_ctx;
  end

  assign iss_ready    = iss_ready_reg && rst_n;
  assign plan_op      = order_out[ORDER_W-1-:OP_W];
  assign plan_payload = order_out[PAYLOAD_W-1:0];
  assign op_stop      = killed_reg | buserr_reg | uncorr_reg | residue_reg;
  assign op_killed    = killed_reg;
  assign op_ctx       = {ctx_reg[3], ctx_reg[2], ctx_reg[1], ctx_reg[0]};
  assign cpl_valid    = cpl_valid_reg;
  assign cpl_tag      = cpl_tag_reg;
  assign cpl_status   = cpl_status_reg;
  // The registered answer counts only for the context it was formed for, so a kill that ends or
  // moves to another context never sees a stale acknowledge.
  assign kill_ack     = kill_ack_reg && kill_valid && (kill_ctx == kill_ack_ctx_reg);
  assign ctx_bursts   = ctx_bursts_vector;
  assign busy         = |valid_reg;

endmodule
