// Second top module of a mutant run in Icarus that ends the run after a given simulation time.
module mutant_watchdog;

  reg [63:0] limit;

  // The limit is a multiple of the unmutated run's length, so a hung mutant fails as a test would.
  initial begin
    if ($value$plusargs("time_limit=%d", limit)) begin
      #(limit);
      $display("FAIL watchdog at time %0t", $time);
      $finish;
    end
  end

  final $display("end time %0t", $time);

endmodule
