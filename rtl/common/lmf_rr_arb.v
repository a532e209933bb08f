// Round-robin arbiter whose priority moves only when the grant is used.
module lmf_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  localparam [N-1:0] ONE = 1;

  reg  [N-1:0] mask_reg;  // requesters at or after the priority position
  reg  [N-1:0] mask_next;
  wire [N-1:0] masked_request;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // GRANT
  assign masked_request = request & mask_reg;
  assign masked_grant = masked_request & (~masked_request + ONE);
  assign plain_grant = request & (~request + ONE);
  assign grant = (|masked_request) ? masked_grant : plain_grant;

  // POINTER
  // After a used grant, priority starts just above the granted position. Past the top requester
  // the mask is empty, which falls back to the unmasked search from bit 0.
  always @* begin
    mask_next = mask_reg;
    if (advance && (|grant)) begin
      mask_next = ~(grant | (grant - ONE));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
