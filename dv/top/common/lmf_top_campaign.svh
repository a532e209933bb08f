  // UPSET CAMPAIGN
  // The injector is built only into the campaign tests' own 16-lane, 2,048-page harness, so the
  // other builds carry none of its sites. It stays idle until campaign_start. The runner defines
  // LMF_TOP_NO_CAMPAIGN for every other build, which leaves out the injector module as well.
  bit          campaign_run = 0;
  bit          campaign_report = 0;
  logic [15:0] campaign_faulted = '0;
  logic [15:0] campaign_wrong = '0;
  wire  [31:0] campaign_injected;
  wire  [31:0] campaign_failures;
  wire         campaign_finished;
  wire         campaign_present;

`ifndef LMF_TOP_NO_CAMPAIGN
  if (LANES == 16 && PAGES == 2048) begin : g_campaign
    lmf_top_upset #(
        .LANES(LANES)
    ) u_upset (
        .clk     (clk),
        .rst_n   (rst_n),
        .run     (campaign_run),
        .faulted (campaign_faulted),
        .wrong   (campaign_wrong),
        .report  (campaign_report),
        .injected(campaign_injected),
        .failures(campaign_failures),
        .finished(campaign_finished)
    );
    assign campaign_present = 1'b1;
  end else begin : g_no_campaign
`else
  if (1) begin : g_no_campaign
`endif
    assign campaign_injected = '0;
    assign campaign_failures = '0;
    assign campaign_finished = 1'b0;
    assign campaign_present  = 1'b0;
  end

  // A context that ended with a fault record has its later records and results skipped, because
  // its queued jobs were dropped. An OK record must match the model in every checked word.
  task automatic campaign_record(input int ctx, input logic [63:0] addr, input bit phase,
                                 input int timeout, input logic [511:0] expected,
                                 input logic [511:0] mask, input logic [31:0] codes);
    logic [511:0] seen;
    int waited;
    if (campaign_faulted[ctx]) begin
      $display("campaign: record of context %0d skipped, the context faulted", ctx);
      return;
    end
    waited = 0;
    do begin
      @(posedge clk);
      data_mem.read_beat(addr, seen);
      waited++;
    end while (seen[31] !== phase && waited < timeout);
    if (seen[31] !== phase) begin
      report($sformatf("no completion record of context %0d at 0x%0h after %0d cycles", ctx, addr,
                       timeout));
      return;
    end
    if (seen[7:0] !== expected[7:0]) begin
      campaign_faulted[ctx] = 1'b1;
      $display("campaign: context %0d record status %0d code 0x%02h at cycle %0d", ctx, seen[7:0],
               seen[15:8], cycle);
      if (seen[15:8] > 31 || !codes[seen[15:8]])
        report($sformatf("context %0d faulted with code 0x%02h, not one an upset may cause", ctx,
                         seen[15:8]));
      return;
    end
    for (int w = 0; w < 16; w++) begin
      if ((seen[32*w+:32] & mask[32*w+:32]) !== (expected[32*w+:32] & mask[32*w+:32]))
        report($sformatf("record of context %0d word %0d is 0x%08h, expected 0x%08h", ctx, w,
                         seen[32*w+:32], expected[32*w+:32]));
    end
  endtask

  task automatic campaign_command(input string command, input string text);
    int ctx;
    int errors_before;
    longint a;
    longint b;
    longint c;
    longint d;
    string name;
    logic [511:0] value;
    logic [511:0] mask;
    if (command == "campaign_start") begin
      if (!campaign_present) report("the upset campaign needs the 16-lane, 2,048-page build");
      else if (!$test$plusargs("upsets=")) report("the upset campaign needs +upsets=N");
      campaign_run = 1;
    end else if (command == "campaign_record") begin
      void'($sscanf(text, "%s %d %h %d %d %h %h %h", command, ctx, a, b, c, value, mask, d));
      campaign_record(ctx, 64'(a), b[0], int'(c), value, mask, 32'(d));
    end else if (command == "campaign_compare") begin
      void'($sscanf(text, "%s %d %s", command, ctx, name));
      if (campaign_faulted[ctx]) begin
        $display("campaign: results of context %0d skipped, the context faulted", ctx);
      end else begin
        errors_before = errors;
        compare_image({casedir, "/", name});
        if (errors != errors_before) campaign_wrong[ctx] = 1'b1;
      end
    end else if (command == "campaign_end") begin
      campaign_report = 1;
      a = 0;
      while (!campaign_finished && a < 100000) begin
        @(posedge clk);
        a++;
      end
      if (!campaign_finished) report("the upset campaign did not finish its report");
      errors += int'(campaign_failures);
      $display("campaign: %0d upsets placed, %0d contexts faulted, %0d with a wrong result",
               campaign_injected, $countones(campaign_faulted), $countones(campaign_wrong));
    end else report($sformatf("unknown script command '%s'", command));
  endtask
