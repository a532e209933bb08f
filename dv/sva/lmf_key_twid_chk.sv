module lmf_key_twid_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tw_req_valid,
    input logic       tw_req_ready,
    input logic       tw_rsp_valid,
    input logic       tw_release_valid,
    input logic       tw_release_slot,
    input logic [2:0] binds0,
    input logic [2:0] binds1,
    input logic [1:0] attach,
    input logic       req_held,
    input logic       decide,
    input logic [1:0] write,
    input logic [1:0] read,
    input logic [1:0] state0,
    input logic [1:0] state1,
    input logic [1:0] live
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_FILL = 2'd1;
  localparam logic [1:0] ST_READY = 2'd3;

  int open;

  always @(posedge clk) begin
    if (!rst_n) open = 0;
    else open = open + int'(tw_req_valid && tw_req_ready) - int'(tw_rsp_valid);
  end

  a_rsp_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) open >= 0 && open <= 1)
  else $error("twiddle response without an open request");
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tw_release_valid |->
      ((tw_release_slot ? binds1 : binds0) != 3'd0) || attach[tw_release_slot])
  else $error("release of a slot with no binding");
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) binds0 < 3'd7 && binds1 < 3'd7)
  else $error("binding count overflow");
  a_fill_or_read :
  assert property (@(posedge clk) disable iff (!rst_n) (write & read) == 2'b00)
  else $error("a slot read while it fills");
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read[0] |-> state0 == ST_READY) and (read[1] |-> state1 == ST_READY))
  else $error("a slot read before its fill completed");
  a_live_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live[0] |-> state0 == ST_FILL || state0 == ST_READY) and
      (live[1] |-> state1 == ST_FILL || state1 == ST_READY))
  else $error("live tag on a slot with no table");
  a_free_unbound :
  assert property (@(posedge clk) disable iff (!rst_n) (state0 != ST_FREE |-> binds0 != 3'd0) and
      (state1 != ST_FREE |-> binds1 != 3'd0))
  else $error("filling or ready slot with no binding");
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_held && !decide |->
      binds0 != 3'd0 && binds1 != 3'd0)
  else $error("twiddle request waits beside a slot with no binding");

  c_shared :
  cover property (@(posedge clk) disable iff (!rst_n) binds0 >= 3'd2);

endmodule
