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

  `include "tb_gate_checks.svh"

  int watched_cycles;
  int data_unknown_cycles;

  always @(negedge clk) begin
    if (watching) begin
      watched_cycles++;
      watch_controls();
      if (unknown_data() != "") data_unknown_cycles++;
    end
  end

  // SEQUENCE
  // The reset input is a stage of the top's reset tree, so it is asserted
  // from time zero and released just after a rising edge, as a flop would.
  initial begin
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

    report_watch();
    $display("reset_x: other outputs with an unknown bit in %0d of %0d cycles, last:%s",
             data_unknown_cycles, watched_cycles, unknown_data());
    report_result();
    $finish;
  end

endmodule
