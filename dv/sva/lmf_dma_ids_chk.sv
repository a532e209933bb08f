module lmf_dma_ids_chk #(
    parameter IDS = 32,
    parameter ID_W = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic            free_any,
    input logic            alloc_valid,
    input logic            alloc_to_free,
    input logic            r_valid,
    input logic            r_busy,
    input logic [     4:0] r_beat,
    input logic [     4:0] r_beats,
    input logic            b_valid,
    input logic            b_busy,
    input logic [     1:0] b_bursts,
    input logic [ IDS-1:0] busy_reg,
    input logic [ID_W-1:0] lowest,
    input logic [ID_W-1:0] r_id,
    input logic            r_end,
    input logic [ID_W-1:0] b_id,
    input logic            b_end,
    input logic [ IDS-1:0] dead_reg,
    input logic [ IDS-1:0] killed_owned  // busy owned bursts whose operation is killed
);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_any && alloc_to_free)
  else $error("ID allocated with none free");
  a_r_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_busy && r_beat < r_beats)
  else $error("read beat for a free ID or past its chunk");
  a_b_busy :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_busy && b_bursts != 2'd0)
  else $error("write response for a free ID");

  // RETURN
  // An ID is freed by its last beat or response and by nothing else, and is not handed out in the
  // cycle that frees it.
  a_r_last_frees :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_end |=> !busy_reg[$past(r_id)])
  else $error("ID still busy after its last beat");
  a_b_last_frees :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && b_end |=> !busy_reg[$past(b_id)])
  else $error("ID still busy after its last response");
  a_busy_by_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && ((busy_reg & ~$past(busy_reg)) != '0) |->
      $past(alloc_valid))
  else $error("ID turned busy without an allocation");
  a_freed_by_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && (($past(busy_reg) & ~busy_reg) != '0) |->
      $past(r_valid && r_end) || $past(b_valid && b_end))
  else $error("ID freed without its last beat or response");

  // DEAD BURSTS
  // A busy burst of a killed operation is dead from the next cycle on and stays dead until it is
  // freed, so a reused operation entry never sees it.
  a_dead_marked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      ((busy_reg & $past(busy_reg) & $past(killed_owned) & ~dead_reg) == '0))
  else $error("burst of a killed operation not marked dead");
  a_dead_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      ((busy_reg & $past(busy_reg) & $past(dead_reg) & ~dead_reg) == '0))
  else $error("dead burst turned live while still busy");

  c_dead_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (busy_reg & dead_reg) != '0);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) !free_any);

endmodule
