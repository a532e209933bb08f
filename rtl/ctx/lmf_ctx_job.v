// Job control of the 16 contexts: checks, parameter fetch, records, release, faults and kill.
`include "lmf_defs.vh"

module lmf_ctx_job (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [              `LMF_CTXS-1:0] halt,
    input wire [              `LMF_CTXS-1:0] abort_pulse,
    input wire [              `LMF_CTXS-1:0] clear_pulse,
    input wire [              `LMF_CTXS-1:0] cpl_reset,
    input wire [            `LMF_CTXS*5-1:0] cpl_log,
    input wire [           `LMF_CTXS*16-1:0] cpl_head,
    input wire [           `LMF_CTXS*42-1:0] cpl_base,
    input wire [           `LMF_CTXS*12-1:0] quota,
    input wire [`LMF_CTXS*4*`LMF_ADDR_W-1:0] ctx_window,

    // queue
    input wire                    ev_valid,
    input wire [  `LMF_CTX_W-1:0] ev_ctx,
    input wire [             2:0] ev_kind,
    input wire                    begin_valid,
    input wire [  `LMF_CTX_W-1:0] begin_ctx,
    input wire [            31:0] begin_job,
    input wire [            11:0] begin_peak,
    input wire [            41:0] begin_addr,
    input wire                    begin_misaligned,
    input wire                    fetch_err_valid,
    input wire [  `LMF_CTX_W-1:0] fetch_err_ctx,
    input wire [`LMF_CTXS*16-1:0] ring_head,
    input wire [`LMF_CTXS*16-1:0] ring_consumed,
    input wire [   `LMF_CTXS-1:0] ring_quiet,
    input wire [   `LMF_CTXS-1:0] fetch_busy,
    input wire [   `LMF_CTXS-1:0] desc_busy,
    input wire                    fsrc_valid,
    input wire [  `LMF_CTX_W-1:0] fsrc_ctx,

    output wire [`LMF_CTXS*2-1:0] mode,
    output wire [  `LMF_CTXS-1:0] fetch_enable,
    output wire [  `LMF_CTXS-1:0] dead,
    output wire [  `LMF_CTXS-1:0] drop,
    output wire [  `LMF_CTXS-1:0] clear_accept,

    // admission
    output wire                  enq_valid,
    output wire [`LMF_CTX_W-1:0] enq_ctx,
    output wire [          11:0] enq_pages,
    input  wire                  grant_valid,
    input  wire [`LMF_CTX_W-1:0] grant_ctx,
    input  wire                  adm_req_valid,
    input  wire [`LMF_CTX_W-1:0] adm_req_ctx,

    // ring sources and responses
    output wire                   psrc_valid,
    input  wire                   psrc_ready,
    output wire [ `LMF_CTX_W-1:0] psrc_ctx,
    output wire [           41:0] psrc_base,
    output wire [           15:0] psrc_offset,
    output wire [            4:0] psrc_beats,
    output wire                   rsrc_valid,
    input  wire                   rsrc_ready,
    output wire [ `LMF_CTX_W-1:0] rsrc_ctx,
    output wire [           41:0] rsrc_base,
    output wire [           15:0] rsrc_offset,
    output wire [`LMF_DESC_W-1:0] rsrc_data,
    input  wire                   rsp_valid,
    input  wire [ `LMF_CTX_W-1:0] rsp_ctx,
    input  wire [            1:0] rsp_kind,
    input  wire [`LMF_DESC_W-1:0] rsp_data,
    input  wire                   rsp_last,
    input  wire                   rsp_err,
    input  wire                   ring_req_valid,
    input  wire [ `LMF_CTX_W-1:0] ring_req_ctx,

    // parameter slot
    output wire                   prm_wr_valid,
    output wire [ `LMF_CTX_W-1:0] prm_wr_ctx,
    output wire [            4:0] prm_wr_beat,
    output wire [`LMF_DESC_W-1:0] prm_wr_data,

    // job control
    input  wire                  jend_valid,
    input  wire [`LMF_CTX_W-1:0] jend_ctx,
    output wire                  jrel_valid,
    input  wire                  jrel_ready,
    output wire [`LMF_CTX_W-1:0] jrel_ctx,
    input  wire                  jrel_done,
    output wire [ `LMF_CTXS-1:0] job_active,
    input  wire [ `LMF_CTXS-1:0] cmd_ctx_idle,
    input  wire [ `LMF_CTXS-1:0] sb_ctx_empty,

    // kill and faults
    input  wire                    kill_valid,
    input  wire [  `LMF_CTX_W-1:0] kill_ctx,
    input  wire [`LMF_FAULT_W-1:0] kill_code,
    output wire                    kill_ack,
    input  wire                    kill_done,
    input  wire [   `LMF_CTXS-1:0] fault_wait,
    input  wire [   `LMF_CTXS-1:0] unit_bursts,
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info,

    // status
    output wire [           `LMF_CTXS*3-1:0] ctx_state,
    output wire [             `LMF_CTXS-1:0] ctx_halted,
    output wire [`LMF_CTXS*`LMF_FAULT_W-1:0] fault_code,
    output wire [          `LMF_CTXS*32-1:0] job_number,
    output wire [          `LMF_CTXS*16-1:0] cpl_index,
    output wire [             `LMF_CTXS-1:0] cpl_phase,
    output wire [             `LMF_CTXS-1:0] config_ok,

    output wire                  rec_evt_valid,
    output wire [`LMF_CTX_W-1:0] rec_evt_ctx,
    output wire                  rec_evt_fault
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam ADDR_W = `LMF_ADDR_W;
  localparam DESC_W = `LMF_DESC_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam LINE_W = 42;
  localparam LINE_LSB = 6;
  localparam [1:0] KIND_PARAM = 2'd1;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam [4:0] LOGN_MIN = `LMF_LOGN_MIN;
  localparam [4:0] LOGN_MAX = `LMF_LOGN_MAX;
  localparam [4:0] PRIMES_MAX = `LMF_PRIMES;
  localparam [6:0] PAGE_LINES = 7'd64;  // 64-byte lines in a 4 KB page
  localparam [31:0] Q_MIN = 32'h0010_0000;  // 2^20, q must be above it
  localparam [4:0] BEAT_ONE = 5'd1;
  localparam [31:0] TIME_ONE = 32'd1;

  function [CTX_W-1:0] one_hot_index;
    input [CTXS-1:0] one_hot;
    integer i;
    begin
      one_hot_index = {CTX_W{1'b0}};
      for (i = 0; i < CTXS; i = i + 1) begin
        if (one_hot[i]) one_hot_index = one_hot_index | i[CTX_W-1:0];
      end
    end
  endfunction

  // CYCLE COUNT
  reg [31:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + TIME_ONE;
    end
  end

  // PER-CONTEXT STATE OUTPUTS
  wire [   CTXS-1:0] enq_each;
  wire [   CTXS-1:0] ack_ok;
  wire [   CTXS-1:0] prm_live;
  wire [   CTXS-1:0] psrc_want;
  wire [   CTXS-1:0] psrc_header;
  wire [   CTXS-1:0] rsrc_want;
  wire [   CTXS-1:0] rel_want;
  wire [   CTXS-1:0] flt_pend;
  wire [   CTXS-1:0] rec_evt;
  wire [   CTXS-1:0] rec_evt_fault_each;
  wire [     12-1:0] peak               [0:CTXS-1];
  wire [ LINE_W-1:0] prm_addr           [0:CTXS-1];
  wire [        4:0] prm_beat           [0:CTXS-1];
  wire [        4:0] prm_count          [0:CTXS-1];
  wire [        1:0] rec_status         [0:CTXS-1];
  wire [FAULT_W-1:0] rec_code           [0:CTXS-1];
  wire [       31:0] desc_count         [0:CTXS-1];
  wire [       31:0] cycles             [0:CTXS-1];
  wire [FAULT_W-1:0] flt_code_each      [0:CTXS-1];
  wire [       31:0] flt_info_each      [0:CTXS-1];

  // CHECK PIPELINE
  reg                c1_valid_reg;
  reg  [  CTX_W-1:0] c1_ctx_reg;
  reg  [       11:0] c1_peak_reg;
  reg  [ LINE_W-1:0] c1_addr_reg;
  reg                c1_misaligned_reg;
  reg                c2_valid_reg;
  reg  [  CTX_W-1:0] c2_ctx_reg;
  reg                c2_over_reg;
  reg                c2_bad_reg;
  wire [ LINE_W-1:0] c1_base;
  wire [ LINE_W-1:0] c1_limit;

  assign c1_base  = ctx_window[(c1_ctx_reg*4+0)*ADDR_W+LINE_LSB+:LINE_W];
  assign c1_limit = ctx_window[(c1_ctx_reg*4+1)*ADDR_W+LINE_LSB+:LINE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg      <= 1'b0;
      c1_ctx_reg        <= {CTX_W{1'b0}};
      c1_peak_reg       <= 12'd0;
      c1_addr_reg       <= {LINE_W{1'b0}};
      c1_misaligned_reg <= 1'b0;
      c2_valid_reg      <= 1'b0;
      c2_ctx_reg        <= {CTX_W{1'b0}};
      c2_over_reg       <= 1'b0;
      c2_bad_reg        <= 1'b0;
    end else begin
      c1_valid_reg <= begin_valid;
      c1_ctx_reg <= begin_ctx;
      c1_peak_reg <= begin_peak;
      c1_addr_reg <= begin_addr;
      c1_misaligned_reg <= begin_misaligned;
      c2_valid_reg <= c1_valid_reg;
      c2_ctx_reg <= c1_ctx_reg;
      c2_over_reg <= (c1_peak_reg > quota[c1_ctx_reg*12+:12]);
      c2_bad_reg <= c1_misaligned_reg || (c1_addr_reg < c1_base) || (c1_addr_reg >= c1_limit);
    end
  end

  // PARAMETER BEATS
  wire              prm_rsp;
  wire              prm_take;
  wire [       4:0] beat_index;
  wire [       4:0] header_logn;
  wire [       4:0] header_count;
  wire [LINE_W-1:0] rsp_addr;
  wire [LINE_W-1:0] rsp_limit;
  wire [      31:0] prime_q;

  reg               p1_valid_reg;
  reg  [ CTX_W-1:0] p1_ctx_reg;
  reg               p1_header_reg;
  reg               p1_header_ok_reg;
  reg  [       4:0] p1_count_reg;
  reg               p1_page_ok_reg;
  reg  [  LINE_W:0] p1_room_reg;  // limit minus block address, in lines, sign in the top bit
  reg               p1_q_ok_reg;
  reg               p1_last_reg;
  reg               p2_valid_reg;
  reg  [ CTX_W-1:0] p2_ctx_reg;
  reg               p2_header_reg;
  reg               p2_param_bad_reg;
  reg               p2_addr_bad_reg;
  reg               p2_last_reg;
  reg  [       4:0] p2_count_reg;

  assign prm_rsp = rsp_valid && (rsp_kind == KIND_PARAM);
  assign prm_take = prm_rsp && prm_live[rsp_ctx] && !rsp_err;
  assign beat_index = prm_beat[rsp_ctx];
  assign header_logn = rsp_data[4:0];
  assign header_count = rsp_data[36:32];
  assign rsp_addr = prm_addr[rsp_ctx];
  assign rsp_limit = ctx_window[(rsp_ctx*4+1)*ADDR_W+LINE_LSB+:LINE_W];
  assign prime_q = rsp_data[31:0];

  assign prm_wr_valid = prm_take;
  assign prm_wr_ctx = rsp_ctx;
  assign prm_wr_beat = beat_index;
  assign prm_wr_data = rsp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg     <= 1'b0;
      p1_ctx_reg       <= {CTX_W{1'b0}};
      p1_header_reg    <= 1'b0;
      p1_header_ok_reg <= 1'b0;
      p1_count_reg     <= 5'd0;
      p1_page_ok_reg   <= 1'b0;
      p1_room_reg      <= {(LINE_W + 1) {1'b0}};
      p1_q_ok_reg      <= 1'b0;
      p1_last_reg      <= 1'b0;
      p2_valid_reg     <= 1'b0;
      p2_ctx_reg       <= {CTX_W{1'b0}};
      p2_header_reg    <= 1'b0;
      p2_param_bad_reg <= 1'b0;
      p2_addr_bad_reg  <= 1'b0;
      p2_last_reg      <= 1'b0;
      p2_count_reg     <= 5'd0;
    end else begin
      p1_valid_reg <= prm_take;
      p1_ctx_reg <= rsp_ctx;
      p1_header_reg <= (beat_index == 5'd0);
      p1_header_ok_reg <= (header_logn >= LOGN_MIN) && (header_logn <= LOGN_MAX) &&
          (header_count != 5'd0) && (header_count <= PRIMES_MAX);
      p1_count_reg <= header_count;
      p1_page_ok_reg <= ({1'b0, rsp_addr[5:0]} + {2'b00, header_count}) < PAGE_LINES;
      p1_room_reg <= {1'b0, rsp_limit} - {1'b0, rsp_addr};
      p1_q_ok_reg <= !prime_q[31] && (prime_q > Q_MIN);
      p1_last_reg <= (beat_index == prm_count[rsp_ctx]);

      // The block needs count + 1 lines below the limit.
      p2_valid_reg <= p1_valid_reg;
      p2_ctx_reg <= p1_ctx_reg;
      p2_header_reg <= p1_header_reg;
      p2_param_bad_reg <= p1_header_reg ? !p1_header_ok_reg : !p1_q_ok_reg;
      p2_addr_bad_reg <= p1_header_reg && (!p1_page_ok_reg || p1_room_reg[LINE_W] ||
          (p1_room_reg[LINE_W-1:0] <= {{(LINE_W - 5) {1'b0}}, p1_count_reg}));
      p2_last_reg <= p1_last_reg;
      p2_count_reg <= p1_count_reg;
    end
  end

  // PARAMETER REQUESTS
  wire [  CTXS-1:0] psrc_grant;
  wire              psrc_load;
  wire              psrc_pick;
  wire [ CTX_W-1:0] psrc_pick_ctx;
  reg               psrc_valid_reg;
  reg  [ CTX_W-1:0] psrc_ctx_reg;
  reg  [LINE_W-1:0] psrc_base_reg;
  reg               psrc_header_reg;
  reg  [       4:0] psrc_beats_reg;

  assign psrc_load = !psrc_valid_reg || psrc_ready;

  lmf_rr_arb #(
      .N(CTXS)
  ) u_psrc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(psrc_want & ~drop),
      .advance(psrc_load),
      .grant  (psrc_grant)
  );

  assign psrc_pick = psrc_load && (|(psrc_want & ~drop));
  assign psrc_pick_ctx = one_hot_index(psrc_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      psrc_valid_reg  <= 1'b0;
      psrc_ctx_reg    <= {CTX_W{1'b0}};
      psrc_base_reg   <= {LINE_W{1'b0}};
      psrc_header_reg <= 1'b0;
      psrc_beats_reg  <= 5'd0;
    end else if (psrc_pick) begin
      psrc_valid_reg  <= 1'b1;
      psrc_ctx_reg    <= psrc_pick_ctx;
      psrc_base_reg   <= prm_addr[psrc_pick_ctx];
      psrc_header_reg <= psrc_header[psrc_pick_ctx];
      psrc_beats_reg  <= psrc_header[psrc_pick_ctx] ? BEAT_ONE : prm_count[psrc_pick_ctx];
    end else if (psrc_ready || drop[psrc_ctx_reg]) begin
      psrc_valid_reg <= 1'b0;
    end
  end

  assign psrc_valid  = psrc_valid_reg;
  assign psrc_ctx    = psrc_ctx_reg;
  assign psrc_base   = psrc_base_reg;
  assign psrc_offset = psrc_header_reg ? 16'd0 : 16'd1;
  assign psrc_beats  = psrc_beats_reg;

  // COMPLETION RECORDS
  wire [  CTXS-1:0] rsrc_grant;
  wire              rsrc_load;
  wire              rsrc_pick;
  wire [ CTX_W-1:0] rsrc_pick_ctx;
  wire [      31:0] record_word0;
  reg               rsrc_valid_reg;
  reg  [ CTX_W-1:0] rsrc_ctx_reg;
  reg  [LINE_W-1:0] rsrc_base_reg;
  reg  [      15:0] rsrc_offset_reg;
  reg  [DESC_W-1:0] rsrc_data_reg;

  assign rsrc_load = !rsrc_valid_reg || rsrc_ready;
  assign rsrc_pick = rsrc_load && (|rsrc_want);

  lmf_rr_arb #(
      .N(CTXS)
  ) u_rsrc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rsrc_want),
      .advance(rsrc_load),
      .grant  (rsrc_grant)
  );

  assign rsrc_pick_ctx = one_hot_index(rsrc_grant);
  assign record_word0 = {
    cpl_phase[rsrc_pick_ctx],
    11'd0,
    rsrc_pick_ctx,
    rec_code[rsrc_pick_ctx],
    6'd0,
    rec_status[rsrc_pick_ctx]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      rsrc_valid_reg  <= 1'b0;
      rsrc_ctx_reg    <= {CTX_W{1'b0}};
      rsrc_base_reg   <= {LINE_W{1'b0}};
      rsrc_offset_reg <= 16'd0;
      rsrc_data_reg   <= {DESC_W{1'b0}};
    end else if (rsrc_pick) begin
      rsrc_valid_reg <= 1'b1;
      rsrc_ctx_reg <= rsrc_pick_ctx;
      rsrc_base_reg <= cpl_base[rsrc_pick_ctx*LINE_W+:LINE_W];
      rsrc_offset_reg <= cpl_index[rsrc_pick_ctx*16+:16];
      rsrc_data_reg <= {
        320'd0,
        20'd0,
        peak[rsrc_pick_ctx],
        cycles[rsrc_pick_ctx],
        16'd0,
        ring_consumed[rsrc_pick_ctx*16+:16],
        desc_count[rsrc_pick_ctx],
        job_number[rsrc_pick_ctx*32+:32],
        record_word0
      };
    end else if (rsrc_ready) begin
      rsrc_valid_reg <= 1'b0;
    end
  end

  assign rsrc_valid  = rsrc_valid_reg;
  assign rsrc_ctx    = rsrc_ctx_reg;
  assign rsrc_base   = rsrc_base_reg;
  assign rsrc_offset = rsrc_offset_reg;
  assign rsrc_data   = rsrc_data_reg;

  // RELEASE
  // The memory manager's done pulse names no context, so one release is in flight at a time.
  wire [ CTXS-1:0] rel_grant;
  wire             rel_pick;
  wire [CTX_W-1:0] rel_pick_ctx;
  reg              jrel_valid_reg;
  reg              rel_busy_reg;
  reg  [CTX_W-1:0] rel_ctx_reg;

  assign rel_pick = !jrel_valid_reg && !rel_busy_reg && (|rel_want);

  lmf_rr_arb #(
      .N(CTXS)
  ) u_rel_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rel_want),
      .advance(rel_pick),
      .grant  (rel_grant)
  );

  assign rel_pick_ctx = one_hot_index(rel_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      jrel_valid_reg <= 1'b0;
      rel_busy_reg   <= 1'b0;
      rel_ctx_reg    <= {CTX_W{1'b0}};
    end else begin
      if (rel_pick) begin
        jrel_valid_reg <= 1'b1;
        rel_busy_reg   <= 1'b1;
        rel_ctx_reg    <= rel_pick_ctx;
      end else if (jrel_ready) begin
        jrel_valid_reg <= 1'b0;
      end
      if (jrel_done && !jrel_valid_reg) begin
        rel_busy_reg <= 1'b0;
      end
    end
  end

  assign jrel_valid = jrel_valid_reg;
  assign jrel_ctx   = rel_ctx_reg;

  // FAULT REPORTS
  wire [   CTXS-1:0] flt_grant;
  wire               flt_pick;
  wire [  CTX_W-1:0] flt_pick_ctx;
  reg                flt_valid_reg;
  reg  [  CTX_W-1:0] flt_ctx_reg;
  reg  [FAULT_W-1:0] flt_code_reg;
  reg  [       31:0] flt_info_reg;

  assign flt_pick = |flt_pend;

  lmf_rr_arb #(
      .N(CTXS)
  ) u_flt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(flt_pend),
      .advance(1'b1),
      .grant  (flt_grant)
  );

  assign flt_pick_ctx = one_hot_index(flt_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
      flt_ctx_reg   <= {CTX_W{1'b0}};
      flt_code_reg  <= `LMF_FAULT_NONE;
      flt_info_reg  <= 32'd0;
    end else begin
      flt_valid_reg <= flt_pick;
      flt_ctx_reg   <= flt_pick_ctx;
      flt_code_reg  <= flt_code_each[flt_pick_ctx];
      flt_info_reg  <= flt_info_each[flt_pick_ctx];
    end
  end

  assign flt_valid = flt_valid_reg;
  assign flt_ctx   = flt_ctx_reg;
  assign flt_code  = flt_code_reg;
  assign flt_info  = flt_info_reg;

  // KILL
  // The acknowledge is registered, so it is only shown for the context it was computed for. A ring
  // request of the context at the port is not waited for, because the address channel behind the
  // port can be slow. It is served unchanged, and the fault record waits for it instead.
  reg  [CTX_W-1:0] kill_last_reg;
  reg              ack_reg;
  reg  [CTX_W-1:0] ack_ctx_reg;
  wire [CTX_W-1:0] done_ctx;
  wire             kill_busy;

  assign done_ctx = kill_valid ? kill_ctx : kill_last_reg;
  assign kill_busy = (adm_req_valid && (adm_req_ctx == kill_ctx)) ||
      (psrc_valid_reg && (psrc_ctx_reg == kill_ctx)) ||
      (fsrc_valid && (fsrc_ctx == kill_ctx)) || (jrel_valid_reg && (rel_ctx_reg == kill_ctx));

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_last_reg <= {CTX_W{1'b0}};
      ack_reg       <= 1'b0;
      ack_ctx_reg   <= {CTX_W{1'b0}};
    end else begin
      if (kill_valid) kill_last_reg <= kill_ctx;
      ack_reg     <= kill_valid && ack_ok[kill_ctx] && !kill_busy;
      ack_ctx_reg <= kill_ctx;
    end
  end

  assign kill_ack = ack_reg && kill_valid && (ack_ctx_reg == kill_ctx);

  // RECORD EVENTS
  reg             rec_evt_valid_reg;
  reg [CTX_W-1:0] rec_evt_ctx_reg;
  reg             rec_evt_fault_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_evt_valid_reg <= 1'b0;
      rec_evt_ctx_reg   <= {CTX_W{1'b0}};
      rec_evt_fault_reg <= 1'b0;
    end else begin
      rec_evt_valid_reg <= |rec_evt;
      rec_evt_ctx_reg   <= rsp_ctx;
      rec_evt_fault_reg <= |(rec_evt & rec_evt_fault_each);
    end
  end

  assign rec_evt_valid = rec_evt_valid_reg;
  assign rec_evt_ctx = rec_evt_ctx_reg;
  assign rec_evt_fault = rec_evt_fault_reg;

  // ADMISSION
  assign enq_valid = |enq_each;
  assign enq_ctx = one_hot_index(enq_each);
  assign enq_pages = peak[enq_ctx];

  // CONTEXTS
  genvar g;
  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX_INDEX = g;

      lmf_ctx_state u_state (
          .clk(clk),
          .rst_n(rst_n),
          .halt(halt[g]),
          .abort_write(abort_pulse[g]),
          .clear(clear_pulse[g]),
          .cpl_reset(cpl_reset[g]),
          .cpl_log(cpl_log[g*5+:5]),
          .cpl_head(cpl_head[g*16+:16]),
          .now(now_reg),
          .ev_hit(ev_valid && (ev_ctx == CTX_INDEX)),
          .ev_kind(ev_kind),
          .begin_hit(begin_valid && (begin_ctx == CTX_INDEX)),
          .begin_job(begin_job),
          .begin_peak(begin_peak),
          .begin_addr(begin_addr),
          .chk_hit(c2_valid_reg && (c2_ctx_reg == CTX_INDEX)),
          .chk_over_quota(c2_over_reg),
          .chk_addr_bad(c2_bad_reg),
          .grant_hit(grant_valid && (grant_ctx == CTX_INDEX)),
          .prm_beat_hit(prm_rsp && (rsp_ctx == CTX_INDEX)),
          .rsp_last(rsp_last),
          .rsp_err(rsp_err),
          .p2_hit(p2_valid_reg && (p2_ctx_reg == CTX_INDEX)),
          .p2_header(p2_header_reg),
          .p2_param_bad(p2_param_bad_reg),
          .p2_addr_bad(p2_addr_bad_reg),
          .p2_last(p2_last_reg),
          .p2_count(p2_count_reg),
          .psrc_take(psrc_pick && (psrc_pick_ctx == CTX_INDEX)),
          .rsrc_take(rsrc_pick && (rsrc_pick_ctx == CTX_INDEX)),
          .rec_rsp_hit(rsp_valid && (rsp_kind == KIND_RECORD) && (rsp_ctx == CTX_INDEX)),
          .jend_hit(jend_valid && (jend_ctx == CTX_INDEX)),
          .rel_take(rel_pick && (rel_pick_ctx == CTX_INDEX)),
          .rel_done_hit(jrel_done && rel_busy_reg && !jrel_valid_reg && (rel_ctx_reg == CTX_INDEX)),
          .kill_hit(kill_valid && (kill_ctx == CTX_INDEX)),
          .kill_code(kill_code),
          .kdone_hit(kill_done && (done_ctx == CTX_INDEX)),
          .fault_wait(fault_wait[g]),
          .bursts(unit_bursts[g]),
          .ring_held(ring_req_valid && (ring_req_ctx == CTX_INDEX)),
          .fetch_err_hit(fetch_err_valid && (fetch_err_ctx == CTX_INDEX)),
          .ring_head(ring_head[g*16+:16]),
          .ring_consumed(ring_consumed[g*16+:16]),
          .flt_take(flt_pick && (flt_pick_ctx == CTX_INDEX)),
          .ring_quiet(ring_quiet[g]),
          .fetch_busy(fetch_busy[g]),
          .desc_busy(desc_busy[g]),
          .cmd_idle(cmd_ctx_idle[g]),
          .sb_empty(sb_ctx_empty[g]),
          .visible_state(ctx_state[g*3+:3]),
          .mode(mode[g*2+:2]),
          .fetch_enable(fetch_enable[g]),
          .dead(dead[g]),
          .drop(drop[g]),
          .clear_accept(clear_accept[g]),
          .job_active(job_active[g]),
          .halted(ctx_halted[g]),
          .config_ok(config_ok[g]),
          .enq(enq_each[g]),
          .ack_ok(ack_ok[g]),
          .fault_code(fault_code[g*FAULT_W+:FAULT_W]),
          .job_number(job_number[g*32+:32]),
          .peak(peak[g]),
          .prm_addr(prm_addr[g]),
          .prm_beat(prm_beat[g]),
          .prm_count(prm_count[g]),
          .prm_live(prm_live[g]),
          .psrc_want(psrc_want[g]),
          .psrc_header(psrc_header[g]),
          .rsrc_want(rsrc_want[g]),
          .rec_status(rec_status[g]),
          .rec_code(rec_code[g]),
          .desc_count(desc_count[g]),
          .cycles(cycles[g]),
          .cpl_index(cpl_index[g*16+:16]),
          .cpl_phase(cpl_phase[g]),
          .rec_evt(rec_evt[g]),
          .rec_evt_fault(rec_evt_fault_each[g]),
          .rel_want(rel_want[g]),
          .flt_pend(flt_pend[g]),
          .flt_code(flt_code_each[g]),
          .flt_info(flt_info_each[g])
      );
    end
  endgenerate

endmodule
