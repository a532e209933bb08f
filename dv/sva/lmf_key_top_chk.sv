module lmf_key_top_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        iss_ready,
    input logic        xlt_req_valid,
    input logic        xlt_req_ready,
    input logic [17:0] xlt_req_payload,
    input logic        spm_wr_req_valid,
    input logic        spm_wr_req_ready,
    input logic [12:0] spm_wr_req_addr,
    input logic        tw_req_valid,
    input logic        tw_req_ready,
    input logic        tw_rsp_valid,
    input logic [ 1:0] tw_slot_ready,
    input logic [ 1:0] tw_slot_err,
    input logic        tw_rd_valid,
    input logic        tw_rd_uncorr,
    input logic [31:0] reg_rdata,
    input logic        arvalid,
    input logic        arready,
    input logic [ 5:0] arid,
    input logic [47:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        rvalid,
    input logic        rready,
    input logic [ 5:0] rid,
    input logic        rlast,
    input logic        kill_valid,
    input logic        kill_ack,
    input logic        key_idle
);

  localparam int KEY_IDS = 32;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!arvalid && !rready && !iss_ready && !tw_req_ready)
      else $error("valid or ready high in reset");
    end
  end

  // READ CHANNELS
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("read address dropped or changed");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'd0 && arlen <= 8'd15
      && araddr[5:0] == 6'd0 && arid < 6'(KEY_IDS)
      && ({1'b0, araddr[11:6]} + {3'b000, arlen[3:0]} < 7'd64))
  else $error("malformed key burst");

  int out;
  int per_id[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      out = 0;
      for (int id = 0; id < 64; id++) per_id[id] = 0;
    end else begin
      if (arvalid && arready) begin
        out++;
        per_id[arid]++;
      end
      if (rvalid && rready && rlast) begin
        out--;
        per_id[rid]--;
      end
    end
  end

  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n) out <= KEY_IDS)
  else $error("more than 32 key bursts in flight");
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> per_id[rid] > 0)
  else $error("read data on an ID with nothing in flight");
  a_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> per_id[arid] < 2)
  else $error("ID used by more than one chunk");
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) key_idle |-> out == 0)
  else $error("idle with a burst in flight");

  // UNIT PORTS
  a_xlt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_req_valid && !xlt_req_ready |=>
      xlt_req_valid && $stable(
      xlt_req_payload
  ))
  else $error("translation request dropped or changed");
  a_spm_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_req_valid && !spm_wr_req_ready |=>
      spm_wr_req_valid && $stable(
      spm_wr_req_addr
  ))
  else $error("scratchpad write dropped or changed");
  a_slot_flags :
  assert property (@(posedge clk) disable iff (!rst_n) (tw_slot_ready & tw_slot_err) == 2'b00)
  else $error("twiddle slot both ready and failed");
  a_uncorr_read :
  assert property (@(posedge clk) disable iff (!rst_n) tw_rd_uncorr |-> $past(tw_rd_valid, 2))
  else $error("uncorrectable flag without a read two cycles before");
  a_reg_zero :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rdata == 32'd0)
  else $error("write-only register read back nonzero");
  a_kill_ack :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_valid)
  else $error("kill_ack without kill_valid");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) out == KEY_IDS);
  c_both_slots :
  cover property (@(posedge clk) disable iff (!rst_n) tw_slot_ready == 2'b11);
  c_request_waits :
  cover property (@(posedge clk) disable iff (!rst_n) tw_req_valid && !tw_req_ready && !tw_rsp_valid);

endmodule
