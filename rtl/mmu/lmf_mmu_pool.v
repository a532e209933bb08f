// Page pool: eight free FIFOs split by page number modulo 8, the owner table and the committed flags.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_pool #(
    parameter PAGES = 2048,
    parameter VERSIONS = 3072,
    parameter PAGE_IDX_W = $clog2(PAGES)
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // allocation, held until alloc_done
    input  wire                      alloc_valid,
    input  wire [               3:0] alloc_count,
    input  wire [    `LMF_CTX_W-1:0] alloc_ctx,
    input  wire [`LMF_MMU_VER_W-1:0] alloc_version,
    output wire                      alloc_done,
    output wire [  8*PAGE_IDX_W-1:0] alloc_pages,

    // release of one page-list block
    input  wire                    rel_valid,
    output wire                    rel_ready,
    input  wire [  `LMF_CTX_W-1:0] rel_ctx,
    input  wire [             2:0] rel_last,
    input  wire [8*PAGE_IDX_W-1:0] rel_pages,
    output wire [             2:0] rel_queued,

    // page accounting
    output wire                  took_valid,
    output wire [`LMF_CTX_W-1:0] took_ctx,
    output wire [           3:0] took_count,
    output wire                  gave_valid,
    output wire [`LMF_CTX_W-1:0] gave_ctx,
    output wire [           3:0] gave_count,

    // committed flags
    input wire                      commit_set_valid,
    // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_MMU_VER_W-1:0] commit_set_version,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      commit_clear_valid,
    // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_MMU_VER_W-1:0] commit_clear_version,
    /* verilator lint_on UNUSEDSIGNAL */

    // owner lookup
    input  wire                   own_req_valid,
    input  wire [`LMF_PAGE_W-1:0] own_req_page,
    output wire                   own_rsp_valid,
    output wire [ `LMF_CTX_W-1:0] own_rsp_ctx,
    output wire                   own_rsp_committed,
    output wire                   own_rsp_owned,

    output wire [11:0] free_pages,
    output wire        fatal_event
);

  localparam LISTS = 8;  // free lists and owner banks
  localparam CTX_W = `LMF_CTX_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam ROWS = PAGES / LISTS;
  localparam ROW_W = PAGE_IDX_W - 3;
  localparam FREE_CODE_W = PAGE_IDX_W + 7;
  localparam OWNER_W = 1 + CTX_W + VER_W;
  localparam OWNER_CODE_W = OWNER_W + 7;
  localparam REL_W = CTX_W + 3 + 8 * PAGE_IDX_W;
  localparam REL_DEPTH = 4;
  localparam VER_IDX_W = $clog2(VERSIONS);
  localparam FREE_W = 12;
  localparam integer ROWS_LAST = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = ROWS_LAST[ROW_W-1:0];
  localparam [ROW_W-1:0] ROW_ONE = 1;

  genvar lane;
  integer             i;
  integer             j;

  // INIT FILL
  // Free FIFO r starts with every page whose low three bits are r, and every owner row is cleared.
  // A FIFO takes nothing in its first cycle out of reset, so each row waits for all eight to be ready.
  reg     [ROW_W-1:0] init_row_reg;
  reg                 init_busy_reg;
  wire    [LISTS-1:0] lane_ready;
  wire                init_push = init_busy_reg && (&lane_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_row_reg  <= {ROW_W{1'b0}};
      init_busy_reg <= 1'b1;
    end else if (init_push) begin
      init_row_reg <= init_row_reg + ROW_ONE;
      if (init_row_reg == LAST_ROW) init_busy_reg <= 1'b0;
    end
  end

  assign init_done = !init_busy_reg;

  // FREE FIFOS
  wire [      LISTS-1:0] head_valid;
  wire [FREE_CODE_W-1:0] head_code  [0:LISTS-1];
  wire [ PAGE_IDX_W-1:0] head_page  [0:LISTS-1];
  wire [      LISTS-1:0] head_bad;
  wire [        ROW_W:0] lane_count [0:LISTS-1];
  reg  [      LISTS-1:0] push;
  reg  [ PAGE_IDX_W-1:0] push_page  [0:LISTS-1];
  wire [FREE_CODE_W-1:0] push_code  [0:LISTS-1];
  reg  [      LISTS-1:0] pop;

  generate
    for (lane = 0; lane < LISTS; lane = lane + 1) begin : g_free
      wire unused_corrected;

      lmf_mmu_ecc_enc #(
          .WIDTH(PAGE_IDX_W)
      ) u_enc (
          .data(push_page[lane]),
          .code(push_code[lane])
      );

      lmf_fifo #(
          .WIDTH(FREE_CODE_W),
          .DEPTH(ROWS)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push[lane]),
          .s_ready(lane_ready[lane]),
          .s_data (push_code[lane]),
          .m_valid(head_valid[lane]),
          .m_ready(pop[lane]),
          .m_data (head_code[lane]),
          .count  (lane_count[lane])
      );

      lmf_mmu_ecc_dec #(
          .WIDTH(PAGE_IDX_W)
      ) u_dec (
          .code         (head_code[lane]),
          .data         (head_page[lane]),
          .corrected    (unused_corrected),
          .uncorrectable(head_bad[lane])
      );
    end
  endgenerate

  // RELEASE QUEUE
  wire             relq_valid;
  wire [REL_W-1:0] relq_data;
  wire             relq_pop;
  wire [      2:0] relq_count;

  lmf_fifo #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_relq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rel_valid),
      .s_ready(rel_ready),
      .s_data ({rel_ctx, rel_last, rel_pages}),
      .m_valid(relq_valid),
      .m_ready(relq_pop),
      .m_data (relq_data),
      .count  (relq_count)
  );

  assign rel_queued = relq_count;

  wire [     CTX_W-1:0] relq_ctx = relq_data[REL_W-1-:CTX_W];
  wire [           2:0] relq_last = relq_data[8*PAGE_IDX_W+:3];
  wire [PAGE_IDX_W-1:0] relq_page                              [0:LISTS-1];

  generate
    for (lane = 0; lane < LISTS; lane = lane + 1) begin : g_relq_page
      assign relq_page[lane] = relq_data[lane*PAGE_IDX_W+:PAGE_IDX_W];
    end
  endgenerate

  // ALLOCATION PICK
  // The largest FIFOs are taken first, which keeps the eight residues balanced. Rank r of a
  // picked FIFO places its page in block entry got + r.
  reg  [           3:0] got_reg;
  reg  [PAGE_IDX_W-1:0] got_page_reg   [0:LISTS-1];
  reg                   alloc_done_reg;
  wire                  alloc_busy;
  wire [           3:0] alloc_need;
  reg  [       ROW_W:0] effective      [0:LISTS-1];
  reg  [           2:0] rank           [0:LISTS-1];
  reg  [     LISTS-1:0] pick;
  reg  [     LISTS-1:0] pick_good;
  reg  [           3:0] good_count;
  reg                   alloc_step;

  assign alloc_busy = alloc_valid && !alloc_done_reg && !init_busy_reg;
  assign alloc_need = alloc_count - got_reg;

  always @* begin
    for (i = 0; i < LISTS; i = i + 1) begin
      effective[i] = head_valid[i] ? lane_count[i] : {(ROW_W + 1) {1'b0}};
    end
    good_count = 4'd0;
    for (i = 0; i < LISTS; i = i + 1) begin
      rank[i] = 3'd0;
      for (j = 0; j < LISTS; j = j + 1) begin
        if ((j != i) && ((effective[j] > effective[i]) || ((effective[j] == effective[i]) && (j < i)))) begin
          rank[i] = rank[i] + 3'd1;
        end
      end
      pick[i] = alloc_busy && head_valid[i] && ({1'b0, rank[i]} < alloc_need);
      pick_good[i] = pick[i] && !head_bad[i];
      good_count = good_count + {3'd0, pick_good[i]};
    end
    alloc_step = |pick;
  end

  // A head with a double error is dropped on its own, and the good heads wait for the next cycle,
  // so a block never has a gap.
  wire any_bad_pick = |(pick & head_bad);
  wire [LISTS-1:0] take = any_bad_pick ? (pick & head_bad) : pick;
  wire [3:0] took_now = any_bad_pick ? 4'd0 : good_count;
  wire alloc_finish = alloc_busy && !any_bad_pick && (good_count == alloc_need) && alloc_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      got_reg        <= 4'd0;
      alloc_done_reg <= 1'b0;
    end else begin
      alloc_done_reg <= alloc_finish;
      if (alloc_finish) begin
        got_reg <= 4'd0;
      end else if (alloc_busy) begin
        got_reg <= got_reg + took_now;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LISTS; i = i + 1) got_page_reg[i] <= {PAGE_IDX_W{1'b0}};
    end else begin
      // Entries past the block's page count read as zero.
      if (alloc_done_reg) begin
        for (i = 0; i < LISTS; i = i + 1) got_page_reg[i] <= {PAGE_IDX_W{1'b0}};
      end
      for (i = 0; i < LISTS; i = i + 1) begin
        if (take[i] && !any_bad_pick) begin
          got_page_reg[got_reg[2:0]+rank[i]] <= head_page[i];
        end
      end
    end
  end

  generate
    for (lane = 0; lane < LISTS; lane = lane + 1) begin : g_alloc_pages
      assign alloc_pages[lane*PAGE_IDX_W+:PAGE_IDX_W] = got_page_reg[lane];
    end
  endgenerate

  assign alloc_done = alloc_done_reg;

  // RELEASE PUSH
  // Two pages of one block can share a residue when the block was filled over several cycles.
  // Only the first page of each residue goes this cycle, and the rest follow.
  reg  [LISTS-1:0] rel_sent_reg;
  reg  [LISTS-1:0] rel_pending;
  reg  [LISTS-1:0] rel_select;
  reg  [      3:0] rel_count;
  wire             rel_step = relq_valid && !init_busy_reg && !alloc_step;

  always @* begin
    for (i = 0; i < LISTS; i = i + 1) begin
      rel_pending[i] = relq_valid && (i[2:0] <= relq_last) && !rel_sent_reg[i];
    end
    rel_count = 4'd0;
    for (i = 0; i < LISTS; i = i + 1) begin
      rel_select[i] = rel_pending[i];
      for (j = 0; j < i; j = j + 1) begin
        if (rel_pending[j] && (relq_page[j][2:0] == relq_page[i][2:0])) rel_select[i] = 1'b0;
      end
      rel_count = rel_count + {3'd0, rel_select[i]};
    end
  end

  assign relq_pop = rel_step && ((rel_pending & ~rel_select) == {LISTS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_sent_reg <= {LISTS{1'b0}};
    end else if (rel_step) begin
      rel_sent_reg <= relq_pop ? {LISTS{1'b0}} : (rel_sent_reg | rel_select);
    end
  end

  // FIFO AND OWNER PORTS
  reg  [       LISTS-1:0] owner_we;
  reg  [       ROW_W-1:0] owner_waddr[0:LISTS-1];
  reg  [     OWNER_W-1:0] owner_wdata[0:LISTS-1];
  wire [OWNER_CODE_W-1:0] owner_wcode[0:LISTS-1];

  always @* begin
    for (i = 0; i < LISTS; i = i + 1) begin
      push[i]        = 1'b0;
      push_page[i]   = {PAGE_IDX_W{1'b0}};
      pop[i]         = 1'b0;
      owner_we[i]    = 1'b0;
      owner_waddr[i] = {ROW_W{1'b0}};
      owner_wdata[i] = {OWNER_W{1'b0}};
    end
    if (init_busy_reg) begin
      for (i = 0; i < LISTS; i = i + 1) begin
        push[i]        = init_push;
        push_page[i]   = {init_row_reg, i[2:0]};
        owner_we[i]    = init_push;
        owner_waddr[i] = init_row_reg;
      end
    end else if (alloc_step) begin
      for (i = 0; i < LISTS; i = i + 1) begin
        pop[i] = take[i];
        if (take[i] && !head_bad[i]) begin
          owner_we[i]    = 1'b1;
          owner_waddr[i] = head_page[i][PAGE_IDX_W-1:3];
          owner_wdata[i] = {1'b1, alloc_ctx, alloc_version};
        end
      end
    end else if (rel_step) begin
      for (j = 0; j < LISTS; j = j + 1) begin
        if (rel_select[j]) begin
          push[relq_page[j][2:0]]        = 1'b1;
          push_page[relq_page[j][2:0]]   = relq_page[j];
          owner_we[relq_page[j][2:0]]    = 1'b1;
          owner_waddr[relq_page[j][2:0]] = relq_page[j][PAGE_IDX_W-1:3];
        end
      end
    end
  end

  // PAGE ACCOUNTING
  reg [FREE_W-1:0] free_reg;
  reg [       3:0] push_total;
  reg [       3:0] pop_total;

  always @* begin
    push_total = 4'd0;
    pop_total  = 4'd0;
    for (i = 0; i < LISTS; i = i + 1) begin
      push_total = push_total + {3'd0, push[i]};
      pop_total  = pop_total + {3'd0, pop[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {FREE_W{1'b0}};
    end else begin
      free_reg <= free_reg + {8'd0, push_total} - {8'd0, pop_total};
    end
  end

  assign free_pages = free_reg;
  assign took_valid = alloc_step && (took_now != 4'd0);
  assign took_ctx   = alloc_ctx;
  assign took_count = took_now;
  assign gave_valid = rel_step;
  assign gave_ctx   = relq_ctx;
  assign gave_count = rel_count;

  // COMMITTED FLAGS
  reg [VERSIONS-1:0] committed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg <= {VERSIONS{1'b0}};
    end else begin
      if (commit_clear_valid) committed_reg[commit_clear_version[VER_IDX_W-1:0]] <= 1'b0;
      if (commit_set_valid) committed_reg[commit_set_version[VER_IDX_W-1:0]] <= 1'b1;
    end
  end

  // OWNER TABLE
  wire [OWNER_CODE_W-1:0] owner_rcode                               [0:LISTS-1];
  wire                    lookup_hit;
  wire [             2:0] lookup_lane = own_req_page[2:0];
  wire [       ROW_W-1:0] lookup_row = own_req_page[PAGE_IDX_W-1:3];

  generate
    if (`LMF_PAGE_W > PAGE_IDX_W) begin : g_range
      assign lookup_hit = (own_req_page[`LMF_PAGE_W-1:PAGE_IDX_W] == {(`LMF_PAGE_W - PAGE_IDX_W) {1'b0}});
    end else begin : g_full
      assign lookup_hit = 1'b1;
    end
  endgenerate

  generate
    for (lane = 0; lane < LISTS; lane = lane + 1) begin : g_owner
      lmf_mmu_ecc_enc #(
          .WIDTH(OWNER_W)
      ) u_enc (
          .data(owner_wdata[lane]),
          .code(owner_wcode[lane])
      );

      lmf_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(OWNER_CODE_W)
      ) u_ram (
          .clk  (clk),
          .re   (own_req_valid && lookup_hit && !init_busy_reg && (lookup_lane == lane)),
          .raddr(lookup_row),
          .rdata(owner_rcode[lane]),
          .we   (owner_we[lane]),
          .waddr(owner_waddr[lane]),
          .wdata(owner_wcode[lane])
      );
    end
  endgenerate

  // OWNER LOOKUP
  reg                lookup_valid_reg;
  reg                lookup_read_reg;
  reg  [        2:0] lookup_lane_reg;
  wire [OWNER_W-1:0] lookup_entry;
  wire               lookup_bad;
  wire               unused_lookup_corrected;
  reg                rsp_valid_reg;
  reg  [  CTX_W-1:0] rsp_ctx_reg;
  reg                rsp_committed_reg;
  reg                rsp_owned_reg;

  wire [OWNER_W-1:0] lookup_ram_entry;
  wire               lookup_ram_bad;

  lmf_mmu_ecc_dec #(
      .WIDTH(OWNER_W)
  ) u_owner_dec (
      .code         (owner_rcode[lookup_lane_reg]),
      .data         (lookup_ram_entry),
      .corrected    (unused_lookup_corrected),
      .uncorrectable(lookup_ram_bad)
  );

  // A lookup on the row being written in the same cycle reads an undefined word from the macro,
  // so it takes the written entry instead.
  reg lookup_fwd_reg;
  reg [OWNER_W-1:0] lookup_fwd_entry_reg;
  wire lookup_collides = owner_we[lookup_lane] && (owner_waddr[lookup_lane] == lookup_row);

  assign lookup_entry = lookup_fwd_reg ? lookup_fwd_entry_reg : lookup_ram_entry;
  assign lookup_bad   = !lookup_fwd_reg && lookup_ram_bad;

  wire lookup_owned = lookup_read_reg && !lookup_bad && lookup_entry[OWNER_W-1];
  // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VER_W-1:0] lookup_version = lookup_entry[VER_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg     <= 1'b0;
      lookup_read_reg      <= 1'b0;
      lookup_lane_reg      <= 3'd0;
      lookup_fwd_reg       <= 1'b0;
      lookup_fwd_entry_reg <= {OWNER_W{1'b0}};
      rsp_valid_reg        <= 1'b0;
      rsp_ctx_reg          <= {CTX_W{1'b0}};
      rsp_committed_reg    <= 1'b0;
      rsp_owned_reg        <= 1'b0;
    end else begin
      lookup_valid_reg     <= own_req_valid;
      lookup_read_reg      <= own_req_valid && lookup_hit && !init_busy_reg;
      lookup_lane_reg      <= lookup_lane;
      lookup_fwd_reg       <= lookup_collides;
      lookup_fwd_entry_reg <= owner_wdata[lookup_lane];
      rsp_valid_reg        <= lookup_valid_reg;
      rsp_owned_reg        <= lookup_owned;
      rsp_ctx_reg          <= lookup_owned ? lookup_entry[VER_W+:CTX_W] : {CTX_W{1'b0}};
      rsp_committed_reg    <= lookup_owned && committed_reg[lookup_version[VER_IDX_W-1:0]];
    end
  end

  assign own_rsp_valid     = rsp_valid_reg;
  assign own_rsp_ctx       = rsp_ctx_reg;
  assign own_rsp_committed = rsp_committed_reg;
  assign own_rsp_owned     = rsp_owned_reg;

  // FATAL ERRORS
  assign fatal_event       = (alloc_step && any_bad_pick) || (lookup_read_reg && lookup_bad);

endmodule
