// Reference counts of the versions, one bind-lane and one release-lane operation per cycle.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_ref #(
    parameter VERSIONS = 3072
) (
    input wire clk,
    input wire rst_n,

    // down count clear after reset
    input wire                     init_busy,
    input wire [`LMF_HANDLE_W-1:0] init_addr,

    // bind lane: INC or SET
    input wire                      bop_valid,
    input wire                      bop_set,
    input wire [`LMF_MMU_VER_W-1:0] bop_version,
    input wire [               7:0] bop_value,

    // release lane: drop one or two references
    input wire                      rop_valid,
    input wire                      rop_two,
    input wire [`LMF_MMU_VER_W-1:0] rop_version,
    input wire [    `LMF_CTX_W-1:0] rop_ctx,

    // versions whose last reference dropped
    output wire                      relq_push_valid,
    output wire [`LMF_MMU_VER_W-1:0] relq_push_version,
    output wire [    `LMF_CTX_W-1:0] relq_push_ctx,
    output wire                      ref_bad,

    // release-lane steps in flight, read stage first
    output wire [             1:0] busy,
    output wire [2*`LMF_CTX_W-1:0] stage_ctx
);

  localparam CTX_W = `LMF_CTX_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam VER_IDX_W = $clog2(VERSIONS);
  localparam REF_W = 8;
  localparam REF_CODE_W = REF_W + 7;
  localparam BANKS = 16;
  localparam BANK_W = 4;
  localparam BANK_DEPTH = (VERSIONS + BANKS - 1) / BANKS;
  localparam BANK_IDX_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam INIT_W = `LMF_HANDLE_W;
  localparam integer BANK_LAST_INDEX = BANK_DEPTH - 1;
  localparam [INIT_W-1:0] BANK_LAST = BANK_LAST_INDEX[INIT_W-1:0];

  // The count of a version is its up count minus its down count, modulo 256. The bind lane owns
  // the up count and the release lane the down count, so each lane does one read-modify-write per
  // cycle on its own RAM. Only the release lane lowers a count, so only it can release a version.

  // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VER_W-1:0] b_rd_version_reg;
  reg [VER_W-1:0] r_rd_version_reg;
  reg [VER_W-1:0] b_wq1_version_reg;
  reg [VER_W-1:0] r_wq1_version_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg             r_rd_valid_reg;

  // BIND LANE READ
  // The version is registered before it addresses the count RAM. It comes out of the handle and
  // bind table decoders, and the address pins of every count macro are too heavy a load for it in
  // the same cycle.
  reg             b_rd_valid_reg;
  reg             b_rd_set_reg;
  reg [REF_W-1:0] b_rd_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_rd_valid_reg   <= 1'b0;
      b_rd_set_reg     <= 1'b0;
      b_rd_version_reg <= {VER_W{1'b0}};
      b_rd_value_reg   <= {REF_W{1'b0}};
    end else begin
      b_rd_valid_reg   <= bop_valid;
      b_rd_set_reg     <= bop_set;
      b_rd_version_reg <= bop_version;
      b_rd_value_reg   <= bop_value;
    end
  end

  // BIND LANE STAGE 2
  reg             b_s2_valid_reg;
  reg             b_s2_set_reg;
  reg [VER_W-1:0] b_s2_version_reg;
  reg [REF_W-1:0] b_s2_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_s2_valid_reg   <= 1'b0;
      b_s2_set_reg     <= 1'b0;
      b_s2_version_reg <= {VER_W{1'b0}};
      b_s2_value_reg   <= {REF_W{1'b0}};
    end else begin
      b_s2_valid_reg   <= b_rd_valid_reg;
      b_s2_set_reg     <= b_rd_set_reg;
      b_s2_version_reg <= b_rd_version_reg;
      b_s2_value_reg   <= b_rd_value_reg;
    end
  end

  // up count and the release lane's copy of it
  wire [REF_CODE_W-1:0] up_rcode;
  wire [REF_CODE_W-1:0] up_copy_rcode;
  reg                   b_wq1_valid_reg;
  reg  [     REF_W-1:0] b_wq1_count_reg;
  reg  [REF_CODE_W-1:0] b_wq1_code_reg;
  reg                   b_wq2_valid_reg;
  reg  [     VER_W-1:0] b_wq2_version_reg;
  reg  [     REF_W-1:0] b_wq2_count_reg;

  lmf_ram_1r1w #(
      .DEPTH(VERSIONS),
      .WIDTH(REF_CODE_W)
  ) u_up (
      .clk  (clk),
      .re   (b_rd_valid_reg && !b_rd_set_reg),
      .raddr(b_rd_version_reg[VER_IDX_W-1:0]),
      .rdata(up_rcode),
      .we   (b_wq1_valid_reg),
      .waddr(b_wq1_version_reg[VER_IDX_W-1:0]),
      .wdata(b_wq1_code_reg)
  );

  lmf_ram_1r1w #(
      .DEPTH(VERSIONS),
      .WIDTH(REF_CODE_W)
  ) u_up_copy (
      .clk  (clk),
      .re   (r_rd_valid_reg),
      .raddr(r_rd_version_reg[VER_IDX_W-1:0]),
      .rdata(up_copy_rcode),
      .we   (b_wq1_valid_reg),
      .waddr(b_wq1_version_reg[VER_IDX_W-1:0]),
      .wdata(b_wq1_code_reg)
  );

  wire [REF_W-1:0] up_raw;
  wire             up_bad_raw;
  wire             unused_up_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(REF_W)
  ) u_up_dec (
      .code         (up_rcode),
      .data         (up_raw),
      .corrected    (unused_up_corrected),
      .uncorrectable(up_bad_raw)
  );

  // The two writes still ahead of the RAM are forwarded. The newer is in the write register, and
  // the older is landing in the RAM on the edge the read was taken, so the RAM word is undefined.
  wire b_hit1 = b_wq1_valid_reg && (b_wq1_version_reg == b_s2_version_reg);
  wire b_hit2 = b_wq2_valid_reg && (b_wq2_version_reg == b_s2_version_reg);
  wire [REF_W-1:0] up_old = b_hit1 ? b_wq1_count_reg : b_hit2 ? b_wq2_count_reg : up_raw;
  wire b_bad = b_s2_valid_reg && !b_s2_set_reg && !b_hit1 && !b_hit2 && up_bad_raw;
  wire b_we = b_s2_valid_reg && !b_bad;
  wire [REF_W-1:0] up_new = b_s2_set_reg ? b_s2_value_reg : up_old + 8'd1;
  wire [REF_CODE_W-1:0] up_wcode;

  lmf_mmu_ecc_enc #(
      .WIDTH(REF_W)
  ) u_up_enc (
      .data(up_new),
      .code(up_wcode)
  );

  // The count is written from a register one cycle after stage 2, because the write data fans out
  // to every bank of the RAM.
  always @(posedge clk) begin
    if (!rst_n) begin
      b_wq1_valid_reg   <= 1'b0;
      b_wq1_version_reg <= {VER_W{1'b0}};
      b_wq1_count_reg   <= {REF_W{1'b0}};
      b_wq1_code_reg    <= {REF_CODE_W{1'b0}};
      b_wq2_valid_reg   <= 1'b0;
      b_wq2_version_reg <= {VER_W{1'b0}};
      b_wq2_count_reg   <= {REF_W{1'b0}};
    end else begin
      b_wq1_valid_reg   <= b_we;
      b_wq1_version_reg <= b_s2_version_reg;
      b_wq1_count_reg   <= up_new;
      b_wq1_code_reg    <= up_wcode;
      b_wq2_valid_reg   <= b_wq1_valid_reg;
      b_wq2_version_reg <= b_wq1_version_reg;
      b_wq2_count_reg   <= b_wq1_count_reg;
    end
  end

  // RELEASE LANE READ
  reg             r_rd_two_reg;
  reg [CTX_W-1:0] r_rd_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_rd_valid_reg   <= 1'b0;
      r_rd_two_reg     <= 1'b0;
      r_rd_version_reg <= {VER_W{1'b0}};
      r_rd_ctx_reg     <= {CTX_W{1'b0}};
    end else begin
      r_rd_valid_reg   <= rop_valid;
      r_rd_two_reg     <= rop_two;
      r_rd_version_reg <= rop_version;
      r_rd_ctx_reg     <= rop_ctx;
    end
  end

  // RELEASE LANE STAGE 2
  reg             r_s2_valid_reg;
  reg             r_s2_two_reg;
  reg [VER_W-1:0] r_s2_version_reg;
  reg [CTX_W-1:0] r_s2_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_s2_valid_reg   <= 1'b0;
      r_s2_two_reg     <= 1'b0;
      r_s2_version_reg <= {VER_W{1'b0}};
      r_s2_ctx_reg     <= {CTX_W{1'b0}};
    end else begin
      r_s2_valid_reg   <= r_rd_valid_reg;
      r_s2_two_reg     <= r_rd_two_reg;
      r_s2_version_reg <= r_rd_version_reg;
      r_s2_ctx_reg     <= r_rd_ctx_reg;
    end
  end

  // down count banks
  // The down count is banked by the low version bits so that all banks are cleared together
  // after reset, within the handle table clear. A version handed out for the first time is never
  // written by a release, and its down count must read as zero.
  reg                         r_wq1_valid_reg;
  reg  [           REF_W-1:0] r_wq1_count_reg;
  reg  [      REF_CODE_W-1:0] r_wq1_code_reg;
  reg                         r_wq2_valid_reg;
  reg  [           VER_W-1:0] r_wq2_version_reg;
  reg  [           REF_W-1:0] r_wq2_count_reg;
  wire [BANKS*REF_CODE_W-1:0] down_bank_rcode;
  wire                        init_write = init_busy && (init_addr <= BANK_LAST);
  wire [          BANK_W-1:0] r_rd_bank = r_rd_version_reg[BANK_W-1:0];
  wire [          BANK_W-1:0] r_wq1_bank = r_wq1_version_reg[BANK_W-1:0];
  wire [      BANK_IDX_W-1:0] r_rd_row = r_rd_version_reg[BANK_W+:BANK_IDX_W];
  wire [      BANK_IDX_W-1:0] r_wq1_row = r_wq1_version_reg[BANK_W+:BANK_IDX_W];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_down
      localparam [BANK_W-1:0] BANK_ID = bank;
      lmf_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(REF_CODE_W)
      ) u_down (
          .clk  (clk),
          .re   (r_rd_valid_reg && (r_rd_bank == BANK_ID)),
          .raddr(r_rd_row),
          .rdata(down_bank_rcode[bank*REF_CODE_W+:REF_CODE_W]),
          .we   (init_write || (r_wq1_valid_reg && (r_wq1_bank == BANK_ID))),
          .waddr(init_busy ? init_addr[BANK_IDX_W-1:0] : r_wq1_row),
          .wdata(init_busy ? {REF_CODE_W{1'b0}} : r_wq1_code_reg)
      );
    end
  endgenerate

  wire [REF_CODE_W-1:0] down_rcode = down_bank_rcode[r_s2_version_reg[BANK_W-1:0]*REF_CODE_W+:REF_CODE_W];
  wire [REF_W-1:0] down_raw;
  wire down_bad_raw;
  wire unused_down_corrected;
  wire [REF_W-1:0] up_copy_raw;
  wire up_copy_bad_raw;
  wire unused_up_copy_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(REF_W)
  ) u_down_dec (
      .code         (down_rcode),
      .data         (down_raw),
      .corrected    (unused_down_corrected),
      .uncorrectable(down_bad_raw)
  );

  lmf_mmu_ecc_dec #(
      .WIDTH(REF_W)
  ) u_up_copy_dec (
      .code         (up_copy_rcode),
      .data         (up_copy_raw),
      .corrected    (unused_up_copy_corrected),
      .uncorrectable(up_copy_bad_raw)
  );

  // up count as the bind lane leaves it this cycle
  // A bind-lane operation in stage 2 counts as issued before the release-lane operation beside it,
  // so an INC and the drop of the version's last other reference in one cycle release nothing.
  wire up_hit0 = b_we && (b_s2_version_reg == r_s2_version_reg);
  wire up_hit1 = b_wq1_valid_reg && (b_wq1_version_reg == r_s2_version_reg);
  wire up_hit2 = b_wq2_valid_reg && (b_wq2_version_reg == r_s2_version_reg);
  wire up_forward = up_hit0 || up_hit1 || up_hit2;
  wire [REF_W-1:0] up_now = up_hit0 ? up_new : up_hit1 ? b_wq1_count_reg : up_hit2 ? b_wq2_count_reg : up_copy_raw;

  wire down_hit1 = r_wq1_valid_reg && (r_wq1_version_reg == r_s2_version_reg);
  wire down_hit2 = r_wq2_valid_reg && (r_wq2_version_reg == r_s2_version_reg);
  wire [REF_W-1:0] down_old = down_hit1 ? r_wq1_count_reg : down_hit2 ? r_wq2_count_reg : down_raw;
  wire r_bad = r_s2_valid_reg && ((!down_hit1 && !down_hit2 && down_bad_raw) || (!up_forward && up_copy_bad_raw));
  wire [REF_W-1:0] down_dropped = down_old + (r_s2_two_reg ? 8'd2 : 8'd1);
  wire [REF_W-1:0] count_new = up_now - down_dropped;

  // A count whose word is uncorrectable is left alone, which pins the version and its pages. A
  // released version gets a zero down count, and the SET that hands it out again writes its up
  // count.
  wire release_now = r_s2_valid_reg && !r_bad && (count_new == {REF_W{1'b0}});
  wire [REF_W-1:0] down_new = release_now ? {REF_W{1'b0}} : down_dropped;
  wire [REF_CODE_W-1:0] down_wcode;

  lmf_mmu_ecc_enc #(
      .WIDTH(REF_W)
  ) u_down_enc (
      .data(down_new),
      .code(down_wcode)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      r_wq1_valid_reg   <= 1'b0;
      r_wq1_version_reg <= {VER_W{1'b0}};
      r_wq1_count_reg   <= {REF_W{1'b0}};
      r_wq1_code_reg    <= {REF_CODE_W{1'b0}};
      r_wq2_valid_reg   <= 1'b0;
      r_wq2_version_reg <= {VER_W{1'b0}};
      r_wq2_count_reg   <= {REF_W{1'b0}};
    end else begin
      r_wq1_valid_reg   <= r_s2_valid_reg && !r_bad;
      r_wq1_version_reg <= r_s2_version_reg;
      r_wq1_count_reg   <= down_new;
      r_wq1_code_reg    <= down_wcode;
      r_wq2_valid_reg   <= r_wq1_valid_reg;
      r_wq2_version_reg <= r_wq1_version_reg;
      r_wq2_count_reg   <= r_wq1_count_reg;
    end
  end

  // The release is pushed from stage 2 without a register, so the read stage adds no cycle
  // between a step and its release, and the release queue credit stays at five.
  assign relq_push_valid = release_now;
  assign relq_push_version = r_s2_version_reg;
  assign relq_push_ctx = r_s2_ctx_reg;
  assign ref_bad = b_bad || r_bad;
  assign busy = {r_rd_valid_reg, r_s2_valid_reg};
  assign stage_ctx = {r_rd_ctx_reg, r_s2_ctx_reg};

endmodule
