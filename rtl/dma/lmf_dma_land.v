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
      localparam GROUP_LANES = (LANES > 128) ? 128 : LANES;
      localparam GROUPS = LANES / GROUP_LANES;
      localparam GROUP_W = GROUP_LANES * ENTRY_LANE_W;
      localparam POINTER_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer LAST_INDEX = ROWS - 1;
      localparam [POINTER_W-1:0] LAST_ENTRY = LAST_INDEX[POINTER_W-1:0];
      localparam [POINTER_W-1:0] POINTER_ONE = 1;
      localparam [COUNT_W-1:0] COUNT_ONE = 1;

      reg  [POINTER_W-1:0] write_pointer_reg;
      reg  [POINTER_W-1:0] read_pointer_reg;
      reg  [  COUNT_W-1:0] stored_reg;  // rows in the RAM and not yet read
      reg                  head_valid_reg;
      wire                 read;
      wire [  ENTRY_W-1:0] write_entry;
      wire [  ENTRY_W-1:0] read_entry;

      // PORT SCHEDULE
      // The RAM has one port and a landing row always takes it. A stored row is read only when the
      // staging row will be empty in the next cycle, because the macro output is lost at the next
      // write, so the head is taken in the cycle it appears.
      assign read = (stored_reg != {COUNT_W{1'b0}}) && !s_valid && !head_valid_reg && stage_free;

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

      // RAM GROUPS
      // The row is split into groups of at most 128 lanes to keep each RAM below the replication
      // limit of Verilator lint.
      genvar group;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        lmf_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(GROUP_W)
        ) u_ram (
            .clk  (clk),
            .en   (s_valid || read),
            .we   (s_valid),
            .addr (s_valid ? write_pointer_reg : read_pointer_reg),
            .wdata(write_entry[group*GROUP_W+:GROUP_W]),
            .rdata(read_entry[group*GROUP_W+:GROUP_W])
        );
      end

      assign m_valid = head_valid_reg;
      assign count   = stored_reg + {{(COUNT_W - 1) {1'b0}}, head_valid_reg};

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ram = m_ready;
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

endmodule
