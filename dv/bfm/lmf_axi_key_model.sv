module lmf_axi_key_model #(
    parameter int            DATA_WIDTH   = 512,
    parameter int            ADDR_WIDTH   = 48,
    parameter int            ID_WIDTH     = 6,
    parameter logic   [63:0] BASE_ADDR    = 64'h0,
    parameter longint        MEM_BYTES    = 64'd16777216,
    parameter int            MAX_READS    = 64,
    parameter                NAME         = "key",
    parameter int            SEED         = 2,
    parameter int            EXPECT_CACHE = -1,
    parameter int            EXPECT_PROT  = -1,
    parameter bit            FULL_BEATS   = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  ID_WIDTH-1:0] s_axi_arid,
    input  logic [ADDR_WIDTH-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  ID_WIDTH-1:0] s_axi_rid,
    output logic [DATA_WIDTH-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast
);

  logic                unused_awready;
  logic                unused_wready;
  logic                unused_bvalid;
  logic [ID_WIDTH-1:0] unused_bid;
  logic [         1:0] unused_bresp;

  lmf_axi_mem_model #(
      .DATA_WIDTH  (DATA_WIDTH),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .ID_WIDTH    (ID_WIDTH),
      .BASE_ADDR   (BASE_ADDR),
      .MEM_BYTES   (MEM_BYTES),
      .MAX_READS   (MAX_READS),
      .MAX_WRITES  (1),
      .NAME        (NAME),
      .SEED        (SEED),
      .EXPECT_CACHE(EXPECT_CACHE),
      .EXPECT_PROT (EXPECT_PROT),
      .FULL_BEATS  (FULL_BEATS)
  ) memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(unused_awready),
      .s_axi_awid   ('0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  ('0),
      .s_axi_awsize ('0),
      .s_axi_awburst('0),
      .s_axi_awcache('0),
      .s_axi_awprot ('0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (unused_wready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  (1'b0),
      .s_axi_bvalid (unused_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_bid    (unused_bid),
      .s_axi_bresp  (unused_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast)
  );

  // TESTBENCH ACCESS
  task automatic write_beat(input logic [63:0] addr, input logic [DATA_WIDTH-1:0] data);
    memory.write_beat(addr, data);
  endtask

  task automatic read_beat(input logic [63:0] addr, output logic [DATA_WIDTH-1:0] data);
    memory.read_beat(addr, data);
  endtask

  task automatic write_word(input logic [63:0] addr, input logic [31:0] data);
    memory.write_word(addr, data);
  endtask

  task automatic read_word(input logic [63:0] addr, output logic [31:0] data);
    memory.read_word(addr, data);
  endtask

  task automatic load_hex(input string filename);
    memory.load_hex(filename);
  endtask

  task automatic dump_hex(input string filename, input logic [63:0] addr, input longint bytes);
    memory.dump_hex(filename, addr, bytes);
  endtask

  // CONTROL
  task automatic set_latency(input int minimum, input int maximum);
    memory.set_latency(minimum, maximum);
  endtask

  task automatic set_backpressure(input int ar_pct, input int r_pct);
    memory.set_backpressure(100, 100, ar_pct, r_pct, 100);
  endtask

  task automatic set_interleave(input bit enable);
    memory.set_interleave(enable);
  endtask

  task automatic inject_range_error(input int slot, input logic [63:0] lo, input logic [63:0] hi,
                                    input logic [1:0] resp);
    memory.inject_range_error(slot, lo, hi, resp, 1, 0);
  endtask

  task automatic inject_read_error(input int n, input logic [1:0] resp);
    memory.inject_read_error(n, resp);
  endtask

  task automatic clear_errors();
    memory.clear_errors();
  endtask

  task automatic hold_range(input int slot, input logic [63:0] lo, input logic [63:0] hi,
                            input int cycles);
    memory.hold_range(slot, lo, hi, cycles);
  endtask

  function automatic bit idle();
    idle = memory.idle();
  endfunction

endmodule
