// Twiddle slot logic with the fill request fields held at zero while no fill is requested.
`include "lmf_defs.vh"

module key_twid_view (
    input  wire                       clk,
    input  wire                       rst_n,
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
    output wire                       tw_rd_uncorr,
    input  wire                       tw_release_valid,
    input  wire                       tw_release_slot,
    output wire                       fill_valid,
    input  wire                       fill_fire,
    output wire                       fill_slot,
    output wire [    `LMF_ADDR_W-1:0] fill_addr,
    output wire [                4:0] fill_beats,
    output wire [                7:0] fill_offset,
    output wire [                1:0] fill_drop,
    input  wire                       beat_valid,
    input  wire                       beat_slot,
    input  wire [                7:0] beat_index,
    input  wire [ 16*`LMF_CODE_W-1:0] beat_code,
    input  wire                       beat_err,
    input  wire                       inval,
    input  wire                       kill_valid,
    input  wire [     `LMF_CTX_W-1:0] kill_ctx,
    output wire                       kill_busy,
    output wire                       idle
);

  wire                   twid_fill_slot;
  wire [`LMF_ADDR_W-1:0] twid_fill_addr;
  wire [            4:0] twid_fill_beats;
  wire [            7:0] twid_fill_offset;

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
      .tw_rd_uncorr    (tw_rd_uncorr),
      .tw_release_valid(tw_release_valid),
      .tw_release_slot (tw_release_slot),
      .fill_valid      (fill_valid),
      .fill_fire       (fill_fire),
      .fill_slot       (twid_fill_slot),
      .fill_addr       (twid_fill_addr),
      .fill_beats      (twid_fill_beats),
      .fill_offset     (twid_fill_offset),
      .fill_drop       (fill_drop),
      .beat_valid      (beat_valid),
      .beat_slot       (beat_slot),
      .beat_index      (beat_index),
      .beat_code       (beat_code),
      .beat_err        (beat_err),
      .inval           (inval),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_busy       (kill_busy),
      .idle            (idle)
  );

  // The key unit reads the fill fields only in a fill_fire cycle, which needs fill_valid.
  assign fill_slot   = fill_valid ? twid_fill_slot : 1'b0;
  assign fill_addr   = fill_valid ? twid_fill_addr : {`LMF_ADDR_W{1'b0}};
  assign fill_beats  = fill_valid ? twid_fill_beats : 5'd0;
  assign fill_offset = fill_valid ? twid_fill_offset : 8'd0;

endmodule
