// Error log with per-source intake queues merged in arrival order.
`include "lmf_defs.vh"
`include "lmf_rel_defs.vh"

module lmf_rel_log #(
    parameter STREAMS = `LMF_REL_STREAMS,
    parameter INTAKE_DEPTH = 4,
    parameter [STREAMS-1:0] WAITING = {STREAMS{1'b0}},  // producers that hold an entry until in_ready
    parameter [STREAMS-1:0] SINGLE = {STREAMS{1'b0}}    // producers of at most one entry, given one slot
) (
    input wire clk,
    input wire rst_n,

    input  wire [                  STREAMS-1:0] in_valid,
    output wire [                  STREAMS-1:0] in_ready,
    input  wire [ STREAMS*`LMF_REL_ENTRY_W-1:0] in_entry,
    input  wire [STREAMS*`LMF_REL_TICKET_W-1:0] in_ticket,  // low bits of the intake cycle
    input  wire [        `LMF_REL_TICKET_W-1:0] now_ticket,

    input  wire                        pop,
    input  wire                        overflow_clear,
    output wire                        head_valid,
    output wire [`LMF_REL_ENTRY_W-1:0] head_entry,
    output wire [ `LMF_REL_HELD_W-1:0] held,
    output wire                        overflow
);

  localparam ENTRY_W = `LMF_REL_ENTRY_W;
  localparam TICKET_W = `LMF_REL_TICKET_W;
  localparam SLOT_W = ENTRY_W + TICKET_W;
  localparam LOG_DEPTH = `LMF_REL_LOG_DEPTH;

  wire [         STREAMS-1:0] queue_valid;
  wire [  STREAMS*SLOT_W-1:0] queue_head;
  wire [STREAMS*TICKET_W-1:0] queue_age;
  wire [         STREAMS-1:0] pick;
  wire [         STREAMS-1:0] drop;
  reg                         picked_valid_reg;
  reg  [         ENTRY_W-1:0] picked_entry_reg;
  reg  [         ENTRY_W-1:0] picked_entry;
  wire                        log_ready;
  reg                         overflow_reg;

  // INTAKE
  genvar s;
  genvar t;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_stream
      localparam DEPTH = SINGLE[s] ? 1 : INTAKE_DEPTH;
      wire [STREAMS-1:0] beaten;  // another head goes first
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(DEPTH+1)-1:0] unused_count;  // occupancy is not needed, s_ready tells full
      /* verilator lint_on UNUSEDSIGNAL */

      lmf_fifo #(
          .WIDTH(SLOT_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(in_valid[s]),
          .s_ready(in_ready[s]),
          .s_data ({in_ticket[s*TICKET_W+:TICKET_W], in_entry[s*ENTRY_W+:ENTRY_W]}),
          .m_valid(queue_valid[s]),
          .m_ready(pick[s]),
          .m_data (queue_head[s*SLOT_W+:SLOT_W]),
          .count  (unused_count)
      );

      assign queue_age[s*TICKET_W+:TICKET_W] = now_ticket - queue_head[s*SLOT_W+ENTRY_W+:TICKET_W];
      assign drop[s] = in_valid[s] && !in_ready[s] && !WAITING[s];

      // OLDEST HEAD
      // Tickets wrap, so heads are compared by age. Every entry waits fewer than 2^TICKET_W
      // cycles because the intake holds far fewer entries than that and one leaves per cycle.
      for (t = 0; t < STREAMS; t = t + 1) begin : g_rival
        if (t == s) begin : g_self
          assign beaten[t] = 1'b0;
        end else if (t < s) begin : g_lower
          assign beaten[t] = queue_valid[t] &&
              (queue_age[t*TICKET_W+:TICKET_W] >= queue_age[s*TICKET_W+:TICKET_W]);
        end else begin : g_higher
          assign beaten[t] = queue_valid[t] &&
              (queue_age[t*TICKET_W+:TICKET_W] > queue_age[s*TICKET_W+:TICKET_W]);
        end
      end

      assign pick[s] = queue_valid[s] && !(|beaten);
    end
  endgenerate

  integer p;
  always @* begin
    picked_entry = {ENTRY_W{1'b0}};
    for (p = 0; p < STREAMS; p = p + 1) begin
      if (pick[p]) picked_entry = queue_head[p*SLOT_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_valid_reg <= 1'b0;
      picked_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      picked_valid_reg <= |pick;
      picked_entry_reg <= picked_entry;
    end
  end

  // LOG
  lmf_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(picked_valid_reg),
      .s_ready(log_ready),
      .s_data (picked_entry_reg),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_entry),
      .count  (held)
  );

  // OVERFLOW
  // A drop and a clear in one cycle leave the flag set.
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
    end else if ((picked_valid_reg && !log_ready) || (|drop)) begin
      overflow_reg <= 1'b1;
    end else if (overflow_clear) begin
      overflow_reg <= 1'b0;
    end
  end

  assign overflow = overflow_reg;

endmodule
