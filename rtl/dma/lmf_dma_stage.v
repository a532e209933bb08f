// Store side of the data DMA: staging of store chunks and allocation of their write bursts.
`include "lmf_defs.vh"

module lmf_dma_stage #(
    parameter LANES = 256,
    parameter BUFFER_W = 6,
    parameter CHUNK_PAGES = 1,
    parameter ID_W = 5,
    parameter CREDITS = 32
) (
    input wire clk,
    input wire rst_n,

    // store chunks
    input  wire                               in_valid,
    output wire                               in_ready,
    input  wire [               BUFFER_W-1:0] in_buffer,
    input  wire [                        1:0] in_op,
    input  wire [CHUNK_PAGES*`LMF_PAGE_W-1:0] in_pages,
    input  wire [            `LMF_BANK_W-1:0] in_bank,
    input  wire [            `LMF_ADDR_W-1:0] in_addr,
    input  wire                               in_split,
    input  wire [                        4:0] in_first_beats,
    input  wire [                        3:0] op_stop,

    // scratchpad read port
    output wire                         spm_rd_req_valid,
    input  wire                         spm_rd_req_ready,
    output wire                         spm_rd_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_rd_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_rd_req_page,
    input  wire                         spm_rd_rsp_valid,
    input  wire [LANES*`LMF_LANE_W-1:0] spm_rd_rsp_rdata,

    // row buffer write port
    output wire                      wr_valid,
    input  wire                      wr_ready,
    output wire [      BUFFER_W+3:0] wr_addr,
    output wire [16*`LMF_CODE_W-1:0] wr_data,

    // write burst allocation
    input  wire                id_free_any,
    input  wire [    ID_W-1:0] id_free,
    input  wire [         5:0] credits,
    output wire                drop,
    output wire                alloc,
    output wire [BUFFER_W-1:0] out_buffer,
    output wire [         1:0] out_op,
    output wire                out_split,

    // write address queue
    output wire                                                 aw_valid,
    input  wire                                                 aw_ready,
    output wire [ID_W+`LMF_ADDR_W+`LMF_AXI_LEN_W+BUFFER_W+11:0] aw_entry,

    // events
    output wire [3:0] set_uncorr,
    output wire [3:0] set_residue
);

  localparam PAGES_W = CHUNK_PAGES * `LMF_PAGE_W;
  localparam STORE_W = BUFFER_W + 2 + PAGES_W + `LMF_BANK_W + `LMF_ADDR_W + 1 + 5;
  localparam AW_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W + BUFFER_W + 4 + 5 + 1 + 2;
  localparam [5:0] CREDITS_MAX = CREDITS;
  localparam [4:0] FULL_BEATS = `LMF_BURST_BEATS;
  localparam [`LMF_ADDR_W-13:0] PAGE_STEP = 1;

  wire [1:0] unused_queue_count;
  wire unused_aw_queue_ready;
  wire credit;
  wire queue_valid;
  wire [STORE_W-1:0] queue_head;
  wire queue_take;
  wire [BUFFER_W-1:0] queue_buffer;
  wire [1:0] queue_op;
  wire [PAGES_W-1:0] queue_pages;
  wire [`LMF_BANK_W-1:0] queue_bank;
  wire [`LMF_ADDR_W-1:0] queue_addr;
  wire queue_split;
  wire [4:0] queue_first_beats;
  wire store_out_valid;
  wire store_out_ready;
  wire [BUFFER_W-1:0] store_out_buffer;
  wire [1:0] store_out_op;
  wire [`LMF_ADDR_W-1:0] store_out_addr;
  wire store_out_split;
  wire [4:0] store_out_first_beats;
  wire store_out_drop;
  wire store_idle;
  reg aw_second_valid_reg;
  reg [AW_W-1:0] aw_second_reg;
  wire aw_push;
  wire [AW_W-1:0] aw_push_data;
  wire [2:0] aw_queue_count;
  wire [`LMF_ADDR_W-1:0] store_split_addr;

  // STAGING
  lmf_fifo #(
      .WIDTH(STORE_W),
      .DEPTH(2)
  ) u_store_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(in_valid),
      .s_ready(in_ready),
      .s_data({in_buffer, in_op, in_pages, in_bank, in_addr, in_split, in_first_beats}),
      .m_valid(queue_valid),
      .m_ready(queue_take),
      .m_data(queue_head),
      .count(unused_queue_count)
  );

  assign {queue_buffer, queue_op, queue_pages, queue_bank, queue_addr,
          queue_split, queue_first_beats} = queue_head;

  lmf_dma_store #(
      .LANES      (LANES),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (queue_valid),
      .in_ready        (queue_take),
      .in_buffer       (queue_buffer),
      .in_op           (queue_op),
      .in_pages        (queue_pages),
      .in_bank         (queue_bank),
      .in_addr         (queue_addr),
      .in_split        (queue_split),
      .in_first_beats  (queue_first_beats),
      .op_stop         (op_stop),
      .spm_rd_req_valid(spm_rd_req_valid),
      .spm_rd_req_ready(spm_rd_req_ready),
      .spm_rd_req_write(spm_rd_req_write),
      .spm_rd_req_bank (spm_rd_req_bank),
      .spm_rd_req_page (spm_rd_req_page),
      .spm_rd_rsp_valid(spm_rd_rsp_valid),
      .spm_rd_rsp_rdata(spm_rd_rsp_rdata),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .out_valid       (store_out_valid),
      .out_ready       (store_out_ready),
      .out_buffer      (store_out_buffer),
      .out_op          (store_out_op),
      .out_addr        (store_out_addr),
      .out_split       (store_out_split),
      .out_first_beats (store_out_first_beats),
      .out_drop        (store_out_drop),
      .set_uncorr      (set_uncorr),
      .set_residue     (set_residue),
      .idle            (store_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // WRITE BURSTS
  // ---------------------------------------------------------------------------------------------
  // A staged chunk that met poison, a residue mismatch or a stopped operation gives back its
  // buffer without a burst. Otherwise it takes an ID ahead of the planner's loads.
  assign drop = store_out_valid && !aw_second_valid_reg
      && (store_out_drop || op_stop[store_out_op]);
  assign alloc = store_out_valid && !aw_second_valid_reg && !store_out_drop
      && !op_stop[store_out_op] && id_free_any && credit && (aw_queue_count <= 3'd2);
  assign store_out_ready = drop || alloc;
  assign store_split_addr = {store_out_addr[`LMF_ADDR_W-1:12] + PAGE_STEP, 12'd0};

  assign aw_push = alloc || aw_second_valid_reg;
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
      aw_second_valid_reg <= alloc && store_out_split;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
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
      .m_valid(aw_valid),
      .m_ready(aw_ready),
      .m_data (aw_entry),
      .count  (aw_queue_count)
  );


  assign credit = ({1'b0, credits} + (store_out_split ? 7'd2 : 7'd1)) <= {1'b0, CREDITS_MAX};
  assign out_buffer = store_out_buffer;
  assign out_op = store_out_op;
  assign out_split = store_out_split;

  // UNUSED
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_stage = ^{store_idle, unused_queue_count, unused_aw_queue_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
