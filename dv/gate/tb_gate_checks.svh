  // CHECKS
  // Shared by the gate benches, which provide clk, rst_n, unknown_controls() and
  // busy_controls().
  int cycle;  // rising edges since the release of reset
  int checks;
  int failures;
  bit watching;
  int unknown_cycles;
  int first_unknown_cycle = -1;
  string first_unknown;
  int busy_cycles;
  int first_busy_cycle = -1;
  string first_busy;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // Called at every falling edge while watching
  function automatic void watch_controls();
    string unknown;
    string busy;
    unknown = unknown_controls();
    if (unknown != "") begin
      unknown_cycles++;
      if (first_unknown_cycle < 0) begin
        first_unknown_cycle = cycle;
        first_unknown = unknown;
      end
    end
    busy = busy_controls();
    if (busy != "") begin
      busy_cycles++;
      if (first_busy_cycle < 0) begin
        first_busy_cycle = cycle;
        first_busy = busy;
      end
    end
  endfunction

  // A check passes when it has nothing to say
  task automatic report(input string name, input string problem);
    checks++;
    if (problem == "") begin
      $display("PASS reset_x %s, cycle %0d", name, cycle);
    end else begin
      failures++;
      $display("FAIL reset_x %s, cycle %0d, %s", name, cycle, problem);
    end
  endtask

  task automatic check_point(input string name);
    string unknown;
    unknown = unknown_controls();
    if (unknown != "") unknown = {"unknown:", unknown};
    report(name, unknown);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
    #0;
  endtask

  // Every watched cycle, then the idle outputs
  task automatic report_watch();
    string problem;
    problem = "";
    if (first_unknown_cycle >= 0) begin
      problem = $sformatf(
        "unknown in %0d cycles, first at cycle %0d:%s",
        unknown_cycles,
        first_unknown_cycle,
        first_unknown
      );
    end
    report("every_cycle", problem);
    problem = "";
    if (first_busy_cycle >= 0) begin
      problem = $sformatf("not idle in %0d cycles, first at cycle %0d:%s", busy_cycles,
                          first_busy_cycle, first_busy);
    end
    report("idle_outputs", problem);
  endtask

  task automatic report_result();
    if (failures == 0) $display("RESULT: PASS reset_x, %0d checks, %0d cycles", checks, cycle);
    else
      $display(
        "RESULT: FAIL reset_x, %0d of %0d checks failed, %0d cycles", failures, checks, cycle
      );
  endtask
