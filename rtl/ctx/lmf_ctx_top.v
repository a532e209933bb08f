// Context manager: 16 descriptor rings, job admission, parameter blocks and completion records.
`include "lmf_defs.vh"

module lmf_ctx_top (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,

    // ring port
    output wire                   ring_req_valid,
    input  wire                   ring_req_ready,
    output wire                   ring_req_write,
    output wire [ `LMF_CTX_W-1:0] ring_req_ctx,
    output wire [            1:0] ring_req_kind,
    output wire [`LMF_ADDR_W-1:0] ring_req_addr,
    output wire [            4:0] ring_req_beats,
    output wire [`LMF_DESC_W-1:0] ring_req_wdata,
    input  wire                   ring_rsp_valid,
    input  wire [ `LMF_CTX_W-1:0] ring_rsp_ctx,
    input  wire [            1:0] ring_rsp_kind,
    input  wire [`LMF_DESC_W-1:0] ring_rsp_data,
    input  wire                   ring_rsp_last,
    input  wire                   ring_rsp_err,

    // descriptors and parameters
    output wire                   desc_valid,
    input  wire                   desc_ready,
    output wire [ `LMF_CTX_W-1:0] desc_ctx,
    output wire [`LMF_DESC_W-1:0] desc_data,
    input  wire [  `LMF_CTXS-1:0] cmd_ctx_idle,
    output wire                   prm_wr_valid,
    output wire [ `LMF_CTX_W-1:0] prm_wr_ctx,
    output wire [            4:0] prm_wr_beat,
    output wire [`LMF_DESC_W-1:0] prm_wr_data,

    // job control
    output wire                               adm_req_valid,
    input  wire                               adm_req_ready,
    output wire [             `LMF_CTX_W-1:0] adm_req_ctx,
    output wire [                       11:0] adm_req_pages,
    input  wire                               jend_valid,
    input  wire [             `LMF_CTX_W-1:0] jend_ctx,
    output wire                               jrel_valid,
    input  wire                               jrel_ready,
    output wire [             `LMF_CTX_W-1:0] jrel_ctx,
    input  wire                               jrel_done,
    output wire [              `LMF_CTXS-1:0] job_active,
    output wire [           `LMF_CTXS*32-1:0] wdog_budget,
    output wire [`LMF_CTXS*4*`LMF_ADDR_W-1:0] ctx_window,
    input  wire [              `LMF_CTXS-1:0] sb_ctx_empty,
    input  wire                               spm_init_done,

    // kill and faults
    input  wire                    kill_valid,
    input  wire [  `LMF_CTX_W-1:0] kill_ctx,
    input  wire [`LMF_FAULT_W-1:0] kill_code,
    output wire                    kill_ack,
    input  wire                    kill_done,
    input  wire [   `LMF_CTXS-1:0] fault_wait,
    input  wire [   `LMF_CTXS-1:0] unit_bursts,
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info,

    // host interface
    input  wire [ `LMF_CTXS-1:0] ctx_halt,
    output wire                  ring_idle,
    output wire                  rec_evt_valid,
    output wire [`LMF_CTX_W-1:0] rec_evt_ctx,
    output wire                  rec_evt_fault
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam DESC_W = `LMF_DESC_W;
  localparam [1:0] KIND_DESC = 2'd0;

  // INPUT REGISTERS
  // The halt bits and the expander idle bits are registered on entry, because both reach the
  // dispatch choice and the fetch planning of every descriptor queue in the same cycle. HALTED is
  // masked with the live halt bit so that it still falls with the bit.
  reg [CTXS-1:0] halt_reg;
  reg [CTXS-1:0] cmd_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_reg     <= {CTXS{1'b0}};
      cmd_idle_reg <= {CTXS{1'b0}};
    end else begin
      halt_reg     <= ctx_halt;
      cmd_idle_reg <= cmd_ctx_idle;
    end
  end

  // REGISTERS
  wire [        CTXS-1:0] config_ok;
  wire [     CTXS*16-1:0] ring_head;
  wire [      CTXS*5-1:0] queue_count;
  wire [     CTXS*16-1:0] cpl_index;
  wire [        CTXS-1:0] cpl_phase;
  wire [      CTXS*3-1:0] ctx_state;
  wire [        CTXS-1:0] ctx_halted;
  wire [CTXS*FAULT_W-1:0] fault_code;
  wire [     CTXS*32-1:0] job_number;
  wire [     CTXS*38-1:0] ring_base;
  wire [      CTXS*5-1:0] ring_log;
  wire [     CTXS*16-1:0] ring_tail;
  wire [     CTXS*42-1:0] cpl_base;
  wire [      CTXS*5-1:0] cpl_log;
  wire [     CTXS*16-1:0] cpl_head;
  wire [     CTXS*12-1:0] quota;
  wire [        CTXS-1:0] abort_pulse;
  wire [        CTXS-1:0] clear_pulse;
  wire [        CTXS-1:0] ring_reset;
  wire [        CTXS-1:0] cpl_reset;

  lmf_ctx_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_wr_valid(reg_wr_valid),
      .reg_rd_valid(reg_rd_valid),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_rdata   (reg_rdata),
      .config_ok   (config_ok),
      .ring_head   (ring_head),
      .queue_count (queue_count),
      .cpl_index   (cpl_index),
      .cpl_phase   (cpl_phase),
      .ctx_state   (ctx_state),
      .ctx_halted  (ctx_halted & ctx_halt),
      .fault_code  (fault_code),
      .job_number  (job_number),
      .ring_base   (ring_base),
      .ring_log    (ring_log),
      .ring_tail   (ring_tail),
      .cpl_base    (cpl_base),
      .cpl_log     (cpl_log),
      .cpl_head    (cpl_head),
      .quota       (quota),
      .wdog_budget (wdog_budget),
      .ctx_window  (ctx_window),
      .abort_pulse (abort_pulse),
      .clear_pulse (clear_pulse),
      .ring_reset  (ring_reset),
      .cpl_reset   (cpl_reset)
  );

  // DESCRIPTOR QUEUES
  wire [   CTXS-1:0] fetch_enable;
  wire [   CTXS-1:0] dead;
  wire [   CTXS-1:0] drop;
  wire [   CTXS-1:0] clear_accept;
  wire [ CTXS*2-1:0] mode;
  wire               fsrc_valid;
  wire               fsrc_ready;
  wire [  CTX_W-1:0] fsrc_ctx;
  wire [       41:0] fsrc_base;
  wire [       15:0] fsrc_offset;
  wire [        4:0] fsrc_beats;
  wire               rsp_valid;
  wire [  CTX_W-1:0] rsp_ctx;
  wire [        1:0] rsp_kind;
  wire [ DESC_W-1:0] rsp_data;
  wire               rsp_last;
  wire               rsp_err;
  wire               fetch_err_valid;
  wire [  CTX_W-1:0] fetch_err_ctx;
  wire               ev_valid;
  wire [  CTX_W-1:0] ev_ctx;
  wire [        2:0] ev_kind;
  wire               begin_valid;
  wire [  CTX_W-1:0] begin_ctx;
  wire [       31:0] begin_job;
  wire [       11:0] begin_peak;
  wire [       41:0] begin_addr;
  wire               begin_misaligned;
  wire [CTXS*16-1:0] ring_consumed;
  wire [   CTXS-1:0] fetch_busy;
  wire [   CTXS-1:0] desc_busy;
  wire [   CTXS-1:0] ring_quiet;

  lmf_ctx_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_base       (ring_base),
      .ring_log        (ring_log),
      .ring_tail       (ring_tail),
      .halt            (halt_reg),
      .fetch_enable    (fetch_enable),
      .dead            (dead),
      .drop            (drop),
      .clear           (clear_accept),
      .ring_reset      (ring_reset),
      .mode            (mode),
      .cmd_ctx_idle    (cmd_idle_reg),
      .fsrc_valid      (fsrc_valid),
      .fsrc_ready      (fsrc_ready),
      .fsrc_ctx        (fsrc_ctx),
      .fsrc_base       (fsrc_base),
      .fsrc_offset     (fsrc_offset),
      .fsrc_beats      (fsrc_beats),
      .rsp_valid       (rsp_valid && (rsp_kind == KIND_DESC)),
      .rsp_ctx         (rsp_ctx),
      .rsp_data        (rsp_data),
      .rsp_last        (rsp_last),
      .rsp_err         (rsp_err),
      .fetch_err_valid (fetch_err_valid),
      .fetch_err_ctx   (fetch_err_ctx),
      .ev_valid        (ev_valid),
      .ev_ctx          (ev_ctx),
      .ev_kind         (ev_kind),
      .begin_valid     (begin_valid),
      .begin_ctx       (begin_ctx),
      .begin_job       (begin_job),
      .begin_peak      (begin_peak),
      .begin_addr      (begin_addr),
      .begin_misaligned(begin_misaligned),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_ctx        (desc_ctx),
      .desc_data       (desc_data),
      .ring_head       (ring_head),
      .queue_count     (queue_count),
      .ring_consumed   (ring_consumed),
      .fetch_busy      (fetch_busy),
      .desc_busy       (desc_busy),
      .ring_quiet      (ring_quiet)
  );

  // ADMISSION
  wire             enq_valid;
  wire [CTX_W-1:0] enq_ctx;
  wire [     11:0] enq_pages;
  wire             grant_valid;
  wire [CTX_W-1:0] grant_ctx;

  lmf_ctx_admit u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_ctx      (enq_ctx),
      .enq_pages    (enq_pages),
      .remove       (drop),
      .init_done    (spm_init_done),
      .adm_req_valid(adm_req_valid),
      .adm_req_ready(adm_req_ready),
      .adm_req_ctx  (adm_req_ctx),
      .adm_req_pages(adm_req_pages),
      .grant_valid  (grant_valid),
      .grant_ctx    (grant_ctx)
  );

  // RING PORT
  wire              psrc_valid;
  wire              psrc_ready;
  wire [ CTX_W-1:0] psrc_ctx;
  wire [      41:0] psrc_base;
  wire [      15:0] psrc_offset;
  wire [       4:0] psrc_beats;
  wire              rsrc_valid;
  wire              rsrc_ready;
  wire [ CTX_W-1:0] rsrc_ctx;
  wire [      41:0] rsrc_base;
  wire [      15:0] rsrc_offset;
  wire [DESC_W-1:0] rsrc_data;

  lmf_ctx_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .fsrc_valid    (fsrc_valid),
      .fsrc_ready    (fsrc_ready),
      .fsrc_ctx      (fsrc_ctx),
      .fsrc_base     (fsrc_base),
      .fsrc_offset   (fsrc_offset),
      .fsrc_beats    (fsrc_beats),
      .psrc_valid    (psrc_valid),
      .psrc_ready    (psrc_ready),
      .psrc_ctx      (psrc_ctx),
      .psrc_base     (psrc_base),
      .psrc_offset   (psrc_offset),
      .psrc_beats    (psrc_beats),
      .rsrc_valid    (rsrc_valid),
      .rsrc_ready    (rsrc_ready),
      .rsrc_ctx      (rsrc_ctx),
      .rsrc_base     (rsrc_base),
      .rsrc_offset   (rsrc_offset),
      .rsrc_data     (rsrc_data),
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
      .rsp_valid     (rsp_valid),
      .rsp_ctx       (rsp_ctx),
      .rsp_kind      (rsp_kind),
      .rsp_data      (rsp_data),
      .rsp_last      (rsp_last),
      .rsp_err       (rsp_err),
      .ring_idle     (ring_idle)
  );

  // JOB CONTROL
  lmf_ctx_job u_job (
      .clk             (clk),
      .rst_n           (rst_n),
      .halt            (halt_reg),
      .abort_pulse     (abort_pulse),
      .clear_pulse     (clear_pulse),
      .cpl_reset       (cpl_reset),
      .cpl_log         (cpl_log),
      .cpl_head        (cpl_head),
      .cpl_base        (cpl_base),
      .quota           (quota),
      .ctx_window      (ctx_window),
      .ev_valid        (ev_valid),
      .ev_ctx          (ev_ctx),
      .ev_kind         (ev_kind),
      .begin_valid     (begin_valid),
      .begin_ctx       (begin_ctx),
      .begin_job       (begin_job),
      .begin_peak      (begin_peak),
      .begin_addr      (begin_addr),
      .begin_misaligned(begin_misaligned),
      .fetch_err_valid (fetch_err_valid),
      .fetch_err_ctx   (fetch_err_ctx),
      .ring_head       (ring_head),
      .ring_consumed   (ring_consumed),
      .ring_quiet      (ring_quiet),
      .fetch_busy      (fetch_busy),
      .desc_busy       (desc_busy),
      .fsrc_valid      (fsrc_valid),
      .fsrc_ctx        (fsrc_ctx),
      .mode            (mode),
      .fetch_enable    (fetch_enable),
      .dead            (dead),
      .drop            (drop),
      .clear_accept    (clear_accept),
      .enq_valid       (enq_valid),
      .enq_ctx         (enq_ctx),
      .enq_pages       (enq_pages),
      .grant_valid     (grant_valid),
      .grant_ctx       (grant_ctx),
      .adm_req_valid   (adm_req_valid),
      .adm_req_ctx     (adm_req_ctx),
      .psrc_valid      (psrc_valid),
      .psrc_ready      (psrc_ready),
      .psrc_ctx        (psrc_ctx),
      .psrc_base       (psrc_base),
      .psrc_offset     (psrc_offset),
      .psrc_beats      (psrc_beats),
      .rsrc_valid      (rsrc_valid),
      .rsrc_ready      (rsrc_ready),
      .rsrc_ctx        (rsrc_ctx),
      .rsrc_base       (rsrc_base),
      .rsrc_offset     (rsrc_offset),
      .rsrc_data       (rsrc_data),
      .rsp_valid       (rsp_valid),
      .rsp_ctx         (rsp_ctx),
      .rsp_kind        (rsp_kind),
      .rsp_data        (rsp_data),
      .rsp_last        (rsp_last),
      .rsp_err         (rsp_err),
      .ring_req_valid  (ring_req_valid),
      .ring_req_ctx    (ring_req_ctx),
      .prm_wr_valid    (prm_wr_valid),
      .prm_wr_ctx      (prm_wr_ctx),
      .prm_wr_beat     (prm_wr_beat),
      .prm_wr_data     (prm_wr_data),
      .jend_valid      (jend_valid),
      .jend_ctx        (jend_ctx),
      .jrel_valid      (jrel_valid),
      .jrel_ready      (jrel_ready),
      .jrel_ctx        (jrel_ctx),
      .jrel_done       (jrel_done),
      .job_active      (job_active),
      .cmd_ctx_idle    (cmd_idle_reg),
      .sb_ctx_empty    (sb_ctx_empty),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_code       (kill_code),
      .kill_ack        (kill_ack),
      .kill_done       (kill_done),
      .fault_wait      (fault_wait),
      .unit_bursts     (unit_bursts),
      .flt_valid       (flt_valid),
      .flt_ctx         (flt_ctx),
      .flt_code        (flt_code),
      .flt_info        (flt_info),
      .ctx_state       (ctx_state),
      .ctx_halted      (ctx_halted),
      .fault_code      (fault_code),
      .job_number      (job_number),
      .cpl_index       (cpl_index),
      .cpl_phase       (cpl_phase),
      .config_ok       (config_ok),
      .rec_evt_valid   (rec_evt_valid),
      .rec_evt_ctx     (rec_evt_ctx),
      .rec_evt_fault   (rec_evt_fault)
  );

endmodule
