// Port rules of the memory manager: handshakes, pulses, reset and answer timing.
module lmf_mmu_top_chk #(
    parameter PAGES = 2048,
    parameter PORTS = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               bind_valid,
    input logic               bind_ready,
    input logic [        4:0] bind_tag,
    input logic [      355:0] bind_uop,
    input logic               bound_valid,
    input logic [        4:0] bound_tag,
    input logic               bind_err,
    input logic               bind_step_taken,
    input logic               bind_done_valid,
    input logic               rsv_req_valid,
    input logic               rsv_req_ready,
    input logic [        4:0] rsv_req_tag,
    input logic               rsv_rsp_valid,
    input logic               rsv_rsp_fit,
    input logic               rsv_rsp_final,
    input logic [  PORTS-1:0] xlt_req_valid,
    input logic [  PORTS-1:0] xlt_req_ready,
    input logic [PORTS*5-1:0] xlt_req_tag,
    input logic [PORTS*3-1:0] xlt_req_opnd,
    input logic [PORTS*3-1:0] xlt_req_limb,
    input logic [PORTS*7-1:0] xlt_req_block,
    input logic [  PORTS-1:0] xlt_rsp_valid,
    input logic               adm_req_valid,
    input logic               adm_req_ready,
    input logic [        3:0] adm_req_ctx,
    input logic [       11:0] adm_req_pages,
    input logic               jrel_valid,
    input logic               jrel_ready,
    input logic [        3:0] jrel_ctx,
    input logic               jrel_done,
    input logic               kill_valid,
    input logic               kill_ack,
    input logic               own_req_valid,
    input logic               own_rsp_valid,
    input logic               own_rsp_owned,
    input logic               own_rsp_committed,
    input logic               flt_valid,
    input logic [        7:0] flt_code,
    input logic               fatal,
    input logic [       11:0] free_pages
);

  localparam [7:0] FAULT_CTRL_ECC = 8'h0c;

  // RESET
  // Checked at every edge, including the first edge of a reset, so no transfer can be taken then.
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!bind_ready && !rsv_req_ready && (xlt_req_ready == '0) && !adm_req_ready && !jrel_ready)
      else $error("ready high in reset");
    end
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !bound_valid && !bind_err && !rsv_rsp_valid && (xlt_rsp_valid == '0) && !jrel_done && !own_rsp_valid &&
      !flt_valid && !fatal)
  else $error("answer out of reset");

  // REQUESTS HELD UNTIL TAKEN
  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid && !bind_ready |=> bind_valid &&
                   $stable(
      bind_tag
  ) && $stable(
      bind_uop
  ))
  else $error("bind request dropped or changed");
  a_rsv_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_req_valid && !rsv_req_ready |=> rsv_req_valid &&
                   $stable(
      rsv_req_tag
  ))
  else $error("reservation request dropped or changed");
  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n) adm_req_valid && !adm_req_ready |=> adm_req_valid &&
                   $stable(
      adm_req_ctx
  ) && $stable(
      adm_req_pages
  ))
  else $error("admission request dropped or changed");
  a_jrel_held :
  assert property (@(posedge clk) disable iff (!rst_n) jrel_valid && !jrel_ready |=> jrel_valid && $stable(
      jrel_ctx
  ))
  else $error("job release dropped or changed");

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      a_xlt_held :
      assert property (@(posedge clk) disable iff (!rst_n) xlt_req_valid[p] && !xlt_req_ready[p] |=>
                       xlt_req_valid[p] && $stable(
          xlt_req_tag[p*5+:5]
      ) && $stable(
          xlt_req_opnd[p*3+:3]
      ) && $stable(
          xlt_req_limb[p*3+:3]
      ) && $stable(
          xlt_req_block[p*7+:7]
      ))
      else $error("translation request dropped or changed");
    end
  endgenerate

  // ANSWERS ONLY TO OPEN REQUESTS
  integer rsv_open;
  integer jrel_open;
  integer xlt_open  [PORTS];
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_open  <= 0;
      jrel_open <= 0;
      for (i = 0; i < PORTS; i = i + 1) xlt_open[i] <= 0;
    end else begin
      rsv_open  <= rsv_open + ((rsv_req_valid && rsv_req_ready) ? 1 : 0) - (rsv_rsp_valid ? 1 : 0);
      jrel_open <= jrel_open + ((jrel_valid && jrel_ready) ? 1 : 0) - (jrel_done ? 1 : 0);
      for (i = 0; i < PORTS; i = i + 1) begin
        xlt_open[i] <= xlt_open[i] + ((xlt_req_valid[i] && xlt_req_ready[i]) ? 1 : 0) - (xlt_rsp_valid[i] ? 1 : 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsv_rsp_valid)
        assert (rsv_open > 0)
        else $error("reservation answer without a request");
      if (jrel_done)
        assert (jrel_open > 0)
        else $error("jrel_done without a release");
      for (i = 0; i < PORTS; i = i + 1) begin
        if (xlt_rsp_valid[i])
          assert (xlt_open[i] > 0)
          else $error("translation answer without a request");
      end
    end
  end

  a_fit_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n) (rsv_rsp_fit || rsv_rsp_final) |-> rsv_rsp_valid)
  else $error("fit or final outside an answer");
  // Every transfer gets exactly one result, by tag, and no result comes without a transfer.
  logic [31:0] bind_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_open <= '0;
    end else begin
      if (bound_valid) bind_open[bound_tag] <= 1'b0;
      if (bind_valid && bind_ready) bind_open[bind_tag] <= 1'b1;
    end
  end

  // The bind stepper gathers step results by position, so each must come exactly two cycles after
  // its step was taken.
  a_bind_step_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bind_done_valid == $past(bind_step_taken, 2))
  else $error("bind step result out of place");
  a_bind_err_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) bind_err |-> bound_valid)
  else $error("bind_err without a bind result");
  a_bound_open :
  assert property (@(posedge clk) disable iff (!rst_n) bound_valid |-> bind_open[bound_tag])
  else $error("bind result without a bind");
  a_bind_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid && bind_ready |->
      !bind_open[bind_tag])
  else $error("bind of a tag whose result is still due");
  a_kill_ack :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill_ack without a kill");

  // OWNER LOOKUP: exactly two cycles
  a_own_timing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) |-> (own_rsp_valid == $past(
      own_req_valid, 2
  )))
  else $error("owner answer not two cycles after its lookup");
  a_own_committed :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp_committed |-> own_rsp_owned)
  else $error("committed page not owned");

  // FAULTS AND STATUS
  a_flt_code :
  assert property (@(posedge clk) disable iff (!rst_n) flt_valid |-> (flt_code == FAULT_CTRL_ECC))
  else $error("unexpected fault code");
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal)
  else $error("fatal cleared without reset");
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_pages <= PAGES)
  else $error("more free pages than pages");

endmodule
