// Page pipeline: operand block translation for the six unit ports, destination allocation and version release.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_xlt #(
    parameter PAGES = 2048,
    parameter LANES = 256,
    parameter VERSIONS = 3072,
    parameter PAGE_IDX_W = $clog2(PAGES)
) (
    input wire clk,
    input wire rst_n,

    input wire init_done,

    // unit ports
    input  wire [                             `LMF_XLT_PORTS-1:0] xlt_req_valid,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_req_ready,
    input  wire [                  `LMF_XLT_PORTS*`LMF_TAG_W-1:0] xlt_req_tag,
    input  wire [                 `LMF_XLT_PORTS*`LMF_OPND_W-1:0] xlt_req_opnd,
    input  wire [                  `LMF_XLT_PORTS*`LMF_CNT_W-1:0] xlt_req_limb,
    input  wire [            `LMF_XLT_PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_valid,
    output wire [`LMF_XLT_PORTS*`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_err,

    // slot record
    input  wire [`LMF_WINDOW*`LMF_MMU_SLOT_STATE_W-1:0] slot_state_flat,
    input  wire [           `LMF_WINDOW*`LMF_CTX_W-1:0] slot_ctx_flat,
    input  wire [          `LMF_WINDOW*`LMF_LOGN_W-1:0] slot_logn_flat,
    input  wire [                      `LMF_WINDOW-1:0] slot_free_flat,
    input  wire [   `LMF_WINDOW*5*`LMF_MMU_COUNT_W-1:0] slot_counts_flat,
    input  wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] slot_charge_flat,
    input  wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] slot_alloc_flat,
    output wire                                         grow_valid,
    output wire [                       `LMF_TAG_W-1:0] grow_tag,
    output wire [                                  3:0] grow_count,

    // bind table and directory writes from the control pipeline
    input wire                      bt_wr_valid,
    input wire [              10:0] bt_wr_addr,
    input wire [              19:0] bt_wr_code,
    input wire                      dclr_valid,
    // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_MMU_VER_W-1:0] dclr_version,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `LMF_CTX_W-1:0] dclr_ctx,

    // versions to release
    input  wire                      relq_valid,
    output wire                      relq_ready,
    input  wire [`LMF_MMU_VER_W-1:0] relq_version,

    // page pool
    output wire                      alloc_valid,
    output wire [               3:0] alloc_count,
    output wire [    `LMF_CTX_W-1:0] alloc_ctx,
    output wire [`LMF_MMU_VER_W-1:0] alloc_version,
    input  wire                      alloc_done,
    input  wire [  8*PAGE_IDX_W-1:0] alloc_pages,
    output wire                      prel_valid,
    output wire [    `LMF_CTX_W-1:0] prel_ctx,
    output wire [               2:0] prel_last,
    output wire [  8*PAGE_IDX_W-1:0] prel_pages,
    input  wire [               2:0] prel_queued,

    // a version has been walked and its number can be reused
    output wire                      vdone_valid,
    output wire [`LMF_MMU_VER_W-1:0] vdone_version,
    output wire [    `LMF_CTX_W-1:0] vdone_ctx,

    output wire                  flt_event,
    output wire [`LMF_CTX_W-1:0] flt_event_ctx,
    output wire [          31:0] flt_event_info,
    output wire                  fatal_event
);

  localparam PORT_W = 3;
  localparam TAG_W = `LMF_TAG_W;
  localparam CTX_W = `LMF_CTX_W;
  localparam OPND_W = `LMF_OPND_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam BLOCK_W = `LMF_BLOCK_IDX_W;
  localparam LOGN_W = `LMF_LOGN_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam COUNT_W = `LMF_MMU_COUNT_W;
  localparam NEED_W = `LMF_MMU_NEED_W;
  localparam BP = `LMF_BLOCK_PAGES;
  localparam REQ_W = TAG_W + OPND_W + CNT_W + BLOCK_W;
  localparam integer PAGE_WORDS_LOG = $clog2(4 * LANES);
  localparam [LOGN_W-1:0] PAGE_LOG = PAGE_WORDS_LOG[LOGN_W-1:0];
  localparam LIMB_BLOCKS_MAX = 1 << (`LMF_LOGN_MAX - PAGE_WORDS_LOG - 3);
  localparam DIR_SLOTS = (LIMB_BLOCKS_MAX < PAGES / BP) ? LIMB_BLOCKS_MAX : PAGES / BP;
  localparam DIR_IDX_W = (DIR_SLOTS > 1) ? $clog2(DIR_SLOTS) : 1;
  localparam DIR_W = CTX_W + DIR_SLOTS * (1 + PAGE_IDX_W);
  localparam DIR_CODE_W = DIR_W + 7 * ((DIR_W + 31) / 32);
  localparam BLOCK_ROW_W = 3 + (BP - 1) * PAGE_IDX_W;
  localparam BLOCK_CODE_W = BLOCK_ROW_W + 7 * ((BLOCK_ROW_W + 31) / 32);
  localparam BT_DEPTH = `LMF_WINDOW * `LMF_MMU_OPNDS * 8;
  localparam PREL_DEPTH = 4;
  localparam VER_IDX_W = $clog2(VERSIONS);
  localparam integer DIR_SLOTS_INDEX = DIR_SLOTS;
  localparam [BLOCK_W:0] DIR_SLOTS_VALUE = DIR_SLOTS_INDEX[BLOCK_W:0];

  localparam [1:0] A_NONE = 2'd0;
  localparam [1:0] A_WAIT = 2'd1;
  localparam [1:0] A_WRITE = 2'd2;
  localparam [1:0] A_SETTLE = 2'd3;

  integer i;
  genvar p;

  // ARBITRATION
  // Releases take every other turn when ports are waiting, so a kill is not starved by traffic.
  wire              any_port;
  wire [PORT_W-1:0] grant_port;
  wire [ REQ_W-1:0] grant_data;
  reg               rel_turn_reg;
  reg               a_valid_reg;
  wire              a_advance;
  wire              pick_rel = relq_valid && (!any_port || rel_turn_reg);
  wire              load_a = init_done && (!a_valid_reg || a_advance) && (relq_valid || any_port);
  wire              load_rel = load_a && pick_rel;
  wire              load_xlt = load_a && !pick_rel;

  assign relq_ready = load_rel;

  // STAGE A: SLOT CHECK
  reg               a_rel_reg;
  reg [ PORT_W-1:0] a_port_reg;
  reg [  TAG_W-1:0] a_tag_reg;
  reg [ OPND_W-1:0] a_opnd_reg;
  reg [  CNT_W-1:0] a_limb_reg;
  reg [BLOCK_W-1:0] a_block_reg;
  reg [  VER_W-1:0] a_version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg   <= 1'b0;
      a_rel_reg     <= 1'b0;
      a_port_reg    <= {PORT_W{1'b0}};
      a_tag_reg     <= {TAG_W{1'b0}};
      a_opnd_reg    <= {OPND_W{1'b0}};
      a_limb_reg    <= {CNT_W{1'b0}};
      a_block_reg   <= {BLOCK_W{1'b0}};
      a_version_reg <= {VER_W{1'b0}};
      rel_turn_reg  <= 1'b0;
    end else begin
      if (load_a) begin
        a_valid_reg <= 1'b1;
        a_rel_reg <= pick_rel;
        a_port_reg <= grant_port;
        {a_tag_reg, a_opnd_reg, a_limb_reg, a_block_reg} <= pick_rel ? {REQ_W{1'b0}} : grant_data;
        a_version_reg <= relq_version;
      end else if (a_advance) begin
        a_valid_reg <= 1'b0;
      end
      if (load_rel) rel_turn_reg <= 1'b0;
      else if (load_xlt) rel_turn_reg <= 1'b1;
    end
  end

  wire [STATE_W-1:0] a_state = slot_state_flat[a_tag_reg*STATE_W+:STATE_W];
  wire [CTX_W-1:0] a_ctx = slot_ctx_flat[a_tag_reg*CTX_W+:CTX_W];
  wire [LOGN_W-1:0] a_logn = slot_logn_flat[a_tag_reg*LOGN_W+:LOGN_W];
  wire a_free = slot_free_flat[a_tag_reg];
  wire [5*COUNT_W-1:0] a_counts = slot_counts_flat[a_tag_reg*5*COUNT_W+:5*COUNT_W];
  wire [NEED_W-1:0] a_charge = slot_charge_flat[a_tag_reg*NEED_W+:NEED_W];
  wire [NEED_W-1:0] a_alloc = slot_alloc_flat[a_tag_reg*NEED_W+:NEED_W];
  wire a_opnd_ok = (a_opnd_reg <= `LMF_OPND_SCRATCH);
  wire [OPND_W-1:0] a_opnd_index = a_opnd_ok ? a_opnd_reg : {OPND_W{1'b0}};
  wire [COUNT_W-1:0] a_count_raw = a_counts[a_opnd_index*COUNT_W+:COUNT_W];
  wire [ COUNT_W-1:0] a_count = (!a_opnd_ok || (a_free && (a_opnd_reg == `LMF_OPND_DST))) ? {COUNT_W{1'b0}} :
      a_count_raw;
  wire [LOGN_W-1:0] a_shift = (a_logn > PAGE_LOG) ? (a_logn - PAGE_LOG) : {LOGN_W{1'b0}};
  wire [3:0] a_k = (a_shift >= 3) ? 4'd8 : (4'd1 << a_shift[1:0]);
  wire [LOGN_W-1:0] a_block_shift = (a_shift >= 3) ? (a_shift - 3) : {LOGN_W{1'b0}};
  wire                a_block_ok = ((a_block_reg >> a_block_shift) == {BLOCK_W{1'b0}}) && ({1'b0, a_block_reg} < DIR_SLOTS_VALUE);
  wire a_write = (a_opnd_reg == `LMF_OPND_DST) || (a_opnd_reg == `LMF_OPND_SCRATCH);
  wire a_charge_ok = ({a_alloc} + {{(NEED_W - 4) {1'b0}}, a_k}) <= a_charge;
  wire a_ok = (a_state == `LMF_MMU_SLOT_BOUND) && ({1'b0, a_limb_reg} < a_count) && a_block_ok;

  wire [10:0] a_bt_addr = {1'b0, a_tag_reg, 5'd0} + {3'd0, a_tag_reg, 3'd0} + {5'd0, a_opnd_index, 3'd0} +
      {8'd0, a_limb_reg};

  // STAGE B: BIND TABLE
  reg b_valid_reg;
  reg b_rel_reg;
  reg [PORT_W-1:0] b_port_reg;
  reg [TAG_W-1:0] b_tag_reg;
  reg [BLOCK_W-1:0] b_block_reg;
  reg [VER_W-1:0] b_version_reg;
  reg b_ok_reg;
  reg b_write_reg;
  reg b_charge_ok_reg;
  reg [3:0] b_k_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  wire b_advance;
  wire [19:0] bt_rcode;

  assign a_advance = a_valid_reg && (!b_valid_reg || b_advance);

  lmf_ram_1r1w #(
      .DEPTH(BT_DEPTH),
      .WIDTH(20)
  ) u_bt (
      .clk  (clk),
      .re   (a_advance && !a_rel_reg),
      .raddr(a_bt_addr),
      .rdata(bt_rcode),
      .we   (bt_wr_valid),
      .waddr(bt_wr_addr),
      .wdata(bt_wr_code)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg     <= 1'b0;
      b_rel_reg       <= 1'b0;
      b_port_reg      <= {PORT_W{1'b0}};
      b_tag_reg       <= {TAG_W{1'b0}};
      b_block_reg     <= {BLOCK_W{1'b0}};
      b_version_reg   <= {VER_W{1'b0}};
      b_ok_reg        <= 1'b0;
      b_write_reg     <= 1'b0;
      b_charge_ok_reg <= 1'b0;
      b_k_reg         <= 4'd0;
      b_ctx_reg       <= {CTX_W{1'b0}};
    end else begin
      if (a_advance) begin
        b_valid_reg     <= 1'b1;
        b_rel_reg       <= a_rel_reg;
        b_port_reg      <= a_port_reg;
        b_tag_reg       <= a_tag_reg;
        b_block_reg     <= a_block_reg;
        b_version_reg   <= a_version_reg;
        b_ok_reg        <= a_ok;
        b_write_reg     <= a_write;
        b_charge_ok_reg <= a_charge_ok;
        b_k_reg         <= a_k;
        b_ctx_reg       <= a_ctx;
      end else if (b_advance) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  wire [VER_W:0] bt_entry;
  wire           bt_bad_raw;
  wire           unused_bt_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(VER_W + 1)
  ) u_bt_dec (
      .code         (bt_rcode),
      .data         (bt_entry),
      .corrected    (unused_bt_corrected),
      .uncorrectable(bt_bad_raw)
  );

  wire               bt_bad = b_valid_reg && !b_rel_reg && b_ok_reg && bt_bad_raw;
  wire               b_err = !b_rel_reg && (!b_ok_reg || bt_bad || !bt_entry[VER_W]);
  wire [  VER_W-1:0] b_version = b_rel_reg ? b_version_reg : bt_entry[VER_W-1:0];

  // STAGE V: VERSION
  // The bound version is registered before it addresses the directory, whose address pins span
  // every bank of the RAM.
  reg                v_valid_reg;
  reg                v_rel_reg;
  reg  [ PORT_W-1:0] v_port_reg;
  reg  [  TAG_W-1:0] v_tag_reg;
  reg  [BLOCK_W-1:0] v_block_reg;
  reg  [  VER_W-1:0] v_version_reg;
  reg                v_err_reg;
  reg                v_write_reg;
  reg                v_charge_ok_reg;
  reg  [        3:0] v_k_reg;
  reg  [  CTX_W-1:0] v_ctx_reg;
  wire               v_advance;

  assign b_advance = b_valid_reg && (!v_valid_reg || v_advance);

  always @(posedge clk) begin
    if (!rst_n) begin
      v_valid_reg     <= 1'b0;
      v_rel_reg       <= 1'b0;
      v_port_reg      <= {PORT_W{1'b0}};
      v_tag_reg       <= {TAG_W{1'b0}};
      v_block_reg     <= {BLOCK_W{1'b0}};
      v_version_reg   <= {VER_W{1'b0}};
      v_err_reg       <= 1'b0;
      v_write_reg     <= 1'b0;
      v_charge_ok_reg <= 1'b0;
      v_k_reg         <= 4'd0;
      v_ctx_reg       <= {CTX_W{1'b0}};
    end else begin
      if (b_advance) begin
        v_valid_reg     <= 1'b1;
        v_rel_reg       <= b_rel_reg;
        v_port_reg      <= b_port_reg;
        v_tag_reg       <= b_tag_reg;
        v_block_reg     <= b_block_reg;
        v_version_reg   <= b_version;
        v_err_reg       <= b_err;
        v_write_reg     <= b_write_reg;
        v_charge_ok_reg <= b_charge_ok_reg;
        v_k_reg         <= b_k_reg;
        v_ctx_reg       <= b_ctx_reg;
      end else if (v_advance) begin
        v_valid_reg <= 1'b0;
      end
    end
  end

  // STAGE C: DIRECTORY READ
  // The row is decoded here and registered for stage R, so the hold decisions of stage R come from
  // registers and the stall that reaches the port arbiter stays short.
  reg                   c_valid_reg;
  reg                   c_rel_reg;
  reg  [    PORT_W-1:0] c_port_reg;
  reg  [     TAG_W-1:0] c_tag_reg;
  reg  [   BLOCK_W-1:0] c_block_reg;
  reg  [     VER_W-1:0] c_version_reg;
  reg                   c_err_reg;
  reg                   c_write_reg;
  reg                   c_charge_ok_reg;
  reg  [           3:0] c_k_reg;
  reg  [     CTX_W-1:0] c_ctx_reg;
  wire                  c_advance;
  wire                  r_advance;
  reg                   r_valid_reg;
  wire [DIR_CODE_W-1:0] dir_rcode;

  assign c_advance = c_valid_reg && (!r_valid_reg || r_advance);
  assign v_advance = v_valid_reg && (!c_valid_reg || c_advance);

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg     <= 1'b0;
      c_rel_reg       <= 1'b0;
      c_port_reg      <= {PORT_W{1'b0}};
      c_tag_reg       <= {TAG_W{1'b0}};
      c_block_reg     <= {BLOCK_W{1'b0}};
      c_version_reg   <= {VER_W{1'b0}};
      c_err_reg       <= 1'b0;
      c_write_reg     <= 1'b0;
      c_charge_ok_reg <= 1'b0;
      c_k_reg         <= 4'd0;
      c_ctx_reg       <= {CTX_W{1'b0}};
    end else begin
      if (v_advance) begin
        c_valid_reg     <= 1'b1;
        c_rel_reg       <= v_rel_reg;
        c_port_reg      <= v_port_reg;
        c_tag_reg       <= v_tag_reg;
        c_block_reg     <= v_block_reg;
        c_version_reg   <= v_version_reg;
        c_err_reg       <= v_err_reg;
        c_write_reg     <= v_write_reg;
        c_charge_ok_reg <= v_charge_ok_reg;
        c_k_reg         <= v_k_reg;
        c_ctx_reg       <= v_ctx_reg;
      end else if (c_advance) begin
        c_valid_reg <= 1'b0;
      end
    end
  end

  wire [DIR_W-1:0] dir_row;
  wire             dir_bad_raw;
  wire             unused_dir_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(DIR_W)
  ) u_dir_dec (
      .code         (dir_rcode),
      .data         (dir_row),
      .corrected    (unused_dir_corrected),
      .uncorrectable(dir_bad_raw)
  );

  // Last allocation write. A request can read its row while the request ahead of it in stage R is
  // still allocating a block of the same version, so the row that stage R wrote replaces the one
  // read. A clear of that version for its next use ends the match.
  reg                     fwd_valid_reg;
  reg  [       VER_W-1:0] fwd_version_reg;
  reg  [       DIR_W-1:0] fwd_row_reg;
  wire                    fwd_hit = fwd_valid_reg && (fwd_version_reg == c_version_reg);
  wire [       DIR_W-1:0] c_row = fwd_hit ? fwd_row_reg : dir_row;
  wire                    c_dir_bad = (c_rel_reg || !c_err_reg) && !fwd_hit && dir_bad_raw;

  // STAGE R: DIRECTORY ROW
  reg                     r_rel_reg;
  reg  [      PORT_W-1:0] r_port_reg;
  reg  [       TAG_W-1:0] r_tag_reg;
  // Bits above the directory index were checked against the limb size in stage A.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     BLOCK_W-1:0] r_block_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       VER_W-1:0] r_version_reg;
  reg                     r_err_reg;
  reg                     r_write_reg;
  reg                     r_charge_ok_reg;
  reg  [             3:0] r_k_reg;
  reg  [       CTX_W-1:0] r_ctx_reg;
  reg  [             1:0] r_alloc_reg;
  reg  [   DIR_SLOTS-1:0] r_sent_reg;
  reg  [8*PAGE_IDX_W-1:0] r_pages_reg;
  reg  [       DIR_W-1:0] r_row_reg;
  reg                     r_dir_bad_reg;


  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg     <= 1'b0;
      r_rel_reg       <= 1'b0;
      r_port_reg      <= {PORT_W{1'b0}};
      r_tag_reg       <= {TAG_W{1'b0}};
      r_block_reg     <= {BLOCK_W{1'b0}};
      r_version_reg   <= {VER_W{1'b0}};
      r_err_reg       <= 1'b0;
      r_write_reg     <= 1'b0;
      r_charge_ok_reg <= 1'b0;
      r_k_reg         <= 4'd0;
      r_ctx_reg       <= {CTX_W{1'b0}};
      r_row_reg       <= {DIR_W{1'b0}};
      r_dir_bad_reg   <= 1'b0;
    end else begin
      if (c_advance) begin
        r_valid_reg     <= 1'b1;
        r_rel_reg       <= c_rel_reg;
        r_port_reg      <= c_port_reg;
        r_tag_reg       <= c_tag_reg;
        r_block_reg     <= c_block_reg;
        r_version_reg   <= c_version_reg;
        r_err_reg       <= c_err_reg;
        r_write_reg     <= c_write_reg;
        r_charge_ok_reg <= c_charge_ok_reg;
        r_k_reg         <= c_k_reg;
        r_ctx_reg       <= c_ctx_reg;
        r_row_reg       <= c_row;
        r_dir_bad_reg   <= c_dir_bad;
      end else if (r_advance) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  wire [     CTX_W-1:0] row_ctx = r_row_reg[DIR_W-1-:CTX_W];
  wire [ DIR_SLOTS-1:0] row_mask = r_row_reg[DIR_SLOTS*PAGE_IDX_W+:DIR_SLOTS];
  wire [PAGE_IDX_W-1:0] row_entry                                             [0:DIR_SLOTS-1];
  generate
    for (p = 0; p < DIR_SLOTS; p = p + 1) begin : g_row
      assign row_entry[p] = r_row_reg[p*PAGE_IDX_W+:PAGE_IDX_W];
    end
  endgenerate

  wire [DIR_IDX_W-1:0] r_slot = r_block_reg[DIR_IDX_W-1:0];
  wire r_dir_bad = r_valid_reg && r_dir_bad_reg;
  wire r_hit = row_mask[r_slot];
  wire r_needs_alloc = !r_err_reg && !r_dir_bad && !r_hit && r_write_reg && r_charge_ok_reg;
  wire r_xerr = r_err_reg || r_dir_bad || (!r_hit && !r_needs_alloc);

  // release walk over the directory
  wire [DIR_SLOTS-1:0] r_remaining = r_dir_bad ? {DIR_SLOTS{1'b0}} : (row_mask & ~r_sent_reg);
  wire [DIR_SLOTS-1:0] r_lowest = r_remaining & (~r_remaining + {{(DIR_SLOTS - 1) {1'b0}}, 1'b1});
  reg [DIR_IDX_W-1:0] r_lowest_index;
  always @* begin
    r_lowest_index = {DIR_IDX_W{1'b0}};
    for (i = 0; i < DIR_SLOTS; i = i + 1) begin
      if (r_lowest[i]) r_lowest_index = i[DIR_IDX_W-1:0];
    end
  end

  reg        d_valid_reg;
  reg        d_rel_reg;
  reg        d_has_block_reg;
  wire [2:0] in_flight = {2'd0, d_valid_reg && d_rel_reg && d_has_block_reg};
  wire       prel_room = ({1'b0, prel_queued} + {1'b0, in_flight} + 4'd1) <= PREL_DEPTH;
  wire       r_rel_emit = r_valid_reg && r_rel_reg && prel_room;
  wire       r_rel_last = (r_remaining == r_lowest);

  // allocation of a destination block
  wire       r_alloc_start = r_valid_reg && !r_rel_reg && (r_alloc_reg == A_NONE) && r_needs_alloc;
  wire       r_alloc_write = (r_alloc_reg == A_WRITE) && !dclr_valid;

  assign r_advance = r_valid_reg && (r_rel_reg ? (r_rel_emit && r_rel_last) :
                                                 ((r_alloc_reg == A_SETTLE) ||
                                                  ((r_alloc_reg == A_NONE) && !r_needs_alloc)));

  always @(posedge clk) begin
    if (!rst_n) begin
      r_alloc_reg <= A_NONE;
      r_sent_reg  <= {DIR_SLOTS{1'b0}};
      r_pages_reg <= {8 * PAGE_IDX_W{1'b0}};
    end else begin
      case (r_alloc_reg)
        A_NONE:  if (r_alloc_start) r_alloc_reg <= A_WAIT;
        A_WAIT: begin
          if (alloc_done) begin
            r_alloc_reg <= A_WRITE;
            r_pages_reg <= alloc_pages;
          end
        end
        A_WRITE: if (r_alloc_write) r_alloc_reg <= A_SETTLE;
        default: r_alloc_reg <= A_NONE;
      endcase
      if (c_advance) r_sent_reg <= {DIR_SLOTS{1'b0}};
      else if (r_rel_emit) r_sent_reg <= r_sent_reg | r_lowest;
    end
  end

  assign alloc_valid   = (r_alloc_reg == A_WAIT);
  assign alloc_count   = r_k_reg;
  assign alloc_ctx     = r_ctx_reg;
  assign alloc_version = r_version_reg;
  assign grow_valid    = r_alloc_write;
  assign grow_tag      = r_tag_reg;
  assign grow_count    = r_k_reg;

  // DIRECTORY AND BLOCK WRITES
  // A new version clears its directory row first. Allocation writes wait for a cycle without a
  // clear, which the allocating request can afford since it holds the stage anyway.
  reg  [       DIR_W-1:0] dir_wdata;
  wire [  DIR_CODE_W-1:0] dir_wcode;
  reg  [ BLOCK_ROW_W-1:0] block_wdata;
  wire [BLOCK_CODE_W-1:0] block_wcode;
  wire [  PAGE_IDX_W-1:0] new_first = r_pages_reg[PAGE_IDX_W-1:0];

  always @* begin
    if (dclr_valid) begin
      dir_wdata = {DIR_W{1'b0}};
      dir_wdata[DIR_W-1-:CTX_W] = dclr_ctx;
    end else begin
      dir_wdata = r_row_reg;
      dir_wdata[DIR_SLOTS*PAGE_IDX_W+{{(32-DIR_IDX_W) {1'b0}}, r_slot}] = 1'b1;
      dir_wdata[r_slot*PAGE_IDX_W+:PAGE_IDX_W] = new_first;
    end
    block_wdata = {r_k_reg[2:0] - 3'd1, r_pages_reg[8*PAGE_IDX_W-1:PAGE_IDX_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg   <= 1'b0;
      fwd_version_reg <= {VER_W{1'b0}};
      fwd_row_reg     <= {DIR_W{1'b0}};
    end else if (r_alloc_write) begin
      fwd_valid_reg   <= 1'b1;
      fwd_version_reg <= r_version_reg;
      fwd_row_reg     <= dir_wdata;
    end else if (dclr_valid && (dclr_version == fwd_version_reg)) begin
      fwd_valid_reg <= 1'b0;
    end
  end

  lmf_mmu_ecc_enc #(
      .WIDTH(DIR_W)
  ) u_dir_enc (
      .data(dir_wdata),
      .code(dir_wcode)
  );

  lmf_ram_1r1w #(
      .DEPTH(VERSIONS),
      .WIDTH(DIR_CODE_W)
  ) u_dir (
      .clk  (clk),
      .re   (v_advance),
      .raddr(v_version_reg[VER_IDX_W-1:0]),
      .rdata(dir_rcode),
      .we   (dclr_valid || r_alloc_write),
      .waddr(dclr_valid ? dclr_version[VER_IDX_W-1:0] : r_version_reg[VER_IDX_W-1:0]),
      .wdata(dir_wcode)
  );

  lmf_mmu_ecc_enc #(
      .WIDTH(BLOCK_ROW_W)
  ) u_block_enc (
      .data(block_wdata),
      .code(block_wcode)
  );

  wire [BLOCK_CODE_W-1:0] block_rcode;
  wire [PAGE_IDX_W-1:0] r_block_first = r_rel_reg ? row_entry[r_lowest_index] : row_entry[r_slot];
  wire r_block_read = r_valid_reg && (r_rel_reg ? (r_rel_emit && (r_remaining != {DIR_SLOTS{1'b0}})) :
                                                 ((r_alloc_reg == A_NONE) && !r_needs_alloc && !r_xerr));

  lmf_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH(BLOCK_CODE_W)
  ) u_block (
      .clk  (clk),
      .re   (r_block_read),
      .raddr(r_block_first),
      .rdata(block_rcode),
      .we   (r_alloc_write),
      .waddr(new_first),
      .wdata(block_wcode)
  );

  // STAGE D: BLOCK
  reg                     d_last_reg;
  reg  [      PORT_W-1:0] d_port_reg;
  reg                     d_err_reg;
  reg  [             3:0] d_k_reg;
  reg  [       CTX_W-1:0] d_ctx_reg;
  reg  [       VER_W-1:0] d_version_reg;
  reg  [  PAGE_IDX_W-1:0] d_first_reg;
  reg                     d_bypass_reg;
  reg  [8*PAGE_IDX_W-1:0] d_pages_reg;
  wire                    r_emit = r_rel_reg ? r_rel_emit : r_advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg     <= 1'b0;
      d_rel_reg       <= 1'b0;
      d_has_block_reg <= 1'b0;
      d_last_reg      <= 1'b0;
      d_port_reg      <= {PORT_W{1'b0}};
      d_err_reg       <= 1'b0;
      d_k_reg         <= 4'd0;
      d_ctx_reg       <= {CTX_W{1'b0}};
      d_version_reg   <= {VER_W{1'b0}};
      d_first_reg     <= {PAGE_IDX_W{1'b0}};
      d_bypass_reg    <= 1'b0;
      d_pages_reg     <= {8 * PAGE_IDX_W{1'b0}};
    end else begin
      d_valid_reg     <= r_valid_reg && r_emit;
      d_rel_reg       <= r_rel_reg;
      d_has_block_reg <= r_block_read;
      d_last_reg      <= r_rel_last;
      d_port_reg      <= r_port_reg;
      d_err_reg       <= r_xerr && (r_alloc_reg == A_NONE);
      d_k_reg         <= r_k_reg;
      d_ctx_reg       <= r_rel_reg ? row_ctx : r_ctx_reg;
      d_version_reg   <= r_version_reg;
      d_first_reg     <= r_block_first;
      d_bypass_reg    <= (r_alloc_reg == A_SETTLE);
      d_pages_reg     <= r_pages_reg;
    end
  end

  wire [BLOCK_ROW_W-1:0] block_row;
  wire                   block_bad_raw;
  wire                   unused_block_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(BLOCK_ROW_W)
  ) u_block_dec (
      .code         (block_rcode),
      .data         (block_row),
      .corrected    (unused_block_corrected),
      .uncorrectable(block_bad_raw)
  );

  wire                    block_bad = d_valid_reg && d_has_block_reg && block_bad_raw;
  wire [8*PAGE_IDX_W-1:0] block_pages = {block_row[(BP-1)*PAGE_IDX_W-1:0], d_first_reg};
  wire [             2:0] block_last = block_row[BLOCK_ROW_W-1-:3];

  // Entries past the limb's page count read as zero in a response.
  reg  [8*PAGE_IDX_W-1:0] rsp_pages;
  always @* begin
    rsp_pages = d_bypass_reg ? d_pages_reg : block_pages;
    for (i = 0; i < BP; i = i + 1) begin
      if ((i >= d_k_reg) || d_err_reg || (block_bad && !d_bypass_reg)) begin
        rsp_pages[i*PAGE_IDX_W+:PAGE_IDX_W] = {PAGE_IDX_W{1'b0}};
      end
    end
  end

  assign prel_valid    = d_valid_reg && d_rel_reg && d_has_block_reg && !block_bad;
  assign prel_ctx      = d_ctx_reg;
  assign prel_last     = block_last;
  assign prel_pages    = block_pages;
  assign vdone_valid   = d_valid_reg && d_rel_reg && d_last_reg;
  assign vdone_version = d_version_reg;
  assign vdone_ctx     = d_ctx_reg;

  // STAGE E: RESPONSE
  reg                    e_valid_reg;
  reg [      PORT_W-1:0] e_port_reg;
  reg                    e_err_reg;
  reg [8*PAGE_IDX_W-1:0] e_pages_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_port_reg  <= {PORT_W{1'b0}};
      e_err_reg   <= 1'b0;
      e_pages_reg <= {8 * PAGE_IDX_W{1'b0}};
    end else begin
      e_valid_reg <= d_valid_reg && !d_rel_reg;
      e_port_reg  <= d_port_reg;
      e_err_reg   <= d_err_reg || (block_bad && !d_bypass_reg);
      e_pages_reg <= rsp_pages;
    end
  end

  // PORTS
  lmf_mmu_xlt_ports #(
      .PAGE_IDX_W(PAGE_IDX_W)
  ) u_ports (
      .clk          (clk),
      .rst_n        (rst_n),
      .xlt_req_valid(xlt_req_valid),
      .xlt_req_ready(xlt_req_ready),
      .xlt_req_tag  (xlt_req_tag),
      .xlt_req_opnd (xlt_req_opnd),
      .xlt_req_limb (xlt_req_limb),
      .xlt_req_block(xlt_req_block),
      .any_valid    (any_port),
      .take         (load_xlt),
      .take_port    (grant_port),
      .take_data    (grant_data),
      .rsp_valid    (e_valid_reg),
      .rsp_port     (e_port_reg),
      .rsp_err      (e_err_reg),
      .rsp_pages    (e_pages_reg),
      .xlt_rsp_valid(xlt_rsp_valid),
      .xlt_rsp_pages(xlt_rsp_pages),
      .xlt_rsp_err  (xlt_rsp_err)
  );

  // ERRORS
  wire xlt_block_bad = block_bad && !d_rel_reg && !d_bypass_reg;
  wire xlt_dir_bad = r_dir_bad && !r_rel_reg && (r_alloc_reg == A_NONE);

  assign flt_event = bt_bad || xlt_dir_bad || xlt_block_bad;
  assign flt_event_ctx = bt_bad ? b_ctx_reg : xlt_dir_bad ? r_ctx_reg : d_ctx_reg;
  assign flt_event_info = bt_bad ? {`LMF_MMU_TBL_BIND, 12'd0, 5'd0, b_tag_reg, 6'd0} :
      xlt_dir_bad ? {`LMF_MMU_TBL_DIR, 16'd0, r_version_reg} :
      {`LMF_MMU_TBL_BLOCK, 12'd0, {(16 - PAGE_IDX_W) {1'b0}}, d_first_reg};
  assign fatal_event = (r_dir_bad && r_rel_reg && r_rel_emit) || (block_bad && d_rel_reg);

endmodule
