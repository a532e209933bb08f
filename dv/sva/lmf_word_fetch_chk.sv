// Handshake and sequence checks for lmf_word_fetch.
module lmf_word_fetch_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire        busy,
    input wire        xlt_valid,
    input wire        xlt_ready,
    input wire [ 6:0] xlt_block,
    input wire        xlt_answer,
    input wire        rd_want,
    input wire        rd_valid,
    input wire        rd_ready,
    input wire [12:0] rd_addr,
    input wire        done,
    input wire        xlt_failed,
    input wire        poison,
    input wire        residue_bad
);

  localparam RD_LAT = 3;

  integer            xlt_open;
  integer            rd_open;
  reg     [RD_LAT:1] rd_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      xlt_open <= 0;
      rd_open  <= 0;
      rd_line  <= '0;
    end else begin
      xlt_open <= xlt_open + ((xlt_valid && xlt_ready) ? 1 : 0) - ((busy && xlt_answer) ? 1 : 0);
      rd_line  <= {rd_line[RD_LAT-1:1], rd_valid && rd_ready};
      if (start) rd_open <= 0;
      else if (rd_valid && rd_ready) rd_open <= rd_open + 1;
    end
  end

  // HANDSHAKES
  a_xlt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlt_valid && !xlt_ready |=> xlt_valid && $stable(
      xlt_block
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));

  a_rd_not_wanted_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_want && rd_valid));

  // ONE TRANSLATION AND AT MOST ONE READ PER FETCH
  a_one_xlt_open :
  assert property (@(posedge clk) disable iff (!rst_n) (xlt_open >= 0) && (xlt_open <= 1));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (rd_open == 0));

  a_read_after_xlt :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (xlt_open == 0) && !xlt_valid);

  // SEQUENCE
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !xlt_failed |-> (rd_open == 1) && (rd_line == '0));

  a_failed_alone :
  assert property (@(posedge clk) disable iff (!rst_n) done && xlt_failed |-> !poison && !residue_bad);

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !busy && !xlt_valid && !rd_valid);

endmodule
