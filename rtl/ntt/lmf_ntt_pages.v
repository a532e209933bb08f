// Translation prefetch of the NTT read issuer, one step ahead of the reads.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_pages #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation and read position
    input wire                                start,
    input wire                                running,
    input wire                                stopping,
    input wire [              `LMF_CNT_W-1:0] cnt,
    input wire [              `LMF_TAG_W-1:0] tag,
    input wire [                         3:0] rows_log,
    input wire [         `LMF_NTT_PASS_W-1:0] last_pass,
    input wire [`LMF_NTT_PASS_W+`LMF_CNT_W:0] step,

    // translation
    output wire                                    xlt_req_valid,
    input  wire                                    xlt_req_ready,
    output wire [                  `LMF_TAG_W-1:0] xlt_req_tag,
    output wire [                 `LMF_OPND_W-1:0] xlt_req_opnd,
    output wire [                  `LMF_CNT_W-1:0] xlt_req_limb,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    input  wire                                    xlt_rsp_valid,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    input  wire                                    xlt_rsp_err,

    // page tables (operand, buffer, page)
    output wire [4*(16384/LANES)*`LMF_PAGE_W-1:0] page_table,
    output wire [                            1:0] table_ready,
    output wire [   `LMF_NTT_PASS_W+`LMF_CNT_W:0] table_step,
    output wire                                   table_steps_done,
    output wire                                   failed,
    output wire                                   quiet
);

  localparam PAGE_W = `LMF_PAGE_W;
  localparam PASS_W = `LMF_NTT_PASS_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam STEP_W = PASS_W + CNT_W + 1;
  localparam TABLE_PAGES = 16384 / LANES;  // pages of the largest limb
  localparam TABLE_W = $clog2(TABLE_PAGES);
  localparam TABLE_ENTRIES = 4 * TABLE_PAGES;
  localparam BLOCK_PAGES = `LMF_BLOCK_PAGES;
  localparam XLT_SLOTS = 16;
  localparam META_W = `LMF_BLOCK_IDX_W + 2;
  localparam XLT_COUNT_W = 9;

  reg [1:0] table_ready_reg;
  reg [XLT_COUNT_W-1:0] table_count_reg[0:1];
  reg [PASS_W-1:0] xpass_reg;
  reg [CNT_W-1:0] xlimb_reg;
  reg [STEP_W-1:0] xstep_reg;
  reg xwrite_reg;
  reg [`LMF_BLOCK_IDX_W-1:0] xblock_reg;
  reg xsteps_done_reg;
  reg failed_reg;
  reg xreq_valid_reg;
  reg [`LMF_OPND_W-1:0] xreq_opnd_reg;
  reg [CNT_W-1:0] xreq_limb_reg;
  reg [`LMF_BLOCK_IDX_W-1:0] xreq_block_reg;
  reg [META_W-1:0] xreq_meta_reg;
  reg [XLT_COUNT_W-1:0] xlt_open_reg;
  reg [META_W-1:0] xlt_meta_reg[0:XLT_SLOTS-1];
  reg [3:0] xlt_head_reg;
  reg [3:0] xlt_tail_reg;
  wire xlt_fire;
  wire xlt_can;
  wire rsp_good;
  wire [`LMF_OPND_W-1:0] xread_opnd;
  wire [`LMF_OPND_W-1:0] xwrite_opnd;
  wire xwrite_odd;
  wire [`LMF_BLOCK_IDX_W-1:0] block_last;
  wire [META_W-1:0] rsp_meta;
  wire [XLT_COUNT_W-1:0] table_full;
  genvar entry;

  // Step tables are double-buffered by step parity, and the prefetch runs one step ahead.
  // Pass k writes the destination when P-1-k is even, so the last pass lands there.
  assign xwrite_odd = last_pass[0] ^ xpass_reg[0];
  assign xread_opnd = (xpass_reg == {PASS_W{1'b0}}) ?
      `LMF_OPND_SRC0
      : (xwrite_odd ? `LMF_OPND_DST : `LMF_OPND_SCRATCH);
  assign xwrite_opnd = xwrite_odd ? `LMF_OPND_SCRATCH : `LMF_OPND_DST;
  assign block_last = (rows_log > 4'd5)
      ? ((7'd1 << (rows_log - 4'd5)) - 7'd1) : {`LMF_BLOCK_IDX_W{1'b0}};
  assign xlt_can = running && !xsteps_done_reg && !stopping && !failed_reg
      && (xstep_reg <= step + 1'b1)
      && (!xreq_valid_reg || xlt_req_ready) && (xlt_open_reg < XLT_SLOTS - 1);
  assign xlt_fire = xreq_valid_reg && xlt_req_ready;
  assign rsp_meta = xlt_meta_reg[xlt_head_reg];
  assign rsp_good = xlt_rsp_valid && !xlt_rsp_err;
  assign table_full = {1'b0, block_last, 1'b0} + 9'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      xpass_reg <= {PASS_W{1'b0}};
      xlimb_reg <= {CNT_W{1'b0}};
      xstep_reg <= {STEP_W{1'b0}};
      xwrite_reg <= 1'b0;
      xblock_reg <= {`LMF_BLOCK_IDX_W{1'b0}};
      xsteps_done_reg <= 1'b0;
      failed_reg <= 1'b0;
      xreq_valid_reg <= 1'b0;
      table_ready_reg <= 2'b00;
      table_count_reg[0] <= {XLT_COUNT_W{1'b0}};
      table_count_reg[1] <= {XLT_COUNT_W{1'b0}};
    end else begin
      if (start) begin
        xpass_reg <= {PASS_W{1'b0}};
        xlimb_reg <= {CNT_W{1'b0}};
        xstep_reg <= {STEP_W{1'b0}};
        xwrite_reg <= 1'b0;
        xblock_reg <= {`LMF_BLOCK_IDX_W{1'b0}};
        xsteps_done_reg <= 1'b0;
        failed_reg <= 1'b0;
        table_ready_reg <= 2'b00;
      end else begin
        if (xlt_fire) xreq_valid_reg <= 1'b0;

        if (xlt_can) begin
          xreq_valid_reg <= 1'b1;
          xreq_opnd_reg  <= xwrite_reg ? xwrite_opnd : xread_opnd;
          xreq_limb_reg  <= xlimb_reg;
          xreq_block_reg <= xblock_reg;
          xreq_meta_reg  <= {xwrite_reg, xstep_reg[0], xblock_reg};
          if (!xwrite_reg && xblock_reg == {`LMF_BLOCK_IDX_W{1'b0}}) begin
            table_ready_reg[xstep_reg[0]] <= 1'b0;
            table_count_reg[xstep_reg[0]] <= {XLT_COUNT_W{1'b0}};
          end
          if (xblock_reg != block_last) begin
            xblock_reg <= xblock_reg + 1'b1;
          end else begin
            xblock_reg <= {`LMF_BLOCK_IDX_W{1'b0}};
            xwrite_reg <= !xwrite_reg;
            if (xwrite_reg) begin
              xstep_reg <= xstep_reg + 1'b1;
              if (xlimb_reg != cnt) begin
                xlimb_reg <= xlimb_reg + 1'b1;
              end else begin
                xlimb_reg <= {CNT_W{1'b0}};
                if (xpass_reg == last_pass) xsteps_done_reg <= 1'b1;
                else xpass_reg <= xpass_reg + 1'b1;
              end
            end
          end
        end

        // A failed answer is not counted, so its table never becomes ready and its zero pages are
        // never read or written.
        if (xlt_rsp_valid && xlt_rsp_err) failed_reg <= 1'b1;
        if (rsp_good) begin
          if (table_count_reg[rsp_meta[META_W-2]] + 1'b1 == table_full) begin
            table_ready_reg[rsp_meta[META_W-2]] <= 1'b1;
          end
          table_count_reg[rsp_meta[META_W-2]] <= table_count_reg[rsp_meta[META_W-2]] + 1'b1;
        end
      end
    end
  end

  // open requests, oldest first
  always @(posedge clk) begin
    if (!rst_n) begin
      xlt_open_reg <= {XLT_COUNT_W{1'b0}};
      xlt_head_reg <= 4'd0;
      xlt_tail_reg <= 4'd0;
    end else begin
      if (xlt_fire) xlt_tail_reg <= xlt_tail_reg + 4'd1;
      if (xlt_rsp_valid) xlt_head_reg <= xlt_head_reg + 4'd1;
      xlt_open_reg <= xlt_open_reg + {{(XLT_COUNT_W - 1) {1'b0}}, xlt_fire}
          - {{(XLT_COUNT_W - 1) {1'b0}}, xlt_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (xlt_fire) xlt_meta_reg[xlt_tail_reg] <= xreq_meta_reg;
  end

  // Blocks are separate registers so that synthesis never sees a memory with five read ports.
  generate
    for (entry = 0; entry < TABLE_ENTRIES / BLOCK_PAGES; entry = entry + 1) begin : g_table
      localparam [TABLE_W-2:0] SLOT = entry;
      reg [BLOCK_PAGES*PAGE_W-1:0] block_reg;

      always @(posedge clk) begin
        if (rsp_good && rsp_meta[META_W-1:META_W-2] == SLOT[TABLE_W-2:TABLE_W-3]
            && rsp_meta[TABLE_W-4:0] == SLOT[TABLE_W-4:0]) begin
          block_reg <= xlt_rsp_pages;
        end
      end

      assign page_table[entry*BLOCK_PAGES*PAGE_W+:BLOCK_PAGES*PAGE_W] = block_reg;
    end
  endgenerate

  assign xlt_req_valid = xreq_valid_reg;
  assign xlt_req_tag = tag;
  assign xlt_req_opnd = xreq_opnd_reg;
  assign xlt_req_limb = xreq_limb_reg;
  assign xlt_req_block = xreq_block_reg;

  assign table_ready = table_ready_reg;
  assign table_step = xstep_reg;
  assign table_steps_done = xsteps_done_reg;
  assign failed = failed_reg;
  assign quiet = (xlt_open_reg == {XLT_COUNT_W{1'b0}}) && !xreq_valid_reg;

endmodule
