// Lomami-FHE engine top level: every unit wired to the others and to the block's ports.
`include "lmf_defs.vh"
`include "lmf_rel_defs.vh"

module lmf_top #(
    parameter LANES = `LMF_LANES_FULL,
    parameter PAGES = `LMF_PAGES_FULL,
    parameter MAU_EXTRA_STAGES = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite register slave
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`LMF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`LMF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`LMF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`LMF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // AXI4 data master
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

    // AXI4 key master, read only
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

    output wire irq
);

  localparam ROW_W = LANES * `LMF_LANE_W;
  localparam P = `LMF_SPM_PORTS;
  localparam X = `LMF_XLT_PORTS;
  localparam BLOCK_W = `LMF_BLOCK_PAGES * `LMF_PAGE_W;
  localparam [ROW_W-1:0] ZERO_ROW = 0;

  // =====================================================================
  // REGISTER BUS
  // =====================================================================
  wire                               reg_wr_valid;
  wire                               reg_rd_valid;
  wire [       `LMF_AXIL_ADDR_W-1:0] reg_addr;
  wire [       `LMF_AXIL_DATA_W-1:0] reg_wdata;
  wire [       `LMF_AXIL_DATA_W-1:0] ctx_reg_rdata;
  wire [       `LMF_AXIL_DATA_W-1:0] cmd_reg_rdata;
  wire [       `LMF_AXIL_DATA_W-1:0] key_reg_rdata;
  wire [       `LMF_AXIL_DATA_W-1:0] rel_reg_rdata;

  // =====================================================================
  // STATUS AND JOB CONTROL
  // =====================================================================
  wire                               spm_init_done;
  wire                               dma_idle;
  wire                               key_idle;
  wire                               ring_idle;
  wire                               rel_fatal;
  wire                               rec_evt_valid;
  wire [             `LMF_CTX_W-1:0] rec_evt_ctx;
  wire                               rec_evt_fault;
  wire [              `LMF_CTXS-1:0] ctx_halt;
  wire [              `LMF_CTXS-1:0] job_active;
  wire [           `LMF_CTXS*32-1:0] wdog_budget;
  wire [`LMF_CTXS*4*`LMF_ADDR_W-1:0] ctx_window;
  wire [              `LMF_CTXS-1:0] sb_ctx_empty;
  wire [              `LMF_CTXS-1:0] sb_ctx_credit;
  wire [              `LMF_CTXS-1:0] cmd_ctx_idle;

  wire                               adm_req_valid;
  wire                               adm_req_ready;
  wire [             `LMF_CTX_W-1:0] adm_req_ctx;
  wire [                       11:0] adm_req_pages;
  wire                               jend_valid;
  wire [             `LMF_CTX_W-1:0] jend_ctx;
  wire                               jrel_valid;
  wire                               jrel_ready;
  wire [             `LMF_CTX_W-1:0] jrel_ctx;
  wire                               jrel_done;

  // ring traffic
  wire                               ring_req_valid;
  wire                               ring_req_ready;
  wire                               ring_req_write;
  wire [             `LMF_CTX_W-1:0] ring_req_ctx;
  wire [                        1:0] ring_req_kind;
  wire [            `LMF_ADDR_W-1:0] ring_req_addr;
  wire [                        4:0] ring_req_beats;
  wire [            `LMF_DESC_W-1:0] ring_req_wdata;
  wire                               ring_rsp_valid;
  wire [             `LMF_CTX_W-1:0] ring_rsp_ctx;
  wire [                        1:0] ring_rsp_kind;
  wire [            `LMF_DESC_W-1:0] ring_rsp_data;
  wire                               ring_rsp_last;
  wire                               ring_rsp_err;

  // descriptors and parameters
  wire                               desc_valid;
  wire                               desc_ready;
  wire [             `LMF_CTX_W-1:0] desc_ctx;
  wire [            `LMF_DESC_W-1:0] desc_data;
  wire                               prm_wr_valid;
  wire [             `LMF_CTX_W-1:0] prm_wr_ctx;
  wire [                        4:0] prm_wr_beat;
  wire [            `LMF_DESC_W-1:0] prm_wr_data;

  // =====================================================================
  // MICRO-OPERATIONS
  // =====================================================================
  wire                               disp_valid;
  wire                               disp_ready;
  wire [             `LMF_UOP_W-1:0] disp_uop;

  wire                               bind_valid;
  wire                               bind_ready;
  wire [             `LMF_TAG_W-1:0] bind_tag;
  wire [             `LMF_UOP_W-1:0] bind_uop;
  wire                               bound_valid;
  wire [             `LMF_TAG_W-1:0] bound_tag;
  wire                               bind_err;
  wire [           `LMF_FAULT_W-1:0] bind_err_code;
  wire                               rsv_req_valid;
  wire                               rsv_req_ready;
  wire [             `LMF_TAG_W-1:0] rsv_req_tag;
  wire                               rsv_rsp_valid;
  wire                               rsv_rsp_fit;
  wire                               rsv_rsp_final;
  wire                               ret_valid;
  wire [             `LMF_TAG_W-1:0] ret_tag;
  wire                               ret_commit;

  // issue and completion, one set per unit kind
  wire                               mau_iss_valid;
  wire                               mau_iss_ready;
  wire [             `LMF_UOP_W-1:0] mau_iss_uop;
  wire [             `LMF_TAG_W-1:0] mau_iss_tag;
  wire                               mau_iss_retry;
  wire                               mau_cpl_valid;
  wire [             `LMF_TAG_W-1:0] mau_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] mau_cpl_status;

  wire                               ntt_iss_valid;
  wire                               ntt_iss_ready;
  wire [             `LMF_UOP_W-1:0] ntt_iss_uop;
  wire [             `LMF_TAG_W-1:0] ntt_iss_tag;
  wire                               ntt_iss_retry;
  wire                               ntt_cpl_valid;
  wire [             `LMF_TAG_W-1:0] ntt_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] ntt_cpl_status;

  wire                               perm_iss_valid;
  wire                               perm_iss_ready;
  wire [             `LMF_UOP_W-1:0] perm_iss_uop;
  wire [             `LMF_TAG_W-1:0] perm_iss_tag;
  wire                               perm_iss_retry;
  wire                               perm_cpl_valid;
  wire [             `LMF_TAG_W-1:0] perm_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] perm_cpl_status;

  wire                               scale_iss_valid;
  wire                               scale_iss_ready;
  wire [             `LMF_UOP_W-1:0] scale_iss_uop;
  wire [             `LMF_TAG_W-1:0] scale_iss_tag;
  wire                               scale_iss_retry;
  wire                               scale_cpl_valid;
  wire [             `LMF_TAG_W-1:0] scale_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] scale_cpl_status;

  wire                               dma_iss_valid;
  wire                               dma_iss_ready;
  wire [             `LMF_UOP_W-1:0] dma_iss_uop;
  wire [             `LMF_TAG_W-1:0] dma_iss_tag;
  wire                               dma_iss_retry;
  wire                               dma_cpl_valid;
  wire [             `LMF_TAG_W-1:0] dma_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] dma_cpl_status;

  wire                               key_iss_valid;
  wire                               key_iss_ready;
  wire [             `LMF_UOP_W-1:0] key_iss_uop;
  wire [             `LMF_TAG_W-1:0] key_iss_tag;
  wire                               key_iss_retry;
  wire                               key_cpl_valid;
  wire [             `LMF_TAG_W-1:0] key_cpl_tag;
  wire [          `LMF_STATUS_W-1:0] key_cpl_status;

  // =====================================================================
  // TRANSLATION PORTS (flat, port XLT_P_* of the memory manager)
  // =====================================================================
  wire [                      X-1:0] xlt_req_valid;
  wire [                      X-1:0] xlt_req_ready;
  wire [           X*`LMF_TAG_W-1:0] xlt_req_tag;
  wire [          X*`LMF_OPND_W-1:0] xlt_req_opnd;
  wire [           X*`LMF_CNT_W-1:0] xlt_req_limb;
  wire [     X*`LMF_BLOCK_IDX_W-1:0] xlt_req_block;
  wire [                      X-1:0] xlt_rsp_valid;
  wire [              X*BLOCK_W-1:0] xlt_rsp_pages;
  wire [                      X-1:0] xlt_rsp_err;

  // =====================================================================
  // SCRATCHPAD PORTS (flat, port SPM_P_* of the scratchpad)
  // =====================================================================
  wire [                      P-1:0] spm_req_valid;
  wire [                      P-1:0] spm_req_ready;
  wire [                      P-1:0] spm_req_write;
  wire [          P*`LMF_BANK_W-1:0] spm_req_bank;
  wire [          P*`LMF_PAGE_W-1:0] spm_req_page;
  wire [                P*LANES-1:0] spm_req_wen;
  wire [                P*ROW_W-1:0] spm_req_wdata;
  // Read ports ignore the write check and write ports ignore read data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                      P-1:0] spm_rsp_valid;
  wire [                P*ROW_W-1:0] spm_rsp_rdata;
  wire [                      P-1:0] spm_wr_err;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      LANES*`LMF_PAGE_W-1:0] perm_wr_lane_page;
  wire                               spm_evt_corrected;
  wire                               scrub_err_valid;
  wire [            `LMF_PAGE_W-1:0] scrub_err_page;

  // read ports write nothing
  assign spm_req_wen[`LMF_SPM_P_MAU_RD0*LANES+:LANES]    = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_MAU_RD1*LANES+:LANES]    = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_MAU_RD2*LANES+:LANES]    = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_NTT_RD*LANES+:LANES]     = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_PERM_RD*LANES+:LANES]    = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_SCALE_RD*LANES+:LANES]   = {LANES{1'b0}};
  assign spm_req_wen[`LMF_SPM_P_DMA_RD*LANES+:LANES]     = {LANES{1'b0}};
  assign spm_req_wdata[`LMF_SPM_P_MAU_RD0*ROW_W+:ROW_W]  = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_MAU_RD1*ROW_W+:ROW_W]  = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_MAU_RD2*ROW_W+:ROW_W]  = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_NTT_RD*ROW_W+:ROW_W]   = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_PERM_RD*ROW_W+:ROW_W]  = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_SCALE_RD*ROW_W+:ROW_W] = ZERO_ROW;
  assign spm_req_wdata[`LMF_SPM_P_DMA_RD*ROW_W+:ROW_W]   = ZERO_ROW;

  // =====================================================================
  // TWIDDLE SERVICE
  // =====================================================================
  wire                           tw_req_valid;
  wire                           tw_req_ready;
  wire [         `LMF_CTX_W-1:0] tw_req_ctx;
  wire [        `LMF_ADDR_W-1:0] tw_req_addr;
  wire [                    7:0] tw_req_beats;
  wire [        `LMF_WORD_W-1:0] tw_req_q;
  wire [        `LMF_LOGN_W-1:0] tw_req_logn;
  wire                           tw_rsp_valid;
  wire                           tw_rsp_slot;
  wire [                    1:0] tw_slot_ready;
  wire [                    1:0] tw_slot_err;
  wire                           tw_rd_valid;
  wire                           tw_rd_slot;
  wire [                    7:0] tw_rd_beat;
  wire [    `LMF_AXI_DATA_W-1:0] tw_rd_data;
  wire [      16*`LMF_RES_W-1:0] tw_rd_res;
  wire                           tw_rd_uncorr;
  wire                           tw_release_valid;
  wire                           tw_release_slot;
  wire [         `LMF_CTX_W-1:0] tw_release_ctx;

  // =====================================================================
  // FAULTS AND KILL
  // =====================================================================
  wire                           kill_valid;
  wire [         `LMF_CTX_W-1:0] kill_ctx;
  wire [       `LMF_FAULT_W-1:0] kill_code;
  wire                           kill_done;
  wire [`LMF_REL_KILL_UNITS-1:0] kill_ack_units;
  wire [          `LMF_CTXS-1:0] fault_wait;
  wire [          `LMF_CTXS-1:0] dma_ctx_bursts;
  wire [          `LMF_CTXS-1:0] key_ctx_bursts;
  wire                           twid_bus_err;
  wire [                    1:0] dma_bus_err;
  wire                           key_bus_err;

  wire                           ctx_flt_valid;
  wire [         `LMF_CTX_W-1:0] ctx_flt_ctx;
  wire [       `LMF_FAULT_W-1:0] ctx_flt_code;
  wire [                   31:0] ctx_flt_info;
  wire                           cmd_fault_valid;
  wire [         `LMF_CTX_W-1:0] cmd_fault_ctx;
  wire [       `LMF_FAULT_W-1:0] cmd_fault_code;
  wire [                   31:0] cmd_fault_info;
  wire                           sb_flt_valid;
  wire [         `LMF_CTX_W-1:0] sb_flt_ctx;
  wire [       `LMF_FAULT_W-1:0] sb_flt_code;
  wire [                   31:0] sb_flt_info;
  wire                           mmu_flt_valid;
  wire [         `LMF_CTX_W-1:0] mmu_flt_ctx;
  wire [       `LMF_FAULT_W-1:0] mmu_flt_code;
  wire [                   31:0] mmu_flt_info;
  wire                           mmu_fatal;
  // Kept for the testbench. The reliability unit counts retries from the completion taps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   11:0] mmu_free_pages;
  wire                           sb_evt_retry;
  wire                           sb_evt_retire_clean;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                           own_req_valid;
  wire [        `LMF_PAGE_W-1:0] own_req_page;
  wire                           own_rsp_valid;
  wire [         `LMF_CTX_W-1:0] own_rsp_ctx;
  wire                           own_rsp_committed;
  wire                           own_rsp_owned;

  // =====================================================================
  // HOST INTERFACE
  // =====================================================================
  lmf_host_top u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr_valid  (reg_wr_valid),
      .reg_rd_valid  (reg_rd_valid),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .ctx_reg_rdata (ctx_reg_rdata),
      .cmd_reg_rdata (cmd_reg_rdata),
      .key_reg_rdata (key_reg_rdata),
      .rel_reg_rdata (rel_reg_rdata),
      .spm_init_done (spm_init_done),
      .dma_idle      (dma_idle),
      .key_idle      (key_idle),
      .ring_idle     (ring_idle),
      .rel_fatal     (rel_fatal),
      .rec_evt_valid (rec_evt_valid),
      .rec_evt_ctx   (rec_evt_ctx),
      .rec_evt_fault (rec_evt_fault),
      .ctx_halt      (ctx_halt),
      .irq           (irq)
  );

  // =====================================================================
  // CONTEXT MANAGER
  // =====================================================================
  lmf_ctx_top u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr_valid  (reg_wr_valid),
      .reg_rd_valid  (reg_rd_valid),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_rdata     (ctx_reg_rdata),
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
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_ctx      (desc_ctx),
      .desc_data     (desc_data),
      .cmd_ctx_idle  (cmd_ctx_idle),
      .prm_wr_valid  (prm_wr_valid),
      .prm_wr_ctx    (prm_wr_ctx),
      .prm_wr_beat   (prm_wr_beat),
      .prm_wr_data   (prm_wr_data),
      .adm_req_valid (adm_req_valid),
      .adm_req_ready (adm_req_ready),
      .adm_req_ctx   (adm_req_ctx),
      .adm_req_pages (adm_req_pages),
      .jend_valid    (jend_valid),
      .jend_ctx      (jend_ctx),
      .jrel_valid    (jrel_valid),
      .jrel_ready    (jrel_ready),
      .jrel_ctx      (jrel_ctx),
      .jrel_done     (jrel_done),
      .job_active    (job_active),
      .wdog_budget   (wdog_budget),
      .ctx_window    (ctx_window),
      .sb_ctx_empty  (sb_ctx_empty),
      .spm_init_done (spm_init_done),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_code     (kill_code),
      .kill_ack      (kill_ack_units[`LMF_REL_KU_CTX]),
      .kill_done     (kill_done),
      .fault_wait    (fault_wait),
      .unit_bursts   (dma_ctx_bursts | key_ctx_bursts),
      .flt_valid     (ctx_flt_valid),
      .flt_ctx       (ctx_flt_ctx),
      .flt_code      (ctx_flt_code),
      .flt_info      (ctx_flt_info),
      .ctx_halt      (ctx_halt),
      .ring_idle     (ring_idle),
      .rec_evt_valid (rec_evt_valid),
      .rec_evt_ctx   (rec_evt_ctx),
      .rec_evt_fault (rec_evt_fault)
  );

  // =====================================================================
  // COMMAND EXPANDER
  // =====================================================================
  lmf_cmd_top #(
      .LANES(LANES)
  ) u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_wr_valid   (reg_wr_valid),
      .reg_rd_valid   (reg_rd_valid),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_rdata      (cmd_reg_rdata),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_ctx       (desc_ctx),
      .desc_data      (desc_data),
      .cmd_ctx_idle   (cmd_ctx_idle),
      .prm_wr_valid   (prm_wr_valid),
      .prm_wr_ctx     (prm_wr_ctx),
      .prm_wr_beat    (prm_wr_beat),
      .prm_wr_data    (prm_wr_data),
      .ctx_window     (ctx_window),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_uop       (disp_uop),
      .sb_ctx_credit  (sb_ctx_credit),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_ack       (kill_ack_units[`LMF_REL_KU_CMD]),
      .cmd_fault_valid(cmd_fault_valid),
      .cmd_fault_ctx  (cmd_fault_ctx),
      .cmd_fault_code (cmd_fault_code),
      .cmd_fault_info (cmd_fault_info)
  );

  // =====================================================================
  // SCOREBOARD
  // =====================================================================
  lmf_sb_top u_sb (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (disp_valid),
      .disp_ready      (disp_ready),
      .disp_uop        (disp_uop),
      .sb_ctx_credit   (sb_ctx_credit),
      .sb_ctx_empty    (sb_ctx_empty),
      .mau_iss_valid   (mau_iss_valid),
      .mau_iss_ready   (mau_iss_ready),
      .mau_iss_uop     (mau_iss_uop),
      .mau_iss_tag     (mau_iss_tag),
      .mau_iss_retry   (mau_iss_retry),
      .mau_cpl_valid   (mau_cpl_valid),
      .mau_cpl_tag     (mau_cpl_tag),
      .mau_cpl_status  (mau_cpl_status),
      .ntt_iss_valid   (ntt_iss_valid),
      .ntt_iss_ready   (ntt_iss_ready),
      .ntt_iss_uop     (ntt_iss_uop),
      .ntt_iss_tag     (ntt_iss_tag),
      .ntt_iss_retry   (ntt_iss_retry),
      .ntt_cpl_valid   (ntt_cpl_valid),
      .ntt_cpl_tag     (ntt_cpl_tag),
      .ntt_cpl_status  (ntt_cpl_status),
      .perm_iss_valid  (perm_iss_valid),
      .perm_iss_ready  (perm_iss_ready),
      .perm_iss_uop    (perm_iss_uop),
      .perm_iss_tag    (perm_iss_tag),
      .perm_iss_retry  (perm_iss_retry),
      .perm_cpl_valid  (perm_cpl_valid),
      .perm_cpl_tag    (perm_cpl_tag),
      .perm_cpl_status (perm_cpl_status),
      .scale_iss_valid (scale_iss_valid),
      .scale_iss_ready (scale_iss_ready),
      .scale_iss_uop   (scale_iss_uop),
      .scale_iss_tag   (scale_iss_tag),
      .scale_iss_retry (scale_iss_retry),
      .scale_cpl_valid (scale_cpl_valid),
      .scale_cpl_tag   (scale_cpl_tag),
      .scale_cpl_status(scale_cpl_status),
      .dma_iss_valid   (dma_iss_valid),
      .dma_iss_ready   (dma_iss_ready),
      .dma_iss_uop     (dma_iss_uop),
      .dma_iss_tag     (dma_iss_tag),
      .dma_iss_retry   (dma_iss_retry),
      .dma_cpl_valid   (dma_cpl_valid),
      .dma_cpl_tag     (dma_cpl_tag),
      .dma_cpl_status  (dma_cpl_status),
      .key_iss_valid   (key_iss_valid),
      .key_iss_ready   (key_iss_ready),
      .key_iss_uop     (key_iss_uop),
      .key_iss_tag     (key_iss_tag),
      .key_iss_retry   (key_iss_retry),
      .key_cpl_valid   (key_cpl_valid),
      .key_cpl_tag     (key_cpl_tag),
      .key_cpl_status  (key_cpl_status),
      .bind_valid      (bind_valid),
      .bind_ready      (bind_ready),
      .bind_tag        (bind_tag),
      .bind_uop        (bind_uop),
      .bound_valid     (bound_valid),
      .bound_tag       (bound_tag),
      .bind_err        (bind_err),
      .bind_err_code   (bind_err_code),
      .rsv_req_valid   (rsv_req_valid),
      .rsv_req_ready   (rsv_req_ready),
      .rsv_req_tag     (rsv_req_tag),
      .rsv_rsp_valid   (rsv_rsp_valid),
      .rsv_rsp_fit     (rsv_rsp_fit),
      .rsv_rsp_final   (rsv_rsp_final),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_commit      (ret_commit),
      .jend_valid      (jend_valid),
      .jend_ctx        (jend_ctx),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack_units[`LMF_REL_KU_SB]),
      .flt_valid       (sb_flt_valid),
      .flt_ctx         (sb_flt_ctx),
      .flt_code        (sb_flt_code),
      .flt_info        (sb_flt_info),
      .evt_retry       (sb_evt_retry),
      .evt_retire_clean(sb_evt_retire_clean)
  );

  // =====================================================================
  // MEMORY MANAGER
  // =====================================================================
  lmf_mmu_top #(
      .PAGES(PAGES),
      .LANES(LANES)
  ) u_mmu (
      .clk              (clk),
      .rst_n            (rst_n),
      .bind_valid       (bind_valid),
      .bind_ready       (bind_ready),
      .bind_tag         (bind_tag),
      .bind_uop         (bind_uop),
      .bound_valid      (bound_valid),
      .bound_tag        (bound_tag),
      .bind_err         (bind_err),
      .bind_err_code    (bind_err_code),
      .rsv_req_valid    (rsv_req_valid),
      .rsv_req_ready    (rsv_req_ready),
      .rsv_req_tag      (rsv_req_tag),
      .rsv_rsp_valid    (rsv_rsp_valid),
      .rsv_rsp_fit      (rsv_rsp_fit),
      .rsv_rsp_final    (rsv_rsp_final),
      .ret_valid        (ret_valid),
      .ret_tag          (ret_tag),
      .ret_commit       (ret_commit),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag),
      .xlt_req_opnd     (xlt_req_opnd),
      .xlt_req_limb     (xlt_req_limb),
      .xlt_req_block    (xlt_req_block),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
      .adm_req_valid    (adm_req_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_ctx      (adm_req_ctx),
      .adm_req_pages    (adm_req_pages),
      .jrel_valid       (jrel_valid),
      .jrel_ready       (jrel_ready),
      .jrel_ctx         (jrel_ctx),
      .jrel_done        (jrel_done),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack_units[`LMF_REL_KU_MMU]),
      .own_req_valid    (own_req_valid),
      .own_req_page     (own_req_page),
      .own_rsp_valid    (own_rsp_valid),
      .own_rsp_ctx      (own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned    (own_rsp_owned),
      .flt_valid        (mmu_flt_valid),
      .flt_ctx          (mmu_flt_ctx),
      .flt_code         (mmu_flt_code),
      .flt_info         (mmu_flt_info),
      .fatal            (mmu_fatal),
      .free_pages       (mmu_free_pages)
  );

  // =====================================================================
  // SCRATCHPAD
  // =====================================================================
  lmf_spm_top #(
      .LANES(LANES),
      .PAGES(PAGES)
  ) u_spm (
      .clk              (clk),
      .rst_n            (rst_n),
      .spm_req_valid    (spm_req_valid),
      .spm_req_ready    (spm_req_ready),
      .spm_req_write    (spm_req_write),
      .spm_req_bank     (spm_req_bank),
      .spm_req_page     (spm_req_page),
      .spm_req_wen      (spm_req_wen),
      .spm_req_wdata    (spm_req_wdata),
      .spm_rsp_valid    (spm_rsp_valid),
      .spm_rsp_rdata    (spm_rsp_rdata),
      .spm_wr_err       (spm_wr_err),
      .perm_wr_lane_page(perm_wr_lane_page),
      .spm_init_done    (spm_init_done),
      .spm_evt_corrected(spm_evt_corrected),
      .scrub_err_valid  (scrub_err_valid),
      .scrub_err_page   (scrub_err_page)
  );

  // =====================================================================
  // DATA DMA
  // =====================================================================
  lmf_dma_top #(
      .LANES(LANES)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid         (dma_iss_valid),
      .iss_ready         (dma_iss_ready),
      .iss_uop           (dma_iss_uop),
      .iss_tag           (dma_iss_tag),
      .iss_retry         (dma_iss_retry),
      .cpl_valid         (dma_cpl_valid),
      .cpl_tag           (dma_cpl_tag),
      .cpl_status        (dma_cpl_status),
      .xlt_req_valid     (xlt_req_valid[`LMF_XLT_P_DMA]),
      .xlt_req_ready     (xlt_req_ready[`LMF_XLT_P_DMA]),
      .xlt_req_tag       (xlt_req_tag[`LMF_XLT_P_DMA*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd      (xlt_req_opnd[`LMF_XLT_P_DMA*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb      (xlt_req_limb[`LMF_XLT_P_DMA*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block     (xlt_req_block[`LMF_XLT_P_DMA*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid     (xlt_rsp_valid[`LMF_XLT_P_DMA]),
      .xlt_rsp_pages     (xlt_rsp_pages[`LMF_XLT_P_DMA*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err       (xlt_rsp_err[`LMF_XLT_P_DMA]),
      .spm_rd_req_valid  (spm_req_valid[`LMF_SPM_P_DMA_RD]),
      .spm_rd_req_ready  (spm_req_ready[`LMF_SPM_P_DMA_RD]),
      .spm_rd_req_write  (spm_req_write[`LMF_SPM_P_DMA_RD]),
      .spm_rd_req_bank   (spm_req_bank[`LMF_SPM_P_DMA_RD*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd_req_page   (spm_req_page[`LMF_SPM_P_DMA_RD*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd_rsp_valid  (spm_rsp_valid[`LMF_SPM_P_DMA_RD]),
      .spm_rd_rsp_rdata  (spm_rsp_rdata[`LMF_SPM_P_DMA_RD*ROW_W+:ROW_W]),
      .spm_wr_req_valid  (spm_req_valid[`LMF_SPM_P_DMA_WR]),
      .spm_wr_req_ready  (spm_req_ready[`LMF_SPM_P_DMA_WR]),
      .spm_wr_req_write  (spm_req_write[`LMF_SPM_P_DMA_WR]),
      .spm_wr_req_bank   (spm_req_bank[`LMF_SPM_P_DMA_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page   (spm_req_page[`LMF_SPM_P_DMA_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen    (spm_req_wen[`LMF_SPM_P_DMA_WR*LANES+:LANES]),
      .spm_wr_req_wdata  (spm_req_wdata[`LMF_SPM_P_DMA_WR*ROW_W+:ROW_W]),
      .spm_wr_err        (spm_wr_err[`LMF_SPM_P_DMA_WR]),
      .ring_req_valid    (ring_req_valid),
      .ring_req_ready    (ring_req_ready),
      .ring_req_write    (ring_req_write),
      .ring_req_ctx      (ring_req_ctx),
      .ring_req_kind     (ring_req_kind),
      .ring_req_addr     (ring_req_addr),
      .ring_req_beats    (ring_req_beats),
      .ring_req_wdata    (ring_req_wdata),
      .ring_rsp_valid    (ring_rsp_valid),
      .ring_rsp_ctx      (ring_rsp_ctx),
      .ring_rsp_kind     (ring_rsp_kind),
      .ring_rsp_data     (ring_rsp_data),
      .ring_rsp_last     (ring_rsp_last),
      .ring_rsp_err      (ring_rsp_err),
      .m_axi_data_awvalid(m_axi_data_awvalid),
      .m_axi_data_awready(m_axi_data_awready),
      .m_axi_data_awid   (m_axi_data_awid),
      .m_axi_data_awaddr (m_axi_data_awaddr),
      .m_axi_data_awlen  (m_axi_data_awlen),
      .m_axi_data_awsize (m_axi_data_awsize),
      .m_axi_data_awburst(m_axi_data_awburst),
      .m_axi_data_awcache(m_axi_data_awcache),
      .m_axi_data_awprot (m_axi_data_awprot),
      .m_axi_data_wvalid (m_axi_data_wvalid),
      .m_axi_data_wready (m_axi_data_wready),
      .m_axi_data_wdata  (m_axi_data_wdata),
      .m_axi_data_wstrb  (m_axi_data_wstrb),
      .m_axi_data_wlast  (m_axi_data_wlast),
      .m_axi_data_bvalid (m_axi_data_bvalid),
      .m_axi_data_bready (m_axi_data_bready),
      .m_axi_data_bid    (m_axi_data_bid),
      .m_axi_data_bresp  (m_axi_data_bresp),
      .m_axi_data_arvalid(m_axi_data_arvalid),
      .m_axi_data_arready(m_axi_data_arready),
      .m_axi_data_arid   (m_axi_data_arid),
      .m_axi_data_araddr (m_axi_data_araddr),
      .m_axi_data_arlen  (m_axi_data_arlen),
      .m_axi_data_arsize (m_axi_data_arsize),
      .m_axi_data_arburst(m_axi_data_arburst),
      .m_axi_data_arcache(m_axi_data_arcache),
      .m_axi_data_arprot (m_axi_data_arprot),
      .m_axi_data_rvalid (m_axi_data_rvalid),
      .m_axi_data_rready (m_axi_data_rready),
      .m_axi_data_rid    (m_axi_data_rid),
      .m_axi_data_rdata  (m_axi_data_rdata),
      .m_axi_data_rresp  (m_axi_data_rresp),
      .m_axi_data_rlast  (m_axi_data_rlast),
      .kill_valid        (kill_valid),
      .kill_ctx          (kill_ctx),
      .kill_ack          (kill_ack_units[`LMF_REL_KU_DMA]),
      .ctx_bursts        (dma_ctx_bursts),
      .bus_err           (dma_bus_err),
      .dma_idle          (dma_idle)
  );

  // =====================================================================
  // KEY AND TWIDDLE STREAMER
  // =====================================================================
  lmf_key_top #(
      .LANES(LANES)
  ) u_key (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (key_iss_valid),
      .iss_ready        (key_iss_ready),
      .iss_uop          (key_iss_uop),
      .iss_tag          (key_iss_tag),
      .iss_retry        (key_iss_retry),
      .cpl_valid        (key_cpl_valid),
      .cpl_tag          (key_cpl_tag),
      .cpl_status       (key_cpl_status),
      .xlt_req_valid    (xlt_req_valid[`LMF_XLT_P_KEY]),
      .xlt_req_ready    (xlt_req_ready[`LMF_XLT_P_KEY]),
      .xlt_req_tag      (xlt_req_tag[`LMF_XLT_P_KEY*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd     (xlt_req_opnd[`LMF_XLT_P_KEY*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb     (xlt_req_limb[`LMF_XLT_P_KEY*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block    (xlt_req_block[`LMF_XLT_P_KEY*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid    (xlt_rsp_valid[`LMF_XLT_P_KEY]),
      .xlt_rsp_pages    (xlt_rsp_pages[`LMF_XLT_P_KEY*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err      (xlt_rsp_err[`LMF_XLT_P_KEY]),
      .spm_wr_req_valid (spm_req_valid[`LMF_SPM_P_KEY_WR]),
      .spm_wr_req_ready (spm_req_ready[`LMF_SPM_P_KEY_WR]),
      .spm_wr_req_write (spm_req_write[`LMF_SPM_P_KEY_WR]),
      .spm_wr_req_bank  (spm_req_bank[`LMF_SPM_P_KEY_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page  (spm_req_page[`LMF_SPM_P_KEY_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen   (spm_req_wen[`LMF_SPM_P_KEY_WR*LANES+:LANES]),
      .spm_wr_req_wdata (spm_req_wdata[`LMF_SPM_P_KEY_WR*ROW_W+:ROW_W]),
      .spm_wr_err       (spm_wr_err[`LMF_SPM_P_KEY_WR]),
      .tw_req_valid     (tw_req_valid),
      .tw_req_ready     (tw_req_ready),
      .tw_req_ctx       (tw_req_ctx),
      .tw_req_addr      (tw_req_addr),
      .tw_req_beats     (tw_req_beats),
      .tw_req_q         (tw_req_q),
      .tw_req_logn      (tw_req_logn),
      .tw_rsp_valid     (tw_rsp_valid),
      .tw_rsp_slot      (tw_rsp_slot),
      .tw_slot_ready    (tw_slot_ready),
      .tw_slot_err      (tw_slot_err),
      .tw_rd_valid      (tw_rd_valid),
      .tw_rd_slot       (tw_rd_slot),
      .tw_rd_beat       (tw_rd_beat),
      .tw_rd_data       (tw_rd_data),
      .tw_rd_res        (tw_rd_res),
      .tw_rd_uncorr     (tw_rd_uncorr),
      .tw_release_valid (tw_release_valid),
      .tw_release_slot  (tw_release_slot),
      .tw_release_ctx   (tw_release_ctx),
      .reg_wr_valid     (reg_wr_valid),
      .reg_rd_valid     (reg_rd_valid),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_rdata        (key_reg_rdata),
      .m_axi_key_arvalid(m_axi_key_arvalid),
      .m_axi_key_arready(m_axi_key_arready),
      .m_axi_key_arid   (m_axi_key_arid),
      .m_axi_key_araddr (m_axi_key_araddr),
      .m_axi_key_arlen  (m_axi_key_arlen),
      .m_axi_key_arsize (m_axi_key_arsize),
      .m_axi_key_arburst(m_axi_key_arburst),
      .m_axi_key_arcache(m_axi_key_arcache),
      .m_axi_key_arprot (m_axi_key_arprot),
      .m_axi_key_rvalid (m_axi_key_rvalid),
      .m_axi_key_rready (m_axi_key_rready),
      .m_axi_key_rid    (m_axi_key_rid),
      .m_axi_key_rdata  (m_axi_key_rdata),
      .m_axi_key_rresp  (m_axi_key_rresp),
      .m_axi_key_rlast  (m_axi_key_rlast),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack_units[`LMF_REL_KU_KEY]),
      .ctx_bursts       (key_ctx_bursts),
      .twid_bus_err     (twid_bus_err),
      .bus_err          (key_bus_err),
      .key_idle         (key_idle)
  );

  // =====================================================================
  // MODULAR ARITHMETIC UNIT
  // =====================================================================
  lmf_mau_top #(
      .LANES            (LANES),
      .LANE_EXTRA_STAGES(MAU_EXTRA_STAGES)
  ) u_mau (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (mau_iss_valid),
      .iss_ready        (mau_iss_ready),
      .iss_uop          (mau_iss_uop),
      .iss_tag          (mau_iss_tag),
      .iss_retry        (mau_iss_retry),
      .cpl_valid        (mau_cpl_valid),
      .cpl_tag          (mau_cpl_tag),
      .cpl_status       (mau_cpl_status),
      .xlt_req_valid    (xlt_req_valid[`LMF_XLT_P_MAU]),
      .xlt_req_ready    (xlt_req_ready[`LMF_XLT_P_MAU]),
      .xlt_req_tag      (xlt_req_tag[`LMF_XLT_P_MAU*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd     (xlt_req_opnd[`LMF_XLT_P_MAU*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb     (xlt_req_limb[`LMF_XLT_P_MAU*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block    (xlt_req_block[`LMF_XLT_P_MAU*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid    (xlt_rsp_valid[`LMF_XLT_P_MAU]),
      .xlt_rsp_pages    (xlt_rsp_pages[`LMF_XLT_P_MAU*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err      (xlt_rsp_err[`LMF_XLT_P_MAU]),
      .spm_rd0_req_valid(spm_req_valid[`LMF_SPM_P_MAU_RD0]),
      .spm_rd0_req_ready(spm_req_ready[`LMF_SPM_P_MAU_RD0]),
      .spm_rd0_req_write(spm_req_write[`LMF_SPM_P_MAU_RD0]),
      .spm_rd0_req_bank (spm_req_bank[`LMF_SPM_P_MAU_RD0*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd0_req_page (spm_req_page[`LMF_SPM_P_MAU_RD0*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd0_rsp_valid(spm_rsp_valid[`LMF_SPM_P_MAU_RD0]),
      .spm_rd0_rsp_rdata(spm_rsp_rdata[`LMF_SPM_P_MAU_RD0*ROW_W+:ROW_W]),
      .spm_rd1_req_valid(spm_req_valid[`LMF_SPM_P_MAU_RD1]),
      .spm_rd1_req_ready(spm_req_ready[`LMF_SPM_P_MAU_RD1]),
      .spm_rd1_req_write(spm_req_write[`LMF_SPM_P_MAU_RD1]),
      .spm_rd1_req_bank (spm_req_bank[`LMF_SPM_P_MAU_RD1*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd1_req_page (spm_req_page[`LMF_SPM_P_MAU_RD1*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd1_rsp_valid(spm_rsp_valid[`LMF_SPM_P_MAU_RD1]),
      .spm_rd1_rsp_rdata(spm_rsp_rdata[`LMF_SPM_P_MAU_RD1*ROW_W+:ROW_W]),
      .spm_rd2_req_valid(spm_req_valid[`LMF_SPM_P_MAU_RD2]),
      .spm_rd2_req_ready(spm_req_ready[`LMF_SPM_P_MAU_RD2]),
      .spm_rd2_req_write(spm_req_write[`LMF_SPM_P_MAU_RD2]),
      .spm_rd2_req_bank (spm_req_bank[`LMF_SPM_P_MAU_RD2*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd2_req_page (spm_req_page[`LMF_SPM_P_MAU_RD2*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd2_rsp_valid(spm_rsp_valid[`LMF_SPM_P_MAU_RD2]),
      .spm_rd2_rsp_rdata(spm_rsp_rdata[`LMF_SPM_P_MAU_RD2*ROW_W+:ROW_W]),
      .spm_wr_req_valid (spm_req_valid[`LMF_SPM_P_MAU_WR]),
      .spm_wr_req_ready (spm_req_ready[`LMF_SPM_P_MAU_WR]),
      .spm_wr_req_write (spm_req_write[`LMF_SPM_P_MAU_WR]),
      .spm_wr_req_bank  (spm_req_bank[`LMF_SPM_P_MAU_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page  (spm_req_page[`LMF_SPM_P_MAU_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen   (spm_req_wen[`LMF_SPM_P_MAU_WR*LANES+:LANES]),
      .spm_wr_req_wdata (spm_req_wdata[`LMF_SPM_P_MAU_WR*ROW_W+:ROW_W]),
      .spm_wr_err       (spm_wr_err[`LMF_SPM_P_MAU_WR]),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack_units[`LMF_REL_KU_MAU])
  );

  // =====================================================================
  // NTT UNIT
  // =====================================================================
  lmf_ntt_top #(
      .LANES(LANES)
  ) u_ntt (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (ntt_iss_valid),
      .iss_ready       (ntt_iss_ready),
      .iss_uop         (ntt_iss_uop),
      .iss_tag         (ntt_iss_tag),
      .iss_retry       (ntt_iss_retry),
      .cpl_valid       (ntt_cpl_valid),
      .cpl_tag         (ntt_cpl_tag),
      .cpl_status      (ntt_cpl_status),
      .xlt_req_valid   (xlt_req_valid[`LMF_XLT_P_NTT]),
      .xlt_req_ready   (xlt_req_ready[`LMF_XLT_P_NTT]),
      .xlt_req_tag     (xlt_req_tag[`LMF_XLT_P_NTT*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd    (xlt_req_opnd[`LMF_XLT_P_NTT*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb    (xlt_req_limb[`LMF_XLT_P_NTT*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block   (xlt_req_block[`LMF_XLT_P_NTT*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid   (xlt_rsp_valid[`LMF_XLT_P_NTT]),
      .xlt_rsp_pages   (xlt_rsp_pages[`LMF_XLT_P_NTT*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err     (xlt_rsp_err[`LMF_XLT_P_NTT]),
      .spm_rd_req_valid(spm_req_valid[`LMF_SPM_P_NTT_RD]),
      .spm_rd_req_ready(spm_req_ready[`LMF_SPM_P_NTT_RD]),
      .spm_rd_req_write(spm_req_write[`LMF_SPM_P_NTT_RD]),
      .spm_rd_req_bank (spm_req_bank[`LMF_SPM_P_NTT_RD*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd_req_page (spm_req_page[`LMF_SPM_P_NTT_RD*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd_rsp_valid(spm_rsp_valid[`LMF_SPM_P_NTT_RD]),
      .spm_rd_rsp_rdata(spm_rsp_rdata[`LMF_SPM_P_NTT_RD*ROW_W+:ROW_W]),
      .spm_wr_req_valid(spm_req_valid[`LMF_SPM_P_NTT_WR]),
      .spm_wr_req_ready(spm_req_ready[`LMF_SPM_P_NTT_WR]),
      .spm_wr_req_write(spm_req_write[`LMF_SPM_P_NTT_WR]),
      .spm_wr_req_bank (spm_req_bank[`LMF_SPM_P_NTT_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page (spm_req_page[`LMF_SPM_P_NTT_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen  (spm_req_wen[`LMF_SPM_P_NTT_WR*LANES+:LANES]),
      .spm_wr_req_wdata(spm_req_wdata[`LMF_SPM_P_NTT_WR*ROW_W+:ROW_W]),
      .spm_wr_err      (spm_wr_err[`LMF_SPM_P_NTT_WR]),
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
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack_units[`LMF_REL_KU_NTT])
  );

  // =====================================================================
  // PERMUTATION UNIT
  // =====================================================================
  lmf_perm_top #(
      .LANES(LANES)
  ) u_perm (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (perm_iss_valid),
      .iss_ready        (perm_iss_ready),
      .iss_uop          (perm_iss_uop),
      .iss_tag          (perm_iss_tag),
      .iss_retry        (perm_iss_retry),
      .cpl_valid        (perm_cpl_valid),
      .cpl_tag          (perm_cpl_tag),
      .cpl_status       (perm_cpl_status),
      .xlt_req_valid    (xlt_req_valid[`LMF_XLT_P_PERM]),
      .xlt_req_ready    (xlt_req_ready[`LMF_XLT_P_PERM]),
      .xlt_req_tag      (xlt_req_tag[`LMF_XLT_P_PERM*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd     (xlt_req_opnd[`LMF_XLT_P_PERM*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb     (xlt_req_limb[`LMF_XLT_P_PERM*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block    (xlt_req_block[`LMF_XLT_P_PERM*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid    (xlt_rsp_valid[`LMF_XLT_P_PERM]),
      .xlt_rsp_pages    (xlt_rsp_pages[`LMF_XLT_P_PERM*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err      (xlt_rsp_err[`LMF_XLT_P_PERM]),
      .spm_rd_req_valid (spm_req_valid[`LMF_SPM_P_PERM_RD]),
      .spm_rd_req_ready (spm_req_ready[`LMF_SPM_P_PERM_RD]),
      .spm_rd_req_write (spm_req_write[`LMF_SPM_P_PERM_RD]),
      .spm_rd_req_bank  (spm_req_bank[`LMF_SPM_P_PERM_RD*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd_req_page  (spm_req_page[`LMF_SPM_P_PERM_RD*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd_rsp_valid (spm_rsp_valid[`LMF_SPM_P_PERM_RD]),
      .spm_rd_rsp_rdata (spm_rsp_rdata[`LMF_SPM_P_PERM_RD*ROW_W+:ROW_W]),
      .spm_wr_req_valid (spm_req_valid[`LMF_SPM_P_PERM_WR]),
      .spm_wr_req_ready (spm_req_ready[`LMF_SPM_P_PERM_WR]),
      .spm_wr_req_write (spm_req_write[`LMF_SPM_P_PERM_WR]),
      .spm_wr_req_bank  (spm_req_bank[`LMF_SPM_P_PERM_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page  (spm_req_page[`LMF_SPM_P_PERM_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen   (spm_req_wen[`LMF_SPM_P_PERM_WR*LANES+:LANES]),
      .spm_wr_req_wdata (spm_req_wdata[`LMF_SPM_P_PERM_WR*ROW_W+:ROW_W]),
      .perm_wr_lane_page(perm_wr_lane_page),
      .spm_wr_err       (spm_wr_err[`LMF_SPM_P_PERM_WR]),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack_units[`LMF_REL_KU_PERM])
  );

  // =====================================================================
  // SCALING AND DECOMPOSITION UNIT
  // =====================================================================
  lmf_scale_top #(
      .LANES(LANES)
  ) u_scale (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (scale_iss_valid),
      .iss_ready       (scale_iss_ready),
      .iss_uop         (scale_iss_uop),
      .iss_tag         (scale_iss_tag),
      .iss_retry       (scale_iss_retry),
      .cpl_valid       (scale_cpl_valid),
      .cpl_tag         (scale_cpl_tag),
      .cpl_status      (scale_cpl_status),
      .xlt_req_valid   (xlt_req_valid[`LMF_XLT_P_SCALE]),
      .xlt_req_ready   (xlt_req_ready[`LMF_XLT_P_SCALE]),
      .xlt_req_tag     (xlt_req_tag[`LMF_XLT_P_SCALE*`LMF_TAG_W+:`LMF_TAG_W]),
      .xlt_req_opnd    (xlt_req_opnd[`LMF_XLT_P_SCALE*`LMF_OPND_W+:`LMF_OPND_W]),
      .xlt_req_limb    (xlt_req_limb[`LMF_XLT_P_SCALE*`LMF_CNT_W+:`LMF_CNT_W]),
      .xlt_req_block   (xlt_req_block[`LMF_XLT_P_SCALE*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W]),
      .xlt_rsp_valid   (xlt_rsp_valid[`LMF_XLT_P_SCALE]),
      .xlt_rsp_pages   (xlt_rsp_pages[`LMF_XLT_P_SCALE*BLOCK_W+:BLOCK_W]),
      .xlt_rsp_err     (xlt_rsp_err[`LMF_XLT_P_SCALE]),
      .spm_rd_req_valid(spm_req_valid[`LMF_SPM_P_SCALE_RD]),
      .spm_rd_req_ready(spm_req_ready[`LMF_SPM_P_SCALE_RD]),
      .spm_rd_req_write(spm_req_write[`LMF_SPM_P_SCALE_RD]),
      .spm_rd_req_bank (spm_req_bank[`LMF_SPM_P_SCALE_RD*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_rd_req_page (spm_req_page[`LMF_SPM_P_SCALE_RD*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_rd_rsp_valid(spm_rsp_valid[`LMF_SPM_P_SCALE_RD]),
      .spm_rd_rsp_rdata(spm_rsp_rdata[`LMF_SPM_P_SCALE_RD*ROW_W+:ROW_W]),
      .spm_wr_req_valid(spm_req_valid[`LMF_SPM_P_SCALE_WR]),
      .spm_wr_req_ready(spm_req_ready[`LMF_SPM_P_SCALE_WR]),
      .spm_wr_req_write(spm_req_write[`LMF_SPM_P_SCALE_WR]),
      .spm_wr_req_bank (spm_req_bank[`LMF_SPM_P_SCALE_WR*`LMF_BANK_W+:`LMF_BANK_W]),
      .spm_wr_req_page (spm_req_page[`LMF_SPM_P_SCALE_WR*`LMF_PAGE_W+:`LMF_PAGE_W]),
      .spm_wr_req_wen  (spm_req_wen[`LMF_SPM_P_SCALE_WR*LANES+:LANES]),
      .spm_wr_req_wdata(spm_req_wdata[`LMF_SPM_P_SCALE_WR*ROW_W+:ROW_W]),
      .spm_wr_err      (spm_wr_err[`LMF_SPM_P_SCALE_WR]),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack_units[`LMF_REL_KU_SCALE])
  );

  // =====================================================================
  // RELIABILITY UNIT
  // =====================================================================
  lmf_rel_top u_rel (
      .clk(clk),
      .rst_n(rst_n),
      .reg_wr_valid(reg_wr_valid),
      .reg_rd_valid(reg_rd_valid),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_rdata(rel_reg_rdata),
      .rel_fatal(rel_fatal),
      .job_active(job_active),
      .wdog_budget(wdog_budget),
      .ctx_flt_valid(ctx_flt_valid),
      .ctx_flt_ctx(ctx_flt_ctx),
      .ctx_flt_code(ctx_flt_code),
      .ctx_flt_info(ctx_flt_info),
      .cmd_fault_valid(cmd_fault_valid),
      .cmd_fault_ctx(cmd_fault_ctx),
      .cmd_fault_code(cmd_fault_code),
      .cmd_fault_info(cmd_fault_info),
      .sb_flt_valid(sb_flt_valid),
      .sb_flt_ctx(sb_flt_ctx),
      .sb_flt_code(sb_flt_code),
      .sb_flt_info(sb_flt_info),
      .cpl_valid_units({
        key_cpl_valid, dma_cpl_valid, scale_cpl_valid, perm_cpl_valid, ntt_cpl_valid, mau_cpl_valid
      }),
      .cpl_status_units({
        key_cpl_status,
        dma_cpl_status,
        scale_cpl_status,
        perm_cpl_status,
        ntt_cpl_status,
        mau_cpl_status
      }),
      .mmu_flt_valid(mmu_flt_valid),
      .mmu_flt_ctx(mmu_flt_ctx),
      .mmu_flt_code(mmu_flt_code),
      .mmu_flt_info(mmu_flt_info),
      .mmu_fatal(mmu_fatal),
      .own_req_valid(own_req_valid),
      .own_req_page(own_req_page),
      .own_rsp_valid(own_rsp_valid),
      .own_rsp_ctx(own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned(own_rsp_owned),
      .spm_evt_corrected(spm_evt_corrected),
      .scrub_err_valid(scrub_err_valid),
      .scrub_err_page(scrub_err_page),
      .twid_bus_err(twid_bus_err),
      .dma_bus_err(dma_bus_err),
      .key_bus_err(key_bus_err),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .kill_code(kill_code),
      .kill_ack_units(kill_ack_units),
      .kill_done(kill_done),
      .fault_wait(fault_wait)
  );

endmodule
