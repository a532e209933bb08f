// Handshake and reset rules of the host interface.
module lmf_host_top_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic        reg_wr_valid,
    input logic        reg_rd_valid,
    input logic [15:0] reg_addr,
    input logic        irq
);

  // RESET
  // Checked at every edge, including the first edge of a reset, so no transfer can be taken then.
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready)
      else $error("ready high in reset");
      assert (!s_axil_bvalid && !s_axil_rvalid)
      else $error("response valid in reset");
    end
  end

  // RESPONSES
  property hold_b;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid &&
        $stable(s_axil_bresp);
  endproperty
  property hold_r;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid &&
        $stable(s_axil_rdata);
  endproperty
  a_hold_b :
  assert property (hold_b)
  else $error("write response dropped or changed");
  a_hold_r :
  assert property (hold_r)
  else $error("read data dropped or changed");

  // REGISTER BUS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_wr_valid && reg_rd_valid))
  else $error("read and write strobe in one cycle");
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_wr_valid || reg_rd_valid) |-> (reg_addr[1:0] == 2'd0))
  else $error("unaligned register address");
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_valid |=> !reg_rd_valid)
  else $error("read strobe before the last read's data");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown");

endmodule
