// Read and write address channels of the data master.
`include "lmf_defs.vh"

module lmf_dma_addr #(
    parameter ID_W = 5,
    parameter AW_W = 64
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // load bursts
    output wire                      load_slot,           // a load chunk can be accepted
    input  wire                      load_fire,
    input  wire [          ID_W-1:0] load_id,
    input  wire [   `LMF_ADDR_W-1:0] load_addr,
    input  wire                      load_split,
    input  wire [               4:0] load_first_beats,
    // ring bursts
    input  wire                      ring_ar_valid,
    output wire                      ring_ar_ready,
    input  wire                      ring_aw_valid,
    output wire                      ring_aw_ready,
    input  wire [ `LMF_AXI_ID_W-1:0] ring_burst_id,
    input  wire [   `LMF_ADDR_W-1:0] ring_burst_addr,
    input  wire [`LMF_AXI_LEN_W-1:0] ring_burst_len,
    // store bursts
    input  wire                      aw_queue_valid,
    output wire                      aw_queue_pop,
    input  wire [          AW_W-1:0] aw_queue_head,
    // write data order
    output wire                      order_push,
    input  wire                      order_ready,
    // AXI read address
    output wire                      m_axi_data_arvalid,
    input  wire                      m_axi_data_arready,
    output wire [ `LMF_AXI_ID_W-1:0] m_axi_data_arid,
    output wire [   `LMF_ADDR_W-1:0] m_axi_data_araddr,
    output wire [`LMF_AXI_LEN_W-1:0] m_axi_data_arlen,
    output wire [               2:0] m_axi_data_arsize,
    output wire [               1:0] m_axi_data_arburst,
    output wire [               3:0] m_axi_data_arcache,
    output wire [               2:0] m_axi_data_arprot,
    // AXI write address
    output wire                      m_axi_data_awvalid,
    input  wire                      m_axi_data_awready,
    output wire [ `LMF_AXI_ID_W-1:0] m_axi_data_awid,
    output wire [   `LMF_ADDR_W-1:0] m_axi_data_awaddr,
    output wire [`LMF_AXI_LEN_W-1:0] m_axi_data_awlen,
    output wire [               2:0] m_axi_data_awsize,
    output wire [               1:0] m_axi_data_awburst,
    output wire [               3:0] m_axi_data_awcache,
    output wire [               2:0] m_axi_data_awprot
);

  localparam AR_W = ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W;
  localparam BUS_W = `LMF_AXI_ID_W + `LMF_ADDR_W + `LMF_AXI_LEN_W;
  localparam [4:0] FULL_BEATS = `LMF_BURST_BEATS;
  localparam [`LMF_ADDR_W-13:0] PAGE_STEP = 1;

  // AXI CONSTANTS
  localparam [2:0] AXI_SIZE_64B = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  reg                    ar_second_valid_reg;
  reg  [       AR_W-1:0] ar_second_reg;
  wire [       AR_W-1:0] ar_load;
  wire [`LMF_ADDR_W-1:0] split_addr;
  wire                   ar_skid_ready;
  wire                   ar_skid_valid;
  wire [      BUS_W-1:0] ar_skid_data;
  wire                   aw_skid_ready;
  wire                   aw_skid_valid;
  wire [      BUS_W-1:0] aw_skid_data;
  wire [      BUS_W-1:0] ar_in;
  wire [      BUS_W-1:0] aw_in;

  // SECOND BURST OF A SPLIT LOAD
  assign load_slot = ar_skid_ready && !ar_second_valid_reg && !ring_ar_valid;
  assign split_addr = {load_addr[`LMF_ADDR_W-1:12] + PAGE_STEP, 12'd0};
  assign ar_load = ar_second_valid_reg ? ar_second_reg
      : {load_id, load_addr, 3'b000, load_first_beats - 5'd1};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_second_valid_reg <= 1'b0;
    end else begin
      if (load_fire && load_split) ar_second_valid_reg <= 1'b1;
      else if (ar_skid_ready) ar_second_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_fire) begin
      ar_second_reg <= {load_id, split_addr, 3'b000, FULL_BEATS - load_first_beats - 5'd1};
    end
  end

  // READ ADDRESS
  // The second burst of a split chunk goes first, then ring bursts, then new data bursts.
  assign ring_ar_ready = ar_skid_ready && !ar_second_valid_reg;
  assign ar_in = (ring_ar_valid && !ar_second_valid_reg) ?
      {ring_burst_id, ring_burst_addr, ring_burst_len} : {1'b0, ar_load};

  lmf_skid #(
      .WIDTH(BUS_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_second_valid_reg || ring_ar_valid || load_fire),
      .s_ready(ar_skid_ready),
      .s_data (ar_in),
      .m_valid(ar_skid_valid),
      .m_ready(m_axi_data_arready),
      .m_data (ar_skid_data)
  );

  // WRITE ADDRESS
  // A write address enters its skid buffer together with the entry that tells the write data
  // channel where its beats come from.
  assign ring_aw_ready = aw_skid_ready && order_ready;
  assign aw_queue_pop = aw_skid_ready && order_ready && !ring_aw_valid;
  assign order_push = (ring_aw_valid || aw_queue_valid) && aw_skid_ready && order_ready;
  assign aw_in = ring_aw_valid ? {ring_burst_id, ring_burst_addr, ring_burst_len}
      : {1'b0, aw_queue_head[AW_W-1-:ID_W+`LMF_ADDR_W+`LMF_AXI_LEN_W]};

  lmf_skid #(
      .WIDTH(BUS_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid((ring_aw_valid || aw_queue_valid) && order_ready),
      .s_ready(aw_skid_ready),
      .s_data (aw_in),
      .m_valid(aw_skid_valid),
      .m_ready(m_axi_data_awready),
      .m_data (aw_skid_data)
  );

  // AXI OUTPUTS
  assign m_axi_data_arvalid = ar_skid_valid && rst_n;
  assign {m_axi_data_arid, m_axi_data_araddr, m_axi_data_arlen} = ar_skid_data;
  assign m_axi_data_arsize = AXI_SIZE_64B;
  assign m_axi_data_arburst = AXI_BURST_INCR;
  assign m_axi_data_arcache = AXI_CACHE;
  assign m_axi_data_arprot = AXI_PROT;
  assign m_axi_data_awvalid = aw_skid_valid && rst_n;
  assign {m_axi_data_awid, m_axi_data_awaddr, m_axi_data_awlen} = aw_skid_data;
  assign m_axi_data_awsize = AXI_SIZE_64B;
  assign m_axi_data_awburst = AXI_BURST_INCR;
  assign m_axi_data_awcache = AXI_CACHE;
  assign m_axi_data_awprot = AXI_PROT;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_queue_tail = ^aw_queue_head[AW_W-ID_W-`LMF_ADDR_W-`LMF_AXI_LEN_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
