// Write buffer: assembles result rows from butterfly chunks and drains them to the scratchpad.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_wbuf #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // allocation by the read issuer
    output wire [  `LMF_NTT_WB_IDX_W:0] wb_free,
    output wire [`LMF_NTT_WB_IDX_W-1:0] wb_tail,
    input  wire                         alloc_valid,
    input  wire                         alloc_radix4,
    input  wire                         alloc_pad,
    input  wire [    4*`LMF_PAGE_W-1:0] alloc_page,
    input  wire [    4*`LMF_BANK_W-1:0] alloc_bank,
    input  wire                         alloc_op,
    input  wire [       `LMF_CNT_W-1:0] alloc_limb,
    input  wire [  `LMF_NTT_PASS_W-1:0] alloc_pass,

    // butterfly results
    input wire                         oc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The chunk control bus is shared by every stage, and each stage reads its own fields.
    input wire [    `LMF_NTT_CC_W-1:0] oc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [LANES*`LMF_LANE_W-1:0] oc_words,

    // scratchpad write port
    output wire                         spm_req_valid,
    input  wire                         spm_req_ready,
    output wire [      `LMF_BANK_W-1:0] spm_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_req_page,
    output wire [            LANES-1:0] spm_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_req_wdata,
    input  wire                         spm_wr_err,

    // completion tracking
    input  wire [                1:0] op_drop,
    output wire                       done_valid,
    output wire                       done_op,
    output wire [     `LMF_CNT_W-1:0] done_limb,
    output wire [`LMF_NTT_PASS_W-1:0] done_pass,
    output wire [                1:0] wb_busy,
    output wire [                1:0] err_residue
);

  localparam ENTRIES = `LMF_NTT_WB_ENTRIES;
  localparam IDX_W = `LMF_NTT_WB_IDX_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam HALF = LANES / 2;
  localparam EIGHTH = LANES / 8;
  localparam GROUP_BITS = EIGHTH * LANE_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam PASS_W = `LMF_NTT_PASS_W;
  localparam WR_LAT = `LMF_SPM_WR_LATENCY;
  localparam [IDX_W:0] ENTRY_COUNT = ENTRIES;
  localparam PENDING_W = IDX_W + 2;

  // ENTRY STATE
  reg     [   ENTRIES-1:0] ready_reg;
  reg     [   ENTRIES-1:0] skip_reg;
  reg     [   ENTRIES-1:0] op_reg;
  reg     [    PAGE_W-1:0] page_reg        [0:ENTRIES-1];
  reg     [    BANK_W-1:0] bank_reg        [0:ENTRIES-1];
  reg     [     CNT_W-1:0] limb_reg        [0:ENTRIES-1];
  reg     [    PASS_W-1:0] pass_reg        [0:ENTRIES-1];
  reg     [     IDX_W-1:0] head_reg;
  reg     [     IDX_W-1:0] tail_reg;
  reg     [       IDX_W:0] used_reg;
  reg     [ PENDING_W-1:0] pending_reg     [        0:1];

  // OUTPUT REGISTER
  reg                      out_valid_reg;
  reg     [    PAGE_W-1:0] out_page_reg;
  reg     [    BANK_W-1:0] out_bank_reg;
  reg                      out_op_reg;
  reg     [     CNT_W-1:0] out_limb_reg;
  reg     [    PASS_W-1:0] out_pass_reg;
  reg     [  ROW_BITS-1:0] out_data_reg;

  // WRITE CHECK WINDOW
  reg     [    WR_LAT-1:0] check_valid_reg;
  reg     [    WR_LAT-1:0] check_op_reg;
  reg     [           1:0] err_reg;

  // DONE EVENTS
  reg                      done_valid_reg;
  reg                      done_op_reg;
  reg     [     CNT_W-1:0] done_limb_reg;
  reg     [    PASS_W-1:0] done_pass_reg;

  wire    [  ROW_BITS-1:0] entry_data      [0:ENTRIES-1];
  wire                     oc_radix4;
  wire                     oc_inverse;
  wire    [           2:0] oc_t;
  wire                     oc_last;
  wire    [     IDX_W-1:0] oc_base;
  wire    [     IDX_W-1:1] group_base;
  wire    [           2:0] group_count;
  wire                     head_ready;
  wire                     head_drop;
  wire                     out_free;
  wire                     move;
  wire                     discard;
  wire                     pop;
  wire                     accept;
  wire    [   ENTRIES-1:0] alloc_mask;
  wire    [   ENTRIES-1:0] pad_mask;
  wire    [   ENTRIES-1:0] done_mask;
  wire    [     IDX_W-1:0] alloc_first;
  wire    [4*ROW_BITS-1:0] source;
  integer                  index;
  genvar entry;
  genvar place;
  genvar lane;
  genvar part;

  // CHUNK FIELDS
  assign oc_radix4 = oc_data[`LMF_NTT_GD_R4];
  assign oc_inverse = oc_data[`LMF_NTT_GD_INV];
  assign oc_t = oc_data[`LMF_NTT_CC_T+:3];
  assign oc_last = oc_data[`LMF_NTT_CC_LAST];
  assign oc_base = oc_data[`LMF_NTT_GD_WBASE+:IDX_W];

  // ALLOCATION MASKS
  // A radix-4 group always starts on an entry divisible by four, so an entry's place in its
  // group is fixed by its index and the scatter wiring needs no offset mux.
  assign alloc_first = tail_reg + (alloc_pad ? 5'd2 : 5'd0);
  assign group_count = alloc_radix4 ? 3'd4 : 3'd2;
  assign pad_mask = (alloc_valid && alloc_pad)
      ? ({{(ENTRIES - 2) {1'b0}}, 2'b11} << tail_reg) : {ENTRIES{1'b0}};
  assign alloc_mask = alloc_valid
      ? ((alloc_radix4 ? {{(ENTRIES - 4) {1'b0}}, 4'hf} : {{(ENTRIES - 2) {1'b0}}, 2'h3})
         << alloc_first) : {ENTRIES{1'b0}};
  assign done_mask = (oc_valid && oc_last)
      ? ((oc_radix4 ? {{(ENTRIES - 4) {1'b0}}, 4'hf} : {{(ENTRIES - 2) {1'b0}}, 2'h3})
         << oc_base) : {ENTRIES{1'b0}};
  assign group_base = oc_base[IDX_W-1:1];  // groups start on even entries

  // LANE SOURCES BY PLACE IN THE GROUP
  generate
    for (place = 0; place < 4; place = place + 1) begin : g_place
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [LANE_W-1:0] forward4 = oc_words[(lane%HALF)*LANE_W+:LANE_W];
        wire [LANE_W-1:0] inverse4 = oc_words[(4*(lane%EIGHTH)+place)*LANE_W+:LANE_W];
        wire [LANE_W-1:0] forward2 = oc_words[lane*LANE_W+:LANE_W];
        wire [LANE_W-1:0] inverse2 = oc_words[(2*(lane%HALF)+place%2)*LANE_W+:LANE_W];

        assign source[place*ROW_BITS+lane*LANE_W+:LANE_W] =
            oc_radix4 ? (oc_inverse ? inverse4 : forward4) : (oc_inverse ? inverse2 : forward2);
      end
    end
  endgenerate

  // ENTRY DATA
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam PLACE4 = entry % 4;
      localparam [IDX_W-1:0] ENTRY = entry;
      localparam [1:0] PLACE4_BITS = ENTRY[1:0];
      localparam PLACE2_BIT = ENTRY[0];
      localparam [IDX_W-3:0] QUAD = ENTRY[IDX_W-1:2];
      localparam [IDX_W-2:0] PAIR = ENTRY[IDX_W-1:1];
      reg  [ROW_BITS-1:0] data_reg;
      wire [         7:0] group_we;
      wire                in_group;

      assign in_group = oc_valid && (oc_radix4 ? (group_base[IDX_W-1:2] == QUAD)
                                               : (group_base[IDX_W-1:1] == PAIR));

      // lane-group enables for each wiring
      for (part = 0; part < 8; part = part + 1) begin : g_part
        localparam [2:0] PART = part;
        localparam UPPER = PART[2];
        assign group_we[part] = in_group && (oc_radix4
            ? (oc_inverse ? (oc_t == PART) : ((oc_t[2:1] == PLACE4_BITS) && (oc_t[0] == UPPER)))
            : (oc_inverse ? (oc_t[0] == UPPER) : (oc_t[0] == PLACE2_BIT)));

        always @(posedge clk) begin
          if (group_we[part]) begin
            data_reg[part*GROUP_BITS+:GROUP_BITS] <=
                source[PLACE4*ROW_BITS+part*GROUP_BITS+:GROUP_BITS];
          end
        end
      end

      assign entry_data[entry] = data_reg;
    end
  endgenerate

  // HEAD
  assign head_ready = (used_reg != {(IDX_W + 1) {1'b0}}) && ready_reg[head_reg];
  assign head_drop = skip_reg[head_reg] || op_drop[op_reg[head_reg]];
  assign accept = out_valid_reg && spm_req_ready;
  assign out_free = !out_valid_reg || spm_req_ready;
  assign move = head_ready && !head_drop && out_free;
  assign discard = head_ready && head_drop && !accept;
  assign pop = move || discard;

  // ENTRY CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= {ENTRIES{1'b0}};
      skip_reg <= {ENTRIES{1'b0}};
      head_reg <= {IDX_W{1'b0}};
      tail_reg <= {IDX_W{1'b0}};
      used_reg <= {(IDX_W + 1) {1'b0}};
      pending_reg[0] <= {PENDING_W{1'b0}};
      pending_reg[1] <= {PENDING_W{1'b0}};
    end else begin
      ready_reg <= (ready_reg | done_mask | pad_mask) & ~alloc_mask
          & ~(pop ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << head_reg) : {ENTRIES{1'b0}});
      skip_reg <= (skip_reg | pad_mask) & ~alloc_mask;
      if (alloc_valid) begin
        tail_reg <= alloc_first + {2'b00, group_count};
      end
      if (pop) head_reg <= head_reg + 1'b1;
      used_reg <= used_reg
          + (alloc_valid ? ({3'd0, group_count} + (alloc_pad ? 6'd2 : 6'd0)) : 6'd0)
          - (pop ? 6'd1 : 6'd0);
      for (index = 0; index < 2; index = index + 1) begin
        pending_reg[index] <= pending_reg[index]
            + ((alloc_valid && alloc_op == index[0]) ? {{(PENDING_W - 3) {1'b0}}, group_count}
                                                    : {PENDING_W{1'b0}})
            - ((pop && !skip_reg[head_reg] && op_reg[head_reg] == index[0])
               ? {{(PENDING_W - 1) {1'b0}}, 1'b1} : {PENDING_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (alloc_mask[index]) begin
        page_reg[index] <= alloc_radix4 ? alloc_page[(index%4)*PAGE_W+:PAGE_W]
                                        : alloc_page[(index%2)*PAGE_W+:PAGE_W];
        bank_reg[index] <= alloc_radix4 ? alloc_bank[(index%4)*BANK_W+:BANK_W]
                                        : alloc_bank[(index%2)*BANK_W+:BANK_W];
        op_reg[index] <= alloc_op;
        limb_reg[index] <= alloc_limb;
        pass_reg[index] <= alloc_pass;
      end
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      if (move) out_valid_reg <= 1'b1;
      else if (spm_req_ready) out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      out_page_reg <= page_reg[head_reg];
      out_bank_reg <= bank_reg[head_reg];
      out_op_reg   <= op_reg[head_reg];
      out_limb_reg <= limb_reg[head_reg];
      out_pass_reg <= pass_reg[head_reg];
      out_data_reg <= entry_data[head_reg];
    end
  end

  assign spm_req_valid = out_valid_reg;
  assign spm_req_bank  = out_bank_reg;
  assign spm_req_page  = out_page_reg;
  assign spm_req_wen   = {LANES{1'b1}};
  assign spm_req_wdata = out_data_reg;

  // WRITE CHECK WINDOW
  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= {WR_LAT{1'b0}};
      check_op_reg <= {WR_LAT{1'b0}};
      err_reg <= 2'b00;
    end else begin
      check_valid_reg <= {check_valid_reg[WR_LAT-2:0], accept};
      check_op_reg <= {check_op_reg[WR_LAT-2:0], out_op_reg};
      err_reg <= 2'b00;
      if (spm_wr_err) err_reg[check_op_reg[WR_LAT-1]] <= 1'b1;
    end
  end

  // DONE EVENTS
  // Accepted writes advance the read issuer's dependency counters; dropped rows of a killed
  // operation count too, so that its last group can still finish.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= accept || (discard && !skip_reg[head_reg]);
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      done_op_reg   <= out_op_reg;
      done_limb_reg <= out_limb_reg;
      done_pass_reg <= out_pass_reg;
    end else begin
      done_op_reg   <= op_reg[head_reg];
      done_limb_reg <= limb_reg[head_reg];
      done_pass_reg <= pass_reg[head_reg];
    end
  end

  assign done_valid = done_valid_reg;
  assign done_op = done_op_reg;
  assign done_limb = done_limb_reg;
  assign done_pass = done_pass_reg;

  // BUSY PER OPERATION
  assign wb_busy[0] = (pending_reg[0] != {PENDING_W{1'b0}}) || (out_valid_reg && !out_op_reg)
      || (|(check_valid_reg & ~check_op_reg)) || err_reg[0];
  assign wb_busy[1] = (pending_reg[1] != {PENDING_W{1'b0}}) || (out_valid_reg && out_op_reg)
      || (|(check_valid_reg & check_op_reg)) || err_reg[1];

  assign wb_free = ENTRY_COUNT - used_reg;
  assign wb_tail = tail_reg;
  assign err_residue = err_reg;

endmodule
