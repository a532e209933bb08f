// Sequence store: eight SECDED word columns, the directory and the host window onto both.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_store (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,
    output wire                        host_busy,     // the host takes the line port this cycle

    // sequencer line port, data one cycle after the request
    input  wire                                    line_rd_valid,
    input  wire [             `LMF_CMD_LINE_W-1:0] line_rd_line,
    output wire [`LMF_CMD_COLUMNS*`LMF_WORD_W-1:0] line_rd_words,
    output wire                                    line_rd_double,

    // directory lookup
    input  wire [`LMF_CMD_DIR_IDX_W-1:0] dir_index,
    output wire                          dir_valid,
    output wire [`LMF_CMD_DESC_OP_W-1:0] dir_opcode,
    output wire [   `LMF_CMD_LINE_W-1:0] dir_line
);

  localparam WORD_W = `LMF_WORD_W;
  localparam CODE_W = `LMF_CODE_W;
  localparam COLUMNS = `LMF_CMD_COLUMNS;
  localparam LINE_W = `LMF_CMD_LINE_W;
  localparam OPCODE_W = `LMF_CMD_DESC_OP_W;
  localparam DIR_W = 1 + OPCODE_W + LINE_W;
  localparam DIR_ENTRIES = `LMF_CMD_DIR_ENTRIES;
  localparam COLUMN_W = `LMF_CMD_COLUMN_W;
  localparam WINDOW_BIT = 15;  // 0x8000 to 0xFFFF
  localparam COLUMN_LSB = 2;
  localparam LINE_LSB = COLUMN_LSB + COLUMN_W;
  localparam DIR_SPAN_LSB = 8;  // words 0 to 63 are the directory

  // WINDOW DECODE
  wire                          window_hit;
  wire                          dir_hit;
  wire                          ram_write;
  wire                          ram_read;
  wire                          dir_write;
  wire                          dir_read;
  wire [          COLUMN_W-1:0] host_column;
  wire [            LINE_W-1:0] host_line;
  wire [`LMF_CMD_DIR_IDX_W-1:0] host_entry;

  assign window_hit = reg_addr[WINDOW_BIT];
  assign dir_hit = window_hit &&
      (reg_addr[WINDOW_BIT-1:DIR_SPAN_LSB] == {(WINDOW_BIT - DIR_SPAN_LSB) {1'b0}});
  assign ram_write = reg_wr_valid && window_hit && !dir_hit;
  assign ram_read = reg_rd_valid && window_hit && !dir_hit;
  assign dir_write = reg_wr_valid && dir_hit;
  assign dir_read = reg_rd_valid && dir_hit;
  assign host_column = reg_addr[LINE_LSB-1:COLUMN_LSB];
  assign host_line = reg_addr[WINDOW_BIT-1:LINE_LSB];
  assign host_entry = reg_addr[DIR_SPAN_LSB-1:COLUMN_LSB];
  assign host_busy = ram_write || ram_read;

  // DIRECTORY
  wire [DIR_ENTRIES*DIR_W-1:0] dir_flat;
  wire [            DIR_W-1:0] dir_wdata;

  assign dir_wdata = {
    reg_wdata[`LMF_CMD_DIR_VALID_BIT],
    reg_wdata[`LMF_CMD_DIR_OPCODE_LSB+:OPCODE_W],
    reg_wdata[`LMF_CMD_DIR_LINE_LSB+:LINE_W]
  };

  genvar entry;
  generate
    for (entry = 0; entry < DIR_ENTRIES; entry = entry + 1) begin : g_dir
      localparam [`LMF_CMD_DIR_IDX_W-1:0] ENTRY_INDEX = entry;
      reg [DIR_W-1:0] word_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          word_reg <= {DIR_W{1'b0}};
        end else if (dir_write && (host_entry == ENTRY_INDEX)) begin
          word_reg <= dir_wdata;
        end
      end

      assign dir_flat[entry*DIR_W+:DIR_W] = word_reg;
    end
  endgenerate

  function [DIR_W-1:0] dir_select;
    input [DIR_ENTRIES*DIR_W-1:0] entries;
    input [`LMF_CMD_DIR_IDX_W-1:0] index;
    integer slot;
    begin
      dir_select = {DIR_W{1'b0}};
      for (slot = 0; slot < DIR_ENTRIES; slot = slot + 1) begin
        if (index == slot[`LMF_CMD_DIR_IDX_W-1:0]) dir_select = entries[slot*DIR_W+:DIR_W];
      end
    end
  endfunction

  wire [DIR_W-1:0] dir_found;
  wire [DIR_W-1:0] dir_host;

  assign dir_found  = dir_select(dir_flat, dir_index);
  assign dir_valid  = dir_found[DIR_W-1];
  assign dir_opcode = dir_found[LINE_W+:OPCODE_W];
  assign dir_line   = dir_found[LINE_W-1:0];
  assign dir_host   = dir_select(dir_flat, host_entry);

  // WORD COLUMNS
  wire [CODE_W-1:0] write_code;
  wire [COLUMNS*CODE_W-1:0] column_code;
  wire [COLUMNS*WORD_W-1:0] column_data;
  wire [COLUMNS-1:0] column_double;

  lmf_secded_enc u_enc (
      .data(reg_wdata),
      .code(write_code)
  );

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      localparam [COLUMN_W-1:0] COLUMN_INDEX = column;
      wire host_here;
      wire single_unused;

      assign host_here = (ram_write || ram_read) && (host_column == COLUMN_INDEX);

      lmf_ram_sp #(
          .DEPTH(`LMF_CMD_LINES),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (host_here || (line_rd_valid && !host_busy)),
          .we   (host_here && ram_write),
          .addr (host_busy ? host_line : line_rd_line),
          .wdata(write_code),
          .rdata(column_code[column*CODE_W+:CODE_W])
      );

      lmf_secded_dec u_dec (
          .code  (column_code[column*CODE_W+:CODE_W]),
          .data  (column_data[column*WORD_W+:WORD_W]),
          .single(single_unused),
          .double(column_double[column])
      );
    end
  endgenerate

  assign line_rd_words  = column_data;
  assign line_rd_double = |column_double;

  // HOST READ DATA
  reg                 ram_read_reg;
  reg                 dir_read_reg;
  reg  [COLUMN_W-1:0] read_column_reg;
  reg  [   DIR_W-1:0] dir_data_reg;
  wire [  WORD_W-1:0] dir_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_read_reg <= 1'b0;
      dir_read_reg <= 1'b0;
    end else begin
      ram_read_reg <= ram_read;
      dir_read_reg <= dir_read;
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      read_column_reg <= host_column;
    end
    if (dir_read) begin
      dir_data_reg <= dir_host;
    end
  end

  assign dir_word = {
    dir_data_reg[DIR_W-1],
    {(`LMF_CMD_DIR_VALID_BIT - `LMF_CMD_DIR_OPCODE_LSB - OPCODE_W) {1'b0}},
    dir_data_reg[LINE_W+:OPCODE_W],
    {(`LMF_CMD_DIR_OPCODE_LSB - LINE_W) {1'b0}},
    dir_data_reg[LINE_W-1:0]
  };

  assign reg_rdata = ram_read_reg ? column_data[read_column_reg*WORD_W+:WORD_W] :
                     dir_read_reg ? dir_word : {WORD_W{1'b0}};

endmodule
