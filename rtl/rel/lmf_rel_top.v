// Reliability unit: fault intake, counters, error log, watchdogs and the context kill sequence.
`include "lmf_defs.vh"
`include "lmf_rel_defs.vh"

module lmf_rel_top (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,
    output wire                        rel_fatal,

    // context manager
    input wire [   `LMF_CTXS-1:0] job_active,
    input wire [`LMF_CTXS*32-1:0] wdog_budget,
    input wire                    ctx_flt_valid,
    input wire [  `LMF_CTX_W-1:0] ctx_flt_ctx,
    input wire [`LMF_FAULT_W-1:0] ctx_flt_code,
    input wire [            31:0] ctx_flt_info,

    // command expander
    input wire                    cmd_fault_valid,
    input wire [  `LMF_CTX_W-1:0] cmd_fault_ctx,
    input wire [`LMF_FAULT_W-1:0] cmd_fault_code,
    input wire [            31:0] cmd_fault_info,

    // scoreboard and unit completions
    input wire                                        sb_flt_valid,
    input wire [                      `LMF_CTX_W-1:0] sb_flt_ctx,
    input wire [                    `LMF_FAULT_W-1:0] sb_flt_code,
    input wire [                                31:0] sb_flt_info,
    input wire [              `LMF_REL_CPL_PORTS-1:0] cpl_valid_units,
    input wire [`LMF_REL_CPL_PORTS*`LMF_STATUS_W-1:0] cpl_status_units,

    // memory manager
    input  wire                    mmu_flt_valid,
    input  wire [  `LMF_CTX_W-1:0] mmu_flt_ctx,
    input  wire [`LMF_FAULT_W-1:0] mmu_flt_code,
    input  wire [            31:0] mmu_flt_info,
    input  wire                    mmu_fatal,
    output wire                    own_req_valid,
    output wire [ `LMF_PAGE_W-1:0] own_req_page,
    input  wire                    own_rsp_valid,
    input  wire [  `LMF_CTX_W-1:0] own_rsp_ctx,
    input  wire                    own_rsp_committed,
    input  wire                    own_rsp_owned,

    // scratchpad
    input wire                   spm_evt_corrected,
    input wire                   scrub_err_valid,
    input wire [`LMF_PAGE_W-1:0] scrub_err_page,

    // bursts answered with an error
    input wire       twid_bus_err,
    input wire [1:0] dma_bus_err,
    input wire       key_bus_err,

    // context kill
    output wire                           kill_valid,
    output wire [         `LMF_CTX_W-1:0] kill_ctx,
    output wire [       `LMF_FAULT_W-1:0] kill_code,
    input  wire [`LMF_REL_KILL_UNITS-1:0] kill_ack_units,
    output wire                           kill_done,
    output wire [          `LMF_CTXS-1:0] fault_wait
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam SRC_W = `LMF_SRC_W;
  localparam SOURCES = `LMF_SOURCES;
  localparam STATUS_W = `LMF_STATUS_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam DATA_W = `LMF_AXIL_DATA_W;
  localparam INFO_W = 32;
  localparam TIME_W = 32;
  localparam COUNT_W = 32;
  localparam ENTRY_W = `LMF_REL_ENTRY_W;
  localparam TICKET_W = `LMF_REL_TICKET_W;
  localparam STREAMS = `LMF_REL_STREAMS;
  localparam HELD_W = `LMF_REL_HELD_W;
  localparam CPL_PORTS = `LMF_REL_CPL_PORTS;
  localparam [STREAMS-1:0] STREAM_ONE = 1;
  localparam EVENTS = 5;  // ctx, cmd, sb, mmu and scrub, the first five log streams
  localparam INC_W = 5;
  localparam [TIME_W-1:0] TIME_ONE = 1;

  // REGISTER MAP
  localparam ADDR_W = `LMF_AXIL_ADDR_W;
  localparam BLOCK_LSB = 8;  // 256-byte register blocks
  localparam SPACE_LSB = 12;
  localparam [ADDR_W-BLOCK_LSB-1:0] REL_BLOCK = 8'h01;
  localparam [ADDR_W-SPACE_LSB-1:0] CTX_SPACE = 4'h1;  // context blocks 0x1000 to 0x1FFF
  localparam WORD_W = 6;
  localparam [WORD_W-1:0] W_STATUS = 6'h00;
  localparam [WORD_W-1:0] W_ENTRY = 6'h01;
  localparam [WORD_W-1:0] W_INFO = 6'h02;
  localparam [WORD_W-1:0] W_TIME = 6'h03;
  localparam [WORD_W-1:0] W_POP = 6'h04;
  localparam [WORD_W-1:0] W_COUNT = 6'h10;
  localparam [WORD_W-1:0] W_FAULT_CLEAR = 6'h15;  // offset 0x54 of a context block
  localparam POP_BIT = 0;
  localparam OVERFLOW_BIT = 31;
  localparam CLEAR_BIT = 0;
  localparam ENTRY_CTX_LSB = 8;
  localparam ENTRY_CODE_LSB = 16;
  localparam ENTRY_FATAL_BIT = 30;
  localparam ENTRY_VALID_BIT = 31;

  localparam SB_CAUSE_LSB = `LMF_REL_SB_CAUSE_LSB;
  localparam SB_CAUSE_W = `LMF_REL_SB_CAUSE_W;
  localparam SB_UNIT_LSB = `LMF_REL_SB_OP_LSB + `LMF_FUNC_W;

  function [ENTRY_W-1:0] entry;
    input [SRC_W-1:0] source;
    input [CTX_W-1:0] owner;
    input [FAULT_W-1:0] code;
    input fatal;
    input [INFO_W-1:0] info;
    input [TIME_W-1:0] time_stamp;
    begin
      entry = {time_stamp, info, fatal, code, owner, source};
    end
  endfunction

  // A twiddle fault ends an NTT operation but belongs to the streamer that filled the slot.
  function [SRC_W-1:0] sb_source;
    input [SB_CAUSE_W-1:0] cause;
    input [`LMF_UNIT_W-1:0] unit;
    input [FAULT_W-1:0] code;
    begin
      case (cause)
        `LMF_REL_SB_BIND: sb_source = `LMF_SRC_MMU;
        `LMF_REL_SB_CPL: begin
          case (unit)
            `LMF_UNIT_MAU:   sb_source = `LMF_SRC_MAU;
            `LMF_UNIT_NTT:   sb_source = `LMF_SRC_NTT;
            `LMF_UNIT_PERM:  sb_source = `LMF_SRC_PERM;
            `LMF_UNIT_SCALE: sb_source = `LMF_SRC_SCALE;
            `LMF_UNIT_DMA:   sb_source = `LMF_SRC_DMA;
            `LMF_UNIT_KEY:   sb_source = `LMF_SRC_KEY;
            default:         sb_source = `LMF_SRC_SB;
          endcase
          if (code == `LMF_FAULT_TWIDDLE) sb_source = `LMF_SRC_KEY;
        end
        default:          sb_source = `LMF_SRC_SB;
      endcase
    end
  endfunction

  // CYCLE COUNT AND INPUT REGISTERS
  reg [            TIME_W-1:0] now_reg;
  reg [            TIME_W-1:0] stage_time_reg;  // cycle in which the stage registers were loaded
  reg                          ctx_valid_reg;
  reg [             CTX_W-1:0] ctx_ctx_reg;
  reg [           FAULT_W-1:0] ctx_code_reg;
  reg [            INFO_W-1:0] ctx_info_reg;
  reg                          cmd_valid_reg;
  reg [             CTX_W-1:0] cmd_ctx_reg;
  reg [           FAULT_W-1:0] cmd_code_reg;
  reg [            INFO_W-1:0] cmd_info_reg;
  reg                          sb_valid_reg;
  reg [             CTX_W-1:0] sb_ctx_reg;
  reg [           FAULT_W-1:0] sb_code_reg;
  reg [            INFO_W-1:0] sb_info_reg;
  reg                          mmu_valid_reg;
  reg [             CTX_W-1:0] mmu_ctx_reg;
  reg [           FAULT_W-1:0] mmu_code_reg;
  reg [            INFO_W-1:0] mmu_info_reg;
  reg                          fatal_in_reg;
  reg                          fatal_seen_reg;
  reg                          corrected_reg;
  reg                          twid_bus_err_reg;
  reg [                   1:0] dma_bus_err_reg;
  reg                          key_bus_err_reg;
  reg [         CPL_PORTS-1:0] cpl_valid_reg;
  reg [CPL_PORTS*STATUS_W-1:0] cpl_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg          <= {TIME_W{1'b0}};
      stage_time_reg   <= {TIME_W{1'b0}};
      ctx_valid_reg    <= 1'b0;
      cmd_valid_reg    <= 1'b0;
      sb_valid_reg     <= 1'b0;
      mmu_valid_reg    <= 1'b0;
      fatal_in_reg     <= 1'b0;
      fatal_seen_reg   <= 1'b0;
      corrected_reg    <= 1'b0;
      twid_bus_err_reg <= 1'b0;
      dma_bus_err_reg  <= 2'b00;
      key_bus_err_reg  <= 1'b0;
      cpl_valid_reg    <= {CPL_PORTS{1'b0}};
    end else begin
      now_reg          <= now_reg + TIME_ONE;
      stage_time_reg   <= now_reg;
      ctx_valid_reg    <= ctx_flt_valid;
      cmd_valid_reg    <= cmd_fault_valid;
      sb_valid_reg     <= sb_flt_valid;
      mmu_valid_reg    <= mmu_flt_valid;
      fatal_in_reg     <= mmu_fatal;
      fatal_seen_reg   <= fatal_seen_reg || fatal_in_reg;
      corrected_reg    <= spm_evt_corrected;
      twid_bus_err_reg <= twid_bus_err;
      dma_bus_err_reg  <= dma_bus_err;
      key_bus_err_reg  <= key_bus_err;
      cpl_valid_reg    <= cpl_valid_units;
    end
  end

  always @(posedge clk) begin
    ctx_ctx_reg    <= ctx_flt_ctx;
    ctx_code_reg   <= ctx_flt_code;
    ctx_info_reg   <= ctx_flt_info;
    cmd_ctx_reg    <= cmd_fault_ctx;
    cmd_code_reg   <= cmd_fault_code;
    cmd_info_reg   <= cmd_fault_info;
    sb_ctx_reg     <= sb_flt_ctx;
    sb_code_reg    <= sb_flt_code;
    sb_info_reg    <= sb_flt_info;
    mmu_ctx_reg    <= mmu_flt_ctx;
    mmu_code_reg   <= mmu_flt_code;
    mmu_info_reg   <= mmu_flt_info;
    cpl_status_reg <= cpl_status_units;
  end

  wire                   fatal_rise = fatal_in_reg && !fatal_seen_reg;
  wire                   ctx_abort = (ctx_code_reg == `LMF_FAULT_ABORT);
  wire [ SB_CAUSE_W-1:0] sb_cause = sb_info_reg[SB_CAUSE_LSB+:SB_CAUSE_W];
  wire [`LMF_UNIT_W-1:0] sb_unit = sb_info_reg[SB_UNIT_LSB+:`LMF_UNIT_W];
  wire [      SRC_W-1:0] sb_log_source = sb_source(sb_cause, sb_unit, sb_code_reg);

  // WATCHDOGS
  wire [       CTXS-1:0] wdog_expired;
  wire                   wdog_log_valid;
  wire                   wdog_log_ready;
  wire [      CTX_W-1:0] wdog_log_ctx;
  wire [     TIME_W-1:0] wdog_log_time;

  lmf_rel_wdog u_wdog (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_active (job_active),
      .wdog_budget(wdog_budget),
      .now        (now_reg),
      .expired    (wdog_expired),
      .log_valid  (wdog_log_valid),
      .log_ready  (wdog_log_ready),
      .log_ctx    (wdog_log_ctx),
      .log_time   (wdog_log_time)
  );

  // SCRUBBER ERRORS
  wire              scrub_found;
  wire              scrub_flt_valid;
  wire [ CTX_W-1:0] scrub_flt_ctx;
  wire [PAGE_W-1:0] scrub_flt_page;
  wire [TIME_W-1:0] scrub_flt_time;

  lmf_rel_scrub u_scrub (
      .clk              (clk),
      .rst_n            (rst_n),
      .scrub_err_valid  (scrub_err_valid),
      .scrub_err_page   (scrub_err_page),
      .now              (now_reg),
      .own_req_valid    (own_req_valid),
      .own_req_page     (own_req_page),
      .own_rsp_valid    (own_rsp_valid),
      .own_rsp_ctx      (own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned    (own_rsp_owned),
      .found            (scrub_found),
      .flt_valid        (scrub_flt_valid),
      .flt_ctx          (scrub_flt_ctx),
      .flt_page         (scrub_flt_page),
      .flt_time         (scrub_flt_time)
  );

  // REGISTER DECODE
  wire [WORD_W-1:0] word = reg_addr[WORD_W+1:2];
  wire rel_hit = (reg_addr[ADDR_W-1:BLOCK_LSB] == REL_BLOCK);
  wire log_pop = reg_wr_valid && rel_hit && (word == W_POP) && reg_wdata[POP_BIT];
  wire overflow_clear = reg_wr_valid && rel_hit && (word == W_POP) && reg_wdata[OVERFLOW_BIT];
  wire              fault_clear = reg_wr_valid && (reg_addr[ADDR_W-1:SPACE_LSB] == CTX_SPACE) &&
      (word == W_FAULT_CLEAR) && reg_wdata[CLEAR_BIT];
  wire [CTX_W-1:0] fault_clear_ctx = reg_addr[BLOCK_LSB+:CTX_W];
  wire [SOURCES-1:0] count_clear;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_clear
      localparam [WORD_W-1:0] COUNT_WORD = W_COUNT + s;
      assign count_clear[s] = reg_wr_valid && rel_hit && (word == COUNT_WORD);
    end
  endgenerate

  // KILL SEQUENCE
  lmf_rel_kill #(
      .EVENTS(EVENTS)
  ) u_kill (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_valid     ({scrub_flt_valid, mmu_valid_reg, sb_valid_reg, cmd_valid_reg, ctx_valid_reg}),
      .evt_ctx       ({scrub_flt_ctx, mmu_ctx_reg, sb_ctx_reg, cmd_ctx_reg, ctx_ctx_reg}),
      .evt_code      ({`LMF_FAULT_UNCORR, mmu_code_reg, sb_code_reg, cmd_code_reg, ctx_code_reg}),
      .wdog_expired  (wdog_expired),
      .clear_valid   (fault_clear),
      .clear_ctx     (fault_clear_ctx),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_code     (kill_code),
      .kill_ack_units(kill_ack_units),
      .kill_done     (kill_done),
      .fault_wait    (fault_wait)
  );

  // ERROR LOG
  wire [         STREAMS-1:0] log_in_valid;
  wire [         STREAMS-1:0] log_in_ready;
  wire [ STREAMS*ENTRY_W-1:0] log_in_entry;
  wire [STREAMS*TICKET_W-1:0] log_in_ticket;
  wire                        log_head_valid;
  wire [         ENTRY_W-1:0] log_head;
  wire [          HELD_W-1:0] log_held;
  wire                        log_overflow;
  wire [        TICKET_W-1:0] stage_ticket = stage_time_reg[TICKET_W-1:0];
  wire [          INFO_W-1:0] scrub_info = {{(INFO_W - PAGE_W) {1'b0}}, scrub_flt_page};
  wire [           SRC_W-1:0] ctx_source = ctx_abort ? `LMF_SRC_HOST : `LMF_SRC_CTX;

  assign log_in_valid = {
    fatal_rise,
    wdog_log_valid,
    scrub_flt_valid,
    mmu_valid_reg,
    sb_valid_reg,
    cmd_valid_reg,
    ctx_valid_reg
  };
  assign log_in_entry = {
    entry(`LMF_SRC_MMU, {CTX_W{1'b0}}, `LMF_FAULT_CTRL_ECC, 1'b1, {INFO_W{1'b0}}, stage_time_reg),
    entry(`LMF_SRC_REL, wdog_log_ctx, `LMF_FAULT_WATCHDOG, 1'b0, {INFO_W{1'b0}}, wdog_log_time),
    entry(`LMF_SRC_SPM, scrub_flt_ctx, `LMF_FAULT_UNCORR, 1'b0, scrub_info, scrub_flt_time),
    entry(`LMF_SRC_MMU, mmu_ctx_reg, mmu_code_reg, 1'b0, mmu_info_reg, stage_time_reg),
    entry(sb_log_source, sb_ctx_reg, sb_code_reg, 1'b0, sb_info_reg, stage_time_reg),
    entry(`LMF_SRC_CMD, cmd_ctx_reg, cmd_code_reg, 1'b0, cmd_info_reg, stage_time_reg),
    entry(ctx_source, ctx_ctx_reg, ctx_code_reg, 1'b0, ctx_info_reg, stage_time_reg)
  };
  assign log_in_ticket = {stage_ticket, wdog_log_time[TICKET_W-1:0], {EVENTS{stage_ticket}}};
  assign wdog_log_ready = log_in_ready[`LMF_REL_S_WDOG];

  // Only the watchdog can hold an entry back. The log flags the drops of the other streams.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = ^log_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  lmf_rel_log #(
      .STREAMS(STREAMS),
      .WAITING(STREAM_ONE << `LMF_REL_S_WDOG),
      .SINGLE (STREAM_ONE << `LMF_REL_S_FATAL)
  ) u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (log_in_valid),
      .in_ready      (log_in_ready),
      .in_entry      (log_in_entry),
      .in_ticket     (log_in_ticket),
      .now_ticket    (now_reg[TICKET_W-1:0]),
      .pop           (log_pop),
      .overflow_clear(overflow_clear),
      .head_valid    (log_head_valid),
      .head_entry    (log_head),
      .held          (log_held),
      .overflow      (log_overflow)
  );

  // FAULT COUNTERS
  // Residue failures are counted from the completions, first and second alike, because the
  // scoreboard reports only the second one and its reissue pulse does not name the unit.
  reg     [  SOURCES*INC_W-1:0] count_inc;
  wire    [SOURCES*COUNT_W-1:0] count;
  wire    [      CPL_PORTS-1:0] cpl_residue;
  wire                          ntt_twiddle;
  integer                       e;
  reg     [          INC_W-1:0] wdog_events;

  genvar q;
  generate
    for (q = 0; q < CPL_PORTS; q = q + 1) begin : g_cpl
      assign cpl_residue[q] = cpl_valid_reg[q] && (cpl_status_reg[q*STATUS_W+:STATUS_W] == `LMF_ST_RESIDUE);
    end
  endgenerate

  assign ntt_twiddle = cpl_valid_reg[`LMF_REL_CPL_NTT] &&
      (cpl_status_reg[`LMF_REL_CPL_NTT*STATUS_W+:STATUS_W] == `LMF_ST_TWIDDLE);

  always @* begin
    wdog_events = {INC_W{1'b0}};
    for (e = 0; e < CTXS; e = e + 1) begin
      wdog_events = wdog_events + {{(INC_W - 1) {1'b0}}, wdog_expired[e]};
    end
  end

  always @* begin
    count_inc = {(SOURCES * INC_W) {1'b0}};
    count_inc[`LMF_SRC_CTX*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ctx_valid_reg && !ctx_abort};
    count_inc[`LMF_SRC_CMD*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cmd_valid_reg};
    count_inc[`LMF_SRC_SB*INC_W+:INC_W] = {
      {(INC_W - 1) {1'b0}}, sb_valid_reg && (sb_cause == `LMF_REL_SB_QUOTA)
    };
    count_inc[`LMF_SRC_MMU*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mmu_valid_reg} +
        {{(INC_W - 1) {1'b0}}, sb_valid_reg && (sb_cause == `LMF_REL_SB_BIND)} +
        {{(INC_W - 1) {1'b0}}, fatal_rise};
    count_inc[`LMF_SRC_SPM*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, corrected_reg} +
        {{(INC_W - 1) {1'b0}}, scrub_found};
    count_inc[`LMF_SRC_DMA*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, dma_bus_err_reg[0]} +
        {{(INC_W - 1) {1'b0}}, dma_bus_err_reg[1]};
    count_inc[`LMF_SRC_KEY*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, key_bus_err_reg} +
        {{(INC_W - 1) {1'b0}}, cpl_residue[`LMF_REL_CPL_KEY]} +
        {{(INC_W - 1) {1'b0}}, ntt_twiddle} + {{(INC_W - 1) {1'b0}}, twid_bus_err_reg};
    count_inc[`LMF_SRC_MAU*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cpl_residue[`LMF_REL_CPL_MAU]};
    count_inc[`LMF_SRC_NTT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cpl_residue[`LMF_REL_CPL_NTT]};
    count_inc[`LMF_SRC_PERM*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cpl_residue[`LMF_REL_CPL_PERM]};
    count_inc[`LMF_SRC_SCALE*INC_W+:INC_W] = {
      {(INC_W - 1) {1'b0}}, cpl_residue[`LMF_REL_CPL_SCALE]
    };
    count_inc[`LMF_SRC_REL*INC_W+:INC_W] = wdog_events;
  end

  lmf_rel_count #(
      .INC_W(INC_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (count_inc),
      .clear(count_clear),
      .count(count)
  );

  // READ DATA
  reg [DATA_W-1:0] rdata_reg;
  reg [DATA_W-1:0] rdata_next;
  integer r;

  always @* begin
    rdata_next = {DATA_W{1'b0}};
    case (word)
      W_STATUS: begin
        rdata_next[HELD_W-1:0]   = log_held;
        rdata_next[OVERFLOW_BIT] = log_overflow;
      end
      W_ENTRY: begin
        rdata_next[SRC_W-1:0] = log_head[`LMF_REL_E_SRC_LSB+:SRC_W];
        rdata_next[ENTRY_CTX_LSB+:CTX_W] = log_head[`LMF_REL_E_CTX_LSB+:CTX_W];
        rdata_next[ENTRY_CODE_LSB+:FAULT_W] = log_head[`LMF_REL_E_CODE_LSB+:FAULT_W];
        rdata_next[ENTRY_FATAL_BIT] = log_head[`LMF_REL_E_FATAL_LSB];
        rdata_next[ENTRY_VALID_BIT] = log_head_valid;
        if (!log_head_valid) rdata_next = {DATA_W{1'b0}};
      end
      W_INFO: rdata_next = log_head_valid ? log_head[`LMF_REL_E_INFO_LSB+:INFO_W] : {DATA_W{1'b0}};
      W_TIME: rdata_next = log_head_valid ? log_head[`LMF_REL_E_TIME_LSB+:TIME_W] : {DATA_W{1'b0}};
      default: begin
        for (r = 0; r < SOURCES; r = r + 1) begin
          if (word == W_COUNT + r[WORD_W-1:0]) rdata_next = count[r*COUNT_W+:COUNT_W];
        end
      end
    endcase
    if (!(reg_rd_valid && rel_hit)) rdata_next = {DATA_W{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {DATA_W{1'b0}};
    end else begin
      rdata_reg <= rdata_next;
    end
  end

  assign reg_rdata = rst_n ? rdata_reg : {DATA_W{1'b0}};
  assign rel_fatal = rst_n && fatal_seen_reg;

  // Registers are word aligned and the byte offset is ignored. A write-port check failure on the
  // DMA port has no counter in the register map.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{reg_addr[1:0], cpl_residue[`LMF_REL_CPL_DMA]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
