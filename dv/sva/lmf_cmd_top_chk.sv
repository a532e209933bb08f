// Port rules of the command expander: dispatch, credit, faults, kill and reset.
module lmf_cmd_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         desc_ready,
    input logic [ 15:0] cmd_ctx_idle,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [355:0] disp_uop,
    input logic [ 15:0] sb_ctx_credit,
    input logic         kill_valid,
    input logic [  3:0] kill_ctx,
    input logic         kill_ack,
    input logic         cmd_fault_valid,
    input logic [  3:0] cmd_fault_ctx,
    input logic [  7:0] cmd_fault_code,
    input logic         end_push,
    input logic         push_ready
);

  localparam logic [7:0] FAULT_OPCODE = 8'h06;
  localparam logic [7:0] FAULT_HANDLE = 8'h07;
  localparam logic [7:0] FAULT_PARAM = 8'h08;
  localparam logic [7:0] FAULT_ADDR = 8'h0A;
  localparam logic [7:0] FAULT_CTRL_ECC = 8'h0C;

  logic [3:0] disp_ctx;
  assign disp_ctx = disp_uop[3:0];

  // DISPATCH
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=>
      disp_valid && $stable(
      disp_uop
  ))
  else $error("dispatch dropped or changed");

  // A micro-operation is offered only for a context with window credit, and keeps it until taken,
  // because nothing but its own dispatch adds to the context's window.
  a_disp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> sb_ctx_credit[disp_ctx])
  else $error("micro-operation offered without window credit");

  a_disp_busy :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !cmd_ctx_idle[disp_ctx])
  else $error("context reads idle with a micro-operation waiting");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> push_ready)
  else $error("push into a full output buffer");

  // FAULTS AND KILL
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fault_valid |->
      cmd_fault_code inside {FAULT_OPCODE, FAULT_HANDLE, FAULT_PARAM, FAULT_ADDR, FAULT_CTRL_ECC})
  else $error("fault code %h", cmd_fault_code);

  a_ack_with_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill acknowledge without a kill");

  a_ack_idle :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> cmd_ctx_idle[kill_ctx])
  else $error("kill acknowledged with work of the context held");

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack && kill_valid && $stable(
      kill_ctx
  ) |=> !kill_valid || (kill_ctx != $past(
      kill_ctx
  )) || kill_ack)
  else $error("kill acknowledge withdrawn");

  a_no_fault_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |=>
      !(cmd_fault_valid && cmd_fault_ctx == $past(
      kill_ctx
  )))
  else $error("fault reported for a context already acknowledged");

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !desc_ready && !disp_valid && !kill_ack && !cmd_fault_valid)
  else $error("output active in reset");

endmodule
