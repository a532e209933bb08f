// Reference counts of the versions, updated one step per cycle behind the control pipeline.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_ref #(
    parameter VERSIONS = 3072
) (
    input wire clk,
    input wire rst_n,

    // count operation from stage 1
    input wire                      op_valid,
    input wire [               1:0] op_kind,
    input wire [`LMF_MMU_VER_W-1:0] op_version,
    input wire [               7:0] op_value,
    input wire [    `LMF_CTX_W-1:0] op_ctx,

    // versions whose last reference dropped
    output wire                      relq_push_valid,
    output wire [`LMF_MMU_VER_W-1:0] relq_push_version,
    output wire [    `LMF_CTX_W-1:0] relq_push_ctx,
    output wire                      ref_bad,

    // steps in flight, read stage first
    output wire [             1:0] busy,
    output wire [2*`LMF_CTX_W-1:0] stage_ctx
);

  localparam CTX_W = `LMF_CTX_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam VER_IDX_W = $clog2(VERSIONS);
  localparam REF_W = 8;
  localparam REF_CODE_W = REF_W + 7;

  // REFERENCE OPERATIONS
  localparam [1:0] OP_INC = 2'd0;
  localparam [1:0] OP_DEC1 = 2'd1;
  localparam [1:0] OP_DEC2 = 2'd2;
  localparam [1:0] OP_SET = 2'd3;

  wire [REF_CODE_W-1:0] ref_rcode;
  reg ref_re;
  // Version numbers stay below VERSIONS, so the top bit is unused at small page counts.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VER_W-1:0] ref_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ref_we;
  // The count is written from a register one cycle after stage 2, because the write data fans out
  // to every bank of the RAM.
  reg ref_wq1_valid_reg;
  reg [VER_W-1:0] ref_wq1_version_reg;
  reg [REF_W-1:0] ref_wq1_count_reg;
  reg [REF_CODE_W-1:0] ref_wq1_code_reg;
  reg ref_wq2_valid_reg;
  reg [VER_W-1:0] ref_wq2_version_reg;
  reg [REF_W-1:0] ref_wq2_count_reg;
  reg [VER_W-1:0] ref_waddr;
  reg [REF_W-1:0] ref_wdata;
  wire [REF_CODE_W-1:0] ref_wcode;

  lmf_mmu_ecc_enc #(
      .WIDTH(REF_W)
  ) u_ref_enc (
      .data(ref_wdata),
      .code(ref_wcode)
  );

  lmf_ram_1r1w #(
      .DEPTH(VERSIONS),
      .WIDTH(REF_CODE_W)
  ) u_ref (
      .clk  (clk),
      .re   (ref_re),
      .raddr(ref_raddr[VER_IDX_W-1:0]),
      .rdata(ref_rcode),
      .we   (ref_wq1_valid_reg),
      .waddr(ref_wq1_version_reg[VER_IDX_W-1:0]),
      .wdata(ref_wq1_code_reg)
  );

  // REFERENCE COUNT READ
  // The version is registered before it addresses the count RAM. It comes out of the handle and
  // bind table decoders, and the address pins of every count macro are too heavy a load for it in
  // the same cycle.
  reg             rd_valid_reg;
  reg [      1:0] rd_kind_reg;
  reg [VER_W-1:0] rd_version_reg;
  reg [REF_W-1:0] rd_value_reg;
  reg [CTX_W-1:0] rd_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg   <= 1'b0;
      rd_kind_reg    <= OP_DEC1;
      rd_version_reg <= {VER_W{1'b0}};
      rd_value_reg   <= {REF_W{1'b0}};
      rd_ctx_reg     <= {CTX_W{1'b0}};
    end else begin
      rd_valid_reg   <= op_valid;
      rd_kind_reg    <= op_kind;
      rd_version_reg <= op_version;
      rd_value_reg   <= op_value;
      rd_ctx_reg     <= op_ctx;
    end
  end

  always @* begin
    ref_re    = rd_valid_reg && (rd_kind_reg != OP_SET);
    ref_raddr = rd_version_reg;
  end

  // STAGE 2: REFERENCE COUNT
  reg             s2_valid_reg;
  reg [      1:0] s2_kind_reg;
  reg [VER_W-1:0] s2_version_reg;
  reg [REF_W-1:0] s2_value_reg;
  reg [CTX_W-1:0] s2_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg   <= 1'b0;
      s2_kind_reg    <= OP_DEC1;
      s2_version_reg <= {VER_W{1'b0}};
      s2_value_reg   <= {REF_W{1'b0}};
      s2_ctx_reg     <= {CTX_W{1'b0}};
    end else begin
      s2_valid_reg   <= rd_valid_reg;
      s2_kind_reg    <= rd_kind_reg;
      s2_version_reg <= rd_version_reg;
      s2_value_reg   <= rd_value_reg;
      s2_ctx_reg     <= rd_ctx_reg;
    end
  end

  wire [REF_W-1:0] ref_raw;
  wire             ref_bad_raw;
  wire             unused_ref_corrected;

  lmf_mmu_ecc_dec #(
      .WIDTH(REF_W)
  ) u_ref_dec (
      .code         (ref_rcode),
      .data         (ref_raw),
      .corrected    (unused_ref_corrected),
      .uncorrectable(ref_bad_raw)
  );

  // The two writes still ahead of the RAM are forwarded. The newer is in the write register, and
  // the older is landing in the RAM on the edge the read was taken, so the RAM word is undefined.
  wire ref_hit1 = ref_wq1_valid_reg && (ref_wq1_version_reg == s2_version_reg);
  wire ref_hit2 = ref_wq2_valid_reg && (ref_wq2_version_reg == s2_version_reg);
  wire ref_forward = ref_hit1 || ref_hit2;
  wire [REF_W-1:0] ref_old = ref_hit1 ? ref_wq1_count_reg : ref_hit2 ? ref_wq2_count_reg : ref_raw;
  assign ref_bad = s2_valid_reg && (s2_kind_reg != OP_SET) && !ref_forward && ref_bad_raw;
  reg [REF_W-1:0] ref_new;

  always @* begin
    case (s2_kind_reg)
      OP_INC:  ref_new = ref_old + 8'd1;
      OP_DEC1: ref_new = ref_old - 8'd1;
      OP_DEC2: ref_new = ref_old - 8'd2;
      default: ref_new = s2_value_reg;
    endcase
    ref_we    = s2_valid_reg && !ref_bad;
    ref_waddr = s2_version_reg;
    ref_wdata = ref_new;
  end

  // A count whose word is uncorrectable is left alone, which pins the version and its pages.
  wire release_now = s2_valid_reg && !ref_bad && (s2_kind_reg != OP_SET) && (s2_kind_reg != OP_INC) &&
      (ref_new == {REF_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_wq1_valid_reg   <= 1'b0;
      ref_wq1_version_reg <= {VER_W{1'b0}};
      ref_wq1_count_reg   <= {REF_W{1'b0}};
      ref_wq1_code_reg    <= {REF_CODE_W{1'b0}};
      ref_wq2_valid_reg   <= 1'b0;
      ref_wq2_version_reg <= {VER_W{1'b0}};
      ref_wq2_count_reg   <= {REF_W{1'b0}};
    end else begin
      ref_wq1_valid_reg   <= ref_we;
      ref_wq1_version_reg <= ref_waddr;
      ref_wq1_count_reg   <= ref_wdata;
      ref_wq1_code_reg    <= ref_wcode;
      ref_wq2_valid_reg   <= ref_wq1_valid_reg;
      ref_wq2_version_reg <= ref_wq1_version_reg;
      ref_wq2_count_reg   <= ref_wq1_count_reg;
    end
  end

  // The release is pushed from stage 2 without a register, so the read stage adds no cycle
  // between a step and its release, and the release queue credit stays at five.
  assign relq_push_valid = release_now;
  assign relq_push_version = s2_version_reg;
  assign relq_push_ctx = s2_ctx_reg;
  assign busy = {rd_valid_reg, s2_valid_reg};
  assign stage_ctx = {rd_ctx_reg, s2_ctx_reg};

endmodule
