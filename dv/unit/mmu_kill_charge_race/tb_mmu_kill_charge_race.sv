// A writer's reservation answered around the first cycle of its context's kill, at every offset.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module tb_mmu_kill_charge_race;

  localparam NAME = "tb_mmu_kill_charge_race";
  localparam PAGES = 128;
  localparam LANES = 64;
  localparam VERSIONS = 256;
  localparam PORTS = 6;
  localparam WATCHDOG_CYCLES = 40000;
  localparam CTX_A = 3;
  localparam LOGN = 10;  // four pages per limb
  localparam LIMB_PAGES = 4;
  localparam HANDLE_A = 5;
  localparam TAG_LOAD = 0;
  localparam OFFSET_FIRST = -4;  // kill cycle minus request cycle
  localparam OFFSET_LAST = 4;
  localparam ACK_CYCLES = 4000;
  localparam COUNT_W = 13;
  localparam [7:0] OP_LOAD = 8'h50;


  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %0s: watchdog at cycle %0d", NAME, cycle);
      $finish;
    end
  end

  // DUT
  reg bind_valid = 0;
  reg [`LMF_TAG_W-1:0] bind_tag = 0;
  reg [`LMF_UOP_W-1:0] bind_uop = 0;
  reg rsv_req_valid = 0;
  reg [`LMF_TAG_W-1:0] rsv_req_tag = 0;
  reg ret_valid = 0;
  reg [`LMF_TAG_W-1:0] ret_tag = 0;
  reg ret_commit = 0;
  reg [PORTS-1:0] xlt_req_valid = 0;
  reg [PORTS*`LMF_TAG_W-1:0] xlt_req_tag = 0;
  reg [PORTS*`LMF_OPND_W-1:0] xlt_req_opnd = 0;
  reg [PORTS*`LMF_CNT_W-1:0] xlt_req_limb = 0;
  reg [PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block = 0;
  reg adm_req_valid = 0;
  reg [`LMF_CTX_W-1:0] adm_req_ctx = 0;
  reg [11:0] adm_req_pages = 0;
  reg jrel_valid = 0;
  reg [`LMF_CTX_W-1:0] jrel_ctx = 0;
  reg kill_valid = 0;
  reg [`LMF_CTX_W-1:0] kill_ctx = 0;
  reg own_req_valid = 0;
  reg [`LMF_PAGE_W-1:0] own_req_page = 0;

  wire [`LMF_TAG_W-1:0] bound_tag;
  wire bind_ready, bound_valid, bind_err, rsv_req_ready, rsv_rsp_valid, rsv_rsp_fit, rsv_rsp_final;
  wire [PORTS-1:0] xlt_req_ready, xlt_rsp_valid, xlt_rsp_err;
  wire [PORTS*8*`LMF_PAGE_W-1:0] xlt_rsp_pages;
  wire adm_req_ready, jrel_ready, jrel_done, kill_ack;
  wire own_rsp_valid, own_rsp_committed, own_rsp_owned;
  wire [`LMF_CTX_W-1:0] own_rsp_ctx;
  wire flt_valid, fatal;
  wire [`LMF_CTX_W-1:0] flt_ctx;
  wire [`LMF_FAULT_W-1:0] flt_code;
  wire [31:0] flt_info;
  wire [11:0] free_pages;

  lmf_mmu_top #(
      .PAGES   (PAGES),
      .LANES   (LANES),
      .VERSIONS(VERSIONS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bind_valid       (bind_valid),
      .bind_ready       (bind_ready),
      .bind_tag         (bind_tag),
      .bind_uop         (bind_uop),
      .bound_valid      (bound_valid),
      .bound_tag        (bound_tag),
      .bind_err         (bind_err),
      .rsv_req_valid    (rsv_req_valid),
      .rsv_req_ready    (rsv_req_ready),
      .rsv_req_tag      (rsv_req_tag),
      .rsv_rsp_valid    (rsv_rsp_valid),
      .rsv_rsp_fit      (rsv_rsp_fit),
      .rsv_rsp_final    (rsv_rsp_final),
      .ret_valid        (ret_valid),
      .ret_tag          (ret_tag),
      .ret_commit       (ret_commit),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag),
      .xlt_req_opnd     (xlt_req_opnd),
      .xlt_req_limb     (xlt_req_limb),
      .xlt_req_block    (xlt_req_block),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
      .adm_req_valid    (adm_req_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_ctx      (adm_req_ctx),
      .adm_req_pages    (adm_req_pages),
      .jrel_valid       (jrel_valid),
      .jrel_ready       (jrel_ready),
      .jrel_ctx         (jrel_ctx),
      .jrel_done        (jrel_done),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack),
      .own_req_valid    (own_req_valid),
      .own_req_page     (own_req_page),
      .own_rsp_valid    (own_rsp_valid),
      .own_rsp_ctx      (own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned    (own_rsp_owned),
      .flt_valid        (flt_valid),
      .flt_ctx          (flt_ctx),
      .flt_code         (flt_code),
      .flt_info         (flt_info),
      .fatal            (fatal),
      .free_pages       (free_pages)
  );

  // SCOREBOARD TASKS
  task automatic check(input bit ok, input [8*80-1:0] what);
    begin
      if (!ok) begin
        $display("ERROR cycle %0d: %0s", cycle, what);
        errors = errors + 1;
      end
    end
  endtask

  function [`LMF_UOP_W-1:0] make_uop(input integer ctx, input [7:0] op, input integer cnt,
                                     input integer logn, input integer dst, input integer src);
    reg [`LMF_UOP_W-1:0] u;
    begin
      u = 0;
      u[`LMF_UOP_CTX_LSB+:`LMF_CTX_W] = ctx;
      u[`LMF_UOP_OP_LSB+:`LMF_OP_W] = op;
      u[`LMF_UOP_CNT_LSB+:`LMF_CNT_W] = cnt;
      u[`LMF_UOP_LOGN_LSB+:`LMF_LOGN_W] = logn;
      u[`LMF_UOP_DST_LSB+:`LMF_HANDLE_W] = dst;
      u[`LMF_UOP_SRC0_LSB+:`LMF_HANDLE_W] = src;
      make_uop = u;
    end
  endfunction

  task automatic do_bind(input integer tag, input [`LMF_UOP_W-1:0] uop);
    begin
      bind_valid <= 1'b1;
      bind_tag   <= tag;
      bind_uop   <= uop;
      @(posedge clk);
      while (!bind_ready) @(posedge clk);
      bind_valid <= 1'b0;
      @(posedge clk);
      while (!(bound_valid && (bound_tag == tag))) @(posedge clk);
      check(!bind_err, "bind refused");
    end
  endtask

  task automatic do_rsv(input integer tag, output integer fit);
    begin
      rsv_req_valid <= 1'b1;
      rsv_req_tag   <= tag;
      @(posedge clk);
      while (!rsv_req_ready) @(posedge clk);
      rsv_req_valid <= 1'b0;
      while (!rsv_rsp_valid) @(posedge clk);
      fit = rsv_rsp_fit;
    end
  endtask

  task automatic ret_one(input integer tag, input integer commit);
    begin
      ret_valid <= 1'b1;
      ret_tag <= tag;
      ret_commit <= commit;
      @(posedge clk);
      ret_valid <= 1'b0;
    end
  endtask

  task automatic do_adm(input integer ctx, input integer pages);
    begin
      adm_req_valid <= 1'b1;
      adm_req_ctx   <= ctx;
      adm_req_pages <= pages;
      @(posedge clk);
      while (!adm_req_ready) @(posedge clk);
      adm_req_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // ACCOUNTING PROBES
  wire [COUNT_W-1:0] peak_a = dut.u_rsv.peak_reg[CTX_A*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] used_a = dut.u_rsv.used_reg[CTX_A*COUNT_W+:COUNT_W];

  // SCENARIO
  // A two-limb LOAD asks for its reservation while its context is killed. The request and the
  // first kill cycle are moved against each other one cycle at a time. Whatever the answer, the
  // discarding retire must leave the context with no peak and no use, and the kill must be acknowledged.
  integer offset, fit, fits, waited;

  initial begin
    fits = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset = offset + 1) begin
      do_adm(CTX_A, 2 * LIMB_PAGES);
      do_bind(TAG_LOAD, make_uop(CTX_A, OP_LOAD, 1, LOGN, HANDLE_A, 0));
      repeat (4) @(posedge clk);

      fork
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          do_rsv(TAG_LOAD, fit);
        end
        begin
          if (offset > 0) repeat (offset) @(posedge clk);
          kill_valid <= 1'b1;
          kill_ctx   <= CTX_A;
        end
      join
      if (fit) fits = fits + 1;
      ret_one(TAG_LOAD, 0);

      waited = 0;
      while (!kill_ack && (waited < ACK_CYCLES)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (!kill_ack) $display("  offset %0d: peak %0d, used %0d", offset, peak_a, used_a);
      check(kill_ack, "kill never acknowledged");
      check(peak_a == 0, "killed context keeps a peak");
      check(used_a == 0, "killed context keeps a use");
      check(free_pages == PAGES, "pages missing after the kill");
      kill_valid <= 1'b0;
      repeat (4) @(posedge clk);
    end

    // both kinds of answer seen
    check(fits > 0, "no reservation fitted");
    check(fits < OFFSET_LAST - OFFSET_FIRST + 1, "every reservation fitted");
    check(!fatal && !flt_valid, "fault reported");
    if (errors == 0) $display("PASS %0s", NAME);
    else $display("FAIL %0s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
