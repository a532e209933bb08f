// Issue selection and the offer register of each port.
`include "lmf_defs.vh"

module lmf_sb_issue (
    input wire clk,
    input wire rst_n,

    input wire [                    `LMF_WINDOW-1:0] ready,
    input wire [                    `LMF_WINDOW-1:0] retry,      // ready entries that are reissues
    input wire [`LMF_WINDOW*(`LMF_UNIT_KINDS-1)-1:0] slot_port,
    input wire [          `LMF_WINDOW*`LMF_CTXS-1:0] slot_ctx,   // one-hot context per entry
    input wire [        `LMF_WINDOW*`LMF_WINDOW-1:0] older,
    input wire [         `LMF_WINDOW*`LMF_UOP_W-1:0] slot_uop,
    input wire [                    `LMF_WINDOW-1:0] killed,     // context under kill

    output reg  [`LMF_WINDOW-1:0] pick,      // entries leaving the wait or retry phase
    output reg  [`LMF_WINDOW-1:0] launch,    // entries taken by their unit
    output wire                   evt_retry,

    output wire [               `LMF_UNIT_KINDS-2:0] iss_valid,
    input  wire [               `LMF_UNIT_KINDS-2:0] iss_ready,
    output wire [(`LMF_UNIT_KINDS-1)*`LMF_UOP_W-1:0] iss_uop,
    output wire [(`LMF_UNIT_KINDS-1)*`LMF_TAG_W-1:0] iss_tag,
    output wire [               `LMF_UNIT_KINDS-2:0] iss_retry
);

  localparam SLOTS = `LMF_WINDOW;
  localparam CTXS = `LMF_CTXS;
  localparam PORTS = `LMF_UNIT_KINDS - 1;
  localparam TAG_W = `LMF_TAG_W;
  localparam UOP_W = `LMF_UOP_W;
  localparam ISSUE_MAX = 3;
  localparam [2:0] LAST_PORT = PORTS - 1;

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

  reg  [      PORTS-1:0] offer_valid_reg;
  reg  [PORTS*SLOTS-1:0] offer_slot_reg;
  reg  [      PORTS-1:0] offer_retry_reg;
  reg  [            2:0] start_reg;
  reg                    evt_retry_reg;

  wire [      PORTS-1:0] port_free;
  wire [      PORTS-1:0] withdraw;
  wire [      PORTS-1:0] want;
  wire [      PORTS-1:0] chosen_retry;
  wire [PORTS*SLOTS-1:0] choice;
  reg  [      PORTS-1:0] take;

  // PER PORT CHOICE
  genvar p;
  genvar i;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [SLOTS-1:0] request;
      wire [SLOTS-1:0] first;  // oldest request of its context
      wire [ CTXS-1:0] ctx_request;
      wire [ CTXS-1:0] ctx_grant;

      for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
        assign request[i] = ready[i] && slot_port[i*PORTS+p];
      end

      for (i = 0; i < SLOTS; i = i + 1) begin : g_first
        assign first[i] = request[i] && ~|(request & older[i*SLOTS+:SLOTS]);
      end

      for (i = 0; i < CTXS; i = i + 1) begin : g_ctx
        wire [SLOTS-1:0] members;
        genvar s;
        for (s = 0; s < SLOTS; s = s + 1) begin : g_member
          assign members[s] = slot_ctx[s*CTXS+i];
        end
        assign ctx_request[i] = |(first & members);
      end

      lmf_rr_arb #(
          .N(CTXS)
      ) u_ctx_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(ctx_request),
          .advance(take[p]),
          .grant  (ctx_grant)
      );

      for (i = 0; i < SLOTS; i = i + 1) begin : g_choice
        assign choice[p*SLOTS+i] = first[i] && |(ctx_grant & slot_ctx[i*CTXS+:CTXS]);
      end

      // An offer of a context under kill is withdrawn unless the unit takes it in this cycle,
      // because a unit held by other contexts' work would otherwise hold the kill for as long.
      assign withdraw[p] = offer_valid_reg[p] && !iss_ready[p] &&
          (|(offer_slot_reg[p*SLOTS+:SLOTS] & killed));
      assign port_free[p] = !offer_valid_reg[p] || iss_ready[p] || withdraw[p];
      assign want[p] = port_free[p] && (|request);
      assign chosen_retry[p] = |(choice[p*SLOTS+:SLOTS] & retry);
    end
  endgenerate

  // ISSUE LIMIT
  // Ports are served from a start position that moves on whenever the limit turns one away.
  // Reissues are rare, and only one is ready at a time, so no second limit is needed for them.
  integer step;
  integer taken;
  reg [2:0] port_index;
  always @* begin
    take = {PORTS{1'b0}};
    taken = 0;
    port_index = start_reg;
    for (step = 0; step < PORTS; step = step + 1) begin
      if (want[port_index] && (taken < ISSUE_MAX)) begin
        take[port_index] = 1'b1;
        taken = taken + 1;
      end
      port_index = (port_index == LAST_PORT) ? 3'd0 : port_index + 3'd1;
    end
  end

  integer port;
  always @* begin
    pick   = {SLOTS{1'b0}};
    launch = {SLOTS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (take[port]) pick = pick | choice[port*SLOTS+:SLOTS];
      if (offer_valid_reg[port] && iss_ready[port]) begin
        launch = launch | offer_slot_reg[port*SLOTS+:SLOTS];
      end
    end
  end

  // OFFER REGISTERS
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= {PORTS{1'b0}};
      offer_slot_reg  <= {(PORTS * SLOTS) {1'b0}};
      offer_retry_reg <= {PORTS{1'b0}};
      start_reg       <= 3'd0;
      evt_retry_reg   <= 1'b0;
    end else begin
      for (q = 0; q < PORTS; q = q + 1) begin
        if (take[q]) begin
          offer_valid_reg[q]             <= 1'b1;
          offer_slot_reg[q*SLOTS+:SLOTS] <= choice[q*SLOTS+:SLOTS];
          offer_retry_reg[q]             <= chosen_retry[q];
        end else if (iss_ready[q] || withdraw[q]) begin
          offer_valid_reg[q] <= 1'b0;
        end
      end
      if ((want & ~take) != {PORTS{1'b0}}) begin
        start_reg <= (start_reg == LAST_PORT) ? 3'd0 : start_reg + 3'd1;
      end
      evt_retry_reg <= |(take & chosen_retry);
    end
  end

  // PORTS
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_out
      reg [UOP_W-1:0] selected;
      integer e;
      always @* begin
        selected = {UOP_W{1'b0}};
        for (e = 0; e < SLOTS; e = e + 1) begin
          if (offer_slot_reg[p*SLOTS+e]) selected = selected | slot_uop[e*UOP_W+:UOP_W];
        end
      end
      assign iss_uop[p*UOP_W+:UOP_W] = selected;
      assign iss_tag[p*TAG_W+:TAG_W] = encode(offer_slot_reg[p*SLOTS+:SLOTS]);
    end
  endgenerate

  assign iss_valid = offer_valid_reg;
  assign iss_retry = offer_retry_reg;
  assign evt_retry = evt_retry_reg;

endmodule
