bind lmf_cmd_select lmf_cmd_select_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .COUNT_W   (COUNT_W)
) u_lmf_cmd_select_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .grant           (grant),
    .in_pipe         (in_pipe),
    .in_fifo         (in_fifo),
    .stale           (stale),
    .holding         (holding),
    .flight_count_reg(flight_count_reg),
    .kill_valid      (kill_valid),
    .kill_ctx        (kill_ctx),
    .accept          (accept),
    .desc_ctx        (desc_ctx)
);
