module lmf_axil_host_bfm #(
    parameter int ADDR_WIDTH = 16,
    parameter int DATA_WIDTH = 32,
    parameter int TIMEOUT_CYCLES = 20000
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      m_axil_awvalid,
    input  logic                      m_axil_awready,
    output logic [    ADDR_WIDTH-1:0] m_axil_awaddr,
    output logic [               2:0] m_axil_awprot,
    output logic                      m_axil_wvalid,
    input  logic                      m_axil_wready,
    output logic [    DATA_WIDTH-1:0] m_axil_wdata,
    output logic [(DATA_WIDTH/8)-1:0] m_axil_wstrb,
    input  logic                      m_axil_bvalid,
    output logic                      m_axil_bready,
    input  logic [               1:0] m_axil_bresp,
    output logic                      m_axil_arvalid,
    input  logic                      m_axil_arready,
    output logic [    ADDR_WIDTH-1:0] m_axil_araddr,
    output logic [               2:0] m_axil_arprot,
    input  logic                      m_axil_rvalid,
    output logic                      m_axil_rready,
    input  logic [    DATA_WIDTH-1:0] m_axil_rdata,
    input  logic [               1:0] m_axil_rresp
);

  localparam int STRB_WIDTH = DATA_WIDTH / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_ABORTED = 2'bxx;

  // STATUS AND KNOBS
  int errors = 0;
  int writes = 0;
  int reads = 0;
  int aborted = 0;
  bit fatal = 1;  // report errors as FAIL lines
  int max_delay = 0;  // random idle cycles before each valid and ready, and between AW and W

  // REQUEST TO THE DRIVER
  int next_ticket = 0;
  int serving = 0;
  bit request = 0;
  bit done = 0;
  bit request_write;
  logic [ADDR_WIDTH-1:0] request_addr;
  logic [DATA_WIDTH-1:0] request_data;
  logic [STRB_WIDTH-1:0] request_strb;
  logic [DATA_WIDTH-1:0] result_data;
  logic [1:0] result_resp;

  bit out_of_reset = 0;
  realtime drive_time = -1.0;

  initial begin
    m_axil_awvalid = 0;
    m_axil_awaddr  = '0;
    m_axil_awprot  = '0;
    m_axil_wvalid  = 0;
    m_axil_wdata   = '0;
    m_axil_wstrb   = '0;
    m_axil_bready  = 0;
    m_axil_arvalid = 0;
    m_axil_araddr  = '0;
    m_axil_arprot  = '0;
    m_axil_rready  = 0;
    void'($value$plusargs("host_max_delay=%d", max_delay));
  end

  always @(posedge clk) out_of_reset <= rst_n;

  function automatic void report_error(input string message);
    errors++;
    if (fatal) $display("FAIL %m: %s at %0t", message, $time);
    else $display("note %m: %s at %0t", message, $time);
  endfunction

  // DRIVER
  // One process drives the bus for every caller, so each call site stays small in Verilator. Outputs
  // change on the falling edge with blocking assignments, because Verilator 5.052 can commit two
  // nonblocking assignments to one signal out of order when a task loop makes both in one time step.
  task automatic random_idle();
    if (max_delay > 0) repeat ($urandom_range(max_delay, 0)) @(negedge clk);
  endtask

  task automatic drive_write();
    int address_cycles = 0;
    int data_cycles = 0;
    int response_cycles = 0;
    bit lost;
    fork
      begin
        random_idle();
        if (rst_n) begin
          m_axil_awvalid = 1;
          m_axil_awaddr  = request_addr;
          do begin
            @(posedge clk);
            address_cycles++;
          end while (m_axil_awready !== 1'b1 && rst_n && address_cycles < TIMEOUT_CYCLES);
          @(negedge clk);
          m_axil_awvalid = 0;
        end
      end
      begin
        random_idle();
        if (rst_n) begin
          m_axil_wvalid = 1;
          m_axil_wdata  = request_data;
          m_axil_wstrb  = request_strb;
          do begin
            @(posedge clk);
            data_cycles++;
          end while (m_axil_wready !== 1'b1 && rst_n && data_cycles < TIMEOUT_CYCLES);
          @(negedge clk);
          m_axil_wvalid = 0;
        end
      end
    join
    lost = !rst_n || address_cycles >= TIMEOUT_CYCLES || data_cycles >= TIMEOUT_CYCLES;

    if (!lost) begin
      random_idle();
      m_axil_bready = 1;
      do begin
        @(posedge clk);
        response_cycles++;
      end while (m_axil_bvalid !== 1'b1 && rst_n && response_cycles < TIMEOUT_CYCLES);
      result_resp = m_axil_bresp;
      lost = !rst_n || response_cycles >= TIMEOUT_CYCLES;
      @(negedge clk);
      m_axil_bready = 0;
    end

    if (lost) finish_lost($sformatf("write 0x%0h", request_addr));
    else writes++;
  endtask

  task automatic drive_read();
    int address_cycles = 0;
    int response_cycles = 0;
    bit lost;
    random_idle();
    if (rst_n) begin
      m_axil_arvalid = 1;
      m_axil_araddr  = request_addr;
      do begin
        @(posedge clk);
        address_cycles++;
      end while (m_axil_arready !== 1'b1 && rst_n && address_cycles < TIMEOUT_CYCLES);
      @(negedge clk);
      m_axil_arvalid = 0;
    end
    lost = !rst_n || address_cycles >= TIMEOUT_CYCLES;

    if (!lost) begin
      random_idle();
      m_axil_rready = 1;
      do begin
        @(posedge clk);
        response_cycles++;
      end while (m_axil_rvalid !== 1'b1 && rst_n && response_cycles < TIMEOUT_CYCLES);
      result_data = m_axil_rdata;
      result_resp = m_axil_rresp;
      lost = !rst_n || response_cycles >= TIMEOUT_CYCLES;
      @(negedge clk);
      m_axil_rready = 0;
    end

    if (lost) finish_lost($sformatf("read 0x%0h", request_addr));
    else reads++;
  endtask

  // A reset in mid-transfer is expected in reset tests, so only a timeout counts as an error.
  task automatic finish_lost(input string what);
    m_axil_awvalid = 0;
    m_axil_wvalid  = 0;
    m_axil_bready  = 0;
    m_axil_arvalid = 0;
    m_axil_rready  = 0;
    result_data    = 'x;
    result_resp    = RESP_ABORTED;
    if (rst_n) report_error($sformatf("%s timed out", what));
    else aborted++;
  endtask

  initial begin
    forever begin
      wait (request && rst_n && out_of_reset);
      if ($realtime != drive_time) @(negedge clk);
      if (request_write) drive_write();
      else drive_read();
      drive_time = $realtime;
      request = 0;
      done = 1;
    end
  end

  // Callers take tickets, so several initial blocks may share one host and are served in call order.
  task automatic transfer(input bit is_write, input logic [ADDR_WIDTH-1:0] addr,
                          input logic [DATA_WIDTH-1:0] data, input logic [STRB_WIDTH-1:0] strb,
                          output logic [DATA_WIDTH-1:0] read_data, output logic [1:0] resp);
    int ticket;
    ticket = next_ticket;
    next_ticket++;
    wait (serving == ticket);
    request_write = is_write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = strb;
    done          = 0;
    request       = 1;
    wait (done);
    read_data = result_data;
    resp      = result_resp;
    serving++;
  endtask

  // WRITE
  task automatic write_strb_resp(input logic [ADDR_WIDTH-1:0] addr,
                                 input logic [DATA_WIDTH-1:0] data,
                                 input logic [STRB_WIDTH-1:0] strb, output logic [1:0] resp);
    logic [DATA_WIDTH-1:0] unused;
    transfer(1, addr, data, strb, unused, resp);
  endtask

  task automatic write_resp(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data,
                            output logic [1:0] resp);
    write_strb_resp(addr, data, {STRB_WIDTH{1'b1}}, resp);
  endtask

  task automatic write(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data);
    logic [1:0] resp;
    write_strb_resp(addr, data, {STRB_WIDTH{1'b1}}, resp);
    if (resp !== RESP_OKAY && resp !== RESP_ABORTED)
      report_error($sformatf("write 0x%0h answered %0d", addr, resp));
  endtask

  task automatic write_expect_resp(input logic [ADDR_WIDTH-1:0] addr,
                                   input logic [DATA_WIDTH-1:0] data,
                                   input logic [1:0] expected_resp);
    logic [1:0] resp;
    write_resp(addr, data, resp);
    if (resp !== RESP_ABORTED && resp !== expected_resp)
      report_error($sformatf("write 0x%0h answered %0d, expected %0d", addr, resp, expected_resp));
  endtask

  // READ
  task automatic read_resp(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data,
                           output logic [1:0] resp);
    transfer(0, addr, '0, '0, data, resp);
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp !== RESP_OKAY && resp !== RESP_ABORTED)
      report_error($sformatf("read 0x%0h answered %0d", addr, resp));
  endtask

  task automatic read_expect(input logic [ADDR_WIDTH-1:0] addr,
                             input logic [DATA_WIDTH-1:0] expected,
                             input logic [DATA_WIDTH-1:0] mask = {DATA_WIDTH{1'b1}});
    logic [DATA_WIDTH-1:0] data;
    logic [           1:0] resp;
    read_resp(addr, data, resp);
    if (resp === RESP_ABORTED) return;
    if (resp !== RESP_OKAY) report_error($sformatf("read 0x%0h answered %0d", addr, resp));
    else if ((data & mask) !== (expected & mask))
      report_error(
          $sformatf(
          "read 0x%0h returned 0x%0h, expected 0x%0h under mask 0x%0h", addr, data, expected, mask
          ));
  endtask

  task automatic read_expect_resp(input logic [ADDR_WIDTH-1:0] addr,
                                  input logic [1:0] expected_resp);
    logic [DATA_WIDTH-1:0] data;
    logic [           1:0] resp;
    read_resp(addr, data, resp);
    if (resp !== RESP_ABORTED && resp !== expected_resp)
      report_error($sformatf("read 0x%0h answered %0d, expected %0d", addr, resp, expected_resp));
  endtask

  // Reads until (data & mask) == expected, and counts an error after max_reads reads.
  task automatic poll(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] mask,
                      input logic [DATA_WIDTH-1:0] expected, input int max_reads,
                      output logic [DATA_WIDTH-1:0] data);
    logic [1:0] resp;
    for (int attempt = 0; attempt < max_reads; attempt++) begin
      read_resp(addr, data, resp);
      if (resp === RESP_ABORTED) return;
      if (resp === RESP_OKAY && (data & mask) === (expected & mask)) return;
    end
    report_error($sformatf(
                 "poll 0x%0h still 0x%0h after %0d reads, waiting for 0x%0h under mask 0x%0h",
                 addr,
                 data,
                 max_reads,
                 expected,
                 mask
                 ));
  endtask

endmodule
