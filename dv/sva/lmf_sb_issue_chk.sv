// Issue limits of the scoreboard's port selection.
module lmf_sb_issue_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  5:0] take,
    input logic [ 31:0] pick,
    input logic [ 31:0] retry,
    input logic [ 31:0] ready,
    input logic [191:0] choice,
    input logic [191:0] offer_slot_reg,
    input logic [  5:0] offer_valid_reg
);

  a_three_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(take) <= 3)
  else $error("more than three issues in a cycle");
  a_picks_match :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pick) == $countones(take))
  else $error("picked entries differ from the ports taken");
  a_picks_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~ready) == '0)
  else $error("pick of an entry that is not ready");
  a_one_reissue :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pick & retry) <= 1)
  else $error("two reissues in a cycle");

  genvar p;
  generate
    for (p = 0; p < 6; p++) begin : g_port
      a_choice_one :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choice[p*32+:32]))
      else $error("port %0d chose more than one entry", p);
      a_offer_one :
      assert property (@(posedge clk) disable iff (!rst_n) offer_valid_reg[p] |-> $onehot(
          offer_slot_reg[p*32+:32]
      ))
      else $error("port %0d offers no single entry", p);
    end
  endgenerate

endmodule
