module lmf_dma_ops_chk #(
    parameter DONE_SOURCES = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               3:0] valid,
    input logic                      accept,
    input logic                      new_free,
    input logic                      chunk_start,
    input logic                      chunk_start_live,
    input logic [  DONE_SOURCES-1:0] done_valid,
    input logic [DONE_SOURCES*2-1:0] done_op,
    input logic                      issued_valid,
    input logic                      issued_live,
    input logic                      cpl_valid,
    input logic                      kill_valid,
    input logic                      kill_ack,
    input logic                      ctx_held,
    input logic                      finish_any,
    input logic                      finish_drained,
    input logic                      finish_killed,
    input logic [               2:0] finish_status,
    input logic [               3:0] release_entry,
    input logic [               3:0] release_drained,
    input logic [               3:0] bus_within
);

  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> new_free)
  else $error("operation accepted into a busy entry");
  a_chunk_live :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_start |-> chunk_start_live)
  else $error("chunk started for a free entry");
  a_issued_live :
  assert property (@(posedge clk) disable iff (!rst_n) issued_valid |-> issued_live)
  else $error("issue end for a free entry");
  a_kill_ack :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid && !ctx_held)
  else $error("kill acknowledged while an operation of the context has not completed");
  a_bus_within :
  assert property (@(posedge clk) disable iff (!rst_n) &bus_within)
  else $error("more chunks on the bus than open");
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n) (release_entry & ~release_drained) == 4'b0000)
  else $error("entry freed before its completion, or with chunks open off the bus");

  genvar source;
  generate
    for (source = 0; source < DONE_SOURCES; source++) begin : g_source
      a_done_live :
      assert property (@(posedge clk) disable iff (!rst_n) done_valid[source] |->
          valid[done_op[source*2+:2]])
      else $error("chunk done for a free entry");
    end
  endgenerate

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) valid == 4'b1111);
  c_two_completions :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid ##1 cpl_valid);

  // DRAIN
  // An operation completes only after it is planned and every chunk it started has finished, or,
  // once killed, when only its bursts on the bus are left, and one of a killed context completes
  // as aborted.
  a_finish_drained :
  assert property (@(posedge clk) disable iff (!rst_n) finish_any |-> finish_drained)
  else $error("operation completed with chunks still open");
  a_killed_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) finish_any && finish_killed |-> finish_status == 3'd4)
  else $error("operation of a killed context completed other than aborted");

endmodule
