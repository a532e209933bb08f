// One scratchpad stream of a unit, with its translated blocks and its read credits.
`include "lmf_defs.vh"

module lmf_mau_stream #(
    parameter                   WRITE   = 0,
    parameter [`LMF_OPND_W-1:0] OPND    = `LMF_OPND_SRC0,
    parameter                   CREDITS = 8,               // rows the read buffer can take
    parameter                   EXTRA_W = 1                // row tag bits next to the slot
) (
    input wire clk,
    input wire rst_n,

    // operation slots
    input wire [              1:0] slot_valid,
    input wire                     slot_older,
    input wire [              1:0] slot_halt,
    input wire [2*`LMF_LOGN_W-1:0] slot_rows_log,
    input wire [ 2*`LMF_CNT_W-1:0] slot_last_limb,
    input wire [              1:0] slot_fixed,
    input wire [ 2*`LMF_TAG_W-1:0] slot_tag,

    // operation being accepted this cycle
    input wire                   new_valid,
    input wire                   new_slot,
    input wire                   new_use,
    input wire                   new_halt,
    input wire [`LMF_LOGN_W-1:0] new_rows_log,
    input wire [ `LMF_CNT_W-1:0] new_last_limb,
    input wire [ `LMF_TAG_W-1:0] new_tag,

    // translation
    output wire                                    xlt_want,
    output wire                                    xlt_urgent,
    output wire [                  `LMF_TAG_W-1:0] xlt_tag,
    output wire [                 `LMF_OPND_W-1:0] xlt_opnd,
    output wire [                  `LMF_CNT_W-1:0] xlt_limb,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_block,
    input  wire                                    xlt_grant,
    input  wire                                    xlt_answer,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_pages,
    input  wire                                    xlt_err,

    // bank spreading and flow control
    output wire                   raise_want,
    output wire [`LMF_BANK_W-1:0] raise_bank,
    input  wire                   raise_allow,
    output wire                   held,
    input  wire                   data_ok,      // write stream, a row of its slot is ready
    input  wire                   release_row,  // read stream, a buffered row left

    // scratchpad request
    output wire                   req_valid,
    input  wire                   req_ready,
    output wire [`LMF_BANK_W-1:0] req_bank,
    output wire [`LMF_PAGE_W-1:0] req_page,

    // status
    output wire             granted,
    output wire             back_valid,     // read data due, or write check due
    output wire [EXTRA_W:0] back_tag,
    output wire             current,
    output wire [      1:0] fin,
    output wire [      1:0] busy,
    output wire             xlt_fault,
    output wire             xlt_fault_slot
);

  localparam LOGN_W = `LMF_LOGN_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam BLOCK_W = `LMF_BLOCK_IDX_W;
  localparam BLOCK_PAGES = `LMF_BLOCK_PAGES;
  localparam ROW_W = `LMF_LOGN_MAX;
  localparam LATENCY = WRITE ? `LMF_SPM_WR_LATENCY : `LMF_SPM_RD_LATENCY;
  localparam BUSY_STAGES = WRITE ? LATENCY - 1 : LATENCY;
  localparam CREDIT_W = $clog2(CREDITS + 1);
  localparam BLOCK_ROW_LOG = 5;  // 8 pages of 4 rows

  localparam [ROW_W-1:0] ROW_ONE = 1;
  localparam [CNT_W-1:0] LIMB_ONE = 1;
  localparam [BLOCK_W-1:0] BLOCK_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = CREDITS;
  localparam [LOGN_W-1:0] BLOCK_LOG = BLOCK_ROW_LOG;

  // TABLE ENTRY STATES
  localparam [1:0] ENTRY_EMPTY = 2'd0;
  localparam [1:0] ENTRY_ASKED = 2'd1;
  localparam [1:0] ENTRY_READY = 2'd2;

  // WALK STATE
  reg active_reg;
  reg current_reg;
  reg [1:0] fin_reg;
  reg [ROW_W-1:0] row_reg;
  reg [CNT_W-1:0] limb_reg;
  reg issued_reg;  // every row of the run has been requested
  reg xlt_failed_reg;

  // BLOCK TABLE
  reg [1:0] state_reg[0:1];
  reg [BLOCK_PAGES*PAGE_W-1:0] pages_reg[0:1];
  reg head_reg;
  reg fill_reg;
  reg answer_ptr_reg;
  reg [CNT_W-1:0] prefetch_limb_reg;
  reg [BLOCK_W-1:0] prefetch_block_reg;
  reg prefetch_done_reg;

  // REQUEST
  reg req_valid_reg;
  reg [BANK_W-1:0] req_bank_reg;
  reg [PAGE_W-1:0] req_page_reg;
  reg req_slot_reg;
  reg [EXTRA_W-1:0] req_extra_reg;
  reg [CREDIT_W-1:0] outstanding_reg;

  // RESPONSE PIPE
  reg [LATENCY-1:0] back_valid_reg;
  reg [EXTRA_W:0] back_tag_reg[0:LATENCY-1];

  wire older_open;
  wire younger_open;
  wire reg_candidate;
  wire candidate_slot;
  wire new_candidate;
  wire start;
  wire start_new;
  wire field_slot;
  wire halt_current;
  wire finish;
  wire [LOGN_W-1:0] op_rows_log;
  wire [CNT_W-1:0] op_last_limb;
  wire op_fixed;
  wire [TAG_W-1:0] op_tag;
  wire [BLOCK_W-1:0] last_block;
  wire [ROW_W-1:0] last_row;
  wire fill_now;
  wire head_now;
  wire [1:0] fill_state;
  wire [1:0] head_state;
  wire [CNT_W-1:0] prefetch_limb_now;
  wire [BLOCK_W-1:0] prefetch_block_now;
  wire prefetch_done_now;
  wire any_asked;
  wire head_ready;
  wire [BLOCK_PAGES*PAGE_W-1:0] head_pages;
  wire gate;
  wire can_raise;
  wire raise;
  wire last_in_limb;
  wire last_in_block;
  wire grant_now;
  wire [EXTRA_W-1:0] limb_extra;
  wire [EXTRA_W:0] grant_tag;
  reg [1:0] busy_any;
  integer stage;
  integer slot;

  // NEXT OPERATION
  // An idle stream takes the older unfinished slot, or the operation being accepted when no slot
  // is waiting, so the first translation can leave in the cycle after the issue.
  assign older_open = slot_valid[slot_older] && !fin_reg[slot_older] && !slot_halt[slot_older];
  assign younger_open = slot_valid[!slot_older] && !fin_reg[!slot_older] && !slot_halt[!slot_older];
  assign reg_candidate = older_open || younger_open;
  assign new_candidate = new_valid && new_use && !new_halt && !reg_candidate;
  assign candidate_slot = older_open ? slot_older : (younger_open ? !slot_older : new_slot);
  assign start = !active_reg && (reg_candidate || new_candidate);

  // OPERATION FIELDS
  // The accepted operation's fields are used in its first cycle, before its slot holds them.
  assign start_new = start && !reg_candidate;
  assign field_slot = start ? candidate_slot : current_reg;
  assign op_rows_log = start_new ? new_rows_log : slot_rows_log[field_slot*LOGN_W+:LOGN_W];
  assign op_last_limb = start_new ? new_last_limb : slot_last_limb[field_slot*CNT_W+:CNT_W];
  assign op_tag = start_new ? new_tag : slot_tag[field_slot*TAG_W+:TAG_W];
  assign op_fixed = start ? 1'b0 : slot_fixed[current_reg];

  assign last_block = (op_rows_log > BLOCK_LOG)
      ? ((BLOCK_ONE << (op_rows_log - BLOCK_LOG)) - BLOCK_ONE) : {BLOCK_W{1'b0}};
  assign last_row = (ROW_ONE << op_rows_log) - ROW_ONE;

  // STOP CONDITIONS
  assign halt_current = slot_halt[current_reg] || xlt_failed_reg;
  assign any_asked = (state_reg[0] == ENTRY_ASKED) || (state_reg[1] == ENTRY_ASKED);
  assign finish = active_reg && !req_valid_reg && (issued_reg || halt_current) && !any_asked;

  // TRANSLATION REQUESTS
  assign fill_now = start ? 1'b0 : fill_reg;
  assign head_now = start ? 1'b0 : head_reg;
  assign fill_state = start ? ENTRY_EMPTY : state_reg[fill_now];
  assign head_state = start ? ENTRY_EMPTY : state_reg[head_now];
  assign prefetch_limb_now = start ? {CNT_W{1'b0}} : prefetch_limb_reg;
  assign prefetch_block_now = start ? {BLOCK_W{1'b0}} : prefetch_block_reg;
  assign prefetch_done_now = start ? 1'b0 : prefetch_done_reg;

  assign xlt_want = (start || (active_reg && !halt_current)) && !prefetch_done_now
      && (fill_state == ENTRY_EMPTY);
  assign xlt_urgent = (head_state == ENTRY_EMPTY);
  assign xlt_tag = op_tag;
  assign xlt_opnd = OPND;
  assign xlt_limb = op_fixed ? {CNT_W{1'b0}} : prefetch_limb_now;
  assign xlt_block = prefetch_block_now;

  // ROW REQUESTS
  // A block answered in this cycle can be used at once.
  assign head_ready = (state_reg[head_reg] == ENTRY_READY)
      || (xlt_answer && !xlt_err && (answer_ptr_reg == head_reg));
  assign head_pages = (state_reg[head_reg] == ENTRY_READY) ? pages_reg[head_reg] : xlt_pages;
  assign gate = WRITE ? data_ok : (outstanding_reg < CREDIT_LIMIT);
  assign can_raise = active_reg && !halt_current && !issued_reg && head_ready && gate
      && (!req_valid_reg || req_ready);
  assign raise = can_raise && raise_allow;
  assign raise_want = can_raise;
  assign raise_bank = row_reg[BANK_W-1:0];
  assign last_in_limb = (row_reg == last_row);
  assign last_in_block = (&row_reg[BLOCK_ROW_LOG-1:0]) || last_in_limb;

  // WALK
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      current_reg    <= 1'b0;
      fin_reg    <= 2'b11;
      row_reg    <= {ROW_W{1'b0}};
      limb_reg   <= {CNT_W{1'b0}};
      issued_reg <= 1'b0;
      xlt_failed_reg   <= 1'b0;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
        current_reg    <= candidate_slot;
        row_reg    <= {ROW_W{1'b0}};
        limb_reg   <= {CNT_W{1'b0}};
        issued_reg <= 1'b0;
        xlt_failed_reg   <= 1'b0;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
      if (xlt_answer && xlt_err) begin
        xlt_failed_reg <= 1'b1;
      end
      if (raise) begin
        if (last_in_limb) begin
          row_reg <= {ROW_W{1'b0}};
          if (limb_reg == op_last_limb) begin
            issued_reg <= 1'b1;
          end else begin
            limb_reg <= limb_reg + LIMB_ONE;
          end
        end else begin
          row_reg <= row_reg + ROW_ONE;
        end
      end

      // A slot is finished here when its run is done, when it is stopped, or when it never
      // needed this stream. The accept of a slot clears its flag again.
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (new_valid && (new_slot == slot[0])) begin
          fin_reg[slot] <= !new_use || new_halt;
        end else if (finish && (current_reg == slot[0])) begin
          fin_reg[slot] <= 1'b1;
        end else if (slot_valid[slot] && slot_halt[slot]
            && !(active_reg && (current_reg == slot[0]))) begin
          fin_reg[slot] <= 1'b1;
        end
      end
    end
  end

  // BLOCK TABLE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg[0]       <= ENTRY_EMPTY;
      state_reg[1]       <= ENTRY_EMPTY;
      head_reg           <= 1'b0;
      fill_reg           <= 1'b0;
      answer_ptr_reg     <= 1'b0;
      prefetch_limb_reg  <= {CNT_W{1'b0}};
      prefetch_block_reg <= {BLOCK_W{1'b0}};
      prefetch_done_reg  <= 1'b0;
    end else begin
      if (start) begin
        state_reg[0]       <= ENTRY_EMPTY;
        state_reg[1]       <= ENTRY_EMPTY;
        head_reg           <= 1'b0;
        fill_reg           <= 1'b0;
        answer_ptr_reg     <= 1'b0;
        prefetch_limb_reg  <= {CNT_W{1'b0}};
        prefetch_block_reg <= {BLOCK_W{1'b0}};
        prefetch_done_reg  <= 1'b0;
      end
      if (xlt_answer) begin
        state_reg[answer_ptr_reg] <= xlt_err ? ENTRY_EMPTY : ENTRY_READY;
        answer_ptr_reg <= !answer_ptr_reg;
      end
      if (raise && last_in_block) begin
        state_reg[head_reg] <= ENTRY_EMPTY;
        head_reg <= !head_reg;
      end
      if (xlt_grant) begin
        state_reg[fill_now] <= ENTRY_ASKED;
        fill_reg <= !fill_now;
        if (prefetch_block_now == last_block) begin
          prefetch_block_reg <= {BLOCK_W{1'b0}};
          if (prefetch_limb_now == op_last_limb) begin
            prefetch_done_reg <= 1'b1;
          end else begin
            prefetch_limb_reg <= prefetch_limb_now + LIMB_ONE;
          end
        end else begin
          prefetch_block_reg <= prefetch_block_now + BLOCK_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (xlt_answer) begin
      pages_reg[answer_ptr_reg] <= xlt_pages;
    end
  end

  // REQUEST REGISTER
  generate
    if (EXTRA_W >= CNT_W) begin : g_extra_wide
      assign limb_extra = {{(EXTRA_W - CNT_W) {1'b0}}, limb_reg};
    end else begin : g_extra_narrow
      assign limb_extra = limb_reg[EXTRA_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (raise) begin
      req_valid_reg <= 1'b1;
    end else if (req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (raise) begin
      req_bank_reg  <= row_reg[BANK_W-1:0];
      req_page_reg  <= head_pages[row_reg[BLOCK_ROW_LOG-1:BANK_W]*PAGE_W+:PAGE_W];
      req_slot_reg  <= current_reg;
      req_extra_reg <= limb_extra;
    end
  end

  assign req_valid = req_valid_reg;
  assign req_bank  = req_bank_reg;
  assign req_page  = req_page_reg;
  assign held      = req_valid_reg && !req_ready;
  assign grant_now = req_valid_reg && req_ready;
  assign granted   = grant_now;

  // READ CREDITS
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CREDIT_W{1'b0}};
    end else begin
      case ({
        raise && !WRITE, release_row
      })
        2'b10:   outstanding_reg <= outstanding_reg + CREDIT_ONE;
        2'b01:   outstanding_reg <= outstanding_reg - CREDIT_ONE;
        default: ;
      endcase
    end
  end

  // RESPONSE PIPE
  // Read data comes back exactly LATENCY cycles after the grant, the write check WR_LATENCY
  // cycles after it, so a shift register of slots says whose row is due.
  assign grant_tag = {req_extra_reg, req_slot_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= {LATENCY{1'b0}};
    end else begin
      back_valid_reg <= {back_valid_reg[LATENCY-2:0], grant_now};
    end
  end

  always @(posedge clk) begin
    back_tag_reg[0] <= grant_tag;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      back_tag_reg[stage] <= back_tag_reg[stage-1];
    end
  end

  always @* begin
    busy_any = 2'b00;
    for (stage = 0; stage < BUSY_STAGES; stage = stage + 1) begin
      if (back_valid_reg[stage]) begin
        busy_any[back_tag_reg[stage][0]] = 1'b1;
      end
    end
  end

  assign back_valid = back_valid_reg[LATENCY-1];
  assign back_tag = back_tag_reg[LATENCY-1];
  assign busy = busy_any;
  assign current = current_reg;
  assign fin = fin_reg;
  assign xlt_fault = xlt_answer && xlt_err;
  assign xlt_fault_slot = current_reg;

endmodule
