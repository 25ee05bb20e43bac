`timescale 1ns / 10ps

module tb_gate_unit;

  parameter int RESET_CYCLES = 5;
  parameter int ENABLE_CYCLE = 16;  // release to the rise of the enable inputs
  parameter int RUN_CYCLES = 1200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;

  always #1 clk = ~clk;

  // UNIT
  // Declarations, idle inputs, the instance and the control output checks
  // come from the unit netlist's port list.
  `include "gate_unit_ports.svh"

  // CHECKS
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
  int watched_cycles;
  int data_unknown_cycles;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  always @(negedge clk) begin
    string unknown;
    string busy;
    if (watching) begin
      watched_cycles++;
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
      if (unknown_data() != "") data_unknown_cycles++;
    end
  end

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

  // SEQUENCE
  // The reset input is a stage of the top's reset tree, so it is asserted
  // from time zero and released just after a rising edge, as a flop would.
  initial begin
    string problem;
    $display("reset_x: unit %s, %0d control outputs", UnitName, ControlCount);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.02 rst_n = 1'b1;

    @(negedge clk);
    watching = 1'b1;
    check_point("release+0");
    wait_cycles(4);
    check_point("release+4");
    wait_cycles(ENABLE_CYCLE - 4);
    enable = 1'b1;
    check_point("enable+0");
    wait_cycles(4);
    check_point("enable+4");
    wait_cycles(60);
    check_point("enable+64");
    wait_cycles(RUN_CYCLES - 64);
    check_point($sformatf("enable+%0d", RUN_CYCLES));
    watching = 1'b0;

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
    $display("reset_x: other outputs with an unknown bit in %0d of %0d cycles, last:%s",
             data_unknown_cycles, watched_cycles, unknown_data());
    if (failures == 0) $display("RESULT: PASS reset_x, %0d checks, %0d cycles", checks, cycle);
    else
      $display(
        "RESULT: FAIL reset_x, %0d of %0d checks failed, %0d cycles", failures, checks, cycle
      );
    $finish;
  end

endmodule
