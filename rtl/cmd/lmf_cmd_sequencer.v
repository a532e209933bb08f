// One context's sequencer: the command it holds, its loop counters and its place in the sequence.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_sequencer (
    input wire clk,
    input wire rst_n,

    // command hand-over
    input wire                          accept,
    input wire [     `LMF_CMD_ST_W-1:0] accept_state,
    input wire [   `LMF_CMD_LINE_W-1:0] accept_line,
    input wire [`LMF_CMD_DESC_OP_W-1:0] accept_opcode,

    // selection
    input  wire                                     credit,
    input  wire                                     kill,
    input  wire                                     grant,
    output wire                                     request,
    output reg  [                 `LMF_CMD_K_W-1:0] kind,
    output wire [              `LMF_CMD_LINE_W-1:0] line,
    output wire [           `LMF_CMD_DESC_OP_W-1:0] opcode,
    output wire [`LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] indices,
    output wire [               `LMF_CMD_IDX_W-1:0] variable,
    output wire [               `LMF_CMD_IDX_W-1:0] bound,
    output wire [            `LMF_CMD_GADGET_W-1:0] gadget,

    // header results
    input wire                                      header_load,
    input wire [               `LMF_CMD_LINE_W-1:0] header_end,
    input wire [                `LMF_CMD_LOOPS-1:0] header_enable,
    input wire [`LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_first,
    input wire [`LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_last,
    input wire [ `LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] header_limit,     // count minus one
    input wire [                `LMF_CMD_IDX_W-1:0] header_variable,
    input wire [                `LMF_CMD_IDX_W-1:0] header_bound,
    input wire                                      header_tree,
    input wire [             `LMF_CMD_GADGET_W-1:0] header_gadget,

    // pipeline exit and dispatch
    input wire start,   // header checked clean
    input wire push,    // micro-operation entered the output buffer
    input wire leave,   // operation left the pipeline without a micro-operation
    input wire fault,
    input wire pop,     // micro-operation dispatched
    input wire offered, // micro-operation at the head of the output buffer
    input wire discard, // killed micro-operation left the output buffer without an offer
    input wire unblock, // a new parameter block arrived

    output wire holding,
    output wire in_pipe,  // an operation is between selection and the output buffer
    output wire in_fifo,  // a micro-operation waits in the output buffer
    output wire stale,    // a killed micro-operation waits in the output buffer
    output wire blocked
);

  localparam LOOPS = `LMF_CMD_LOOPS;
  localparam LINE_W = `LMF_CMD_LINE_W;
  localparam IDX_W = `LMF_CMD_IDX_W;
  localparam [LINE_W-1:0] LINE_ONE = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;

  reg [`LMF_CMD_ST_W-1:0] state_reg;
  reg [`LMF_CMD_ST_W-1:0] state_next;
  reg [LINE_W-1:0] line_reg;  // header line, then the entry to emit
  reg [LINE_W-1:0] line_next;
  reg [LINE_W-1:0] end_reg;
  reg [`LMF_CMD_DESC_OP_W-1:0] opcode_reg;
  reg [IDX_W-1:0] variable_reg;
  reg [IDX_W-1:0] bound_reg;
  reg tree_reg;  // header bit of a tree sequence
  reg [`LMF_CMD_GADGET_W-1:0] gadget_reg;
  reg in_pipe_reg;
  reg in_fifo_reg;
  reg stale_reg;
  reg blocked_reg;

  reg [LOOPS-1:0] enable_reg;
  wire [LOOPS*LINE_W-1:0] first_flat;
  wire [LOOPS*LINE_W-1:0] last_flat;
  wire [LOOPS*IDX_W-1:0] limit_flat;
  wire [LOOPS*IDX_W-1:0] index_flat;

  // TREE LEVELS
  // In a tree sequence loop 1 counts levels, and the V of loop 2 and of the entries is V halved
  // once more at every level, never below 1. Loop 1 runs at most 16 times, so the shift is 5 bits.
  // The level's V and loop 2 limit are registered to keep the shift off the loop step. They trail
  // the index of loop 1 by a cycle, which is safe because that index moves only at a grant and
  // the context is not picked again for at least 7 cycles.
  wire [IDX_W-1:0] halved;
  wire [IDX_W-1:0] seen_variable;
  reg [IDX_W-1:0] level_variable_reg;
  reg [IDX_W-1:0] level_limit_reg;

  assign halved = variable_reg >> ({1'b0, index_flat[IDX_W+:4]} + 5'd1);
  assign seen_variable = tree_reg ? level_variable_reg : variable_reg;

  always @(posedge clk) begin
    level_variable_reg <= (halved == {IDX_W{1'b0}}) ? IDX_ONE : halved;
    level_limit_reg    <= (halved == {IDX_W{1'b0}}) ? {IDX_W{1'b0}} : halved - IDX_ONE;
  end

  // LOOP STEP
  // Loop 2 is looked at first, so an inner loop that ends on the same entry as an outer one must
  // have the higher number. A loop that ends here and is exhausted restarts at index 0.
  reg [LOOPS-1:0] at_end;
  reg [LOOPS-1:0] more;
  reg [LOOPS-1:0] take;
  reg [LOOPS-1:0] restart;
  reg [LINE_W-1:0] jump_line;
  reg finished;
  integer loop;

  always @* begin
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin
      at_end[loop] = enable_reg[loop] && (last_flat[loop*LINE_W+:LINE_W] == line_reg);
      more[loop]   = (index_flat[loop*IDX_W+:IDX_W] != limit_flat[loop*IDX_W+:IDX_W]);
    end
    if (tree_reg) begin
      more[2] = (index_flat[2*IDX_W+:IDX_W] != level_limit_reg);
    end
    take[2] = at_end[2] && more[2];
    take[1] = !take[2] && at_end[1] && more[1];
    take[0] = !take[2] && !take[1] && at_end[0] && more[0];
    restart[2] = at_end[2] && !more[2];
    restart[1] = !take[2] && at_end[1] && !more[1];
    restart[0] = !take[2] && !take[1] && at_end[0] && !more[0];
    jump_line  = take[2] ? first_flat[2*LINE_W+:LINE_W] :
                 take[1] ? first_flat[1*LINE_W+:LINE_W] : first_flat[0+:LINE_W];
    finished = !(|take) && (line_reg == end_reg);
  end

  // STATE
  always @* begin
    state_next = state_reg;
    line_next  = line_reg;
    if (kill || fault) begin
      state_next = `LMF_CMD_ST_IDLE;
    end else if (accept) begin
      state_next = accept_state;
      line_next  = accept_line;
    end else if (header_load) begin
      line_next = line_reg + LINE_ONE;
    end else if (start) begin
      state_next = `LMF_CMD_ST_RUN;
    end else if (grant) begin
      case (state_reg)
        `LMF_CMD_ST_RUN: begin
          if (finished) begin
            state_next = `LMF_CMD_ST_IDLE;
          end
          line_next = (|take) ? jump_line : line_reg + LINE_ONE;
        end
        `LMF_CMD_ST_HEADER: state_next = `LMF_CMD_ST_HEADER;
        default: state_next = `LMF_CMD_ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= `LMF_CMD_ST_IDLE;
      line_reg    <= {LINE_W{1'b0}};
      in_pipe_reg <= 1'b0;
      in_fifo_reg <= 1'b0;
      stale_reg   <= 1'b0;
      blocked_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      line_reg  <= line_next;
      if (kill) begin
        in_pipe_reg <= 1'b0;
      end else if (grant) begin
        in_pipe_reg <= 1'b1;
      end else if (push || leave) begin
        in_pipe_reg <= 1'b0;
      end
      // A killed micro-operation behind another context's is marked stale and is dropped
      // unoffered at the head, so the kill does not wait for that context's dispatch. One already
      // offered stays offered, and the scoreboard takes and drops it.
      if (push && !kill) begin
        in_fifo_reg <= 1'b1;
      end else if (pop || (kill && !offered)) begin
        in_fifo_reg <= 1'b0;
      end
      if (kill && in_fifo_reg && !offered) begin
        stale_reg <= 1'b1;
      end else if (discard) begin
        stale_reg <= 1'b0;
      end
      if (kill || unblock) begin
        blocked_reg <= 1'b0;
      end else if (fault) begin
        blocked_reg <= 1'b1;
      end
    end
  end

  // SEQUENCE POSITION
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= {LOOPS{1'b0}};
      tree_reg   <= 1'b0;
    end else if (header_load && !kill) begin
      enable_reg <= header_enable;
      tree_reg   <= header_tree;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      opcode_reg <= accept_opcode;
    end
    if (header_load) begin
      end_reg      <= header_end;
      variable_reg <= header_variable;
      bound_reg    <= header_bound;
      gadget_reg   <= header_gadget;
    end
  end

  genvar level;
  generate
    for (level = 0; level < LOOPS; level = level + 1) begin : g_loop
      reg [LINE_W-1:0] first_reg;
      reg [LINE_W-1:0] last_reg;
      reg [ IDX_W-1:0] limit_reg;
      reg [ IDX_W-1:0] index_reg;

      always @(posedge clk) begin
        if (header_load) begin
          first_reg <= header_first[level*LINE_W+:LINE_W];
          last_reg  <= header_last[level*LINE_W+:LINE_W];
          limit_reg <= header_limit[level*IDX_W+:IDX_W];
          index_reg <= {IDX_W{1'b0}};
        end else if (grant && (state_reg == `LMF_CMD_ST_RUN)) begin
          if (take[level]) begin
            index_reg <= index_reg + IDX_ONE;
          end else if (restart[level]) begin
            index_reg <= {IDX_W{1'b0}};
          end
        end
      end

      assign first_flat[level*LINE_W+:LINE_W] = first_reg;
      assign last_flat[level*LINE_W+:LINE_W]  = last_reg;
      assign limit_flat[level*IDX_W+:IDX_W]   = limit_reg;
      assign index_flat[level*IDX_W+:IDX_W]   = index_reg;
    end
  endgenerate

  // SELECTION
  // A context with an operation anywhere between pick and dispatch is not picked. Its credit bit
  // only says that it holds fewer than 8 window entries, so it is good for one dispatch. A stale
  // entry also holds the pick, so the buffer never holds two entries of one context.
  wire needs_credit;

  assign needs_credit = (state_reg == `LMF_CMD_ST_RUN) || (state_reg == `LMF_CMD_ST_DIRECT);
  assign request = (state_reg != `LMF_CMD_ST_IDLE) && !in_pipe_reg && !in_fifo_reg && !stale_reg &&
      !blocked_reg && !kill && (credit || !needs_credit);

  always @* begin
    case (state_reg)
      `LMF_CMD_ST_HEADER: kind = `LMF_CMD_K_HEADER;
      `LMF_CMD_ST_RUN: kind = `LMF_CMD_K_ENTRY;
      `LMF_CMD_ST_BAD: kind = `LMF_CMD_K_BAD;
      default: kind = `LMF_CMD_K_DIRECT;
    endcase
  end

  assign indices  = index_flat;
  assign line     = line_reg;
  assign opcode   = opcode_reg;
  assign variable = seen_variable;
  assign bound    = bound_reg;
  assign gadget   = gadget_reg;
  assign holding  = (state_reg != `LMF_CMD_ST_IDLE);
  assign in_pipe  = in_pipe_reg;
  assign in_fifo  = in_fifo_reg;
  assign stale    = stale_reg;
  assign blocked  = blocked_reg;

endmodule
