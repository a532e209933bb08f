// Translation of operand limbs into the permutation unit's double-buffered page tables.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_xlt #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation
    input wire                  op_accept,
    input wire                  op_stop,
    input wire [`LMF_TAG_W-1:0] op_tag,
    input wire [`LMF_CNT_W-1:0] op_cnt,
    input wire [           3:0] op_rows_log,
    input wire                  op_extract,

    // table reuse
    input wire [`LMF_CNT_W:0] gen_limb,
    input wire [         1:0] users_zero,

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

    // tables
    output wire [                                         1:0] buf_ready,
    output wire [                            2*`LMF_CNT_W-1:0] buf_limb,
    input  wire                                                src_buf,
    input  wire [                 `LMF_PERM_PIDX_W(LANES)-1:0] src_idx,
    output wire [                             `LMF_PAGE_W-1:0] src_page,
    output wire [2*`LMF_PERM_PAGES_MAX(LANES)*`LMF_PAGE_W-1:0] dst_table,

    // status
    output wire xlt_err,
    output wire busy
);

  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam PAGES_MAX = 1 << PIDX_W;  // pages of the largest limb
  localparam PAGE_W = `LMF_PAGE_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam BLOCK_W = `LMF_BLOCK_IDX_W;
  localparam BLOCK_PAGES = `LMF_BLOCK_PAGES;
  localparam OPEN_MAX = 8;  // translation requests in flight
  localparam OPEN_W = $clog2(OPEN_MAX + 1);
  localparam TABLE_BLOCK_W = PIDX_W - 3;  // block index bits within a table
  localparam STEER_W = 2 + TABLE_BLOCK_W;
  localparam [BLOCK_W-1:0] BLOCK_ONE = 1;
  localparam [3:0] BLOCK_ROWS_LOG = 5;  // 8 pages of 4 rows

  reg                              active_reg;
  reg     [               CNT_W:0] limb_reg;
  reg                              limb_open_reg;
  reg                              dst_phase_reg;
  reg     [           BLOCK_W-1:0] block_reg;

  // REQUEST REGISTER
  reg                              req_valid_reg;
  reg                              req_dst_reg;
  reg                              req_buf_reg;
  reg     [             CNT_W-1:0] req_limb_reg;
  reg     [           BLOCK_W-1:0] req_block_reg;

  // BUFFERS
  reg     [             CNT_W-1:0] buf_limb_reg       [0:1];
  reg     [                   1:0] issued_all_reg;
  reg     [            OPEN_W-1:0] pend_reg           [0:1];
  reg                              err_reg;

  // TABLES (buffer, page)
  reg     [2*PAGES_MAX*PAGE_W-1:0] src_table_reg;
  reg     [2*PAGES_MAX*PAGE_W-1:0] dst_table_reg;

  wire    [           BLOCK_W-1:0] last_block;
  wire                             limb_allowed;
  wire                             limb_start;
  wire                             req_free;
  wire                             load;
  wire                             load_last;
  wire                             accept;
  wire                             steer_valid;
  wire    [           STEER_W-1:0] steer_data;
  wire    [            OPEN_W-1:0] steer_count;
  wire                             steer_unused_ready;
  wire                             steer_dst;
  wire                             steer_buf;
  wire    [     TABLE_BLOCK_W-1:0] steer_block;
  wire    [               CNT_W:0] limb_prev;

  integer                          buffer;
  integer                          page;

  // LIMB ORDER
  // The sequencer goes inactive after its last limb or a stop, so it opens nothing while the
  // next operation fetches its exponent. A buffer is refilled for limb i only after the read sequencer has left limb i - 2 and every
  // row of that limb has passed its page lookups.
  assign last_block = (op_rows_log > BLOCK_ROWS_LOG)
      ? ((BLOCK_ONE << (op_rows_log - BLOCK_ROWS_LOG)) - BLOCK_ONE) : {BLOCK_W{1'b0}};
  assign limb_prev = limb_reg - 1'b1;
  assign limb_allowed = (limb_reg < 2) || ((gen_limb >= limb_prev) && users_zero[limb_reg[0]]);
  assign limb_start = active_reg && !op_stop && !limb_open_reg
      && (limb_reg <= {1'b0, op_cnt}) && limb_allowed;

  // REQUESTS
  assign req_free = !req_valid_reg || xlt_req_ready;
  assign load = limb_open_reg && !op_stop && req_free
      && ({1'b0, steer_count} + {{OPEN_W{1'b0}}, req_valid_reg} < OPEN_MAX);
  assign load_last = load && dst_phase_reg && (block_reg == last_block);
  assign accept = req_valid_reg && xlt_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      limb_reg <= {(CNT_W + 1) {1'b0}};
      limb_open_reg <= 1'b0;
      dst_phase_reg <= 1'b0;
      block_reg <= {BLOCK_W{1'b0}};
      req_valid_reg <= 1'b0;
    end else begin
      if (op_accept) begin
        active_reg <= 1'b1;
        limb_reg <= {(CNT_W + 1) {1'b0}};
        limb_open_reg <= 1'b0;
      end else if (limb_start) begin
        limb_open_reg <= 1'b1;
        dst_phase_reg <= op_extract && (limb_reg != {(CNT_W + 1) {1'b0}});
        block_reg <= {BLOCK_W{1'b0}};
      end else if (load) begin
        if (block_reg != last_block) begin
          block_reg <= block_reg + BLOCK_ONE;
        end else if (!dst_phase_reg) begin
          dst_phase_reg <= 1'b1;
          block_reg <= {BLOCK_W{1'b0}};
        end else begin
          limb_open_reg <= 1'b0;
          limb_reg <= limb_reg + 1'b1;
          if (limb_reg == {1'b0, op_cnt}) active_reg <= 1'b0;
        end
      end else if (op_stop) begin
        active_reg <= 1'b0;
        limb_open_reg <= 1'b0;
      end

      if (load) req_valid_reg <= 1'b1;
      else if (xlt_req_ready) req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      req_dst_reg   <= dst_phase_reg;
      req_buf_reg   <= limb_reg[0];
      req_limb_reg  <= limb_reg[CNT_W-1:0];
      req_block_reg <= block_reg;
    end
  end

  // BUFFER STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_all_reg <= 2'b00;
      pend_reg[0] <= {OPEN_W{1'b0}};
      pend_reg[1] <= {OPEN_W{1'b0}};
      err_reg <= 1'b0;
    end else begin
      err_reg <= xlt_rsp_valid && xlt_rsp_err;
      if (op_accept) issued_all_reg <= 2'b00;
      else if (limb_start) issued_all_reg[limb_reg[0]] <= 1'b0;
      else if (load_last) issued_all_reg[limb_reg[0]] <= 1'b1;
      for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
        pend_reg[buffer] <= pend_reg[buffer]
            + ((load && limb_reg[0] == buffer[0]) ? {{(OPEN_W - 1) {1'b0}}, 1'b1} : {OPEN_W{1'b0}})
            - ((xlt_rsp_valid && steer_buf == buffer[0]) ? {{(OPEN_W - 1) {1'b0}}, 1'b1}
                                                         : {OPEN_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (limb_start) buf_limb_reg[limb_reg[0]] <= limb_reg[CNT_W-1:0];
  end

  // RESPONSE STEERING
  lmf_fifo #(
      .WIDTH(STEER_W),
      .DEPTH(OPEN_MAX)
  ) u_steer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(steer_unused_ready),
      .s_data ({req_dst_reg, req_buf_reg, req_block_reg[TABLE_BLOCK_W-1:0]}),
      .m_valid(steer_valid),
      .m_ready(xlt_rsp_valid),
      .m_data (steer_data),
      .count  (steer_count)
  );

  assign steer_dst   = steer_data[STEER_W-1];
  assign steer_buf   = steer_data[STEER_W-2];
  assign steer_block = steer_data[TABLE_BLOCK_W-1:0];

  // TABLE WRITES
  always @(posedge clk) begin
    if (xlt_rsp_valid) begin
      for (page = 0; page < BLOCK_PAGES; page = page + 1) begin
        if (steer_dst) begin
          dst_table_reg[{steer_buf, steer_block, page[2:0]}*PAGE_W+:PAGE_W] <=
              xlt_rsp_pages[page*PAGE_W+:PAGE_W];
        end else begin
          src_table_reg[{steer_buf, steer_block, page[2:0]}*PAGE_W+:PAGE_W] <=
              xlt_rsp_pages[page*PAGE_W+:PAGE_W];
        end
      end
    end
  end

  // OUTPUTS
  assign xlt_req_valid = req_valid_reg;
  assign xlt_req_tag = op_tag;
  assign xlt_req_opnd = req_dst_reg ? `LMF_OPND_DST : `LMF_OPND_SRC0;
  assign xlt_req_limb = req_limb_reg;
  assign xlt_req_block = req_block_reg;

  assign buf_ready[0] = issued_all_reg[0] && (pend_reg[0] == {OPEN_W{1'b0}});
  assign buf_ready[1] = issued_all_reg[1] && (pend_reg[1] == {OPEN_W{1'b0}});
  assign buf_limb = {buf_limb_reg[1], buf_limb_reg[0]};
  assign src_page = src_table_reg[{src_buf, src_idx}*PAGE_W+:PAGE_W];
  assign dst_table = dst_table_reg;
  assign xlt_err = err_reg;
  assign busy = req_valid_reg || steer_valid;

endmodule
