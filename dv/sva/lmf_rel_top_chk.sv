// Port rules of the reliability unit: kill handshake, owner lookups, register bus and reset.
module lmf_rel_top_chk #(
    parameter UNITS = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic             reg_wr_valid,
    input logic             reg_rd_valid,
    input logic [     15:0] reg_addr,
    input logic [     31:0] reg_wdata,
    input logic [     31:0] reg_rdata,
    input logic             rel_fatal,
    input logic             own_req_valid,
    input logic             own_rsp_valid,
    input logic             kill_valid,
    input logic [      3:0] kill_ctx,
    input logic [      7:0] kill_code,
    input logic [UNITS-1:0] kill_ack_units,
    input logic             kill_done
);

  localparam int CTXS = 16;
  localparam int OPEN_MAX = 3;

  // KILL HANDSHAKE
  a_kill_hold :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |=> !kill_valid || ($stable(
      kill_ctx
  ) && $stable(
      kill_code
  )))
  else $error("kill_ctx or kill_code changed during a kill");

  a_kill_code :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> (kill_code != 8'h00))
  else $error("kill without a fault code");

  a_release_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid ##1 !kill_valid |-> kill_done)
  else $error("kill_valid dropped without kill_done");

  a_done_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_done |-> !kill_valid && $past(
      kill_valid
  ))
  else $error("kill_done outside the cycle after a kill");

  a_done_needs_acks :
  assert property (@(posedge clk) disable iff (!rst_n) kill_done |-> $past(
      kill_valid && (&kill_ack_units), 2
  ))
  else $error("kill_done without every acknowledge two cycles before");

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && (&kill_ack_units) |->
      ##[1:2] kill_done)
  else $error("kill_done late after every acknowledge");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kill_done |=> !kill_done)
  else $error("kill_done longer than one cycle");

  // ONE KILL PER FAULT CLEAR
  // A context is killed again only after a FAULT_CLEAR write that follows its kill_done.
  logic [CTXS-1:0] killed;
  logic [CTXS-1:0] done_seen;
  logic            clear_write;
  logic            kill_valid_d;

  assign clear_write = reg_wr_valid && (reg_addr[15:12] == 4'h1) && (reg_addr[7:2] == 6'h15) &&
      reg_wdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed       <= '0;
      done_seen    <= '0;
      kill_valid_d <= 1'b0;
    end else begin
      kill_valid_d <= kill_valid;
      if (kill_valid && !kill_valid_d) killed[kill_ctx] <= 1'b1;
      if (kill_done) done_seen[kill_ctx] <= 1'b1;
      if (clear_write && (done_seen[reg_addr[11:8]] || kill_done && (kill_ctx == reg_addr[11:8]))) begin
        killed[reg_addr[11:8]]    <= 1'b0;
        done_seen[reg_addr[11:8]] <= 1'b0;
      end
    end
  end

  a_kill_once :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && !kill_valid_d |->
      !killed[kill_ctx])
  else $error("context %0d killed twice without a fault clear", kill_ctx);

  // OWNER LOOKUPS
  int open_lookups;
  always_ff @(posedge clk) begin
    if (!rst_n) open_lookups <= 0;
    else open_lookups <= open_lookups + (own_req_valid ? 1 : 0) - (own_rsp_valid ? 1 : 0);
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp_valid |-> (open_lookups > 0))
  else $error("owner response without a lookup");

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_lookups <= OPEN_MAX)
  else $error("more owner lookups open than the memory manager latency allows");

  // REGISTER BUS
  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      reg_rd_valid
  ) |-> (reg_rdata == 32'd0))
  else $error("read data without a read");

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) rel_fatal |=> rel_fatal)
  else $error("rel_fatal fell without a reset");

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !kill_valid && !kill_done && !own_req_valid &&
      (reg_rdata == 32'd0) && !rel_fatal)
  else $error("output active during reset");

endmodule
