// Data DMA for limb loads, limb stores and ring traffic on the 512-bit data master.
`include "lmf_defs.vh"

module lmf_dma_top #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    input  wire [   `LMF_UOP_W-1:0] iss_uop,
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    input  wire                     iss_retry,
    output wire                     cpl_valid,
    output wire [   `LMF_TAG_W-1:0] cpl_tag,
    output wire [`LMF_STATUS_W-1:0] cpl_status,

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

    // scratchpad read port (SPM_P_DMA_RD)
    output wire                         spm_rd_req_valid,
    input  wire                         spm_rd_req_ready,
    output wire                         spm_rd_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_rd_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_rd_req_page,
    input  wire                         spm_rd_rsp_valid,
    input  wire [LANES*`LMF_LANE_W-1:0] spm_rd_rsp_rdata,

    // scratchpad write port (SPM_P_DMA_WR)
    output wire                         spm_wr_req_valid,
    input  wire                         spm_wr_req_ready,
    output wire                         spm_wr_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [            LANES-1:0] spm_wr_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    input  wire                         spm_wr_err,

    // ring port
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

    // data master
    output wire                       m_axi_data_awvalid,
    input  wire                       m_axi_data_awready,
    output wire [  `LMF_AXI_ID_W-1:0] m_axi_data_awid,
    output wire [    `LMF_ADDR_W-1:0] m_axi_data_awaddr,
    output wire [ `LMF_AXI_LEN_W-1:0] m_axi_data_awlen,
    output wire [                2:0] m_axi_data_awsize,
    output wire [                1:0] m_axi_data_awburst,
    output wire [                3:0] m_axi_data_awcache,
    output wire [                2:0] m_axi_data_awprot,
    output wire                       m_axi_data_wvalid,
    input  wire                       m_axi_data_wready,
    output wire [`LMF_AXI_DATA_W-1:0] m_axi_data_wdata,
    output wire [`LMF_AXI_STRB_W-1:0] m_axi_data_wstrb,
    output wire                       m_axi_data_wlast,
    input  wire                       m_axi_data_bvalid,
    output wire                       m_axi_data_bready,
    input  wire [  `LMF_AXI_ID_W-1:0] m_axi_data_bid,
    input  wire [                1:0] m_axi_data_bresp,
    output wire                       m_axi_data_arvalid,
    input  wire                       m_axi_data_arready,
    output wire [  `LMF_AXI_ID_W-1:0] m_axi_data_arid,
    output wire [    `LMF_ADDR_W-1:0] m_axi_data_araddr,
    output wire [ `LMF_AXI_LEN_W-1:0] m_axi_data_arlen,
    output wire [                2:0] m_axi_data_arsize,
    output wire [                1:0] m_axi_data_arburst,
    output wire [                3:0] m_axi_data_arcache,
    output wire [                2:0] m_axi_data_arprot,
    input  wire                       m_axi_data_rvalid,
    output wire                       m_axi_data_rready,
    input  wire [  `LMF_AXI_ID_W-1:0] m_axi_data_rid,
    input  wire [`LMF_AXI_DATA_W-1:0] m_axi_data_rdata,
    input  wire [                1:0] m_axi_data_rresp,
    input  wire                       m_axi_data_rlast,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // status
    output wire dma_idle
);

  // GEOMETRY
  localparam BUFFERS = 36;  // 32 bursts in flight plus chunks waiting for the scratchpad
  localparam BUFFER_W = 6;
  localparam IDS = `LMF_DATA_SLOTS;
  localparam ID_W = 5;
  localparam CHUNK_PAGES = (LANES >= 64) ? 1 : 64 / LANES;
  localparam CHUNK_BEATS = `LMF_BURST_BEATS;
  localparam BEAT_WORDS = 16;
  localparam CODE_BEAT_W = BEAT_WORDS * `LMF_CODE_W;
  localparam RAM_DEPTH = BUFFERS * CHUNK_BEATS;
  localparam PAGES_W = CHUNK_PAGES * `LMF_PAGE_W;
  localparam PAYLOAD_W = 1 + `LMF_CNT_W + `LMF_LOGN_W + `LMF_ADDR_W + `LMF_WORD_W + `LMF_TAG_W;
  localparam AR_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W;
  localparam AW_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W + BUFFER_W + 4 + 5 + 1 + 2;
  localparam BUS_W = `LMF_AXI_ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W;
  localparam STORE_W = BUFFER_W + 2 + PAGES_W + `LMF_BANK_W + `LMF_ADDR_W + 1 + 5;
  localparam R_W = 1 + 2 + BUFFER_W + 4 + 2 + 1 + 1 + `LMF_AXI_DATA_W + 2 + 1;
  localparam [5:0] CREDITS_MAX = IDS;
  localparam [4:0] FULL_BEATS = CHUNK_BEATS;
  localparam [`LMF_ADDR_W-13:0] PAGE_STEP = 1;

  // AXI CONSTANTS
  localparam [2:0] AXI_SIZE_64B = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  // ---------------------------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------------------------
  wire [3:0] unused_killed;
  wire [1:0] unused_store_queue_count;
  wire unused_aw_queue_ready;
  wire [1:0] unused_r_queue_count;
  wire unused_drain_queue_ready;
  wire [5:0] unused_drain_queue_count;
  wire iss_store;
  wire [PAYLOAD_W-1:0] iss_payload;
  wire plan_valid;
  wire plan_ready;
  wire [1:0] plan_op;
  wire [PAYLOAD_W-1:0] plan_payload;
  wire plan_store;
  wire [`LMF_CNT_W-1:0] plan_cnt;
  wire [`LMF_LOGN_W-1:0] plan_logn;
  wire [`LMF_ADDR_W-1:0] plan_addr;
  wire [`LMF_WORD_W-1:0] plan_stride;
  wire [`LMF_TAG_W-1:0] plan_tag;
  wire issued_valid;
  wire [1:0] issued_op;
  wire [3:0] done_valid;
  wire [7:0] done_op;
  wire [3:0] set_buserr;
  wire [3:0] set_uncorr;
  wire [3:0] set_residue;
  wire [3:0] op_stop;
  wire ops_busy;
  wire ring_kill_busy;
  wire walk_start;
  wire [`LMF_TAG_W-1:0] walk_tag;
  wire [`LMF_OPND_W-1:0] walk_opnd;
  wire [`LMF_CNT_W-1:0] walk_cnt;
  wire [2:0] walk_blocks_log;
  wire walk_flush;
  wire walk_quiet;
  wire head_valid;
  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] head_pages;
  wire head_err;
  wire head_pop;
  wire chunk_valid;
  wire chunk_ready;
  wire chunk_fire;
  wire [1:0] chunk_op;
  wire chunk_store;
  wire [BUFFER_W-1:0] chunk_buffer;
  wire [PAGES_W-1:0] chunk_pages;
  wire [`LMF_BANK_W-1:0] chunk_bank;
  wire [`LMF_ADDR_W-1:0] chunk_addr;
  wire chunk_split;
  wire [4:0] chunk_first_beats;
  wire [BUFFERS-1:0] buffer_free;
  wire plan_idle;
  wire id_free_any;
  wire [ID_W-1:0] id_free;
  wire id_alloc;
  wire id_alloc_kind;
  wire [BUFFER_W-1:0] id_alloc_target;
  wire [1:0] id_alloc_op;
  wire [1:0] id_alloc_bursts;
  wire r_data_in;
  wire r_data_pop;
  wire r_kind;
  wire [BUFFER_W-1:0] r_in_target;
  wire [1:0] r_in_op;
  wire [4:0] r_in_beat;
  wire r_in_done;
  wire r_in_failed;
  wire [BUFFER_W-1:0] r_target;
  wire [1:0] r_op;
  wire [3:0] r_beat;
  wire r_done;
  wire r_failed;
  wire b_data;
  wire [1:0] b_op;
  wire b_done;
  wire b_failed;
  wire ids_busy;
  reg [5:0] credits_reg;
  reg [5:0] credits_next;
  wire load_credit;
  wire store_credit;
  wire load_ready;
  wire load_fire;
  wire store_queue_ready;
  reg ar_second_valid_reg;
  reg [AR_W-1:0] ar_second_reg;
  wire [AR_W-1:0] ar_load;
  wire [`LMF_ADDR_W-1:0] split_addr;
  reg [1:0] meta_op_reg[0:BUFFERS-1];
  reg [PAGES_W-1:0] meta_pages_reg[0:BUFFERS-1];
  reg [`LMF_BANK_W-1:0] meta_bank_reg[0:BUFFERS-1];
  wire store_queue_valid;
  wire [STORE_W-1:0] store_queue_head;
  wire store_take;
  wire [BUFFER_W-1:0] store_in_buffer;
  wire [1:0] store_in_op;
  wire [PAGES_W-1:0] store_in_pages;
  wire [`LMF_BANK_W-1:0] store_in_bank;
  wire [`LMF_ADDR_W-1:0] store_in_addr;
  wire store_in_split;
  wire [4:0] store_in_first_beats;
  wire stage_wr_valid;
  wire [BUFFER_W+3:0] stage_wr_addr;
  wire [CODE_BEAT_W-1:0] stage_wr_data;
  wire store_out_valid;
  wire store_out_ready;
  wire [BUFFER_W-1:0] store_out_buffer;
  wire [1:0] store_out_op;
  wire [`LMF_ADDR_W-1:0] store_out_addr;
  wire store_out_split;
  wire [4:0] store_out_first_beats;
  wire store_out_drop;
  wire [3:0] store_set_uncorr;
  wire [3:0] store_set_residue;
  wire store_idle;
  wire aw_drop;
  wire aw_alloc;
  reg aw_second_valid_reg;
  reg [AW_W-1:0] aw_second_reg;
  wire aw_push;
  wire [AW_W-1:0] aw_push_data;
  wire aw_queue_valid;
  wire aw_queue_pop;
  wire [AW_W-1:0] aw_queue_head;
  wire [2:0] aw_queue_count;
  wire [`LMF_ADDR_W-1:0] store_split_addr;
  wire [3:0] plan_set_uncorr;
  wire ring_ar_valid;
  wire ring_ar_ready;
  wire ring_aw_valid;
  wire ring_aw_ready;
  wire [`LMF_AXI_ID_W-1:0] ring_burst_id;
  wire [`LMF_ADDR_W-1:0] ring_burst_addr;
  wire [`LMF_AXI_LEN_W-1:0] ring_burst_len;
  wire record_busy;
  wire record_load;
  wire [`LMF_AXI_DATA_W-1:0] record_data;
  wire ring_r_valid;
  wire ring_b_valid;
  wire ring_idle;
  wire ar_skid_ready;
  wire ar_skid_valid;
  wire [BUS_W-1:0] ar_skid_data;
  wire aw_skid_ready;
  wire aw_skid_valid;
  wire [BUS_W-1:0] aw_skid_data;
  wire aw_skid_push;
  wire w_order_ready;
  wire [BUS_W-1:0] ar_in;
  wire [BUS_W-1:0] aw_in;
  wire r_queue_ready;
  wire r_head_valid;
  wire [R_W-1:0] r_head;
  wire r_in;
  wire [1:0] r_head_slot;
  wire [`LMF_AXI_DATA_W-1:0] r_head_data;
  wire [1:0] r_head_resp;
  wire r_head_last;
  wire r_head_ring;
  wire r_pop;
  wire r_discard;
  wire r_write;
  wire [CODE_BEAT_W-1:0] r_code;
  wire drain_push;
  wire r_release;
  reg b_valid_reg;
  reg [`LMF_AXI_ID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;
  reg bready_reg;
  wire drain_queue_valid;
  wire [BUFFER_W-1:0] drain_queue_head;
  wire drain_take;
  wire drain_rd_valid;
  wire drain_rd_grant;
  wire [BUFFER_W+3:0] drain_rd_addr;
  wire drain_free_valid;
  wire [BUFFER_W-1:0] drain_free_index;
  wire drain_done_valid;
  wire [1:0] drain_done_op;
  wire [3:0] drain_set_residue;
  wire drain_idle;
  wire w_rd_valid;
  wire w_rd_grant;
  wire [BUFFER_W+3:0] w_rd_addr;
  wire w_free_valid;
  wire [BUFFER_W-1:0] w_free_index;
  wire [3:0] w_set_residue;
  wire w_open;
  wire w_idle;
  wire [CODE_BEAT_W-1:0] buffer_rdata;
  reg read_turn_reg;  // drain and write channel take turns when both ask
  reg [BUFFERS-1:0] free_vector;
  reg idle_reg;

  // ---------------------------------------------------------------------------------------------
  // OPERATIONS
  // ---------------------------------------------------------------------------------------------

  assign iss_store = (`LMF_UOP_OP(iss_uop) == `LMF_OP_STORE);
  assign iss_payload = {
    iss_store,
    `LMF_UOP_CNT(iss_uop),
    `LMF_UOP_LOGN(iss_uop),
    `LMF_UOP_ADDR(iss_uop),
    `LMF_UOP_STRIDE(iss_uop),
    iss_tag
  };
  assign {plan_store, plan_cnt, plan_logn, plan_addr, plan_stride, plan_tag} = plan_payload;

  lmf_dma_ops #(
      .PAYLOAD_W   (PAYLOAD_W),
      .DONE_SOURCES(4),
      .COUNT_W     (7)
  ) u_ops (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_ctx        (`LMF_UOP_CTX(iss_uop)),
      .iss_tag        (iss_tag),
      .iss_payload    (iss_payload),
      .plan_valid     (plan_valid),
      .plan_ready     (plan_ready),
      .plan_op        (plan_op),
      .plan_payload   (plan_payload),
      .issued_valid   (issued_valid),
      .issued_op      (issued_op),
      .chunk_start    (chunk_fire),
      .chunk_start_op (chunk_op),
      .done_valid     (done_valid),
      .done_op        (done_op),
      .set_buserr     (set_buserr),
      .set_uncorr     (set_uncorr),
      .set_residue    (set_residue),
      .op_stop        (op_stop),
      .op_killed      (unused_killed),
      .cpl_valid      (cpl_valid),
      .cpl_tag        (cpl_tag),
      .cpl_status     (cpl_status),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_other_busy(ring_kill_busy),
      .kill_ack       (kill_ack),
      .busy           (ops_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // PLANNER AND TRANSLATION
  // ---------------------------------------------------------------------------------------------

  lmf_dma_plan #(
      .LANES      (LANES),
      .BUFFERS    (BUFFERS),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .plan_valid       (plan_valid),
      .plan_ready       (plan_ready),
      .plan_op          (plan_op),
      .plan_store       (plan_store),
      .plan_cnt         (plan_cnt),
      .plan_logn        (plan_logn),
      .plan_addr        (plan_addr),
      .plan_stride      (plan_stride),
      .plan_tag         (plan_tag),
      .op_stop          (op_stop),
      .issued_valid     (issued_valid),
      .issued_op        (issued_op),
      .set_uncorr       (plan_set_uncorr),
      .walk_start       (walk_start),
      .walk_tag         (walk_tag),
      .walk_opnd        (walk_opnd),
      .walk_cnt         (walk_cnt),
      .walk_blocks_log  (walk_blocks_log),
      .walk_flush       (walk_flush),
      .walk_quiet       (walk_quiet),
      .head_valid       (head_valid),
      .head_pages       (head_pages),
      .head_err         (head_err),
      .head_pop         (head_pop),
      .chunk_valid      (chunk_valid),
      .chunk_ready      (chunk_ready),
      .chunk_op         (chunk_op),
      .chunk_store      (chunk_store),
      .chunk_buffer     (chunk_buffer),
      .chunk_pages      (chunk_pages),
      .chunk_bank       (chunk_bank),
      .chunk_addr       (chunk_addr),
      .chunk_split      (chunk_split),
      .chunk_first_beats(chunk_first_beats),
      .buffer_free      (buffer_free),
      .idle             (plan_idle)
  );

  lmf_dma_xlt u_xlt (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (walk_start),
      .start_tag       (walk_tag),
      .start_opnd      (walk_opnd),
      .start_cnt       (walk_cnt),
      .start_blocks_log(walk_blocks_log),
      .flush           (walk_flush),
      .quiet           (walk_quiet),
      .xlt_req_valid   (xlt_req_valid),
      .xlt_req_ready   (xlt_req_ready),
      .xlt_req_tag     (xlt_req_tag),
      .xlt_req_opnd    (xlt_req_opnd),
      .xlt_req_limb    (xlt_req_limb),
      .xlt_req_block   (xlt_req_block),
      .xlt_rsp_valid   (xlt_rsp_valid),
      .xlt_rsp_pages   (xlt_rsp_pages),
      .xlt_rsp_err     (xlt_rsp_err),
      .head_valid      (head_valid),
      .head_pages      (head_pages),
      .head_err        (head_err),
      .head_pop        (head_pop)
  );

  // ---------------------------------------------------------------------------------------------
  // ID TABLE AND BURST CREDITS
  // ---------------------------------------------------------------------------------------------
  // Every data burst takes a credit, so at most 32 are in flight even when chunks that reach a
  // 4 KB boundary send two bursts on one ID.

  lmf_dma_ids #(
      .IDS     (IDS),
      .ID_W    (ID_W),
      .TARGET_W(BUFFER_W)
  ) u_ids (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_any    (id_free_any),
      .free_id     (id_free),
      .alloc_valid (id_alloc),
      .alloc_kind  (id_alloc_kind),
      .alloc_target(id_alloc_target),
      .alloc_op    (id_alloc_op),
      .alloc_beats (FULL_BEATS),
      .alloc_bursts(id_alloc_bursts),
      .r_valid     (r_data_in),
      .r_id        (m_axi_data_rid[ID_W-1:0]),
      .r_err       (m_axi_data_rresp[1]),
      .r_kind      (r_kind),
      .r_target    (r_in_target),
      .r_op        (r_in_op),
      .r_beat      (r_in_beat),
      .r_done      (r_in_done),
      .r_failed    (r_in_failed),
      .b_valid     (b_data),
      .b_id        (b_id_reg[ID_W-1:0]),
      .b_err       (b_resp_reg[1]),
      .b_op        (b_op),
      .b_done      (b_done),
      .b_failed    (b_failed),
      .busy        (ids_busy)
  );

  assign load_credit = ({1'b0, credits_reg} + (chunk_split ? 7'd2 : 7'd1)) <= {1'b0, CREDITS_MAX};
  assign store_credit = ({1'b0, credits_reg} + (store_out_split ? 7'd2 : 7'd1))
      <= {1'b0, CREDITS_MAX};

  always @* begin
    credits_next = credits_reg;
    if (load_fire) credits_next = credits_next + (chunk_split ? 6'd2 : 6'd1);
    if (aw_alloc) credits_next = credits_next + (store_out_split ? 6'd2 : 6'd1);
    if (r_data_in && m_axi_data_rlast) credits_next = credits_next - 6'd1;
    if (b_data) credits_next = credits_next - 6'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) credits_reg <= 6'd0;
    else credits_reg <= credits_next;
  end

  // ---------------------------------------------------------------------------------------------
  // LOAD CHUNKS
  // ---------------------------------------------------------------------------------------------

  assign load_ready = id_free_any && !aw_alloc && load_credit && ar_skid_ready
      && !ar_second_valid_reg && !ring_ar_valid;
  assign chunk_ready = chunk_store ? store_queue_ready : load_ready;
  assign chunk_fire = chunk_valid && chunk_ready;
  assign load_fire = chunk_fire && !chunk_store;
  assign split_addr = {chunk_addr[`LMF_ADDR_W-1:12] + PAGE_STEP, 12'd0};

  assign ar_load = ar_second_valid_reg ? ar_second_reg
      : {id_free, chunk_addr, 3'b000, chunk_first_beats - 5'd1};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_second_valid_reg <= 1'b0;
    end else begin
      if (load_fire && chunk_split) ar_second_valid_reg <= 1'b1;
      else if (ar_skid_ready) ar_second_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_fire) begin
      ar_second_reg <= {id_free, split_addr, 3'b000, FULL_BEATS - chunk_first_beats - 5'd1};
      meta_op_reg[chunk_buffer] <= chunk_op;
      meta_pages_reg[chunk_buffer] <= chunk_pages;
      meta_bank_reg[chunk_buffer] <= chunk_bank;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // STORE CHUNKS, STAGING AND WRITE ADDRESS QUEUE
  // ---------------------------------------------------------------------------------------------

  lmf_fifo #(
      .WIDTH(STORE_W),
      .DEPTH(2)
  ) u_store_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(chunk_fire && chunk_store),
      .s_ready(store_queue_ready),
      .s_data({
        chunk_buffer, chunk_op, chunk_pages, chunk_bank, chunk_addr, chunk_split, chunk_first_beats
      }),
      .m_valid(store_queue_valid),
      .m_ready(store_take),
      .m_data(store_queue_head),
      .count(unused_store_queue_count)
  );

  assign {store_in_buffer, store_in_op, store_in_pages, store_in_bank, store_in_addr,
          store_in_split, store_in_first_beats} = store_queue_head;

  lmf_dma_store #(
      .LANES      (LANES),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (store_queue_valid),
      .in_ready        (store_take),
      .in_buffer       (store_in_buffer),
      .in_op           (store_in_op),
      .in_pages        (store_in_pages),
      .in_bank         (store_in_bank),
      .in_addr         (store_in_addr),
      .in_split        (store_in_split),
      .in_first_beats  (store_in_first_beats),
      .op_stop         (op_stop),
      .spm_rd_req_valid(spm_rd_req_valid),
      .spm_rd_req_ready(spm_rd_req_ready),
      .spm_rd_req_write(spm_rd_req_write),
      .spm_rd_req_bank (spm_rd_req_bank),
      .spm_rd_req_page (spm_rd_req_page),
      .spm_rd_rsp_valid(spm_rd_rsp_valid),
      .spm_rd_rsp_rdata(spm_rd_rsp_rdata),
      .wr_valid        (stage_wr_valid),
      .wr_addr         (stage_wr_addr),
      .wr_data         (stage_wr_data),
      .out_valid       (store_out_valid),
      .out_ready       (store_out_ready),
      .out_buffer      (store_out_buffer),
      .out_op          (store_out_op),
      .out_addr        (store_out_addr),
      .out_split       (store_out_split),
      .out_first_beats (store_out_first_beats),
      .out_drop        (store_out_drop),
      .set_uncorr      (store_set_uncorr),
      .set_residue     (store_set_residue),
      .idle            (store_idle)
  );

  // A staged chunk that met poison, a residue mismatch or a stopped operation gives back its
  // buffer without a burst. Otherwise it takes an ID ahead of the planner's loads.
  assign aw_drop = store_out_valid && !aw_second_valid_reg
      && (store_out_drop || op_stop[store_out_op]);
  assign aw_alloc = store_out_valid && !aw_second_valid_reg && !store_out_drop
      && !op_stop[store_out_op] && id_free_any && store_credit && (aw_queue_count <= 3'd2);
  assign store_out_ready = aw_drop || aw_alloc;
  assign store_split_addr = {store_out_addr[`LMF_ADDR_W-1:12] + PAGE_STEP, 12'd0};

  assign aw_push = aw_alloc || aw_second_valid_reg;
  assign aw_push_data = aw_second_valid_reg ? aw_second_reg : {
    id_free,
    store_out_addr,
    3'b000,
    store_out_first_beats - 5'd1,
    store_out_buffer,
    4'd0,
    store_out_first_beats,
    !store_out_split,
    store_out_op
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_second_valid_reg <= 1'b0;
    end else begin
      aw_second_valid_reg <= aw_alloc && store_out_split;
    end
  end

  always @(posedge clk) begin
    if (aw_alloc) begin
      aw_second_reg <= {
        id_free,
        store_split_addr,
        3'b000,
        FULL_BEATS - store_out_first_beats - 5'd1,
        store_out_buffer,
        store_out_first_beats[3:0],
        FULL_BEATS - store_out_first_beats,
        1'b1,
        store_out_op
      };
    end
  end

  lmf_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_push),
      .s_ready(unused_aw_queue_ready),
      .s_data (aw_push_data),
      .m_valid(aw_queue_valid),
      .m_ready(aw_queue_pop),
      .m_data (aw_queue_head),
      .count  (aw_queue_count)
  );

  assign id_alloc = aw_alloc || load_fire;
  assign id_alloc_kind = aw_alloc;
  assign id_alloc_target = aw_alloc ? store_out_buffer : chunk_buffer;
  assign id_alloc_op = aw_alloc ? store_out_op : chunk_op;
  assign id_alloc_bursts = (aw_alloc ? store_out_split : chunk_split) ? 2'd2 : 2'd1;

  // ---------------------------------------------------------------------------------------------
  // RING PORT
  // ---------------------------------------------------------------------------------------------

  lmf_dma_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_req_valid(ring_req_valid),
      .ring_req_ready(ring_req_ready),
      .ring_req_write(ring_req_write),
      .ring_req_ctx  (ring_req_ctx),
      .ring_req_kind (ring_req_kind),
      .ring_req_addr (ring_req_addr),
      .ring_req_beats(ring_req_beats),
      .ring_req_wdata(ring_req_wdata),
      .ring_rsp_valid(ring_rsp_valid),
      .ring_rsp_ctx  (ring_rsp_ctx),
      .ring_rsp_kind (ring_rsp_kind),
      .ring_rsp_data (ring_rsp_data),
      .ring_rsp_last (ring_rsp_last),
      .ring_rsp_err  (ring_rsp_err),
      .ar_valid      (ring_ar_valid),
      .ar_ready      (ring_ar_ready),
      .aw_valid      (ring_aw_valid),
      .aw_ready      (ring_aw_ready),
      .burst_id      (ring_burst_id),
      .burst_addr    (ring_burst_addr),
      .burst_len     (ring_burst_len),
      .record_busy   (record_busy),
      .record_load   (record_load),
      .record_data   (record_data),
      .r_valid       (ring_r_valid),
      .r_slot        (r_head_slot),
      .r_data        (r_head_data),
      .r_last        (r_head_last),
      .r_err         (r_head_resp[1]),
      .b_valid       (ring_b_valid),
      .b_slot        (b_id_reg[1:0]),
      .b_err         (b_resp_reg[1]),
      .kill_ctx      (kill_ctx),
      .kill_busy     (ring_kill_busy),
      .idle          (ring_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // ADDRESS CHANNELS
  // ---------------------------------------------------------------------------------------------
  // The second burst of a split chunk goes first, then ring bursts, then new data bursts. A write
  // address enters its skid buffer together with the entry that tells the write data channel where
  // its beats come from.

  assign ring_ar_ready = ar_skid_ready && !ar_second_valid_reg;
  assign ar_in = (ring_ar_valid && !ar_second_valid_reg) ?
      {ring_burst_id, ring_burst_addr, ring_burst_len} : {1'b0, ar_load};

  lmf_skid #(
      .WIDTH(BUS_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_second_valid_reg || ring_ar_valid || load_fire),
      .s_ready(ar_skid_ready),
      .s_data (ar_in),
      .m_valid(ar_skid_valid),
      .m_ready(m_axi_data_arready),
      .m_data (ar_skid_data)
  );

  assign ring_aw_ready = aw_skid_ready && w_order_ready;
  assign aw_queue_pop = aw_skid_ready && w_order_ready && !ring_aw_valid;
  assign aw_skid_push = (ring_aw_valid || aw_queue_valid) && aw_skid_ready && w_order_ready;
  assign aw_in = ring_aw_valid ? {ring_burst_id, ring_burst_addr, ring_burst_len}
      : {1'b0, aw_queue_head[AW_W-1-:ID_W+`LMF_ADDR_W+`LMF_AXI_LEN_W]};

  lmf_skid #(
      .WIDTH(BUS_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid((ring_aw_valid || aw_queue_valid) && w_order_ready),
      .s_ready(aw_skid_ready),
      .s_data (aw_in),
      .m_valid(aw_skid_valid),
      .m_ready(m_axi_data_awready),
      .m_data (aw_skid_data)
  );

  assign m_axi_data_arvalid = ar_skid_valid && rst_n;
  assign {m_axi_data_arid, m_axi_data_araddr, m_axi_data_arlen} = ar_skid_data;
  assign m_axi_data_arsize = AXI_SIZE_64B;
  assign m_axi_data_arburst = AXI_BURST_INCR;
  assign m_axi_data_arcache = AXI_CACHE;
  assign m_axi_data_arprot = AXI_PROT;
  assign m_axi_data_awvalid = aw_skid_valid && rst_n;
  assign {m_axi_data_awid, m_axi_data_awaddr, m_axi_data_awlen} = aw_skid_data;
  assign m_axi_data_awsize = AXI_SIZE_64B;
  assign m_axi_data_awburst = AXI_BURST_INCR;
  assign m_axi_data_awcache = AXI_CACHE;
  assign m_axi_data_awprot = AXI_PROT;

  // ---------------------------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------------------------
  // A beat is looked up in the ID table as it is accepted, so its ID is free again from the last
  // beat on. Staging writes take the row buffer write port ahead of read data, so beats then wait
  // in a short queue. Beats of ring IDs never need the port.

  lmf_fifo #(
      .WIDTH(R_W),
      .DEPTH(2)
  ) u_r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(r_in),
      .s_ready(r_queue_ready),
      .s_data({
        m_axi_data_rid[`LMF_AXI_ID_W-1],
        m_axi_data_rid[1:0],
        r_in_target,
        r_in_beat[3:0],
        r_in_op,
        r_in_done,
        r_in_failed,
        m_axi_data_rdata,
        m_axi_data_rresp,
        m_axi_data_rlast
      }),
      .m_valid(r_head_valid),
      .m_ready(r_pop),
      .m_data(r_head),
      .count(unused_r_queue_count)
  );

  assign m_axi_data_rready = r_queue_ready && rst_n;
  assign r_in = m_axi_data_rvalid && m_axi_data_rready;
  assign r_data_in = r_in && !m_axi_data_rid[`LMF_AXI_ID_W-1];
  assign {r_head_ring, r_head_slot, r_target, r_beat, r_op, r_done, r_failed, r_head_data,
          r_head_resp, r_head_last} = r_head;
  assign r_pop = r_head_valid && (r_head_ring || !stage_wr_valid);
  assign r_data_pop = r_pop && !r_head_ring;
  assign ring_r_valid = r_pop && r_head_ring;
  assign r_discard = op_stop[r_op];
  assign r_write = r_data_pop && !r_discard;
  assign drain_push = r_data_pop && r_done && !r_failed && !r_discard;
  assign r_release = r_data_pop && r_done && (r_failed || r_discard);

  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_encode
      lmf_secded_enc u_enc (
          .data(r_head_data[word*`LMF_WORD_W+:`LMF_WORD_W]),
          .code(r_code[word*`LMF_CODE_W+:`LMF_CODE_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // WRITE RESPONSES
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      bready_reg  <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_data_bvalid && m_axi_data_bready;
      bready_reg  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (m_axi_data_bvalid && m_axi_data_bready) begin
      b_id_reg   <= m_axi_data_bid;
      b_resp_reg <= m_axi_data_bresp;
    end
  end

  assign m_axi_data_bready = bready_reg && rst_n;
  assign b_data = b_valid_reg && !b_id_reg[`LMF_AXI_ID_W-1];
  assign ring_b_valid = b_valid_reg && b_id_reg[`LMF_AXI_ID_W-1];

  // ---------------------------------------------------------------------------------------------
  // ROW BUFFERS
  // ---------------------------------------------------------------------------------------------

  lmf_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFERS)
  ) u_drain_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(drain_push),
      .s_ready(unused_drain_queue_ready),
      .s_data (r_target),
      .m_valid(drain_queue_valid),
      .m_ready(drain_take),
      .m_data (drain_queue_head),
      .count  (unused_drain_queue_count)
  );

  lmf_dma_drain #(
      .LANES      (LANES),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (drain_queue_valid),
      .in_ready         (drain_take),
      .in_buffer        (drain_queue_head),
      .in_op            (meta_op_reg[drain_queue_head]),
      .in_pages         (meta_pages_reg[drain_queue_head]),
      .in_bank          (meta_bank_reg[drain_queue_head]),
      .op_stop          (op_stop),
      .rd_valid         (drain_rd_valid),
      .rd_grant         (drain_rd_grant),
      .rd_addr          (drain_rd_addr),
      .rd_data          (buffer_rdata),
      .spm_wr_req_valid (spm_wr_req_valid),
      .spm_wr_req_ready (spm_wr_req_ready),
      .spm_wr_req_write (spm_wr_req_write),
      .spm_wr_req_bank  (spm_wr_req_bank),
      .spm_wr_req_page  (spm_wr_req_page),
      .spm_wr_req_wen   (spm_wr_req_wen),
      .spm_wr_req_wdata (spm_wr_req_wdata),
      .spm_wr_err       (spm_wr_err),
      .buffer_free_valid(drain_free_valid),
      .buffer_free_index(drain_free_index),
      .done_valid       (drain_done_valid),
      .done_op          (drain_done_op),
      .set_residue      (drain_set_residue),
      .idle             (drain_idle)
  );

  lmf_dma_wr #(
      .BUFFER_W(BUFFER_W)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .order_valid      (aw_skid_push),
      .order_ready      (w_order_ready),
      .order_record     (ring_aw_valid),
      .order_buffer     (aw_queue_head[BUFFER_W+4+5+1+2-1-:BUFFER_W]),
      .order_first      (aw_queue_head[4+5+1+2-1-:4]),
      .order_beats      (aw_queue_head[5+1+2-1-:5]),
      .order_chunk_end  (aw_queue_head[2]),
      .order_op         (aw_queue_head[1:0]),
      .record_load      (record_load),
      .record_data      (record_data),
      .record_busy      (record_busy),
      .rd_valid         (w_rd_valid),
      .rd_grant         (w_rd_grant),
      .rd_addr          (w_rd_addr),
      .rd_data          (buffer_rdata),
      .m_axi_data_wvalid(m_axi_data_wvalid),
      .m_axi_data_wready(m_axi_data_wready),
      .m_axi_data_wdata (m_axi_data_wdata),
      .m_axi_data_wstrb (m_axi_data_wstrb),
      .m_axi_data_wlast (m_axi_data_wlast),
      .buffer_free_valid(w_free_valid),
      .buffer_free_index(w_free_index),
      .set_residue      (w_set_residue),
      .open             (w_open),
      .idle             (w_idle)
  );

  assign w_rd_grant = w_rd_valid && (!drain_rd_valid || !read_turn_reg);
  assign drain_rd_grant = drain_rd_valid && !w_rd_grant;

  always @(posedge clk) begin
    if (!rst_n) read_turn_reg <= 1'b0;
    else if (w_rd_valid && drain_rd_valid) read_turn_reg <= !read_turn_reg;
  end

  lmf_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(CODE_BEAT_W)
  ) u_buffers (
      .clk  (clk),
      .re   (drain_rd_grant || w_rd_grant),
      .raddr(w_rd_grant ? w_rd_addr : drain_rd_addr),
      .rdata(buffer_rdata),
      .we   (stage_wr_valid || r_write),
      .waddr(stage_wr_valid ? stage_wr_addr : {r_target, r_beat}),
      .wdata(stage_wr_valid ? stage_wr_data : r_code)
  );

  // ---------------------------------------------------------------------------------------------
  // RELEASES AND STATUS EVENTS
  // ---------------------------------------------------------------------------------------------

  integer buffer;

  always @* begin
    free_vector = {BUFFERS{1'b0}};
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      if (r_release && r_target == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (drain_free_valid && drain_free_index == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (aw_drop && store_out_buffer == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (w_free_valid && w_free_index == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
    end
  end

  assign buffer_free = free_vector;
  assign done_valid = {b_done, aw_drop, drain_done_valid, r_release};
  assign done_op = {b_op, store_out_op, drain_done_op, r_op};
  assign set_buserr = ((r_data_pop && r_head_resp[1]) ? (4'b0001 << r_op) : 4'b0000)
      | ((b_data && b_resp_reg[1]) ? (4'b0001 << b_op) : 4'b0000);
  assign set_uncorr = plan_set_uncorr | store_set_uncorr;
  assign set_residue = drain_set_residue | store_set_residue | w_set_residue;

  // ---------------------------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) idle_reg <= 1'b0;
    else idle_reg <= !ops_busy && ring_idle && w_idle && !ids_busy && (credits_reg == 6'd0);
  end

  assign dma_idle = idle_reg;

  // UNUSED
  // A reissue is handled like any other issue, ID table and stage flags only feed the checkers,
  // queue levels are known from their own credits, and EXOKAY is taken as OKAY.

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top = ^{iss_retry, r_kind, b_failed, plan_idle, store_idle, drain_idle, w_open,
                      iss_uop, r_in_beat[4], r_head_resp[0], b_resp_reg[0], unused_killed,
                      unused_store_queue_count, unused_aw_queue_ready, unused_r_queue_count,
                      unused_drain_queue_ready, unused_drain_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
