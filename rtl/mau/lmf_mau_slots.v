// Two operation slots of a streaming unit with their status, kill and completion.
`include "lmf_defs.vh"

module lmf_mau_slots (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    input  wire [   `LMF_CTX_W-1:0] iss_ctx,
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    input  wire                     iss_bad,    // parameters the unit cannot run
    output wire                     cpl_valid,
    output wire [   `LMF_TAG_W-1:0] cpl_tag,
    output wire [`LMF_STATUS_W-1:0] cpl_status,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // accepted operation
    output wire accept,
    output wire accept_slot,
    output wire accept_halt,

    // constants of a slot set up
    input wire setup_done,
    input wire setup_slot,
    input wire setup_err,

    // slots
    output wire [             1:0] slot_valid,
    output wire                    slot_older,
    output wire [             1:0] slot_halt,
    output wire [             1:0] slot_ready,
    output wire [2*`LMF_TAG_W-1:0] slot_tag,

    // progress and errors
    input wire [1:0] streams_fin,
    input wire [1:0] busy,
    input wire [1:0] set_residue,
    input wire [1:0] set_uncorr,
    input wire [1:0] set_fatal
);

  localparam TAG_W = `LMF_TAG_W;
  localparam CTX_W = `LMF_CTX_W;

  reg     [              1:0] valid_reg;
  reg                         head_reg;  // older slot when both are valid
  reg     [              1:0] ready_reg;
  reg     [              1:0] killed_reg;
  reg     [              1:0] fatal_reg;
  reg     [              1:0] uncorr_reg;
  reg     [              1:0] residue_reg;
  reg     [        CTX_W-1:0] ctx_reg                                     [0:1];
  reg     [        TAG_W-1:0] tag_reg                                     [0:1];
  reg                         iss_ready_reg;
  reg                         cpl_valid_reg;
  reg     [        TAG_W-1:0] cpl_tag_reg;
  reg     [`LMF_STATUS_W-1:0] cpl_status_reg;
  reg                         kill_ack_reg;

  wire                        free_slot;
  wire                        killed_now;
  reg     [              1:0] done;
  reg                         done_valid;
  reg                         done_slot;
  reg     [`LMF_STATUS_W-1:0] done_status;
  reg     [              1:0] valid_next;
  reg                         holds_killed;
  integer                     slot;

  // ACCEPT
  // iss_ready promises a free slot for the cycle it is high in.
  assign accept = iss_valid && iss_ready_reg;
  assign free_slot = valid_reg[0];
  assign killed_now = kill_valid && (iss_ctx == kill_ctx);
  assign accept_slot = free_slot;
  assign accept_halt = iss_bad || killed_now;

  // COMPLETION
  // The write check of the last row returns in the cycle a slot can complete, so this cycle's
  // error pulses are folded into the status.
  always @* begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      done[slot] = valid_reg[slot] && ready_reg[slot] && streams_fin[slot] && !busy[slot];
    end
    done_valid = done[head_reg] || done[!head_reg];
    done_slot  = done[head_reg] ? head_reg : !head_reg;
    if (killed_reg[done_slot]) begin
      done_status = `LMF_ST_ABORTED;
    end else if (uncorr_reg[done_slot] || set_uncorr[done_slot] || set_fatal[done_slot]) begin
      done_status = `LMF_ST_UNCORR;
    end else if (residue_reg[done_slot] || set_residue[done_slot]) begin
      done_status = `LMF_ST_RESIDUE;
    end else begin
      done_status = `LMF_ST_CLEAN;
    end
  end

  always @* begin
    valid_next = valid_reg;
    if (done_valid) valid_next[done_slot] = 1'b0;
    if (accept) valid_next[free_slot] = 1'b1;
    holds_killed = accept && (iss_ctx == kill_ctx);
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (valid_next[slot] && !(accept && (free_slot == slot[0]))
          && (ctx_reg[slot] == kill_ctx)) begin
        holds_killed = 1'b1;
      end
    end
  end

  // SLOT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 2'b00;
      head_reg    <= 1'b0;
      ready_reg   <= 2'b00;
      killed_reg  <= 2'b00;
      fatal_reg   <= 2'b00;
      uncorr_reg  <= 2'b00;
      residue_reg <= 2'b00;
    end else begin
      valid_reg <= valid_next;
      if (done_valid && (done_slot == head_reg)) begin
        head_reg <= !head_reg;
      end else if (!valid_reg[head_reg] && accept) begin
        head_reg <= free_slot;
      end
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (valid_reg[slot] && kill_valid && (ctx_reg[slot] == kill_ctx)) killed_reg[slot] <= 1'b1;
        if (set_fatal[slot]) fatal_reg[slot] <= 1'b1;
        if (set_uncorr[slot] || set_fatal[slot]) uncorr_reg[slot] <= 1'b1;
        if (set_residue[slot]) residue_reg[slot] <= 1'b1;
      end
      if (setup_done) begin
        ready_reg[setup_slot] <= 1'b1;
        if (setup_err) residue_reg[setup_slot] <= 1'b1;
      end
      if (accept) begin
        ready_reg[free_slot]   <= 1'b0;
        killed_reg[free_slot]  <= killed_now;
        fatal_reg[free_slot]   <= iss_bad;
        uncorr_reg[free_slot]  <= iss_bad;
        residue_reg[free_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_reg[free_slot] <= iss_ctx;
      tag_reg[free_slot] <= iss_tag;
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      iss_ready_reg  <= 1'b0;
      cpl_valid_reg  <= 1'b0;
      cpl_tag_reg    <= {TAG_W{1'b0}};
      cpl_status_reg <= `LMF_ST_CLEAN;
      kill_ack_reg   <= 1'b0;
    end else begin
      iss_ready_reg <= !(&valid_next);
      cpl_valid_reg <= done_valid;
      if (done_valid) begin
        cpl_tag_reg    <= tag_reg[done_slot];
        cpl_status_reg <= done_status;
      end
      kill_ack_reg <= kill_valid && !holds_killed;
    end
  end

  assign iss_ready  = iss_ready_reg;
  assign cpl_valid  = cpl_valid_reg;
  assign cpl_tag    = cpl_tag_reg;
  assign cpl_status = cpl_status_reg;
  assign kill_ack   = kill_ack_reg;

  assign slot_valid = valid_reg;
  assign slot_older = head_reg;
  assign slot_halt  = killed_reg | fatal_reg;
  assign slot_ready = ready_reg;
  assign slot_tag   = {tag_reg[1], tag_reg[0]};

endmodule
