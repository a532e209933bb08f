// Bank arbiter: round robin among the ports, the scrubber last unless it has waited too long.
module lmf_spm_arb #(
    parameter PORTS = 13
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [PORTS-1:0] port_request,
    input  wire             scrub_request,
    input  wire             scrub_urgent,
    output wire [PORTS-1:0] port_grant,
    output wire             scrub_grant
);

  wire             scrub_first;
  wire [PORTS-1:0] ring_grant;

  assign scrub_first = scrub_request & scrub_urgent;

  // PORT RING
  // The ring pointer moves only when a port really gets the bank, so a cycle taken by the
  // scrubber costs no port its turn.
  lmf_rr_arb #(
      .N(PORTS)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(port_request),
      .advance(~scrub_first),
      .grant  (ring_grant)
  );

  assign port_grant  = scrub_first ? {PORTS{1'b0}} : ring_grant;
  assign scrub_grant = scrub_request & (scrub_urgent | ~(|port_request));

endmodule
