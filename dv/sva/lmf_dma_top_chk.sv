module lmf_dma_top_chk #(
    parameter LANES = 256
) (
    input logic             clk,
    input logic             rst_n,
    // issue and completion
    input logic             iss_valid,
    input logic             iss_ready,
    input logic             cpl_valid,
    input logic [      4:0] cpl_tag,
    // translation
    input logic             xlt_req_valid,
    input logic             xlt_req_ready,
    input logic [     17:0] xlt_req_payload,
    // scratchpad
    input logic             spm_rd_req_valid,
    input logic             spm_rd_req_ready,
    input logic             spm_rd_req_write,
    input logic [     12:0] spm_rd_req_addr,
    input logic             spm_wr_req_valid,
    input logic             spm_wr_req_ready,
    input logic             spm_wr_req_write,
    input logic [     12:0] spm_wr_req_addr,
    input logic [LANES-1:0] spm_wr_req_wen,
    // ring port
    input logic             ring_req_valid,
    input logic             ring_req_ready,
    input logic             ring_req_write,
    input logic             ring_rsp_valid,
    input logic             ring_rsp_last,
    // data master
    input logic             awvalid,
    input logic             awready,
    input logic [      5:0] awid,
    input logic [     47:0] awaddr,
    input logic [      7:0] awlen,
    input logic [      2:0] awsize,
    input logic [      1:0] awburst,
    input logic [      3:0] awcache,
    input logic [      2:0] awprot,
    input logic             wvalid,
    input logic             wready,
    input logic [    511:0] wdata,
    input logic [     63:0] wstrb,
    input logic             wlast,
    input logic             bvalid,
    input logic             bready,
    input logic [      5:0] bid,
    input logic             arvalid,
    input logic             arready,
    input logic [      5:0] arid,
    input logic [     47:0] araddr,
    input logic [      7:0] arlen,
    input logic [      2:0] arsize,
    input logic [      1:0] arburst,
    input logic [      3:0] arcache,
    input logic [      2:0] arprot,
    input logic             rvalid,
    input logic             rready,
    input logic [      5:0] rid,
    input logic             rlast,
    // kill and status
    input logic             kill_valid,
    input logic             kill_ack,
    input logic             dma_idle,
    // internal handshakes
    input logic             store_out_valid,
    input logic             store_out_ready,
    input logic [     62:0] store_out_payload
);

  localparam int DATA_IDS = 32;
  localparam int RING_READ_LAST = 63;
  localparam int RING_WRITE_LAST = 47;

  // RESET: no valid or ready while rst_n is low
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!awvalid && !wvalid && !arvalid && !bready && !rready && !iss_ready && !ring_req_ready)
      else $error("valid or ready high in reset");
    end
  end

  // AXI HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("read address dropped or changed");
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("write address dropped or changed");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("write data dropped or changed");

  // BURST SHAPE
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'd0 && arlen <= 8'd15
      && araddr[5:0] == 6'd0 && ({1'b0, araddr[11:6]} + {3'b000, arlen[3:0]} < 7'd64))
  else $error("malformed read burst");
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awsize == 3'd6 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'd0 && awlen <= 8'd15
      && awaddr[5:0] == 6'd0 && ({1'b0, awaddr[11:6]} + {3'b000, awlen[3:0]} < 7'd64))
  else $error("malformed write burst");
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1)
  else $error("partial write strobes");
  a_ids :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid |-> arid <= RING_READ_LAST) and
      (awvalid |-> awid <= RING_WRITE_LAST))
  else $error("ID outside the data and ring IDs");

  // BURSTS IN FLIGHT
  // Bursts are counted from the address handshake to the last beat or write response, reads and
  // writes apart. Only a chunk that reaches a 4 KB boundary puts two bursts on one ID.
  int data_out;
  int ring_out;
  int per_rd_id[64];
  int per_wr_id[64];
  int w_beat;
  logic [7:0] w_len_q[$];

  always @(posedge clk) begin
    int delta_data;
    int delta_ring;
    if (!rst_n) begin
      data_out = 0;
      ring_out = 0;
      w_beat   = 0;
      w_len_q.delete();
      for (int id = 0; id < 64; id++) begin
        per_rd_id[id] = 0;
        per_wr_id[id] = 0;
      end
    end else begin
      delta_data = 0;
      delta_ring = 0;
      if (arvalid && arready) begin
        if (arid < DATA_IDS) delta_data++;
        else delta_ring++;
        per_rd_id[arid]++;
      end
      if (awvalid && awready) begin
        if (awid < DATA_IDS) delta_data++;
        else delta_ring++;
        per_wr_id[awid]++;
        w_len_q.push_back(awlen);
      end
      if (rvalid && rready && rlast) begin
        if (rid < DATA_IDS) delta_data--;
        else delta_ring--;
        per_rd_id[rid]--;
      end
      if (bvalid && bready) begin
        if (bid < DATA_IDS) delta_data--;
        else delta_ring--;
        per_wr_id[bid]--;
      end
      data_out = data_out + delta_data;
      ring_out = ring_out + delta_ring;
      if (wvalid && wready) begin
        if (w_len_q.size() != 0) begin
          a_wlast :
          assert (wlast == (w_beat == int'(w_len_q[0])))
          else $error("WLAST does not end the burst");
          if (w_beat == int'(w_len_q[0])) begin
            void'(w_len_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end else begin
          w_beat++;
        end
      end
    end
  end

  a_data_limit :
  assert property (@(posedge clk) disable iff (!rst_n) data_out <= DATA_IDS)
  else $error("more than 32 data bursts in flight");
  a_ring_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid && arready && arid >= DATA_IDS |-> per_rd_id[arid] == 0) and
      (awvalid && awready && awid >= DATA_IDS |-> per_wr_id[awid] == 0))
  else $error("second ring burst on a ring ID");
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> per_rd_id[rid] > 0)
  else $error("read data on an ID with nothing in flight");
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> per_wr_id[bid] > 0)
  else $error("write response on an ID with nothing in flight");
  a_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && per_rd_id[rid] > 0 |-> rready)
  else $error("read data held off on an ID with a burst in flight");
  a_b_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && per_wr_id[bid] > 0 |-> bready)
  else $error("write response held off on an ID with a burst in flight");
  a_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> per_rd_id[arid] < 2)
  else $error("read ID used by more than one chunk");
  a_data_id_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid && arready && arid < DATA_IDS |-> per_wr_id[arid] == 0) and
      (awvalid && awready && awid < DATA_IDS |-> per_rd_id[awid] == 0))
  else $error("data ID used by a read and a write at once");
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> data_out == 0 && ring_out == 0
      && w_len_q.size() == 0)
  else $error("idle with a burst in flight or a write burst open");

  // UNIT PORTS
  a_xlt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_req_valid && !xlt_req_ready |=>
      xlt_req_valid && $stable(
      xlt_req_payload
  ))
  else $error("translation request dropped or changed");
  a_spm_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spm_rd_req_valid && !spm_rd_req_ready |=>
      spm_rd_req_valid && $stable(
      spm_rd_req_addr
  ))
  else $error("scratchpad read dropped or changed");
  a_spm_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_req_valid && !spm_wr_req_ready |=>
      spm_wr_req_valid && $stable(
      spm_wr_req_addr
  ))
  else $error("scratchpad write dropped or changed");
  a_spm_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (spm_rd_req_valid |-> !spm_rd_req_write) and (spm_wr_req_valid |-> spm_wr_req_write
      && spm_wr_req_wen == '1))
  else $error("scratchpad port used the wrong way or for part of a row");
  a_kill_ack :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill_ack without kill_valid");

  // INTERNAL HANDSHAKES
  // A staged store chunk is held until the write address side takes or drops it.
  a_store_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) store_out_valid && !store_out_ready |=>
      store_out_valid && $stable(
      store_out_payload
  ))
  else $error("staged store chunk dropped or changed");

  // COVER
  c_split_read :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && arready && arid < 6'd32
      && arlen != 8'd15);
  c_ring_and_data :
  cover property (@(posedge clk) disable iff (!rst_n) data_out > 16 && ring_out > 0);
  c_kill_wait :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid && !kill_ack && data_out > 0);

  wire unused_chk = ring_req_valid || ring_req_write || ring_rsp_valid || ring_rsp_last || iss_valid
      || cpl_valid || (|cpl_tag);

endmodule
