// Write data channel, fed in address order from the row buffers and the record register.
`include "lmf_defs.vh"

module lmf_dma_wr #(
    parameter BUFFER_W = 6,
    parameter IDS = 32,
    parameter ID_W = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // bursts in write address order
    input  wire                       order_valid,
    output wire                       order_ready,
    input  wire                       order_record,
    input  wire [       BUFFER_W-1:0] order_buffer,
    input  wire [                3:0] order_first,
    input  wire [                4:0] order_beats,
    input  wire                       order_chunk_end,
    input  wire [                1:0] order_op,
    input  wire [           ID_W-1:0] order_id,
    // dead bursts
    input  wire [                3:0] op_killed,
    input  wire [            IDS-1:0] id_dead,
    // completion record data
    input  wire                       record_load,
    input  wire [`LMF_AXI_DATA_W-1:0] record_data,
    output wire                       record_busy,
    // row buffer read port
    output wire                       rd_valid,
    input  wire                       rd_grant,
    output wire [       BUFFER_W+3:0] rd_addr,
    input  wire [ 16*`LMF_CODE_W-1:0] rd_data,
    // write data channel
    output wire                       m_axi_data_wvalid,
    input  wire                       m_axi_data_wready,
    output wire [`LMF_AXI_DATA_W-1:0] m_axi_data_wdata,
    output wire [`LMF_AXI_STRB_W-1:0] m_axi_data_wstrb,
    output wire                       m_axi_data_wlast,
    // events
    output wire                       buffer_free_valid,
    output wire [       BUFFER_W-1:0] buffer_free_index,
    output wire [                3:0] set_residue,
    output wire                       open,
    output wire                       idle
);

  localparam ORDER_DEPTH = 4;
  localparam ORDER_W = 1 + BUFFER_W + 4 + 5 + 1 + 2 + ID_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = `LMF_AXI_DATA_W + 1;
  localparam BEAT_WORDS = 16;
  localparam [4:0] BEAT_ONE = 5'd1;

  wire                       head_valid;
  wire [        ORDER_W-1:0] head;
  wire                       head_record;
  wire [       BUFFER_W-1:0] head_buffer;
  wire [                3:0] head_first;
  wire [                4:0] head_beats;
  wire                       head_chunk_end;
  wire [                1:0] head_op;
  wire [           ID_W-1:0] head_id;
  wire                       head_dead;
  wire                       head_pop;
  wire                       burst_last;
  wire                       room;
  wire                       rd_fire;
  wire                       record_push;
  wire                       out_valid;
  wire                       out_ready;
  wire [          OUT_W-1:0] out_data;
  wire [                2:0] out_count;
  wire                       out_push;
  wire [          OUT_W-1:0] out_word;
  wire [`LMF_AXI_DATA_W-1:0] beat_data;
  wire [               15:0] beat_double;
  wire [                2:0] order_count;

  reg  [                4:0] sent_reg;  // beats of the head burst read so far
  reg                        pend_valid_reg;
  reg                        pend_last_reg;
  reg  [                1:0] pend_op_reg;
  reg                        pend_dead_reg;
  reg                        record_valid_reg;
  reg  [`LMF_AXI_DATA_W-1:0] record_reg;

  // BURST ORDER
  lmf_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(order_valid),
      .s_ready(order_ready),
      .s_data({
        order_record, order_buffer, order_first, order_beats, order_chunk_end, order_op, order_id
      }),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data(head),
      .count(order_count)
  );

  assign {head_record, head_buffer, head_first, head_beats, head_chunk_end, head_op, head_id} = head;

  // A beat of a killed store still goes out with its data and all strobes, as the AXI rules of
  // the block require. An uncorrectable word in it raises nothing, because the entry it names may
  // hold a new operation. The ID table marks the burst dead one cycle after the kill, and the kill
  // flag of the entry covers that cycle.
  assign head_dead = id_dead[head_id] || op_killed[head_op];

  // BEAT READS
  // A read is issued only when the output FIFO will have room for its data one cycle later.
  assign room = ({1'b0, out_count} + {3'b000, pend_valid_reg}) < OUT_DEPTH;
  assign burst_last = (sent_reg + BEAT_ONE == head_beats);
  assign rd_valid = head_valid && !head_record && room;
  assign rd_fire = rd_valid && rd_grant;
  assign record_push = head_valid && head_record && room && !pend_valid_reg;
  assign head_pop = (rd_fire && burst_last) || record_push;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg         <= 5'd0;
      pend_valid_reg   <= 1'b0;
      record_valid_reg <= 1'b0;
    end else begin
      if (head_pop) sent_reg <= 5'd0;
      else if (rd_fire) sent_reg <= sent_reg + BEAT_ONE;
      pend_valid_reg <= rd_fire;
      if (record_load) record_valid_reg <= 1'b1;
      else if (record_push) record_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      pend_last_reg <= burst_last;
      pend_op_reg   <= head_op;
      pend_dead_reg <= head_dead;
    end
    if (record_load) record_reg <= record_data;
  end

  // DECODE
  // An uncorrectable buffer word goes out as zero and the operation is retried.
  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_word
      wire [`LMF_WORD_W-1:0] data;
      wire                   single;

      lmf_secded_dec u_dec (
          .code  (rd_data[word*`LMF_CODE_W+:`LMF_CODE_W]),
          .data  (data),
          .single(single),
          .double(beat_double[word])
      );

      assign beat_data[word*`LMF_WORD_W+:`LMF_WORD_W] = beat_double[word] ? {`LMF_WORD_W{1'b0}}
                                                                          : data;
      wire unused_single = single;
    end
  endgenerate

  // OUTPUT BEATS
  assign out_push = pend_valid_reg || record_push;
  assign out_word = pend_valid_reg ? {pend_last_reg, beat_data} : {1'b1, record_reg};

  lmf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_word),
      .m_valid(out_valid),
      .m_ready(m_axi_data_wready),
      .m_data (out_data),
      .count  (out_count)
  );

  assign m_axi_data_wvalid = out_valid && rst_n;
  assign m_axi_data_wdata = out_data[`LMF_AXI_DATA_W-1:0];
  assign m_axi_data_wstrb = {`LMF_AXI_STRB_W{1'b1}};
  assign m_axi_data_wlast = out_data[OUT_W-1];

  assign rd_addr = {head_buffer, head_first + sent_reg[3:0]};
  assign buffer_free_valid = rd_fire && burst_last && head_chunk_end;
  assign buffer_free_index = head_buffer;
  assign set_residue = (pend_valid_reg && !pend_dead_reg && (|beat_double)) ? (4'b0001 << pend_op_reg)
      : 4'b0000;
  assign record_busy = record_valid_reg;
  assign open = head_valid || out_valid || pend_valid_reg;
  assign idle = !open && !record_valid_reg && (order_count == 3'd0);

  wire unused_out_ready = out_ready;

endmodule
