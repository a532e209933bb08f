// Credits, block table and request rules of one MAU stream.
module lmf_mau_stream_chk #(
    parameter WRITE = 0,
    parameter CREDITS = 8,
    parameter CREDIT_W = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire                active,
    input wire                raise,
    input wire                raise_allow,
    input wire                req_valid,
    input wire                req_ready,
    input wire [CREDIT_W-1:0] outstanding,
    input wire                xlt_grant,
    input wire                xlt_want,
    input wire                xlt_answer,
    input wire [         1:0] answer_state,
    input wire [        15:0] row,
    input wire [        15:0] last_row,
    input wire                issued
);

  localparam [1:0] ENTRY_ASKED = 2'd1;

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) WRITE || (outstanding <= CREDITS));

  a_raise_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> raise_allow && active);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> !req_valid || req_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !req_valid);

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_grant |-> xlt_want);

  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_answer |-> answer_state == ENTRY_ASKED);

  a_row_in_limb :
  assert property (@(posedge clk) disable iff (!rst_n) active && !issued |-> row <= last_row);

endmodule
