bind lmf_mau_stream lmf_mau_stream_chk #(
    .WRITE(WRITE),
    .CREDITS(CREDITS),
    .CREDIT_W(CREDIT_W)
) u_lmf_mau_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active_reg),
    .raise       (raise),
    .raise_allow (raise_allow),
    .req_valid   (req_valid_reg),
    .req_ready   (req_ready),
    .outstanding (outstanding_reg),
    .xlt_grant   (xlt_grant),
    .xlt_want    (xlt_want),
    .xlt_answer  (xlt_answer),
    .answer_state(state_reg[answer_ptr_reg]),
    .row         (row_reg),
    .last_row    (last_row),
    .issued      (issued_reg)
);

bind lmf_mau_rowq lmf_mau_rowq_chk #(
    .COUNT_W(COUNT_W)
) u_lmf_mau_rowq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .store      (store),
    .store_ready(store_ready),
    .take       (take),
    .head_valid (head_valid),
    .count      (count),
    .count_slot0(slot_count[0+:COUNT_W]),
    .count_slot1(slot_count[COUNT_W+:COUNT_W])
);

bind lmf_mau_slots lmf_mau_slots_chk u_lmf_mau_slots_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .accept    (accept),
    .valid     (valid_reg),
    .iss_ready (iss_ready),
    .done_valid(done_valid),
    .done_slot (done_slot),
    .busy      (busy),
    .ready     (ready_reg)
);

bind lmf_mau_results lmf_mau_results_chk u_lmf_mau_results_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .store_ready (store_ready),
    .writer_holds(writer_holds),
    .head_valid  (head_valid),
    .head_slot   (head_slot),
    .writer_slot  (writer_slot)
);
