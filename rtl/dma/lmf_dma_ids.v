// Table of outstanding AXI IDs with the target, owner and beat count of each.
`include "lmf_defs.vh"

module lmf_dma_ids #(
    parameter IDS = 32,
    parameter ID_W = 5,
    parameter TARGET_W = 6
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // allocation
    output wire                  free_any,
    output wire [      ID_W-1:0] free_id,
    input  wire                  alloc_valid,
    input  wire                  alloc_kind,
    input  wire [  TARGET_W-1:0] alloc_target,
    input  wire                  alloc_owned,     // the burst belongs to an operation
    input  wire [           1:0] alloc_op,
    input  wire [`LMF_CTX_W-1:0] alloc_ctx,
    input  wire [           4:0] alloc_beats,
    input  wire [           1:0] alloc_bursts,
    // operations killed
    input  wire [           3:0] op_killed,
    input  wire [           1:0] unowned_drop,  // by the top bit of the target
    output wire [       IDS-1:0] dead,
    output wire [ `LMF_CTXS-1:0] ctx_bursts,
    // read data
    input  wire                  r_valid,
    input  wire [      ID_W-1:0] r_id,
    input  wire                  r_err,
    input  wire                  r_last,
    output wire                  r_kind,
    output wire [  TARGET_W-1:0] r_target,
    output wire [           1:0] r_op,
    output wire [           4:0] r_beat,
    output wire                  r_done,
    output wire                  r_failed,
    output wire                  r_burst_failed,
    output wire                  r_dead,
    // write responses
    input  wire                  b_valid,
    input  wire [      ID_W-1:0] b_id,
    input  wire                  b_err,
    output wire [           1:0] b_op,
    output wire                  b_done,
    output wire                  b_failed,
    output wire                  b_dead,
    output wire                  busy
);

  localparam [4:0] BEAT_ONE = 5'd1;
  localparam [1:0] BURST_ONE = 2'd1;

  localparam CTXS = `LMF_CTXS;

  reg [IDS-1:0] busy_reg;
  reg [IDS-1:0] kind_reg;
  reg [IDS-1:0] err_reg;
  reg [IDS-1:0] burst_err_reg;  // error seen in the current burst of a split chunk
  reg [IDS-1:0] owned_reg;
  reg [IDS-1:0] dead_reg;
  reg [IDS-1:0] dead_next;
  reg [`LMF_CTX_W-1:0] ctx_reg[0:IDS-1];
  reg [CTXS-1:0] ctx_vector;
  reg [TARGET_W-1:0] target_reg[0:IDS-1];
  reg [1:0] op_reg[0:IDS-1];
  reg [4:0] beats_reg[0:IDS-1];
  reg [4:0] beat_reg[0:IDS-1];
  reg [1:0] bursts_reg[0:IDS-1];

  reg [ID_W-1:0] lowest;
  wire r_end;
  wire b_end;

  integer id;
  integer ctx;

  always @* begin
    lowest = {ID_W{1'b0}};
    for (id = IDS - 1; id >= 0; id = id - 1) begin
      if (!busy_reg[id]) lowest = id[ID_W-1:0];
    end
  end

  // DEAD BURSTS
  // A burst whose operation is killed is marked dead within a cycle of the kill, while the
  // operation still holds its entry, and stays dead until it drains. From then on it answers only
  // to this table, so an operation that reuses the entry never sees its beats or responses. An
  // unowned burst is marked dead in the same way when unowned_drop names its target group, so
  // the buffer behind that group can be given out again before the burst drains.
  always @* begin
    for (id = 0; id < IDS; id = id + 1) begin
      dead_next[id] = busy_reg[id] && (dead_reg[id] || (owned_reg[id] ? op_killed[op_reg[id]]
          : unowned_drop[target_reg[id][TARGET_W-1]]));
    end
    if (alloc_valid)
      dead_next[lowest] = alloc_owned ? op_killed[alloc_op] : unowned_drop[alloc_target[TARGET_W-1]];

    ctx_vector = {CTXS{1'b0}};
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin
      for (id = 0; id < IDS; id = id + 1) begin
        if (busy_reg[id] && owned_reg[id] && (ctx_reg[id] == ctx[`LMF_CTX_W-1:0])) begin
          ctx_vector[ctx] = 1'b1;
        end
      end
    end
  end

  assign r_end = (beat_reg[r_id] + BEAT_ONE == beats_reg[r_id]);
  assign b_end = (bursts_reg[b_id] == BURST_ONE);

  // ENTRY STATE
  // An entry freed by its last beat or response is given out again from the next cycle on.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= {IDS{1'b0}};
      err_reg       <= {IDS{1'b0}};
      burst_err_reg <= {IDS{1'b0}};
      owned_reg     <= {IDS{1'b0}};
      dead_reg      <= {IDS{1'b0}};
    end else begin
      dead_reg <= dead_next;
      if (r_valid) begin
        beat_reg[r_id] <= beat_reg[r_id] + BEAT_ONE;
        if (r_err) err_reg[r_id] <= 1'b1;
        burst_err_reg[r_id] <= !r_last && (burst_err_reg[r_id] || r_err);
        if (r_end) busy_reg[r_id] <= 1'b0;
      end
      if (b_valid) begin
        bursts_reg[b_id] <= bursts_reg[b_id] - BURST_ONE;
        if (b_err) err_reg[b_id] <= 1'b1;
        if (b_end) busy_reg[b_id] <= 1'b0;
      end
      if (alloc_valid) begin
        busy_reg[lowest]   <= 1'b1;
        err_reg[lowest]    <= 1'b0;
        burst_err_reg[lowest] <= 1'b0;
        owned_reg[lowest]  <= alloc_owned;
        beat_reg[lowest]   <= 5'd0;
        bursts_reg[lowest] <= alloc_bursts;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      kind_reg[lowest]   <= alloc_kind;
      target_reg[lowest] <= alloc_target;
      op_reg[lowest]     <= alloc_op;
      ctx_reg[lowest]    <= alloc_ctx;
      beats_reg[lowest]  <= alloc_beats;
    end
  end

  assign free_any       = !(&busy_reg);
  assign free_id        = lowest;
  assign r_kind         = kind_reg[r_id];
  assign r_target       = target_reg[r_id];
  assign r_op           = op_reg[r_id];
  assign r_beat         = beat_reg[r_id];
  assign r_done         = r_valid && r_end;
  assign r_failed       = err_reg[r_id] || r_err;
  assign r_burst_failed = burst_err_reg[r_id] || r_err;
  assign r_dead         = dead_reg[r_id];
  assign b_op           = op_reg[b_id];
  assign b_done         = b_valid && b_end;
  assign b_failed       = err_reg[b_id] || b_err;
  assign b_dead         = dead_reg[b_id];
  assign dead           = dead_reg;
  assign ctx_bursts     = ctx_vector;
  assign busy           = |busy_reg;

endmodule
