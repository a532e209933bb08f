// One word of a limb read ahead of a streaming operation.
`include "lmf_defs.vh"

module lmf_word_fetch #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    input wire        start,
    input wire [15:0] start_index, // word index within the limb

    // translation
    output wire                                    xlt_valid,
    input  wire                                    xlt_ready,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_block,
    input  wire                                    xlt_answer,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_pages,
    input  wire                                    xlt_err,

    // row read
    output wire                         rd_want,
    input  wire                         rd_go,     // the port is free for a request next cycle
    output wire                         rd_valid,
    input  wire                         rd_ready,
    output wire [      `LMF_BANK_W-1:0] rd_bank,
    output wire [      `LMF_PAGE_W-1:0] rd_page,
    input  wire [LANES*`LMF_LANE_W-1:0] rd_data,

    // result
    output wire                   done,
    output wire [`LMF_LANE_W-1:0] word,
    output wire                   poison,
    output wire                   residue_bad,
    output wire                   xlt_failed,
    output wire                   busy
);

  localparam LANE_W = `LMF_LANE_W;
  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam BLOCK_W = `LMF_BLOCK_IDX_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam ROW_W = 16 - LANE_LOG;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam GROUP = (LANES < 16) ? LANES : 16;  // lanes per first-stage pick
  localparam GROUP_LOG = $clog2(GROUP);
  localparam GROUPS = LANES / GROUP;
  localparam GROUPS_LOG = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // STATES
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_XLT = 3'd1;
  localparam [2:0] F_XWAIT = 3'd2;
  localparam [2:0] F_READ = 3'd3;
  localparam [2:0] F_DATA = 3'd4;
  localparam [2:0] F_PICK = 3'd5;
  localparam [2:0] F_CHECK = 3'd6;
  localparam [2:0] F_DONE = 3'd7;

  reg  [              2:0] state_reg;
  reg  [        ROW_W-1:0] row_reg;
  reg  [     LANE_LOG-1:0] lane_reg;
  reg                      failed_reg;
  reg                      req_valid_reg;
  reg  [       PAGE_W-1:0] page_reg;
  reg  [       RD_LAT-1:0] due_reg;
  reg  [GROUPS*LANE_W-1:0] group_reg;
  reg  [       LANE_W-1:0] word_reg;
  reg                      residue_bad_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [             15:0] row_wide;  // only the block bits are used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        RES_W-1:0] word_res;
  wire                     grant;
  wire [   GROUPS_LOG-1:0] group_index;

  // SEQUENCE
  assign grant = req_valid_reg && rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= F_IDLE;
      failed_reg <= 1'b0;
      req_valid_reg <= 1'b0;
      due_reg <= {RD_LAT{1'b0}};
    end else begin
      due_reg <= {due_reg[RD_LAT-2:0], grant};
      case (state_reg)
        F_IDLE: begin
          if (start) begin
            state_reg  <= F_XLT;
            failed_reg <= 1'b0;
          end
        end
        F_XLT:   if (xlt_ready) state_reg <= F_XWAIT;
        F_XWAIT: begin
          if (xlt_answer) begin
            state_reg  <= xlt_err ? F_DONE : F_READ;
            failed_reg <= xlt_err;
          end
        end
        F_READ: begin
          if (rd_go && !req_valid_reg) req_valid_reg <= 1'b1;
          else if (grant) begin
            req_valid_reg <= 1'b0;
            state_reg <= F_DATA;
          end
        end
        F_DATA:  if (due_reg[RD_LAT-1]) state_reg <= F_PICK;
        F_PICK:  state_reg <= F_CHECK;
        F_CHECK: state_reg <= F_DONE;
        default: state_reg <= F_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == F_IDLE && start) begin
      row_reg  <= start_index[15:LANE_LOG];
      lane_reg <= start_index[LANE_LOG-1:0];
    end
    if (state_reg == F_XWAIT && xlt_answer) begin
      page_reg <= xlt_pages[row_reg[4:2]*PAGE_W+:PAGE_W];
    end
  end

  // LANE PICK
  // The lane is chosen in two registered steps of at most 16 inputs, so no path crosses the row.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [31:0] lane_index = group * GROUP + {{(32 - GROUP_LOG) {1'b0}}, lane_reg[GROUP_LOG-1:0]};

      always @(posedge clk) begin
        if (state_reg == F_DATA && due_reg[RD_LAT-1]) begin
          group_reg[group*LANE_W+:LANE_W] <= rd_data[lane_index*LANE_W+:LANE_W];
        end
      end
    end
    if (GROUPS > 1) begin : g_many
      assign group_index = lane_reg[LANE_LOG-1:GROUP_LOG];
    end else begin : g_one
      assign group_index = 1'b0;
    end
  endgenerate

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_word_res (
      .value  (word_reg[WORD_W-1:0]),
      .residue(word_res)
  );

  always @(posedge clk) begin
    if (state_reg == F_PICK) word_reg <= group_reg[group_index*LANE_W+:LANE_W];
    if (state_reg == F_CHECK) begin
      residue_bad_reg <= !word_reg[LANE_W-1] && (word_res != word_reg[WORD_W+:RES_W]);
    end
  end

  // OUTPUTS
  assign xlt_valid = (state_reg == F_XLT);
  assign row_wide = {{LANE_LOG{1'b0}}, row_reg};
  assign xlt_block = row_wide[5+:BLOCK_W];
  assign rd_want = (state_reg == F_READ) && !req_valid_reg;
  assign rd_valid = req_valid_reg;
  assign rd_bank = row_reg[BANK_W-1:0];
  assign rd_page = page_reg;
  assign done = (state_reg == F_DONE);
  assign word = word_reg;
  assign poison = !failed_reg && word_reg[LANE_W-1];
  assign residue_bad = !failed_reg && residue_bad_reg;
  assign xlt_failed = failed_reg;
  assign busy = (state_reg != F_IDLE);

endmodule
