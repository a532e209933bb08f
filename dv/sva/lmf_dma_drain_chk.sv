module lmf_dma_drain_chk #(
    parameter ROW_W = 1280
) (
    input logic             clk,
    input logic             rst_n,
    input logic             spm_wr_req_valid,
    input logic             spm_wr_req_ready,
    input logic [     12:0] spm_wr_req_addr,
    input logic [ROW_W-1:0] spm_wr_req_wdata,
    input logic             head_full,
    input logic             rd_valid,
    input logic             rd_grant,
    input logic             in_valid,
    input logic             in_ready
);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_req_valid && !spm_wr_req_ready |=>
      spm_wr_req_valid && $stable(
      spm_wr_req_addr
  ) && $stable(
      spm_wr_req_wdata
  ))
  else $error("row write dropped or changed before it was taken");
  a_wr_full :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_req_valid |-> head_full)
  else $error("row written before all its beats were decoded");
  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_valid)
  else $error("buffer read granted without a request");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) spm_wr_req_valid && spm_wr_req_ready ##1
      spm_wr_req_valid && spm_wr_req_ready);
  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready);

endmodule
