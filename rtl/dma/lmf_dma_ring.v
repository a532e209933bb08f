// Serves descriptor fetches, parameter fetches and completion records on AXI IDs 32 to 35.
`include "lmf_defs.vh"

module lmf_dma_ring (
    input  wire                       clk,
    input  wire                       rst_n,
    // ring requests
    input  wire                       ring_req_valid,
    output wire                       ring_req_ready,
    input  wire                       ring_req_write,
    input  wire [     `LMF_CTX_W-1:0] ring_req_ctx,
    input  wire [                1:0] ring_req_kind,
    input  wire [    `LMF_ADDR_W-1:0] ring_req_addr,
    input  wire [                4:0] ring_req_beats,
    input  wire [`LMF_AXI_DATA_W-1:0] ring_req_wdata,
    output wire                       ring_rsp_valid,
    output wire [     `LMF_CTX_W-1:0] ring_rsp_ctx,
    output wire [                1:0] ring_rsp_kind,
    output wire [`LMF_AXI_DATA_W-1:0] ring_rsp_data,
    output wire                       ring_rsp_last,
    output wire                       ring_rsp_err,
    // bursts to the address channels
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire                       aw_valid,
    input  wire                       aw_ready,
    output wire [  `LMF_AXI_ID_W-1:0] burst_id,
    output wire [    `LMF_ADDR_W-1:0] burst_addr,
    output wire [ `LMF_AXI_LEN_W-1:0] burst_len,
    input  wire                       record_busy,
    output wire                       record_load,
    output wire [`LMF_AXI_DATA_W-1:0] record_data,
    // responses of ring IDs
    input  wire                       r_valid,
    input  wire [                1:0] r_slot,
    input  wire [`LMF_AXI_DATA_W-1:0] r_data,
    input  wire                       r_last,
    input  wire                       r_err,
    input  wire                       b_valid,
    input  wire [                1:0] b_slot,
    input  wire                       b_err,
    // kill and idle
    input  wire [     `LMF_CTX_W-1:0] kill_ctx,
    output wire                       kill_busy,
    output wire [      `LMF_CTXS-1:0] ctx_busy,
    output wire                       idle
);

  localparam SLOTS = `LMF_RING_SLOTS;
  localparam [`LMF_AXI_ID_W-1:0] ID_BASE = `LMF_RING_ID_BASE;
  localparam EVENT_W = 2 + 1;
  localparam [4:0] BEATS_ONE = 5'd1;

  // pending request
  reg                           pend_valid_reg;
  reg                           pend_write_reg;
  reg     [    `LMF_ADDR_W-1:0] pend_addr_reg;
  reg     [                4:0] pend_beats_reg;
  reg     [                1:0] pend_slot_reg;
  reg     [`LMF_AXI_DATA_W-1:0] pend_wdata_reg;

  // slots
  reg     [          SLOTS-1:0] busy_reg;
  reg     [     `LMF_CTX_W-1:0] ctx_reg            [0:SLOTS-1];
  reg     [                1:0] kind_reg           [0:SLOTS-1];

  // response output
  reg                           rsp_valid_reg;
  reg     [     `LMF_CTX_W-1:0] rsp_ctx_reg;
  reg     [                1:0] rsp_kind_reg;
  reg     [`LMF_AXI_DATA_W-1:0] rsp_data_reg;
  reg                           rsp_last_reg;
  reg                           rsp_err_reg;

  reg     [                1:0] free_slot;
  reg                           ctx_match;
  reg     [      `LMF_CTXS-1:0] ctx_vector;
  wire                          accept;
  wire                          ar_fire;
  wire                          aw_fire;
  wire                          event_valid;
  wire    [        EVENT_W-1:0] event_head;
  wire                          event_pop;
  wire    [                1:0] event_slot;
  wire    [                2:0] event_count;
  wire                          unused_event_ready;

  integer                       slot;
  integer                       ctx;

  always @* begin
    free_slot = 2'd0;
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!busy_reg[slot]) free_slot = slot[1:0];
    end
    ctx_match  = pend_valid_reg && (ctx_reg[pend_slot_reg] == kill_ctx);

    // A busy slot keeps its context here until the response has left the port.
    ctx_vector = {`LMF_CTXS{1'b0}};
    for (ctx = 0; ctx < `LMF_CTXS; ctx = ctx + 1) begin
      if (rsp_valid_reg && (rsp_ctx_reg == ctx[`LMF_CTX_W-1:0])) ctx_vector[ctx] = 1'b1;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (busy_reg[slot] && (ctx_reg[slot] == ctx[`LMF_CTX_W-1:0])) ctx_vector[ctx] = 1'b1;
      end
    end
  end

  assign ring_req_ready = rst_n && !pend_valid_reg && !(&busy_reg);
  assign accept = ring_req_valid && ring_req_ready;
  assign ar_valid = pend_valid_reg && !pend_write_reg;
  assign aw_valid = pend_valid_reg && pend_write_reg && !record_busy;
  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;

  // REQUEST AND SLOTS
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
      busy_reg       <= {SLOTS{1'b0}};
    end else begin
      if (ar_fire || aw_fire) pend_valid_reg <= 1'b0;
      if (accept) begin
        pend_valid_reg      <= 1'b1;
        busy_reg[free_slot] <= 1'b1;
      end
      if (r_valid && r_last) busy_reg[r_slot] <= 1'b0;
      if (event_valid && event_pop) busy_reg[event_slot] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      pend_write_reg      <= ring_req_write;
      pend_addr_reg       <= ring_req_addr;
      pend_beats_reg      <= ring_req_beats;
      pend_slot_reg       <= free_slot;
      pend_wdata_reg      <= ring_req_wdata;
      ctx_reg[free_slot]  <= ring_req_ctx;
      kind_reg[free_slot] <= ring_req_kind;
    end
  end

  // WRITE RESPONSES
  // A write response waits here while read beats use the response port. Its slot stays busy until
  // the response is passed on, so the queue never holds more than one entry per slot.
  lmf_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(SLOTS)
  ) u_events (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(b_valid),
      .s_ready(unused_event_ready),
      .s_data ({b_slot, b_err}),
      .m_valid(event_valid),
      .m_ready(event_pop),
      .m_data (event_head),
      .count  (event_count)
  );

  assign event_pop  = !r_valid;
  assign event_slot = event_head[2:1];

  // RESPONSE PORT
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= r_valid || event_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      rsp_ctx_reg  <= ctx_reg[r_slot];
      rsp_kind_reg <= kind_reg[r_slot];
      rsp_data_reg <= r_data;
      rsp_last_reg <= r_last;
      rsp_err_reg  <= r_err;
    end else if (event_valid) begin
      rsp_ctx_reg  <= ctx_reg[event_slot];
      rsp_kind_reg <= kind_reg[event_slot];
      rsp_data_reg <= {`LMF_AXI_DATA_W{1'b0}};
      rsp_last_reg <= 1'b1;
      rsp_err_reg  <= event_head[0];
    end
  end

  assign ring_rsp_valid = rsp_valid_reg;
  assign ring_rsp_ctx = rsp_ctx_reg;
  assign ring_rsp_kind = rsp_kind_reg;
  assign ring_rsp_data = rsp_data_reg;
  assign ring_rsp_last = rsp_last_reg;
  assign ring_rsp_err = rsp_err_reg;

  assign burst_id = ID_BASE + {{(`LMF_AXI_ID_W - 2) {1'b0}}, pend_slot_reg};
  assign burst_addr = pend_addr_reg;
  assign burst_len = {3'b000, pend_beats_reg - BEATS_ONE};
  assign record_load = aw_fire;
  assign record_data = pend_wdata_reg;

  assign kill_busy = ctx_match;
  assign ctx_busy = ctx_vector;
  assign idle = !pend_valid_reg && !(|busy_reg) && (event_count == 3'd0);

endmodule
