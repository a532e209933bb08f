// Grant and fairness checks for lmf_rr_arb.
module lmf_rr_arb_chk #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] request,
    input wire         advance,
    input wire [N-1:0] grant
);

  // GRANT SHAPE
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (|request) |-> (|grant));

  // FAIRNESS
  // Each requester counts the uses by others since its request rose. A request held throughout
  // is used within N uses, so the count stays below N.
  genvar requester;
  generate
    for (requester = 0; requester < N; requester = requester + 1) begin : g_fair
      integer uses_by_others;

      always @(posedge clk) begin
        if (!rst_n || !request[requester] || (advance && grant[requester])) begin
          uses_by_others <= 0;
        end else if (advance && (|grant)) begin
          uses_by_others <= uses_by_others + 1;
        end
      end

      a_served_within_n :
      assert property (@(posedge clk) disable iff (!rst_n) uses_by_others < N);
    end
  endgenerate

endmodule
