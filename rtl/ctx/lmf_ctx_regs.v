// Context register blocks, one per context at 0x1000 + 0x100 * c.
`include "lmf_defs.vh"

module lmf_ctx_regs (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,

    // state shown in the registers
    input wire [             `LMF_CTXS-1:0] config_ok,
    input wire [          `LMF_CTXS*16-1:0] ring_head,
    input wire [           `LMF_CTXS*5-1:0] queue_count,
    input wire [          `LMF_CTXS*16-1:0] cpl_index,
    input wire [             `LMF_CTXS-1:0] cpl_phase,
    input wire [           `LMF_CTXS*3-1:0] ctx_state,
    input wire [             `LMF_CTXS-1:0] ctx_halted,
    input wire [`LMF_CTXS*`LMF_FAULT_W-1:0] fault_code,
    input wire [          `LMF_CTXS*32-1:0] job_number,

    // programmed values
    output wire [           `LMF_CTXS*38-1:0] ring_base,    // address bits 47 to 10
    output wire [            `LMF_CTXS*5-1:0] ring_log,
    output wire [           `LMF_CTXS*16-1:0] ring_tail,
    output wire [           `LMF_CTXS*42-1:0] cpl_base,     // address bits 47 to 6
    output wire [            `LMF_CTXS*5-1:0] cpl_log,
    output wire [           `LMF_CTXS*16-1:0] cpl_head,
    output wire [           `LMF_CTXS*12-1:0] quota,
    output wire [           `LMF_CTXS*32-1:0] wdog_budget,
    output wire [`LMF_CTXS*4*`LMF_ADDR_W-1:0] ctx_window,

    // pulses
    output wire [`LMF_CTXS-1:0] abort_pulse,
    output wire [`LMF_CTXS-1:0] clear_pulse,
    output wire [`LMF_CTXS-1:0] ring_reset,
    output wire [`LMF_CTXS-1:0] cpl_reset
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam ADDR_W = `LMF_ADDR_W;
  localparam DATA_W = `LMF_AXIL_DATA_W;
  localparam INDEX_W = 16;
  localparam LOG_W = 5;
  localparam QUOTA_W = 12;
  localparam HIGH_W = ADDR_W - DATA_W;  // 16 address bits in the _HI registers
  localparam BASE_W = 38;  // ring base, 1 KB aligned
  localparam LINE_W = 42;  // 64-byte aligned addresses
  localparam RING_LSB = 10;
  localparam LINE_LSB = 6;
  localparam [LOG_W-1:0] LOG_MIN = 5'd4;
  localparam [LOG_W-1:0] LOG_MAX = 5'd16;
  localparam [INDEX_W-1:0] INDEX_ONES = 16'hFFFF;

  // BLOCK DECODE
  localparam [3:0] CTX_PAGE = 4'h1;
  localparam [5:0] OFF_RING_BASE_LO = 6'h00;
  localparam [5:0] OFF_RING_BASE_HI = 6'h01;
  localparam [5:0] OFF_RING_SIZE = 6'h02;
  localparam [5:0] OFF_RING_TAIL = 6'h03;
  localparam [5:0] OFF_RING_HEAD = 6'h04;
  localparam [5:0] OFF_CPL_BASE_LO = 6'h05;
  localparam [5:0] OFF_CPL_BASE_HI = 6'h06;
  localparam [5:0] OFF_CPL_SIZE = 6'h07;
  localparam [5:0] OFF_CPL_INDEX = 6'h08;
  localparam [5:0] OFF_CPL_HEAD = 6'h09;
  localparam [5:0] OFF_QUOTA = 6'h0A;
  localparam [5:0] OFF_WDOG = 6'h0B;
  localparam [5:0] OFF_RD_BASE_LO = 6'h0C;
  localparam [5:0] OFF_RD_BASE_HI = 6'h0D;
  localparam [5:0] OFF_RD_LIMIT_LO = 6'h0E;
  localparam [5:0] OFF_RD_LIMIT_HI = 6'h0F;
  localparam [5:0] OFF_WR_BASE_LO = 6'h10;
  localparam [5:0] OFF_WR_BASE_HI = 6'h11;
  localparam [5:0] OFF_WR_LIMIT_LO = 6'h12;
  localparam [5:0] OFF_WR_LIMIT_HI = 6'h13;
  localparam [5:0] OFF_ABORT = 6'h14;
  localparam [5:0] OFF_FAULT_CLEAR = 6'h15;
  localparam [5:0] OFF_STATUS = 6'h16;
  localparam [5:0] OFF_JOB_NUMBER = 6'h17;

  wire             in_block;
  wire [CTX_W-1:0] block_ctx;
  wire [      5:0] block_offset;
  wire             wr_hit;
  wire             log_valid;

  assign in_block = (reg_addr[15:12] == CTX_PAGE);
  assign block_ctx = reg_addr[11:8];
  assign block_offset = reg_addr[7:2];
  assign wr_hit = reg_wr_valid && in_block;
  assign log_valid = (reg_wdata[LOG_W-1:0] >= LOG_MIN) && (reg_wdata[LOG_W-1:0] <= LOG_MAX);

  wire unused_byte_bits = &{1'b0, reg_addr[1:0]};

  // PER-CONTEXT REGISTERS
  reg [BASE_W-1:0] ring_base_reg[0:CTXS-1];
  reg [LOG_W-1:0] ring_log_reg[0:CTXS-1];
  reg [INDEX_W-1:0] ring_tail_reg[0:CTXS-1];
  reg [LINE_W-1:0] cpl_base_reg[0:CTXS-1];
  reg [LOG_W-1:0] cpl_log_reg[0:CTXS-1];
  reg [INDEX_W-1:0] cpl_head_reg[0:CTXS-1];
  reg [QUOTA_W-1:0] quota_reg[0:CTXS-1];
  reg [DATA_W-1:0] wdog_reg[0:CTXS-1];
  reg [LINE_W-1:0] rd_base_reg[0:CTXS-1];
  reg [LINE_W-1:0] rd_limit_reg[0:CTXS-1];
  reg [LINE_W-1:0] wr_base_reg[0:CTXS-1];
  reg [LINE_W-1:0] wr_limit_reg[0:CTXS-1];

  wire [INDEX_W-1:0] ring_mask;
  wire [INDEX_W-1:0] cpl_mask;

  assign ring_mask = ~(INDEX_ONES << ring_log_reg[block_ctx]);
  assign cpl_mask  = ~(INDEX_ONES << cpl_log_reg[block_ctx]);

  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        ring_base_reg[c] <= {BASE_W{1'b0}};
        ring_log_reg[c]  <= LOG_MIN;
        ring_tail_reg[c] <= {INDEX_W{1'b0}};
        cpl_base_reg[c]  <= {LINE_W{1'b0}};
        cpl_log_reg[c]   <= LOG_MIN;
        cpl_head_reg[c]  <= {INDEX_W{1'b0}};
        quota_reg[c]     <= {QUOTA_W{1'b0}};
        wdog_reg[c]      <= {DATA_W{1'b0}};
        rd_base_reg[c]   <= {LINE_W{1'b0}};
        rd_limit_reg[c]  <= {LINE_W{1'b0}};
        wr_base_reg[c]   <= {LINE_W{1'b0}};
        wr_limit_reg[c]  <= {LINE_W{1'b0}};
      end
    end else begin
      if (wr_hit) begin
        case (block_offset)
          OFF_RING_BASE_LO: begin
            if (config_ok[block_ctx]) begin
              ring_base_reg[block_ctx][DATA_W-RING_LSB-1:0] <= reg_wdata[DATA_W-1:RING_LSB];
            end
          end
          OFF_RING_BASE_HI: begin
            if (config_ok[block_ctx]) begin
              ring_base_reg[block_ctx][BASE_W-1:DATA_W-RING_LSB] <= reg_wdata[HIGH_W-1:0];
            end
          end
          OFF_RING_SIZE: begin
            if (config_ok[block_ctx] && log_valid) begin
              ring_log_reg[block_ctx]  <= reg_wdata[LOG_W-1:0];
              ring_tail_reg[block_ctx] <= {INDEX_W{1'b0}};
            end
          end
          OFF_RING_TAIL: ring_tail_reg[block_ctx] <= reg_wdata[INDEX_W-1:0] & ring_mask;
          OFF_CPL_BASE_LO: begin
            if (config_ok[block_ctx]) begin
              cpl_base_reg[block_ctx][DATA_W-LINE_LSB-1:0] <= reg_wdata[DATA_W-1:LINE_LSB];
            end
          end
          OFF_CPL_BASE_HI: begin
            if (config_ok[block_ctx]) begin
              cpl_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB] <= reg_wdata[HIGH_W-1:0];
            end
          end
          OFF_CPL_SIZE: begin
            if (config_ok[block_ctx] && log_valid) begin
              cpl_log_reg[block_ctx]  <= reg_wdata[LOG_W-1:0];
              cpl_head_reg[block_ctx] <= {INDEX_W{1'b0}};
            end
          end
          OFF_CPL_HEAD: cpl_head_reg[block_ctx] <= reg_wdata[INDEX_W-1:0] & cpl_mask;
          OFF_QUOTA: quota_reg[block_ctx] <= reg_wdata[QUOTA_W-1:0];
          OFF_WDOG: wdog_reg[block_ctx] <= reg_wdata;
          OFF_RD_BASE_LO:
          rd_base_reg[block_ctx][DATA_W-LINE_LSB-1:0] <= reg_wdata[DATA_W-1:LINE_LSB];
          OFF_RD_BASE_HI: rd_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB] <= reg_wdata[HIGH_W-1:0];
          OFF_RD_LIMIT_LO:
          rd_limit_reg[block_ctx][DATA_W-LINE_LSB-1:0] <= reg_wdata[DATA_W-1:LINE_LSB];
          OFF_RD_LIMIT_HI:
          rd_limit_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB] <= reg_wdata[HIGH_W-1:0];
          OFF_WR_BASE_LO:
          wr_base_reg[block_ctx][DATA_W-LINE_LSB-1:0] <= reg_wdata[DATA_W-1:LINE_LSB];
          OFF_WR_BASE_HI: wr_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB] <= reg_wdata[HIGH_W-1:0];
          OFF_WR_LIMIT_LO:
          wr_limit_reg[block_ctx][DATA_W-LINE_LSB-1:0] <= reg_wdata[DATA_W-1:LINE_LSB];
          OFF_WR_LIMIT_HI:
          wr_limit_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB] <= reg_wdata[HIGH_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // READ PATH
  reg [DATA_W-1:0] rdata_reg;
  reg [DATA_W-1:0] rdata_next;

  always @* begin
    rdata_next = {DATA_W{1'b0}};
    case (block_offset)
      OFF_RING_BASE_LO:
      rdata_next = {ring_base_reg[block_ctx][DATA_W-RING_LSB-1:0], {RING_LSB{1'b0}}};
      OFF_RING_BASE_HI: rdata_next[HIGH_W-1:0] = ring_base_reg[block_ctx][BASE_W-1:DATA_W-RING_LSB];
      OFF_RING_SIZE: rdata_next[LOG_W-1:0] = ring_log_reg[block_ctx];
      OFF_RING_TAIL: rdata_next[INDEX_W-1:0] = ring_tail_reg[block_ctx];
      OFF_RING_HEAD: rdata_next[INDEX_W-1:0] = ring_head[block_ctx*INDEX_W+:INDEX_W];
      OFF_CPL_BASE_LO:
      rdata_next = {cpl_base_reg[block_ctx][DATA_W-LINE_LSB-1:0], {LINE_LSB{1'b0}}};
      OFF_CPL_BASE_HI: rdata_next[HIGH_W-1:0] = cpl_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB];
      OFF_CPL_SIZE: rdata_next[LOG_W-1:0] = cpl_log_reg[block_ctx];
      OFF_CPL_INDEX:
      rdata_next[INDEX_W:0] = {cpl_phase[block_ctx], cpl_index[block_ctx*INDEX_W+:INDEX_W]};
      OFF_CPL_HEAD: rdata_next[INDEX_W-1:0] = cpl_head_reg[block_ctx];
      OFF_QUOTA: rdata_next[QUOTA_W-1:0] = quota_reg[block_ctx];
      OFF_WDOG: rdata_next = wdog_reg[block_ctx];
      OFF_RD_BASE_LO: rdata_next = {rd_base_reg[block_ctx][DATA_W-LINE_LSB-1:0], {LINE_LSB{1'b0}}};
      OFF_RD_BASE_HI: rdata_next[HIGH_W-1:0] = rd_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB];
      OFF_RD_LIMIT_LO:
      rdata_next = {rd_limit_reg[block_ctx][DATA_W-LINE_LSB-1:0], {LINE_LSB{1'b0}}};
      OFF_RD_LIMIT_HI: rdata_next[HIGH_W-1:0] = rd_limit_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB];
      OFF_WR_BASE_LO: rdata_next = {wr_base_reg[block_ctx][DATA_W-LINE_LSB-1:0], {LINE_LSB{1'b0}}};
      OFF_WR_BASE_HI: rdata_next[HIGH_W-1:0] = wr_base_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB];
      OFF_WR_LIMIT_LO:
      rdata_next = {wr_limit_reg[block_ctx][DATA_W-LINE_LSB-1:0], {LINE_LSB{1'b0}}};
      OFF_WR_LIMIT_HI: rdata_next[HIGH_W-1:0] = wr_limit_reg[block_ctx][LINE_W-1:DATA_W-LINE_LSB];
      OFF_STATUS: begin
        rdata_next[2:0]   = ctx_state[block_ctx*3+:3];
        rdata_next[3]     = ctx_halted[block_ctx];
        rdata_next[15:8]  = fault_code[block_ctx*`LMF_FAULT_W+:`LMF_FAULT_W];
        rdata_next[20:16] = queue_count[block_ctx*5+:5];
      end
      OFF_JOB_NUMBER: rdata_next = job_number[block_ctx*DATA_W+:DATA_W];
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {DATA_W{1'b0}};
    end else if (reg_rd_valid && in_block) begin
      rdata_reg <= rdata_next;
    end else begin
      rdata_reg <= {DATA_W{1'b0}};
    end
  end

  assign reg_rdata = rdata_reg;

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_out
      assign ring_base[g*BASE_W+:BASE_W] = ring_base_reg[g];
      assign ring_log[g*LOG_W+:LOG_W] = ring_log_reg[g];
      assign ring_tail[g*INDEX_W+:INDEX_W] = ring_tail_reg[g];
      assign cpl_base[g*LINE_W+:LINE_W] = cpl_base_reg[g];
      assign cpl_log[g*LOG_W+:LOG_W] = cpl_log_reg[g];
      assign cpl_head[g*INDEX_W+:INDEX_W] = cpl_head_reg[g];
      assign quota[g*QUOTA_W+:QUOTA_W] = quota_reg[g];
      assign wdog_budget[g*DATA_W+:DATA_W] = wdog_reg[g];
      assign ctx_window[(g*4+0)*ADDR_W+:ADDR_W] = {rd_base_reg[g], {LINE_LSB{1'b0}}};
      assign ctx_window[(g*4+1)*ADDR_W+:ADDR_W] = {rd_limit_reg[g], {LINE_LSB{1'b0}}};
      assign ctx_window[(g*4+2)*ADDR_W+:ADDR_W] = {wr_base_reg[g], {LINE_LSB{1'b0}}};
      assign ctx_window[(g*4+3)*ADDR_W+:ADDR_W] = {wr_limit_reg[g], {LINE_LSB{1'b0}}};
    end
  endgenerate

  // PULSES
  // Taken in the cycle of the write, so a ring reset moves head and tail at the same edge.
  wire [CTXS-1:0] ctx_select;
  wire            abort_write;
  wire            clear_write;
  wire            ring_size_write;
  wire            cpl_size_write;

  assign ctx_select = {{(CTXS - 1) {1'b0}}, 1'b1} << block_ctx;
  assign abort_write = wr_hit && (block_offset == OFF_ABORT) && reg_wdata[0];
  assign clear_write = wr_hit && (block_offset == OFF_FAULT_CLEAR) && reg_wdata[0];
  assign ring_size_write = wr_hit && (block_offset == OFF_RING_SIZE) && config_ok[block_ctx] &&
      log_valid;
  assign cpl_size_write = wr_hit && (block_offset == OFF_CPL_SIZE) && config_ok[block_ctx] &&
      log_valid;

  assign abort_pulse = abort_write ? ctx_select : {CTXS{1'b0}};
  assign clear_pulse = clear_write ? ctx_select : {CTXS{1'b0}};
  assign ring_reset = ring_size_write ? ctx_select : {CTXS{1'b0}};
  assign cpl_reset = cpl_size_write ? ctx_select : {CTXS{1'b0}};

endmodule
