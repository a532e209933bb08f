// Twiddle slots with their tags, bindings and fills, and the read port of the NTT unit.
`include "lmf_defs.vh"

module lmf_key_twid (
    input  wire                       clk,
    input  wire                       rst_n,
    // requests from the NTT unit
    input  wire                       tw_req_valid,
    output wire                       tw_req_ready,
    input  wire [     `LMF_CTX_W-1:0] tw_req_ctx,
    input  wire [    `LMF_ADDR_W-1:0] tw_req_addr,
    input  wire [                7:0] tw_req_beats,
    input  wire [    `LMF_WORD_W-1:0] tw_req_q,
    input  wire [    `LMF_LOGN_W-1:0] tw_req_logn,
    output wire                       tw_rsp_valid,
    output wire                       tw_rsp_slot,
    output wire [                1:0] tw_slot_ready,
    output wire [                1:0] tw_slot_err,
    input  wire                       tw_rd_valid,
    input  wire                       tw_rd_slot,
    input  wire [                7:0] tw_rd_beat,
    output wire [`LMF_AXI_DATA_W-1:0] tw_rd_data,
    output wire [  16*`LMF_RES_W-1:0] tw_rd_res,
    output wire                       tw_rd_uncorr,
    input  wire                       tw_release_valid,
    input  wire                       tw_release_slot,
    input  wire [     `LMF_CTX_W-1:0] tw_release_ctx,
    // fill bursts
    output wire                       fill_valid,
    input  wire                       fill_fire,
    output wire                       fill_slot,
    output wire [    `LMF_ADDR_W-1:0] fill_addr,
    output wire [                4:0] fill_beats,
    output wire [                7:0] fill_offset,
    output wire [                1:0] fill_drop,
    // fill data
    input  wire                       beat_valid,
    input  wire                       beat_slot,
    input  wire [                7:0] beat_index,
    input  wire [ 16*`LMF_CODE_W-1:0] beat_code,
    input  wire                       beat_err,
    // control
    input  wire                       inval,
    input  wire                       kill_valid,
    input  wire [     `LMF_CTX_W-1:0] kill_ctx,
    output wire                       kill_busy,
    output wire                       idle
);

  localparam SLOTS = 2;
  localparam SLOT_BEATS = 192;
  localparam BEAT_WORDS = 16;
  localparam CODE_BEAT_W = BEAT_WORDS * `LMF_CODE_W;
  localparam [4:0] BURST_BEATS = `LMF_BURST_BEATS;
  localparam [2:0] BIND_ONE = 3'd1;
  localparam [7:0] BEAT_ONE = 8'd1;

  localparam ST_FREE = 2'd0;  // no table
  localparam ST_FILL = 2'd1;  // bursts being issued or awaited
  localparam ST_READY = 2'd3;  // clean complete fill

  // request register
  reg req_valid_reg;
  reg [`LMF_CTX_W-1:0] req_ctx_reg;
  reg [`LMF_ADDR_W-1:0] req_addr_reg;
  reg [7:0] req_beats_reg;
  reg [`LMF_WORD_W-1:0] req_q_reg;
  reg [`LMF_LOGN_W-1:0] req_logn_reg;
  reg rsp_valid_reg;
  reg rsp_slot_reg;

  // slots
  reg [1:0] state_reg[0:SLOTS-1];
  reg [SLOTS-1:0] live_reg;  // new requests may bind to the slot
  reg [SLOTS-1:0] err_reg;
  reg [2:0] binds_reg[0:SLOTS-1];
  reg [`LMF_CTXS-1:0] users_reg[0:SLOTS-1];  // contexts bound and not killed
  reg [`LMF_ADDR_W-1:0] tag_addr_reg[0:SLOTS-1];
  reg [7:0] tag_beats_reg[0:SLOTS-1];
  reg [`LMF_WORD_W-1:0] tag_q_reg[0:SLOTS-1];
  reg [`LMF_LOGN_W-1:0] tag_logn_reg[0:SLOTS-1];
  reg [7:0] issued_reg[0:SLOTS-1];  // beats asked for
  reg [`LMF_ADDR_W-1:0] next_addr_reg[0:SLOTS-1];
  reg [7:0] landed_reg[0:SLOTS-1];  // beats written

  // read port
  reg rd_pend_reg;
  reg rd_slot_reg;
  reg [`LMF_AXI_DATA_W-1:0] rd_data_reg;
  reg [16*`LMF_RES_W-1:0] rd_res_reg;
  reg rd_uncorr_reg;

  reg [SLOTS-1:0] hit;
  reg [SLOTS-1:0] open_slot;
  reg any_hit;
  reg hit_slot;
  reg any_open;
  reg open_index;
  reg killed_req;
  reg decide;
  reg answer_slot;
  reg start_fill;
  reg [SLOTS-1:0] want;
  reg want_slot;
  reg [4:0] want_beats;
  reg [7:0] left_beats;
  reg [6:0] page_beats;
  reg [SLOTS-1:0] attach;
  reg [SLOTS-1:0] detach;
  reg [SLOTS-1:0] abandon;
  reg [2:0] binds_next[0:SLOTS-1];
  reg [`LMF_CTXS-1:0] users_next[0:SLOTS-1];
  reg [`LMF_CTXS-1:0] held_next[0:SLOTS-1];  // contexts with a binding left
  wire [CODE_BEAT_W-1:0] ram_rdata[0:SLOTS-1];
  wire [CODE_BEAT_W-1:0] rd_code;
  wire [`LMF_AXI_DATA_W-1:0] rd_data;
  wire [16*`LMF_RES_W-1:0] rd_res;
  wire [15:0] rd_double;

  integer slot;

  // MATCH AND CHOICE
  // A request binds to a slot whose tag matches and is still live, also while its fill is under
  // way. Otherwise it takes a free slot with no binding and starts a fill there.
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hit[slot] = live_reg[slot] && (state_reg[slot] == ST_FILL || state_reg[slot] == ST_READY)
          && (tag_addr_reg[slot] == req_addr_reg) && (tag_beats_reg[slot] == req_beats_reg)
          && (tag_q_reg[slot] == req_q_reg) && (tag_logn_reg[slot] == req_logn_reg);
      open_slot[slot] = (state_reg[slot] == ST_FREE) && (binds_reg[slot] == 3'd0);
    end
    any_hit = |hit;
    hit_slot = !hit[0];
    any_open = |open_slot;
    open_index = !open_slot[0];
    killed_req = kill_valid && (kill_ctx == req_ctx_reg);

    // A request of a context being killed is answered at once and bound without a fill, so the
    // NTT unit can retire its operation and release the slot.
    decide = req_valid_reg && (any_hit || killed_req || any_open);
    if (any_hit) answer_slot = hit_slot;
    else if (killed_req) answer_slot = 1'b0;
    else answer_slot = open_index;
    start_fill = decide && !any_hit && !killed_req;
  end

  // BINDINGS
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      attach[slot] = decide && (answer_slot == slot[0]);
      detach[slot] = tw_release_valid && (tw_release_slot == slot[0]);
      binds_next[slot] = binds_reg[slot];
      if (attach[slot] && !detach[slot]) binds_next[slot] = binds_reg[slot] + BIND_ONE;
      else if (detach[slot] && !attach[slot]) binds_next[slot] = binds_reg[slot] - BIND_ONE;

      users_next[slot] = users_reg[slot];
      if (start_fill && answer_slot == slot[0]) users_next[slot] = {`LMF_CTXS{1'b0}};
      if (attach[slot] && !killed_req) users_next[slot][req_ctx_reg] = 1'b1;
      if (kill_valid) users_next[slot][kill_ctx] = 1'b0;
      users_next[slot] = users_next[slot] & held_next[slot];
    end
  end

  // ABANDONED FILLS
  // A fill with an error response or no context left frees its slot at once. Its bursts still on
  // the bus are marked dead in the ID table through fill_drop, so their beats never reach a later
  // fill of the slot.
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      abandon[slot] = (state_reg[slot] == ST_FILL)
          && ((beat_valid && beat_slot == slot[0] && beat_err)
              || (users_next[slot] == {`LMF_CTXS{1'b0}}));
    end
  end

  // FILL BURSTS
  // Bursts stop at 16 beats, at the end of the table and at a 4 KB boundary.
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      want[slot] = (state_reg[slot] == ST_FILL) && (issued_reg[slot] != tag_beats_reg[slot]);
    end
    want_slot  = !want[0];
    left_beats = tag_beats_reg[want_slot] - issued_reg[want_slot];
    page_beats = 7'd64 - {1'b0, next_addr_reg[want_slot][11:6]};
    want_beats = BURST_BEATS;
    if (left_beats < {3'b000, want_beats}) want_beats = left_beats[4:0];
    if (page_beats < {2'b00, want_beats}) want_beats = page_beats[4:0];
  end

  assign fill_valid  = |want;
  assign fill_slot   = want_slot;
  assign fill_addr   = next_addr_reg[want_slot];
  assign fill_beats  = want_beats;
  assign fill_offset = issued_reg[want_slot];
  assign fill_drop   = abandon;

  // REQUESTS AND RESPONSES
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_slot_reg  <= 1'b0;
    end else begin
      if (tw_req_valid && tw_req_ready) req_valid_reg <= 1'b1;
      else if (decide) req_valid_reg <= 1'b0;
      rsp_valid_reg <= decide;
      if (decide) rsp_slot_reg <= answer_slot;
    end
  end

  always @(posedge clk) begin
    if (tw_req_valid && tw_req_ready) begin
      req_ctx_reg   <= tw_req_ctx;
      req_addr_reg  <= tw_req_addr;
      req_beats_reg <= tw_req_beats;
      req_q_reg     <= tw_req_q;
      req_logn_reg  <= tw_req_logn;
    end
  end

  // SLOT STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {SLOTS{1'b0}};
      err_reg  <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        state_reg[slot]  <= ST_FREE;
        binds_reg[slot]  <= 3'd0;
        users_reg[slot]  <= {`LMF_CTXS{1'b0}};
        issued_reg[slot] <= 8'd0;
        landed_reg[slot] <= 8'd0;
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        binds_reg[slot] <= binds_next[slot];
        users_reg[slot] <= users_next[slot];

        // bursts and beats
        if (fill_fire && want_slot == slot[0]) begin
          issued_reg[slot] <= issued_reg[slot] + {3'b000, want_beats};
          next_addr_reg[slot] <= next_addr_reg[slot] + {{(`LMF_ADDR_W - 11) {1'b0}}, want_beats,
                                                        6'd0};
        end
        if (beat_valid && beat_slot == slot[0] && state_reg[slot] == ST_FILL)
          landed_reg[slot] <= landed_reg[slot] + BEAT_ONE;

        // state
        case (state_reg[slot])
          ST_FILL: begin
            if (abandon[slot]) begin
              state_reg[slot] <= ST_FREE;
              live_reg[slot]  <= 1'b0;
              if (beat_valid && beat_slot == slot[0] && beat_err) err_reg[slot] <= 1'b1;
            end else if (beat_valid && beat_slot == slot[0]
                         && landed_reg[slot] + BEAT_ONE == tag_beats_reg[slot]) begin
              state_reg[slot] <= ST_READY;
            end
          end
          ST_READY: begin
            if (binds_next[slot] == 3'd0) begin
              state_reg[slot] <= ST_FREE;
              live_reg[slot]  <= 1'b0;
            end
          end
          default: ;
        endcase

        if (start_fill && answer_slot == slot[0]) begin
          state_reg[slot]     <= ST_FILL;
          live_reg[slot]      <= 1'b1;
          err_reg[slot]       <= 1'b0;
          issued_reg[slot]    <= 8'd0;
          landed_reg[slot]    <= 8'd0;
          next_addr_reg[slot] <= req_addr_reg;
        end
        if (inval) live_reg[slot] <= 1'b0;
        if (rd_pend_reg && rd_slot_reg == slot[0] && (|rd_double)) live_reg[slot] <= 1'b0;
      end
    end
  end

  // BINDINGS PER CONTEXT
  // Each context keeps its own count on a slot, so a release drops exactly the releasing context
  // from the set once its last binding is gone, while another context stays bound.
  reg     [2*`LMF_CTXS-1:0] ctx_binds_reg [0:SLOTS-1];  // two bits per context
  reg     [2*`LMF_CTXS-1:0] ctx_binds_next[0:SLOTS-1];
  integer                   owner;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      ctx_binds_next[slot] = ctx_binds_reg[slot];
      if (decide && (answer_slot == slot[0]))
        ctx_binds_next[slot][2*req_ctx_reg+:2] = ctx_binds_next[slot][2*req_ctx_reg+:2] + 2'd1;
      if (tw_release_valid && (tw_release_slot == slot[0]))
        ctx_binds_next[slot][2*tw_release_ctx+:2] = ctx_binds_next[slot][2*tw_release_ctx+:2] - 2'd1;
      for (owner = 0; owner < `LMF_CTXS; owner = owner + 1) begin
        held_next[slot][owner] = (ctx_binds_next[slot][2*owner+:2] != 2'd0);
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!rst_n) ctx_binds_reg[slot] <= {2 * `LMF_CTXS{1'b0}};
      else ctx_binds_reg[slot] <= ctx_binds_next[slot];
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (start_fill && answer_slot == slot[0]) begin
        tag_addr_reg[slot]  <= req_addr_reg;
        tag_beats_reg[slot] <= req_beats_reg;
        tag_q_reg[slot]     <= req_q_reg;
        tag_logn_reg[slot]  <= req_logn_reg;
      end
    end
  end

  // SLOT BUFFERS
  // A slot is written only while it fills and read only once it is ready, so one port per slot
  // serves both.
  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_slot
      wire write;
      wire read;

      assign write = beat_valid && (beat_slot == index) && (state_reg[index] == ST_FILL);
      assign read  = tw_rd_valid && (tw_rd_slot == index);

      lmf_ram_sp #(
          .DEPTH(SLOT_BEATS),
          .WIDTH(CODE_BEAT_W)
      ) u_ram (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (write ? beat_index : tw_rd_beat),
          .wdata(beat_code),
          .rdata(ram_rdata[index])
      );
    end
  endgenerate

  // READ PORT
  // Each word gets its residue from the decoder output, so the read register and everything
  // behind it up to the NTT's multiplier operand checks is covered.
  assign rd_code = ram_rdata[rd_slot_reg];

  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_word
      wire single;

      lmf_secded_dec u_dec (
          .code  (rd_code[word*`LMF_CODE_W+:`LMF_CODE_W]),
          .data  (rd_data[word*`LMF_WORD_W+:`LMF_WORD_W]),
          .single(single),
          .double(rd_double[word])
      );

      lmf_res127 #(
          .WIDTH(`LMF_WORD_W)
      ) u_res (
          .value  (rd_data[word*`LMF_WORD_W+:`LMF_WORD_W]),
          .residue(rd_res[word*`LMF_RES_W+:`LMF_RES_W])
      );

      wire unused_single = single;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg   <= 1'b0;
      rd_uncorr_reg <= 1'b0;
    end else begin
      rd_pend_reg   <= tw_rd_valid;
      rd_uncorr_reg <= rd_pend_reg && (|rd_double);
    end
  end

  always @(posedge clk) begin
    if (tw_rd_valid) rd_slot_reg <= tw_rd_slot;
    if (rd_pend_reg) begin
      rd_data_reg <= rd_data;
      rd_res_reg  <= rd_res;
    end
  end

  assign tw_req_ready = rst_n && !req_valid_reg;
  assign tw_rd_data = rd_data_reg;
  assign tw_rd_res = rd_res_reg;
  assign tw_rd_uncorr = rd_uncorr_reg;
  assign tw_rsp_valid = rsp_valid_reg;
  assign tw_rsp_slot = rsp_slot_reg;
  assign tw_slot_ready = {state_reg[1] == ST_READY, state_reg[0] == ST_READY};
  assign tw_slot_err = err_reg;
  assign kill_busy = req_valid_reg && (req_ctx_reg == kill_ctx);
  assign idle = !req_valid_reg && (state_reg[0] != ST_FILL) && (state_reg[1] != ST_FILL);

endmodule
