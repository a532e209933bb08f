// Drains landed chunks from a row buffer into the scratchpad, a whole row at a time.
`include "lmf_defs.vh"

module lmf_dma_drain #(
    parameter LANES = 256,
    parameter BUFFER_W = 6,
    parameter CHUNK_PAGES = 1
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // landed chunks
    input  wire                               in_valid,
    output wire                               in_ready,
    input  wire [               BUFFER_W-1:0] in_buffer,
    input  wire [                        1:0] in_op,
    input  wire [CHUNK_PAGES*`LMF_PAGE_W-1:0] in_pages,
    input  wire [            `LMF_BANK_W-1:0] in_bank,
    input  wire [                        3:0] op_stop,
    // row buffer read port
    output wire                               rd_valid,
    input  wire                               rd_grant,
    output wire [               BUFFER_W+3:0] rd_addr,
    input  wire [         16*`LMF_CODE_W-1:0] rd_data,
    // scratchpad write port
    output wire                               spm_wr_req_valid,
    input  wire                               spm_wr_req_ready,
    output wire                               spm_wr_req_write,
    output wire [            `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [            `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [                  LANES-1:0] spm_wr_req_wen,
    output wire [      LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    input  wire                               spm_wr_err,
    // events
    output wire                               buffer_free_valid,
    output wire [               BUFFER_W-1:0] buffer_free_index,
    output wire                               done_valid,
    output wire [                        1:0] done_op,
    output wire [                        3:0] set_residue,
    output wire                               idle
);

  localparam BEAT_WORDS = 16;
  localparam BEAT_LANE_W = BEAT_WORDS * `LMF_LANE_W;
  localparam ROW_BEATS = LANES / BEAT_WORDS;
  localparam LOG_ROW_BEATS = $clog2(ROW_BEATS);
  localparam CHUNK_BEATS = `LMF_BURST_BEATS;
  localparam ROW_W = LANES * `LMF_LANE_W;
  localparam WR_LATENCY = `LMF_SPM_WR_LATENCY;
  localparam [3:0] BEAT_ONE = 4'd1;
  localparam integer LAST_INDEX = CHUNK_BEATS - 1;
  localparam integer MASK_INDEX = ROW_BEATS - 1;
  localparam [3:0] LAST_BEAT = LAST_INDEX[3:0];
  localparam [3:0] ROW_MASK = MASK_INDEX[3:0];

  localparam ST_EMPTY = 2'd0;
  localparam ST_FILLING = 2'd1;
  localparam ST_FULL = 2'd2;

  // chunk being read
  reg                                cur_valid_reg;
  reg  [               BUFFER_W-1:0] cur_buffer_reg;
  reg  [                        1:0] cur_op_reg;
  reg  [CHUNK_PAGES*`LMF_PAGE_W-1:0] cur_pages_reg;
  reg  [            `LMF_BANK_W-1:0] cur_bank_reg;
  reg  [                        3:0] beat_reg;
  reg                                fill_sel_reg;

  // read in flight
  reg                                pend_valid_reg;
  reg                                pend_sel_reg;
  reg  [                        3:0] pend_beat_reg;
  reg                                pend_row_end_reg;
  reg  [                        1:0] pend_op_reg;

  // assembly registers
  reg  [                        1:0] state_reg        [0:1];
  reg  [            `LMF_PAGE_W-1:0] row_page_reg     [0:1];
  reg  [            `LMF_BANK_W-1:0] row_bank_reg     [0:1];
  reg  [                        1:0] row_op_reg       [0:1];
  reg  [                        1:0] row_last_reg;
  reg  [                  ROW_W-1:0] row_data0_reg;
  reg  [                  ROW_W-1:0] row_data1_reg;
  reg                                head_sel_reg;
  reg                                shown_reg;

  // write results
  reg  [             WR_LATENCY-1:0] wait_valid_reg;
  reg  [             WR_LATENCY-1:0] wait_written_reg;
  reg  [             WR_LATENCY-1:0] wait_last_reg;
  reg  [           2*WR_LATENCY-1:0] wait_op_reg;

  wire [                        7:0] row_wide;
  wire [                        3:0] row_index;
  wire [                        3:0] beat_in_row;
  wire [                        4:0] row_position;
  wire [            `LMF_PAGE_W-1:0] row_page;
  wire                               row_start;
  wire                               row_end;
  wire                               chunk_end;
  wire                               rd_fire;
  wire                               take;
  wire                               head_full;
  wire                               head_drop;
  wire                               head_fire;
  wire                               head_done;
  wire [            BEAT_LANE_W-1:0] beat_lanes;
  wire [                       15:0] beat_double;
  wire [                  ROW_W-1:0] head_data;

  // READ SEQUENCE
  assign row_wide = {4'b0000, beat_reg} >> LOG_ROW_BEATS;
  assign row_index = row_wide[3:0];
  assign beat_in_row = beat_reg & ROW_MASK;
  assign row_position = {3'b000, cur_bank_reg} + {1'b0, row_index};
  assign row_page = cur_pages_reg[row_position[4:2]*`LMF_PAGE_W+:`LMF_PAGE_W];
  assign row_start = (beat_in_row == 4'd0);
  assign row_end = (beat_in_row == ROW_MASK);
  assign chunk_end = (beat_reg == LAST_BEAT);
  assign rd_valid = cur_valid_reg && (!row_start || state_reg[fill_sel_reg] == ST_EMPTY);
  assign rd_fire = rd_valid && rd_grant;
  assign take = !cur_valid_reg || (rd_fire && chunk_end);
  assign in_ready = take;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg  <= 1'b0;
      beat_reg       <= 4'd0;
      fill_sel_reg   <= 1'b0;
      pend_valid_reg <= 1'b0;
    end else begin
      if (take) begin
        cur_valid_reg <= in_valid;
        beat_reg      <= 4'd0;
      end else if (rd_fire) begin
        beat_reg <= beat_reg + BEAT_ONE;
      end
      if (rd_fire && row_end) fill_sel_reg <= !fill_sel_reg;
      pend_valid_reg <= rd_fire;
    end
  end

  always @(posedge clk) begin
    if (take && in_valid) begin
      cur_buffer_reg <= in_buffer;
      cur_op_reg     <= in_op;
      cur_pages_reg  <= in_pages;
      cur_bank_reg   <= in_bank;
    end
    if (rd_fire) begin
      pend_sel_reg     <= fill_sel_reg;
      pend_beat_reg    <= beat_in_row;
      pend_row_end_reg <= row_end;
      pend_op_reg      <= cur_op_reg;
    end
  end

  // BEAT DECODE
  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_word
      wire [`LMF_WORD_W-1:0] data;
      wire [ `LMF_RES_W-1:0] residue;
      wire                   single;

      lmf_secded_dec u_dec (
          .code  (rd_data[word*`LMF_CODE_W+:`LMF_CODE_W]),
          .data  (data),
          .single(single),
          .double(beat_double[word])
      );

      lmf_res127 #(
          .WIDTH(`LMF_WORD_W)
      ) u_res (
          .value  (data),
          .residue(residue)
      );

      assign beat_lanes[word*`LMF_LANE_W+:`LMF_LANE_W] = {beat_double[word], residue, data};

      // A corrected word is not written back, because the next fill overwrites the buffer.
      wire unused_single = single;
    end
  endgenerate

  // ASSEMBLY REGISTERS
  genvar sel;
  genvar beat;
  generate
    for (beat = 0; beat < ROW_BEATS; beat = beat + 1) begin : g_beat
      always @(posedge clk) begin
        if (pend_valid_reg && pend_beat_reg == beat && !pend_sel_reg) begin
          row_data0_reg[beat*BEAT_LANE_W+:BEAT_LANE_W] <= beat_lanes;
        end
        if (pend_valid_reg && pend_beat_reg == beat && pend_sel_reg) begin
          row_data1_reg[beat*BEAT_LANE_W+:BEAT_LANE_W] <= beat_lanes;
        end
      end
    end
  endgenerate

  assign head_full = (state_reg[head_sel_reg] == ST_FULL);
  assign head_drop = head_full && !shown_reg && op_stop[row_op_reg[head_sel_reg]];
  assign spm_wr_req_valid = head_full && !head_drop;
  assign head_fire = spm_wr_req_valid && spm_wr_req_ready;
  assign head_done = head_fire || head_drop;
  assign head_data = head_sel_reg ? row_data1_reg : row_data0_reg;

  generate
    for (sel = 0; sel < 2; sel = sel + 1) begin : g_sel
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[sel] <= ST_EMPTY;
        end else begin
          if (rd_fire && row_start && fill_sel_reg == sel) state_reg[sel] <= ST_FILLING;
          if (pend_valid_reg && pend_row_end_reg && pend_sel_reg == sel) state_reg[sel] <= ST_FULL;
          if (head_done && head_sel_reg == sel) state_reg[sel] <= ST_EMPTY;
        end
      end

      always @(posedge clk) begin
        if (rd_fire && row_start && fill_sel_reg == sel) begin
          row_page_reg[sel] <= row_page;
          row_bank_reg[sel] <= row_position[1:0];
          row_op_reg[sel]   <= cur_op_reg;
          row_last_reg[sel] <= (beat_reg + ROW_MASK == LAST_BEAT);
        end
      end
    end
  endgenerate

  // SCRATCHPAD WRITE
  // Once a row has been offered it stays offered until taken, even if its operation stops meanwhile.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_sel_reg <= 1'b0;
      shown_reg    <= 1'b0;
    end else begin
      if (head_done) head_sel_reg <= !head_sel_reg;
      shown_reg <= spm_wr_req_valid && !spm_wr_req_ready;
    end
  end

  // WRITE RESULTS
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg   <= {WR_LATENCY{1'b0}};
      wait_written_reg <= {WR_LATENCY{1'b0}};
      wait_last_reg    <= {WR_LATENCY{1'b0}};
      wait_op_reg      <= {2 * WR_LATENCY{1'b0}};
    end else begin
      wait_valid_reg   <= {wait_valid_reg[WR_LATENCY-2:0], head_done};
      wait_written_reg <= {wait_written_reg[WR_LATENCY-2:0], head_fire};
      wait_last_reg    <= {wait_last_reg[WR_LATENCY-2:0], head_done && row_last_reg[head_sel_reg]};
      wait_op_reg      <= {wait_op_reg[2*WR_LATENCY-3:0], row_op_reg[head_sel_reg]};
    end
  end

  assign spm_wr_req_write = 1'b1;
  assign spm_wr_req_bank = row_bank_reg[head_sel_reg];
  assign spm_wr_req_page = row_page_reg[head_sel_reg];
  assign spm_wr_req_wen = {LANES{1'b1}};
  assign spm_wr_req_wdata = head_data;

  assign rd_addr = {cur_buffer_reg, beat_reg};
  assign buffer_free_valid = rd_fire && chunk_end;
  assign buffer_free_index = cur_buffer_reg;
  assign done_valid = wait_valid_reg[WR_LATENCY-1] && wait_last_reg[WR_LATENCY-1];
  assign done_op = wait_op_reg[2*WR_LATENCY-1-:2];
  assign set_residue = ((wait_written_reg[WR_LATENCY-1] && spm_wr_err) ?
      (4'b0001 << wait_op_reg[2*WR_LATENCY-1-:2]) : 4'b0000) |
      ((pend_valid_reg && (|beat_double)) ? (4'b0001 << pend_op_reg) : 4'b0000);
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_row = ^row_wide[7:4];
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = !cur_valid_reg && !pend_valid_reg && (state_reg[0] == ST_EMPTY)
      && (state_reg[1] == ST_EMPTY) && !(|wait_valid_reg);

endmodule
