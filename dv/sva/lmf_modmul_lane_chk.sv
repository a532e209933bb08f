// Bound checker of the Montgomery multiplier lane.
module lmf_modmul_lane_chk #(
    parameter META_WIDTH = 8,
    parameter LATENCY = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [          31:0] in_q,
    input logic [META_WIDTH-1:0] in_meta,
    input logic                  out_valid,
    input logic [          31:0] out_p,
    input logic [           6:0] out_p_res,
    input logic [META_WIDTH-1:0] out_meta,
    input logic                  out_err
);

  // Properties that follow a word through the pipeline wait for a full pipeline of clean cycles
  // after reset and after each upset. A testbench that flips a register of this unit increments
  // upsets in the same time step.
  int unsigned quiet_cycles;
  int unsigned upsets;  // raised by testbench upsets
  int unsigned upsets_seen;
  logic armed;

  // INPUT DELAY LINES
  logic valid_line[LATENCY];
  logic [META_WIDTH-1:0] meta_line[LATENCY];
  logic [31:0] q_line[LATENCY];

  always_ff @(posedge clk) begin
    valid_line[0] <= in_valid;
    meta_line[0] <= in_meta;
    q_line[0] <= in_q;
    for (int stage = 1; stage < LATENCY; stage++) begin
      valid_line[stage] <= valid_line[stage-1];
      meta_line[stage] <= meta_line[stage-1];
      q_line[stage] <= q_line[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    upsets_seen <= upsets;
    if (!rst_n || upsets != upsets_seen) quiet_cycles <= 0;
    else if (quiet_cycles <= LATENCY) quiet_cycles <= quiet_cycles + 1;
  end

  assign armed = (quiet_cycles > LATENCY) && (upsets == upsets_seen);

  // LATENCY AND META
  a_latency :
  assert property (@(posedge clk) armed |-> out_valid == valid_line[LATENCY-1]);

  a_meta :
  assert property (@(posedge clk) armed && out_valid |-> out_meta == meta_line[LATENCY-1]);

  // RESULT
  a_residue :
  assert property (@(posedge clk) armed && out_valid && !out_err |-> out_p_res == out_p % 127);

  a_range :
  assert property (@(posedge clk) armed && out_valid && !out_err |-> out_p < q_line[LATENCY-1]);

  // KNOWN OUTPUTS
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(out_valid));

  a_data_known :
  assert property (@(posedge clk) rst_n && out_valid |-> !$isunknown(
      {out_err, out_p, out_p_res, out_meta}
  ));

  c_err :
  cover property (@(posedge clk) out_valid && out_err);

endmodule
