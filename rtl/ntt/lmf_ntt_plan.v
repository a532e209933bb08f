// Pass plan and twiddle-table layout for one degree, as a constant table.
`include "lmf_defs.vh"

module lmf_ntt_plan #(
    parameter LANES = 256
) (
    input  wire [`LMF_LOGN_W-1:0] logn,
    input  wire [            2:0] pass,            // forward pass index
    output wire                   supported,       // degree fits this lane count
    output wire [            3:0] pass_count,
    output wire                   radix4,
    output wire [            3:0] stage,           // first butterfly stage of the pass
    output wire [            7:0] lane_base,       // beat of the pass's first lane vector
    output wire [            2:0] lane_beats_log,  // log2 of the beats per lane vector
    output wire [            7:0] row_base,        // beat of the pass's first row record
    output wire [            3:0] row_log,         // log2 of the row records in the pass
    output wire [            7:0] total_beats
);

  localparam LANE_LOG = $clog2(LANES);
  localparam WORDS_PER_BEAT_LOG = 4;
  localparam RECORDS_PER_BEAT_LOG = 3;
  localparam LOGN_COUNT = `LMF_LOGN_MAX - `LMF_LOGN_MIN + 1;
  localparam PASS_SLOTS = 8;
  localparam ROWS_LOG_MIN = 2;
  localparam ROWS_LOG_MAX = 12;
  localparam [4:0] LOGN_MIN = `LMF_LOGN_MIN;
  localparam [2:0] LOGN_MIN_LOW = LOGN_MIN[2:0];

  // ENTRY LAYOUT
  localparam F_SUPPORTED = 0;
  localparam F_COUNT = 1;
  localparam F_RADIX4 = 5;
  localparam F_STAGE = 6;
  localparam F_LANE_BASE = 10;
  localparam F_LANE_LOG = 18;
  localparam F_ROW_BASE = 21;
  localparam F_ROW_LOG = 29;
  localparam F_TOTAL = 33;
  localparam ENTRY_W = 41;
  localparam ROM_W = LOGN_COUNT * PASS_SLOTS * ENTRY_W;

  function integer min_int;
    input integer a;
    input integer b;
    begin
      min_int = (a < b) ? a : b;
    end
  endfunction

  function integer max_int;
    input integer a;
    input integer b;
    begin
      max_int = (a > b) ? a : b;
    end
  endfunction

  function integer pass_stage;
    input integer n;
    input integer k;
    begin
      if ((n % 2 == 1) && (k == (n + 1) / 2 - 1)) pass_stage = n - 1;
      else pass_stage = 2 * k;
    end
  endfunction

  function [ENTRY_W-1:0] plan_entry;
    input integer n;
    input integer k;
    integer count;
    integer j;
    integer s;
    integer class_now;
    integer class_last;
    integer cursor;
    reg [7:0] class_base;
    integer row_cursor;
    integer rows_log;
    /* verilator lint_off UNUSEDSIGNAL */
    // Both are below 16 by construction, so only their low bits are stored.
    integer lane_log_value;
    integer row_log_value;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ENTRY_W-1:0] entry;
    begin
      entry = {ENTRY_W{1'b0}};
      count = (n + 1) / 2;
      rows_log = n - LANE_LOG;
      if (k < count && rows_log >= ROWS_LOG_MIN && rows_log <= ROWS_LOG_MAX) begin
        // lane vectors: one pair per distinct class, in forward pass order
        cursor = 1;
        class_last = -1;
        class_base = 8'd0;
        for (j = 0; j < count; j = j + 1) begin
          class_now = min_int(pass_stage(n, j), LANE_LOG);
          if (class_now != class_last) begin
            if (j <= k) class_base = cursor[7:0];
            cursor = cursor + 2 * max_int(1, (1 << class_now) >> WORDS_PER_BEAT_LOG);
            class_last = class_now;
          end
        end
        // row records: beat-aligned per pass
        row_cursor = cursor;
        for (j = 0; j < count; j = j + 1) begin
          if (j == k) entry[F_ROW_BASE+:8] = row_cursor[7:0];
          s = pass_stage(n, j);
          row_cursor = row_cursor +
              max_int(1, (1 << max_int(0, s - LANE_LOG)) >> RECORDS_PER_BEAT_LOG);
        end
        s = pass_stage(n, k);
        entry[F_SUPPORTED] = 1'b1;
        entry[F_COUNT+:4] = count[3:0];
        entry[F_RADIX4] = (s != n - 1) || (n % 2 == 0);
        entry[F_STAGE+:4] = s[3:0];
        entry[F_LANE_BASE+:8] = class_base;
        lane_log_value = max_int(0, min_int(s, LANE_LOG) - WORDS_PER_BEAT_LOG);
        row_log_value = max_int(0, s - LANE_LOG);
        entry[F_LANE_LOG+:3] = lane_log_value[2:0];
        entry[F_ROW_LOG+:4] = row_log_value[3:0];
        entry[F_TOTAL+:8] = row_cursor[7:0];
      end
      plan_entry = entry;
    end
  endfunction

  function [ROM_W-1:0] plan_rom;
    input integer unused;
    integer n;
    integer k;
    reg [ROM_W-1:0] rom;
    begin
      rom = {ROM_W{1'b0}};
      for (n = 0; n < LOGN_COUNT; n = n + 1) begin
        for (k = 0; k < PASS_SLOTS; k = k + 1) begin
          rom[(n*PASS_SLOTS+k)*ENTRY_W+:ENTRY_W] = plan_entry(n + `LMF_LOGN_MIN, k);
        end
      end
      plan_rom = rom;
    end
  endfunction

  localparam [ROM_W-1:0] ROM = plan_rom(0);

  reg  [ENTRY_W-1:0] entry;
  wire [        2:0] logn_index;

  // LOOKUP
  assign logn_index = logn[2:0] - LOGN_MIN_LOW;

  always @* begin
    entry = {ENTRY_W{1'b0}};
    if (logn >= `LMF_LOGN_MIN && logn <= `LMF_LOGN_MAX) begin
      entry = ROM[{logn_index, pass}*ENTRY_W+:ENTRY_W];
    end
  end

  assign supported = entry[F_SUPPORTED];
  assign pass_count = entry[F_COUNT+:4];
  assign radix4 = entry[F_RADIX4];
  assign stage = entry[F_STAGE+:4];
  assign lane_base = entry[F_LANE_BASE+:8];
  assign lane_beats_log = entry[F_LANE_LOG+:3];
  assign row_base = entry[F_ROW_BASE+:8];
  assign row_log = entry[F_ROW_LOG+:4];
  assign total_beats = entry[F_TOTAL+:8];

endmodule
