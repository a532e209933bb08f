// A watchdog restarts only after its expiry has reached the log intake.
module lmf_rel_wdog_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] job_active,
    input logic [15:0] log_pend_reg,
    input logic [15:0] expired
);

  logic [15:0] active_d1;
  logic [15:0] active_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_d1 <= '0;
      active_d2 <= '0;
    end else begin
      active_d1 <= job_active;
      active_d2 <= active_d1;
    end
  end

  // the counter restarts when job_active was high one cycle back and low two back
  a_no_restart_while_logging :
  assert property (@(posedge clk) disable iff (!rst_n) (log_pend_reg & active_d1 & ~active_d2) == '0)
  else $error("watchdog restarted before its expiry time was logged");

  a_expiry_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (expired & $past(expired)) == '0)
  else $error("watchdog expiry longer than one cycle");

endmodule
