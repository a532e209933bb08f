// Port rules of the context manager: handshakes, ring requests, release and kill.
module lmf_ctx_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ring_req_valid,
    input logic         ring_req_ready,
    input logic         ring_req_write,
    input logic [  3:0] ring_req_ctx,
    input logic [  1:0] ring_req_kind,
    input logic [ 47:0] ring_req_addr,
    input logic [  4:0] ring_req_beats,
    input logic [511:0] ring_req_wdata,
    input logic         desc_valid,
    input logic         desc_ready,
    input logic [  3:0] desc_ctx,
    input logic [511:0] desc_data,
    input logic         prm_wr_valid,
    input logic [  4:0] prm_wr_beat,
    input logic         adm_req_valid,
    input logic         adm_req_ready,
    input logic [  3:0] adm_req_ctx,
    input logic [ 11:0] adm_req_pages,
    input logic         spm_init_done,
    input logic         jrel_valid,
    input logic         jrel_ready,
    input logic [  3:0] jrel_ctx,
    input logic         jrel_done,
    input logic         kill_valid,
    input logic         kill_ack,
    input logic         flt_valid,
    input logic [  7:0] flt_code
);

  localparam logic [1:0] KIND_RECORD = 2'd2;
  localparam logic [1:0] KIND_UNUSED = 2'd3;

  // HANDSHAKES
  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid && !ring_req_ready |=>
      ring_req_valid && $stable({ring_req_write, ring_req_ctx, ring_req_kind, ring_req_addr,
      ring_req_beats, ring_req_wdata}))
  else $error("ring request dropped or changed");
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready |=>
      desc_valid && $stable({desc_ctx, desc_data}))
  else $error("descriptor dropped or changed");
  a_adm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) adm_req_valid && !adm_req_ready |=>
      adm_req_valid && $stable({adm_req_ctx, adm_req_pages}))
  else $error("admission request dropped or changed");
  a_jrel_hold :
  assert property (@(posedge clk) disable iff (!rst_n) jrel_valid && !jrel_ready |=>
      jrel_valid && $stable(jrel_ctx))
  else $error("release request dropped or changed");

  // RING REQUESTS
  a_ring_shape :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid |->
      (ring_req_addr[5:0] == 6'd0) && (ring_req_beats != 5'd0) && (ring_req_beats <= 5'd16) &&
      ({1'b0, ring_req_addr[11:6]} + {2'b00, ring_req_beats} <= 7'd64) &&
      (ring_req_kind != KIND_UNUSED) && (ring_req_write == (ring_req_kind == KIND_RECORD)) &&
      (!ring_req_write || (ring_req_beats == 5'd1)))
  else $error("malformed ring request");

  // ADMISSION AND RELEASE
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(adm_req_valid) |-> spm_init_done)
  else $error("admission request before init done");

  // one release in flight, from its handshake to jrel_done
  logic release_open;
  always @(posedge clk) begin
    if (!rst_n) release_open <= 1'b0;
    else if (jrel_valid && jrel_ready) release_open <= 1'b1;
    else if (jrel_done) release_open <= 1'b0;
  end
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_open |-> !(jrel_valid && jrel_ready))
  else $error("second release in flight");

  // PARAMETERS, KILL AND FAULTS
  a_prm_beat :
  assert property (@(posedge clk) disable iff (!rst_n) prm_wr_valid |-> (prm_wr_beat <= 5'd16))
  else $error("parameter beat out of range");
  a_ack_in_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill_ack without kill_valid");
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n) flt_valid |-> (flt_code != 8'd0))
  else $error("fault report without a code");

endmodule
