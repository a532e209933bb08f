// LAYOUT
// The includer defines UPSET_TARGET as the path of the lane and includes this file once per lane
// inside a named block. The points cover a few registers on each path of the lane.
localparam UPSET_QUOT_ESTIMATE = 0;
localparam UPSET_REM = UPSET_QUOT_ESTIMATE + 32;
localparam UPSET_K = UPSET_REM + 33;
localparam UPSET_REDUCED = UPSET_K + 13;
localparam UPSET_DIGIT = UPSET_REDUCED + 33;
localparam UPSET_STORED = UPSET_DIGIT + 32;
localparam UPSET_POINTS = UPSET_STORED + 32;

function automatic integer upset_stage(input integer point);
  begin
    if (point < UPSET_REM) upset_stage = 6;
    else if (point < UPSET_K) upset_stage = 9;
    else if (point < UPSET_REDUCED) upset_stage = 11;
    else if (point < UPSET_DIGIT) upset_stage = 14;
    else if (point < UPSET_STORED) upset_stage = 11;
    else upset_stage = 12;
  end
endfunction

// UPSET
// The point is flipped just after a rising edge, as an upset of the stored bit. Called after a
// falling edge. With wait_live set, the upset waits for a live word in the point's stage.
task automatic upset(input integer point, input reg wait_live);
  integer stage;
  integer bit_index;
  begin
    stage = upset_stage(point);
    @(posedge `UPSET_TARGET.clk);
    #1;
    while (wait_live && !`UPSET_TARGET.valid_reg[stage]) begin
      @(posedge `UPSET_TARGET.clk);
      #1;
    end
    if (point < UPSET_REM) begin
      bit_index = point - UPSET_QUOT_ESTIMATE;
      `UPSET_TARGET.quot_estimate_reg[6][bit_index] = !`UPSET_TARGET.quot_estimate_reg[6][bit_index];
    end else if (point < UPSET_K) begin
      bit_index = point - UPSET_REM;
      `UPSET_TARGET.rem_reg[bit_index] = !`UPSET_TARGET.rem_reg[bit_index];
    end else if (point < UPSET_REDUCED) begin
      bit_index = point - UPSET_K;
      `UPSET_TARGET.k_reg[bit_index] = !`UPSET_TARGET.k_reg[bit_index];
    end else if (point < UPSET_DIGIT) begin
      bit_index = point - UPSET_REDUCED;
      `UPSET_TARGET.reduced_reg[bit_index] = !`UPSET_TARGET.reduced_reg[bit_index];
    end else if (point < UPSET_STORED) begin
      bit_index = point - UPSET_DIGIT;
      `UPSET_TARGET.digit_reg[bit_index] = !`UPSET_TARGET.digit_reg[bit_index];
    end else begin
      bit_index = point - UPSET_STORED;
      `UPSET_TARGET.stored_reg[bit_index] = !`UPSET_TARGET.stored_reg[bit_index];
    end
  end
endtask
