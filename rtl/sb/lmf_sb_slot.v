// One window entry: its micro-operation, phase, retry count and reservation state.
`include "lmf_defs.vh"

module lmf_sb_slot (
    input wire clk,
    input wire rst_n,

    // allocation at dispatch
    input wire                       alloc,
    input wire [     `LMF_UOP_W-1:0] alloc_uop,
    input wire [`LMF_UNIT_KINDS-2:0] alloc_port,
    input wire                       alloc_writes,
    input wire                       alloc_allocates,
    input wire                       alloc_barrier,
    input wire                       alloc_job_end,
    input wire [  `LMF_HANDLE_W-1:0] alloc_dst_lo,
    input wire [    `LMF_HANDLE_W:0] alloc_dst_hi,

    // events
    input wire                     bind_ok,
    input wire                     bind_fail,
    input wire                     pick,
    input wire                     launch,
    input wire                     cpl_hit,
    input wire [`LMF_STATUS_W-1:0] cpl_status,
    input wire                     killed,
    input wire                     blocked,     // context faulted or being killed
    input wire                     dep_clear,
    input wire                     rsv_ask,
    input wire                     rsv_answer,
    input wire                     rsv_fit,
    input wire                     rsv_final,
    input wire                     ctx_retire,  // an entry of this context leaves the window
    input wire                     retire,

    // state
    output wire                       valid,
    output wire [     `LMF_UOP_W-1:0] uop,
    output wire [     `LMF_CTX_W-1:0] ctx,
    output wire [`LMF_UNIT_KINDS-2:0] port,
    output wire                       writes,
    output wire                       barrier,
    output wire                       job_end,
    output wire [  `LMF_HANDLE_W-1:0] dst_lo,
    output wire [    `LMF_HANDLE_W:0] dst_hi,
    output wire                       issuable,
    output wire                       in_retry,
    output wire                       done,
    output wire                       commit,
    output wire                       clean,
    output wire                       tried,
    output wire                       need_rsv,
    output wire                       can_ask,
    output wire                       retire_seen
);

  localparam PORTS = `LMF_UNIT_KINDS - 1;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam UOP_W = `LMF_UOP_W;

  localparam [2:0] PH_BIND = 3'd0;  // waiting for the binding and its error pulse
  localparam [2:0] PH_WAIT = 3'd1;  // bound, waiting for hazards, pages and a port
  localparam [2:0] PH_PICK = 3'd2;  // offered on its issue port
  localparam [2:0] PH_RUN = 3'd3;
  localparam [2:0] PH_RETRY = 3'd4;  // first residue failure, waiting to reissue
  localparam [2:0] PH_DONE = 3'd5;  // final, waiting for its retire pulse

  localparam [1:0] RSV_NEED = 2'd0;
  localparam [1:0] RSV_OPEN = 2'd1;
  localparam [1:0] RSV_FIT = 2'd2;
  localparam [1:0] RSV_IDLE = 2'd3;  // did not fit, waits for a retire of its context

  reg                 valid_reg;
  reg  [         2:0] phase_reg;
  reg  [         2:0] phase_next;
  reg  [         1:0] rsv_reg;
  reg  [         1:0] rsv_next;
  reg                 again_reg;
  reg                 again_next;
  reg                 tried_reg;
  reg                 tried_next;
  reg                 commit_reg;
  reg                 commit_next;
  reg                 clean_reg;
  reg                 clean_next;
  reg  [   UOP_W-1:0] uop_reg;
  reg  [   PORTS-1:0] port_reg;
  reg                 writes_reg;
  reg                 barrier_reg;
  reg                 job_end_reg;
  reg  [HANDLE_W-1:0] dst_lo_reg;
  reg  [  HANDLE_W:0] dst_hi_reg;

  wire                control;
  wire                control_done;
  wire                drop;

  assign control = (port_reg == {PORTS{1'b0}});

  // Control entries (FENCE, JOB_END, FREE, NOP) complete in the window once their hazards clear.
  assign control_done = (phase_reg == PH_WAIT) && control && dep_clear && !blocked;

  // An entry with an open reservation request stays until the answer, which is matched by order.
  // An offered entry that its unit does not take in this cycle is withdrawn by the issue stage.
  assign drop = killed && ((((phase_reg == PH_WAIT) || (phase_reg == PH_RETRY)) &&
      (rsv_reg != RSV_OPEN)) || ((phase_reg == PH_PICK) && !launch));

  // PHASE
  always @* begin
    phase_next  = phase_reg;
    tried_next  = tried_reg;
    commit_next = commit_reg;
    clean_next  = clean_reg;
    case (phase_reg)
      PH_BIND: if (bind_ok) phase_next = PH_WAIT;
      PH_WAIT, PH_RETRY: begin
        if (drop) begin
          phase_next  = PH_DONE;
          commit_next = 1'b0;
        end else if (control_done) begin
          phase_next  = PH_DONE;
          commit_next = 1'b1;
        end else if (pick) begin
          phase_next = PH_PICK;
        end
      end
      PH_PICK: begin
        if (launch) begin
          phase_next = PH_RUN;
        end else if (drop) begin
          phase_next  = PH_DONE;
          commit_next = 1'b0;
        end
      end
      PH_RUN: begin
        if (cpl_hit) begin
          if (killed) begin
            phase_next  = PH_DONE;
            commit_next = 1'b0;
          end else if (cpl_status == `LMF_ST_CLEAN) begin
            phase_next  = PH_DONE;
            commit_next = 1'b1;
            clean_next  = 1'b1;
          end else if (((cpl_status == `LMF_ST_RESIDUE) || (cpl_status == `LMF_ST_TWIDDLE))
              && !tried_reg) begin
            phase_next = PH_RETRY;
            tried_next = 1'b1;
          end else begin
            phase_next  = PH_DONE;
            commit_next = 1'b0;
          end
        end
      end
      default: ;
    endcase
  end

  // RESERVATION
  always @* begin
    rsv_next   = rsv_reg;
    again_next = again_reg;
    case (rsv_reg)
      RSV_NEED: begin
        if (rsv_ask) begin
          rsv_next   = RSV_OPEN;
          again_next = ctx_retire;
        end
      end
      RSV_OPEN: begin
        if (rsv_answer) begin
          // A refusal that is not final asks again, because the memory manager is still
          // returning pages of this context and no further retire may come to wake the writer.
          if (rsv_fit) rsv_next = RSV_FIT;
          else if (again_reg || ctx_retire || !rsv_final) rsv_next = RSV_NEED;
          else rsv_next = RSV_IDLE;
        end else if (ctx_retire) begin
          again_next = 1'b1;
        end
      end
      RSV_IDLE: if (ctx_retire) rsv_next = RSV_NEED;
      default:  ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 1'b0;
      phase_reg  <= PH_BIND;
      rsv_reg    <= RSV_FIT;
      again_reg  <= 1'b0;
      tried_reg  <= 1'b0;
      commit_reg <= 1'b0;
      clean_reg  <= 1'b0;
    end else if (alloc) begin
      valid_reg  <= 1'b1;
      phase_reg  <= PH_BIND;
      rsv_reg    <= alloc_allocates ? RSV_NEED : RSV_FIT;
      again_reg  <= 1'b0;
      tried_reg  <= 1'b0;
      commit_reg <= 1'b0;
      clean_reg  <= 1'b0;
    end else if (bind_fail || retire) begin
      valid_reg <= 1'b0;
      phase_reg <= PH_BIND;
      rsv_reg   <= RSV_FIT;
    end else if (valid_reg) begin
      phase_reg  <= phase_next;
      rsv_reg    <= rsv_next;
      again_reg  <= again_next;
      tried_reg  <= tried_next;
      commit_reg <= commit_next;
      clean_reg  <= clean_next;
    end
  end

  // CLASS
  always @(posedge clk) begin
    if (!rst_n) begin
      port_reg    <= {PORTS{1'b0}};
      writes_reg  <= 1'b0;
      barrier_reg <= 1'b0;
      job_end_reg <= 1'b0;
    end else if (alloc) begin
      port_reg    <= alloc_port;
      writes_reg  <= alloc_writes;
      barrier_reg <= alloc_barrier;
      job_end_reg <= alloc_job_end;
    end
  end

  // PAYLOAD
  always @(posedge clk) begin
    if (alloc) begin
      uop_reg    <= alloc_uop;
      dst_lo_reg <= alloc_dst_lo;
      dst_hi_reg <= alloc_dst_hi;
    end
  end

  // OUTPUTS
  assign valid = valid_reg;
  assign uop = uop_reg;
  assign ctx = `LMF_UOP_CTX(uop_reg);
  assign port = port_reg;
  assign writes = writes_reg;
  assign barrier = barrier_reg;
  assign job_end = job_end_reg;
  assign dst_lo = dst_lo_reg;
  assign dst_hi = dst_hi_reg;
  assign issuable = valid_reg && !blocked && !control &&
      (((phase_reg == PH_WAIT) && dep_clear && (rsv_reg == RSV_FIT)) || (phase_reg == PH_RETRY));
  assign in_retry = valid_reg && (phase_reg == PH_RETRY);
  assign done = valid_reg && (phase_reg == PH_DONE);
  assign commit = commit_reg;
  assign clean = clean_reg;
  assign tried = tried_reg;
  assign need_rsv = valid_reg && (phase_reg != PH_DONE) && (rsv_reg != RSV_FIT);
  assign can_ask = valid_reg && (phase_reg == PH_WAIT) && (rsv_reg == RSV_NEED) && !blocked;
  assign retire_seen = again_reg;

endmodule
