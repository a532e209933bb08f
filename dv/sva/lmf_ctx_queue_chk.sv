// Queue occupancy, halt and output buffer rules of the descriptor queues.
module lmf_ctx_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] halt,
    input logic [79:0] queue_count,
    input logic        fetch_pick,
    input logic [ 3:0] fetch_ctx,
    input logic [ 4:0] fetch_beats,
    input logic        disp_pick,
    input logic [ 3:0] disp_ctx,
    input logic        out_push,
    input logic        out_ready
);

  localparam int CTXS = 16;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        a_count :
        assert (queue_count[c*5+:5] <= 5'd16)
        else $error("context %0d holds %0d descriptors", c, queue_count[c*5+:5]);
      end
    end
  end

  a_fetch_halt :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pick |-> !halt[fetch_ctx])
  else $error("fetch picked for a halted context");
  a_fetch_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_pick |-> (fetch_beats != 5'd0) && (fetch_beats <= 5'd16))
  else $error("fetch of %0d beats", fetch_beats);
  a_disp_halt :
  assert property (@(posedge clk) disable iff (!rst_n) disp_pick |-> !halt[disp_ctx])
  else $error("dispatch for a halted context");
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("output buffer overflow");

endmodule
