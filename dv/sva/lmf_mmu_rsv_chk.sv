// Reservation arithmetic: peaks and the unreserved pool add up to the pages, and no context uses more than its peak.
module lmf_mmu_rsv_chk #(
    parameter PAGES = 2048,
    parameter CTXS = 16,
    parameter COUNT_W = 13
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [CTXS*COUNT_W-1:0] peak,
    input logic [CTXS*COUNT_W-1:0] used,
    input logic [     COUNT_W-1:0] unreserved,
    input logic                    adm_take,
    input logic [            11:0] adm_pages
);

  // The unreserved count is PAGES minus the peaks of two cycles before.
  integer total;
  integer total_1;
  integer total_2;
  integer c;

  always @* begin
    total = 0;
    for (c = 0; c < CTXS; c = c + 1) total = total + peak[c*COUNT_W+:COUNT_W];
  end

  always @(posedge clk) begin
    total_1 <= total;
    total_2 <= total_1;
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 3
  ) |-> (unreserved + total_2 == PAGES))
  else $error("peaks and unreserved pages do not add up to the pages");
  a_admit_fits :
  assert property (@(posedge clk) disable iff (!rst_n) adm_take |-> (adm_pages <= unreserved))
  else $error("admission beyond the unreserved pages");

  genvar g;
  generate
    for (g = 0; g < CTXS; g = g + 1) begin : g_ctx
      a_used_within_peak :
      assert property (@(posedge clk) disable iff (!rst_n) used[g*COUNT_W+:COUNT_W] <= peak[g*COUNT_W+:COUNT_W])
      else $error("context %0d uses more than its peak", g);
    end
  endgenerate

endmodule
