// Walks the limbs of the oldest operation in 1 KB chunks and hands out row buffers.
`include "lmf_defs.vh"

module lmf_dma_plan #(
    parameter LANES = 256,
    parameter BUFFERS = 36,
    parameter BUFFER_W = 6,
    parameter CHUNK_PAGES = 1
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // operation in issue order
    input  wire                                    plan_valid,
    output wire                                    plan_ready,
    input  wire [                             1:0] plan_op,
    input  wire                                    plan_store,
    input  wire [                  `LMF_CNT_W-1:0] plan_cnt,
    input  wire [                 `LMF_LOGN_W-1:0] plan_logn,
    input  wire [                 `LMF_ADDR_W-1:0] plan_addr,
    input  wire [                 `LMF_WORD_W-1:0] plan_stride,
    input  wire [                  `LMF_TAG_W-1:0] plan_tag,
    input  wire [                             3:0] op_stop,
    output wire                                    issued_valid,
    output wire [                             1:0] issued_op,
    output wire [                             3:0] set_uncorr,
    // translation walk
    output wire                                    walk_start,
    output wire [                  `LMF_TAG_W-1:0] walk_tag,
    output wire [                 `LMF_OPND_W-1:0] walk_opnd,
    output wire [                  `LMF_CNT_W-1:0] walk_cnt,
    output wire [                             2:0] walk_blocks_log,
    output wire                                    walk_flush,
    input  wire                                    walk_quiet,
    input  wire                                    head_valid,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] head_pages,
    input  wire                                    head_err,
    output wire                                    head_pop,
    // chunks
    output wire                                    chunk_valid,
    input  wire                                    chunk_ready,
    output wire [                             1:0] chunk_op,
    output wire                                    chunk_store,
    output wire [                    BUFFER_W-1:0] chunk_buffer,
    output wire [     CHUNK_PAGES*`LMF_PAGE_W-1:0] chunk_pages,
    output wire [                 `LMF_BANK_W-1:0] chunk_bank,
    output wire [                 `LMF_ADDR_W-1:0] chunk_addr,
    output wire                                    chunk_split,
    output wire [                             4:0] chunk_first_beats,
    // row buffers
    input  wire [                     BUFFERS-1:0] buffer_free,
    output wire                                    idle
);

  localparam LOG_LANES = $clog2(LANES);
  localparam LOG_CHUNK_ROWS = 8 - LOG_LANES;  // 256 words per chunk
  localparam CHUNK_W = 8;  // chunk index within a limb, 256 at most
  localparam ROW_W = CHUNK_W + LOG_CHUNK_ROWS;
  localparam PAGE_IDX_W = ROW_W - 2;
  localparam CHUNK_BYTES = 1024;
  localparam [`LMF_LOGN_W-1:0] LOGN_CHUNK = 5'd8;  // log2 of the words in a chunk
  localparam integer LOGN_BLOCK = 5 + LOG_LANES;  // log2 of the words in a page-list block
  localparam [`LMF_ADDR_W-1:0] CHUNK_STEP = CHUNK_BYTES;
  localparam [CHUNK_W-1:0] CHUNK_ONE = 1;
  localparam [`LMF_CNT_W-1:0] LIMB_ONE = 1;
  localparam [4:0] FULL_BEATS = `LMF_BURST_BEATS;

  reg                                   active_reg;
  reg     [                        1:0] op_reg;
  reg                                   store_reg;
  reg     [             `LMF_CNT_W-1:0] cnt_reg;
  reg     [                CHUNK_W-1:0] last_chunk_reg;
  reg     [             `LMF_CNT_W-1:0] limb_reg;
  reg     [                CHUNK_W-1:0] chunk_reg;
  reg     [            `LMF_ADDR_W-1:0] limb_addr_reg;
  reg     [            `LMF_ADDR_W-1:0] chunk_addr_reg;
  reg     [            `LMF_WORD_W-1:0] stride_reg;
  reg     [                BUFFERS-1:0] free_reg;

  reg     [               BUFFER_W-1:0] free_buffer;
  reg     [CHUNK_PAGES*`LMF_PAGE_W-1:0] pages;
  reg     [            `LMF_LOGN_W-1:0] blocks_log;
  wire    [          ROW_W+CHUNK_W-1:0] chunk_wide;
  wire    [          ROW_W+CHUNK_W-1:0] next_wide;
  wire    [                  ROW_W-1:0] first_row;
  wire    [                  ROW_W-1:0] next_row;
  wire    [             PAGE_IDX_W-1:0] page_index;
  wire                                  stopped;
  wire                                  limb_end;
  wire                                  op_end;
  wire                                  fire;
  wire                                  start;
  wire                                  finish;

  integer                               buffer;
  integer                               page;

  // CHUNK GEOMETRY
  assign chunk_wide = {{ROW_W{1'b0}}, chunk_reg} << LOG_CHUNK_ROWS;
  assign next_wide = {{ROW_W{1'b0}}, chunk_reg + CHUNK_ONE} << LOG_CHUNK_ROWS;
  assign first_row = chunk_wide[ROW_W-1:0];
  assign next_row = next_wide[ROW_W-1:0];
  assign page_index = first_row[ROW_W-1:2];
  assign limb_end = (chunk_reg == last_chunk_reg);
  assign op_end = limb_end && (limb_reg == cnt_reg);
  assign stopped = op_stop[op_reg];

  always @* begin
    pages = {CHUNK_PAGES * `LMF_PAGE_W{1'b0}};
    for (page = 0; page < CHUNK_PAGES; page = page + 1) begin
      pages[page*`LMF_PAGE_W+:`LMF_PAGE_W] =
          head_pages[(page_index[2:0]+page[2:0])*`LMF_PAGE_W+:`LMF_PAGE_W];
    end

    free_buffer = {BUFFER_W{1'b0}};
    for (buffer = BUFFERS - 1; buffer >= 0; buffer = buffer - 1) begin
      if (free_reg[buffer]) free_buffer = buffer[BUFFER_W-1:0];
    end

    if (plan_logn > LOGN_BLOCK[`LMF_LOGN_W-1:0])
      blocks_log = plan_logn - LOGN_BLOCK[`LMF_LOGN_W-1:0];
    else blocks_log = {`LMF_LOGN_W{1'b0}};
  end

  assign chunk_valid = active_reg && !stopped && head_valid && !head_err && (|free_reg);
  assign fire = chunk_valid && chunk_ready;
  assign start = !active_reg && plan_valid;
  // A stopped operation ends only once its translation requests have drained, because its window
  // slot may be handed to a new operation as soon as it completes.
  assign finish = active_reg && ((stopped && walk_quiet) || (fire && op_end));

  // WALK STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      op_reg     <= 2'd0;
      limb_reg   <= {`LMF_CNT_W{1'b0}};
      chunk_reg  <= {CHUNK_W{1'b0}};
    end else begin
      if (start) begin
        active_reg <= 1'b1;
        op_reg     <= plan_op;
        limb_reg   <= {`LMF_CNT_W{1'b0}};
        chunk_reg  <= {CHUNK_W{1'b0}};
      end else if (finish) begin
        active_reg <= 1'b0;
      end else if (fire) begin
        if (limb_end) begin
          chunk_reg <= {CHUNK_W{1'b0}};
          limb_reg  <= limb_reg + LIMB_ONE;
        end else begin
          chunk_reg <= chunk_reg + CHUNK_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      store_reg      <= plan_store;
      cnt_reg        <= plan_cnt;
      last_chunk_reg <= ~({CHUNK_W{1'b1}} << (plan_logn - LOGN_CHUNK));
      limb_addr_reg  <= plan_addr;
      chunk_addr_reg <= plan_addr;
      stride_reg     <= plan_stride;
    end else if (fire) begin
      if (limb_end) begin
        limb_addr_reg  <= limb_addr_reg + {{(`LMF_ADDR_W - `LMF_WORD_W) {1'b0}}, stride_reg};
        chunk_addr_reg <= limb_addr_reg + {{(`LMF_ADDR_W - `LMF_WORD_W) {1'b0}}, stride_reg};
      end else begin
        chunk_addr_reg <= chunk_addr_reg + CHUNK_STEP;
      end
    end
  end

  // ROW BUFFERS
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {BUFFERS{1'b1}};
    end else begin
      free_reg <= free_reg | buffer_free;
      if (fire) free_reg[free_buffer] <= 1'b0;
    end
  end

  // OUTPUTS
  // A chunk that reaches a 4 KB boundary part way is sent as two bursts.
  assign chunk_op = op_reg;
  assign chunk_store = store_reg;
  assign chunk_buffer = free_buffer;
  assign chunk_pages = pages;
  assign chunk_bank = first_row[1:0];
  assign chunk_addr = chunk_addr_reg;
  assign chunk_split = (chunk_addr_reg[11:10] == 2'b11) && (chunk_addr_reg[9:6] != 4'd0);
  assign chunk_first_beats = chunk_split ? (FULL_BEATS - {1'b0, chunk_addr_reg[9:6]}) : FULL_BEATS;

  assign plan_ready = start;
  assign issued_valid = finish;
  assign issued_op = op_reg;
  assign set_uncorr = (active_reg && head_valid && head_err) ? (4'b0001 << op_reg) : 4'b0000;

  // An operation killed before the planner reached it may already have completed, and its window
  // tag may belong to a new operation, so it starts no translation walk.
  assign walk_start = start && !op_stop[plan_op];
  assign walk_tag = plan_tag;
  assign walk_opnd = plan_store ? `LMF_OPND_SRC0 : `LMF_OPND_DST;
  assign walk_cnt = plan_cnt;
  assign walk_blocks_log = blocks_log[2:0];
  assign walk_flush = active_reg && stopped;
  assign head_pop = fire && (op_end || limb_end || (next_row[4:0] == 5'd0));

  assign idle = !active_reg;

  // Only the low bits of the row and page positions select pages and block ends.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_positions = ^{blocks_log, chunk_wide, next_wide, next_row, page_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
