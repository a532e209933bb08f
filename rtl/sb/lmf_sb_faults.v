// Fault sources of the scoreboard, in port order, and the queue that reports them.
`include "lmf_defs.vh"

module lmf_sb_faults (
    input wire clk,
    input wire rst_n,

    // completions and kill, as registered by the scoreboard
    input wire [              (`LMF_UNIT_KINDS-1)-1:0] cpl_valid,
    input wire [   (`LMF_UNIT_KINDS-1)*`LMF_TAG_W-1:0] cpl_tag,
    input wire [(`LMF_UNIT_KINDS-1)*`LMF_STATUS_W-1:0] cpl_status,
    input wire                                         kill_valid,
    input wire [                       `LMF_CTX_W-1:0] kill_ctx,

    // window
    input wire [`LMF_WINDOW*`LMF_CTX_W-1:0] slot_ctx,
    input wire [`LMF_WINDOW*`LMF_UOP_W-1:0] slot_uop,
    input wire [           `LMF_WINDOW-1:0] slot_tried,

    // binding check and quota rule
    input wire                    check_valid,
    input wire [  `LMF_TAG_W-1:0] check_tag,
    input wire                    bind_err,
    input wire [`LMF_FAULT_W-1:0] bind_err_code,
    input wire [  `LMF_CTX_W-1:0] fail_ctx,
    input wire                    quota_valid,
    input wire [  `LMF_TAG_W-1:0] quota_tag,

    // per context
    input  wire [`LMF_CTXS-1:0] unblock,
    output wire [`LMF_CTXS-1:0] blocked,
    output wire [`LMF_CTXS-1:0] pending,

    // fault report
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info
);

  localparam CTX_W = `LMF_CTX_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam UOP_W = `LMF_UOP_W;
  localparam OP_W = `LMF_OP_W;
  localparam STATUS_W = `LMF_STATUS_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam PORTS = `LMF_UNIT_KINDS - 1;
  localparam FAULT_SOURCES = PORTS + 2;

  localparam PORT_NTT = 1;
  localparam PORT_KEY = 5;

  localparam [1:0] CAUSE_COMPLETION = 2'd0;
  localparam [1:0] CAUSE_BINDING = 2'd1;
  localparam [1:0] CAUSE_QUOTA = 2'd2;

  // Fault information: slot in [4:0], opcode in [15:8], completion status in [18:16], cause in [21:20].
  function [31:0] fault_info;
    input [TAG_W-1:0] tag;
    input [OP_W-1:0] op;
    input [STATUS_W-1:0] status;
    input [1:0] cause;
    begin
      fault_info = {10'd0, cause, 1'b0, status, op, 3'd0, tag};
    end
  endfunction

  // SOURCES
  // Completion ports come first in port order, then the binding error, then the quota rule.
  wire [        FAULT_SOURCES-1:0] src_valid;
  wire [  FAULT_SOURCES*CTX_W-1:0] src_ctx;
  wire [FAULT_SOURCES*FAULT_W-1:0] src_code;
  wire [     FAULT_SOURCES*32-1:0] src_info;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_cpl_fault
      wire [   TAG_W-1:0] tag;
      wire [STATUS_W-1:0] status;
      wire [   CTX_W-1:0] ctx;
      wire [    OP_W-1:0] op;
      wire                tried;
      wire                retryable;
      reg  [ FAULT_W-1:0] code;

      assign tag = cpl_tag[p*TAG_W+:TAG_W];
      assign status = cpl_status[p*STATUS_W+:STATUS_W];
      assign ctx = slot_ctx[tag*CTX_W+:CTX_W];
      assign op = slot_uop[tag*UOP_W+`LMF_UOP_OP_LSB+:OP_W];
      assign tried = slot_tried[tag];
      assign retryable = (status == `LMF_ST_RESIDUE) || (status == `LMF_ST_TWIDDLE);

      always @* begin
        case (status)
          `LMF_ST_RESIDUE: code = `LMF_FAULT_RESIDUE;
          `LMF_ST_UNCORR:  code = `LMF_FAULT_UNCORR;
          `LMF_ST_ADDR:    code = `LMF_FAULT_ADDR;
          `LMF_ST_TWIDDLE: code = `LMF_FAULT_TWIDDLE;
          `LMF_ST_BUSERR: begin
            if (p == PORT_KEY) code = `LMF_FAULT_KEY_BUS;
            else if (p == PORT_NTT) code = `LMF_FAULT_TWIDDLE;
            else code = `LMF_FAULT_DATA_BUS;
          end
          default: code = `LMF_FAULT_ABORT;
        endcase
      end

      assign src_valid[p] = cpl_valid[p] && (status != `LMF_ST_CLEAN) &&
          !(retryable && !tried) &&
          !(kill_valid && (ctx == kill_ctx));
      assign src_ctx[p*CTX_W+:CTX_W] = ctx;
      assign src_code[p*FAULT_W+:FAULT_W] = code;
      assign src_info[p*32+:32] = fault_info(tag, op, status, CAUSE_COMPLETION);
    end
  endgenerate

  wire [CTX_W-1:0] quota_ctx;
  wire [ OP_W-1:0] quota_op;
  wire [ OP_W-1:0] check_op;

  assign quota_ctx = slot_ctx[quota_tag*CTX_W+:CTX_W];
  assign quota_op = slot_uop[quota_tag*UOP_W+`LMF_UOP_OP_LSB+:OP_W];
  assign check_op = slot_uop[check_tag*UOP_W+`LMF_UOP_OP_LSB+:OP_W];

  assign src_valid[PORTS] = check_valid && bind_err;
  assign src_ctx[PORTS*CTX_W+:CTX_W] = fail_ctx;
  assign src_code[PORTS*FAULT_W+:FAULT_W] = bind_err_code;
  assign src_info[PORTS*32+:32] = fault_info(check_tag, check_op, {STATUS_W{1'b0}}, CAUSE_BINDING);

  assign src_valid[PORTS+1] = quota_valid;
  assign src_ctx[(PORTS+1)*CTX_W+:CTX_W] = quota_ctx;
  assign src_code[(PORTS+1)*FAULT_W+:FAULT_W] = `LMF_FAULT_QUOTA;
  assign src_info[(PORTS+1)*32+:32] = fault_info(
      quota_tag, quota_op, {STATUS_W{1'b0}}, CAUSE_QUOTA
  );

  lmf_sb_fault #(
      .SOURCES(FAULT_SOURCES)
  ) u_fault (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_ctx  (src_ctx),
      .src_code (src_code),
      .src_info (src_info),
      .unblock  (unblock),
      .blocked  (blocked),
      .pending  (pending),
      .flt_valid(flt_valid),
      .flt_ctx  (flt_ctx),
      .flt_code (flt_code),
      .flt_info (flt_info)
  );

endmodule
