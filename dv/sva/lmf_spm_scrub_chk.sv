// Init length and patrol sequencing checks for lmf_spm_scrub.
`include "lmf_defs.vh"

module lmf_spm_scrub_chk #(
    parameter PAGES  = 2048,
    parameter ADDR_W = 11
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`LMF_BANKS-1:0] grant,
    input wire [`LMF_BANKS-1:0] request,
    input wire                  write,
    input wire                  init,
    input wire                  capture,
    input wire                  init_done,
    input wire                  err_valid,
    input wire [    ADDR_W-1:0] addr
);

  localparam RD_LATENCY = `LMF_SPM_RD_LATENCY;

  wire    patrol_read = (|(grant & request)) && !init && !write;
  wire    patrol_write = (|(grant & request)) && !init && write;
  integer cycles_since_reset;
  reg     read_open;  // a patrol read was granted since the last write-back

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
      read_open <= 1'b0;
    end else begin
      if (cycles_since_reset < PAGES + 1) cycles_since_reset <= cycles_since_reset + 1;
      if (patrol_read) read_open <= 1'b1;
      else if (patrol_write) read_open <= 1'b0;
    end
  end

  // INIT
  a_init_length :
  assert property (@(posedge clk) disable iff (!rst_n) init_done == (cycles_since_reset >= PAGES));

  a_init_all_banks :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> (&request) && write);

  a_init_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> (addr == cycles_since_reset));

  // PATROL
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> $onehot0(request));

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !init && write && (|request) |-> read_open);

  a_report_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(capture));

  a_one_row_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) patrol_read |-> ##1 (!patrol_read && !capture) [* RD_LATENCY - 1] ##1 capture);

  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) patrol_read |=> $stable(
      addr
  ) [* RD_LATENCY]);

endmodule
