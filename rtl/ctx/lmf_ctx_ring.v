// Ring port of the context manager: request arbitration and registered responses.
`include "lmf_defs.vh"

module lmf_ctx_ring (
    input wire clk,
    input wire rst_n,

    // descriptor fetches
    input  wire                  fsrc_valid,
    output wire                  fsrc_ready,
    input  wire [`LMF_CTX_W-1:0] fsrc_ctx,
    input  wire [          41:0] fsrc_base,
    input  wire [          15:0] fsrc_offset,
    input  wire [           4:0] fsrc_beats,

    // parameter block fetches
    input  wire                  psrc_valid,
    output wire                  psrc_ready,
    input  wire [`LMF_CTX_W-1:0] psrc_ctx,
    input  wire [          41:0] psrc_base,
    input  wire [          15:0] psrc_offset,
    input  wire [           4:0] psrc_beats,

    // completion records
    input  wire                   rsrc_valid,
    output wire                   rsrc_ready,
    input  wire [ `LMF_CTX_W-1:0] rsrc_ctx,
    input  wire [           41:0] rsrc_base,
    input  wire [           15:0] rsrc_offset,
    input  wire [`LMF_DESC_W-1:0] rsrc_data,

    // ring port
    output wire                   ring_req_valid,
    input  wire                   ring_req_ready,
    output wire                   ring_req_write,
    output wire [ `LMF_CTX_W-1:0] ring_req_ctx,
    output wire [            1:0] ring_req_kind,
    output wire [`LMF_ADDR_W-1:0] ring_req_addr,
    output wire [            4:0] ring_req_beats,
    output wire [`LMF_DESC_W-1:0] ring_req_wdata,

    input wire                   ring_rsp_valid,
    input wire [ `LMF_CTX_W-1:0] ring_rsp_ctx,
    input wire [            1:0] ring_rsp_kind,
    input wire [`LMF_DESC_W-1:0] ring_rsp_data,
    input wire                   ring_rsp_last,
    input wire                   ring_rsp_err,

    // registered responses
    output wire                   rsp_valid,
    output wire [ `LMF_CTX_W-1:0] rsp_ctx,
    output wire [            1:0] rsp_kind,
    output wire [`LMF_DESC_W-1:0] rsp_data,
    output wire                   rsp_last,
    output wire                   rsp_err,

    output wire ring_idle
);

  localparam CTX_W = `LMF_CTX_W;
  localparam ADDR_W = `LMF_ADDR_W;
  localparam DESC_W = `LMF_DESC_W;
  localparam LINE_W = 42;
  localparam LINE_LSB = 6;
  localparam [1:0] KIND_DESC = 2'd0;
  localparam [1:0] KIND_PARAM = 2'd1;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam [4:0] RECORD_BEATS = 5'd1;

  // REQUEST
  // Records go first because a waiting record holds a context's next job, then parameter blocks,
  // then descriptor fetches.
  reg               req_valid_reg;
  reg               req_write_reg;
  reg  [ CTX_W-1:0] req_ctx_reg;
  reg  [       1:0] req_kind_reg;
  reg  [ADDR_W-1:0] req_addr_reg;
  reg  [       4:0] req_beats_reg;
  reg  [DESC_W-1:0] req_wdata_reg;

  wire              load;
  wire              take_record;
  wire              take_param;
  wire              take_desc;
  reg  [LINE_W-1:0] line_base;
  reg  [      15:0] line_offset;
  wire [LINE_W-1:0] line_addr;

  assign load = !req_valid_reg || ring_req_ready;
  assign take_record = load && rsrc_valid;
  assign take_param = load && !rsrc_valid && psrc_valid;
  assign take_desc = load && !rsrc_valid && !psrc_valid && fsrc_valid;

  always @* begin
    if (rsrc_valid) begin
      line_base   = rsrc_base;
      line_offset = rsrc_offset;
    end else if (psrc_valid) begin
      line_base   = psrc_base;
      line_offset = psrc_offset;
    end else begin
      line_base   = fsrc_base;
      line_offset = fsrc_offset;
    end
  end

  assign line_addr = line_base + {{(LINE_W - 16) {1'b0}}, line_offset};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_write_reg <= 1'b0;
      req_ctx_reg   <= {CTX_W{1'b0}};
      req_kind_reg  <= KIND_DESC;
      req_addr_reg  <= {ADDR_W{1'b0}};
      req_beats_reg <= 5'd0;
      req_wdata_reg <= {DESC_W{1'b0}};
    end else if (load) begin
      req_valid_reg <= rsrc_valid || psrc_valid || fsrc_valid;
      req_addr_reg  <= {line_addr, {LINE_LSB{1'b0}}};
      if (rsrc_valid) begin
        req_write_reg <= 1'b1;
        req_ctx_reg   <= rsrc_ctx;
        req_kind_reg  <= KIND_RECORD;
        req_beats_reg <= RECORD_BEATS;
        req_wdata_reg <= rsrc_data;
      end else if (psrc_valid) begin
        req_write_reg <= 1'b0;
        req_ctx_reg   <= psrc_ctx;
        req_kind_reg  <= KIND_PARAM;
        req_beats_reg <= psrc_beats;
      end else begin
        req_write_reg <= 1'b0;
        req_ctx_reg   <= fsrc_ctx;
        req_kind_reg  <= KIND_DESC;
        req_beats_reg <= fsrc_beats;
      end
    end
  end

  assign fsrc_ready = take_desc;
  assign psrc_ready = take_param;
  assign rsrc_ready = take_record;

  assign ring_req_valid = req_valid_reg;
  assign ring_req_write = req_write_reg;
  assign ring_req_ctx = req_ctx_reg;
  assign ring_req_kind = req_kind_reg;
  assign ring_req_addr = req_addr_reg;
  assign ring_req_beats = req_beats_reg;
  assign ring_req_wdata = req_wdata_reg;
  assign ring_idle = !req_valid_reg && !rsrc_valid && !psrc_valid && !fsrc_valid;

  // RESPONSE
  reg              rsp_valid_reg;
  reg [ CTX_W-1:0] rsp_ctx_reg;
  reg [       1:0] rsp_kind_reg;
  reg [DESC_W-1:0] rsp_data_reg;
  reg              rsp_last_reg;
  reg              rsp_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_ctx_reg   <= {CTX_W{1'b0}};
      rsp_kind_reg  <= KIND_DESC;
      rsp_last_reg  <= 1'b0;
      rsp_err_reg   <= 1'b0;
    end else begin
      rsp_valid_reg <= ring_rsp_valid;
      rsp_ctx_reg   <= ring_rsp_ctx;
      rsp_kind_reg  <= ring_rsp_kind;
      rsp_last_reg  <= ring_rsp_last;
      rsp_err_reg   <= ring_rsp_err;
    end
  end

  always @(posedge clk) begin
    if (ring_rsp_valid) begin
      rsp_data_reg <= ring_rsp_data;
    end
  end

  assign rsp_valid = rsp_valid_reg;
  assign rsp_ctx   = rsp_ctx_reg;
  assign rsp_kind  = rsp_kind_reg;
  assign rsp_data  = rsp_data_reg;
  assign rsp_last  = rsp_last_reg;
  assign rsp_err   = rsp_err_reg;

endmodule
