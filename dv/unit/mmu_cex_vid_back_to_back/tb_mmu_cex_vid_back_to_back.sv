// Writer binds from two contexts back to back with the version list nearly empty.
`include "lmf_defs.vh"

module tb_mmu_cex_vid_back_to_back;

  localparam NAME = "tb_mmu_cex_vid_back_to_back";
  localparam PAGES = 128;
  localparam LANES = 64;
  localparam VERSIONS = 20;
  localparam PORTS = 6;
  localparam WATCHDOG_CYCLES = 20000;
  localparam CTX_X = 2;
  localparam CTX_Y = 9;
  localparam LOGN = 10;  // four pages
  localparam [7:0] OP_LOAD = 8'h50;
  localparam OPND_DST = 3;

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
      .kill_valid       (1'b0),
      .kill_ctx         ({`LMF_CTX_W{1'b0}}),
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

  // SCOREBOARD AND UNIT TASKS
  task automatic check(input bit ok, input [8*80-1:0] what);
    begin
      if (!ok) begin
        $display("ERROR cycle %0d: %0s", cycle, what);
        errors = errors + 1;
      end
    end
  endtask

  function [`LMF_UOP_W-1:0] make_uop(input integer ctx, input [7:0] op, input integer cnt, input integer logn,
                                     input integer dst, input integer src);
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
      bind_tag <= tag;
      bind_uop <= uop;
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
      rsv_req_tag <= tag;
      @(posedge clk);
      while (!rsv_req_ready) @(posedge clk);
      rsv_req_valid <= 1'b0;
      while (!rsv_rsp_valid) @(posedge clk);
      fit = rsv_rsp_fit;
    end
  endtask

  // retires on consecutive cycles, up to four
  task automatic do_rets(input integer count, input integer t0, input integer t1, input integer t2,
                         input integer t3, input integer commit);
    integer k;
    begin
      for (k = 0; k < count; k = k + 1) begin
        ret_valid <= 1'b1;
        ret_tag <= (k == 0) ? t0 : (k == 1) ? t1 : (k == 2) ? t2 : t3;
        ret_commit <= commit;
        @(posedge clk);
      end
      ret_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic do_xlt(input integer port, input integer tag, input integer opnd, input integer limb,
                        input integer block, output integer first);
    begin
      xlt_req_valid[port] <= 1'b1;
      xlt_req_tag[port*`LMF_TAG_W+:`LMF_TAG_W] <= tag;
      xlt_req_opnd[port*`LMF_OPND_W+:`LMF_OPND_W] <= opnd;
      xlt_req_limb[port*`LMF_CNT_W+:`LMF_CNT_W] <= limb;
      xlt_req_block[port*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W] <= block;
      @(posedge clk);
      while (!xlt_req_ready[port]) @(posedge clk);
      xlt_req_valid[port] <= 1'b0;
      while (!xlt_rsp_valid[port]) @(posedge clk);
      first = xlt_rsp_pages[port*8*`LMF_PAGE_W+:`LMF_PAGE_W];
      check(!xlt_rsp_err[port], "translation failed");
    end
  endtask

  task automatic do_own(input integer page, output integer owned);
    begin
      own_req_valid <= 1'b1;
      own_req_page <= page;
      @(posedge clk);
      own_req_valid <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      owned = own_rsp_owned;
    end
  endtask

  task automatic do_adm(input integer ctx, input integer pages);
    begin
      adm_req_valid <= 1'b1;
      adm_req_ctx <= ctx;
      adm_req_pages <= pages;
      @(posedge clk);
      while (!adm_req_ready) @(posedge clk);
      adm_req_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic do_jrel(input integer ctx);
    begin
      jrel_valid <= 1'b1;
      jrel_ctx <= ctx;
      @(posedge clk);
      while (!jrel_ready) @(posedge clk);
      jrel_valid <= 1'b0;
      while (!jrel_done) @(posedge clk);
    end
  endtask

  task automatic finish;
    begin
      check(free_pages == PAGES, "pages missing at the end");
      check(!fatal && !flt_valid, "fault reported");
      if (errors == 0) $display("PASS %0s", NAME);
      else $display("FAIL %0s: %0d errors", NAME, errors);
      $finish;
    end
  endtask

  // Each context binds writers of one handle, so every older version holds only its writer's
  // reference and goes back to the list when that writer is discarded.
  integer fit, page_x, page_y, page_z, t, waited;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    do_adm(CTX_X, 32);
    do_adm(CTX_Y, 32);

    // take all but two version numbers
    for (t = 0; t < VERSIONS - 2; t = t + 1) do_bind(t, make_uop((t % 2) ? CTX_Y : CTX_X, OP_LOAD, 0, LOGN, 1, 0));

    // the last two, one per context, in consecutive cycles, and both results after that
    bind_valid <= 1'b1;
    bind_tag <= 20;
    bind_uop <= make_uop(CTX_X, OP_LOAD, 0, LOGN, 2, 0);
    @(posedge clk);
    while (!bind_ready) @(posedge clk);
    bind_tag <= 21;
    bind_uop <= make_uop(CTX_Y, OP_LOAD, 0, LOGN, 2, 0);
    @(posedge clk);
    while (!bind_ready) @(posedge clk);
    bind_valid <= 1'b0;
    waited = 0;
    while (waited < 2) begin
      @(posedge clk);
      if (bound_valid) begin
        check(!bind_err, "bind refused");
        waited = waited + 1;
      end
    end

    // each writer gets its own version, so their pages differ
    do_rsv(20, fit);
    check(fit, "writer X does not fit");
    do_rsv(21, fit);
    check(fit, "writer Y does not fit");
    do_xlt(0, 20, OPND_DST, 0, 0, page_x);
    do_xlt(1, 21, OPND_DST, 0, 0, page_y);
    check(page_x != page_y, "two writers share a version");
    do_xlt(1, 20, OPND_DST, 0, 0, page_z);
    check(page_z == page_x, "writer X lost its pages");

    // with no number left a further bind is taken but not bound, and is bound once a version is
    // released
    bind_valid <= 1'b1;
    bind_tag <= 22;
    bind_uop <= make_uop(CTX_X, OP_LOAD, 0, LOGN, 3, 0);
    @(posedge clk);
    while (!bind_ready) @(posedge clk);
    bind_valid <= 1'b0;
    waited = 0;
    repeat (100) begin
      @(posedge clk);
      if (bound_valid) waited = -1000;
      waited = waited + 1;
    end
    check(waited == 100, "bound with no version number left");
    fork
      begin
        while (!bound_valid) @(posedge clk);
        check(bound_tag == 22, "bind result for another tag");
        check(!bind_err, "bind refused");
      end
      begin
        do_rets(1, 0, 0, 0, 0, 0);
      end
    join
    do_rsv(22, fit);
    check(fit, "writer Z does not fit");
    do_xlt(2, 22, OPND_DST, 0, 0, page_z);
    check((page_z != page_x) && (page_z != page_y), "new writer shares pages");

    // discard every writer and release both jobs
    for (t = 1; t < VERSIONS - 2; t = t + 1) do_rets(1, t, 0, 0, 0, 0);
    do_rets(3, 20, 21, 22, 0, 1);
    do_jrel(CTX_X);
    do_jrel(CTX_Y);
    repeat (20) @(posedge clk);
    finish;
  end

endmodule
