// Reference counts of both lanes against counts applied one operation at a time.
module lmf_mmu_ref_chk #(
    parameter REF_W = 8,
    parameter VER_W = 12,
    parameter VERSIONS = 3072
) (
    input logic             clk,
    input logic             rst_n,
    input logic             b_valid,
    input logic             b_set,
    input logic             b_bad,
    input logic [VER_W-1:0] b_version,
    input logic [REF_W-1:0] b_value,
    input logic             r_valid,
    input logic             r_two,
    input logic             r_bad,
    input logic [VER_W-1:0] r_version,
    input logic             r_release
);

  // SEQUENTIAL COUNTS
  // The bind-lane operation in stage 2 is applied before the release-lane operation beside it,
  // which is the issue order the pipeline promises. A count is known from its version's SET on.
  int         count  [VERSIONS];
  bit         known  [VERSIONS];
  int         b_old;
  int         r_old;
  int         r_drop;
  logic [REF_W-1:0] r_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VERSIONS; v++) known[v] = 1'b0;
    end else begin
      b_old = count[b_version];
      if (b_valid && !b_bad) begin
        if (b_set) begin
          count[b_version] = b_value;
          known[b_version] = 1'b1;
        end else begin
          a_bind_live :
          assert (!known[b_version] || ((b_old >= 1) && (b_old < 200)))
          else $error("source bound to a released version, or count overflow");
          count[b_version] = b_old + 1;
        end
      end
      if (r_valid && !r_bad && known[r_version]) begin
        r_old  = count[r_version];
        r_drop = r_two ? 2 : 1;
        a_no_underflow :
        assert (r_old >= r_drop)
        else $error("reference dropped from a released version");
        r_left = REF_W'(r_old - r_drop);
        count[r_version] = r_left;
        a_release_at_zero :
        assert (r_release == (r_left == '0))
        else $error("release does not follow the sequential count");
      end
    end
  end

endmodule
