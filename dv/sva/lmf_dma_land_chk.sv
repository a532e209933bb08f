// Occupancy and head checks for the store landing queue.
module lmf_dma_land_chk #(
    parameter ROWS = 2,
    parameter IN_RAM = 0,
    parameter COUNT_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_valid,
    input wire               stage_free,
    input wire               m_valid,
    input wire               m_ready,
    input wire [COUNT_W-1:0] count
);

  // OCCUPANCY
  // Scratchpad read data cannot be held off, so a row never lands on a full queue.
  a_land_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> (count < ROWS));

  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= ROWS);

  // HEAD
  // The macro output is lost at the next write, so a head read from the RAM is taken at once.
  a_head_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (IN_RAM != 0) && m_valid |-> m_ready);

  a_head_on_free_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    (IN_RAM != 0) && stage_free |=> !m_valid || m_ready);

endmodule
