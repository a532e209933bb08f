// Serves descriptor fetches, parameter fetches and completion records on per-context ring IDs.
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
    input  wire [       `LMF_CTX_W:0] r_id,        // kind bit and context
    input  wire [`LMF_AXI_DATA_W-1:0] r_data,
    input  wire                       r_last,
    input  wire                       r_err,
    input  wire                       b_valid,
    input  wire [     `LMF_CTX_W-1:0] b_ctx,
    input  wire                       b_err,
    // kill and idle
    input  wire [     `LMF_CTX_W-1:0] kill_ctx,
    output wire                       kill_busy,
    output wire [      `LMF_CTXS-1:0] ctx_busy,
    output wire                       idle
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam READ_IDS = 2 * CTXS;
  localparam [`LMF_AXI_ID_W-1:0] ID_BASE = `LMF_RING_ID_BASE;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam [4:0] BEATS_ONE = 5'd1;
  localparam [READ_IDS-1:0] READ_ONE = 1;
  localparam [CTXS-1:0] CTX_ONE = 1;

  // pending request
  reg                           pend_valid_reg;
  reg                           pend_write_reg;
  reg     [          CTX_W-1:0] pend_ctx_reg;
  reg                           pend_param_reg;
  reg     [    `LMF_ADDR_W-1:0] pend_addr_reg;
  reg     [                4:0] pend_beats_reg;
  reg     [`LMF_AXI_DATA_W-1:0] pend_wdata_reg;

  // ring IDs
  reg     [       READ_IDS-1:0] read_busy_reg;     // read ID 32 + 16 kind + context in flight
  reg     [           CTXS-1:0] write_busy_reg;    // record until its response has been passed on
  reg     [           CTXS-1:0] answer_reg;        // record response waiting for the port
  reg     [           CTXS-1:0] answer_err_reg;

  // response output
  reg                           rsp_valid_reg;
  reg     [          CTX_W-1:0] rsp_ctx_reg;
  reg     [                1:0] rsp_kind_reg;
  reg     [`LMF_AXI_DATA_W-1:0] rsp_data_reg;
  reg                           rsp_last_reg;
  reg                           rsp_err_reg;

  reg     [          CTX_W-1:0] answer_ctx;
  reg     [           CTXS-1:0] ctx_vector;
  wire                          accept;
  wire                          ar_fire;
  wire                          aw_fire;
  wire                          answer_valid;
  wire                          answer_pop;
  wire    [       READ_IDS-1:0] read_set;
  wire    [       READ_IDS-1:0] read_clear;
  wire    [           CTXS-1:0] write_set;
  wire    [           CTXS-1:0] answer_set;
  wire    [           CTXS-1:0] answer_clear;

  integer                       ctx;

  // Responses of several contexts can wait together, and the lowest context goes first.
  always @* begin
    answer_ctx = {CTX_W{1'b0}};
    for (ctx = CTXS - 1; ctx >= 0; ctx = ctx - 1) begin
      if (answer_reg[ctx]) answer_ctx = ctx[CTX_W-1:0];
    end

    // A busy ID keeps its context here until the response has left the port.
    ctx_vector = write_busy_reg | read_busy_reg[CTXS-1:0] | read_busy_reg[READ_IDS-1:CTXS];
    if (rsp_valid_reg) ctx_vector = ctx_vector | (CTX_ONE << rsp_ctx_reg);
  end

  assign ring_req_ready = rst_n && !pend_valid_reg;
  assign accept = ring_req_valid && ring_req_ready;
  assign ar_valid = pend_valid_reg && !pend_write_reg;
  assign aw_valid = pend_valid_reg && pend_write_reg && !record_busy;
  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;

  // REQUEST AND IDS
  // Every context has its own read ID per kind and its own write ID, and it never has two
  // requests of one kind outstanding, so no ID is shared and none is waited for.
  assign read_set = (accept && !ring_req_write) ? (READ_ONE << {ring_req_kind[0], ring_req_ctx}) :
      {READ_IDS{1'b0}};
  assign read_clear = (r_valid && r_last) ? (READ_ONE << r_id) : {READ_IDS{1'b0}};
  assign write_set = (accept && ring_req_write) ? (CTX_ONE << ring_req_ctx) : {CTXS{1'b0}};
  assign answer_set = b_valid ? (CTX_ONE << b_ctx) : {CTXS{1'b0}};
  assign answer_clear = answer_pop ? (CTX_ONE << answer_ctx) : {CTXS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
      read_busy_reg  <= {READ_IDS{1'b0}};
      write_busy_reg <= {CTXS{1'b0}};
      answer_reg     <= {CTXS{1'b0}};
    end else begin
      if (ar_fire || aw_fire) pend_valid_reg <= 1'b0;
      if (accept) pend_valid_reg <= 1'b1;
      read_busy_reg  <= (read_busy_reg & ~read_clear) | read_set;
      write_busy_reg <= (write_busy_reg & ~answer_clear) | write_set;
      answer_reg     <= (answer_reg & ~answer_clear) | answer_set;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      pend_write_reg <= ring_req_write;
      pend_ctx_reg   <= ring_req_ctx;
      pend_param_reg <= ring_req_kind[0] && !ring_req_write;
      pend_addr_reg  <= ring_req_addr;
      pend_beats_reg <= ring_req_beats;
      pend_wdata_reg <= ring_req_wdata;
    end
    if (b_valid) answer_err_reg[b_ctx] <= b_err;
  end

  // RESPONSE PORT
  // A read beat uses the port in the cycle after it is accepted, and a record response waits
  // while read beats use it.
  assign answer_valid = |answer_reg;
  assign answer_pop = answer_valid && !r_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= r_valid || answer_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      rsp_ctx_reg  <= r_id[CTX_W-1:0];
      rsp_kind_reg <= {1'b0, r_id[CTX_W]};
      rsp_data_reg <= r_data;
      rsp_last_reg <= r_last;
      rsp_err_reg  <= r_err;
    end else if (answer_valid) begin
      rsp_ctx_reg  <= answer_ctx;
      rsp_kind_reg <= KIND_RECORD;
      rsp_data_reg <= {`LMF_AXI_DATA_W{1'b0}};
      rsp_last_reg <= 1'b1;
      rsp_err_reg  <= answer_err_reg[answer_ctx];
    end
  end

  assign ring_rsp_valid = rsp_valid_reg;
  assign ring_rsp_ctx = rsp_ctx_reg;
  assign ring_rsp_kind = rsp_kind_reg;
  assign ring_rsp_data = rsp_data_reg;
  assign ring_rsp_last = rsp_last_reg;
  assign ring_rsp_err = rsp_err_reg;

  assign burst_id = ID_BASE + {{(`LMF_AXI_ID_W - CTX_W - 1) {1'b0}}, pend_param_reg, pend_ctx_reg};
  assign burst_addr = pend_addr_reg;
  assign burst_len = {3'b000, pend_beats_reg - BEATS_ONE};
  assign record_load = aw_fire;
  assign record_data = pend_wdata_reg;

  assign kill_busy = pend_valid_reg && (pend_ctx_reg == kill_ctx);
  assign ctx_busy = ctx_vector;
  assign idle = !pend_valid_reg && !(|read_busy_reg) && !(|write_busy_reg);

  // UNUSED
  // A write is always a record, so the upper kind bit is not needed.

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ring = ring_req_kind[1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
