// Write buffer: allocation within room, results only into open entries, drain in order.
module lmf_ntt_wbuf_chk #(
    parameter LANES = 256
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 5:0] used_reg,
    input wire [31:0] ready_reg,
    input wire [31:0] done_mask,
    input wire [31:0] alloc_mask,
    input wire        pop,
    input wire        spm_wr_err,
    input wire [ 1:0] check_valid_reg
);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg <= 6'd32);

  a_results_into_open_entries :
  assert property (@(posedge clk) disable iff (!rst_n) (done_mask & ready_reg) == 32'd0);

  a_allocate_closed_entries :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & ready_reg) == 32'd0);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> used_reg != 6'd0);

  a_write_error_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_err |-> check_valid_reg[1]);

endmodule
