// Asks for the page-list blocks of an operand run in order, a few blocks ahead.
`include "lmf_defs.vh"

module lmf_dma_xlt (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // walk control
    input  wire                                    start_valid,
    input  wire [                  `LMF_TAG_W-1:0] start_tag,
    input  wire [                 `LMF_OPND_W-1:0] start_opnd,
    input  wire [                  `LMF_CNT_W-1:0] start_cnt,
    input  wire [                             2:0] start_blocks_log,
    input  wire                                    flush,
    output wire                                    quiet,
    // translation port
    output wire                                    xlt_req_valid,
    input  wire                                    xlt_req_ready,
    output wire [                  `LMF_TAG_W-1:0] xlt_req_tag,
    output wire [                 `LMF_OPND_W-1:0] xlt_req_opnd,
    output wire [                  `LMF_CNT_W-1:0] xlt_req_limb,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    input  wire                                    xlt_rsp_valid,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    input  wire                                    xlt_rsp_err,
    // translated blocks, in walk order
    output wire                                    head_valid,
    output wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] head_pages,
    output wire                                    head_err,
    input  wire                                    head_pop
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam ENTRY_W = `LMF_BLOCK_PAGES * `LMF_PAGE_W + 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [`LMF_BLOCK_IDX_W-1:0] BLOCK_ONE = 1;
  localparam [`LMF_CNT_W-1:0] LIMB_ONE = 1;

  // walk
  reg                         active_reg;
  reg  [      `LMF_TAG_W-1:0] tag_reg;
  reg  [     `LMF_OPND_W-1:0] opnd_reg;
  reg  [      `LMF_CNT_W-1:0] cnt_reg;
  reg  [`LMF_BLOCK_IDX_W-1:0] last_block_reg;
  reg  [      `LMF_CNT_W-1:0] limb_reg;
  reg  [`LMF_BLOCK_IDX_W-1:0] block_reg;

  // request register
  reg                         req_valid_reg;
  reg                         req_keep_reg;  // cleared when the walk is flushed
  reg  [      `LMF_TAG_W-1:0] req_tag_reg;
  reg  [     `LMF_OPND_W-1:0] req_opnd_reg;
  reg  [      `LMF_CNT_W-1:0] req_limb_reg;
  reg  [`LMF_BLOCK_IDX_W-1:0] req_block_reg;

  // open requests, oldest in bit 0
  reg  [           DEPTH-1:0] open_keep_reg;
  reg  [         COUNT_W-1:0] open_count_reg;

  // translated blocks
  reg  [         ENTRY_W-1:0] entry_reg                                         [0:DEPTH-1];
  reg  [           PTR_W-1:0] write_ptr_reg;
  reg  [           PTR_W-1:0] read_ptr_reg;
  reg  [         COUNT_W-1:0] held_reg;

  wire                        req_fire;
  wire                        rsp_keep;
  wire                        push;
  wire                        pop;
  wire                        room;
  wire                        walk_last;
  reg  [           DEPTH-1:0] keep_next;
  reg  [         COUNT_W-1:0] open_next;

  assign req_fire = req_valid_reg && xlt_req_ready;
  assign rsp_keep = open_keep_reg[0];
  assign push = xlt_rsp_valid && rsp_keep && !flush;
  assign pop = head_pop && (held_reg != {COUNT_W{1'b0}});
  assign room = ({1'b0, open_count_reg} + {1'b0, held_reg} + {{COUNT_W{1'b0}}, req_valid_reg})
      < DEPTH;
  assign walk_last = (limb_reg == cnt_reg) && (block_reg == last_block_reg);

  // OPEN REQUEST QUEUE
  always @* begin
    keep_next = open_keep_reg;
    open_next = open_count_reg;
    if (xlt_rsp_valid) begin
      keep_next = {1'b0, keep_next[DEPTH-1:1]};
      open_next = open_next - COUNT_ONE;
    end
    if (req_fire) begin
      keep_next[open_next[PTR_W-1:0]] = req_keep_reg && !flush;
      open_next = open_next + COUNT_ONE;
    end
    if (flush) keep_next = {DEPTH{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_keep_reg  <= {DEPTH{1'b0}};
      open_count_reg <= {COUNT_W{1'b0}};
    end else begin
      open_keep_reg  <= keep_next;
      open_count_reg <= open_next;
    end
  end

  // WALK AND REQUESTS
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      req_valid_reg <= 1'b0;
      req_keep_reg  <= 1'b0;
      limb_reg      <= {`LMF_CNT_W{1'b0}};
      block_reg     <= {`LMF_BLOCK_IDX_W{1'b0}};
    end else begin
      if (req_fire) req_valid_reg <= 1'b0;
      if (flush) begin
        active_reg   <= 1'b0;
        req_keep_reg <= 1'b0;
      end
      if (start_valid) begin
        active_reg <= 1'b1;
        limb_reg   <= {`LMF_CNT_W{1'b0}};
        block_reg  <= {`LMF_BLOCK_IDX_W{1'b0}};
      end else if (active_reg && !flush && (!req_valid_reg || req_fire) && room) begin
        req_valid_reg <= 1'b1;
        req_keep_reg  <= 1'b1;
        req_tag_reg   <= tag_reg;
        req_opnd_reg  <= opnd_reg;
        req_limb_reg  <= limb_reg;
        req_block_reg <= block_reg;
        if (walk_last) begin
          active_reg <= 1'b0;
        end else if (block_reg == last_block_reg) begin
          block_reg <= {`LMF_BLOCK_IDX_W{1'b0}};
          limb_reg  <= limb_reg + LIMB_ONE;
        end else begin
          block_reg <= block_reg + BLOCK_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start_valid) begin
      tag_reg        <= start_tag;
      opnd_reg       <= start_opnd;
      cnt_reg        <= start_cnt;
      last_block_reg <= ~({`LMF_BLOCK_IDX_W{1'b1}} << start_blocks_log);
    end
  end

  // TRANSLATED BLOCKS
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      held_reg      <= {COUNT_W{1'b0}};
    end else begin
      if (push) write_ptr_reg <= write_ptr_reg + PTR_ONE;
      if (pop) read_ptr_reg <= read_ptr_reg + PTR_ONE;
      if (push && !pop) held_reg <= held_reg + COUNT_ONE;
      else if (pop && !push) held_reg <= held_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (push) entry_reg[write_ptr_reg] <= {xlt_rsp_err, xlt_rsp_pages};
  end

  assign quiet         = !req_valid_reg && (open_count_reg == {COUNT_W{1'b0}});
  assign xlt_req_valid = req_valid_reg;
  assign xlt_req_tag   = req_tag_reg;
  assign xlt_req_opnd  = req_opnd_reg;
  assign xlt_req_limb  = req_limb_reg;
  assign xlt_req_block = req_block_reg;
  assign head_valid    = (held_reg != {COUNT_W{1'b0}});
  assign head_pages    = entry_reg[read_ptr_reg][ENTRY_W-2:0];
  assign head_err      = entry_reg[read_ptr_reg][ENTRY_W-1];

endmodule
