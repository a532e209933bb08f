// Scratchpad test at full page count, so every bank is a fakeram7_2048x39 macro model.
module tb_spm_macro;

  tb_spm #(
      .LANES(2),
      .PAGES(2048)
  ) u_tb ();

endmodule
