// Grant shape and scrubber starvation checks for lmf_spm_arb.
module lmf_spm_arb_chk #(
    parameter PORTS = 13
) (
    input wire             clk,
    input wire             rst_n,
    input wire [PORTS-1:0] port_request,
    input wire             scrub_request,
    input wire             scrub_urgent,
    input wire [PORTS-1:0] port_grant,
    input wire             scrub_grant
);

  // A scrubber request is served within this many cycles (the specification's limit).
  localparam SCRUB_WAIT = 256;

  integer scrub_wait;

  always @(posedge clk) begin
    if (!rst_n || !scrub_request || scrub_grant) begin
      scrub_wait <= 0;
    end else begin
      scrub_wait <= scrub_wait + 1;
    end
  end

  // GRANT SHAPE
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({port_grant, scrub_grant}));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((port_grant & ~port_request) == '0) && (!scrub_grant || scrub_request));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|port_request) || scrub_request |-> (|port_grant) || scrub_grant);

  // SCRUBBER PRIORITY
  a_scrubber_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_grant && (|port_request) |-> scrub_urgent);

  a_scrubber_served :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wait < SCRUB_WAIT);

endmodule
