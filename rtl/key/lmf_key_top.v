// Key and twiddle streamer on the read-only key master.
`include "lmf_defs.vh"

module lmf_key_top #(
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

    // scratchpad write port (SPM_P_KEY_WR)
    output wire                         spm_wr_req_valid,
    input  wire                         spm_wr_req_ready,
    output wire                         spm_wr_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [            LANES-1:0] spm_wr_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    input  wire                         spm_wr_err,

    // twiddle service
    input  wire                       tw_req_valid,
    output wire                       tw_req_ready,
    input  wire [     `LMF_CTX_W-1:0] tw_req_ctx,
    input  wire [    `LMF_ADDR_W-1:0] tw_req_addr,
    input  wire [                7:0] tw_req_beats,
    input  wire [    `LMF_WORD_W-1:0] tw_req_q,
    input  wire [    `LMF_LOGN_W-1:0] tw_req_logn,
    output wire                       tw_rsp_valid,
    output wire                       tw_rsp_slot,
    output wire [                1:0] tw_slot_ready,
    output wire [                1:0] tw_slot_err,
    input  wire                       tw_rd_valid,
    input  wire                       tw_rd_slot,
    input  wire [                7:0] tw_rd_beat,
    output wire [`LMF_AXI_DATA_W-1:0] tw_rd_data,
    output wire [  16*`LMF_RES_W-1:0] tw_rd_res,
    output wire                       tw_rd_uncorr,
    input  wire                       tw_release_valid,
    input  wire                       tw_release_slot,
    input  wire [     `LMF_CTX_W-1:0] tw_release_ctx,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,

    // key master
    output wire                       m_axi_key_arvalid,
    input  wire                       m_axi_key_arready,
    output wire [  `LMF_AXI_ID_W-1:0] m_axi_key_arid,
    output wire [    `LMF_ADDR_W-1:0] m_axi_key_araddr,
    output wire [ `LMF_AXI_LEN_W-1:0] m_axi_key_arlen,
    output wire [                2:0] m_axi_key_arsize,
    output wire [                1:0] m_axi_key_arburst,
    output wire [                3:0] m_axi_key_arcache,
    output wire [                2:0] m_axi_key_arprot,
    input  wire                       m_axi_key_rvalid,
    output wire                       m_axi_key_rready,
    input  wire [  `LMF_AXI_ID_W-1:0] m_axi_key_rid,
    input  wire [`LMF_AXI_DATA_W-1:0] m_axi_key_rdata,
    input  wire [                1:0] m_axi_key_rresp,
    input  wire                       m_axi_key_rlast,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,
    output wire [ `LMF_CTXS-1:0] ctx_bursts,

    // status
    output wire twid_bus_err,  // last beat of a table burst with an error response
    output wire bus_err,       // last beat of a key burst with an error response
    output wire key_idle
);

  // GEOMETRY
  localparam BUFFERS = 64;  // two 32 KB halves of 1 KB chunks
  localparam BUFFER_W = 6;
  localparam IDS = `LMF_KEY_SLOTS;
  localparam ID_W = 5;
  localparam TARGET_W = 9;  // row buffer, or twiddle slot and first beat
  localparam CHUNK_PAGES = (LANES >= 64) ? 1 : 64 / LANES;
  localparam CHUNK_BEATS = `LMF_BURST_BEATS;
  localparam BEAT_WORDS = 16;
  localparam CODE_BEAT_W = BEAT_WORDS * `LMF_CODE_W;
  localparam RAM_DEPTH = BUFFERS * CHUNK_BEATS;
  localparam PAGES_W = CHUNK_PAGES * `LMF_PAGE_W;
  localparam PAYLOAD_W = `LMF_CNT_W + `LMF_LOGN_W + `LMF_ADDR_W + `LMF_WORD_W + `LMF_TAG_W;
  localparam AR_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W;
  localparam [5:0] CREDITS_MAX = IDS;
  localparam [4:0] FULL_BEATS = CHUNK_BEATS;
  localparam [`LMF_ADDR_W-13:0] PAGE_STEP = 1;
  localparam [`LMF_AXIL_ADDR_W-1:0] TW_INVAL_ADDR = 16'h0200;

  // AXI CONSTANTS
  localparam [2:0] AXI_SIZE_64B = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  // ---------------------------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------------------------
  wire    [                             3:0] op_killed;
  wire    [                4*`LMF_CTX_W-1:0] op_ctx;
  wire    [                         IDS-1:0] unused_id_dead;
  wire    [                   `LMF_CTXS-1:0] ids_ctx_bursts;
  wire    [                   `LMF_CTXS-1:0] ops_ctx_bursts;
  wire                                       unused_b_dead;
  wire    [                             1:0] unused_b_op;
  wire                                       unused_b_done;
  wire                                       unused_b_failed;
  wire                                       unused_drain_queue_ready;
  wire    [                             6:0] unused_drain_queue_count;
  wire    [                   PAYLOAD_W-1:0] iss_payload;
  wire                                       plan_valid;
  wire                                       plan_ready;
  wire    [                             1:0] plan_op;
  wire    [                   PAYLOAD_W-1:0] plan_payload;
  wire    [                  `LMF_CNT_W-1:0] plan_cnt;
  wire    [                 `LMF_LOGN_W-1:0] plan_logn;
  wire    [                 `LMF_ADDR_W-1:0] plan_addr;
  wire    [                 `LMF_WORD_W-1:0] plan_stride;
  wire    [                  `LMF_TAG_W-1:0] plan_tag;
  wire                                       issued_valid;
  wire    [                             1:0] issued_op;
  wire    [                             1:0] done_valid;
  wire    [                             3:0] done_op;
  wire    [                             3:0] set_buserr;
  wire    [                             3:0] set_uncorr;
  wire    [                             3:0] set_residue;
  wire    [                             3:0] op_stop;
  wire                                       ops_busy;
  wire                                       twid_kill_busy;

  wire                                       walk_start;
  wire    [                  `LMF_TAG_W-1:0] walk_tag;
  wire    [                 `LMF_OPND_W-1:0] walk_opnd;
  wire    [                  `LMF_CNT_W-1:0] walk_cnt;
  wire    [                             2:0] walk_blocks_log;
  wire                                       walk_flush;
  wire                                       walk_quiet;
  wire                                       head_valid;
  wire    [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] head_pages;
  wire                                       head_err;
  wire                                       head_pop;
  wire                                       chunk_valid;
  wire                                       chunk_ready;
  wire                                       chunk_fire;
  wire    [                             1:0] chunk_op;
  wire                                       chunk_store;
  wire    [                    BUFFER_W-1:0] chunk_buffer;
  wire    [                     PAGES_W-1:0] chunk_pages;
  wire    [                 `LMF_BANK_W-1:0] chunk_bank;
  wire    [                 `LMF_ADDR_W-1:0] chunk_addr;
  wire                                       chunk_split;
  wire    [                             4:0] chunk_first_beats;
  wire    [                     BUFFERS-1:0] buffer_free;
  wire                                       plan_idle;

  wire                                       id_free_any;
  wire    [                        ID_W-1:0] id_free;
  wire                                       id_alloc;
  wire    [                    TARGET_W-1:0] id_alloc_target;
  wire    [                             4:0] id_alloc_beats;
  wire                                       r_in;
  wire                                       r_kind;
  wire    [                    TARGET_W-1:0] r_in_target;
  wire    [                             1:0] r_in_op;
  wire    [                             4:0] r_in_beat;
  wire                                       r_in_done;
  wire                                       r_in_failed;
  wire                                       r_in_burst_failed;
  wire                                       r_in_dead;
  wire                                       ids_busy;
  reg     [                             5:0] credits_reg;
  reg     [                             5:0] credits_next;
  wire                                       load_credit;

  wire                                       fill_valid;
  wire                                       fill_fire;
  wire                                       fill_slot;
  wire    [                 `LMF_ADDR_W-1:0] fill_addr;
  wire    [                             4:0] fill_beats;
  wire    [                             7:0] fill_offset;
  wire    [                             1:0] fill_drop;
  wire                                       twid_idle;
  wire                                       inval;

  wire                                       load_ready;
  wire                                       load_fire;
  reg                                        ar_second_valid_reg;
  reg     [                        AR_W-1:0] ar_second_reg;
  wire    [                        AR_W-1:0] ar_in;
  wire                                       ar_skid_ready;
  wire                                       ar_skid_valid;
  wire    [                        AR_W-1:0] ar_skid_data;
  wire    [                 `LMF_ADDR_W-1:0] split_addr;
  reg     [                             1:0] meta_op_reg              [0:BUFFERS-1];
  reg     [                     PAGES_W-1:0] meta_pages_reg           [0:BUFFERS-1];
  reg     [                 `LMF_BANK_W-1:0] meta_bank_reg            [0:BUFFERS-1];

  reg                                        r_valid_reg;
  reg                                        r_kind_reg;
  reg     [                    TARGET_W-1:0] r_target_reg;
  reg     [                             1:0] r_op_reg;
  reg     [                             3:0] r_beat_reg;
  reg                                        r_done_reg;
  reg                                        r_failed_reg;
  reg     [             `LMF_AXI_DATA_W-1:0] r_data_reg;
  reg                                        r_err_reg;
  reg                                        r_dead_reg;
  reg                                        bus_err_reg;
  reg                                        rready_reg;
  wire                                       r_key;
  wire                                       r_discard;
  wire                                       r_write;
  wire                                       r_release;
  wire                                       drain_push;
  wire    [                 CODE_BEAT_W-1:0] r_code;

  wire                                       drain_queue_valid;
  wire    [                    BUFFER_W-1:0] drain_queue_head;
  wire                                       drain_take;
  wire                                       drain_rd_valid;
  wire    [                    BUFFER_W+3:0] drain_rd_addr;
  wire                                       drain_free_valid;
  wire    [                    BUFFER_W-1:0] drain_free_index;
  wire                                       drain_done_valid;
  wire    [                             1:0] drain_done_op;
  wire    [                             3:0] drain_set_residue;
  wire                                       drain_idle;
  wire    [                 CODE_BEAT_W-1:0] buffer_rdata;
  reg     [                     BUFFERS-1:0] free_vector;
  reg                                        idle_reg;

  integer                                    buffer;

  // ---------------------------------------------------------------------------------------------
  // OPERATIONS
  // ---------------------------------------------------------------------------------------------
  assign iss_payload = {
    `LMF_UOP_CNT(iss_uop),
    `LMF_UOP_LOGN(iss_uop),
    `LMF_UOP_ADDR(iss_uop),
    `LMF_UOP_STRIDE(iss_uop),
    iss_tag
  };
  assign {plan_cnt, plan_logn, plan_addr, plan_stride, plan_tag} = plan_payload;

  lmf_dma_ops #(
      .PAYLOAD_W   (PAYLOAD_W),
      .DONE_SOURCES(2),
      .BUS_SOURCES (1),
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
      .bus_start      (load_fire),
      .bus_start_op   (chunk_op),
      .bus_end_valid  (r_key && r_done_reg && !r_dead_reg),
      .bus_end_op     (r_op_reg),
      .set_buserr     (set_buserr),
      .set_uncorr     (set_uncorr),
      .set_residue    (set_residue),
      .op_stop        (op_stop),
      .op_killed      (op_killed),
      .op_ctx         (op_ctx),
      .cpl_valid      (cpl_valid),
      .cpl_tag        (cpl_tag),
      .cpl_status     (cpl_status),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_other_busy(twid_kill_busy),
      .kill_ack       (kill_ack),
      .ctx_bursts     (ops_ctx_bursts),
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
      .plan_store       (1'b0),
      .plan_cnt         (plan_cnt),
      .plan_logn        (plan_logn),
      .plan_addr        (plan_addr),
      .plan_stride      (plan_stride),
      .plan_tag         (plan_tag),
      .op_stop          (op_stop),
      .issued_valid     (issued_valid),
      .issued_op        (issued_op),
      .set_uncorr       (set_uncorr),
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
  // TWIDDLE SLOTS
  // ---------------------------------------------------------------------------------------------
  assign inval = reg_wr_valid && (reg_addr[`LMF_AXIL_ADDR_W-1:2] == TW_INVAL_ADDR[`LMF_AXIL_ADDR_W-1:2])
      && reg_wdata[0];

  lmf_key_twid u_twid (
      .clk             (clk),
      .rst_n           (rst_n),
      .tw_req_valid    (tw_req_valid),
      .tw_req_ready    (tw_req_ready),
      .tw_req_ctx      (tw_req_ctx),
      .tw_req_addr     (tw_req_addr),
      .tw_req_beats    (tw_req_beats),
      .tw_req_q        (tw_req_q),
      .tw_req_logn     (tw_req_logn),
      .tw_rsp_valid    (tw_rsp_valid),
      .tw_rsp_slot     (tw_rsp_slot),
      .tw_slot_ready   (tw_slot_ready),
      .tw_slot_err     (tw_slot_err),
      .tw_rd_valid     (tw_rd_valid),
      .tw_rd_slot      (tw_rd_slot),
      .tw_rd_beat      (tw_rd_beat),
      .tw_rd_data      (tw_rd_data),
      .tw_rd_res       (tw_rd_res),
      .tw_rd_uncorr    (tw_rd_uncorr),
      .tw_release_valid(tw_release_valid),
      .tw_release_slot (tw_release_slot),
      .tw_release_ctx  (tw_release_ctx),
      .fill_valid      (fill_valid),
      .fill_fire       (fill_fire),
      .fill_slot       (fill_slot),
      .fill_addr       (fill_addr),
      .fill_beats      (fill_beats),
      .fill_offset     (fill_offset),
      .fill_drop       (fill_drop),
      .beat_valid      (r_valid_reg && r_kind_reg && !r_dead_reg),
      .beat_slot       (r_target_reg[TARGET_W-1]),
      .beat_index      (r_target_reg[7:0] + {4'd0, r_beat_reg}),
      .beat_code       (r_code),
      .beat_err        (r_err_reg),
      .inval           (inval),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_busy       (twid_kill_busy),
      .idle            (twid_idle)
  );

  assign reg_rdata = {`LMF_AXIL_DATA_W{1'b0}};

  // ---------------------------------------------------------------------------------------------
  // ID TABLE, CREDITS AND READ ADDRESSES
  // ---------------------------------------------------------------------------------------------
  // The second burst of a split key chunk goes first, then twiddle fills, then key chunks, so a
  // table fill waits only for a free ID, never behind the rest of a key limb.
  lmf_dma_ids #(
      .IDS     (IDS),
      .ID_W    (ID_W),
      .TARGET_W(TARGET_W)
  ) u_ids (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_any      (id_free_any),
      .free_id       (id_free),
      .alloc_valid   (id_alloc),
      .alloc_kind    (fill_fire),
      .alloc_target  (id_alloc_target),
      .alloc_owned   (!fill_fire),
      .alloc_op      (chunk_op),
      .alloc_ctx     (op_ctx[chunk_op*`LMF_CTX_W+:`LMF_CTX_W]),
      .alloc_beats   (id_alloc_beats),
      .alloc_bursts  (chunk_split ? 2'd2 : 2'd1),
      .op_killed     (op_killed),
      .unowned_drop  (fill_drop),
      .dead          (unused_id_dead),
      .ctx_bursts    (ids_ctx_bursts),
      .r_valid       (r_in),
      .r_id          (m_axi_key_rid[ID_W-1:0]),
      .r_err         (m_axi_key_rresp[1]),
      .r_last        (m_axi_key_rlast),
      .r_kind        (r_kind),
      .r_target      (r_in_target),
      .r_op          (r_in_op),
      .r_beat        (r_in_beat),
      .r_done        (r_in_done),
      .r_failed      (r_in_failed),
      .r_burst_failed(r_in_burst_failed),
      .r_dead        (r_in_dead),
      .b_valid       (1'b0),
      .b_id          ({ID_W{1'b0}}),
      .b_err         (1'b0),
      .b_op          (unused_b_op),
      .b_done        (unused_b_done),
      .b_failed      (unused_b_failed),
      .b_dead        (unused_b_dead),
      .busy          (ids_busy)
  );

  assign load_credit = ({1'b0, credits_reg} + (chunk_split ? 7'd2 : 7'd1)) <= {1'b0, CREDITS_MAX};
  assign fill_fire = fill_valid && !ar_second_valid_reg && id_free_any && ar_skid_ready
      && (credits_reg != CREDITS_MAX);
  assign load_ready = !fill_valid && !ar_second_valid_reg && id_free_any && ar_skid_ready
      && load_credit;
  assign chunk_ready = load_ready;
  assign chunk_fire = chunk_valid && chunk_ready;
  assign load_fire = chunk_fire;
  assign id_alloc = fill_fire || load_fire;
  assign id_alloc_target = fill_fire ? {fill_slot, fill_offset} : {3'b000, chunk_buffer};
  assign id_alloc_beats = fill_fire ? fill_beats : FULL_BEATS;
  assign split_addr = {chunk_addr[`LMF_ADDR_W-1:12] + PAGE_STEP, 12'd0};

  always @* begin
    credits_next = credits_reg;
    if (fill_fire) credits_next = credits_next + 6'd1;
    if (load_fire) credits_next = credits_next + (chunk_split ? 6'd2 : 6'd1);
    if (r_in && m_axi_key_rlast) credits_next = credits_next - 6'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credits_reg         <= 6'd0;
      ar_second_valid_reg <= 1'b0;
    end else begin
      credits_reg <= credits_next;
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

  assign ar_in = ar_second_valid_reg ? ar_second_reg
      : (fill_fire ? {id_free, fill_addr, 3'b000, fill_beats - 5'd1}
                   : {id_free, chunk_addr, 3'b000, chunk_first_beats - 5'd1});

  lmf_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_second_valid_reg || fill_fire || load_fire),
      .s_ready(ar_skid_ready),
      .s_data (ar_in),
      .m_valid(ar_skid_valid),
      .m_ready(m_axi_key_arready),
      .m_data (ar_skid_data)
  );

  assign m_axi_key_arvalid = ar_skid_valid && rst_n;
  assign m_axi_key_arid = {1'b0, ar_skid_data[AR_W-1-:ID_W]};
  assign m_axi_key_araddr = ar_skid_data[`LMF_AXI_LEN_W+:`LMF_ADDR_W];
  assign m_axi_key_arlen = ar_skid_data[`LMF_AXI_LEN_W-1:0];
  assign m_axi_key_arsize = AXI_SIZE_64B;
  assign m_axi_key_arburst = AXI_BURST_INCR;
  assign m_axi_key_arcache = AXI_CACHE;
  assign m_axi_key_arprot = AXI_PROT;

  // ---------------------------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------------------------
  // Key beats and twiddle beats go to different buffers, so read data is always accepted. A beat
  // is looked up as it arrives and written one cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      rready_reg  <= 1'b0;
      bus_err_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_in;
      rready_reg  <= 1'b1;
      bus_err_reg <= r_in && !r_kind && m_axi_key_rlast && r_in_burst_failed;
    end
  end

  always @(posedge clk) begin
    if (r_in) begin
      r_kind_reg   <= r_kind;
      r_target_reg <= r_in_target;
      r_op_reg     <= r_in_op;
      r_beat_reg   <= r_in_beat[3:0];
      r_done_reg   <= r_in_done;
      r_failed_reg <= r_in_failed;
      r_data_reg   <= m_axi_key_rdata;
      r_err_reg    <= m_axi_key_rresp[1];
      r_dead_reg   <= r_in_dead;
    end
  end

  assign m_axi_key_rready = rready_reg && rst_n;
  assign r_in = m_axi_key_rvalid && m_axi_key_rready;
  assign r_key = r_valid_reg && !r_kind_reg;
  // A beat of a dead burst is dropped without touching the operation table, whose entry may hold
  // a new operation by now.
  assign r_discard = r_dead_reg || op_stop[r_op_reg];
  assign r_write = r_key && !r_discard;
  assign drain_push = r_key && r_done_reg && !r_failed_reg && !r_discard;
  assign r_release = r_key && r_done_reg && (r_failed_reg || r_discard);
  // Dead table bursts are counted too, because the counter charges the bus.
  assign twid_bus_err = r_valid_reg && r_kind_reg && r_done_reg && r_failed_reg;
  assign bus_err = bus_err_reg;

  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_encode
      lmf_secded_enc u_enc (
          .data(r_data_reg[word*`LMF_WORD_W+:`LMF_WORD_W]),
          .code(r_code[word*`LMF_CODE_W+:`LMF_CODE_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // KEY BUFFERS AND DRAIN
  // ---------------------------------------------------------------------------------------------
  lmf_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFERS)
  ) u_drain_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(drain_push),
      .s_ready(unused_drain_queue_ready),
      .s_data (r_target_reg[BUFFER_W-1:0]),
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
      .rd_grant         (drain_rd_valid),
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

  lmf_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(CODE_BEAT_W)
  ) u_buffers (
      .clk  (clk),
      .re   (drain_rd_valid),
      .raddr(drain_rd_addr),
      .rdata(buffer_rdata),
      .we   (r_write),
      .waddr({r_target_reg[BUFFER_W-1:0], r_beat_reg}),
      .wdata(r_code)
  );

  // ---------------------------------------------------------------------------------------------
  // RELEASES AND STATUS EVENTS
  // ---------------------------------------------------------------------------------------------
  always @* begin
    free_vector = {BUFFERS{1'b0}};
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      if (r_release && r_target_reg[BUFFER_W-1:0] == buffer[BUFFER_W-1:0])
        free_vector[buffer] = 1'b1;
      if (drain_free_valid && drain_free_index == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
    end
  end

  assign buffer_free = free_vector;
  assign done_valid = {drain_done_valid, r_release && !r_dead_reg};
  assign done_op = {drain_done_op, r_op_reg};
  assign set_buserr = (r_key && !r_dead_reg && r_err_reg) ? (4'b0001 << r_op_reg) : 4'b0000;
  assign ctx_bursts = ops_ctx_bursts | ids_ctx_bursts;
  assign set_residue = drain_set_residue;

  // ---------------------------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) idle_reg <= 1'b0;
    else idle_reg <= !ops_busy && twid_idle && !ids_busy && (credits_reg == 6'd0);
  end

  assign key_idle = idle_reg;

  // UNUSED
  // The register bus is write only here, a reissue is handled like any other issue, the ID table
  // serves no write responses, and EXOKAY is taken as OKAY.

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top = ^{reg_rd_valid, iss_retry, chunk_store, plan_idle, drain_idle, reg_wdata[31:1],
                      reg_addr[1:0], iss_uop, r_in_beat[4], m_axi_key_rresp[0], m_axi_key_rid[5], unused_id_dead,
                      unused_b_dead, unused_b_op, unused_b_done, unused_b_failed, unused_drain_queue_ready,
                      unused_drain_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
