// Command expander against models of the context manager, scoreboard and reliability unit.
module tb_cmd;

  localparam WATCHDOG_CYCLES = 400000;
  localparam PHASE_CYCLES = 40000;
  localparam CTXS = 16;
  localparam QUEUE_DEPTH = 64;  // descriptors per context over the whole script
  localparam EXP_DEPTH = 2048;  // expected micro-operations per context over the whole script
  localparam FAULT_DEPTH = 16;
  localparam UOP_W = 356;
  localparam WINDOW_CREDIT = 8;
  localparam RESET_CYCLES = 3;

  reg                 clk = 1'b0;
  reg                 rst_n = 1'b0;
  integer             cycle = 0;
  integer             errors = 0;

  // DUT PORTS
  reg                 reg_wr_valid = 1'b0;
  reg                 reg_rd_valid = 1'b0;
  reg     [     15:0] reg_addr = 16'd0;
  reg     [     31:0] reg_wdata = 32'd0;
  wire    [     31:0] reg_rdata;
  reg                 desc_valid = 1'b0;
  wire                desc_ready;
  reg     [      3:0] desc_ctx = 4'd0;
  reg     [    511:0] desc_data = 512'd0;
  wire    [     15:0] cmd_ctx_idle;
  reg                 prm_wr_valid = 1'b0;
  reg     [      3:0] prm_wr_ctx = 4'd0;
  reg     [      4:0] prm_wr_beat = 5'd0;
  reg     [    511:0] prm_wr_data = 512'd0;
  reg     [   3071:0] ctx_window = 3072'd0;
  wire                disp_valid;
  reg                 disp_ready = 1'b0;
  wire    [UOP_W-1:0] disp_uop;
  reg     [     15:0] sb_ctx_credit = 16'hFFFF;
  reg                 kill_valid = 1'b0;
  reg     [      3:0] kill_ctx = 4'd0;
  wire                kill_ack;
  wire                cmd_fault_valid;
  wire    [      3:0] cmd_fault_ctx;
  wire    [      7:0] cmd_fault_code;
  wire    [     31:0] cmd_fault_info;

  lmf_cmd_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_wr_valid   (reg_wr_valid),
      .reg_rd_valid   (reg_rd_valid),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_rdata      (reg_rdata),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_ctx       (desc_ctx),
      .desc_data      (desc_data),
      .cmd_ctx_idle   (cmd_ctx_idle),
      .prm_wr_valid   (prm_wr_valid),
      .prm_wr_ctx     (prm_wr_ctx),
      .prm_wr_beat    (prm_wr_beat),
      .prm_wr_data    (prm_wr_data),
      .ctx_window     (ctx_window),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_uop       (disp_uop),
      .sb_ctx_credit  (sb_ctx_credit),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_ack       (kill_ack),
      .cmd_fault_valid(cmd_fault_valid),
      .cmd_fault_ctx  (cmd_fault_ctx),
      .cmd_fault_code (cmd_fault_code),
      .cmd_fault_info (cmd_fault_info)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task fail(input [8*48-1:0] what, input integer ctx, input [UOP_W-1:0] got,
            input [UOP_W-1:0] want);
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("FAIL %0s: context %0d at cycle %0d", what, ctx, cycle);
        $display("  got  %h", got);
        $display("  want %h", want);
      end
    end
  endtask

  // =====================================================================
  // MODEL STATE
  // =====================================================================
  reg [511:0] queue[0:CTXS*QUEUE_DEPTH-1];
  integer queue_wr[0:CTXS-1];
  integer queue_rd[0:CTXS-1];
  reg [UOP_W-1:0] expect_uop[0:CTXS*EXP_DEPTH-1];
  integer exp_wr[0:CTXS-1];
  integer exp_rd[0:CTXS-1];
  integer fault_pos[0:CTXS*FAULT_DEPTH-1];
  reg [7:0] fault_code[0:CTXS*FAULT_DEPTH-1];
  reg [31:0] fault_info[0:CTXS*FAULT_DEPTH-1];
  integer fault_wr[0:CTXS-1];
  integer fault_rd[0:CTXS-1];
  integer kill_at[0:CTXS-1];  // host kill once this many micro-operations were dispatched
  integer kill_skip[0:CTXS-1];
  integer window_count[0:CTXS-1];
  reg [CTXS-1:0] dead;  // killed, nothing may be dispatched for it
  reg [CTXS-1:0] kill_pending;
  reg [CTXS-1:0] kill_is_host;
  integer ready_pct = 100;
  integer retire_pct = 100;
  reg free_run = 1'b0;  // dispatches are not checked (reset in mid-traffic)
  reg window_full = 1'b0;  // the scoreboard takes only dispatches of the context under kill
  reg kill_seen = 1'b0;  // kill_valid at the edge before, as the scoreboard registers it
  reg [3:0] kill_seen_ctx = 4'd0;
  integer dropped = 0;
  reg models_on = 1'b0;
  integer offer_next = 0;
  integer c_model;
  integer k_model;

  // DISPATCH RATE
  integer rate_floor = 0;  // percent of cycles with a dispatch, from the first to the last
  integer rate_count;
  integer rate_first;
  integer rate_last;

  // ORDER CHECK
  reg [CTXS-1:0] order_mask = 16'd0;
  reg [CTXS-1:0] order_started;
  integer order_history[0:CTXS-1];
  integer order_members;
  integer order_checked;

  initial begin
    for (c_model = 0; c_model < CTXS; c_model = c_model + 1) begin
      queue_wr[c_model] = 0;
      queue_rd[c_model] = 0;
      exp_wr[c_model] = 0;
      exp_rd[c_model] = 0;
      fault_wr[c_model] = 0;
      fault_rd[c_model] = 0;
      kill_at[c_model] = -1;
      kill_skip[c_model] = 0;
      window_count[c_model] = 0;
      order_history[c_model] = -1;
    end
    dead = 16'd0;
    kill_pending = 16'd0;
    kill_is_host = 16'd0;
  end

  // =====================================================================
  // CONTEXT MANAGER MODEL
  // =====================================================================
  reg offering = 1'b0;

  always @(negedge clk) begin
    if (models_on && !offering && rst_n && (($urandom % 100) < 80)) begin
      for (k_model = 0; k_model < CTXS; k_model = k_model + 1) begin
        c_model = (offer_next + k_model) % CTXS;
        if (!offering && (queue_rd[c_model] != queue_wr[c_model]) && cmd_ctx_idle[c_model] &&
            !kill_pending[c_model] && !(kill_valid && kill_ctx == c_model)) begin
          offering   = 1'b1;
          desc_ctx   = c_model;
          desc_data  = queue[c_model*QUEUE_DEPTH+queue_rd[c_model]];
          offer_next = (c_model + 1) % CTXS;
        end
      end
    end
    desc_valid = offering;
  end

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      queue_rd[desc_ctx] = queue_rd[desc_ctx] + 1;
      offering = 1'b0;
    end
  end

  // =====================================================================
  // SCOREBOARD MODEL
  // =====================================================================
  reg [UOP_W-1:0] got_uop;
  integer got_ctx;
  integer member;

  // A dispatch of the context under the registered kill is taken and dropped, with no window
  // entry, as the scoreboard does.
  always @(negedge clk) begin
    disp_ready = rst_n && models_on && ((!window_full && (($urandom % 100) < ready_pct)) ||
        (disp_valid && kill_seen && (disp_uop[3:0] == kill_seen_ctx)));
    for (c_model = 0; c_model < CTXS; c_model = c_model + 1) begin
      sb_ctx_credit[c_model] = (window_count[c_model] < WINDOW_CREDIT);
    end
  end

  always @(posedge clk) begin
    if (rst_n && models_on) begin
      for (c_model = 0; c_model < CTXS; c_model = c_model + 1) begin
        if ((window_count[c_model] > 0) && (($urandom % 100) < retire_pct)) begin
          window_count[c_model] = window_count[c_model] - 1;
        end
      end
    end
    kill_seen <= rst_n && kill_valid;
    kill_seen_ctx <= kill_ctx;
    if (rst_n && disp_valid && disp_ready) begin
      got_uop = disp_uop;
      got_ctx = disp_uop[3:0];
      if (!sb_ctx_credit[got_ctx]) fail("dispatch without window credit", got_ctx, got_uop, 0);
      if (kill_seen && (kill_seen_ctx == got_ctx)) dropped = dropped + 1;
      else window_count[got_ctx] = window_count[got_ctx] + 1;
      if (rate_count == 0) rate_first = cycle;
      rate_last  = cycle;
      rate_count = rate_count + 1;
      if (!free_run) begin
        if (dead[got_ctx]) begin
          fail("dispatch after the kill acknowledge", got_ctx, got_uop, 0);
        end else if (exp_rd[got_ctx] >= exp_wr[got_ctx]) begin
          fail("unexpected micro-operation", got_ctx, got_uop, 0);
        end else begin
          if (got_uop !== expect_uop[got_ctx*EXP_DEPTH+exp_rd[got_ctx]]) begin
            fail("micro-operation", got_ctx, got_uop,
                 expect_uop[got_ctx*EXP_DEPTH+exp_rd[got_ctx]]);
          end
          exp_rd[got_ctx] = exp_rd[got_ctx] + 1;
          check_order(got_ctx);
          if ((kill_at[got_ctx] >= 0) && (exp_rd[got_ctx] == kill_at[got_ctx])) begin
            kill_pending[got_ctx] = 1'b1;
            kill_is_host[got_ctx] = 1'b1;
            kill_at[got_ctx] = -1;
          end
        end
      end
    end
  end

  // Three contexts with credit and a ready scoreboard must be served in turn: no context is
  // dispatched twice while another member has work and was not dispatched in between.
  task check_order(input integer ctx);
    integer slot;
    integer all_live;
    begin
      if (order_mask[ctx]) begin
        order_started[ctx] = 1'b1;
        all_live = ((order_started & order_mask) == order_mask);
        for (slot = 0; slot < CTXS; slot = slot + 1) begin
          if (order_mask[slot] && (exp_rd[slot] >= exp_wr[slot]) && (slot != ctx)) all_live = 0;
        end
        if (all_live) begin
          for (slot = 0; slot < order_members - 1; slot = slot + 1) begin
            if (order_history[slot] == ctx) fail("round-robin order", ctx, 0, 0);
          end
          order_checked = order_checked + 1;
        end
        for (slot = order_members - 1; slot > 0; slot = slot - 1) begin
          order_history[slot] = order_history[slot-1];
        end
        order_history[0] = ctx;
      end
    end
  endtask

  // =====================================================================
  // RELIABILITY UNIT MODEL
  // =====================================================================
  integer fault_index;

  always @(posedge clk) begin
    if (rst_n && cmd_fault_valid) begin
      if (fault_rd[cmd_fault_ctx] >= fault_wr[cmd_fault_ctx]) begin
        fail("unexpected fault", cmd_fault_ctx, cmd_fault_code, cmd_fault_info);
      end else begin
        fault_index = cmd_fault_ctx * FAULT_DEPTH + fault_rd[cmd_fault_ctx];
        if (cmd_fault_code !== fault_code[fault_index]) begin
          fail("fault code", cmd_fault_ctx, cmd_fault_code, fault_code[fault_index]);
        end
        if (cmd_fault_info !== fault_info[fault_index]) begin
          fail("fault detail", cmd_fault_ctx, cmd_fault_info, fault_info[fault_index]);
        end
        if (exp_rd[cmd_fault_ctx] != fault_pos[fault_index]) begin
          fail("fault before its earlier micro-operations", cmd_fault_ctx, exp_rd[cmd_fault_ctx],
               fault_pos[fault_index]);
        end
        fault_rd[cmd_fault_ctx] = fault_rd[cmd_fault_ctx] + 1;
      end
      kill_pending[cmd_fault_ctx] = 1'b1;
    end
  end

  // kills, one at a time, held until acknowledged
  integer kill_wait;

  always @(negedge clk) begin
    if (rst_n && models_on && !kill_valid && (kill_pending != 16'd0) && (($urandom % 4) == 0)) begin
      for (k_model = CTXS - 1; k_model >= 0; k_model = k_model - 1) begin
        if (kill_pending[k_model]) kill_ctx = k_model;
      end
      kill_valid = 1'b1;
      kill_wait = 0;
      queue_rd[kill_ctx] = queue_wr[kill_ctx];
    end
  end

  always @(posedge clk) begin
    if (rst_n && kill_valid) begin
      kill_wait = kill_wait + 1;
      if (kill_ack) begin
        if (!cmd_ctx_idle[kill_ctx]) fail("kill acknowledged with work held", kill_ctx, 0, 0);
        if (kill_is_host[kill_ctx]) exp_rd[kill_ctx] = kill_skip[kill_ctx];
        kill_pending[kill_ctx] = 1'b0;
        kill_is_host[kill_ctx] = 1'b0;
        dead[kill_ctx] = 1'b1;
        kill_valid <= 1'b0;
      end else if (kill_wait > 200) begin
        fail("kill not acknowledged", kill_ctx, 0, 0);
        kill_valid <= 1'b0;
      end
    end
  end

  // With the window full, contexts a and b each get a micro-operation into the output buffer.
  // The one behind is killed and must be acknowledged at once, without a dispatch of the other.
  task kill_behind(input integer ctx_a, input integer ctx_b);
    integer start;
    integer victim;
    integer head;
    integer head_taken;
    begin
      window_full = 1'b1;
      models_on = 1'b1;
      dead = 16'd0;
      start = cycle;
      while (!(dut.u_select.in_fifo[ctx_a] && dut.u_select.in_fifo[ctx_b]) &&
             (cycle - start < 2000))
      @(negedge clk);
      head = disp_uop[3:0];
      if (!disp_valid || ((head != ctx_a) && (head != ctx_b))) begin
        fail("no micro-operation of either context at the head", head, disp_valid, 0);
      end
      victim = (head == ctx_a) ? ctx_b : ctx_a;
      head_taken = exp_rd[head];
      kill_skip[victim] = exp_wr[victim];
      kill_is_host[victim] = 1'b1;
      kill_pending[victim] = 1'b1;
      start = cycle;
      while (!dead[victim] && (cycle - start < 300)) @(negedge clk);
      $display("kill behind context %0d acknowledged after %0d cycles", head, cycle - start);
      if (!dead[victim] || (cycle - start > 12)) fail("kill waited for a dispatch", victim, 0, 0);
      if (!disp_valid || (disp_uop[3:0] != head) || (exp_rd[head] != head_taken)) begin
        fail("head micro-operation not held", head, 0, 0);
      end
      window_full = 1'b0;
    end
  endtask

  // =====================================================================
  // BUS TASKS
  // =====================================================================
  task reg_write(input [15:0] addr, input [31:0] data);
    begin
      @(negedge clk);
      reg_wr_valid = 1'b1;
      reg_addr = addr;
      reg_wdata = data;
      @(negedge clk);
      reg_wr_valid = 1'b0;
    end
  endtask

  task reg_read(input [15:0] addr, output [31:0] data);
    begin
      @(negedge clk);
      reg_rd_valid = 1'b1;
      reg_addr = addr;
      @(negedge clk);
      reg_rd_valid = 1'b0;
      data = reg_rdata;
    end
  endtask

  task prm_write(input [3:0] ctx, input [4:0] beat, input [511:0] data);
    begin
      @(negedge clk);
      prm_wr_valid = 1'b1;
      prm_wr_ctx   = ctx;
      prm_wr_beat  = beat;
      prm_wr_data  = data;
      @(negedge clk);
      prm_wr_valid = 1'b0;
    end
  endtask

  // single and double upsets in the stored words
  `define STORE_COLUMN(c) \
    dut.u_store.g_column[c].u_ram.g_macros.g_bank[0].g_slice[0].g_2048x39.u_macro.memory
  `define PARAM_BANK(b) dut.u_param.u_ram.g_macros.g_bank[b].g_slice[0].g_128x64.u_macro.memory

  task flip_store(input integer column, input integer line, input [38:0] mask);
    begin
      case (column)
        0: `STORE_COLUMN(0) [line] = `STORE_COLUMN(0) [line] ^ mask;
        2: `STORE_COLUMN(2) [line] = `STORE_COLUMN(2) [line] ^ mask;
        default: fail("store upset column not modelled", column, 0, 0);
      endcase
    end
  endtask

  task flip_param(input integer ctx, input integer prime, input [63:0] mask);
    integer row;
    begin
      row = ctx * 16 + prime;
      if (row < 128) begin
        `PARAM_BANK(0) [row] = `PARAM_BANK(0) [row] ^ mask;
      end else begin
        `PARAM_BANK(1) [row-128] = `PARAM_BANK(1) [row-128] ^ mask;
      end
    end
  endtask

  // =====================================================================
  // PHASES
  // =====================================================================
  task run_phase;
    integer start;
    integer done;
    integer slot;
    begin
      start = cycle;
      order_started = 16'd0;
      order_checked = 0;
      order_members = 0;
      for (slot = 0; slot < CTXS; slot = slot + 1) begin
        order_history[slot] = -1;
        if (order_mask[slot]) order_members = order_members + 1;
      end
      dead = 16'd0;
      rate_count = 0;
      models_on = 1'b1;
      done = 0;
      while (!done) begin
        @(negedge clk);
        done = 1;
        for (slot = 0; slot < CTXS; slot = slot + 1) begin
          if ((queue_rd[slot] != queue_wr[slot]) || (exp_rd[slot] != exp_wr[slot]) ||
              (fault_rd[slot] != fault_wr[slot]))
            done = 0;
        end
        if (offering || kill_valid || (kill_pending != 16'd0) || disp_valid ||
            (cmd_ctx_idle != 16'hFFFF))
          done = 0;
        if (cycle - start > PHASE_CYCLES) begin
          for (slot = 0; slot < CTXS; slot = slot + 1) begin
            if ((queue_rd[slot] != queue_wr[slot]) || (exp_rd[slot] != exp_wr[slot]) ||
                (fault_rd[slot] != fault_wr[slot]))
              $display(
                  "  context %0d: descriptors %0d/%0d, micro-operations %0d/%0d, faults %0d/%0d",
                  slot,
                  queue_rd[slot],
                  queue_wr[slot],
                  exp_rd[slot],
                  exp_wr[slot],
                  fault_rd[slot],
                  fault_wr[slot]
              );
          end
          fail("phase did not finish", 0, cmd_ctx_idle, 0);
          done = 1;
        end
      end
      if ((order_mask != 16'd0) && (order_checked < 30))
        fail("too few ordered dispatches", 0, order_checked, 30);
      $display("phase done at cycle %0d (%0d cycles)", cycle, cycle - start);
      if (rate_floor > 0) begin
        $display("  %0d micro-operations in %0d cycles", rate_count, rate_last - rate_first + 1);
        if (rate_count * 100 < rate_floor * (rate_last - rate_first + 1)) begin
          fail("dispatch rate", 0, rate_count, rate_last - rate_first + 1);
        end
      end
      rate_floor = 0;
      models_on  = 1'b0;
      order_mask = 16'd0;
    end
  endtask

  task reset_in_traffic(input integer wait_cycles, input [15:0] addr, input [31:0] value);
    integer slot;
    reg [31:0] data;
    begin
      free_run  = 1'b1;
      models_on = 1'b1;
      repeat (wait_cycles) @(negedge clk);
      rst_n = 1'b0;
      models_on = 1'b0;
      offering = 1'b0;
      desc_valid = 1'b0;
      kill_valid = 1'b0;
      repeat (RESET_CYCLES) begin
        @(posedge clk);
        #1;
        if (desc_ready || disp_valid || cmd_fault_valid || kill_ack)
          fail("output active in reset", 0, 0, 0);
      end
      for (slot = 0; slot < CTXS; slot = slot + 1) begin
        queue_rd[slot] = queue_wr[slot];
        window_count[slot] = 0;
        fault_rd[slot] = fault_wr[slot];
      end
      kill_pending = 16'd0;
      kill_is_host = 16'd0;
      @(negedge clk);
      // first cycle after reset: a store read, then the directory
      rst_n = 1'b1;
      reg_rd_valid = 1'b1;
      reg_addr = addr;
      @(negedge clk);
      reg_rd_valid = 1'b0;
      if (reg_rdata !== value) fail("store word after reset", 0, reg_rdata, value);
      reg_read(16'h801C, data);
      if (data !== 32'd0) fail("directory after reset", 0, data, 0);
      if (cmd_ctx_idle !== 16'hFFFF) fail("contexts idle after reset", 0, cmd_ctx_idle, 16'hFFFF);
      free_run = 1'b0;
    end
  endtask

  // =====================================================================
  // SCRIPT
  // =====================================================================
  integer fd;
  integer items;
  reg [63:0] token;
  reg [511:0] wide;
  reg [UOP_W-1:0] uop_value;
  reg [47:0] bounds[0:3];
  reg [31:0] a;
  reg [31:0] b;
  reg [31:0] c;
  reg [63:0] d;
  reg [31:0] data_read;
  reg [8*256-1:0] casedir;
  integer finished;

  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) begin
      $display("FAIL no +casedir");
      $finish;
    end
    fd = $fopen({casedir, "/script.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open the script");
      $finish;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    finished = 0;
    while (!finished) begin
      items = $fscanf(fd, "%s", token);
      if (items != 1) begin
        fail("script ends without Q", 0, 0, 0);
        finished = 1;
      end else if (token == "S") begin
        items = $fscanf(fd, "%h %h", a, b);
        reg_write(a[15:0], b);
      end else if (token == "R") begin
        items = $fscanf(fd, "%h %h", a, b);
        reg_read(a[15:0], data_read);
        if (data_read !== b) fail("register read", a, data_read, b);
      end else if (token == "P") begin
        items = $fscanf(fd, "%h %h %h", a, b, wide);
        prm_write(a[3:0], b[4:0], wide);
      end else if (token == "N") begin
        items = $fscanf(fd, "%h %h %h %h %h", a, bounds[0], bounds[1], bounds[2], bounds[3]);
        ctx_window[a*192+:192] = {bounds[3], bounds[2], bounds[1], bounds[0]};
      end else if (token == "D") begin
        items = $fscanf(fd, "%h %h", a, wide);
        queue[a*QUEUE_DEPTH+queue_wr[a]] = wide;
        queue_wr[a] = queue_wr[a] + 1;
      end else if (token == "E") begin
        items = $fscanf(fd, "%h %h", a, uop_value);
        expect_uop[a*EXP_DEPTH+exp_wr[a]] = uop_value;
        exp_wr[a] = exp_wr[a] + 1;
      end else if (token == "F") begin
        items = $fscanf(fd, "%h %h %h", a, b, c);
        fault_pos[a*FAULT_DEPTH+fault_wr[a]] = exp_wr[a];
        fault_code[a*FAULT_DEPTH+fault_wr[a]] = b[7:0];
        fault_info[a*FAULT_DEPTH+fault_wr[a]] = c;
        fault_wr[a] = fault_wr[a] + 1;
      end else if (token == "K") begin
        items = $fscanf(fd, "%h %h %h", a, b, c);
        kill_at[a] = b;
        kill_skip[a] = c;
      end else if (token == "M") begin
        items = $fscanf(fd, "%h %h", a, b);
        ready_pct = a;
        retire_pct = b;
      end else if (token == "T") begin
        items = $fscanf(fd, "%h", a);
        rate_floor = a;
      end else if (token == "O") begin
        items = $fscanf(fd, "%h", a);
        order_mask = a[15:0];
      end else if (token == "X") begin
        items = $fscanf(fd, "%h %h %h", a, b, d);
        flip_store(a, b, d[38:0]);
      end else if (token == "Y") begin
        items = $fscanf(fd, "%h %h %h %h", a, b, c, d);
        flip_param(a, b, d);
      end else if (token == "Z") begin
        items = $fscanf(fd, "%h %h %h", a, b, c);
        reset_in_traffic(a, b[15:0], c);
      end else if (token == "B") begin
        items = $fscanf(fd, "%h %h", a, b);
        kill_behind(a, b);
      end else if (token == "G") begin
        run_phase;
      end else if (token == "Q") begin
        finished = 1;
      end else begin
        fail("unknown script command", 0, token, 0);
        finished = 1;
      end
    end
    repeat (10) @(negedge clk);
    if (errors == 0) begin
      $display("PASS cmd, %0d cycles", cycle);
    end else begin
      $display("FAIL cmd, %0d errors", errors);
    end
    $finish;
  end

endmodule
