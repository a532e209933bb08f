// Port rules of the scoreboard.
module lmf_sb_top_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          disp_valid,
    input logic          disp_ready,
    input logic [ 355:0] disp_uop,
    input logic [  15:0] sb_ctx_credit,
    input logic [  15:0] sb_ctx_empty,
    input logic [   5:0] iss_valid,
    input logic [   5:0] iss_ready,
    input logic [2135:0] iss_uop,
    input logic [  29:0] iss_tag,
    input logic [   5:0] iss_retry,
    input logic [   5:0] cpl_valid,
    input logic [  29:0] cpl_tag,
    input logic          bind_valid,
    input logic          bind_ready,
    input logic [   4:0] bind_tag,
    input logic [ 355:0] bind_uop,
    input logic          bound_valid,
    input logic [   4:0] bound_tag,
    input logic          bind_err,
    input logic          rsv_req_valid,
    input logic          rsv_req_ready,
    input logic [   4:0] rsv_req_tag,
    input logic          rsv_rsp_valid,
    input logic          ret_valid,
    input logic [   4:0] ret_tag,
    input logic          ret_commit,
    input logic          jend_valid,
    input logic          kill_valid,
    input logic [   3:0] kill_ctx,
    input logic          kill_ack,
    input logic          kill_valid_reg,
    input logic [   3:0] kill_ctx_reg,
    input logic          flt_valid,
    input logic [   7:0] flt_code,
    input logic [  31:0] slot_valid,
    input logic [ 127:0] slot_ctx
);

  localparam int SLOTS = 32;
  localparam int PORTS = 6;
  localparam int CTXS = 16;
  localparam int CREDIT = 8;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !disp_ready && !kill_ack)
  else $error("transfer offered during reset");

  // HANDSHAKES
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=>
      disp_valid && $stable(
      disp_uop
  ))
  else $error("dispatch dropped or changed by the expander");
  a_bind_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid && !bind_ready |=>
      bind_valid && $stable(
      {bind_tag, bind_uop}
  ))
  else $error("binding dropped or changed");
  a_rsv_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_req_valid && !rsv_req_ready |=>
      rsv_req_valid && $stable(
      rsv_req_tag
  ))
  else $error("reservation request dropped or changed");

  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_port
      // Only an offer of the context under kill may be withdrawn.
      wire withdrawable = kill_valid_reg && (iss_uop[p*356+:4] == kill_ctx_reg);
      a_iss_hold :
      assert property (@(posedge clk) disable iff (!rst_n) iss_valid[p] && !iss_ready[p] &&
          !withdrawable |=> iss_valid[p] && $stable(
          {iss_uop[p*356+:356], iss_tag[p*5+:5], iss_retry[p]}
      ))
      else $error("issue %0d dropped or changed", p);
      a_iss_withdraw :
      assert property (@(posedge clk) disable iff (!rst_n) iss_valid[p] && !iss_ready[p] &&
          withdrawable |=> !iss_valid[p] || (iss_tag[p*5+:5] != $past(
          iss_tag[p*5+:5]
      )))
      else $error("issue %0d of a killed context not withdrawn", p);
    end
  endgenerate

  // TAGS
  // A slot waits for its binding result from the transfer on, and is bound from a clean result to
  // its retire pulse. It is at a unit from its issue to its completion. Completions name only slots
  // at their own unit, and a slot at a unit never retires.
  logic [SLOTS-1:0] sent;
  logic [SLOTS-1:0] bound;
  logic [SLOTS-1:0] at_unit       [PORTS];
  int               open_requests;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent          <= '0;
      bound         <= '0;
      open_requests <= 0;
      for (int q = 0; q < PORTS; q++) at_unit[q] <= '0;
    end else begin
      if (bound_valid) sent[bound_tag] <= 1'b0;
      if (bind_valid && bind_ready) sent[bind_tag] <= 1'b1;
      if (bound_valid && !bind_err) bound[bound_tag] <= 1'b1;
      if (ret_valid) bound[ret_tag] <= 1'b0;
      for (int q = 0; q < PORTS; q++) begin
        if (iss_valid[q] && iss_ready[q]) at_unit[q][iss_tag[q*5+:5]] <= 1'b1;
        if (cpl_valid[q]) at_unit[q][cpl_tag[q*5+:5]] <= 1'b0;
      end
      open_requests <= open_requests + int'(rsv_req_valid && rsv_req_ready) - int'(rsv_rsp_valid);
    end
  end

  a_bind_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> !bound[bind_tag] &&
      !sent[bind_tag])
  else $error("binding of a slot that is still bound");
  a_bind_err_timing :
  assert property (@(posedge clk) disable iff (!rst_n) bind_err |-> bound_valid)
  else $error("bind_err without a binding result");
  a_bound_sent :
  assert property (@(posedge clk) disable iff (!rst_n) bound_valid |-> sent[bound_tag])
  else $error("binding result for a slot with no binding sent");
  a_ret_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> bound[ret_tag])
  else $error("retire pulse for a slot that is not bound");
  a_rsv_open :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_rsp_valid |-> open_requests > 0)
  else $error("reservation answer with no request open");
  a_rsv_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_req_valid |-> bound[rsv_req_tag])
  else $error("reservation request for a slot that is not bound");

  generate
    for (p = 0; p < PORTS; p++) begin : g_tag
      a_cpl_known :
      assert property (@(posedge clk) disable iff (!rst_n) cpl_valid[p] |->
          at_unit[p][cpl_tag[p*5+:5]])
      else $error("completion on port %0d for a slot not issued there", p);
      a_iss_bound :
      assert property (@(posedge clk) disable iff (!rst_n) iss_valid[p] |-> bound[iss_tag[p*5+:5]])
      else $error("issue on port %0d of a slot that is not bound", p);
      a_ret_not_running :
      assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> !at_unit[p][ret_tag])
      else $error("retire of a slot still at unit %0d", p);
      for (genvar q = p + 1; q < PORTS; q++) begin : g_pair
        a_tag_once :
        assert property (@(posedge clk) disable iff (!rst_n) iss_valid[p] && iss_valid[q] |->
            iss_tag[p*5+:5] != iss_tag[q*5+:5])
        else $error("one slot offered on ports %0d and %0d", p, q);
      end
    end
  endgenerate

  // PULSES
  a_jend_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n) jend_valid |-> ret_valid && ret_commit)
  else $error("jend_valid without a committing retire");
  // A dispatch of the context under the registered kill never waits for a slot.
  a_killed_dispatch_taken :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && $past(
      rst_n && kill_valid
  ) && (disp_uop[3:0] == $past(
      kill_ctx
  )) |-> disp_ready)
  else $error("dispatch of the context under kill held");
  a_ack_in_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill_ack without kill_valid");
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n) flt_valid |-> flt_code != 8'd0)
  else $error("fault report without a code");

  // OCCUPANCY
  genvar c;
  generate
    for (c = 0; c < CTXS; c++) begin : g_ctx
      logic [SLOTS-1:0] members;
      for (genvar s = 0; s < SLOTS; s++) begin : g_member
        assign members[s] = slot_valid[s] && (slot_ctx[s*4+:4] == c);
      end
      a_empty :
      assert property (@(posedge clk) disable iff (!rst_n) sb_ctx_empty[c] == (members == '0))
      else $error("sb_ctx_empty of context %0d differs from the window", c);
      a_credit :
      assert property (@(posedge clk) disable iff (!rst_n) sb_ctx_credit[c] == ($countones(
          members
      ) < CREDIT))
      else $error("sb_ctx_credit of context %0d differs from the window", c);
      a_within_credit :
      assert property (@(posedge clk) disable iff (!rst_n) $countones(members) <= CREDIT)
      else $error("context %0d holds more than its credit", c);
      // entries of the context one edge earlier
      logic [5:0] count_last;
      always_ff @(posedge clk) count_last <= 6'($countones(members));
      a_killed_dispatch_dropped :
      assert property (@(posedge clk) disable iff (!rst_n) disp_valid && disp_ready &&
          (disp_uop[3:0] == c) && $past(
          rst_n && kill_valid && (kill_ctx == c)
      ) |=> 6'($countones(
          members
      )) <= count_last)
      else $error("dispatch of context %0d under kill entered the window", c);
      a_ack_empty :
      assert property (@(posedge clk) disable iff (!rst_n) kill_ack && (kill_ctx == c) |->
          members == '0)
      else $error("kill_ack while context %0d holds entries", c);
    end
  endgenerate

endmodule
