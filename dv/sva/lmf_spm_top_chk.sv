// Port handshake, init gating and response timing checks for lmf_spm_top.
`include "lmf_defs.vh"

module lmf_spm_top_chk #(
    parameter LANES = 256,
    parameter PAGES = 2048
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [            `LMF_SPM_PORTS-1:0] spm_req_valid,
    input wire [            `LMF_SPM_PORTS-1:0] spm_req_ready,
    input wire [            `LMF_SPM_PORTS-1:0] spm_req_write,
    input wire [`LMF_SPM_PORTS*`LMF_BANK_W-1:0] spm_req_bank,
    input wire [`LMF_SPM_PORTS*`LMF_PAGE_W-1:0] spm_req_page,
    input wire [            `LMF_SPM_PORTS-1:0] spm_rsp_valid,
    input wire [            `LMF_SPM_PORTS-1:0] spm_wr_err,
    input wire                                  spm_init_done,
    input wire                                  spm_evt_corrected,
    input wire                                  scrub_err_valid,
    input wire [ `LMF_BANKS*`LMF_SPM_PORTS-1:0] port_grant,
    input wire [                `LMF_BANKS-1:0] scrub_grant
);

  localparam PORTS = `LMF_SPM_PORTS;
  localparam BANKS = `LMF_BANKS;
  localparam BANK_W = `LMF_BANK_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam RD_LATENCY = `LMF_SPM_RD_LATENCY;
  localparam WR_LATENCY = `LMF_SPM_WR_LATENCY;
  localparam [PORTS-1:0] WRITE_PORTS = (1 << `LMF_SPM_P_MAU_WR) | (1 << `LMF_SPM_P_NTT_WR)
      | (1 << `LMF_SPM_P_PERM_WR) | (1 << `LMF_SPM_P_SCALE_WR) | (1 << `LMF_SPM_P_DMA_WR)
      | (1 << `LMF_SPM_P_KEY_WR);

  wire    [PORTS-1:0] accept = spm_req_valid & spm_req_ready;
  reg     [PORTS-1:0] accept_reg                                         [0:RD_LATENCY-1];
  reg                 running_reg;  // out of reset for at least one edge
  integer             stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < RD_LATENCY; stage = stage + 1) accept_reg[stage] <= '0;
      running_reg <= 1'b0;
    end else begin
      accept_reg[0] <= accept;
      for (stage = 1; stage < RD_LATENCY; stage = stage + 1)
      accept_reg[stage] <= accept_reg[stage-1];
      running_reg <= 1'b1;
    end
  end

  // GRANTS
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      a_one_grant_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {port_grant[bank*PORTS+:PORTS], scrub_grant[bank]}
      ));
    end
  endgenerate

  a_no_grant_before_init :
  assert property (@(posedge clk) !spm_init_done |-> (spm_req_ready == '0) && (port_grant == '0));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (spm_req_ready == '0));

  a_ready_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (spm_req_ready & ~spm_req_valid) == '0);

  // RESPONSE TIMING
  a_read_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_rsp_valid == (accept_reg[RD_LATENCY-1] & ~WRITE_PORTS));

  a_write_check_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (spm_wr_err & ~(accept_reg[WR_LATENCY-1] & WRITE_PORTS)) == '0);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      (spm_rsp_valid == '0) && (spm_wr_err == '0) && !spm_evt_corrected && !scrub_err_valid && !spm_init_done);

  a_init_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) running_reg && $past(
      spm_init_done
  ) |-> spm_init_done);

  a_scrub_report_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_err_valid |-> spm_init_done);

  // REQUESTER RULES
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      a_write_flag_fixed :
      assert property (@(posedge clk) disable iff (!rst_n)
          spm_req_valid[port] |-> (spm_req_write[port] == WRITE_PORTS[port]));

      a_page_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          spm_req_valid[port] && (port != `LMF_SPM_P_PERM_WR) |-> (spm_req_page[port*PAGE_W+:PAGE_W] < PAGES));

      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          spm_req_valid[port] && !spm_req_ready[port] |=> spm_req_valid[port]
          && $stable(
          spm_req_bank[port*BANK_W+:BANK_W]
      ) && $stable(
          spm_req_page[port*PAGE_W+:PAGE_W]
      ));
    end
  endgenerate

endmodule
