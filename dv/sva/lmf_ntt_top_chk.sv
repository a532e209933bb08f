// Port handshakes and completion rules of the NTT unit.
module lmf_ntt_top_chk #(
    parameter LANES = 256
) (
    input wire        clk,
    input wire        rst_n,
    input wire        iss_valid,
    input wire        iss_ready,
    input wire        cpl_valid,
    input wire [ 4:0] cpl_tag,
    input wire [ 2:0] cpl_status,
    input wire        xlt_req_valid,
    input wire        xlt_req_ready,
    input wire [22:0] xlt_req_fields,
    input wire        spm_rd_req_valid,
    input wire        spm_rd_req_ready,
    input wire [12:0] spm_rd_req_addr,
    input wire        spm_wr_req_valid,
    input wire        spm_wr_req_ready,
    input wire [12:0] spm_wr_req_addr,
    input wire        spm_rd_req_write,
    input wire        spm_wr_req_write,
    input wire        tw_req_valid,
    input wire        tw_req_ready,
    input wire [92:0] tw_req_fields,
    input wire        tw_rd_valid,
    input wire        tw_rd_slot,
    input wire [ 1:0] tw_slot_ready,
    input wire        kill_valid,
    input wire        kill_ack,
    input wire [ 1:0] slots_valid
);

  reg running;

  always @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // HANDSHAKES
  a_xlt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlt_req_valid && !xlt_req_ready |=> xlt_req_valid && $stable(
      xlt_req_fields
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_rd_req_valid && !spm_rd_req_ready |=> spm_rd_req_valid && $stable(
      spm_rd_req_addr
  ));

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_wr_req_valid && !spm_wr_req_ready |=> spm_wr_req_valid && $stable(
      spm_wr_req_addr
  ));

  a_tw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_req_valid && !tw_req_ready |=> tw_req_valid && $stable(
      tw_req_fields
  ));

  a_port_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) !spm_rd_req_write && spm_wr_req_write);

  // NOTHING LEAVES DURING OR RIGHT AFTER RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !running |-> !iss_ready && !cpl_valid && !xlt_req_valid
      && !spm_rd_req_valid && !spm_wr_req_valid && !tw_req_valid && !tw_rd_valid);

  // COMPLETIONS AND SLOTS
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |->
      cpl_status <= 3'd4 || cpl_status == 3'd6);

  // The streamer drops ready with an uncorrectable beat; two reads may already be on their way.
  reg  [1:0] ready_late;
  reg  [1:0] ready_later;
  wire [1:0] ready_recent = tw_slot_ready | ready_late | ready_later;

  always @(posedge clk) begin
    ready_late  <= tw_slot_ready;
    ready_later <= ready_late;
  end

  a_reads_filled_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tw_rd_valid |-> ready_recent[tw_rd_slot]);

  a_two_operations :
  assert property (@(posedge clk) disable iff (!rst_n) (&slots_valid) |-> !iss_ready);

  a_ack_only_in_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> $past(kill_valid));

endmodule
