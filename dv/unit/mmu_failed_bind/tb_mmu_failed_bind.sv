// A bind refused for an unmapped source must leave its destination handle as it was.
`include "lmf_defs.vh"

module tb_mmu_failed_bind;

  localparam NAME = "tb_mmu_failed_bind";
  localparam PAGES = 128;
  localparam LANES = 64;
  localparam VERSIONS = 256;
  localparam PORTS = 6;
  localparam WATCHDOG_CYCLES = 20000;
  localparam CTX_A = 3;
  localparam CTX_B = 9;
  localparam LOGN = 10;  // four pages per limb
  localparam [7:0] OP_FREE = 8'h02, OP_ADD = 8'h10, OP_COPY = 8'h17, OP_LOAD = 8'h50, OP_STORE = 8'h51;
  localparam OPND_SRC0 = 0, OPND_DST = 3;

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

  task automatic ret_one(input integer tag, input integer commit);
    begin
      ret_valid <= 1'b1;
      ret_tag <= tag;
      ret_commit <= commit;
      @(posedge clk);
      ret_valid <= 1'b0;
    end
  endtask

  // retires of tags first to first+count-1 and then of last, on consecutive cycles
  task automatic ret_burst(input integer first, input integer count, input integer commit, input integer last,
                           input integer last_commit);
    integer k;
    begin
      for (k = 0; k <= count; k = k + 1) begin
        ret_valid <= 1'b1;
        ret_tag <= (k == count) ? last : first + k;
        ret_commit <= (k == count) ? last_commit : commit;
        @(posedge clk);
      end
      ret_valid <= 1'b0;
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

  // bind and wait for the result of this tag, returning bind_err
  task automatic try_bind(input integer tag, input [`LMF_UOP_W-1:0] uop, output integer refused);
    begin
      bind_valid <= 1'b1;
      bind_tag <= tag;
      bind_uop <= uop;
      @(posedge clk);
      while (!bind_ready) @(posedge clk);
      bind_valid <= 1'b0;
      @(posedge clk);
      while (!(bound_valid && (bound_tag == tag))) @(posedge clk);
      refused = bind_err;
    end
  endtask

  // SCENARIO
  // Each refused writer is followed, after its result, by a STORE of its destination, which must
  // see the mapping from before the refused bind. The unit boundaries note says that a refused
  // entry binds nothing, although the scoreboard faults the context at once.
  integer fit, page, first, refused;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    do_adm(CTX_A, 16);

    // COPY into an unmapped handle from an unmapped one
    try_bind(0, make_uop(CTX_A, OP_COPY, 0, LOGN, 72, 73), refused);
    check(refused, "COPY from an unmapped handle was bound");
    repeat (20) @(posedge clk);
    try_bind(1, make_uop(CTX_A, OP_STORE, 0, LOGN, 0, 72), refused);
    check(refused, "STORE found the destination of a refused COPY mapped");
    if (!refused) ret_one(1, 1);

    // ADD into an unmapped handle from unmapped ones
    try_bind(2, make_uop(CTX_A, OP_ADD, 0, LOGN, 70, 71), refused);
    check(refused, "ADD from unmapped handles was bound");
    repeat (20) @(posedge clk);
    try_bind(3, make_uop(CTX_A, OP_STORE, 0, LOGN, 0, 70), refused);
    check(refused, "STORE found the destination of a refused ADD mapped");
    if (!refused) ret_one(3, 1);

    // COPY into a committed handle from an unmapped one
    do_bind(4, make_uop(CTX_A, OP_LOAD, 0, LOGN, 74, 0));
    do_rsv(4, fit);
    check(fit, "LOAD does not fit");
    do_xlt(0, 4, OPND_DST, 0, 0, page);
    ret_one(4, 1);
    try_bind(5, make_uop(CTX_A, OP_COPY, 0, LOGN, 74, 75), refused);
    check(refused, "COPY from an unmapped handle was bound");
    repeat (20) @(posedge clk);
    try_bind(6, make_uop(CTX_A, OP_STORE, 0, LOGN, 0, 74), refused);
    check(!refused, "STORE of a committed handle refused after a refused COPY into it");
    if (!refused) begin
      do_xlt(1, 6, OPND_SRC0, 0, 0, first);
      check(first == page, "STORE of a committed handle reads another version after a refused COPY into it");
      ret_one(6, 1);
    end

    // the refused entries leave no retire, and the job release returns every page
    do_jrel(CTX_A);
    repeat (20) @(posedge clk);
    finish;
  end

endmodule
