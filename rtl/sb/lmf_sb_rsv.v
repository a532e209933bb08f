// Page reservation requests, granted per context in program order, and the quota fault rule.
`include "lmf_defs.vh"

module lmf_sb_rsv (
    input wire clk,
    input wire rst_n,

    input wire [            `LMF_WINDOW-1:0] need_rsv,
    input wire [            `LMF_WINDOW-1:0] can_ask,
    input wire [`LMF_WINDOW*`LMF_WINDOW-1:0] older,
    input wire [            `LMF_WINDOW-1:0] oldest,
    input wire [            `LMF_WINDOW-1:0] retire_seen,
    input wire [            `LMF_WINDOW-1:0] ctx_retire,
    input wire [            `LMF_WINDOW-1:0] blocked,

    output wire [`LMF_WINDOW-1:0] ask,
    output wire [`LMF_WINDOW-1:0] answer,
    output wire                   quota_valid,
    output wire [ `LMF_TAG_W-1:0] quota_tag,

    output wire                  rsv_req_valid,
    input  wire                  rsv_req_ready,
    output wire [`LMF_TAG_W-1:0] rsv_req_tag,
    input  wire                  rsv_rsp_valid,
    input  wire                  rsv_rsp_fit,
    input  wire                  rsv_rsp_final
);

  localparam SLOTS = `LMF_WINDOW;
  localparam TAG_W = `LMF_TAG_W;
  localparam OPEN_MAX = `LMF_CTXS;  // one open request per context

  function [TAG_W-1:0] encode;
    input [SLOTS-1:0] one_hot;
    integer i;
    begin
      encode = {TAG_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (one_hot[i]) encode = encode | i[TAG_W-1:0];
      end
    end
  endfunction

  reg              request_valid_reg;
  reg  [TAG_W-1:0] request_tag_reg;
  wire [SLOTS-1:0] head;
  wire [SLOTS-1:0] grant;
  wire             request_free;
  wire             sent;
  wire             open_room;
  wire             open_valid;
  wire [TAG_W-1:0] open_tag;

  // PROGRAM ORDER
  // Only the oldest writer of a context still without pages may ask, so a younger writer never
  // takes pages that an older one is waiting for.
  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_head
      assign head[i] = need_rsv[i] && ~|(need_rsv & older[i*SLOTS+:SLOTS]);
    end
  endgenerate

  assign request_free = !request_valid_reg || (rsv_req_ready && open_room);

  lmf_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(head & can_ask),
      .advance(request_free),
      .grant  (grant)
  );

  assign ask  = request_free ? grant : {SLOTS{1'b0}};
  assign sent = request_valid_reg && open_room && rsv_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      request_tag_reg   <= {TAG_W{1'b0}};
    end else if (request_free) begin
      request_valid_reg <= |grant;
      request_tag_reg   <= encode(grant);
    end
  end

  // OPEN REQUESTS
  // Each context has at most one request open, so the FIFO never fills. Its ready is still
  // honoured, because it is low in the first cycle after reset.
  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed
  lmf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(OPEN_MAX)
  ) u_open (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sent),
      .s_ready(open_room),
      .s_data (request_tag_reg),
      .m_valid(open_valid),
      .m_ready(rsv_rsp_valid),
      .m_data (open_tag),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ANSWERS
  wire [SLOTS-1:0] answered;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_answer
      localparam [TAG_W-1:0] INDEX = i;
      assign answered[i] = rsv_rsp_valid && open_valid && (open_tag == INDEX);
    end
  endgenerate

  // A writer that does not fit faults its context only when nothing older of its context is left,
  // no retire of the context happened since it asked, and the memory manager marks the refusal
  // final, because a retire or release still in flight there may free pages the answer missed.
  assign answer = answered;
  assign quota_valid = rsv_rsp_valid && open_valid && !rsv_rsp_fit && rsv_rsp_final &&
      oldest[open_tag] && !retire_seen[open_tag] && !ctx_retire[open_tag] && !blocked[open_tag];
  assign quota_tag = open_tag;

  assign rsv_req_valid = request_valid_reg && open_room;
  assign rsv_req_tag = request_tag_reg;

endmodule
