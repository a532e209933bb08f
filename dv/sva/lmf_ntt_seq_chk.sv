// Read issuer invariants: chunk spacing, gather rows and the operation's row walk.
module lmf_ntt_seq_chk #(
    parameter LANES = 256
) (
    input wire        clk,
    input wire        rst_n,
    input wire        delayed_valid,
    input wire        ec_valid_reg,
    input wire        ec_last,
    input wire        load,
    input wire [ 1:0] row_reg,
    input wire [15:0] gather_busy_reg,
    input wire [15:0] start_rows,
    input wire [15:0] freed_rows,
    input wire        rf_pop,
    input wire        rf_valid,
    input wire        wb_alloc_valid,
    input wire        wb_ok,
    input wire        xlt_failed,
    input wire [ 8:0] xlt_open_reg
);

  // The spacing rules must keep one group's chunks from running into the next group's.
  a_chunks_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) delayed_valid |-> !ec_valid_reg || ec_last);

  a_gather_rows_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && row_reg == 2'd0 |-> (gather_busy_reg & start_rows) == 16'd0);

  a_gather_rows_busy_when_freed :
  assert property (@(posedge clk) disable iff (!rst_n) (freed_rows & ~gather_busy_reg) == 16'd0);

  a_row_factor_present :
  assert property (@(posedge clk) disable iff (!rst_n) rf_pop |-> rf_valid);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc_valid |-> wb_ok);

  // After a failed translation answer the operation starts no further group.
  a_no_group_after_xlt_error :
  assert property (@(posedge clk) disable iff (!rst_n) load && row_reg == 2'd0 |-> !xlt_failed);

  a_translations_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_open_reg <= 9'd16);

endmodule
