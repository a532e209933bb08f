module lmf_axi_mem_model #(
    parameter int DATA_WIDTH = 512,
    parameter int ADDR_WIDTH = 48,
    parameter int ID_WIDTH = 6,
    parameter logic [63:0] BASE_ADDR = 64'h0,
    parameter longint MEM_BYTES = 64'd16777216,
    parameter int MAX_READS = 64,
    parameter int MAX_WRITES = 64,
    parameter NAME = "mem",
    parameter int SEED = 1,
    parameter int EXPECT_CACHE = -1,  // checked against AxCACHE unless negative
    parameter int EXPECT_PROT = -1,  // checked against AxPROT unless negative
    parameter bit FULL_BEATS = 0  // require 64-byte beats and full write strobes
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      s_axi_awvalid,
    output logic                      s_axi_awready,
    input  logic [      ID_WIDTH-1:0] s_axi_awid,
    input  logic [    ADDR_WIDTH-1:0] s_axi_awaddr,
    input  logic [               7:0] s_axi_awlen,
    input  logic [               2:0] s_axi_awsize,
    input  logic [               1:0] s_axi_awburst,
    input  logic [               3:0] s_axi_awcache,
    input  logic [               2:0] s_axi_awprot,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,
    input  logic [    DATA_WIDTH-1:0] s_axi_wdata,
    input  logic [(DATA_WIDTH/8)-1:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    output logic                      s_axi_bvalid,
    input  logic                      s_axi_bready,
    output logic [      ID_WIDTH-1:0] s_axi_bid,
    output logic [               1:0] s_axi_bresp,
    input  logic                      s_axi_arvalid,
    output logic                      s_axi_arready,
    input  logic [      ID_WIDTH-1:0] s_axi_arid,
    input  logic [    ADDR_WIDTH-1:0] s_axi_araddr,
    input  logic [               7:0] s_axi_arlen,
    input  logic [               2:0] s_axi_arsize,
    input  logic [               1:0] s_axi_arburst,
    input  logic [               3:0] s_axi_arcache,
    input  logic [               2:0] s_axi_arprot,
    output logic                      s_axi_rvalid,
    input  logic                      s_axi_rready,
    output logic [      ID_WIDTH-1:0] s_axi_rid,
    output logic [    DATA_WIDTH-1:0] s_axi_rdata,
    output logic [               1:0] s_axi_rresp,
    output logic                      s_axi_rlast
);

  localparam int BEAT_BYTES = DATA_WIDTH / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int MEM_BEATS = int'(MEM_BYTES / BEAT_BYTES);
  localparam int IDS = 1 << ID_WIDTH;
  localparam int MAX_BEATS = 16;
  localparam int PAGE_SHIFT = 12;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [DATA_WIDTH-1:0] ERROR_DATA = {(DATA_WIDTH / 32) {32'hdead_beef}};
  localparam int ERROR_RANGES = 4;

  logic [DATA_WIDTH-1:0] mem[MEM_BEATS];

  // KNOBS
  int lat_min = 4;
  int lat_max = 4;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int ar_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  bit interleave = 0;  // read beats of different IDs may alternate
  bit protocol_fatal = 1;  // report protocol errors as FAIL lines
  logic [31:0] rng_state = 32'h1 + SEED;

  // STATISTICS
  int protocol_errors = 0;
  int rd_bursts = 0;
  int wr_bursts = 0;
  int rd_beats = 0;
  int wr_beats = 0;
  int error_bursts = 0;
  int reordered = 0;  // bursts started ahead of an older burst
  int max_rd_outstanding = 0;
  longint cycle = 0;

  // ERROR INJECTION
  logic [63:0] err_lo[ERROR_RANGES];
  logic [63:0] err_hi[ERROR_RANGES];
  logic [1:0] err_resp[ERROR_RANGES];
  bit err_on_read[ERROR_RANGES];
  bit err_on_write[ERROR_RANGES];
  int rd_err_countdown = 0;
  int wr_err_countdown = 0;
  logic [1:0] rd_err_resp = RESP_SLVERR;
  logic [1:0] wr_err_resp = RESP_SLVERR;
  logic [63:0] hold_lo[ERROR_RANGES];
  logic [63:0] hold_hi[ERROR_RANGES];
  int hold_cycles[ERROR_RANGES];

  // READ TABLE
  bit rd_valid[MAX_READS];
  bit rd_started[MAX_READS];
  logic [ID_WIDTH-1:0] rd_id[MAX_READS];
  logic [63:0] rd_addr[MAX_READS];
  logic [7:0] rd_len[MAX_READS];
  logic [2:0] rd_size[MAX_READS];
  logic [1:0] rd_resp[MAX_READS];
  int rd_beat[MAX_READS];
  longint rd_due[MAX_READS];
  int rd_ticket[MAX_READS];
  longint rd_order[MAX_READS];
  int rd_issued[IDS];
  int rd_retired[IDS];
  int rd_count = 0;
  int rd_current = -1;
  longint rd_sequence = 0;

  // WRITE ADDRESS QUEUE AND RESPONSE TABLE
  logic [ID_WIDTH-1:0] aw_id[MAX_WRITES];
  logic [63:0] aw_addr[MAX_WRITES];
  logic [7:0] aw_len[MAX_WRITES];
  logic [2:0] aw_size[MAX_WRITES];
  logic [1:0] aw_resp[MAX_WRITES];
  int aw_ticket[MAX_WRITES];
  int aw_head = 0;
  int aw_tail = 0;
  int aw_count = 0;
  int w_beat = 0;
  bit b_valid[MAX_WRITES];
  logic [ID_WIDTH-1:0] b_id[MAX_WRITES];
  logic [1:0] b_resp[MAX_WRITES];
  longint b_due[MAX_WRITES];
  int b_ticket[MAX_WRITES];
  int b_issued[IDS];
  int b_retired[IDS];
  int wr_outstanding = 0;
  int b_current = -1;

  // HANDSHAKE STABILITY
  bit aw_held = 0;
  bit w_held = 0;
  bit ar_held = 0;
  logic [ID_WIDTH+ADDR_WIDTH+12:0] aw_last;
  logic [DATA_WIDTH+DATA_WIDTH/8:0] w_last;
  logic [ID_WIDTH+ADDR_WIDTH+12:0] ar_last;

  initial begin
    string prefix;
    prefix = NAME;
    void'($value$plusargs({prefix, "_lat_min=%d"}, lat_min));
    void'($value$plusargs({prefix, "_lat_max=%d"}, lat_max));
    if ($value$plusargs({prefix, "_ready_pct=%d"}, aw_ready_pct)) begin
      w_ready_pct  = aw_ready_pct;
      ar_ready_pct = aw_ready_pct;
    end
    if ($value$plusargs({prefix, "_valid_pct=%d"}, r_valid_pct)) b_valid_pct = r_valid_pct;
    void'($value$plusargs({prefix, "_interleave=%d"}, interleave));
    if ($value$plusargs({prefix, "_seed=%d"}, rng_state)) rng_state = rng_state + 1;
    if (rng_state == 0) rng_state = 1;
    if (lat_max < lat_min) lat_max = lat_min;
    for (int s = 0; s < ERROR_RANGES; s++) clear_range_error(s);
    for (int s = 0; s < ERROR_RANGES; s++) clear_hold(s);
    for (int i = 0; i < MEM_BEATS; i++) mem[i] = '0;
  end

  // RANDOM NUMBERS
  // A private xorshift generator keeps the memory's own choices independent of testbench calls.
  function automatic logic [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return percent >= 100 || (random32() % 100) < percent;
  endfunction

  function automatic int latency();
    return lat_min + int'(random32() % (lat_max - lat_min + 1));
  endfunction

  // ADDRESS HELPERS
  function automatic logic [63:0] beat_address(input logic [63:0] start, input logic [2:0] size,
                                               input int beat);
    logic [63:0] aligned;
    aligned = start & ~((64'd1 << size) - 1);
    return (beat == 0) ? start : aligned + (64'(beat) << size);
  endfunction

  function automatic logic [63:0] last_address(input logic [63:0] start, input logic [7:0] len,
                                               input logic [2:0] size);
    return (start & ~((64'd1 << size) - 1)) + ((64'(len) + 1) << size) - 1;
  endfunction

  function automatic bit in_memory(input logic [63:0] first, input logic [63:0] last);
    return first >= BASE_ADDR && last < BASE_ADDR + 64'(MEM_BYTES) && first <= last;
  endfunction

  function automatic longint beat_index(input logic [63:0] addr);
    return longint'((addr - BASE_ADDR) >> BEAT_SHIFT);
  endfunction

  function automatic void protocol_error(input string message);
    protocol_errors++;
    if (protocol_fatal) $display("FAIL %m: %s at %0t", message, $time);
    else $display("note %m: %s at %0t", message, $time);
  endfunction

  function automatic void check_burst(input string kind, input logic [ID_WIDTH-1:0] id,
                                      input logic [63:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      input logic [3:0] cache, input logic [2:0] prot);
    if (EXPECT_CACHE >= 0 && cache !== 4'(EXPECT_CACHE))
      protocol_error($sformatf("%s id %0d has cache attribute %0d", kind, id, cache));
    if (EXPECT_PROT >= 0 && prot !== 3'(EXPECT_PROT))
      protocol_error($sformatf("%s id %0d has protection attribute %0d", kind, id, prot));
    if (FULL_BEATS && size != BEAT_SHIFT)
      protocol_error($sformatf("%s id %0d has size %0d", kind, id, size));
    if (burst !== BURST_INCR)
      protocol_error($sformatf("%s id %0d burst type %0d is not INCR", kind, id, burst));
    if (len >= MAX_BEATS) protocol_error($sformatf("%s id %0d has %0d beats", kind, id, len + 1));
    if (size > BEAT_SHIFT)
      protocol_error($sformatf("%s id %0d size %0d exceeds the bus", kind, id, size));
    if ((addr >> PAGE_SHIFT) != (last_address(addr, len, size) >> PAGE_SHIFT))
      protocol_error($sformatf(
                     "%s id %0d at 0x%0h with %0d beats crosses 4 KB", kind, id, addr, len + 1));
  endfunction

  // Injected errors are decided when the address is accepted and apply to every beat.
  function automatic logic [1:0] injected_resp(input bit is_read, input logic [63:0] first,
                                               input logic [63:0] last);
    logic [1:0] resp;
    resp = RESP_OKAY;
    if (!in_memory(first, last)) resp = RESP_DECERR;
    for (int s = 0; s < ERROR_RANGES; s++) begin
      if ((is_read ? err_on_read[s] : err_on_write[s]) && first <= err_hi[s] && err_lo[s] <= last)
        resp = err_resp[s];
    end
    if (is_read && rd_err_countdown > 0) begin
      rd_err_countdown--;
      if (rd_err_countdown == 0) resp = rd_err_resp;
    end
    if (!is_read && wr_err_countdown > 0) begin
      wr_err_countdown--;
      if (wr_err_countdown == 0) resp = wr_err_resp;
    end
    if (resp != RESP_OKAY) error_bursts++;
    return resp;
  endfunction

  // CHANNEL ACCEPT
  function automatic void accept_read_address();
    int slot;
    slot = 0;
    while (rd_valid[slot]) slot++;
    check_burst("read", s_axi_arid, 64'(s_axi_araddr), s_axi_arlen, s_axi_arsize, s_axi_arburst,
                s_axi_arcache, s_axi_arprot);
    rd_valid[slot] = 1;
    rd_started[slot] = 0;
    rd_id[slot] = s_axi_arid;
    rd_addr[slot] = 64'(s_axi_araddr);
    rd_len[slot] = s_axi_arlen;
    rd_size[slot] = s_axi_arsize;
    rd_beat[slot] = 0;
    rd_due[slot] = cycle +
        held_latency(64'(s_axi_araddr), last_address(64'(s_axi_araddr), s_axi_arlen, s_axi_arsize));
    rd_ticket[slot] = rd_issued[s_axi_arid];
    rd_order[slot] = rd_sequence;
    rd_resp[slot] = injected_resp(1, 64'(s_axi_araddr),
                                  last_address(64'(s_axi_araddr), s_axi_arlen, s_axi_arsize));
    rd_issued[s_axi_arid]++;
    rd_sequence++;
    rd_count++;
    rd_bursts++;
    if (rd_count > max_rd_outstanding) max_rd_outstanding = rd_count;
  endfunction

  function automatic void accept_write_address();
    check_burst("write", s_axi_awid, 64'(s_axi_awaddr), s_axi_awlen, s_axi_awsize, s_axi_awburst,
                s_axi_awcache, s_axi_awprot);
    aw_id[aw_tail] = s_axi_awid;
    aw_addr[aw_tail] = 64'(s_axi_awaddr);
    aw_len[aw_tail] = s_axi_awlen;
    aw_size[aw_tail] = s_axi_awsize;
    aw_ticket[aw_tail] = b_issued[s_axi_awid];
    aw_resp[aw_tail] = injected_resp(0, 64'(s_axi_awaddr),
                                     last_address(64'(s_axi_awaddr), s_axi_awlen, s_axi_awsize));
    b_issued[s_axi_awid]++;
    aw_tail = (aw_tail + 1) % MAX_WRITES;
    aw_count++;
    wr_outstanding++;
    wr_bursts++;
  endfunction

  // The burst always ends after AWLEN + 1 beats, whatever WLAST says, so a wrong WLAST cannot shift the bursts behind it.
  function automatic void accept_write_beat();
    logic [63:0] addr;
    logic [DATA_WIDTH-1:0] merged;
    longint index;
    int slot;
    bit last;
    addr = beat_address(aw_addr[aw_head], aw_size[aw_head], w_beat);
    last = (w_beat == int'(aw_len[aw_head]));
    if (FULL_BEATS && s_axi_wstrb !== '1)
      protocol_error($sformatf(
                     "write id %0d beat %0d has strobes %h", aw_id[aw_head], w_beat, s_axi_wstrb));
    if (s_axi_wlast !== last)
      protocol_error($sformatf(
                     "write id %0d beat %0d of %0d has WLAST %b",
                     aw_id[aw_head],
                     w_beat,
                     aw_len[aw_head] + 1,
                     s_axi_wlast
                     ));
    if (aw_resp[aw_head] == RESP_OKAY) begin
      index  = beat_index(addr);
      merged = mem[index];
      /* verilator unroll_disable */
      for (int b = 0; b < BEAT_BYTES; b++) if (s_axi_wstrb[b]) merged[8*b+:8] = s_axi_wdata[8*b+:8];
      mem[index] = merged;
    end
    wr_beats++;
    w_beat++;
    if (last) begin
      slot = 0;
      while (b_valid[slot]) slot++;
      b_valid[slot]  = 1;
      b_id[slot]     = aw_id[aw_head];
      b_resp[slot]   = aw_resp[aw_head];
      b_due[slot]    = cycle + latency();
      b_ticket[slot] = aw_ticket[aw_head];
      aw_head        = (aw_head + 1) % MAX_WRITES;
      aw_count--;
      w_beat = 0;
    end
  endfunction

  // RESPONSE CHOICE
  // The table scans keep unroll_disable so that Verilator builds them as loops, which keeps its build short.
  // Only the oldest burst of each ID may start, and a random one of those is taken.
  function automatic int pick_read();
    int eligible;
    int choice;
    longint oldest;
    eligible = 0;
    oldest   = rd_sequence;
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_READS; i++) begin
      if (rd_valid[i] && !rd_started[i] && rd_order[i] < oldest) oldest = rd_order[i];
      if (rd_valid[i] && rd_due[i] <= cycle && rd_ticket[i] == rd_retired[rd_id[i]]) eligible++;
    end
    if (eligible == 0) return -1;
    choice = int'(random32() % eligible);
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_READS; i++) begin
      if (rd_valid[i] && rd_due[i] <= cycle && rd_ticket[i] == rd_retired[rd_id[i]]) begin
        if (choice == 0) begin
          if (!rd_started[i] && rd_order[i] != oldest) reordered++;
          return i;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic int pick_write_response();
    int eligible;
    int choice;
    eligible = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_WRITES; i++) begin
      if (b_valid[i] && b_due[i] <= cycle && b_ticket[i] == b_retired[b_id[i]]) eligible++;
    end
    if (eligible == 0) return -1;
    choice = int'(random32() % eligible);
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_WRITES; i++) begin
      if (b_valid[i] && b_due[i] <= cycle && b_ticket[i] == b_retired[b_id[i]]) begin
        if (choice == 0) return i;
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic void clear_transfers();
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_READS; i++) rd_valid[i] = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < MAX_WRITES; i++) b_valid[i] = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < IDS; i++) begin
      rd_issued[i]  = 0;
      rd_retired[i] = 0;
      b_issued[i]   = 0;
      b_retired[i]  = 0;
    end
    rd_count       = 0;
    rd_current     = -1;
    aw_head        = 0;
    aw_tail        = 0;
    aw_count       = 0;
    w_beat         = 0;
    wr_outstanding = 0;
    b_current      = -1;
    aw_held        = 0;
    w_held         = 0;
    ar_held        = 0;
  endfunction

  // STABILITY CHECKS
  function automatic void check_inputs();
    // Icarus misreads $isunknown on a concatenation, so the check uses a reduction instead.
    if ((^{s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_rready, s_axi_bready}) === 1'bx)
      protocol_error("valid or ready input is unknown");
    if (aw_held && (!s_axi_awvalid || aw_last !== {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize,
                                                    s_axi_awburst}))
      protocol_error("write address changed or dropped before AWREADY");
    if (w_held && (!s_axi_wvalid || w_last !== {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
      protocol_error("write data changed or dropped before WREADY");
    if (ar_held && (!s_axi_arvalid || ar_last !== {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize,
                                                    s_axi_arburst}))
      protocol_error("read address changed or dropped before ARREADY");
    aw_held = s_axi_awvalid && !s_axi_awready;
    w_held  = s_axi_wvalid && !s_axi_wready;
    ar_held = s_axi_arvalid && !s_axi_arready;
    aw_last = {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst};
    w_last  = {s_axi_wdata, s_axi_wstrb, s_axi_wlast};
    ar_last = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};
  endfunction

  // CLOCKED BEHAVIOUR
  logic [63:0] read_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_transfers();
      s_axi_awready <= 0;
      s_axi_wready  <= 0;
      s_axi_arready <= 0;
      s_axi_rvalid  <= 0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= RESP_OKAY;
      s_axi_rlast   <= 0;
      s_axi_bvalid  <= 0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= RESP_OKAY;
    end else begin
      cycle++;
      check_inputs();

      // accepted transfers
      if (s_axi_awvalid && s_axi_awready) accept_write_address();
      if (s_axi_wvalid && s_axi_wready) accept_write_beat();
      if (s_axi_arvalid && s_axi_arready) accept_read_address();
      if (s_axi_rvalid && s_axi_rready) begin
        rd_beats++;
        if (rd_beat[rd_current] == int'(rd_len[rd_current])) begin
          rd_valid[rd_current] = 0;
          rd_retired[rd_id[rd_current]]++;
          rd_count--;
          rd_current = -1;
        end else begin
          rd_beat[rd_current]++;
          if (interleave) rd_current = -1;
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        b_valid[b_current] = 0;
        b_retired[b_id[b_current]]++;
        wr_outstanding--;
        b_current = -1;
      end

      // read data
      if (!s_axi_rvalid || s_axi_rready) begin
        s_axi_rvalid <= 0;
        if (chance(r_valid_pct)) begin
          if (rd_current < 0) rd_current = pick_read();
          if (rd_current >= 0) begin
            read_addr = beat_address(rd_addr[rd_current], rd_size[rd_current], rd_beat[rd_current]);
            rd_started[rd_current] = 1;
            s_axi_rvalid <= 1;
            s_axi_rid <= rd_id[rd_current];
            s_axi_rresp <= rd_resp[rd_current];
            s_axi_rlast <= (rd_beat[rd_current] == int'(rd_len[rd_current]));
            s_axi_rdata <= (rd_resp[rd_current] == RESP_OKAY) ? mem[beat_index(
                read_addr
            )] : ERROR_DATA;
          end
        end
      end

      // write response
      if (!s_axi_bvalid || s_axi_bready) begin
        s_axi_bvalid <= 0;
        if (chance(b_valid_pct)) begin
          b_current = pick_write_response();
          if (b_current >= 0) begin
            s_axi_bvalid <= 1;
            s_axi_bid    <= b_id[b_current];
            s_axi_bresp  <= b_resp[b_current];
          end
        end
      end

      // ready for the next cycle
      s_axi_awready <= wr_outstanding < MAX_WRITES && chance(aw_ready_pct);
      s_axi_wready  <= aw_count > 0 && chance(w_ready_pct);
      s_axi_arready <= rd_count < MAX_READS && chance(ar_ready_pct);
    end
  end

  // TESTBENCH ACCESS
  task automatic write_beat(input logic [63:0] addr, input logic [DATA_WIDTH-1:0] data);
    mem[beat_index(addr)] = data;
  endtask

  task automatic read_beat(input logic [63:0] addr, output logic [DATA_WIDTH-1:0] data);
    data = mem[beat_index(addr)];
  endtask

  task automatic write_word(input logic [63:0] addr, input logic [31:0] data);
    mem[beat_index(addr)][8*addr[BEAT_SHIFT-1:0]+:32] = data;
  endtask

  task automatic read_word(input logic [63:0] addr, output logic [31:0] data);
    data = mem[beat_index(addr)][8*addr[BEAT_SHIFT-1:0]+:32];
  endtask

  // @ lines in the file are beat indices counted from BASE_ADDR.
  task automatic load_hex(input string filename);
    $readmemh(filename, mem);
  endtask

  task automatic dump_hex(input string filename, input logic [63:0] addr, input longint bytes);
    $writememh(filename, mem, beat_index(addr), beat_index(addr + 64'(bytes) - 1));
  endtask

  task automatic fill(input logic [DATA_WIDTH-1:0] value);
    for (int i = 0; i < MEM_BEATS; i++) mem[i] = value;
  endtask

  // CONTROL
  task automatic set_latency(input int minimum, input int maximum);
    lat_min = minimum;
    lat_max = (maximum < minimum) ? minimum : maximum;
  endtask

  task automatic set_backpressure(input int aw_pct, input int w_pct, input int ar_pct,
                                  input int r_pct, input int b_pct);
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    ar_ready_pct = ar_pct;
    r_valid_pct  = r_pct;
    b_valid_pct  = b_pct;
  endtask

  task automatic set_interleave(input bit enable);
    interleave = enable;
  endtask

  task automatic set_protocol_fatal(input bit enable);
    protocol_fatal = enable;
  endtask

  // Every burst that touches [lo, hi] is answered with resp, on reads, writes or both.
  task automatic inject_range_error(input int slot, input logic [63:0] lo, input logic [63:0] hi,
                                    input logic [1:0] resp, input bit on_read, input bit on_write);
    err_lo[slot]       = lo;
    err_hi[slot]       = hi;
    err_resp[slot]     = resp;
    err_on_read[slot]  = on_read;
    err_on_write[slot] = on_write;
  endtask

  task automatic clear_range_error(input int slot);
    err_on_read[slot]  = 0;
    err_on_write[slot] = 0;
  endtask

  // The n-th read (or write) burst accepted after the call is answered with resp, n counting from 1.
  task automatic inject_read_error(input int n, input logic [1:0] resp);
    rd_err_countdown = n;
    rd_err_resp      = resp;
  endtask

  task automatic inject_write_error(input int n, input logic [1:0] resp);
    wr_err_countdown = n;
    wr_err_resp      = resp;
  endtask

  task automatic clear_errors();
    for (int s = 0; s < ERROR_RANGES; s++) clear_range_error(s);
    rd_err_countdown = 0;
    wr_err_countdown = 0;
  endtask

  // A read burst that touches [lo, hi] of a held range gets that range's latency in place of
  // the random one. The random draw is still made, so other bursts see the same sequence.
  task automatic hold_range(input int slot, input logic [63:0] lo, input logic [63:0] hi,
                            input int cycles);
    hold_lo[slot]     = lo;
    hold_hi[slot]     = hi;
    hold_cycles[slot] = cycles;
  endtask

  task automatic clear_hold(input int slot);
    hold_cycles[slot] = -1;
  endtask

  function automatic int held_latency(input logic [63:0] first, input logic [63:0] last);
    int cycles;
    cycles = latency();
    for (int s = 0; s < ERROR_RANGES; s++) begin
      if (hold_cycles[s] >= 0 && first <= hold_hi[s] && hold_lo[s] <= last) cycles = hold_cycles[s];
    end
    return cycles;
  endfunction

  function automatic bit idle();
    idle = rd_count == 0 && wr_outstanding == 0;
  endfunction

endmodule
