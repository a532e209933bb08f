// Reference counts behind the control pipeline.
module lmf_mmu_ref_chk #(
    parameter REF_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s2_valid,
    input logic [      1:0] s2_kind,
    input logic             ref_bad,
    input logic [REF_W-1:0] ref_old
);

  localparam [1:0] OP_INC = 2'd0;
  localparam [1:0] OP_DEC1 = 2'd1;
  localparam [1:0] OP_DEC2 = 2'd2;

  // COUNTS
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !ref_bad && (s2_kind == OP_DEC1) |-> (ref_old >= 1))
  else $error("reference dropped from a released version");
  a_no_underflow2 :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !ref_bad && (s2_kind == OP_DEC2) |-> (ref_old >= 2))
  else $error("two references dropped from a version holding fewer");
  a_bind_live :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !ref_bad && (s2_kind == OP_INC) |->
                   ((ref_old >= 1) && (ref_old < 200)))
  else $error("source bound to a released version, or count overflow");

endmodule
