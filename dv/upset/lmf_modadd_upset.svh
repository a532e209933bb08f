// LAYOUT
// The includer defines UPSET_TARGET as the path of an lmf_modadd or lmf_modsub, UPSET_CHECKER as the
// name of its bound checker, UPSET_STAGES and UPSET_META_WIDTH as its parameters, and UPSET_MIDDLE
// when it has two stages, and includes this file once per unit inside a named block.
localparam UPSET_SELECT = 0;
localparam UPSET_MID_RESULT = UPSET_SELECT + 1;
localparam UPSET_MID_PRED = UPSET_MID_RESULT + 33;
localparam UPSET_MID_Q = UPSET_MID_PRED + 7;
localparam UPSET_RESULT = UPSET_MID_RESULT + ((`UPSET_STAGES == 2) ? 33 + 7 + 32 : 0);
localparam UPSET_RESULT_RES = UPSET_RESULT + 32;
localparam UPSET_ERR = UPSET_RESULT_RES + 7;
localparam UPSET_META = UPSET_ERR + 1;
localparam UPSET_PARITY = UPSET_META + `UPSET_STAGES * `UPSET_META_WIDTH;
localparam UPSET_VALID = UPSET_PARITY + `UPSET_STAGES;
localparam UPSET_SHADOW = UPSET_VALID + `UPSET_STAGES;
localparam UPSET_POINTS = UPSET_SHADOW + `UPSET_STAGES;

// Stage whose valid bit marks a live word in the register that holds this point. The select net
// feeds the stage 1 registers.
function automatic integer upset_stage(input integer point);
  begin
    if (point < UPSET_RESULT) upset_stage = 1;
    else if (point < UPSET_META) upset_stage = `UPSET_STAGES;
    else if (point < UPSET_PARITY) upset_stage = 1 + (point - UPSET_META) / `UPSET_META_WIDTH;
    else upset_stage = 1 + (point - UPSET_PARITY) % `UPSET_STAGES;
  end
endfunction

function automatic reg upset_live(input integer stage);
  upset_live = (stage == 0) ? `UPSET_TARGET.in_valid : `UPSET_TARGET.valid_reg[stage];
endfunction

reg upset_forced;  // a procedural force may not take an automatic variable

// The bound checker stops comparing until the pipeline has run clean again. A build that binds no
// lane checkers defines LMF_UPSET_NO_CHECKERS, because Verilator resolves these names even in a
// generate loop of no iterations.
task automatic upset_note;
`ifdef LMF_SVA
`ifndef LMF_UPSET_NO_CHECKERS
  `UPSET_TARGET.`UPSET_CHECKER.upsets = `UPSET_TARGET.`UPSET_CHECKER.upsets + 1;
`endif
`endif
endtask

// UPSET
// A register point is flipped just after a rising edge, as an upset of the stored bit. The select
// net is forced to its complement for the one rising edge that samples it. Called after a falling
// edge. With wait_live set, the upset waits for a live word in the point's stage.
task automatic upset(input integer point, input reg wait_live);
  integer stage;
  integer bit_index;
  begin
    stage = upset_stage(point);
    if (point == UPSET_SELECT) begin
      #1;
      while (wait_live && !upset_live(stage - 1)) begin
        @(negedge `UPSET_TARGET.clk);
        #1;
      end
      upset_forced = !`UPSET_TARGET.select;
      force `UPSET_TARGET.select = upset_forced;
      upset_note();
      @(posedge `UPSET_TARGET.clk);
      #1;
      release `UPSET_TARGET.select;
    end else begin
      @(posedge `UPSET_TARGET.clk);
      #1;
      while (wait_live && !upset_live(stage)) begin
        @(posedge `UPSET_TARGET.clk);
        #1;
      end
      upset_note();
      if (point < UPSET_RESULT) begin
`ifdef UPSET_MIDDLE
        if (point < UPSET_MID_PRED) begin
          bit_index = point - UPSET_MID_RESULT;
          `UPSET_TARGET.g_middle.result_mid_reg[bit_index] =
              !`UPSET_TARGET.g_middle.result_mid_reg[bit_index];
        end else if (point < UPSET_MID_Q) begin
          bit_index = point - UPSET_MID_PRED;
          `UPSET_TARGET.g_middle.pred_res_mid_reg[bit_index] =
              !`UPSET_TARGET.g_middle.pred_res_mid_reg[bit_index];
        end else begin
          bit_index = point - UPSET_MID_Q;
          `UPSET_TARGET.g_middle.q_mid_reg[bit_index] = !`UPSET_TARGET.g_middle.q_mid_reg[bit_index];
        end
`endif
      end else if (point < UPSET_RESULT_RES) begin
        bit_index = point - UPSET_RESULT;
        `UPSET_TARGET.result_reg[bit_index] = !`UPSET_TARGET.result_reg[bit_index];
      end else if (point < UPSET_ERR) begin
        bit_index = point - UPSET_RESULT_RES;
        `UPSET_TARGET.result_res_reg[bit_index] = !`UPSET_TARGET.result_res_reg[bit_index];
      end else if (point < UPSET_META) begin
        `UPSET_TARGET.err_reg = !`UPSET_TARGET.err_reg;
      end else if (point < UPSET_PARITY) begin
        bit_index = (point - UPSET_META) % `UPSET_META_WIDTH;
        `UPSET_TARGET.meta_reg[stage][bit_index] = !`UPSET_TARGET.meta_reg[stage][bit_index];
      end else if (point < UPSET_VALID) begin
        `UPSET_TARGET.parity_reg[stage] = !`UPSET_TARGET.parity_reg[stage];
      end else if (point < UPSET_SHADOW) begin
        `UPSET_TARGET.valid_reg[stage] = !`UPSET_TARGET.valid_reg[stage];
      end else begin
        `UPSET_TARGET.shadow_reg[stage] = !`UPSET_TARGET.shadow_reg[stage];
      end
    end
  end
endtask

// MIDDLE MODULUS NOTE
// Called right after upset() on a two-stage unit. For a point in q_mid_reg it gives the bound before
// and after the upset and the word that the range check compared with it.
function automatic string upset_middle_note(input integer point);
  upset_middle_note = "";
`ifdef UPSET_MIDDLE
  if (point >= UPSET_MID_Q && point < UPSET_RESULT)
    upset_middle_note = $sformatf(
        "q_mid_reg bit %0d, q 0x%08h read as 0x%08h, word 0x%09h",
        point - UPSET_MID_Q,
        `UPSET_TARGET.g_middle.q_mid_reg ^ (32'd1 << (point - UPSET_MID_Q)),
        `UPSET_TARGET.g_middle.q_mid_reg,
        `UPSET_TARGET.g_middle.result_mid_reg
    );
`endif
endfunction
