// Landing queue of the store path, for scratchpad rows that cannot be held off.
`include "lmf_defs.vh"

module lmf_dma_land #(
    parameter LANES = 256,
    parameter ROWS = 2,
    parameter COUNT_W = $clog2(ROWS + 1)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // landing rows, never refused
    input  wire                         s_valid,
    input  wire [LANES*`LMF_LANE_W-1:0] s_data,
    // staging row
    input  wire                         stage_free,  // staging row is empty in the next cycle
    output wire                         m_valid,
    input  wire                         m_ready,
    output wire [LANES*`LMF_LANE_W-1:0] m_data,
    output wire [          COUNT_W-1:0] count
);

  localparam ROW_W = LANES * `LMF_LANE_W;
  localparam FLOP_MAX_BITS = 4096;

  generate
    if (ROWS * ROW_W <= FLOP_MAX_BITS) begin : g_flops

      wire unused_ready;

      // A landed row reaches the staging row on the next cycle.
      lmf_fifo #(
          .WIDTH        (ROW_W),
          .DEPTH        (ROWS),
          .FLOP_MAX_BITS(ROWS * ROW_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(unused_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_flops = ^{stage_free, unused_ready};
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_ram

      localparam ENTRY_LANE_W = `LMF_LANE_W + 1;
      localparam ENTRY_W = LANES * ENTRY_LANE_W;
      localparam MACRO_W = 256;
      localparam MACRO_ADDR_W = 6;
      localparam MACROS = (ENTRY_W + MACRO_W - 1) / MACRO_W;
      localparam COPY_MACROS = 8;  // macros driven by one copy of the queue control
      localparam COPIES = (MACROS + COPY_MACROS - 1) / COPY_MACROS;
      localparam POINTER_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer LAST_INDEX = ROWS - 1;
      localparam [POINTER_W-1:0] LAST_ENTRY = LAST_INDEX[POINTER_W-1:0];
      localparam [POINTER_W-1:0] POINTER_ONE = 1;
      localparam [COUNT_W-1:0] COUNT_ONE = 1;

      wire [MACROS*MACRO_W-1:0] read_tiles;
      wire [       ENTRY_W-1:0] write_entry;
      wire [       ENTRY_W-1:0] read_entry;
      wire [        COPIES-1:0] copy_head_valid;
      wire [COPIES*COUNT_W-1:0] copy_count;

      // POISON COPIES
      // Data and residue bits are covered by the residue check at the row buffer encoder. The poison
      // bit is stored twice and read as the OR of both copies, so that an upset in the RAM can make a
      // good word poisoned but never a poisoned word good.
      genvar lane;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [ `LMF_LANE_W-1:0] landed;
        wire [ENTRY_LANE_W-1:0] stored;

        assign landed = s_data[lane*`LMF_LANE_W+:`LMF_LANE_W];
        assign write_entry[lane*ENTRY_LANE_W+:ENTRY_LANE_W] = {landed[`LMF_LANE_W-1], landed};
        assign stored = read_entry[lane*ENTRY_LANE_W+:ENTRY_LANE_W];
        assign m_data[lane*`LMF_LANE_W+:`LMF_LANE_W] = {
          stored[ENTRY_LANE_W-1] | stored[`LMF_LANE_W-1], stored[`LMF_LANE_W-2:0]
        };
      end

      assign read_entry = read_tiles[ENTRY_W-1:0];

      // CONTROL COPIES
      // Every group of eight macros has its own copy of the pointers and counts, so that no enable
      // or address net drives more than eight macro pins. Synthesis does not merge the copies,
      // because each register feeds back on itself. The macros are placed here rather than behind
      // lmf_ram_sp, which would tile the row into 376 narrow macros under one enable.
      genvar copy;
      genvar slot;
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        reg  [   POINTER_W-1:0] write_pointer_reg;
        reg  [   POINTER_W-1:0] read_pointer_reg;
        reg  [     COUNT_W-1:0] stored_reg;  // rows in the RAM and not yet read
        reg                     head_valid_reg;
        reg  [MACRO_ADDR_W-1:0] address;
        wire                    read;

        // PORT SCHEDULE
        // The RAM has one port and a landing row always takes it. A stored row is read only when
        // the staging row will be empty in the next cycle, because the macro output is lost at the
        // next write, so the head is taken in the cycle it appears.
        assign read = (stored_reg != {COUNT_W{1'b0}}) && !s_valid && !head_valid_reg && stage_free;

        always @* begin
          address = {MACRO_ADDR_W{1'b0}};
          address[POINTER_W-1:0] = s_valid ? write_pointer_reg : read_pointer_reg;
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            write_pointer_reg <= {POINTER_W{1'b0}};
            read_pointer_reg  <= {POINTER_W{1'b0}};
            stored_reg        <= {COUNT_W{1'b0}};
            head_valid_reg    <= 1'b0;
          end else begin
            if (s_valid) begin
              write_pointer_reg <= (write_pointer_reg == LAST_ENTRY) ? {POINTER_W{1'b0}}
                                                                     : write_pointer_reg + POINTER_ONE;
            end
            if (read) begin
              read_pointer_reg <= (read_pointer_reg == LAST_ENTRY) ? {POINTER_W{1'b0}}
                                                                   : read_pointer_reg + POINTER_ONE;
            end
            if (s_valid && !read) stored_reg <= stored_reg + COUNT_ONE;
            else if (read && !s_valid) stored_reg <= stored_reg - COUNT_ONE;
            head_valid_reg <= read;
          end
        end

        assign copy_head_valid[copy] = head_valid_reg;
        assign copy_count[copy*COUNT_W+:COUNT_W] = stored_reg
            + {{(COUNT_W - 1) {1'b0}}, head_valid_reg};

        // MACROS
        for (slot = 0; slot < COPY_MACROS; slot = slot + 1) begin : g_slot
          if (copy * COPY_MACROS + slot < MACROS) begin : g_macro
            localparam integer INDEX = copy * COPY_MACROS + slot;

            wire [MACRO_W-1:0] tile;

            // Padding columns of the last macro are written as zero and never read.
            if ((INDEX + 1) * MACRO_W <= ENTRY_W) begin : g_full
              assign tile = write_entry[INDEX*MACRO_W+:MACRO_W];
            end else begin : g_padded
              assign tile = {
                {((INDEX + 1) * MACRO_W - ENTRY_W) {1'b0}}, write_entry[ENTRY_W-1:INDEX*MACRO_W]
              };
            end

            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (s_valid || read),
                .we_in  (!read),
                .addr_in(address),
                .wd_in  (tile),
                .rd_out (read_tiles[INDEX*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      assign m_valid = copy_head_valid[0];
      assign count   = copy_count[COUNT_W-1:0];

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ram = ^{m_ready, copy_head_valid, copy_count, read_tiles};
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

endmodule
