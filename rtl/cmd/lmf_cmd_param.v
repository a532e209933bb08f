// Parameter slots: each context's job header in registers and its prime constants in a SECDED RAM.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_param (
    input wire clk,
    input wire rst_n,

    // writes from the context manager
    input wire                   prm_wr_valid,
    input wire [ `LMF_CTX_W-1:0] prm_wr_ctx,
    input wire [            4:0] prm_wr_beat,
    // Words 10 to 15 of a prime beat are not used by the block.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_DESC_W-1:0] prm_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // prime constants, one cycle after the request
    input  wire                                      rd_valid,
    input  wire [                    `LMF_CTX_W-1:0] rd_ctx,
    input  wire [              `LMF_PRIME_IDX_W-1:0] rd_prime,
    output wire [`LMF_CMD_PRM_WORDS*`LMF_WORD_W-1:0] rd_words,
    output wire                                      rd_double,

    // job headers, context c in [c*HDR_W +: HDR_W]: log N, prime count, base log, levels
    output wire [`LMF_CTXS*`LMF_CMD_HDR_W-1:0] job_header
);

  localparam WORD_W = `LMF_WORD_W;
  localparam CODE_W = `LMF_CODE_W;
  localparam WORDS = `LMF_CMD_PRM_WORDS;
  localparam CTXS = `LMF_CTXS;
  localparam HDR_W = `LMF_CMD_HDR_W;
  localparam FIELD_W = 5;
  localparam [4:0] HEADER_BEAT = 5'd0;
  localparam [4:0] LAST_BEAT = `LMF_PRIMES;
  localparam [`LMF_PRIME_IDX_W-1:0] BEAT_ONE = 1;

  // HEADER REGISTERS
  wire [HDR_W-1:0] header_wdata;

  assign header_wdata = {
    prm_wr_data[3*WORD_W+:FIELD_W],
    prm_wr_data[2*WORD_W+:FIELD_W],
    prm_wr_data[1*WORD_W+:FIELD_W],
    prm_wr_data[0*WORD_W+:FIELD_W]
  };

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_header
      localparam [`LMF_CTX_W-1:0] CTX_INDEX = ctx;
      reg [HDR_W-1:0] header_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          header_reg <= {HDR_W{1'b0}};
        end else if (prm_wr_valid && (prm_wr_ctx == CTX_INDEX) &&
                     (prm_wr_beat == HEADER_BEAT)) begin
          header_reg <= header_wdata;
        end
      end

      assign job_header[ctx*HDR_W+:HDR_W] = header_reg;
    end
  endgenerate

  // PRIME CONSTANTS
  wire                        prime_write;
  wire [`LMF_PRIME_IDX_W-1:0] prime_index;
  wire [    WORDS*CODE_W-1:0] write_code;
  wire [    WORDS*CODE_W-1:0] read_code;
  wire [           WORDS-1:0] word_double;

  assign prime_write = prm_wr_valid && (prm_wr_beat != HEADER_BEAT) && (prm_wr_beat <= LAST_BEAT);
  assign prime_index = prm_wr_beat[`LMF_PRIME_IDX_W-1:0] - BEAT_ONE;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire single_unused;

      lmf_secded_enc u_enc (
          .data(prm_wr_data[word*WORD_W+:WORD_W]),
          .code(write_code[word*CODE_W+:CODE_W])
      );

      lmf_secded_dec u_dec (
          .code  (read_code[word*CODE_W+:CODE_W]),
          .data  (rd_words[word*WORD_W+:WORD_W]),
          .single(single_unused),
          .double(word_double[word])
      );
    end
  endgenerate

  lmf_ram_1r1w #(
      .DEPTH(CTXS * `LMF_PRIMES),
      .WIDTH(WORDS * CODE_W)
  ) u_ram (
      .clk  (clk),
      .re   (rd_valid),
      .raddr({rd_ctx, rd_prime}),
      .rdata(read_code),
      .we   (prime_write),
      .waddr({prm_wr_ctx, prime_index}),
      .wdata(write_code)
  );

  assign rd_double = |word_double;

endmodule
