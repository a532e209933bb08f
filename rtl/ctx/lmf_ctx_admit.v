// Arrival-order admission queue across contexts, one waiting job per context.
`include "lmf_defs.vh"

module lmf_ctx_admit (
    input wire clk,
    input wire rst_n,

    input wire                  enq_valid,
    input wire [`LMF_CTX_W-1:0] enq_ctx,
    input wire [          11:0] enq_pages,
    input wire [ `LMF_CTXS-1:0] remove,
    input wire                  init_done,

    output wire                  adm_req_valid,
    input  wire                  adm_req_ready,
    output wire [`LMF_CTX_W-1:0] adm_req_ctx,
    output wire [          11:0] adm_req_pages,

    output wire                  grant_valid,
    output wire [`LMF_CTX_W-1:0] grant_ctx
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam PAGES_W = 12;
  localparam [CTXS-1:0] CTX_ONE_HOT = 1;

  // AGE MATRIX
  // Row c holds the contexts that joined before c and are still waiting, so the oldest waiting
  // context is the one whose row is empty.
  reg  [   CTXS-1:0] queued_reg;
  reg  [   CTXS-1:0] older_reg     [0:CTXS-1];
  reg  [PAGES_W-1:0] pages_reg     [0:CTXS-1];
  reg  [   CTXS-1:0] oldest;
  reg  [  CTX_W-1:0] oldest_ctx;

  reg                req_valid_reg;
  reg  [  CTX_W-1:0] req_ctx_reg;
  reg  [PAGES_W-1:0] req_pages_reg;

  wire               granted;
  wire               load;
  wire [   CTXS-1:0] enq_select;

  assign enq_select = enq_valid ? (CTX_ONE_HOT << enq_ctx) : {CTXS{1'b0}};

  integer c;

  always @* begin
    oldest_ctx = {CTX_W{1'b0}};
    for (c = 0; c < CTXS; c = c + 1) begin
      oldest[c] = queued_reg[c] && !(|(older_reg[c] & queued_reg));
      if (oldest[c]) oldest_ctx = c[CTX_W-1:0];
    end
  end

  assign granted = req_valid_reg && adm_req_ready;
  assign load = (!req_valid_reg || granted) && init_done && (|oldest);

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg    <= {CTXS{1'b0}};
      req_valid_reg <= 1'b0;
      req_ctx_reg   <= {CTX_W{1'b0}};
      req_pages_reg <= {PAGES_W{1'b0}};
      for (c = 0; c < CTXS; c = c + 1) begin
        older_reg[c] <= {CTXS{1'b0}};
        pages_reg[c] <= {PAGES_W{1'b0}};
      end
    end else begin
      // head of the queue
      if (load) begin
        req_valid_reg <= 1'b1;
        req_ctx_reg   <= oldest_ctx;
        req_pages_reg <= pages_reg[oldest_ctx];
      end else if (granted) begin
        req_valid_reg <= 1'b0;
      end

      // removal and arrival
      for (c = 0; c < CTXS; c = c + 1) begin
        if ((load && oldest[c]) || remove[c]) begin
          queued_reg[c] <= 1'b0;
        end
        if (enq_select[c]) begin
          queued_reg[c] <= 1'b1;
          older_reg[c]  <= queued_reg & ~(load ? oldest : {CTXS{1'b0}});
          pages_reg[c]  <= enq_pages;
        end else if (enq_valid) begin
          older_reg[c][enq_ctx] <= 1'b0;
        end
      end
    end
  end

  assign adm_req_valid = req_valid_reg;
  assign adm_req_ctx   = req_ctx_reg;
  assign adm_req_pages = req_pages_reg;
  assign grant_valid   = granted;
  assign grant_ctx     = req_ctx_reg;

endmodule
