// Word fetch at the full 256 lanes, where the pick has two steps, and at 16 lanes.
module tb_word_fetch;

  fetch_bench #(.LANES(256)) wide ();
  fetch_bench #(.LANES(16)) narrow ();

  initial begin
    wait (wide.finished && narrow.finished);
    $finish;
  end

endmodule
