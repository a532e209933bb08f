// Operand runs, issue port and hazard class of one micro-operation.
`include "lmf_defs.vh"

module lmf_sb_decode (
    // only the opcode, count and handle fields decide the class
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_UOP_W-1:0] uop,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg  [`LMF_UNIT_KINDS-2:0] port,       // one-hot issue port, zero for control
    output wire                       barrier,    // FENCE or JOB_END
    output wire                       job_end,
    output reg                        writes,     // DST run is written, FREE included
    output wire                       allocates,  // writes new pages, needs a reservation
    output reg                        read0,
    output reg                        read1,
    output reg                        read2,
    output wire [  `LMF_HANDLE_W-1:0] src0_lo,
    output wire [    `LMF_HANDLE_W:0] src0_hi,
    output wire [  `LMF_HANDLE_W-1:0] src1_lo,
    output wire [    `LMF_HANDLE_W:0] src1_hi,
    output wire [  `LMF_HANDLE_W-1:0] src2_lo,
    output wire [    `LMF_HANDLE_W:0] src2_hi,
    output wire [  `LMF_HANDLE_W-1:0] dst_lo,
    output wire [    `LMF_HANDLE_W:0] dst_hi
);

  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam PORTS = `LMF_UNIT_KINDS - 1;

  localparam [PORTS-1:0] PORT_MAU = 6'b000001;
  localparam [PORTS-1:0] PORT_NTT = 6'b000010;
  localparam [PORTS-1:0] PORT_PERM = 6'b000100;
  localparam [PORTS-1:0] PORT_SCALE = 6'b001000;
  localparam [PORTS-1:0] PORT_DMA = 6'b010000;
  localparam [PORTS-1:0] PORT_KEY = 6'b100000;

  wire [`LMF_OP_W-1:0] op;
  wire [`LMF_UNIT_W-1:0] unit;
  wire [CNT_W-1:0] count;
  wire [HANDLE_W:0] run;
  wire free;

  reg single0;  // SRC0 names one handle
  reg single1;
  reg single2;
  reg single_dst;

  assign op    = `LMF_UOP_OP(uop);
  assign unit  = `LMF_UOP_UNIT(uop);
  assign count = `LMF_UOP_CNT(uop);
  assign run   = {{(HANDLE_W + 1 - CNT_W) {1'b0}}, count};

  assign barrier = (op == `LMF_OP_FENCE) || (op == `LMF_OP_JOB_END);
  assign job_end = (op == `LMF_OP_JOB_END);
  assign free = (op == `LMF_OP_FREE);
  assign allocates = writes && !free;

  // OPERAND CLASSES
  // An opcode that no unit defines still goes to its unit, and is given every operand as a run so
  // that its hazards are never missed.
  always @* begin
    port       = {PORTS{1'b0}};
    writes     = 1'b1;
    read0      = 1'b1;
    read1      = 1'b1;
    read2      = 1'b1;
    single0    = 1'b0;
    single1    = 1'b0;
    single2    = 1'b0;
    single_dst = 1'b0;
    case (unit)
      `LMF_UNIT_MAU: begin
        port = PORT_MAU;
        case (op)
          `LMF_OP_ADD, `LMF_OP_SUB, `LMF_OP_MUL: read2 = 1'b0;
          `LMF_OP_NEG, `LMF_OP_SMUL, `LMF_OP_COPY, `LMF_OP_SADD: begin
            read1 = 1'b0;
            read2 = 1'b0;
          end
          `LMF_OP_BCONV: begin
            read1      = 1'b0;
            single0    = 1'b1;
            single2    = 1'b1;
            single_dst = 1'b1;
          end
          `LMF_OP_MAC_BROADCAST:                 single0 = 1'b1;
          default:                               ;
        endcase
      end
      `LMF_UNIT_NTT: begin
        port = PORT_NTT;
        if ((op == `LMF_OP_NTT_FWD) || (op == `LMF_OP_NTT_INV)) begin
          read1 = 1'b0;
          read2 = 1'b0;
        end
      end
      `LMF_UNIT_PERM: begin
        port = PORT_PERM;
        case (op)
          `LMF_OP_AUTO_EVAL, `LMF_OP_AUTO_COEF, `LMF_OP_MONO, `LMF_OP_MONO_SUB: begin
            read1 = 1'b0;
            read2 = 1'b0;
          end
          `LMF_OP_MONO_INDIRECT, `LMF_OP_MONO_SUB_INDIRECT: begin
            read2   = 1'b0;
            single1 = 1'b1;
          end
          `LMF_OP_EXTRACT: begin
            read1      = 1'b0;
            read2      = 1'b0;
            single0    = 1'b1;
            single_dst = 1'b1;
          end
          default: ;
        endcase
      end
      `LMF_UNIT_SCALE: begin
        port = PORT_SCALE;
        case (op)
          `LMF_OP_DECOMP, `LMF_OP_QREM: begin
            read1   = 1'b0;
            read2   = 1'b0;
            single0 = 1'b1;
          end
          `LMF_OP_RDIV: begin
            read1 = 1'b0;
            read2 = 1'b0;
          end
          default: ;
        endcase
      end
      `LMF_UNIT_DMA: begin
        port = PORT_DMA;
        case (op)
          `LMF_OP_LOAD: begin
            read0 = 1'b0;
            read1 = 1'b0;
            read2 = 1'b0;
          end
          `LMF_OP_STORE: begin
            writes = 1'b0;
            read1  = 1'b0;
            read2  = 1'b0;
          end
          default: ;
        endcase
      end
      `LMF_UNIT_KEY: begin
        port = PORT_KEY;
        if (op == `LMF_OP_KEY_LOAD) begin
          read0 = 1'b0;
          read1 = 1'b0;
          read2 = 1'b0;
        end
      end
      default: begin
        // control and undefined unit kinds have no port, and FREE writes its run
        writes = (op == `LMF_OP_FREE);
        read0  = 1'b0;
        read1  = 1'b0;
        read2  = 1'b0;
      end
    endcase
  end

  // HANDLE RUNS
  assign src0_lo = `LMF_UOP_SRC0(uop);
  assign src1_lo = `LMF_UOP_SRC1(uop);
  assign src2_lo = `LMF_UOP_SRC2(uop);
  assign dst_lo  = `LMF_UOP_DST(uop);
  assign src0_hi = {1'b0, src0_lo} + (single0 ? {(HANDLE_W + 1) {1'b0}} : run);
  assign src1_hi = {1'b0, src1_lo} + (single1 ? {(HANDLE_W + 1) {1'b0}} : run);
  assign src2_hi = {1'b0, src2_lo} + (single2 ? {(HANDLE_W + 1) {1'b0}} : run);
  assign dst_hi  = {1'b0, dst_lo} + (single_dst ? {(HANDLE_W + 1) {1'b0}} : run);

endmodule
