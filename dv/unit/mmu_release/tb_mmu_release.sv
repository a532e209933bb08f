// Kill of a context holding nearly every page while two other contexts keep allocating and releasing.
`include "lmf_defs.vh"

module tb_mmu_release;

  localparam PAGES = 2048;
  localparam LANES = 256;
  localparam PORTS = 6;
  localparam WATCHDOG_CYCLES = 60000;
  localparam BUDGET = 5000;
  localparam CTX_A = 3;
  localparam CTX_B = 7;
  localparam CTX_C = 12;
  localparam PEAK_B = 32;
  localparam PEAK_C = 32;
  localparam PEAK_A = PAGES - PEAK_B - PEAK_C;
  localparam LOGN_BIG = 16;  // 64 pages, 8 page-list blocks
  localparam LOGN_SMALL = 10;  // 1 page
  localparam LIMBS_A = PEAK_A / 64;
  localparam [7:0] OP_FREE = 8'h02, OP_LOAD = 8'h50, OP_STORE = 8'h51;
  localparam [2:0] OPND_SRC0 = 3'd0, OPND_DST = 3'd3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_mmu_release: watchdog at cycle %0d", cycle);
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
      .PAGES(PAGES),
      .LANES(LANES)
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
      .own_req_valid    (1'b0),
      .own_req_page     ({`LMF_PAGE_W{1'b0}}),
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

  // SCOREBOARD PORTS
  // Only the main sequence and, once it starts, the background process drive bind, rsv and ret,
  // never both at once.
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
      if (bind_err) begin
        $display("ERROR cycle %0d: bind of slot %0d refused", cycle, tag);
        errors = errors + 1;
      end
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

  task automatic do_ret(input integer tag, input integer commit);
    begin
      ret_valid <= 1'b1;
      ret_tag <= tag;
      ret_commit <= commit;
      @(posedge clk);
      ret_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // one translation on one port, waiting for its answer
  task automatic do_xlt(input integer port, input integer tag, input [2:0] opnd, input integer limb, input integer block,
              output integer first);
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
      if (xlt_rsp_err[port]) begin
        $display("ERROR cycle %0d: translation of slot %0d operand %0d limb %0d block %0d failed", cycle, tag, opnd,
                 limb, block);
        errors = errors + 1;
      end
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

  // CONTEXT A: 31 limbs of 64 pages, loaded eight limbs per LOAD over four ports
  integer fit, first, t;
  integer loads_done = 0;

  task automatic load_a(input integer tag, input integer handle, input integer limbs);
    begin
      do_bind(tag, make_uop(CTX_A, OP_LOAD, limbs - 1, LOGN_BIG, handle, 0));
      do_rsv(tag, fit);
      if (!fit) begin
        $display("ERROR cycle %0d: LOAD of context A does not fit", cycle);
        errors = errors + 1;
      end
      fork
        begin : port0
          integer x, f;
          for (x = 0; x < limbs * 8; x = x + 4) do_xlt(0, tag, OPND_DST, x / 8, x % 8, f);
        end
        begin : port1
          integer x, f;
          for (x = 1; x < limbs * 8; x = x + 4) do_xlt(1, tag, OPND_DST, x / 8, x % 8, f);
        end
        begin : port2
          integer x, f;
          for (x = 2; x < limbs * 8; x = x + 4) do_xlt(2, tag, OPND_DST, x / 8, x % 8, f);
        end
        begin : port3
          integer x, f;
          for (x = 3; x < limbs * 8; x = x + 4) do_xlt(3, tag, OPND_DST, x / 8, x % 8, f);
        end
      join
      do_ret(tag, 1);
    end
  endtask

  // BACKGROUND: B and C load and free one-page limbs on ports 4 and 5
  reg background = 0;
  integer bg_rounds = 0;
  integer bg_missed = 0;

  task automatic churn(input integer ctx, input integer port, input integer tag_base, input integer round);
    integer h, f, ok;
    begin
      h = round % 16;
      do_bind(tag_base, make_uop(ctx, OP_LOAD, 1, LOGN_SMALL, h, 0));
      do_rsv(tag_base, ok);
      if (ok) begin
        do_xlt(port, tag_base, OPND_DST, 0, 0, f);
        do_xlt(port, tag_base, OPND_DST, 1, 0, f);
        do_ret(tag_base, 1);
      end else begin
        bg_missed = bg_missed + 1;
        do_ret(tag_base, 0);
      end
      do_bind(tag_base + 1, make_uop(ctx, OP_FREE, 1, LOGN_SMALL, h, 0));
      do_ret(tag_base + 1, 1);
    end
  endtask

  reg abort_a = 0;
  reg aborted_a = 0;

  initial begin : background_bc
    integer r, t;
    wait (background);
    r = 0;
    while (background) begin
      churn(CTX_B, 4, 20, r);
      churn(CTX_C, 5, 24, r);
      // the units abort A's readers, and the scoreboard retires them
      if (abort_a && !aborted_a) begin
        for (t = 4; t < 8; t = t + 1) do_ret(t, 0);
        aborted_a = 1;
      end
      r = r + 1;
      bg_rounds = bg_rounds + 1;
    end
  end

  // MAIN SEQUENCE
  integer kill_at, acked_at, start_rounds;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    do_adm(CTX_A, PEAK_A);
    do_adm(CTX_B, PEAK_B);
    do_adm(CTX_C, PEAK_C);

    // fill context A
    load_a(0, 0, 8);
    load_a(1, 8, 8);
    load_a(2, 16, 8);
    load_a(3, 24, LIMBS_A - 24);
    repeat (50) @(posedge clk);
    if (free_pages != PAGES - LIMBS_A * 64) begin
      $display("ERROR: %0d pages free after loading context A, expected %0d", free_pages, PAGES - LIMBS_A * 64);
      errors = errors + 1;
    end

    // readers of A that a unit is still working on when the kill arrives
    for (t = 4; t < 8; t = t + 1) do_bind(t, make_uop(CTX_A, OP_STORE, 0, LOGN_BIG, 0, t - 4));
    for (t = 4; t < 8; t = t + 1) do_xlt(t - 4, t, OPND_SRC0, 0, 0, first);

    // background traffic, then the kill
    background = 1;
    repeat (400) @(posedge clk);
    start_rounds = bg_rounds;
    kill_valid <= 1'b1;
    kill_ctx <= CTX_A;
    kill_at = cycle;
    repeat (40) @(posedge clk);
    abort_a = 1;
    while (!kill_ack) @(posedge clk);
    acked_at = cycle;
    kill_valid <= 1'b0;
    $display("MMU release %0d pages: %0d cycles", LIMBS_A * 64, acked_at - kill_at);
    if (acked_at - kill_at > BUDGET) begin
      $display("ERROR: release took more than %0d cycles", BUDGET);
      errors = errors + 1;
    end
    if (bg_rounds == start_rounds) begin
      $display("ERROR: no background traffic during the release");
      errors = errors + 1;
    end

    // wind down and check that every page came back
    repeat (300) @(posedge clk);
    background = 0;
    repeat (400) @(posedge clk);
    do_jrel(CTX_B);
    do_jrel(CTX_C);
    repeat (100) @(posedge clk);
    if (free_pages != PAGES) begin
      $display("ERROR: %0d pages free at the end", free_pages);
      errors = errors + 1;
    end
    if (fatal || flt_valid) begin
      $display("ERROR: fault reported");
      errors = errors + 1;
    end
    $display("tb_mmu_release: background rounds %0d, refused %0d", bg_rounds, bg_missed);
    if (errors == 0) $display("PASS tb_mmu_release");
    else $display("FAIL tb_mmu_release: %0d errors", errors);
    $finish;
  end

endmodule
