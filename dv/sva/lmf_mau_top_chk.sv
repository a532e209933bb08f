// Port handshakes, bank spreading and result-path bounds of the MAU.
`include "lmf_defs.vh"

module lmf_mau_top_chk #(
    parameter LANES = 256,
    parameter RESULT_DEPTH = 16,
    parameter RESULT_COUNT_W = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       iss_ready,
    input wire                       cpl_valid,
    input wire [  `LMF_STATUS_W-1:0] cpl_status,
    input wire                       kill_valid,
    input wire                       kill_ack,
    input wire                       xlt_req_valid,
    input wire                       xlt_req_ready,
    input wire [               22:0] xlt_req_fields,
    input wire [                3:0] req_valid,
    input wire [                3:0] req_ready,
    input wire [                3:0] req_write,
    input wire [                7:0] req_bank,
    input wire [ 4*`LMF_PAGE_W-1:0] req_page,
    input wire [LANES*`LMF_LANE_W-1:0] wr_wdata,
    input wire [                2:0] rsp_valid,
    input wire [                2:0] back_valid,
    input wire [                2:0] extra_grant,  // reads of the port that no stream made
    input wire [RESULT_COUNT_W-1:0]  reserved,
    input wire                       fire,
    input wire                       fire_slot,
    input wire [                1:0] slot_ready,
    input wire [                1:0] slot_halt
);

  localparam RD_LAT = `LMF_SPM_RD_LATENCY;

  reg running;
  reg [2:0] extra_line[0:RD_LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < RD_LAT; stage = stage + 1) extra_line[stage] <= 3'b000;
    end else begin
      extra_line[0] <= extra_grant;
      for (stage = 1; stage < RD_LAT; stage = stage + 1) extra_line[stage] <= extra_line[stage-1];
    end
  end

  // HANDSHAKES
  a_xlt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlt_req_valid && !xlt_req_ready |=> xlt_req_valid && $stable(xlt_req_fields));

  genvar port;
  generate
    for (port = 0; port < 4; port = port + 1) begin : g_port
      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_valid[port] && !req_ready[port] |=> req_valid[port]
          && $stable(req_bank[port*2+:2]) && $stable(req_page[port*`LMF_PAGE_W+:`LMF_PAGE_W]));

      a_write_flag :
      assert property (@(posedge clk) disable iff (!rst_n) req_write[port] == (port == 3));
    end
    for (port = 0; port < 3; port = port + 1) begin : g_read
      a_read_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[port] == (back_valid[port] || extra_line[RD_LAT-1][port]));
    end
  endgenerate

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[3] && !req_ready[3] |=> $stable(wr_wdata));

  // OWN STREAMS NEVER SHARE A BANK
  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_valid[0] && req_valid[1] && req_bank[1:0] == req_bank[3:2])
      && !(req_valid[0] && req_valid[2] && req_bank[1:0] == req_bank[5:4])
      && !(req_valid[0] && req_valid[3] && req_bank[1:0] == req_bank[7:6])
      && !(req_valid[1] && req_valid[2] && req_bank[3:2] == req_bank[5:4])
      && !(req_valid[1] && req_valid[3] && req_bank[3:2] == req_bank[7:6])
      && !(req_valid[2] && req_valid[3] && req_bank[5:4] == req_bank[7:6]));

  // RESULT PATH
  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= RESULT_DEPTH);



  a_fire_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> slot_ready[fire_slot] && !slot_halt[fire_slot]);

  // RESET AND COMPLETION
  a_quiet_after_reset :
  assert property (@(posedge clk) !running |-> !iss_ready && !cpl_valid && !xlt_req_valid
      && (req_valid == 4'b0000));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_status <= `LMF_ST_ABORTED);

  a_ack_follows_kill :
  assert property (@(posedge clk) disable iff (!rst_n) running && kill_ack |-> $past(kill_valid));

endmodule
