// Operand use of each micro-operation opcode, as the scoreboard and the units read them.
`include "lmf_defs.vh"

module lmf_cmd_opdec (
    input  wire [`LMF_OP_W-1:0] op,
    output reg                  known,
    output reg                  limb_op,     // carries degree, prime and prime constants
    output reg                  use_dst,
    output reg                  use_src0,
    output reg                  use_src1,
    output reg                  use_src2,
    output reg                  dst_run,
    output reg                  src0_run,
    output reg                  src1_run,
    output reg                  src2_run,
    output reg                  use_imm,
    output reg                  use_cnst,
    output reg                  host_read,   // LOAD, KEY_LOAD
    output reg                  host_write,  // STORE
    output reg                  twiddle,     // NTT_FWD, NTT_INV
    output reg                  bconv
);

  always @* begin
    known      = 1'b1;
    limb_op    = 1'b1;
    use_dst    = 1'b1;
    use_src0   = 1'b1;
    use_src1   = 1'b0;
    use_src2   = 1'b0;
    dst_run    = 1'b1;
    src0_run   = 1'b1;
    src1_run   = 1'b1;
    src2_run   = 1'b1;
    use_imm    = 1'b0;
    use_cnst   = 1'b0;
    host_read  = 1'b0;
    host_write = 1'b0;
    twiddle    = 1'b0;
    bconv      = 1'b0;
    case (op)
      `LMF_OP_NOP, `LMF_OP_FENCE, `LMF_OP_JOB_END: begin
        limb_op  = 1'b0;
        use_dst  = 1'b0;
        use_src0 = 1'b0;
      end
      `LMF_OP_FREE: begin
        limb_op  = 1'b0;
        use_src0 = 1'b0;
      end
      `LMF_OP_ADD, `LMF_OP_SUB, `LMF_OP_MUL: use_src1 = 1'b1;
      `LMF_OP_NEG, `LMF_OP_COPY: ;
      `LMF_OP_SMUL, `LMF_OP_SADD: use_cnst = 1'b1;
      `LMF_OP_MAC: begin
        use_src1 = 1'b1;
        use_src2 = 1'b1;
      end
      `LMF_OP_BCONV: begin
        use_src2 = 1'b1;
        dst_run  = 1'b0;
        src0_run = 1'b0;
        src2_run = 1'b0;
        use_imm  = 1'b1;
        use_cnst = 1'b1;
        bconv    = 1'b1;
      end
      `LMF_OP_MAC_BROADCAST: begin
        use_src1 = 1'b1;
        use_src2 = 1'b1;
        src0_run = 1'b0;
        use_imm  = 1'b1;
      end
      `LMF_OP_NTT_FWD, `LMF_OP_NTT_INV: twiddle = 1'b1;
      `LMF_OP_AUTO_EVAL, `LMF_OP_AUTO_COEF, `LMF_OP_MONO, `LMF_OP_MONO_SUB, `LMF_OP_RDIV:
      use_imm = 1'b1;
      `LMF_OP_MONO_INDIRECT, `LMF_OP_MONO_SUB_INDIRECT: begin
        use_src1 = 1'b1;
        src1_run = 1'b0;
        use_imm  = 1'b1;
      end
      `LMF_OP_EXTRACT: begin
        dst_run  = 1'b0;
        src0_run = 1'b0;
        use_imm  = 1'b1;
      end
      `LMF_OP_DECOMP, `LMF_OP_QREM: begin
        src0_run = 1'b0;
        use_imm  = 1'b1;
      end
      `LMF_OP_LOAD, `LMF_OP_KEY_LOAD: begin
        use_src0  = 1'b0;
        host_read = 1'b1;
      end
      `LMF_OP_STORE: begin
        use_dst    = 1'b0;
        host_write = 1'b1;
      end
      default: begin
        known    = 1'b0;
        limb_op  = 1'b0;
        use_dst  = 1'b0;
        use_src0 = 1'b0;
      end
    endcase
  end

endmodule
