// Arrival order of the admission queue, checked against a list kept here.
module lmf_ctx_admit_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enq_valid,
    input logic [ 3:0] enq_ctx,
    input logic [15:0] remove,
    input logic        load,
    input logic [ 3:0] oldest_ctx
);

  localparam int CTXS = 16;

  logic [3:0] order[CTXS];
  int entries;

  function automatic int find(input logic [3:0] ctx);
    find = -1;
    for (int i = 0; i < entries; i++) if (order[i] == ctx && find < 0) find = i;
  endfunction

  task automatic delete_at(input int index);
    for (int i = index; i < entries - 1; i++) order[i] = order[i+1];
    entries--;
  endtask

  // The load takes the oldest entry from before this edge's arrival.
  always @(posedge clk) begin
    if (!rst_n) begin
      entries = 0;
    end else begin
      if (load) begin
        a_oldest :
        assert (entries > 0 && oldest_ctx == order[0])
        else $error("admission out of arrival order: context %0d, oldest %0d", oldest_ctx, order[0]);
        if (entries > 0) delete_at(0);
      end
      for (int c = 0; c < CTXS; c++) begin
        if (remove[c] && find(c[3:0]) >= 0) delete_at(find(c[3:0]));
      end
      if (enq_valid) begin
        a_single :
        assert (find(enq_ctx) < 0)
        else $error("context %0d queued twice", enq_ctx);
        order[entries] = enq_ctx;
        entries++;
      end
    end
  end

endmodule
