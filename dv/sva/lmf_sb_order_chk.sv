// Window invariants of the program-order and dependence matrices.
module lmf_sb_order_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [  31:0] slot_valid,
    input logic [ 127:0] slot_ctx,
    input logic [1023:0] older_reg,
    input logic [1023:0] dep_reg
);

  localparam int SLOTS = 32;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < SLOTS; i++) begin : g_row
      a_dep_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          (dep_reg[i*SLOTS+:SLOTS] & ~older_reg[i*SLOTS+:SLOTS]) == '0)
      else $error("slot %0d waits on an entry that is not older", i);
      a_rows_of_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          (older_reg[i*SLOTS+:SLOTS] & ~slot_valid) == '0)
      else $error("slot %0d is ordered after an empty slot", i);
      a_not_self :
      assert property (@(posedge clk) disable iff (!rst_n) !older_reg[i*SLOTS+i])
      else $error("slot %0d is older than itself", i);
      a_empty_row :
      assert property (@(posedge clk) disable iff (!rst_n) !slot_valid[i] |->
          older_reg[i*SLOTS+:SLOTS] == '0)
      else $error("empty slot %0d has a program order", i);

      for (j = i + 1; j < SLOTS; j++) begin : g_pair
        // two entries of one context are ordered exactly one way, entries of two contexts not
        a_one_way :
        assert property (@(posedge clk) disable iff (!rst_n) slot_valid[i] && slot_valid[j] |->
            (older_reg[i*SLOTS+j] + older_reg[j*SLOTS+i]) ==
            (slot_ctx[i*4+:4] == slot_ctx[j*4+:4]))
        else $error("slots %0d and %0d are not in one program order", i, j);
      end
    end
  endgenerate

endmodule
