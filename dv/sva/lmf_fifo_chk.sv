// Occupancy and handshake checks for lmf_fifo.
module lmf_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire                   s_ready,
    input wire [      WIDTH-1:0] s_data,
    input wire                   m_valid,
    input wire                   m_ready,
    input wire [      WIDTH-1:0] m_data,
    input wire [COUNT_WIDTH-1:0] count
);

  wire         push = s_valid && s_ready;
  wire         pop = m_valid && m_ready;
  integer      expected_count;
  reg          running;  // out of reset for at least one edge
  reg          was_full;  // full since it was last empty

  // A testbench that flips a stored bit of this FIFO increments upsets in the same time step, and
  // the held-data check skips the one edge that samples the flipped entry.
  int unsigned upsets;  // raised by testbench upsets
  int unsigned upsets_seen;
  wire         upset_edge = upsets != upsets_seen;

  always @(posedge clk) upsets_seen <= upsets;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= 0;
      running        <= 1'b0;
      was_full       <= 1'b0;
    end else begin
      expected_count <= expected_count + (push ? 1 : 0) - (pop ? 1 : 0);
      running        <= 1'b1;
      if (count == DEPTH) begin
        was_full <= 1'b1;
      end else if (count == 0) begin
        was_full <= 1'b0;
      end
    end
  end

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (count != 0));

  a_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) (count == expected_count) && (count <= DEPTH));

  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (s_ready == (count != DEPTH)));

  a_valid_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) (count != 0) && !m_valid |=> m_valid);

  // HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> upset_edge || $stable(
      m_data
  ));

  // RESET
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid && (count == 0));

  // COVER
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);

  c_drained_from_full :
  cover property (@(posedge clk) disable iff (!rst_n) was_full && (count == 0));

endmodule
