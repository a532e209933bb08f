// Descriptor fetch into the per-context queues and dispatch of queued descriptors.
`include "lmf_defs.vh"

module lmf_ctx_queue (
    input wire clk,
    input wire rst_n,

    // ring programming
    input wire [`LMF_CTXS*38-1:0] ring_base,
    input wire [ `LMF_CTXS*5-1:0] ring_log,
    input wire [`LMF_CTXS*16-1:0] ring_tail,

    // context control
    input wire [  `LMF_CTXS-1:0] halt,
    input wire [  `LMF_CTXS-1:0] fetch_enable,
    input wire [  `LMF_CTXS-1:0] dead,
    input wire [  `LMF_CTXS-1:0] drop,
    input wire [  `LMF_CTXS-1:0] clear,
    input wire [  `LMF_CTXS-1:0] ring_reset,
    input wire [`LMF_CTXS*2-1:0] mode,
    input wire [  `LMF_CTXS-1:0] cmd_ctx_idle,

    // fetch requests
    output wire                  fsrc_valid,
    input  wire                  fsrc_ready,
    output wire [`LMF_CTX_W-1:0] fsrc_ctx,
    output wire [          41:0] fsrc_base,
    output wire [          15:0] fsrc_offset,
    output wire [           4:0] fsrc_beats,

    // descriptor beats
    input wire                   rsp_valid,
    input wire [ `LMF_CTX_W-1:0] rsp_ctx,
    input wire [`LMF_DESC_W-1:0] rsp_data,
    input wire                   rsp_last,
    input wire                   rsp_err,

    output wire                  fetch_err_valid,
    output wire [`LMF_CTX_W-1:0] fetch_err_ctx,

    // dispatch events
    output wire                  ev_valid,
    output wire [`LMF_CTX_W-1:0] ev_ctx,
    output wire [           2:0] ev_kind,

    output wire                  begin_valid,
    output wire [`LMF_CTX_W-1:0] begin_ctx,
    output wire [          31:0] begin_job,
    output wire [          11:0] begin_peak,
    output wire [          41:0] begin_addr,
    output wire                  begin_misaligned,

    // expander port
    output wire                   desc_valid,
    input  wire                   desc_ready,
    output wire [ `LMF_CTX_W-1:0] desc_ctx,
    output wire [`LMF_DESC_W-1:0] desc_data,

    // status
    output wire [`LMF_CTXS*16-1:0] ring_head,
    output wire [ `LMF_CTXS*5-1:0] queue_count,
    output wire [`LMF_CTXS*16-1:0] ring_consumed,
    output wire [   `LMF_CTXS-1:0] fetch_busy,
    output wire [   `LMF_CTXS-1:0] desc_busy,
    output wire [   `LMF_CTXS-1:0] ring_quiet
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam DESC_W = `LMF_DESC_W;
  localparam INDEX_W = 16;
  localparam LOG_W = 5;
  localparam BASE_W = 38;
  localparam SLOT_W = 4;  // 16 descriptors per context
  localparam COUNT_W = 5;
  localparam ENTRIES = CTXS * 16;
  localparam ENTRY_W = CTX_W + SLOT_W;
  localparam [COUNT_W-1:0] QUEUE_DEPTH = 5'd16;
  localparam [INDEX_W-1:0] INDEX_ONES = 16'hFFFF;
  localparam [INDEX_W-1:0] INDEX_ONE = 16'd1;
  localparam [SLOT_W-1:0] SLOT_ONE = 4'd1;
  localparam [COUNT_W-1:0] COUNT_ONE = 5'd1;
  localparam [CTXS-1:0] CTX_ONE_HOT = 1;

  // DESCRIPTOR CLASSES AND MODES
  localparam [7:0] DESC_JOB_BEGIN = 8'h01;
  localparam [7:0] DESC_JOB_END = 8'h02;
  localparam [1:0] CLASS_OTHER = 2'd0;
  localparam [1:0] CLASS_BEGIN = 2'd1;
  localparam [1:0] CLASS_END = 2'd2;
  localparam [1:0] MODE_RUN = 2'd1;
  localparam [1:0] MODE_BEGIN = 2'd2;
  localparam [1:0] MODE_SKIP = 2'd3;
  localparam [2:0] EV_SEND = 3'd0;
  localparam [2:0] EV_SEND_END = 3'd1;
  localparam [2:0] EV_BEGIN = 3'd2;
  localparam [2:0] EV_SKIP = 3'd3;
  localparam [2:0] EV_SKIP_END = 3'd4;
  localparam [2:0] EV_BAD = 3'd5;
  localparam OUT_DEPTH = 2;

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

  // PER-CONTEXT STATE
  reg [INDEX_W-1:0] head_reg[0:CTXS-1];
  reg [INDEX_W-1:0] consumed_reg[0:CTXS-1];
  reg [SLOT_W-1:0] write_slot_reg[0:CTXS-1];
  reg [SLOT_W-1:0] read_slot_reg[0:CTXS-1];
  reg [COUNT_W-1:0] count_reg[0:CTXS-1];
  reg [COUNT_W-1:0] beats_reg[0:CTXS-1];
  reg [CTXS-1:0] busy_reg;
  reg [CTXS-1:0] error_reg;  // an error beat was seen in the fetch in flight
  reg [CTXS-1:0] desc_busy_reg;
  reg [CTXS-1:0] hold_reg;
  reg [CTXS-1:0] hold_late_reg;
  reg [1:0] class_reg[0:ENTRIES-1];

  wire [INDEX_W-1:0] ring_mask[0:CTXS-1];
  wire [INDEX_W-1:0] tail[0:CTXS-1];
  wire [1:0] head_class[0:CTXS-1];

  genvar g;
  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_view
      localparam [CTX_W-1:0] CTX_INDEX = g;
      assign ring_mask[g] = ~(INDEX_ONES << ring_log[g*LOG_W+:LOG_W]);
      assign tail[g] = ring_tail[g*INDEX_W+:INDEX_W];
      assign head_class[g] = class_reg[{CTX_INDEX, read_slot_reg[g]}];
      assign ring_head[g*INDEX_W+:INDEX_W] = head_reg[g];
      assign ring_consumed[g*INDEX_W+:INDEX_W] = consumed_reg[g];
      assign queue_count[g*COUNT_W+:COUNT_W] = count_reg[g];
      assign ring_quiet[g] = (head_reg[g] == tail[g]) && (count_reg[g] == {COUNT_W{1'b0}}) &&
          !busy_reg[g];
    end
  endgenerate

  assign fetch_busy = busy_reg;
  // The idle bit of the expander arrives through a register, so a context stays busy for two cycles
  // after its command leaves, until that bit can show the new command.
  assign desc_busy  = desc_busy_reg | hold_reg | hold_late_reg;

  // FETCH PICK
  reg     [   CTXS-1:0] fetch_want;
  wire    [   CTXS-1:0] fetch_grant;
  wire                  fetch_load;
  wire                  fetch_pick;
  wire    [  CTX_W-1:0] fetch_ctx;
  wire    [INDEX_W-1:0] fetch_avail;
  wire    [COUNT_W-1:0] avail_capped;
  wire    [COUNT_W-1:0] to_boundary;
  wire    [COUNT_W-1:0] space;
  wire    [COUNT_W-1:0] first_min;
  wire    [COUNT_W-1:0] fetch_beats;

  reg                   fsrc_valid_reg;
  reg     [  CTX_W-1:0] fsrc_ctx_reg;
  reg     [ BASE_W-1:0] fsrc_base_reg;
  reg     [INDEX_W-1:0] fsrc_offset_reg;
  reg     [COUNT_W-1:0] fsrc_beats_reg;

  integer               c;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      fetch_want[c] = fetch_enable[c] && !drop[c] && !busy_reg[c] && (head_reg[c] != tail[c]) &&
          (count_reg[c] != QUEUE_DEPTH);
    end
  end

  assign fetch_load = !fsrc_valid_reg || fsrc_ready;
  assign fetch_pick = fetch_load && (|fetch_want);

  lmf_rr_arb #(
      .N(CTXS)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(fetch_want),
      .advance(fetch_load),
      .grant  (fetch_grant)
  );

  assign fetch_ctx = one_hot_index(fetch_grant);
  assign fetch_avail = (tail[fetch_ctx] - head_reg[fetch_ctx]) & ring_mask[fetch_ctx];
  assign avail_capped = (fetch_avail > {11'd0, QUEUE_DEPTH}) ? QUEUE_DEPTH :
      fetch_avail[COUNT_W-1:0];
  assign to_boundary = QUEUE_DEPTH - {1'b0, head_reg[fetch_ctx][SLOT_W-1:0]};
  assign space = QUEUE_DEPTH - count_reg[fetch_ctx];
  assign first_min = (avail_capped < to_boundary) ? avail_capped : to_boundary;
  assign fetch_beats = (first_min < space) ? first_min : space;

  always @(posedge clk) begin
    if (!rst_n) begin
      fsrc_valid_reg  <= 1'b0;
      fsrc_ctx_reg    <= {CTX_W{1'b0}};
      fsrc_base_reg   <= {BASE_W{1'b0}};
      fsrc_offset_reg <= {INDEX_W{1'b0}};
      fsrc_beats_reg  <= {COUNT_W{1'b0}};
    end else if (fetch_pick) begin
      fsrc_valid_reg  <= 1'b1;
      fsrc_ctx_reg    <= fetch_ctx;
      fsrc_base_reg   <= ring_base[fetch_ctx*BASE_W+:BASE_W];
      fsrc_offset_reg <= head_reg[fetch_ctx];
      fsrc_beats_reg  <= fetch_beats;
    end else if (fsrc_ready || drop[fsrc_ctx_reg]) begin
      fsrc_valid_reg <= 1'b0;
    end
  end

  assign fsrc_valid  = fsrc_valid_reg;
  assign fsrc_ctx    = fsrc_ctx_reg;
  assign fsrc_base   = {fsrc_base_reg, 4'd0};
  assign fsrc_offset = fsrc_offset_reg;
  assign fsrc_beats  = fsrc_beats_reg;

  // BEAT ARRIVAL
  wire               beat_live;
  wire               beat_write;
  wire [        7:0] beat_opcode;
  wire [        1:0] beat_class;
  wire [ENTRY_W-1:0] write_entry;

  assign beat_live = rsp_valid && !dead[rsp_ctx];
  assign beat_write = beat_live && !rsp_err && !error_reg[rsp_ctx];
  assign beat_opcode = rsp_data[7:0];
  assign beat_class = (beat_opcode == DESC_JOB_BEGIN) ? CLASS_BEGIN :
      (beat_opcode == DESC_JOB_END) ? CLASS_END : CLASS_OTHER;
  assign write_entry = {rsp_ctx, write_slot_reg[rsp_ctx]};
  assign fetch_err_valid = beat_live && rsp_err && !error_reg[rsp_ctx];
  assign fetch_err_ctx = rsp_ctx;

  // DISPATCH PICK
  wire [       1:0] out_count;
  reg  [  CTXS-1:0] disp_want;
  wire [  CTXS-1:0] disp_grant;
  wire              disp_pick;
  wire [ CTX_W-1:0] disp_ctx;
  wire [       1:0] disp_mode;
  wire [       1:0] disp_class;
  reg  [       2:0] disp_kind;
  wire              disp_pop;
  wire              disp_read;
  wire              credit_ok;
  reg               s1_valid_reg;
  reg  [ CTX_W-1:0] s1_ctx_reg;
  reg  [       2:0] s1_kind_reg;
  wire              s1_send;
  wire [DESC_W-1:0] ram_rdata;

  assign s1_send   = s1_valid_reg && ((s1_kind_reg == EV_SEND) || (s1_kind_reg == EV_SEND_END));
  assign credit_ok = ({1'b0, out_count} + {2'b00, s1_send}) < OUT_DEPTH;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      case (mode[c*2+:2])
        MODE_RUN: disp_want[c] = !desc_busy[c] && cmd_ctx_idle[c] && credit_ok;
        MODE_BEGIN, MODE_SKIP: disp_want[c] = 1'b1;
        default: disp_want[c] = 1'b0;
      endcase
      disp_want[c] = disp_want[c] && !halt[c] && (count_reg[c] != {COUNT_W{1'b0}});
    end
  end

  lmf_rr_arb #(
      .N(CTXS)
  ) u_disp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(disp_want),
      .advance(1'b1),
      .grant  (disp_grant)
  );

  assign disp_pick  = |disp_want;
  assign disp_ctx   = one_hot_index(disp_grant);
  assign disp_mode  = mode[disp_ctx*2+:2];
  assign disp_class = head_class[disp_ctx];

  always @* begin
    case (disp_mode)
      MODE_RUN:
      disp_kind = (disp_class == CLASS_BEGIN) ? EV_BAD :
          (disp_class == CLASS_END) ? EV_SEND_END : EV_SEND;
      MODE_BEGIN: disp_kind = (disp_class == CLASS_BEGIN) ? EV_BEGIN : EV_BAD;
      default: disp_kind = (disp_class == CLASS_END) ? EV_SKIP_END : EV_SKIP;
    endcase
  end

  assign disp_pop = disp_pick && (disp_kind != EV_BAD);
  assign disp_read = disp_pick &&
      ((disp_kind == EV_SEND) || (disp_kind == EV_SEND_END) || (disp_kind == EV_BEGIN));

  assign ev_valid = disp_pick;
  assign ev_ctx = disp_ctx;
  assign ev_kind = disp_kind;

  // QUEUE RAM
  lmf_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DESC_W)
  ) u_queue_ram (
      .clk  (clk),
      .re   (disp_read),
      .raddr({disp_ctx, read_slot_reg[disp_ctx]}),
      .rdata(ram_rdata),
      .we   (beat_write),
      .waddr(write_entry),
      .wdata(rsp_data)
  );

  // STAGE 1
  wire                    out_push;
  wire                    out_ready;
  wire                    out_pop;
  wire [CTX_W+DESC_W-1:0] out_head;
  wire [            47:0] begin_address;

  assign out_push = s1_send && !dead[s1_ctx_reg];
  assign out_pop  = desc_valid && desc_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_ctx_reg   <= {CTX_W{1'b0}};
      s1_kind_reg  <= EV_SEND;
    end else begin
      s1_valid_reg <= disp_read;
      s1_ctx_reg   <= disp_ctx;
      s1_kind_reg  <= disp_kind;
    end
  end

  assign begin_valid = s1_valid_reg && (s1_kind_reg == EV_BEGIN);
  assign begin_ctx = s1_ctx_reg;
  assign begin_job = ram_rdata[63:32];
  assign begin_peak = ram_rdata[75:64];
  assign begin_address = {ram_rdata[175:160], ram_rdata[159:128]};
  assign begin_addr = begin_address[47:6];
  assign begin_misaligned = (begin_address[5:0] != 6'd0);

  lmf_fifo #(
      .WIDTH(CTX_W + DESC_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data ({s1_ctx_reg, ram_rdata}),
      .m_valid(desc_valid),
      .m_ready(desc_ready),
      .m_data (out_head),
      .count  (out_count)
  );

  assign desc_ctx  = out_head[CTX_W+DESC_W-1:DESC_W];
  assign desc_data = out_head[DESC_W-1:0];

  // The credit check keeps the buffer from overflowing, so out_ready is always high at a push.
  wire unused_out_ready = out_ready;

  // QUEUE STATE UPDATE
  wire [CTXS-1:0] fetch_select;
  wire [CTXS-1:0] beat_select;
  wire [CTXS-1:0] disp_select;
  wire [CTXS-1:0] s1_select;
  wire [CTXS-1:0] out_select;

  assign fetch_select = fetch_pick ? (CTX_ONE_HOT << fetch_ctx) : {CTXS{1'b0}};
  assign beat_select = beat_live ? (CTX_ONE_HOT << rsp_ctx) : {CTXS{1'b0}};
  assign disp_select = disp_pick ? (CTX_ONE_HOT << disp_ctx) : {CTXS{1'b0}};
  assign s1_select = s1_valid_reg ? (CTX_ONE_HOT << s1_ctx_reg) : {CTXS{1'b0}};
  assign out_select = out_pop ? (CTX_ONE_HOT << desc_ctx) : {CTXS{1'b0}};

  always @(posedge clk) begin
    if (beat_write) begin
      class_reg[write_entry] <= beat_class;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        head_reg[c]       <= {INDEX_W{1'b0}};
        consumed_reg[c]   <= {INDEX_W{1'b0}};
        write_slot_reg[c] <= {SLOT_W{1'b0}};
        read_slot_reg[c]  <= {SLOT_W{1'b0}};
        count_reg[c]      <= {COUNT_W{1'b0}};
        beats_reg[c]      <= {COUNT_W{1'b0}};
      end
      busy_reg      <= {CTXS{1'b0}};
      error_reg     <= {CTXS{1'b0}};
      desc_busy_reg <= {CTXS{1'b0}};
      hold_reg      <= {CTXS{1'b0}};
      hold_late_reg <= {CTXS{1'b0}};
    end else begin
      hold_reg      <= {CTXS{1'b0}};
      hold_late_reg <= hold_reg;
      for (c = 0; c < CTXS; c = c + 1) begin
        // fetch issue
        if (fetch_select[c]) begin
          busy_reg[c]  <= 1'b1;
          beats_reg[c] <= fetch_beats;
        end

        // beat arrival and dispatch pop
        if (beat_write && beat_select[c]) begin
          write_slot_reg[c] <= write_slot_reg[c] + SLOT_ONE;
        end
        if (disp_pop && disp_select[c]) begin
          read_slot_reg[c] <= read_slot_reg[c] + SLOT_ONE;
          consumed_reg[c]  <= (consumed_reg[c] + INDEX_ONE) & ring_mask[c];
        end
        if ((beat_write && beat_select[c]) && !(disp_pop && disp_select[c])) begin
          count_reg[c] <= count_reg[c] + COUNT_ONE;
        end else if (!(beat_write && beat_select[c]) && (disp_pop && disp_select[c])) begin
          count_reg[c] <= count_reg[c] - COUNT_ONE;
        end
        if (beat_select[c]) begin
          if (rsp_last) begin
            busy_reg[c]  <= 1'b0;
            error_reg[c] <= 1'b0;
            if (!rsp_err && !error_reg[c]) begin
              head_reg[c] <= (head_reg[c] + {11'd0, beats_reg[c]}) & ring_mask[c];
            end
          end else if (rsp_err) begin
            error_reg[c] <= 1'b1;
          end
        end

        // expander port
        if (disp_read && disp_select[c] && (disp_kind != EV_BEGIN)) begin
          desc_busy_reg[c] <= 1'b1;
        end
        if ((s1_send && !out_push && s1_select[c]) || out_select[c]) begin
          desc_busy_reg[c] <= 1'b0;
        end
        if (out_select[c]) begin
          hold_reg[c] <= 1'b1;
        end

        // drop, fault clear and ring reset
        if (drop[c] || clear[c] || ring_reset[c]) begin
          write_slot_reg[c] <= {SLOT_W{1'b0}};
          read_slot_reg[c]  <= {SLOT_W{1'b0}};
          count_reg[c]      <= {COUNT_W{1'b0}};
          busy_reg[c]       <= 1'b0;
          error_reg[c]      <= 1'b0;
        end
        if (clear[c]) begin
          head_reg[c]     <= tail[c];
          consumed_reg[c] <= tail[c];
        end
        if (ring_reset[c]) begin
          head_reg[c]     <= {INDEX_W{1'b0}};
          consumed_reg[c] <= {INDEX_W{1'b0}};
        end
      end
    end
  end

endmodule
