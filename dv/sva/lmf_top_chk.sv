module lmf_top_chk #(
    parameter int LANES = 256,
    parameter int PAGES = 2048
) (
    input logic         clk,
    input logic         rst_n,
    // register port
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 15:0] s_axil_araddr,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    // data master
    input logic         m_axi_data_awvalid,
    input logic         m_axi_data_awready,
    input logic [  5:0] m_axi_data_awid,
    input logic [ 47:0] m_axi_data_awaddr,
    input logic [  7:0] m_axi_data_awlen,
    input logic [  2:0] m_axi_data_awsize,
    input logic [  1:0] m_axi_data_awburst,
    input logic [  3:0] m_axi_data_awcache,
    input logic [  2:0] m_axi_data_awprot,
    input logic         m_axi_data_wvalid,
    input logic         m_axi_data_wready,
    input logic [511:0] m_axi_data_wdata,
    input logic [ 63:0] m_axi_data_wstrb,
    input logic         m_axi_data_wlast,
    input logic         m_axi_data_bvalid,
    input logic         m_axi_data_bready,
    input logic [  5:0] m_axi_data_bid,
    input logic [  1:0] m_axi_data_bresp,
    input logic         m_axi_data_arvalid,
    input logic         m_axi_data_arready,
    input logic [  5:0] m_axi_data_arid,
    input logic [ 47:0] m_axi_data_araddr,
    input logic [  7:0] m_axi_data_arlen,
    input logic [  2:0] m_axi_data_arsize,
    input logic [  1:0] m_axi_data_arburst,
    input logic [  3:0] m_axi_data_arcache,
    input logic [  2:0] m_axi_data_arprot,
    input logic         m_axi_data_rvalid,
    input logic         m_axi_data_rready,
    input logic [  5:0] m_axi_data_rid,
    input logic [  1:0] m_axi_data_rresp,
    input logic         m_axi_data_rlast,
    // key master
    input logic         m_axi_key_arvalid,
    input logic         m_axi_key_arready,
    input logic [  5:0] m_axi_key_arid,
    input logic [ 47:0] m_axi_key_araddr,
    input logic [  7:0] m_axi_key_arlen,
    input logic [  2:0] m_axi_key_arsize,
    input logic [  1:0] m_axi_key_arburst,
    input logic [  3:0] m_axi_key_arcache,
    input logic [  2:0] m_axi_key_arprot,
    input logic         m_axi_key_rvalid,
    input logic         m_axi_key_rready,
    input logic [  5:0] m_axi_key_rid,
    input logic [  1:0] m_axi_key_rresp,
    input logic         m_axi_key_rlast,
    input logic         irq
);

  localparam int IDS = 64;
  localparam int DATA_SLOTS = 32;
  localparam int KEY_SLOTS = 32;
  localparam logic [5:0] RING_READ_LAST = 6'd63;
  localparam logic [5:0] RING_WRITE_LAST = 6'd47;
  localparam logic [5:0] KEY_ID_LAST = 6'd31;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE = 4'd3;
  localparam logic [7:0] MAX_LEN = 8'd15;
  localparam int PAGE_BYTES = 4096;

  // RESET
  // Outputs are checked from the second edge of a reset on, because a synchronous reset takes one
  // edge to reach the output registers.
  logic rst_n_last = 1'b1;
  logic held_in_reset;
  always @(posedge clk) rst_n_last <= rst_n;
  assign held_in_reset = !rst_n && !rst_n_last;

  a_reset_slave_quiet :
  assert property (@(posedge clk) held_in_reset |->
                   !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
                   !s_axil_rvalid)
  else $error("register port ready or valid high in reset");

  a_reset_master_quiet :
  assert property (@(posedge clk) held_in_reset |->
                   !m_axi_data_awvalid && !m_axi_data_wvalid && !m_axi_data_arvalid &&
                   !m_axi_data_bready && !m_axi_data_rready && !m_axi_key_arvalid &&
                   !m_axi_key_rready && !irq)
  else $error("master valid or ready, or irq, high in reset");

  // REGISTER PORT HANDSHAKES
  a_axil_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("AXI4-Lite AWVALID dropped or AWADDR changed before AWREADY");

  a_axil_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("AXI4-Lite WVALID dropped or WDATA changed before WREADY");

  a_axil_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("AXI4-Lite ARVALID dropped or ARADDR changed before ARREADY");

  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("AXI4-Lite BVALID dropped or BRESP changed before BREADY");

  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("AXI4-Lite RVALID dropped or RDATA changed before RREADY");

  a_axil_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_bvalid -> s_axil_bresp == 2'b00) && (s_axil_rvalid -> s_axil_rresp == 2'b00))
  else $error("AXI4-Lite response other than OKAY");

  // Responses only answer requests, one each.
  int axil_writes_open;
  int axil_reads_open;
  int axil_aw_taken;
  int axil_w_taken;
  always @(posedge clk) begin
    if (!rst_n) begin
      axil_aw_taken   <= 0;
      axil_w_taken    <= 0;
      axil_reads_open <= 0;
    end else begin
      axil_aw_taken <= axil_aw_taken + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_w_taken <= axil_w_taken + int'(s_axil_wvalid && s_axil_wready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_reads_open <= axil_reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
      a_axil_b_answers :
      assert (!(s_axil_bvalid && s_axil_bready) || (axil_aw_taken > 0 && axil_w_taken > 0))
      else $error("AXI4-Lite write response without a write");
      a_axil_r_answers :
      assert (!(s_axil_rvalid && s_axil_rready) || axil_reads_open > 0)
      else $error("AXI4-Lite read data without a read");
    end
  end

  // MASTER HANDSHAKES
  a_data_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_data_awvalid && !m_axi_data_awready |=> m_axi_data_awvalid &&
                   $stable(
      {m_axi_data_awid, m_axi_data_awaddr, m_axi_data_awlen, m_axi_data_awsize,
                            m_axi_data_awburst, m_axi_data_awcache, m_axi_data_awprot}
  ))
  else $error("data AWVALID dropped or AW payload changed before AWREADY");

  a_data_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_data_wvalid && !m_axi_data_wready |=> m_axi_data_wvalid &&
                   $stable(
      {m_axi_data_wdata, m_axi_data_wstrb, m_axi_data_wlast}
  ))
  else $error("data WVALID dropped or W payload changed before WREADY");

  a_data_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_data_arvalid && !m_axi_data_arready |=> m_axi_data_arvalid &&
                   $stable(
      {m_axi_data_arid, m_axi_data_araddr, m_axi_data_arlen, m_axi_data_arsize,
                            m_axi_data_arburst, m_axi_data_arcache, m_axi_data_arprot}
  ))
  else $error("data ARVALID dropped or AR payload changed before ARREADY");

  a_key_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_key_arvalid && !m_axi_key_arready |=> m_axi_key_arvalid &&
                   $stable(
      {m_axi_key_arid, m_axi_key_araddr, m_axi_key_arlen, m_axi_key_arsize,
                            m_axi_key_arburst, m_axi_key_arcache, m_axi_key_arprot}
  ))
  else $error("key ARVALID dropped or AR payload changed before ARREADY");

  a_data_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_data_bvalid && !m_axi_data_bready |=> m_axi_data_bvalid &&
                   $stable(
      {m_axi_data_bid, m_axi_data_bresp}
  ))
  else $error("memory dropped BVALID or changed B before BREADY");

  a_data_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_data_rvalid && !m_axi_data_rready |=> m_axi_data_rvalid &&
                   $stable(
      {m_axi_data_rid, m_axi_data_rresp, m_axi_data_rlast}
  ))
  else $error("memory dropped RVALID or changed R before RREADY");

  a_key_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_key_rvalid && !m_axi_key_rready |=> m_axi_key_rvalid &&
                   $stable(
      {m_axi_key_rid, m_axi_key_rresp, m_axi_key_rlast}
  ))
  else $error("key memory dropped RVALID or changed R before RREADY");

  // Both masters take read data and write responses at any time.
  a_data_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_data_rvalid |-> m_axi_data_rready)
  else $error("data master held off read data of ID %0d", m_axi_data_rid);

  a_data_b_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_data_bvalid |-> m_axi_data_bready)
  else $error("data master held off the write response of ID %0d", m_axi_data_bid);

  a_key_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_key_rvalid |-> m_axi_key_rready)
  else $error("key master held off read data of ID %0d", m_axi_key_rid);

  // BURST RULES
  function automatic bit burst_ok(input logic [47:0] addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input logic [3:0] cache, input logic [2:0] prot);
    return size == BEAT_SIZE && burst == BURST_INCR && len <= MAX_LEN && cache == CACHE &&
        prot == 3'd0 && addr[5:0] == 6'd0 && 13'(addr[11:0]) + ((13'(len) + 13'd1) << 6) <= 13'(PAGE_BYTES);
  endfunction

  a_data_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_data_awvalid |-> burst_ok(
      m_axi_data_awaddr,
      m_axi_data_awlen,
      m_axi_data_awsize,
      m_axi_data_awburst,
      m_axi_data_awcache,
      m_axi_data_awprot
  ))
  else
    $error(
        "data write burst 0x%0h len %0d breaks the burst rules", m_axi_data_awaddr, m_axi_data_awlen
    );

  a_data_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_data_arvalid |-> burst_ok(
      m_axi_data_araddr,
      m_axi_data_arlen,
      m_axi_data_arsize,
      m_axi_data_arburst,
      m_axi_data_arcache,
      m_axi_data_arprot
  ))
  else
    $error(
        "data read burst 0x%0h len %0d breaks the burst rules", m_axi_data_araddr, m_axi_data_arlen
    );

  a_key_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_key_arvalid |-> burst_ok(
      m_axi_key_araddr,
      m_axi_key_arlen,
      m_axi_key_arsize,
      m_axi_key_arburst,
      m_axi_key_arcache,
      m_axi_key_arprot
  ))
  else
    $error(
        "key read burst 0x%0h len %0d breaks the burst rules", m_axi_key_araddr, m_axi_key_arlen
    );

  a_data_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_data_wvalid |-> &m_axi_data_wstrb)
  else $error("write strobes not all ones");

  a_data_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axi_data_awvalid -> m_axi_data_awid <= RING_WRITE_LAST) &&
                   (m_axi_data_arvalid -> m_axi_data_arid <= RING_READ_LAST))
  else $error("data master ID above %0d for a write or %0d for a read", RING_WRITE_LAST,
              RING_READ_LAST);

  a_key_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_key_arvalid |-> m_axi_key_arid <= KEY_ID_LAST)
  else $error("key master ID above %0d", KEY_ID_LAST);

  // OUTSTANDING BURSTS
  // Each ID keeps its bursts in issue order, from the address to the last read beat or the write
  // response. A chunk that reaches a 4 KB boundary is sent as two bursts on one ID, so an ID can
  // hold several bursts, and reads and writes count separately.
  int data_rd_lengths[IDS][$];  // AxLEN of each open read
  int data_wr_bursts[IDS][$];  // address order of each open write
  int key_rd_lengths[IDS][$];
  int data_rd_beat[IDS];
  int key_rd_beat[IDS];
  int aw_lengths[$];
  int w_lengths[$];
  int w_beat;
  int aw_taken;
  int w_closed;

  function automatic int bursts(input int first, input int last, input bit data, input bit key);
    int count;
    count = 0;
    for (int id = first; id <= last; id++) begin
      if (data) count += data_rd_lengths[id].size() + data_wr_bursts[id].size();
      if (key) count += key_rd_lengths[id].size();
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        data_rd_lengths[id].delete();
        data_wr_bursts[id].delete();
        key_rd_lengths[id].delete();
        data_rd_beat[id] = 0;
        key_rd_beat[id]  = 0;
      end
      aw_lengths.delete();
      w_lengths.delete();
      w_beat   = 0;
      aw_taken = 0;
      w_closed = 0;
    end else begin
      // read beats in burst order
      if (m_axi_data_rvalid && m_axi_data_rready) begin
        a_data_rid_open :
        assert (data_rd_lengths[m_axi_data_rid].size() > 0)
        else $error("data read beat for ID %0d with no read open", m_axi_data_rid);
        if (data_rd_lengths[m_axi_data_rid].size() > 0) begin
          a_data_rlast_order :
          assert (m_axi_data_rlast == (data_rd_beat[m_axi_data_rid] ==
                                       data_rd_lengths[m_axi_data_rid][0]))
          else
            $error(
                "data read ID %0d: RLAST %0d on beat %0d of its oldest burst, ARLEN %0d",
                m_axi_data_rid,
                m_axi_data_rlast,
                data_rd_beat[m_axi_data_rid],
                data_rd_lengths[m_axi_data_rid][0]
            );
          if (m_axi_data_rlast) begin
            void'(data_rd_lengths[m_axi_data_rid].pop_front());
            data_rd_beat[m_axi_data_rid] = 0;
          end else begin
            data_rd_beat[m_axi_data_rid]++;
          end
        end
      end
      if (m_axi_key_rvalid && m_axi_key_rready) begin
        a_key_rid_open :
        assert (key_rd_lengths[m_axi_key_rid].size() > 0)
        else $error("key read beat for ID %0d with no read open", m_axi_key_rid);
        if (key_rd_lengths[m_axi_key_rid].size() > 0) begin
          a_key_rlast_order :
          assert (m_axi_key_rlast == (key_rd_beat[m_axi_key_rid] ==
                                      key_rd_lengths[m_axi_key_rid][0]))
          else
            $error(
                "key read ID %0d: RLAST %0d on beat %0d of its oldest burst, ARLEN %0d",
                m_axi_key_rid,
                m_axi_key_rlast,
                key_rd_beat[m_axi_key_rid],
                key_rd_lengths[m_axi_key_rid][0]
            );
          if (m_axi_key_rlast) begin
            void'(key_rd_lengths[m_axi_key_rid].pop_front());
            key_rd_beat[m_axi_key_rid] = 0;
          end else begin
            key_rd_beat[m_axi_key_rid]++;
          end
        end
      end

      // write responses in burst order
      // The oldest write on the ID is the one answered, and its last data beat must have been sent.
      if (m_axi_data_bvalid && m_axi_data_bready) begin
        a_data_bid_open :
        assert (data_wr_bursts[m_axi_data_bid].size() > 0)
        else $error("write response for ID %0d with no write open", m_axi_data_bid);
        if (data_wr_bursts[m_axi_data_bid].size() > 0) begin
          a_data_b_after_wlast :
          assert (data_wr_bursts[m_axi_data_bid][0] < w_closed)
          else
            $error(
                "write response for ID %0d before the last data beat of its oldest burst",
                m_axi_data_bid
            );
          void'(data_wr_bursts[m_axi_data_bid].pop_front());
        end
      end

      // addresses
      // A ring ID carries one burst at a time.
      if (m_axi_data_arvalid && m_axi_data_arready && m_axi_data_arid >= DATA_SLOTS) begin
        a_ring_read_single :
        assert (data_rd_lengths[m_axi_data_arid].size() == 0)
        else $error("second ring read on ID %0d", m_axi_data_arid);
      end
      if (m_axi_data_awvalid && m_axi_data_awready && m_axi_data_awid >= DATA_SLOTS) begin
        a_ring_write_single :
        assert (data_wr_bursts[m_axi_data_awid].size() == 0)
        else $error("second ring write on ID %0d", m_axi_data_awid);
      end
      if (m_axi_data_arvalid && m_axi_data_arready)
        data_rd_lengths[m_axi_data_arid].push_back(int'(m_axi_data_arlen));
      if (m_axi_data_awvalid && m_axi_data_awready) begin
        data_wr_bursts[m_axi_data_awid].push_back(aw_taken);
        aw_lengths.push_back(int'(m_axi_data_awlen));
        aw_taken++;
      end
      if (m_axi_key_arvalid && m_axi_key_arready)
        key_rd_lengths[m_axi_key_arid].push_back(int'(m_axi_key_arlen));

      // bursts in flight
      a_data_slots :
      assert (bursts(0, DATA_SLOTS - 1, 1, 0) <= DATA_SLOTS)
      else
        $error("%0d data bursts in flight, limit %0d", bursts(0, DATA_SLOTS - 1, 1, 0), DATA_SLOTS);
      a_key_slots :
      assert (bursts(0, IDS - 1, 0, 1) <= KEY_SLOTS)
      else $error("%0d key bursts in flight, limit %0d", bursts(0, IDS - 1, 0, 1), KEY_SLOTS);

      // WLAST closes each write burst on its AWLEN + 1-th beat, in address order.
      if (m_axi_data_wvalid && m_axi_data_wready) begin
        w_beat++;
        if (aw_lengths.size() > w_lengths.size()) begin
          a_wlast_late :
          assert (m_axi_data_wlast || w_beat <= aw_lengths[w_lengths.size()])
          else $error("write burst runs past AWLEN without WLAST");
        end
        if (m_axi_data_wlast) begin
          w_lengths.push_back(w_beat - 1);
          w_beat = 0;
          w_closed++;
        end
      end
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        a_wlast_beat :
        assert (aw_lengths[0] == w_lengths[0])
        else
          $error(
              "WLAST after %0d beats of a burst with AWLEN %0d", w_lengths[0] + 1, aw_lengths[0]
          );
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

endmodule
