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
    output wire [ `LMF_CTXS-1:0] ctx_bursts,

    // status
    output wire [1:0] bus_err,  // last beat of a read burst, or response of a write burst, with an error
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
  localparam PAGES_W = CHUNK_PAGES * `LMF_PAGE_W;
  localparam AW_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W + BUFFER_W + 4 + 5 + 1 + 2;
  localparam R_W = 1 + `LMF_CTX_W + 1 + BUFFER_W + 4 + 2 + 1 + 1 + 1 + `LMF_AXI_DATA_W + 2 + 1;
  localparam [5:0] CREDITS_MAX = IDS;
  localparam [4:0] FULL_BEATS = CHUNK_BEATS;

  // ---------------------------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------------------------
  wire [1:0] unused_r_queue_count;
  wire [3:0] done_valid;
  wire [7:0] done_op;
  wire [3:0] set_buserr;
  wire [3:0] set_residue;
  wire [3:0] op_stop;
  wire [3:0] op_killed;
  wire [4*`LMF_CTX_W-1:0] op_ctx;
  wire [IDS-1:0] id_dead;
  wire [`LMF_CTXS-1:0] ids_ctx_bursts;
  wire ops_busy;
  wire ring_kill_busy;
  wire [`LMF_CTXS-1:0] ops_ctx_bursts;
  wire [`LMF_CTXS-1:0] ring_ctx_busy;
  wire [1:0] bus_end_valid;
  wire [3:0] bus_end_op;
  wire chunk_valid;
  wire chunk_fire;
  wire chunk_ready;
  wire [1:0] chunk_op;
  wire chunk_store;
  wire [BUFFER_W-1:0] chunk_buffer;
  wire [PAGES_W-1:0] chunk_pages;
  wire [`LMF_BANK_W-1:0] chunk_bank;
  wire [`LMF_ADDR_W-1:0] chunk_addr;
  wire chunk_split;
  wire [4:0] chunk_first_beats;
  wire [BUFFERS-1:0] buffer_free;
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
  wire r_in_burst_failed;
  wire r_in_dead;
  wire [BUFFER_W-1:0] r_target;
  wire [1:0] r_op;
  wire [3:0] r_beat;
  wire r_done;
  wire r_failed;
  wire r_dead;
  wire b_dead;
  wire b_data;
  wire [1:0] b_op;
  wire b_done;
  wire b_failed;
  wire ids_busy;
  reg [5:0] credits_reg;
  reg [5:0] credits_next;
  wire load_credit;
  wire load_ready;
  wire load_fire;
  wire store_queue_ready;
  wire stage_wr_valid;
  wire stage_wr_ready;
  wire [BUFFER_W+3:0] stage_wr_addr;
  wire [CODE_BEAT_W-1:0] stage_wr_data;
  wire [BUFFER_W-1:0] store_out_buffer;
  wire [1:0] store_out_op;
  wire store_out_split;
  wire [3:0] store_set_uncorr;
  wire [3:0] store_set_residue;
  wire aw_drop;
  wire aw_alloc;
  wire aw_queue_valid;
  wire aw_queue_pop;
  wire [AW_W-1:0] aw_queue_head;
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
  wire aw_skid_push;
  wire load_slot;
  wire w_order_ready;
  wire r_queue_ready;
  wire r_head_valid;
  wire [R_W-1:0] r_head;
  wire r_in;
  wire [`LMF_CTX_W:0] r_head_ring_id;
  wire [`LMF_AXI_DATA_W-1:0] r_head_data;
  wire [1:0] r_head_resp;
  wire r_head_last;
  wire r_head_ring;
  wire r_pop;
  wire r_discard;
  wire r_write;
  wire drain_push;
  wire r_release;
  reg b_valid_reg;
  reg [`LMF_AXI_ID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;
  reg bready_reg;
  reg [1:0] bus_err_reg;
  wire drain_done_valid;
  wire [1:0] drain_done_op;
  wire [3:0] rowbuf_set_residue;
  wire w_idle;
  reg idle_reg;

  // ---------------------------------------------------------------------------------------------
  // OPERATIONS, PLANNER AND TRANSLATION
  // ---------------------------------------------------------------------------------------------

  lmf_dma_front #(
      .LANES      (LANES),
      .BUFFERS    (BUFFERS),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (iss_valid),
      .iss_ready        (iss_ready),
      .iss_uop          (iss_uop),
      .iss_tag          (iss_tag),
      .cpl_valid        (cpl_valid),
      .cpl_tag          (cpl_tag),
      .cpl_status       (cpl_status),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag),
      .xlt_req_opnd     (xlt_req_opnd),
      .xlt_req_limb     (xlt_req_limb),
      .xlt_req_block    (xlt_req_block),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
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
      .done_valid       (done_valid),
      .done_op          (done_op),
      .set_buserr       (set_buserr),
      .set_uncorr       (store_set_uncorr),
      .set_residue      (set_residue),
      .op_stop          (op_stop),
      .op_killed        (op_killed),
      .op_ctx           (op_ctx),
      .bus_start        (id_alloc),
      .bus_start_op     (id_alloc_op),
      .bus_end_valid    (bus_end_valid),
      .bus_end_op       (bus_end_op),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_other_busy  (ring_kill_busy),
      .kill_ack         (kill_ack),
      .ctx_bursts       (ops_ctx_bursts),
      .busy             (ops_busy)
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
      .clk           (clk),
      .rst_n         (rst_n),
      .free_any      (id_free_any),
      .free_id       (id_free),
      .alloc_valid   (id_alloc),
      .alloc_kind    (id_alloc_kind),
      .alloc_target  (id_alloc_target),
      .alloc_owned   (1'b1),
      .alloc_op      (id_alloc_op),
      .alloc_ctx     (op_ctx[id_alloc_op*`LMF_CTX_W+:`LMF_CTX_W]),
      .alloc_beats   (FULL_BEATS),
      .alloc_bursts  (id_alloc_bursts),
      .op_killed     (op_killed),
      .unowned_drop  (2'b00),
      .dead          (id_dead),
      .ctx_bursts    (ids_ctx_bursts),
      .r_valid       (r_data_in),
      .r_id          (m_axi_data_rid[ID_W-1:0]),
      .r_err         (m_axi_data_rresp[1]),
      .r_last        (m_axi_data_rlast),
      .r_kind        (r_kind),
      .r_target      (r_in_target),
      .r_op          (r_in_op),
      .r_beat        (r_in_beat),
      .r_done        (r_in_done),
      .r_failed      (r_in_failed),
      .r_burst_failed(r_in_burst_failed),
      .r_dead        (r_in_dead),
      .b_valid       (b_data),
      .b_id          (b_id_reg[ID_W-1:0]),
      .b_err         (b_resp_reg[1]),
      .b_op          (b_op),
      .b_done        (b_done),
      .b_failed      (b_failed),
      .b_dead        (b_dead),
      .busy          (ids_busy)
  );

  assign load_credit = ({1'b0, credits_reg} + (chunk_split ? 7'd2 : 7'd1)) <= {1'b0, CREDITS_MAX};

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

  assign load_ready  = id_free_any && !aw_alloc && load_credit && load_slot;
  assign chunk_ready = chunk_store ? store_queue_ready : load_ready;
  assign chunk_fire  = chunk_valid && chunk_ready;
  assign load_fire   = chunk_fire && !chunk_store;

  // ---------------------------------------------------------------------------------------------
  // STORE CHUNKS, STAGING AND WRITE ADDRESS QUEUE
  // ---------------------------------------------------------------------------------------------

  lmf_dma_stage #(
      .LANES      (LANES),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES),
      .ID_W       (ID_W),
      .CREDITS    (IDS)
  ) u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (chunk_fire && chunk_store),
      .in_ready        (store_queue_ready),
      .in_buffer       (chunk_buffer),
      .in_op           (chunk_op),
      .in_pages        (chunk_pages),
      .in_bank         (chunk_bank),
      .in_addr         (chunk_addr),
      .in_split        (chunk_split),
      .in_first_beats  (chunk_first_beats),
      .op_stop         (op_stop),
      .spm_rd_req_valid(spm_rd_req_valid),
      .spm_rd_req_ready(spm_rd_req_ready),
      .spm_rd_req_write(spm_rd_req_write),
      .spm_rd_req_bank (spm_rd_req_bank),
      .spm_rd_req_page (spm_rd_req_page),
      .spm_rd_rsp_valid(spm_rd_rsp_valid),
      .spm_rd_rsp_rdata(spm_rd_rsp_rdata),
      .wr_valid        (stage_wr_valid),
      .wr_ready        (stage_wr_ready),
      .wr_addr         (stage_wr_addr),
      .wr_data         (stage_wr_data),
      .id_free_any     (id_free_any),
      .id_free         (id_free),
      .credits         (credits_reg),
      .drop            (aw_drop),
      .alloc           (aw_alloc),
      .out_buffer      (store_out_buffer),
      .out_op          (store_out_op),
      .out_split       (store_out_split),
      .aw_valid        (aw_queue_valid),
      .aw_ready        (aw_queue_pop),
      .aw_entry        (aw_queue_head),
      .set_uncorr      (store_set_uncorr),
      .set_residue     (store_set_residue)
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
      .r_id          (r_head_ring_id),
      .r_data        (r_head_data),
      .r_last        (r_head_last),
      .r_err         (r_head_resp[1]),
      .b_valid       (ring_b_valid),
      .b_ctx         (b_id_reg[`LMF_CTX_W-1:0]),
      .b_err         (b_resp_reg[1]),
      .kill_ctx      (kill_ctx),
      .kill_busy     (ring_kill_busy),
      .ctx_busy      (ring_ctx_busy),
      .idle          (ring_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // ADDRESS CHANNELS
  // ---------------------------------------------------------------------------------------------

  lmf_dma_addr #(
      .ID_W(ID_W),
      .AW_W(AW_W)
  ) u_addr (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_slot         (load_slot),
      .load_fire         (load_fire),
      .load_id           (id_free),
      .load_addr         (chunk_addr),
      .load_split        (chunk_split),
      .load_first_beats  (chunk_first_beats),
      .ring_ar_valid     (ring_ar_valid),
      .ring_ar_ready     (ring_ar_ready),
      .ring_aw_valid     (ring_aw_valid),
      .ring_aw_ready     (ring_aw_ready),
      .ring_burst_id     (ring_burst_id),
      .ring_burst_addr   (ring_burst_addr),
      .ring_burst_len    (ring_burst_len),
      .aw_queue_valid    (aw_queue_valid),
      .aw_queue_pop      (aw_queue_pop),
      .aw_queue_head     (aw_queue_head),
      .order_push        (aw_skid_push),
      .order_ready       (w_order_ready),
      .m_axi_data_arvalid(m_axi_data_arvalid),
      .m_axi_data_arready(m_axi_data_arready),
      .m_axi_data_arid   (m_axi_data_arid),
      .m_axi_data_araddr (m_axi_data_araddr),
      .m_axi_data_arlen  (m_axi_data_arlen),
      .m_axi_data_arsize (m_axi_data_arsize),
      .m_axi_data_arburst(m_axi_data_arburst),
      .m_axi_data_arcache(m_axi_data_arcache),
      .m_axi_data_arprot (m_axi_data_arprot),
      .m_axi_data_awvalid(m_axi_data_awvalid),
      .m_axi_data_awready(m_axi_data_awready),
      .m_axi_data_awid   (m_axi_data_awid),
      .m_axi_data_awaddr (m_axi_data_awaddr),
      .m_axi_data_awlen  (m_axi_data_awlen),
      .m_axi_data_awsize (m_axi_data_awsize),
      .m_axi_data_awburst(m_axi_data_awburst),
      .m_axi_data_awcache(m_axi_data_awcache),
      .m_axi_data_awprot (m_axi_data_awprot)
  );

  // ---------------------------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------------------------
  // A beat is looked up in the ID table as it is accepted, so its ID is free again from the last
  // beat on. Every beat leaves the queue on the cycle after it is accepted, because read data takes
  // the row buffer write port ahead of staging and ring beats never need it. The bus is therefore
  // never held off, and the store staging waits instead.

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
        m_axi_data_rid[`LMF_CTX_W:0],
        r_in_target,
        r_in_beat[3:0],
        r_in_op,
        r_in_done,
        r_in_failed,
        r_in_dead,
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
  assign {r_head_ring, r_head_ring_id, r_target, r_beat, r_op, r_done, r_failed, r_dead, r_head_data,
          r_head_resp, r_head_last} = r_head;
  assign r_pop = r_head_valid;
  assign r_data_pop = r_pop && !r_head_ring;
  assign ring_r_valid = r_pop && r_head_ring;

  // A beat of a dead burst is dropped and leaves no trace in the operation table, whose entry may
  // hold a new operation by now. One looked up in the cycle before the ID table marked it dead pops
  // while the entry is still killed, so op_stop drops it.
  assign r_discard = r_dead || op_stop[r_op];
  assign r_write = r_data_pop && !r_discard;
  assign drain_push = r_data_pop && r_done && !r_failed && !r_discard;
  assign r_release = r_data_pop && r_done && (r_failed || r_discard);
  assign stage_wr_ready = !r_write;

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

  lmf_dma_rowbuf #(
      .LANES      (LANES),
      .BUFFERS    (BUFFERS),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES),
      .IDS        (IDS),
      .ID_W       (ID_W)
  ) u_rowbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .meta_valid       (load_fire),
      .meta_buffer      (chunk_buffer),
      .meta_op          (chunk_op),
      .meta_pages       (chunk_pages),
      .meta_bank        (chunk_bank),
      .op_stop          (op_stop),
      .stage_valid      (stage_wr_valid && stage_wr_ready),
      .stage_addr       (stage_wr_addr),
      .stage_data       (stage_wr_data),
      .beat_write       (r_write),
      .beat_drain       (drain_push),
      .beat_release     (r_release),
      .beat_buffer      (r_target),
      .beat_index       (r_beat),
      .beat_data        (r_head_data),
      .spm_wr_req_valid (spm_wr_req_valid),
      .spm_wr_req_ready (spm_wr_req_ready),
      .spm_wr_req_write (spm_wr_req_write),
      .spm_wr_req_bank  (spm_wr_req_bank),
      .spm_wr_req_page  (spm_wr_req_page),
      .spm_wr_req_wen   (spm_wr_req_wen),
      .spm_wr_req_wdata (spm_wr_req_wdata),
      .spm_wr_err       (spm_wr_err),
      .order_valid      (aw_skid_push),
      .order_ready      (w_order_ready),
      .order_record     (ring_aw_valid),
      .order_buffer     (aw_queue_head[BUFFER_W+4+5+1+2-1-:BUFFER_W]),
      .order_first      (aw_queue_head[4+5+1+2-1-:4]),
      .order_beats      (aw_queue_head[5+1+2-1-:5]),
      .order_chunk_end  (aw_queue_head[2]),
      .order_op         (aw_queue_head[1:0]),
      .order_id         (aw_queue_head[AW_W-1-:ID_W]),
      .op_killed        (op_killed),
      .id_dead          (id_dead),
      .record_load      (record_load),
      .record_data      (record_data),
      .record_busy      (record_busy),
      .m_axi_data_wvalid(m_axi_data_wvalid),
      .m_axi_data_wready(m_axi_data_wready),
      .m_axi_data_wdata (m_axi_data_wdata),
      .m_axi_data_wstrb (m_axi_data_wstrb),
      .m_axi_data_wlast (m_axi_data_wlast),
      .drop_valid       (aw_drop),
      .drop_buffer      (store_out_buffer),
      .buffer_free      (buffer_free),
      .done_valid       (drain_done_valid),
      .done_op          (drain_done_op),
      .set_residue      (rowbuf_set_residue),
      .write_idle       (w_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // RELEASES AND STATUS EVENTS
  // ---------------------------------------------------------------------------------------------

  assign done_valid = {b_done && !b_dead, aw_drop, drain_done_valid, r_release && !r_dead};
  assign done_op = {b_op, store_out_op, drain_done_op, r_op};
  assign set_buserr = ((r_data_pop && !r_dead && r_head_resp[1]) ? (4'b0001 << r_op) : 4'b0000)
      | ((b_data && !b_dead && b_resp_reg[1]) ? (4'b0001 << b_op) : 4'b0000);
  assign set_residue = rowbuf_set_residue | store_set_residue;

  // BURSTS OUTSTANDING
  assign bus_end_valid = {b_done && !b_dead, r_data_pop && r_done && !r_dead};
  assign bus_end_op = {b_op, r_op};
  assign ctx_bursts = ops_ctx_bursts | ids_ctx_bursts | ring_ctx_busy;

  // ERROR COUNT
  // Dead bursts count too, because the fault counter charges the bus and not the operation.
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_err_reg <= 2'b00;
    end else begin
      bus_err_reg <= {b_data && b_resp_reg[1], r_data_in && m_axi_data_rlast && r_in_burst_failed};
    end
  end

  assign bus_err = bus_err_reg;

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
  wire unused_top = ^{iss_retry, r_kind, b_failed, r_in_beat[4], r_head_resp[0], b_resp_reg[0],
                      unused_r_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
