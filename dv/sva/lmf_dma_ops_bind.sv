bind lmf_dma_ops lmf_dma_ops_chk #(
    .DONE_SOURCES(DONE_SOURCES)
) u_lmf_dma_ops_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid_reg),
    .accept(accept),
    .new_free(!valid_reg[new_op]),
    .chunk_start(chunk_start),
    .chunk_start_live(valid_reg[chunk_start_op]),
    .done_valid(done_valid),
    .done_op(done_op),
    .issued_valid(issued_valid),
    .issued_live(valid_reg[issued_op]),
    .cpl_valid(cpl_valid),
    .kill_valid(kill_valid),
    .kill_ack(kill_ack),
    .ctx_held        (|(valid_reg & ~reported_reg & {ctx_reg[3] == kill_ctx, ctx_reg[2] == kill_ctx,
                                                      ctx_reg[1] == kill_ctx, ctx_reg[0] == kill_ctx})),
    .finish_any(finish_any),
    .finish_drained((issued_reg[finish_op] && (count_reg[finish_op] == '0)) ||
                    (killed_reg[finish_op] && (issued_reg[finish_op] || !started_reg[finish_op]) &&
                     (count_reg[finish_op] == bus_reg[finish_op]))),
    .finish_killed(killed_reg[finish_op]),
    .finish_status(finish_status),
    .release_entry(release_entry),
    .release_drained({issued_reg[3] && ((count_reg[3] == '0 && (reported_reg[3] || finish_op == 2'd3)) ||
                                        (killed_reg[3] && reported_reg[3])),
                      issued_reg[2] && ((count_reg[2] == '0 && (reported_reg[2] || finish_op == 2'd2)) ||
                                        (killed_reg[2] && reported_reg[2])),
                      issued_reg[1] && ((count_reg[1] == '0 && (reported_reg[1] || finish_op == 2'd1)) ||
                                        (killed_reg[1] && reported_reg[1])),
                      issued_reg[0] && ((count_reg[0] == '0 && (reported_reg[0] || finish_op == 2'd0)) ||
                                        (killed_reg[0] && reported_reg[0]))}),
    .bus_within({!valid_reg[3] || bus_reg[3] <= count_reg[3], !valid_reg[2] || bus_reg[2] <= count_reg[2],
                 !valid_reg[1] || bus_reg[1] <= count_reg[1], !valid_reg[0] || bus_reg[0] <= count_reg[0]})
);
