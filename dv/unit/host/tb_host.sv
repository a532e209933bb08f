// Register slave of the host interface: access, reset in mid-access, first cycle after reset, interrupt.
module tb_host;

  localparam WATCHDOG_CYCLES = 200000;
  localparam CTXS = 16;
  localparam UNIT_WORDS = 1024;
  localparam RANDOM_ACCESSES = 3000;

  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_STATUS = 16'h0004;
  localparam [15:0] ADDR_IRQ_STATUS = 16'h0008;
  localparam [15:0] ADDR_IRQ_MASK = 16'h000C;
  localparam [15:0] ADDR_IRQ_CTRL = 16'h0010;
  localparam [15:0] ADDR_HALT = 16'h0014;
  localparam [31:0] ID_VALUE = 32'h4C4D_4601;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycles = 0;
  integer errors = 0;
  integer seed;
  integer i;
  integer accesses;

  // DUT PORTS
  reg         awvalid = 1'b0;
  wire        awready;
  reg  [15:0] awaddr = 16'd0;
  reg         wvalid = 1'b0;
  wire        wready;
  reg  [31:0] wdata = 32'd0;
  wire        bvalid;
  reg         bready = 1'b0;
  wire [ 1:0] bresp;
  reg         arvalid = 1'b0;
  wire        arready;
  reg  [15:0] araddr = 16'd0;
  wire        rvalid;
  reg         rready = 1'b0;
  wire [31:0] rdata;
  wire [ 1:0] rresp;

  wire        reg_wr_valid;
  wire        reg_rd_valid;
  wire [15:0] reg_addr;
  wire [31:0] reg_wdata;
  reg  [31:0] unit_rdata = 32'd0;

  reg         spm_init_done = 1'b0;
  reg         dma_idle = 1'b1;
  reg         key_idle = 1'b1;
  reg         ring_idle = 1'b1;
  reg         rel_fatal = 1'b0;
  reg         rec_evt_valid = 1'b0;
  reg  [ 3:0] rec_evt_ctx = 4'd0;
  reg         rec_evt_fault = 1'b0;
  wire [15:0] ctx_halt;
  wire        irq;

  lmf_host_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .reg_wr_valid  (reg_wr_valid),
      .reg_rd_valid  (reg_rd_valid),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .ctx_reg_rdata (unit_rdata),
      .cmd_reg_rdata (32'd0),
      .key_reg_rdata (32'd0),
      .rel_reg_rdata (32'd0),
      .spm_init_done (spm_init_done),
      .dma_idle      (dma_idle),
      .key_idle      (key_idle),
      .ring_idle     (ring_idle),
      .rel_fatal     (rel_fatal),
      .rec_evt_valid (rec_evt_valid),
      .rec_evt_ctx   (rec_evt_ctx),
      .rec_evt_fault (rec_evt_fault),
      .ctx_halt      (ctx_halt),
      .irq           (irq)
  );

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic fail(input [8*40-1:0] what, input [31:0] got, input [31:0] expected);
    begin
      errors = errors + 1;
      $display("FAIL %0s: got %h expected %h at cycle %0d", what, got, expected, cycles);
    end
  endtask

  // UNIT MODEL
  // A unit with a 1,024-word scratch block at 0x1000, answering one cycle after the read strobe.
  reg [31:0] unit_mem[0:UNIT_WORDS-1];
  reg [31:0] unit_expect[0:UNIT_WORDS-1];
  integer unit_writes = 0;

  function automatic unit_hit(input [15:0] addr);
    unit_hit = (addr[15:12] == 4'h1);
  endfunction

  always @(posedge clk) begin
    unit_rdata <= 32'd0;
    if (rst_n) begin
      if (reg_wr_valid && reg_rd_valid) fail("write and read strobe together", 1, 0);
      if ((reg_wr_valid || reg_rd_valid) && (reg_addr[1:0] != 2'd0)) fail("unaligned bus", reg_addr, 0);
      if (reg_wr_valid && unit_hit(reg_addr)) begin
        unit_mem[reg_addr[11:2]] <= reg_wdata;
        unit_writes <= unit_writes + 1;
      end
      if (reg_rd_valid && unit_hit(reg_addr)) unit_rdata <= unit_mem[reg_addr[11:2]];
    end
  end

  // No transfer is taken while rst_n is low, whatever the master drives.
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      fail("handshake signal high in reset", {awready, wready, arready, bvalid, rvalid}, 0);
    end
  end

  // AXI4-LITE MASTER TASKS
  reg [31:0] read_value;
  integer max_delay = 3;

  task automatic idle_random;
    integer n;
    begin
      n = $urandom % (max_delay + 1);
      repeat (n) @(posedge clk);
    end
  endtask

  task automatic axil_write(input [15:0] addr, input [31:0] data);
    reg aw_done;
    reg w_done;
    begin
      idle_random();
      aw_done = 1'b0;
      w_done  = 1'b0;
      awaddr  <= addr;
      wdata   <= data;
      // address and data in either order
      case ($urandom % 3)
        0: begin
          awvalid <= 1'b1;
          wvalid  <= 1'b1;
        end
        1: begin
          awvalid <= 1'b1;
          @(posedge clk);
          if (awready) aw_done = 1'b1;
          if (aw_done) awvalid <= 1'b0;
          wvalid <= 1'b1;
        end
        default: begin
          wvalid <= 1'b1;
          @(posedge clk);
          if (wready) w_done = 1'b1;
          if (w_done) wvalid <= 1'b0;
          awvalid <= 1'b1;
        end
      endcase
      while (!(aw_done && w_done)) begin
        @(posedge clk);
        if (awvalid && awready) begin
          aw_done = 1'b1;
          awvalid <= 1'b0;
        end
        if (wvalid && wready) begin
          w_done = 1'b1;
          wvalid <= 1'b0;
        end
      end
      idle_random();
      bready <= 1'b1;
      @(posedge clk);
      while (!bvalid) @(posedge clk);
      if (bresp != 2'b00) fail("bresp", bresp, 0);
      bready <= 1'b0;
    end
  endtask

  task automatic axil_read(input [15:0] addr, output [31:0] data);
    begin
      idle_random();
      araddr  <= addr;
      arvalid <= 1'b1;
      @(posedge clk);
      while (!arready) @(posedge clk);
      arvalid <= 1'b0;
      idle_random();
      rready <= 1'b1;
      @(posedge clk);
      while (!rvalid) @(posedge clk);
      data = rdata;
      if (rresp != 2'b00) fail("rresp", rresp, 0);
      rready <= 1'b0;
    end
  endtask

  task automatic expect_read(input [15:0] addr, input [31:0] expected);
    reg [31:0] value;
    begin
      axil_read(addr, value);
      if (value !== expected) begin
        errors = errors + 1;
        $display("FAIL read %h: got %h expected %h", addr, value, expected);
      end
    end
  endtask

  task automatic event_pulse(input [3:0] ctx, input fault);
    begin
      @(negedge clk);
      rec_evt_valid = 1'b1;
      rec_evt_ctx   = ctx;
      rec_evt_fault = fault;
      @(negedge clk);
      rec_evt_valid = 1'b0;
    end
  endtask

  task automatic apply_reset(input integer length);
    begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (length) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // REFERENCE FOR RANDOM TRAFFIC
  reg [31:0] mask_model;
  reg [31:0] halt_model;
  reg [31:0] ctrl_model;

  task automatic random_access;
    reg [15:0] addr;
    reg [31:0] data;
    reg [31:0] value;
    integer pick;
    begin
      pick = $urandom % 8;
      data = $urandom;
      case (pick)
        0, 1, 2: begin
          addr = {4'h1, 2'b00, 10'd0} | (($urandom % UNIT_WORDS) << 2);
          axil_write(addr, data);
          unit_expect[addr[11:2]] = data;
        end
        3, 4: begin
          addr = {4'h1, 2'b00, 10'd0} | (($urandom % UNIT_WORDS) << 2);
          axil_read(addr, value);
          if (value !== unit_expect[addr[11:2]]) fail("unit read", value, unit_expect[addr[11:2]]);
        end
        5: begin
          axil_write(ADDR_IRQ_MASK, data);
          mask_model = data;
          expect_read(ADDR_IRQ_MASK, mask_model);
        end
        6: begin
          axil_write(ADDR_HALT, data);
          halt_model = {16'd0, data[15:0]};
          expect_read(ADDR_HALT, halt_model);
          if (ctx_halt !== halt_model[15:0]) fail("ctx_halt", ctx_halt, halt_model);
        end
        default: begin
          // unused addresses read zero and ignore writes
          addr = 16'h0040 + (($urandom % 16) << 2);
          axil_write(addr, data);
          expect_read(addr, 32'd0);
        end
      endcase
    end
  endtask

  // MAIN SEQUENCE
  reg [31:0] value;
  integer first_cycle;  // for the waveform

  initial begin
    seed = 211;
    value = $urandom(seed);
    for (i = 0; i < UNIT_WORDS; i = i + 1) begin
      unit_mem[i] = 32'd0;
      unit_expect[i] = 32'd0;
    end

    // Access in the first cycle after reset. Valids are driven while rst_n is still low, and every
    // ready must be high at the first edge that sees rst_n high.
    repeat (4) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = 16'h1010;
    wvalid  = 1'b1;
    wdata   = 32'hA5A5_0001;
    arvalid = 1'b1;
    araddr  = ADDR_ID;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!(awready && wready && arready)) fail("ready before first edge", {awready, wready, arready}, 3'b111);
    @(posedge clk);
    #1;
    first_cycle = cycles;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    @(negedge clk);
    rready = 1'b1;
    bready = 1'b1;
    while (!(rvalid && bvalid)) @(negedge clk);
    if (rdata !== ID_VALUE) fail("first-cycle read", rdata, ID_VALUE);
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    unit_expect[16'h1010 >> 2 & (UNIT_WORDS - 1)] = 32'hA5A5_0001;
    expect_read(16'h1010, 32'hA5A5_0001);

    // RESET VALUES AND STATUS
    expect_read(ADDR_ID, ID_VALUE);
    expect_read(ADDR_STATUS, 32'h0000_0002);
    expect_read(ADDR_IRQ_STATUS, 32'd0);
    expect_read(ADDR_IRQ_MASK, 32'd0);
    expect_read(ADDR_IRQ_CTRL, 32'd0);
    expect_read(ADDR_HALT, 32'd0);
    spm_init_done = 1'b1;
    expect_read(ADDR_STATUS, 32'h0000_0003);
    dma_idle = 1'b0;
    expect_read(ADDR_STATUS, 32'h0000_0001);
    dma_idle  = 1'b1;
    key_idle  = 1'b0;
    expect_read(ADDR_STATUS, 32'h0000_0001);
    key_idle  = 1'b1;
    ring_idle = 1'b0;
    expect_read(ADDR_STATUS, 32'h0000_0001);
    ring_idle = 1'b1;
    rel_fatal = 1'b1;
    expect_read(ADDR_STATUS, 32'h0000_0007);

    // INTERRUPT
    if (irq !== 1'b0) fail("irq at rest", irq, 0);
    axil_write(ADDR_IRQ_CTRL, 32'd1);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("fatal irq", irq, 1);
    axil_write(ADDR_IRQ_CTRL, 32'd0);
    rel_fatal = 1'b0;
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("fatal irq off", irq, 0);

    event_pulse(4'd3, 1'b0);
    event_pulse(4'd9, 1'b1);
    expect_read(ADDR_IRQ_STATUS, (32'd1 << 3) | (32'd1 << (16 + 9)));
    if (irq !== 1'b0) fail("masked irq", irq, 0);
    axil_write(ADDR_IRQ_MASK, 32'd1 << (16 + 9));
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) fail("fault irq", irq, 1);
    axil_write(ADDR_IRQ_STATUS, 32'd1 << (16 + 9));
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq after clear", irq, 0);
    expect_read(ADDR_IRQ_STATUS, 32'd1 << 3);

    // A set and a clear of the same bit in one cycle leave it set.
    axil_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_read(ADDR_IRQ_STATUS, 32'd0);
    awaddr = ADDR_IRQ_STATUS;
    wdata = 32'd1 << 6;
    @(negedge clk);
    awvalid = 1'b1;
    wvalid = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    // the write strobe comes one cycle after the accept, meet it with the event
    rec_evt_valid = 1'b1;
    rec_evt_ctx = 4'd6;
    rec_evt_fault = 1'b0;
    if (!reg_wr_valid) fail("write strobe timing", 0, 1);
    @(negedge clk);
    rec_evt_valid = 1'b0;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    expect_read(ADDR_IRQ_STATUS, 32'd1 << 6);
    axil_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    axil_write(ADDR_IRQ_MASK, 32'd0);

    // RANDOM TRAFFIC
    mask_model = 32'd0;
    halt_model = 32'd0;
    ctrl_model = 32'd0;
    for (accesses = 0; accesses < RANDOM_ACCESSES; accesses = accesses + 1) random_access();

    // RESET IN MID-ACCESS
    // A write with its address taken and its data outstanding, then a read waiting for its data.
    @(negedge clk);
    awaddr  = 16'h1020;
    awvalid = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    apply_reset(3);
    if (bvalid || rvalid) fail("response after reset", {bvalid, rvalid}, 0);
    mask_model = 32'd0;
    halt_model = 32'd0;
    expect_read(ADDR_IRQ_MASK, 32'd0);
    expect_read(ADDR_HALT, 32'd0);
    if (ctx_halt !== 16'd0) fail("halt after reset", ctx_halt, 0);
    axil_write(16'h1024, 32'h1234_5678);
    unit_expect[9] = 32'h1234_5678;
    expect_read(16'h1024, 32'h1234_5678);

    @(negedge clk);
    araddr  = 16'h1024;
    arvalid = 1'b1;
    @(negedge clk);
    arvalid = 1'b0;
    @(negedge clk);
    apply_reset(2);
    repeat (4) @(posedge clk);
    if (rvalid) fail("read data after reset", rvalid, 0);

    // reset with a response held by the master
    axil_write(ADDR_HALT, 32'h0000_00F0);
    @(negedge clk);
    awaddr  = ADDR_HALT;
    wdata   = 32'h0000_000F;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (3) @(negedge clk);
    if (!bvalid) fail("response held", bvalid, 1);
    apply_reset(1);
    if (bvalid) fail("response survived reset", bvalid, 0);
    expect_read(ADDR_HALT, 32'd0);

    // access in the first cycle after the reset ended by apply_reset, write first
    @(negedge clk);
    rst_n = 1'b0;
    awaddr = 16'h1030;
    wdata = 32'hCAFE_F00D;
    awvalid = 1'b1;
    wvalid = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!(awready && wready)) fail("ready in first cycle", {awready, wready}, 2'b11);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    unit_expect[12] = 32'hCAFE_F00D;
    expect_read(16'h1030, 32'hCAFE_F00D);

    max_delay = 0;
    for (accesses = 0; accesses < RANDOM_ACCESSES / 4; accesses = accesses + 1) random_access();

    if (errors == 0) $display("PASS host");
    else $display("FAIL host %0d errors", errors);
    $finish;
  end

endmodule
