// Descriptor hand-over, the sixteen sequencers and the round-robin pick of one operation per cycle.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_select #(
    parameter FIFO_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // descriptors
    input  wire                   desc_valid,
    output wire                   desc_ready,
    input  wire [ `LMF_CTX_W-1:0] desc_ctx,
    // Only the opcode, SEQ and words 1 to 11 are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LMF_DESC_W-1:0] desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  `LMF_CTXS-1:0] cmd_ctx_idle,

    // directory and line port of the sequence store
    output wire [`LMF_CMD_DIR_IDX_W-1:0] dir_index,
    input  wire                          dir_valid,
    input  wire [`LMF_CMD_DESC_OP_W-1:0] dir_opcode,
    input  wire [   `LMF_CMD_LINE_W-1:0] dir_line,
    input  wire                          host_busy,
    output wire                          line_rd_valid,
    output wire [   `LMF_CMD_LINE_W-1:0] line_rd_line,

    // credit, kill and parameter arrival
    input  wire [ `LMF_CTXS-1:0] sb_ctx_credit,
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,
    input  wire                  unblock_valid,
    input  wire [`LMF_CTX_W-1:0] unblock_ctx,

    // header results
    input wire                                      header_load,
    input wire [                    `LMF_CTX_W-1:0] header_ctx,
    input wire [               `LMF_CMD_LINE_W-1:0] header_end,
    input wire [                `LMF_CMD_LOOPS-1:0] header_enable,
    input wire [`LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_first,
    input wire [`LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_last,
    input wire [ `LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] header_limit,
    input wire [                `LMF_CMD_IDX_W-1:0] header_variable,
    input wire [                `LMF_CMD_IDX_W-1:0] header_bound,
    input wire                                      header_tree,
    input wire [             `LMF_CMD_GADGET_W-1:0] header_gadget,

    // pipeline exit and dispatch
    input  wire                  end_valid,
    input  wire [`LMF_CTX_W-1:0] end_ctx,
    input  wire                  end_push,
    input  wire                  end_start,
    input  wire                  end_fault,
    input  wire                  head_valid,
    input  wire                  pop_valid,
    input  wire                  discard,
    input  wire [`LMF_CTX_W-1:0] head_ctx,
    output wire [ `LMF_CTXS-1:0] stale,

    // selected operation, one cycle after the pick
    output reg                                        p1_valid,
    output reg  [                     `LMF_CTX_W-1:0] p1_ctx,
    output reg  [                   `LMF_CMD_K_W-1:0] p1_kind,
    output reg  [                `LMF_CMD_LINE_W-1:0] p1_line,
    output reg  [             `LMF_CMD_DESC_OP_W-1:0] p1_opcode,
    output reg  [  `LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] p1_indices,
    output reg  [                 `LMF_CMD_IDX_W-1:0] p1_variable,
    output reg  [                 `LMF_CMD_IDX_W-1:0] p1_bound,
    output reg  [              `LMF_CMD_GADGET_W-1:0] p1_gadget,
    output wire [`LMF_CMD_KEEP_WORDS*`LMF_CODE_W-1:0] p1_desc_code
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam WORD_W = `LMF_WORD_W;
  localparam CODE_W = `LMF_CODE_W;
  localparam KEEP = `LMF_CMD_KEEP_WORDS;
  localparam LINE_W = `LMF_CMD_LINE_W;
  localparam IDX_W = `LMF_CMD_IDX_W;
  localparam LOOPS = `LMF_CMD_LOOPS;
  localparam OPCODE_W = `LMF_CMD_DESC_OP_W;
  localparam GADGET_W = `LMF_CMD_GADGET_W;
  localparam SEQ_LSB = WORD_W;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer DEPTH_VALUE = FIFO_DEPTH;
  localparam [COUNT_W-1:0] COUNT_LIMIT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [LINE_W-1:0] FIRST_LINE = `LMF_CMD_FIRST_LINE;

  // DESCRIPTOR DECODE
  wire [          OPCODE_W-1:0] desc_opcode;
  wire [`LMF_CMD_SEQ_NUM_W-1:0] seq_number;
  reg                           opcode_direct;
  wire                          opcode_procedure;
  wire                          directory_hit;
  reg  [     `LMF_CMD_ST_W-1:0] accept_state;
  wire [            LINE_W-1:0] accept_line;

  assign desc_opcode = desc_data[OPCODE_W-1:0];
  assign seq_number = desc_data[SEQ_LSB+:`LMF_CMD_SEQ_NUM_W];
  assign dir_index = seq_number[`LMF_CMD_DIR_IDX_W-1:0];
  assign opcode_procedure = (desc_opcode >= `LMF_CMD_D_PROC_FIRST) &&
      (desc_opcode <= `LMF_CMD_D_PROC_LAST);
  assign directory_hit = (seq_number[`LMF_CMD_SEQ_NUM_W-1:`LMF_CMD_DIR_IDX_W] == 0) && dir_valid &&
      (dir_opcode == desc_opcode) && (dir_line >= FIRST_LINE);

  always @* begin
    case (desc_opcode)
      `LMF_CMD_D_JOB_END, `LMF_CMD_D_FENCE, `LMF_CMD_D_FREE, `LMF_CMD_D_LOAD, `LMF_CMD_D_STORE,
      `LMF_CMD_D_UOP:
      opcode_direct = 1'b1;
      default: opcode_direct = 1'b0;
    endcase
    if (opcode_direct) begin
      accept_state = `LMF_CMD_ST_DIRECT;
    end else if (opcode_procedure && directory_hit) begin
      accept_state = `LMF_CMD_ST_HEADER;
    end else begin
      accept_state = `LMF_CMD_ST_BAD;
    end
  end

  assign accept_line = (accept_state == `LMF_CMD_ST_HEADER) ? dir_line : {LINE_W{1'b0}};

  // HAND-OVER
  // Descriptors of a context being killed, or blocked by its own fault, are taken and dropped so
  // that the context manager can flush its queue.
  wire [CTXS-1:0] holding;
  wire [CTXS-1:0] in_pipe;
  wire [CTXS-1:0] in_fifo;
  wire [CTXS-1:0] blocked;
  wire            desc_discard;
  wire            accept;

  assign desc_discard = (kill_valid && (kill_ctx == desc_ctx)) || blocked[desc_ctx];
  // Without a descriptor the context field is not known, so ready is taken high to keep it
  // from going unknown after reset. The skid register of the context manager ignores it then.
  assign desc_ready = rst_n && (!desc_valid || desc_discard || !holding[desc_ctx]);
  assign accept = desc_valid && desc_ready && !desc_discard;

  // COMMAND STORE
  // Descriptor words 1 to 11 of the command each context holds, read when the context is picked.
  wire [KEEP*CODE_W-1:0] keep_code;

  genvar word;
  generate
    for (word = 0; word < KEEP; word = word + 1) begin : g_keep
      lmf_secded_enc u_enc (
          .data(desc_data[(word+1)*WORD_W+:WORD_W]),
          .code(keep_code[word*CODE_W+:CODE_W])
      );
    end
  endgenerate

  wire [ CTXS-1:0] grant;
  wire             picked;
  reg  [CTX_W-1:0] pick_ctx;

  lmf_ram_1r1w #(
      .DEPTH(CTXS),
      .WIDTH(KEEP * CODE_W)
  ) u_commands (
      .clk  (clk),
      .re   (picked),
      .raddr(pick_ctx),
      .rdata(p1_desc_code),
      .we   (accept),
      .waddr(desc_ctx),
      .wdata(keep_code)
  );

  // SEQUENCERS
  wire [             CTXS-1:0] request;
  wire [CTXS*`LMF_CMD_K_W-1:0] seq_kind;
  wire [      CTXS*LINE_W-1:0] seq_line;
  wire [    CTXS*OPCODE_W-1:0] seq_opcode;
  wire [ CTXS*LOOPS*IDX_W-1:0] seq_indices;
  wire [       CTXS*IDX_W-1:0] seq_variable;
  wire [       CTXS*IDX_W-1:0] seq_bound;
  wire [    CTXS*GADGET_W-1:0] seq_gadget;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX_INDEX = ctx;
      wire end_here;

      assign end_here = end_valid && (end_ctx == CTX_INDEX);

      lmf_cmd_sequencer u_sequencer (
          .clk            (clk),
          .rst_n          (rst_n),
          .accept         (accept && (desc_ctx == CTX_INDEX)),
          .accept_state   (accept_state),
          .accept_line    (accept_line),
          .accept_opcode  (desc_opcode),
          .credit         (sb_ctx_credit[ctx]),
          .kill           (kill_valid && (kill_ctx == CTX_INDEX)),
          .grant          (grant[ctx]),
          .request        (request[ctx]),
          .kind           (seq_kind[ctx*`LMF_CMD_K_W+:`LMF_CMD_K_W]),
          .line           (seq_line[ctx*LINE_W+:LINE_W]),
          .opcode         (seq_opcode[ctx*OPCODE_W+:OPCODE_W]),
          .indices        (seq_indices[ctx*LOOPS*IDX_W+:LOOPS*IDX_W]),
          .variable       (seq_variable[ctx*IDX_W+:IDX_W]),
          .bound          (seq_bound[ctx*IDX_W+:IDX_W]),
          .gadget         (seq_gadget[ctx*GADGET_W+:GADGET_W]),
          .header_load    (header_load && (header_ctx == CTX_INDEX)),
          .header_end     (header_end),
          .header_enable  (header_enable),
          .header_first   (header_first),
          .header_last    (header_last),
          .header_limit   (header_limit),
          .header_variable(header_variable),
          .header_bound   (header_bound),
          .header_tree    (header_tree),
          .header_gadget  (header_gadget),
          .start          (end_here && end_start),
          .push           (end_here && end_push),
          .leave          (end_here && !end_push),
          .fault          (end_here && end_fault),
          .pop            (pop_valid && (head_ctx == CTX_INDEX)),
          .offered        (head_valid && (head_ctx == CTX_INDEX)),
          .discard        (discard && (head_ctx == CTX_INDEX)),
          .unblock        (unblock_valid && (unblock_ctx == CTX_INDEX)),
          .holding        (holding[ctx]),
          .in_pipe        (in_pipe[ctx]),
          .in_fifo        (in_fifo[ctx]),
          .stale          (stale[ctx]),
          .blocked        (blocked[ctx])
      );

      assign cmd_ctx_idle[ctx] = !holding[ctx] && !in_pipe[ctx] && !in_fifo[ctx];
    end
  endgenerate

  assign kill_ack = rst_n && kill_valid && !holding[kill_ctx] && !in_pipe[kill_ctx] &&
      !in_fifo[kill_ctx];

  // OUTPUT BUFFER CREDIT
  // Every operation from its pick to its dispatch, exit or discard holds one place of the output
  // buffer, so a push never finds it full.
  reg  [COUNT_W-1:0] flight_count_reg;
  reg  [COUNT_W-1:0] flight_count_next;
  wire               kill_drop;
  wire               leave_any;

  assign kill_drop = kill_valid && in_pipe[kill_ctx];
  assign leave_any = end_valid && !end_push;

  always @* begin
    flight_count_next = flight_count_reg;
    if (picked) flight_count_next = flight_count_next + COUNT_ONE;
    if (pop_valid || discard) flight_count_next = flight_count_next - COUNT_ONE;
    if (leave_any) flight_count_next = flight_count_next - COUNT_ONE;
    if (kill_drop) flight_count_next = flight_count_next - COUNT_ONE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count_reg <= {COUNT_W{1'b0}};
    end else begin
      flight_count_reg <= flight_count_next;
    end
  end

  // PICK
  wire [CTXS-1:0] eligible;

  assign eligible = request & {CTXS{(flight_count_reg < COUNT_LIMIT) && !host_busy}};

  lmf_rr_arb #(
      .N(CTXS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(1'b1),
      .grant  (grant)
  );

  assign picked = |grant;

  reg [`LMF_CMD_K_W-1:0] pick_kind;
  reg [LINE_W-1:0] pick_line;
  reg [OPCODE_W-1:0] pick_opcode;
  reg [LOOPS*IDX_W-1:0] pick_indices;
  reg [IDX_W-1:0] pick_variable;
  reg [IDX_W-1:0] pick_bound;
  reg [GADGET_W-1:0] pick_gadget;
  integer select;

  always @* begin
    pick_ctx      = {CTX_W{1'b0}};
    pick_kind     = {`LMF_CMD_K_W{1'b0}};
    pick_line     = {LINE_W{1'b0}};
    pick_opcode   = {OPCODE_W{1'b0}};
    pick_indices  = {(LOOPS * IDX_W) {1'b0}};
    pick_variable = {IDX_W{1'b0}};
    pick_bound    = {IDX_W{1'b0}};
    pick_gadget   = {GADGET_W{1'b0}};
    for (select = 0; select < CTXS; select = select + 1) begin
      pick_ctx = pick_ctx | ({CTX_W{grant[select]}} & select[CTX_W-1:0]);
      pick_kind = pick_kind | ({`LMF_CMD_K_W{grant[select]}} &
          seq_kind[select*`LMF_CMD_K_W+:`LMF_CMD_K_W]);
      pick_line = pick_line | ({LINE_W{grant[select]}} & seq_line[select*LINE_W+:LINE_W]);
      pick_opcode = pick_opcode | ({OPCODE_W{grant[select]}} &
          seq_opcode[select*OPCODE_W+:OPCODE_W]);
      pick_indices = pick_indices | ({(LOOPS * IDX_W) {grant[select]}} &
          seq_indices[select*LOOPS*IDX_W+:LOOPS*IDX_W]);
      pick_variable = pick_variable | ({IDX_W{grant[select]}} & seq_variable[select*IDX_W+:IDX_W]);
      pick_bound = pick_bound | ({IDX_W{grant[select]}} & seq_bound[select*IDX_W+:IDX_W]);
      pick_gadget = pick_gadget | ({GADGET_W{grant[select]}} &
          seq_gadget[select*GADGET_W+:GADGET_W]);
    end
  end

  assign line_rd_valid = picked &&
      ((pick_kind == `LMF_CMD_K_HEADER) || (pick_kind == `LMF_CMD_K_ENTRY));
  assign line_rd_line = pick_line;

  // FIRST STAGE
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= picked;
    end
  end

  always @(posedge clk) begin
    if (picked) begin
      p1_ctx      <= pick_ctx;
      p1_kind     <= pick_kind;
      p1_line     <= pick_line;
      p1_opcode   <= pick_opcode;
      p1_indices  <= pick_indices;
      p1_variable <= pick_variable;
      p1_bound    <= pick_bound;
      p1_gadget   <= pick_gadget;
    end
  end

endmodule
