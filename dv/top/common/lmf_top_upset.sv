// Single-bit upsets on scratchpad read data and arithmetic lanes of lmf_top, classed by outcome.
// Harness builds without the campaign define LMF_TOP_NO_CAMPAIGN to leave this module out. The
// hierarchical references of a module that nothing instantiates keep pointing, in Verilator
// 5.052, at the generate blocks of the template modules. At 256 lanes the permutation unit uses
// lmf_modsub with its default parameters, the template loses g_middle, and the build fails on
// its freed variables.
`ifndef LMF_TOP_NO_CAMPAIGN
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

`define LMF_UPSET_NO_CHECKERS

// Waits up to LIVE_WAIT falling edges for a live word at the drawn point. A point still idle then is
// upset all the same and classed as masked.
`define LMF_UPSET_WAIT_LIVE(live) \
  waited = 0; \
  while (!(live) && waited < LIVE_WAIT && !stop) begin \
    @(negedge clk); \
    waited++; \
  end

module lmf_top_upset #(
    parameter int LANES = 16
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         run,
    input  wire  [15:0] faulted,   // contexts that ended with a fault record
    input  wire  [15:0] wrong,     // contexts with an OK record and a result unlike the model
    input  wire         report,
    output int          injected,
    output int          failures,
    output bit          finished
);

  localparam int TAGS = 1 << `LMF_TAG_W;
  localparam int UNITS = 4;  // MAU, NTT, permutation, scaling
  localparam int U_MAU = 0;
  localparam int U_NTT = 1;
  localparam int U_PERM = 2;
  localparam int U_SCALE = 3;
  localparam int GROUPS = UNITS + 1;  // the scratchpad is the last group

  // SITES
  localparam int S_SPM = 0;
  localparam int S_MAU_MUL = 1;
  localparam int S_MAU_ADD = 2;
  localparam int S_MAU_DELAY = 3;
  localparam int S_NTT_BFLY = 4;
  localparam int S_NTT_TWMUL = 5;
  localparam int S_NTT_IOTA = 6;
  localparam int S_NTT_WBUF = 7;
  localparam int S_PERM_NET = 8;
  localparam int S_PERM_ROT = 9;
  localparam int S_SCALE = 10;
  localparam int SITES = 11;

  // OUTCOMES
  localparam int O_CORRECTED = 0;
  localparam int O_RETRIED = 1;
  localparam int O_CONTAINED = 2;
  localparam int O_IDLE = 3;  // masked: no live word in the register
  localparam int O_NO_EFFECT = 4;  // masked: live, no check fired, every result equal to the model
  localparam int O_SILENT = 5;
  localparam int O_UNCORRECTED = 6;
  localparam int O_LOST = 7;  // armed, but the stream ended before a live word came
  localparam int O_MASKED = 8;  // live, no check fired, and a masking rule holds
  localparam int OUTCOMES = 9;

  // MASKING RULES
  localparam int R_NONE = 0;
  localparam int R_CHECK_ONLY = 1;  // q_mid_reg of a butterfly adder, read only by the range check
  localparam int R_M_KEPT = 2;  // qinv upset that left m = T * qinv mod 2^32 as it was
  localparam int R_TAG_UNUSED = 3;  // network tag bit in a row of an operation other than AUTO_COEF

  localparam int SPM_BANKS = 4;
  localparam int NTT_R2 = 8;  // two radix-2 butterflies in each of four units at 16 lanes
  localparam int NTT_TWMUL = 8;
  localparam int SCALE_LANES = 4;
  localparam int ROW_BITS = LANES * `LMF_LANE_W;
  localparam int SLOT_BITS = `LMF_LANE_W + `LMF_PERM_TAG_W(LANES);  // word and tag of one lane
  localparam int NET_BITS = LANES * SLOT_BITS;
  localparam int LIVE_TIMEOUT = 20000;
  localparam int LIVE_WAIT = 1000;
  localparam int RESOLVE_TIMEOUT = 200000;
  localparam int MAX_UPSETS = 1000;

  int budget = 0;
  int seed = 1;
  int gap[GROUPS];
  bit stop = 0;
  longint cycle = 0;
  int counts[SITES][OUTCOMES];

  // per upset, for the final classification
  int upset_site[MAX_UPSETS];
  int upset_outcome[MAX_UPSETS];
  logic [15:0] upset_contexts[MAX_UPSETS];
  int upset_detail[MAX_UPSETS];
  longint upset_cycle[MAX_UPSETS];
  int upset_rule[MAX_UPSETS];
  string upset_evidence[MAX_UPSETS];

  always @(posedge clk) cycle <= cycle + 1;

  // OPERATIONS IN FLIGHT
  // Issues and completions are seen at the unit ports of lmf_top, sampled after the falling edge.
  logic [TAGS-1:0] inflight[UNITS];
  logic [3:0] tag_context[UNITS][TAGS];

  // one tracked upset per unit
  bit track_active[UNITS];
  bit track_caught[UNITS];
  bit track_done[UNITS];
  int track_outcome[UNITS];
  logic [TAGS-1:0] track_pending[UNITS];
  logic [`LMF_TAG_W-1:0] track_tag[UNITS];
  longint track_cycle[UNITS];

  // A rule that needs to watch the pipeline after the upset holds rule_open until it has decided.
  bit rule_open[UNITS];
  int rule[UNITS];
  string evidence[UNITS];

  function automatic bit issue_seen(input int unit);
    case (unit)
      U_MAU: return dut.mau_iss_valid && dut.mau_iss_ready;
      U_NTT: return dut.ntt_iss_valid && dut.ntt_iss_ready;
      U_PERM: return dut.perm_iss_valid && dut.perm_iss_ready;
      default: return dut.scale_iss_valid && dut.scale_iss_ready;
    endcase
  endfunction

  function automatic logic [`LMF_UOP_W-1:0] issue_uop(input int unit);
    case (unit)
      U_MAU: return dut.mau_iss_uop;
      U_NTT: return dut.ntt_iss_uop;
      U_PERM: return dut.perm_iss_uop;
      default: return dut.scale_iss_uop;
    endcase
  endfunction

  function automatic logic [`LMF_TAG_W-1:0] issue_tag(input int unit);
    case (unit)
      U_MAU: return dut.mau_iss_tag;
      U_NTT: return dut.ntt_iss_tag;
      U_PERM: return dut.perm_iss_tag;
      default: return dut.scale_iss_tag;
    endcase
  endfunction

  function automatic bit completion_seen(input int unit);
    case (unit)
      U_MAU: return dut.mau_cpl_valid;
      U_NTT: return dut.ntt_cpl_valid;
      U_PERM: return dut.perm_cpl_valid;
      default: return dut.scale_cpl_valid;
    endcase
  endfunction

  function automatic logic [`LMF_TAG_W-1:0] completion_tag(input int unit);
    case (unit)
      U_MAU: return dut.mau_cpl_tag;
      U_NTT: return dut.ntt_cpl_tag;
      U_PERM: return dut.perm_cpl_tag;
      default: return dut.scale_cpl_tag;
    endcase
  endfunction

  function automatic logic [`LMF_STATUS_W-1:0] completion_status(input int unit);
    case (unit)
      U_MAU: return dut.mau_cpl_status;
      U_NTT: return dut.ntt_cpl_status;
      U_PERM: return dut.perm_cpl_status;
      default: return dut.scale_cpl_status;
    endcase
  endfunction

  always @(negedge clk) begin
    logic [`LMF_TAG_W-1:0] tag;
    logic [`LMF_STATUS_W-1:0] status;
    logic [`LMF_UOP_W-1:0] uop;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (!rst_n) begin
        inflight[unit] = '0;
        continue;
      end

      // completion first, since a tag can be issued again in the cycle it completes
      if (completion_seen(unit)) begin
        tag = completion_tag(unit);
        status = completion_status(unit);
        inflight[unit][tag] = 1'b0;
        if (track_active[unit] && !track_done[unit] && cycle > track_cycle[unit]) begin
          if (track_caught[unit]) begin
            if (tag == track_tag[unit]) begin
              track_outcome[unit] = O_CONTAINED;
              if (status == `LMF_ST_CLEAN) track_outcome[unit] = O_RETRIED;
              track_done[unit] = 1;
            end
          end else if (track_pending[unit][tag]) begin
            if (status == `LMF_ST_RESIDUE) begin
              track_caught[unit] = 1;
              track_tag[unit] = tag;
            end else begin
              track_pending[unit][tag] = 1'b0;
              if (track_pending[unit] == '0) begin
                track_outcome[unit] = O_NO_EFFECT;
                track_done[unit] = 1;
              end
            end
          end
        end
      end
      if (issue_seen(unit)) begin
        tag = issue_tag(unit);
        inflight[unit][tag] = 1'b1;
        uop = issue_uop(unit);
        tag_context[unit][tag] = 4'(`LMF_UOP_CTX(uop));
      end
    end
  end

  // Starts tracking an upset that has just been placed, and waits for its outcome.
  task automatic track(input int unit, input int site, input bit live, input int detail);
    int index;
    int waited;
    logic [15:0] contexts;
    index = injected;
    injected++;
    contexts = '0;
    for (int tag = 0; tag < TAGS; tag++) if (inflight[unit][tag]) contexts[tag_context[unit][tag]] = 1'b1;
    upset_site[index] = site;
    upset_outcome[index] = O_LOST;
    upset_contexts[index] = contexts;
    upset_detail[index] = detail;
    upset_cycle[index] = cycle;
    track_pending[unit] = inflight[unit];
    track_caught[unit] = 0;
    track_done[unit] = 0;
    track_cycle[unit] = cycle;
    track_outcome[unit] = O_IDLE;
    track_active[unit] = 1;
    if (inflight[unit] == '0) track_done[unit] = 1;
    waited = 0;
    while (!track_done[unit] && waited < RESOLVE_TIMEOUT && !(stop && waited > 20000)) begin
      @(negedge clk);
      waited++;
    end
    while (rule_open[unit]) @(negedge clk);
    track_active[unit] = 0;
    upset_rule[index] = rule[unit];
    upset_evidence[index] = evidence[unit];
    if (!track_done[unit]) begin
      $display("FAIL upset %0d at site %0d: operation still open after %0d cycles", index, site,
               waited);
      failures++;
      upset_outcome[index] = O_LOST;
    end else if (track_outcome[unit] == O_NO_EFFECT && !live) upset_outcome[index] = O_IDLE;
    else upset_outcome[index] = track_outcome[unit];
  endtask

  // Closes the qinv rule of a multiplier upset. The site process calls it after releasing its unit
  // process, so that the next placement keeps its timing.
  task automatic qinv_rule(input int unit, input bit kept, input logic [31:0] t_low,
                           input logic [31:0] m_seen, input logic [31:0] m_expected);
    rule[unit] = kept ? R_M_KEPT : R_NONE;
    evidence[unit] = $sformatf("T low 0x%08h, m 0x%08h, 0x%08h from the unflipped qinv", t_low,
                               m_seen, m_expected);
    rule_open[unit] = 0;
  endtask

  // SCRATCHPAD READ DATA
  // The 39-bit code word from the slice RAM is forced with one bit inverted for the one cycle in
  // which the decoder reads it. The word is live when the slice has a read in that cycle.
  event spm_request;
  int spm_lane;
  int spm_bank;
  int spm_bit;
  bit spm_done;
  bit spm_live;
  bit spm_corrected;

  genvar lane;
  genvar bank;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_spm_lane
      for (bank = 0; bank < SPM_BANKS; bank++) begin : g_spm_bank
        logic [`LMF_CODE_W-1:0] original;
        logic [`LMF_CODE_W-1:0] flipped;
        always @(spm_request) begin
          if (spm_lane == lane && spm_bank == bank) begin
            int waited;
            waited = 0;
            @(posedge clk);
            #1;
            while (!dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.read_valid_reg &&
                   waited < LIVE_TIMEOUT && !stop) begin
              @(posedge clk);
              #1;
              waited++;
            end
            spm_live = dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.read_valid_reg;
            original = dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.ram_rdata;
            flipped = original ^ (`LMF_CODE_W'(1) << spm_bit);
            force dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.ram_rdata = flipped;
            @(posedge clk);
            #1;
            release dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.ram_rdata;
            spm_corrected = dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.out_corrected_reg &&
                dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.out_data_reg[`LMF_WORD_W-1:0]
                == original[`LMF_WORD_W-1:0] &&
                !dut.u_spm.g_lane[lane].u_lane.g_bank[bank].u_slice.out_data_reg[`LMF_LANE_W-1];
            spm_done = 1;
          end
        end
      end
    end
  endgenerate

  // MAU LANES
  event mau_request;
  int mau_site;
  int mau_lane;
  int mau_point;
  bit mau_done;
  bit mau_live;

  generate
    for (lane = 0; lane < LANES; lane++) begin : g_mau_lane
      if (1) begin : g_mul
`define UPSET_TARGET dut.u_mau.g_lane[lane].u_lane.u_mul
`define UPSET_META_WIDTH 40
`include "lmf_modmul_lane_upset.svh"
`undef UPSET_META_WIDTH
`undef UPSET_TARGET
      end
      if (1) begin : g_add
`define UPSET_TARGET dut.u_mau.g_lane[lane].u_lane.u_add
`define UPSET_CHECKER u_lmf_modadd_chk
`define UPSET_STAGES 2
`define UPSET_MIDDLE
`define UPSET_META_WIDTH 2
`include "lmf_modadd_upset.svh"
`undef UPSET_META_WIDTH
`undef UPSET_MIDDLE
`undef UPSET_STAGES
`undef UPSET_CHECKER
`undef UPSET_TARGET
      end
      always @(mau_request) begin
        int waited;
        bit kept;
        logic [31:0] t_low;
        logic [31:0] m_seen;
        logic [31:0] m_expected;
        if (mau_lane == lane) begin
          if (mau_site == S_MAU_MUL) begin
            `LMF_UPSET_WAIT_LIVE(g_mul.upset_live(g_mul.upset_stage(mau_point)))
            mau_live = g_mul.upset_live(g_mul.upset_stage(mau_point));
            g_mul.upset(mau_point, mau_live);
            mau_live = g_mul.upset_live(g_mul.upset_stage(mau_point));
            if (mau_live && g_mul.upset_is_qinv(mau_point)) begin
              rule_open[U_MAU] = 1;
              mau_done = 1;
              g_mul.upset_qinv_kept(mau_point, kept, t_low, m_seen, m_expected);
              qinv_rule(U_MAU, kept, t_low, m_seen, m_expected);
            end
          end else if (mau_site == S_MAU_ADD) begin
            `LMF_UPSET_WAIT_LIVE(g_add.upset_live(g_add.upset_stage(mau_point)))
            mau_live = g_add.upset_live(g_add.upset_stage(mau_point));
            g_add.upset(mau_point, mau_live);
            mau_live = g_add.upset_live(g_add.upset_stage(mau_point));
          end else begin
            @(posedge clk);
            #1;
            waited = 0;
            while (!dut.u_mau.u_result.u_queue.g_word[lane].u_slice.g_flops.m_valid_reg && !stop &&
                   waited < LIVE_WAIT) begin
              @(posedge clk);
              #1;
              waited++;
            end
            mau_live = dut.u_mau.u_result.u_queue.g_word[lane].u_slice.g_flops.m_valid_reg;
            // The slice's own checker skips its held-data check for the edge after the flip.
`ifdef LMF_SVA
            dut.u_mau.u_result.u_queue.g_word[lane].u_slice.u_lmf_fifo_chk.upsets++;
`endif
            dut.u_mau.u_result.u_queue.g_word[lane].u_slice.g_flops.entries[
                dut.u_mau.u_result.u_queue.g_word[lane].u_slice.read_pointer_reg][mau_point] =
                !dut.u_mau.u_result.u_queue.g_word[lane].u_slice.g_flops.entries[
                dut.u_mau.u_result.u_queue.g_word[lane].u_slice.read_pointer_reg][mau_point];
          end
          mau_done = 1;
        end
      end
    end
  endgenerate

  // NTT BUTTERFLIES AND TWIDDLE MULTIPLIERS
  event ntt_request;
  int ntt_site;
  int ntt_index;
  int ntt_part;  // butterfly part: add, subtract, multiply, add, subtract, input register
  int ntt_point;
  bit ntt_done;
  bit ntt_live;

  genvar unit_index;
  genvar stage;
  generate
    for (unit_index = 0; unit_index < NTT_R2 / 2; unit_index++) begin : g_ntt_unit
      for (stage = 0; stage < 2; stage++) begin : g_ntt_stage
        if (1) begin : g_r2
`define UPSET_R2_INPUT
`define UPSET_R2_META 1
          if (stage == 0) begin : g_first
`define UPSET_R2 dut.u_ntt.u_core.g_unit[unit_index].u_first.u_bfly
`include "lmf_bfly_r2_upset.svh"
`undef UPSET_R2
          end else begin : g_second
`define UPSET_R2 dut.u_ntt.u_core.g_unit[unit_index].u_second.u_bfly
`include "lmf_bfly_r2_upset.svh"
`undef UPSET_R2
          end
`undef UPSET_R2_META
`undef UPSET_R2_INPUT
        end
      end
      always @(ntt_request) begin
        int waited;
        bit kept;
        logic [31:0] t_low;
        logic [31:0] m_seen;
        logic [31:0] m_expected;
        if (ntt_site == S_NTT_BFLY && ntt_index / 2 == unit_index) begin
          if (ntt_index % 2 == 0) begin
            case (ntt_part)
              0: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[0].g_r2.g_first.g_add_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_first.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_add_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_first.upset_stage(ntt_point));
                g_ntt_stage[0].g_r2.g_first.g_add_first.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_add_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_first.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[0].g_r2.g_first.g_add_first.upset_middle_note(ntt_point);
              end
              1: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_stage(ntt_point));
                g_ntt_stage[0].g_r2.g_first.g_sub_first.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[0].g_r2.g_first.g_sub_first.upset_middle_note(ntt_point);
              end
              2: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[0].g_r2.g_first.g_mul.upset_live(g_ntt_stage[0].g_r2.g_first.g_mul.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_mul.upset_live(g_ntt_stage[0].g_r2.g_first.g_mul.upset_stage(ntt_point));
                g_ntt_stage[0].g_r2.g_first.g_mul.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_mul.upset_live(g_ntt_stage[0].g_r2.g_first.g_mul.upset_stage(ntt_point));
                if (ntt_live && g_ntt_stage[0].g_r2.g_first.g_mul.upset_is_qinv(ntt_point)) begin
                  rule_open[U_NTT] = 1;
                  ntt_done = 1;
                  g_ntt_stage[0].g_r2.g_first.g_mul.upset_qinv_kept(ntt_point, kept, t_low, m_seen, m_expected);
                  qinv_rule(U_NTT, kept, t_low, m_seen, m_expected);
                end
              end
              3: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[0].g_r2.g_first.g_add_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_second.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_add_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_second.upset_stage(ntt_point));
                g_ntt_stage[0].g_r2.g_first.g_add_second.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_add_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_add_second.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[0].g_r2.g_first.g_add_second.upset_middle_note(ntt_point);
              end
              4: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_stage(ntt_point));
                g_ntt_stage[0].g_r2.g_first.g_sub_second.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_live(g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[0].g_r2.g_first.g_sub_second.upset_middle_note(ntt_point);
              end
              default: begin
                `LMF_UPSET_WAIT_LIVE(dut.u_ntt.u_core.g_unit[unit_index].u_first.u_bfly.g_input.valid_reg)
                g_ntt_stage[0].g_r2.g_first.upset_input(ntt_point);
                ntt_live = dut.u_ntt.u_core.g_unit[unit_index].u_first.u_bfly.g_input.valid_reg ^
                    (ntt_point == 0);
              end
            endcase
          end else begin
            case (ntt_part)
              0: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[1].g_r2.g_second.g_add_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_first.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_add_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_first.upset_stage(ntt_point));
                g_ntt_stage[1].g_r2.g_second.g_add_first.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_add_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_first.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[1].g_r2.g_second.g_add_first.upset_middle_note(ntt_point);
              end
              1: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_stage(ntt_point));
                g_ntt_stage[1].g_r2.g_second.g_sub_first.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[1].g_r2.g_second.g_sub_first.upset_middle_note(ntt_point);
              end
              2: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[1].g_r2.g_second.g_mul.upset_live(g_ntt_stage[1].g_r2.g_second.g_mul.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_mul.upset_live(g_ntt_stage[1].g_r2.g_second.g_mul.upset_stage(ntt_point));
                g_ntt_stage[1].g_r2.g_second.g_mul.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_mul.upset_live(g_ntt_stage[1].g_r2.g_second.g_mul.upset_stage(ntt_point));
                if (ntt_live && g_ntt_stage[1].g_r2.g_second.g_mul.upset_is_qinv(ntt_point)) begin
                  rule_open[U_NTT] = 1;
                  ntt_done = 1;
                  g_ntt_stage[1].g_r2.g_second.g_mul.upset_qinv_kept(ntt_point, kept, t_low, m_seen, m_expected);
                  qinv_rule(U_NTT, kept, t_low, m_seen, m_expected);
                end
              end
              3: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[1].g_r2.g_second.g_add_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_second.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_add_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_second.upset_stage(ntt_point));
                g_ntt_stage[1].g_r2.g_second.g_add_second.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_add_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_add_second.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[1].g_r2.g_second.g_add_second.upset_middle_note(ntt_point);
              end
              4: begin
                `LMF_UPSET_WAIT_LIVE(g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_stage(ntt_point)))
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_stage(ntt_point));
                g_ntt_stage[1].g_r2.g_second.g_sub_second.upset(ntt_point, ntt_live);
                ntt_live = g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_live(g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_stage(ntt_point));
                if (rule[U_NTT] == R_CHECK_ONLY) evidence[U_NTT] = g_ntt_stage[1].g_r2.g_second.g_sub_second.upset_middle_note(ntt_point);
              end
              default: begin
                `LMF_UPSET_WAIT_LIVE(dut.u_ntt.u_core.g_unit[unit_index].u_second.u_bfly.g_input.valid_reg)
                g_ntt_stage[1].g_r2.g_second.upset_input(ntt_point);
                ntt_live = dut.u_ntt.u_core.g_unit[unit_index].u_second.u_bfly.g_input.valid_reg ^
                    (ntt_point == 0);
              end
            endcase
          end
          ntt_done = 1;
        end
      end
    end

    for (unit_index = 0; unit_index < NTT_TWMUL; unit_index++) begin : g_ntt_twmul
      if (1) begin : g_mul
`define UPSET_TARGET dut.u_ntt.u_twmul.g_mul[unit_index].u_mul
`define UPSET_META_WIDTH 1
`include "lmf_modmul_lane_upset.svh"
`undef UPSET_META_WIDTH
`undef UPSET_TARGET
      end
      always @(ntt_request) begin
        int waited;
        bit kept;
        logic [31:0] t_low;
        logic [31:0] m_seen;
        logic [31:0] m_expected;
        if (ntt_site == S_NTT_TWMUL && ntt_index == unit_index) begin
          `LMF_UPSET_WAIT_LIVE(g_mul.upset_live(g_mul.upset_stage(ntt_point)))
          ntt_live = g_mul.upset_live(g_mul.upset_stage(ntt_point));
          g_mul.upset(ntt_point, ntt_live);
          ntt_live = g_mul.upset_live(g_mul.upset_stage(ntt_point));
          if (ntt_live && g_mul.upset_is_qinv(ntt_point)) begin
            rule_open[U_NTT] = 1;
            ntt_done = 1;
            g_mul.upset_qinv_kept(ntt_point, kept, t_low, m_seen, m_expected);
            qinv_rule(U_NTT, kept, t_low, m_seen, m_expected);
          end
          ntt_done = 1;
        end
      end
    end

    if (1) begin : g_ntt_iota
`define UPSET_TARGET dut.u_ntt.u_twl.u_iota_mul
`define UPSET_META_WIDTH (2 * `LMF_NTT_TW_W + 2)
`include "lmf_modmul_lane_upset.svh"
`undef UPSET_META_WIDTH
`undef UPSET_TARGET
      always @(ntt_request) begin
        int waited;
        bit kept;
        logic [31:0] t_low;
        logic [31:0] m_seen;
        logic [31:0] m_expected;
        if (ntt_site == S_NTT_IOTA) begin
          `LMF_UPSET_WAIT_LIVE(upset_live(upset_stage(ntt_point)))
          ntt_live = upset_live(upset_stage(ntt_point));
          upset(ntt_point, ntt_live);
          ntt_live = upset_live(upset_stage(ntt_point));
          if (ntt_live && upset_is_qinv(ntt_point)) begin
            rule_open[U_NTT] = 1;
            ntt_done = 1;
            upset_qinv_kept(ntt_point, kept, t_low, m_seen, m_expected);
            qinv_rule(U_NTT, kept, t_low, m_seen, m_expected);
          end
          ntt_done = 1;
        end
      end
    end
  endgenerate

  // The write buffer's output row waits for the write port, so a set valid marks a live row.
  always @(ntt_request) begin
    int waited;
    if (ntt_site == S_NTT_WBUF) begin
      @(posedge clk);
      #1;
      waited = 0;
      while (!dut.u_ntt.u_wbuf.out_valid_reg && !stop && waited < LIVE_WAIT) begin
        @(posedge clk);
        #1;
        waited++;
      end
      ntt_live = dut.u_ntt.u_wbuf.out_valid_reg;
      dut.u_ntt.u_wbuf.out_data_reg[ntt_point] = !dut.u_ntt.u_wbuf.out_data_reg[ntt_point];
      ntt_done = 1;
    end
  end

  // PERMUTATION NETWORK
  event perm_request;
  int perm_site;
  int perm_point;
  bit perm_done;
  bit perm_live;

  always @(perm_request) begin
    int waited;
    @(posedge clk);
    #1;
    waited = 0;
    while (!(perm_site == S_PERM_NET ? dut.u_perm.u_net.valid_reg : dut.u_perm.u_rot.valid_reg) &&
           !stop && waited < LIVE_WAIT) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (perm_site == S_PERM_NET) begin
      perm_live = dut.u_perm.u_net.valid_reg;
      dut.u_perm.u_net.lanes_reg[perm_point] = !dut.u_perm.u_net.lanes_reg[perm_point];

      // Only AUTO_COEF reads the sign and page index, and an operation holds the unit until its
      // last row has been written.
      if (perm_point % SLOT_BITS >= `LMF_LANE_W && !dut.u_perm.op_coef) begin
        rule[U_PERM] = R_TAG_UNUSED;
        evidence[U_PERM] = $sformatf("lane %0d tag bit %0d, op_coef low", perm_point / SLOT_BITS,
                                     perm_point % SLOT_BITS - `LMF_LANE_W);
      end
    end else begin
      perm_live = dut.u_perm.u_rot.valid_reg;
      dut.u_perm.u_rot.lanes_reg[perm_point] = !dut.u_perm.u_rot.lanes_reg[perm_point];
    end
    perm_done = 1;
  end

  // SCALING LANES
  event scale_request;
  int scale_lane;
  int scale_point;
  bit scale_done;
  bit scale_live;

  generate
    for (lane = 0; lane < SCALE_LANES; lane++) begin : g_scale_lane
      if (1) begin : g_lane
`define UPSET_TARGET dut.u_scale.g_lane[lane].u_lane
`include "lmf_scale_lane_upset.svh"
`undef UPSET_TARGET
      end
      always @(scale_request) begin
        int waited;
        if (scale_lane == lane) begin
          `LMF_UPSET_WAIT_LIVE(dut.u_scale.g_lane[lane].u_lane.valid_reg[g_lane.upset_stage(scale_point)])
          scale_live = dut.u_scale.g_lane[lane].u_lane.valid_reg[g_lane.upset_stage(scale_point)];
          g_lane.upset(scale_point, scale_live);
          scale_live = dut.u_scale.g_lane[lane].u_lane.valid_reg[g_lane.upset_stage(scale_point)];
          scale_done = 1;
        end
      end
    end
  endgenerate

  // RANDOM DRAWS
  function automatic int draw(input int limit, inout int state);
    return int'($unsigned($random(state)) % $unsigned(limit));
  endfunction

  // UNIT PROCESSES
  // Each unit draws its own sites from its own seed, keeps at most one upset open, and shares the
  // run's budget with the others.
  initial begin
    void'($value$plusargs("upsets=%d", budget));
    void'($value$plusargs("upset_seed=%d", seed));
    gap[U_MAU] = 50;
    gap[U_NTT] = 20;
    gap[U_PERM] = 20;
    gap[U_SCALE] = 20;
    gap[UNITS] = 1200;
    void'($value$plusargs("upset_gap_mau=%d", gap[U_MAU]));
    void'($value$plusargs("upset_gap_ntt=%d", gap[U_NTT]));
    void'($value$plusargs("upset_gap_perm=%d", gap[U_PERM]));
    void'($value$plusargs("upset_gap_scale=%d", gap[U_SCALE]));
    void'($value$plusargs("upset_gap_spm=%d", gap[UNITS]));
    injected = 0;
    failures = 0;
    finished = 0;
    for (int site = 0; site < SITES; site++)
      for (int outcome = 0; outcome < OUTCOMES; outcome++) counts[site][outcome] = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      track_active[unit] = 0;
      track_done[unit] = 0;
      inflight[unit] = '0;
    end
  end

  function automatic bit budget_left();
    return !stop && injected < budget && injected < MAX_UPSETS;
  endfunction

  task automatic settle(input int group);
    repeat (gap[group]) @(negedge clk);
  endtask

  // scratchpad
  initial begin
    int state;
    int index;
    wait (run);
    state = seed * 16 + UNITS;
    while (budget_left()) begin
      settle(UNITS);
      if (!budget_left()) break;
      spm_lane = draw(LANES, state);
      spm_bank = draw(SPM_BANKS, state);
      spm_bit  = draw(`LMF_CODE_W, state);
      spm_done = 0;
      ->spm_request;
      wait (spm_done || stop);
      if (!spm_done) break;
      index = injected;
      injected++;
      upset_site[index] = S_SPM;
      upset_contexts[index] = '0;
      upset_detail[index] = spm_lane * 256 + spm_bank * 64 + spm_bit;
      upset_cycle[index] = cycle;
      upset_rule[index] = R_NONE;
      if (!spm_live) upset_outcome[index] = O_IDLE;
      else if (spm_corrected) upset_outcome[index] = O_CORRECTED;
      else begin
        upset_outcome[index] = O_UNCORRECTED;
        $display("FAIL upset %0d: code bit %0d of lane %0d bank %0d read at cycle %0d not corrected",
                 index, spm_bit, spm_lane, spm_bank, cycle);
        failures++;
      end
    end
  end

  // Waits until the unit has an operation in flight, so that a drawn site is not armed in an idle
  // stretch of the stream.
  task automatic busy(input int unit);
    while (!stop && inflight[unit] == '0) @(negedge clk);
  endtask

  // MAU: multiplier, adder, result delay line
  initial begin
    int state;
    int pick;
    wait (run);
    state = seed * 16 + U_MAU;
    while (budget_left()) begin
      settle(U_MAU);
      busy(U_MAU);
      if (!budget_left()) break;
      pick = draw(10, state);
      mau_site = pick < 6 ? S_MAU_MUL : pick < 8 ? S_MAU_ADD : S_MAU_DELAY;
      mau_lane = draw(LANES, state);
      if (mau_site == S_MAU_MUL) begin
        // the correction select is a net and is left to the unit tests
        mau_point = 1 + draw(g_mau_lane[0].g_mul.UPSET_POINTS - 1, state);
        if (mau_point == g_mau_lane[0].g_mul.UPSET_SELECT) mau_point = 0;
      end else if (mau_site == S_MAU_ADD) mau_point = 1 + draw(g_mau_lane[0].g_add.UPSET_POINTS - 1, state);
      else mau_point = draw(`LMF_LANE_W, state);
      mau_done = 0;
      rule[U_MAU] = R_NONE;
      evidence[U_MAU] = "";
      ->mau_request;
      wait (mau_done || stop);
      if (!mau_done) break;
      track(U_MAU, mau_site, mau_live, mau_lane * 4096 + mau_point);
    end
  end

  // NTT: butterflies, twiddle multipliers, row twiddle multiplier, write buffer
  initial begin
    int state;
    int pick;
    int mid_q;
    int mid_end;
    wait (run);
    state = seed * 16 + U_NTT;
    while (budget_left()) begin
      settle(U_NTT);
      busy(U_NTT);
      if (!budget_left()) break;
      pick = draw(20, state);
      ntt_site = pick < 10 ? S_NTT_BFLY : pick < 15 ? S_NTT_TWMUL : pick < 16 ? S_NTT_IOTA : S_NTT_WBUF;
      ntt_index = draw(NTT_R2, state);
      ntt_part = draw(6, state);
      case (ntt_site)
        S_NTT_BFLY: begin
          case (ntt_part)
            0, 3: ntt_point = 1 + draw(g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_add_first.UPSET_POINTS - 1, state);
            1, 4: ntt_point = 1 + draw(g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_sub_first.UPSET_POINTS - 1, state);
            2: begin
              ntt_point = 1 + draw(g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_mul.UPSET_POINTS - 1, state);
              if (ntt_point == g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_mul.UPSET_SELECT) ntt_point = 0;
            end
            default: ntt_point = draw(g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.UPSET_IN_POINTS, state);
          endcase
          // the second-stage adders carry less meta, so a point past their end is folded back
          if (ntt_part == 3) ntt_point = 1 + (ntt_point - 1) % (g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_add_second.UPSET_POINTS - 1);
          if (ntt_part == 4) ntt_point = 1 + (ntt_point - 1) % (g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_sub_second.UPSET_POINTS - 1);
        end
        S_NTT_TWMUL, S_NTT_IOTA: begin
          ntt_index = draw(NTT_TWMUL, state);
          if (ntt_site == S_NTT_TWMUL) begin
            ntt_point = 1 + draw(g_ntt_twmul[0].g_mul.UPSET_POINTS - 1, state);
            if (ntt_point == g_ntt_twmul[0].g_mul.UPSET_SELECT) ntt_point = 0;
          end else begin
            ntt_point = 1 + draw(g_ntt_iota.UPSET_POINTS - 1, state);
            if (ntt_point == g_ntt_iota.UPSET_SELECT) ntt_point = 0;
          end
        end
        default: ntt_point = draw(ROW_BITS, state);
      endcase
      ntt_done = 0;
      rule[U_NTT] = R_NONE;
      evidence[U_NTT] = "";

      // The four adders of a butterfly share the layout of their middle registers.
      mid_q = g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_add_first.UPSET_MID_Q;
      mid_end = g_ntt_unit[0].g_ntt_stage[0].g_r2.g_first.g_add_first.UPSET_RESULT;
      if (ntt_site == S_NTT_BFLY && ntt_part != 2 && ntt_part != 5 && ntt_point >= mid_q &&
          ntt_point < mid_end)
        rule[U_NTT] = R_CHECK_ONLY;
      ->ntt_request;
      wait (ntt_done || stop);
      if (!ntt_done) break;
      track(U_NTT, ntt_site, ntt_live, (ntt_index * 8 + ntt_part) * 4096 + ntt_point);
    end
  end

  // permutation unit: network and rotator
  initial begin
    int state;
    wait (run);
    state = seed * 16 + U_PERM;
    while (budget_left()) begin
      settle(U_PERM);
      busy(U_PERM);
      if (!budget_left()) break;
      perm_site = draw(2, state) == 0 ? S_PERM_NET : S_PERM_ROT;
      perm_point = draw(perm_site == S_PERM_NET ? NET_BITS : ROW_BITS, state);
      perm_done = 0;
      rule[U_PERM] = R_NONE;
      evidence[U_PERM] = "";
      ->perm_request;
      wait (perm_done || stop);
      if (!perm_done) break;
      track(U_PERM, perm_site, perm_live, perm_point);
    end
  end

  // scaling lanes
  initial begin
    int state;
    wait (run);
    state = seed * 16 + U_SCALE;
    while (budget_left()) begin
      settle(U_SCALE);
      busy(U_SCALE);
      if (!budget_left()) break;
      scale_lane  = draw(SCALE_LANES, state);
      scale_point = draw(g_scale_lane[0].g_lane.UPSET_POINTS, state);
      scale_done  = 0;
      rule[U_SCALE] = R_NONE;
      evidence[U_SCALE] = "";
      ->scale_request;
      wait (scale_done || stop);
      if (!scale_done) break;
      track(U_SCALE, S_SCALE, scale_live, scale_lane * 4096 + scale_point);
    end
  end

  // REPORT
  function automatic string site_name(input int site);
    case (site)
      S_SPM: return "spm read data (SECDED)";
      S_MAU_MUL: return "mau multiplier";
      S_MAU_ADD: return "mau adder";
      S_MAU_DELAY: return "mau result delay line";
      S_NTT_BFLY: return "ntt butterfly";
      S_NTT_TWMUL: return "ntt twiddle multiplier";
      S_NTT_IOTA: return "ntt row twiddle multiplier";
      S_NTT_WBUF: return "ntt output assembly";
      S_PERM_NET: return "perm network";
      S_PERM_ROT: return "perm rotator";
      default: return "scale lane";
    endcase
  endfunction

  function automatic string rule_name(input int rule_index);
    case (rule_index)
      R_CHECK_ONLY: return "read only by the range check";
      R_M_KEPT: return "m unchanged";
      R_TAG_UNUSED: return "tag not read outside AUTO_COEF";
      default: return "no rule";
    endcase
  endfunction

  function automatic string outcome_name(input int outcome);
    case (outcome)
      O_SILENT: return "silent";
      O_CONTAINED: return "contained";
      O_MASKED: return "masked";
      default: return "no effect";
    endcase
  endfunction

  always @(posedge report) begin
    int outcome;
    int lane_live;
    int lane_retried;
    int total[OUTCOMES];
    stop = 1;
    for (int unit = 0; unit < UNITS; unit++) while (track_active[unit]) @(negedge clk);
    repeat (2) @(negedge clk);

    // An upset that no check caught is silent when a context it could reach returned a wrong
    // result with an OK record, and contained when such a context ended with a fault. Otherwise it
    // is masked only when one of the masking rules held.
    for (int index = 0; index < injected; index++) begin
      outcome = upset_outcome[index];
      if (outcome == O_NO_EFFECT || outcome == O_IDLE) begin
        if ((upset_contexts[index] & wrong) != '0) outcome = O_SILENT;
        else if ((upset_contexts[index] & faulted) != '0 && outcome == O_NO_EFFECT)
          outcome = O_CONTAINED;
        else if (outcome == O_NO_EFFECT && upset_rule[index] != R_NONE) outcome = O_MASKED;
      end
      upset_outcome[index] = outcome;
      counts[upset_site[index]][outcome]++;
    end

    for (int k = 0; k < OUTCOMES; k++) total[k] = 0;
    lane_live = 0;
    lane_retried = 0;
    $display("upsets: %-28s %9s %8s %9s %6s %6s %9s %6s %8s %5s", "site", "corrected", "retried",
             "contained", "idle", "masked", "no-effect", "silent", "uncorr", "lost");
    for (int site = 0; site < SITES; site++) begin
      $display("upsets: %-28s %9d %8d %9d %6d %6d %9d %6d %8d %5d", site_name(site),
               counts[site][O_CORRECTED], counts[site][O_RETRIED], counts[site][O_CONTAINED],
               counts[site][O_IDLE], counts[site][O_MASKED], counts[site][O_NO_EFFECT],
               counts[site][O_SILENT], counts[site][O_UNCORRECTED], counts[site][O_LOST]);
      for (int k = 0; k < OUTCOMES; k++) total[k] += counts[site][k];
      if (site != S_SPM) begin
        lane_live += counts[site][O_RETRIED] + counts[site][O_CONTAINED] +
            counts[site][O_NO_EFFECT] + counts[site][O_SILENT];
        lane_retried += counts[site][O_RETRIED];
      end
    end
    $display("upsets: %-28s %9d %8d %9d %6d %6d %9d %6d %8d %5d", "total", total[O_CORRECTED],
             total[O_RETRIED], total[O_CONTAINED], total[O_IDLE], total[O_MASKED],
             total[O_NO_EFFECT], total[O_SILENT], total[O_UNCORRECTED], total[O_LOST]);
    $display("upsets: %0d placed of %0d, %0d live lane upsets, %0d caught and retried", injected,
             budget, lane_live, lane_retried);

    // VERDICT
    if (injected < budget) begin
      $display("FAIL upsets: %0d of %0d placed before the stream ended", injected, budget);
      failures++;
    end
    if (total[O_SILENT] != 0) begin
      $display("FAIL upsets: %0d silent", total[O_SILENT]);
      failures++;
    end
    if (total[O_UNCORRECTED] != 0) begin
      $display("FAIL upsets: %0d scratchpad upsets not corrected", total[O_UNCORRECTED]);
      failures++;
    end
    if (lane_retried * 100 < lane_live * 99) begin
      $display("FAIL upsets: %0d of %0d live lane upsets caught and retried, under 99 percent",
               lane_retried, lane_live);
      failures++;
    end
    for (int index = 0; index < injected; index++) begin
      outcome = upset_outcome[index];
      if (outcome == O_SILENT || outcome == O_CONTAINED ||
          outcome == O_NO_EFFECT || outcome == O_MASKED)
        $display("upset %0d: %s, instance %0d point %0d, cycle %0d, contexts 0x%04h, %s (%s%s%s)",
                 index, site_name(upset_site[index]), upset_detail[index] / 4096,
                 upset_detail[index] % 4096, upset_cycle[index], upset_contexts[index],
                 outcome_name(outcome), rule_name(upset_rule[index]),
                 upset_evidence[index] == "" ? "" : ", ", upset_evidence[index]);
    end
    finished = 1;
  end

endmodule

`endif
