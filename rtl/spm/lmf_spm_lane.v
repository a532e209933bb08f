// One scratchpad lane: its four bank slices, their request and read muxes, and the scrub buffer.
`include "lmf_defs.vh"

module lmf_spm_lane #(
    parameter PAGES       = 2048,
    parameter ADDR_W      = (PAGES > 1) ? $clog2(PAGES) : 1,
    parameter WRITE_PORTS = 6,
    parameter READ_PORTS  = 7,
    parameter SOURCE_W    = 3
) (
    input wire clk,
    input wire rst_n,
    // granted request of each bank
    input wire [`LMF_BANKS-1:0] bank_valid,
    input wire [`LMF_BANKS-1:0] bank_write,
    input wire [`LMF_BANKS-1:0] bank_patrol,
    input wire [`LMF_BANKS-1:0] bank_perm,
    input wire [`LMF_BANKS*ADDR_W-1:0] bank_addr,
    input wire [`LMF_BANKS*SOURCE_W-1:0] bank_source,  // write slot, scrubber last
    // write ports, this lane's word
    input wire [WRITE_PORTS-1:0] port_wen,
    input wire [WRITE_PORTS*`LMF_LANE_W-1:0] port_wdata,
    input wire [ADDR_W-1:0] perm_page,
    // scrubber
    input wire scrub_init,
    input wire scrub_capture,
    input wire [`LMF_BANK_W-1:0] scrub_bank,
    input wire [ADDR_W-1:0] scrub_addr,
    // read ports
    input wire [READ_PORTS-1:0] read_valid,
    input wire [READ_PORTS*`LMF_BANK_W-1:0] read_bank,
    output wire [READ_PORTS*`LMF_LANE_W-1:0] read_data,
    // per bank flags
    output wire [`LMF_BANKS-1:0] bank_mismatch,
    output wire [`LMF_BANKS-1:0] bank_corrected,
    output wire [`LMF_BANKS-1:0] bank_poison
);

  localparam BANKS = `LMF_BANKS;
  localparam BANK_W = `LMF_BANK_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam SOURCES = WRITE_PORTS + 1;
  localparam SLOTS = 1 << SOURCE_W;  // source table padded to the select width
  localparam POISON_BIT = LANE_W - 1;

  reg  [      LANE_W-1:0] hold_data_reg;
  reg                     hold_need_reg;
  wire [       SLOTS-1:0] source_wen;
  wire [SLOTS*LANE_W-1:0] source_wdata;
  wire [BANKS*LANE_W-1:0] slice_data;
  wire [       BANKS-1:0] slice_valid;

  // WRITE SOURCES
  // The scrubber writes zero during init and its buffered row afterwards.
  assign source_wen = {{(SLOTS - SOURCES) {1'b0}}, scrub_init | hold_need_reg, port_wen};
  assign source_wdata = {
    {(SLOTS - SOURCES) * LANE_W{1'b0}}, scrub_init ? {LANE_W{1'b0}} : hold_data_reg, port_wdata
  };

  // BANK SLICES
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [SOURCE_W-1:0] source;
      wire [  ADDR_W-1:0] request_addr;

      assign source = bank_source[bank*SOURCE_W+:SOURCE_W];
      assign request_addr = bank_perm[bank] ? perm_page : bank_addr[bank*ADDR_W+:ADDR_W];

      lmf_spm_slice #(
          .PAGES (PAGES),
          .ADDR_W(ADDR_W)
      ) u_slice (
          .clk         (clk),
          .rst_n       (rst_n),
          .req_valid   (bank_valid[bank]),
          .req_write   (bank_write[bank]),
          .req_patrol  (bank_patrol[bank]),
          .req_addr    (request_addr),
          .req_wen     (source_wen[source]),
          .req_wdata   (source_wdata[source*LANE_W+:LANE_W]),
          .scrub_addr  (scrub_addr),
          .wr_mismatch (bank_mismatch[bank]),
          .rd_valid    (slice_valid[bank]),
          .rd_corrected(bank_corrected[bank]),
          .rd_data     (slice_data[bank*LANE_W+:LANE_W])
      );

      assign bank_poison[bank] = slice_valid[bank] & slice_data[bank*LANE_W+POISON_BIT];
    end
  endgenerate

  // SCRUB BUFFER
  always @(posedge clk) begin
    if (scrub_capture) begin
      hold_data_reg <= slice_data[scrub_bank*LANE_W+:LANE_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_need_reg <= 1'b0;
    end else if (scrub_capture) begin
      hold_need_reg <= bank_corrected[scrub_bank] | bank_poison[scrub_bank];
    end
  end

  // READ PORTS
  // Data is forced to zero outside a response, so a port never sees a word read for another.
  genvar port;
  generate
    for (port = 0; port < READ_PORTS; port = port + 1) begin : g_read
      wire [BANK_W-1:0] select;

      assign select = read_bank[port*BANK_W+:BANK_W];
      assign read_data[port*LANE_W+:LANE_W] =
          {LANE_W{read_valid[port]}} & slice_data[select*LANE_W+:LANE_W];
    end
  endgenerate

endmodule
