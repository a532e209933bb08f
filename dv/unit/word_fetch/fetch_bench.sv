// Word fetch against a translation model and a row model with random stalls and a random pick.
`include "lmf_defs.vh"

module fetch_bench #(
    parameter LANES = 256,
    parameter CASES = 400
) ();

  localparam LANE_W = `LMF_LANE_W;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam WATCHDOG_CYCLES = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = !clk;

  integer                                    cycles = 0;
  integer                                    errors = 0;
  reg                                        finished = 1'b0;

  // DUT PORTS
  reg                                        start = 1'b0;
  reg     [                            15:0] start_index = '0;
  wire                                       xlt_valid;
  reg                                        xlt_ready = 1'b0;
  wire    [            `LMF_BLOCK_IDX_W-1:0] xlt_block;
  reg                                        xlt_answer = 1'b0;
  reg     [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_pages = '0;
  reg                                        xlt_err = 1'b0;
  wire                                       rd_want;
  reg                                        rd_go = 1'b0;
  wire                                       rd_valid;
  reg                                        rd_ready = 1'b0;
  wire    [                 `LMF_BANK_W-1:0] rd_bank;
  wire    [                 `LMF_PAGE_W-1:0] rd_page;
  reg     [                LANES*LANE_W-1:0] rd_data = '0;
  wire                                       done;
  wire    [                      LANE_W-1:0] word;
  wire                                       poison;
  wire                                       residue_bad;
  wire                                       xlt_failed;
  wire                                       busy;

  lmf_word_fetch #(
      .LANES(LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_index(start_index),
      .xlt_valid  (xlt_valid),
      .xlt_ready  (xlt_ready),
      .xlt_block  (xlt_block),
      .xlt_answer (xlt_answer),
      .xlt_pages  (xlt_pages),
      .xlt_err    (xlt_err),
      .rd_want    (rd_want),
      .rd_go      (rd_go),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_bank    (rd_bank),
      .rd_page    (rd_page),
      .rd_data    (rd_data),
      .done       (done),
      .word       (word),
      .poison     (poison),
      .residue_bad(residue_bad),
      .xlt_failed (xlt_failed),
      .busy       (busy)
  );

  // MODELS
  // Page p of block b is 7 * (8 b + p) + 5 modulo 2^11, and word c of bank k of page g is a hash of
  // (g, k, c), so a wrong page, bank or lane shows in the data. Read data other than the fetch's own
  // row is noise, and so is the row outside its due cycle.
  integer answer_in = -1;
  reg pending_err = 1'b0;
  reg [RD_LAT-1:0] due = '0;
  reg [PAGE_W+1:0] due_addr[0:RD_LAT-1];
  integer poison_lane = -1;
  integer bad_lane = -1;

  function automatic [PAGE_W-1:0] page_of(input integer block, input integer entry);
    page_of = PAGE_W'(7 * (8 * block + entry) + 5);
  endfunction

  function automatic [31:0] value_of(input integer page, input integer bank, input integer lane);
    value_of = 32'((page * 4 + bank) * 1000003 + lane * 7919 + 12345) % 32'h7fff_ffff;
  endfunction

  always @(negedge clk) begin
    xlt_ready <= rst_n && ($urandom % 3 != 0);
    rd_ready  <= rst_n && ($urandom % 3 != 0);
    rd_go     <= rst_n && ($urandom % 2 != 0);
  end

  always @(posedge clk) begin
    integer entry;
    integer lane;
    integer index;
    reg [31:0] value;
    cycles <= cycles + 1;
    xlt_answer <= 1'b0;
    xlt_err <= 1'b0;
    if (!rst_n) begin
      answer_in = -1;
      due <= '0;
    end else begin
      if (answer_in == 0) begin
        xlt_answer <= 1'b1;
        xlt_err <= pending_err;
        for (entry = 0; entry < 8; entry = entry + 1) begin
          xlt_pages[entry*PAGE_W+:PAGE_W] <= page_of(xlt_block, entry);
        end
      end
      if (answer_in >= 0) answer_in = answer_in - 1;
      if (xlt_valid && xlt_ready) answer_in = 1 + ($urandom % 6);

      due <= {due[RD_LAT-2:0], rd_valid && rd_ready};
      due_addr[0] <= {rd_page, rd_bank};
      for (index = 1; index < RD_LAT; index = index + 1) due_addr[index] <= due_addr[index-1];
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (due[RD_LAT-2]) begin
          value = value_of(due_addr[RD_LAT-2][PAGE_W+1:2], due_addr[RD_LAT-2][1:0], lane);
          rd_data[lane*LANE_W+:LANE_W] <= {
            lane == poison_lane,
            7'(value % 127) ^ {6'd0, (lane == poison_lane) || (lane == bad_lane)},
            value
          };
        end else begin
          rd_data[lane*LANE_W+:LANE_W] <= {$urandom, $urandom};
        end
      end
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  // CASES
  integer index_list[0:9];

  initial begin
    index_list = '{
        0,
        1,
        LANES - 1,
        LANES,
        4 * LANES - 1,
        4 * LANES,
        32 * 4 * LANES - 1,
        32 * 4 * LANES,
        65534,
        65535
    };
  end

  task automatic fetch(input integer index, input integer kind);
    integer row;
    integer lane;
    integer waited;
    reg [31:0] expected;
    row = index >> LANE_LOG;
    lane = index % LANES;
    poison_lane = (kind == 1) ? lane : -1;
    bad_lane = (kind == 2) ? lane : (kind == 4) ? (lane ^ 1) : -1;
    pending_err = (kind == 3);
    expected = value_of(page_of(row / 32, (row / 4) % 8), row % 4, lane);
    @(negedge clk);
    while (busy) @(negedge clk);
    start = 1'b1;
    start_index = 16'(index);
    @(negedge clk);
    start  = 1'b0;
    waited = 0;
    while (!done) begin
      @(posedge clk);
      #1;
      waited = waited + 1;
    end
    if (kind == 3) begin
      if (!xlt_failed || poison || residue_bad) begin
        $display("FAIL index %0d: translation error gave failed %0d poison %0d residue %0d", index,
                 xlt_failed, poison, residue_bad);
        errors = errors + 1;
      end
    end else if (xlt_failed || word[31:0] !== expected || poison !== (kind == 1)
        || residue_bad !== (kind == 2)) begin
      $display("FAIL index %0d kind %0d: word %08x expected %08x, poison %0d, residue %0d", index,
               kind, word[31:0], expected, poison, residue_bad);
      errors = errors + 1;
    end
  endtask

  initial begin
    integer count;
    integer index;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // edges of the row, the page, the block and the index range
    foreach (index_list[position]) fetch(index_list[position], 0);

    // random words, every outcome
    for (count = 0; count < CASES; count = count + 1) begin
      index = $urandom % 65536;
      fetch(index, (count % 5 == 0) ? 1 + (count / 5) % 4 : 0);
    end

    // reset in mid-fetch, then a fetch at once
    @(negedge clk);
    while (busy) @(negedge clk);
    start = 1'b1;
    start_index = 16'd4321;
    @(negedge clk);
    start = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (busy) begin
      $display("FAIL busy after reset");
      errors = errors + 1;
    end
    fetch(54321, 0);

    if (errors == 0) $display("PASS word fetch at %0d lanes, %0d cycles", LANES, cycles);
    else $display("FAIL word fetch at %0d lanes, %0d errors", LANES, errors);
    finished = 1'b1;
  end

endmodule
