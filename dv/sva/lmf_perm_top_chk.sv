// Port rules of the permutation unit: handshakes, reset, completions and kill.
module lmf_perm_top_chk #(
    parameter LANES = 256
) (
    input wire                clk,
    input wire                rst_n,
    input wire                iss_valid,
    input wire                iss_ready,
    input wire [         4:0] iss_tag,
    input wire                cpl_valid,
    input wire [         4:0] cpl_tag,
    input wire [         2:0] cpl_status,
    input wire                xlt_req_valid,
    input wire                xlt_req_ready,
    input wire [        22:0] xlt_req_fields,
    input wire                xlt_rsp_valid,
    input wire                spm_rd_req_valid,
    input wire                spm_rd_req_ready,
    input wire                spm_rd_req_write,
    input wire [        12:0] spm_rd_req_addr,
    input wire                spm_rd_rsp_valid,
    input wire                spm_wr_req_valid,
    input wire                spm_wr_req_ready,
    input wire                spm_wr_req_write,
    input wire [        12:0] spm_wr_req_addr,
    input wire [   LANES-1:0] spm_wr_req_wen,
    input wire [LANES*40-1:0] spm_wr_req_wdata,
    input wire [LANES*11-1:0] perm_wr_lane_page,
    input wire                spm_wr_err,
    input wire                kill_valid,
    input wire                kill_ack,
    input wire                op_coef
);

  localparam RD_LAT = 3;
  localparam WR_LAT = 2;

  reg                running;
  reg                in_unit;
  reg     [     4:0] held_tag;
  reg     [RD_LAT:1] rd_line;
  reg     [WR_LAT:1] wr_line;
  integer            xlt_open;
  reg                dropped;

  always @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      in_unit  <= 1'b0;
      rd_line  <= '0;
      wr_line  <= '0;
      xlt_open <= 0;
      dropped  <= 1'b0;
    end else begin
      running <= 1'b1;
      if (iss_valid && iss_ready) begin
        in_unit  <= 1'b1;
        held_tag <= iss_tag;
      end else if (cpl_valid) begin
        in_unit <= 1'b0;
      end
      rd_line  <= {rd_line[RD_LAT-1:1], spm_rd_req_valid && spm_rd_req_ready};
      wr_line  <= {wr_line[WR_LAT-1:1], spm_wr_req_valid && spm_wr_req_ready};
      xlt_open <= xlt_open + ((xlt_req_valid && xlt_req_ready) ? 1 : 0) - (xlt_rsp_valid ? 1 : 0);
      if (cpl_valid) dropped <= 1'b0;
      else if (spm_wr_req_valid && spm_wr_req_ready && !(&spm_wr_req_wen)) dropped <= 1'b1;
    end
  end

  // HANDSHAKES
  a_xlt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlt_req_valid && !xlt_req_ready |=> xlt_req_valid && $stable(
      xlt_req_fields
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_rd_req_valid && !spm_rd_req_ready |=> spm_rd_req_valid && $stable(
      spm_rd_req_addr
  ));

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_wr_req_valid && !spm_wr_req_ready |=> spm_wr_req_valid && $stable(
      spm_wr_req_addr
  ) && $stable(
      perm_wr_lane_page
  ) && $stable(
      spm_wr_req_wdata
  ));

  a_port_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !spm_rd_req_write && spm_wr_req_write);

  // A lane is left unwritten only after a bad AUTO_COEF tag, and the operation then fails.
  a_drop_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_wr_req_valid && !(&spm_wr_req_wen) |-> op_coef);

  a_drop_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && dropped |-> cpl_status != 3'd0);

  // NOTHING LEAVES IN RESET OR IN THE FIRST CYCLE AFTER IT
  a_quiet_in_reset :
  assert property (@(posedge clk) !running |-> !iss_ready && !cpl_valid && !xlt_req_valid
      && !spm_rd_req_valid && !spm_wr_req_valid);

  // RESPONSES ARRIVE ONLY WHERE REQUESTS WERE TAKEN
  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) spm_rd_rsp_valid == rd_line[RD_LAT]);

  a_wr_err_window :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_err |-> wr_line[WR_LAT]);

  a_xlt_answered :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_rsp_valid |-> xlt_open > 0);

  // OPERATIONS AND COMPLETIONS
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) in_unit && !cpl_valid |-> !iss_ready);

  a_completion_of_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> in_unit && cpl_tag == held_tag);

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_status <= 3'd2 || cpl_status == 3'd4);

  a_no_traffic_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_unit |-> !xlt_req_valid && !spm_rd_req_valid && !spm_wr_req_valid);

  a_drained_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> xlt_open == 0 && rd_line == '0 && wr_line == '0 && !spm_rd_req_valid
      && !spm_wr_req_valid);

  // KILL
  a_ack_only_in_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> $past(kill_valid));

  c_kill_of_running :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid && in_unit && cpl_valid
      && cpl_status == 3'd4);

endmodule
