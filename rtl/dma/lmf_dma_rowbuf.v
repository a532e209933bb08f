// Row buffers of the data DMA, with the scratchpad drain and the write data channel behind them.
`include "lmf_defs.vh"

module lmf_dma_rowbuf #(
    parameter LANES = 256,
    parameter BUFFERS = 36,
    parameter BUFFER_W = 6,
    parameter CHUNK_PAGES = 1,
    parameter IDS = 32,
    parameter ID_W = 5
) (
    input wire clk,
    input wire rst_n,

    // load chunk metadata
    input wire                               meta_valid,
    input wire [               BUFFER_W-1:0] meta_buffer,
    input wire [                        1:0] meta_op,
    input wire [CHUNK_PAGES*`LMF_PAGE_W-1:0] meta_pages,
    input wire [            `LMF_BANK_W-1:0] meta_bank,
    input wire [                        3:0] op_stop,

    // staging writes, behind read data
    input wire                      stage_valid,
    input wire [      BUFFER_W+3:0] stage_addr,
    input wire [16*`LMF_CODE_W-1:0] stage_data,

    // read data beats
    input wire                       beat_write,
    input wire                       beat_drain,
    input wire                       beat_release,
    input wire [       BUFFER_W-1:0] beat_buffer,
    input wire [                3:0] beat_index,
    input wire [`LMF_AXI_DATA_W-1:0] beat_data,

    // scratchpad write port
    output wire                         spm_wr_req_valid,
    input  wire                         spm_wr_req_ready,
    output wire                         spm_wr_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [            LANES-1:0] spm_wr_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    input  wire                         spm_wr_err,

    // write bursts in address order
    input  wire                order_valid,
    output wire                order_ready,
    input  wire                order_record,
    input  wire [BUFFER_W-1:0] order_buffer,
    input  wire [         3:0] order_first,
    input  wire [         4:0] order_beats,
    input  wire                order_chunk_end,
    input  wire [         1:0] order_op,
    input  wire [    ID_W-1:0] order_id,
    input  wire [         3:0] op_killed,
    input  wire [     IDS-1:0] id_dead,

    // completion records
    input  wire                       record_load,
    input  wire [`LMF_AXI_DATA_W-1:0] record_data,
    output wire                       record_busy,

    // write data channel
    output wire                       m_axi_data_wvalid,
    input  wire                       m_axi_data_wready,
    output wire [`LMF_AXI_DATA_W-1:0] m_axi_data_wdata,
    output wire [`LMF_AXI_STRB_W-1:0] m_axi_data_wstrb,
    output wire                       m_axi_data_wlast,

    // releases and events
    input  wire                drop_valid,
    input  wire [BUFFER_W-1:0] drop_buffer,
    output wire [ BUFFERS-1:0] buffer_free,
    output wire                done_valid,
    output wire [         1:0] done_op,
    output wire [         3:0] set_residue,
    output wire                write_idle
);

  localparam BEAT_WORDS = 16;
  localparam CODE_BEAT_W = BEAT_WORDS * `LMF_CODE_W;
  localparam RAM_DEPTH = BUFFERS * `LMF_BURST_BEATS;
  localparam PAGES_W = CHUNK_PAGES * `LMF_PAGE_W;

  wire unused_drain_queue_ready;
  wire [5:0] unused_drain_queue_count;
  reg [1:0] meta_op_reg[0:BUFFERS-1];
  reg [PAGES_W-1:0] meta_pages_reg[0:BUFFERS-1];
  reg [`LMF_BANK_W-1:0] meta_bank_reg[0:BUFFERS-1];
  wire [CODE_BEAT_W-1:0] beat_code;
  wire drain_queue_valid;
  wire [BUFFER_W-1:0] drain_queue_head;
  wire drain_take;
  wire drain_rd_valid;
  wire drain_rd_grant;
  wire [BUFFER_W+3:0] drain_rd_addr;
  wire drain_free_valid;
  wire [BUFFER_W-1:0] drain_free_index;
  wire [3:0] drain_set_residue;
  wire drain_idle;
  wire w_rd_valid;
  wire w_rd_grant;
  wire [BUFFER_W+3:0] w_rd_addr;
  wire w_free_valid;
  wire [BUFFER_W-1:0] w_free_index;
  wire [3:0] w_set_residue;
  wire w_open;
  wire [CODE_BEAT_W-1:0] buffer_rdata;
  reg read_turn_reg;  // drain and write channel take turns when both ask
  reg [BUFFERS-1:0] free_vector;

  // CHUNK METADATA
  always @(posedge clk) begin
    if (meta_valid) begin
      meta_op_reg[meta_buffer] <= meta_op;
      meta_pages_reg[meta_buffer] <= meta_pages;
      meta_bank_reg[meta_buffer] <= meta_bank;
    end
  end

  // READ DATA ENCODING
  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_encode
      lmf_secded_enc u_enc (
          .data(beat_data[word*`LMF_WORD_W+:`LMF_WORD_W]),
          .code(beat_code[word*`LMF_CODE_W+:`LMF_CODE_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // SCRATCHPAD DRAIN
  // ---------------------------------------------------------------------------------------------

  lmf_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFERS)
  ) u_drain_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_drain),
      .s_ready(unused_drain_queue_ready),
      .s_data (beat_buffer),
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
      .done_valid       (done_valid),
      .done_op          (done_op),
      .set_residue      (drain_set_residue),
      .idle             (drain_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // WRITE DATA CHANNEL
  // ---------------------------------------------------------------------------------------------

  lmf_dma_wr #(
      .BUFFER_W(BUFFER_W),
      .IDS     (IDS),
      .ID_W    (ID_W)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .order_valid      (order_valid),
      .order_ready      (order_ready),
      .order_record     (order_record),
      .order_buffer     (order_buffer),
      .order_first      (order_first),
      .order_beats      (order_beats),
      .order_chunk_end  (order_chunk_end),
      .order_op         (order_op),
      .order_id         (order_id),
      .op_killed        (op_killed),
      .id_dead          (id_dead),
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
      .idle             (write_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // BUFFER RAM
  // ---------------------------------------------------------------------------------------------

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
      .we   (stage_valid || beat_write),
      .waddr(beat_write ? {beat_buffer, beat_index} : stage_addr),
      .wdata(beat_write ? beat_code : stage_data)
  );

  // RELEASES
  integer buffer;

  always @* begin
    free_vector = {BUFFERS{1'b0}};
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      if (beat_release && beat_buffer == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (drain_free_valid && drain_free_index == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (drop_valid && drop_buffer == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
      if (w_free_valid && w_free_index == buffer[BUFFER_W-1:0]) free_vector[buffer] = 1'b1;
    end
  end

  assign buffer_free = free_vector;
  assign set_residue = drain_set_residue | w_set_residue;

  // UNUSED
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rowbuf = ^{drain_idle, w_open, unused_drain_queue_ready, unused_drain_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
