// Epoch generators and armed flags of the sixteen partitions.
module slc_part_epochs
  import slc_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 8,
  localparam int unsigned CountW = EPOCH_LOG2_MAX + 1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            commit_i,
  input  part_entry_t [PARTS-1:0]         shadow_i,
  input  part_entry_t [PARTS-1:0]         active_i,
  input  logic [NUM_SLICES-1:0]           pass_start_i,
  output logic [PARTS-1:0][EPOCH_W-1:0]   epoch_o,
  output logic [PARTS-1:0]                armed_o
);

  `include "slc_assert.svh"

  localparam int unsigned ArmSteps = 3;

  logic [PARTS-1:0][CountW-1:0] count_d, count_q;
  logic [PARTS-1:0][EPOCH_W-1:0] epoch_d, epoch_q;
  logic [PARTS-1:0] armed_d, armed_q;
  logic [PARTS-1:0][1:0] steps_d, steps_q;  // steps since the last restart
  logic [PARTS-1:0][NUM_SLICES-1:0]
    started_d, started_q;  // slices that started a pass since the last step
  logic [PARTS-1:0]                 stepped_q;             // step in the previous cycle
  logic [PARTS-1:0]                 due;
  logic [PARTS-1:0]                 step;
  logic [PARTS-1:0]                 restart;
  logic [PARTS-1:0]                 switch_off;

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    // STEP DECISION
    // The counter never passes 2^EPOCH_LOG2, so the compare is a single bit.
    assign due[part]  = count_q[part][active_i[part].epoch_log2];
    assign step[part] = active_i[part].decay && due[part] && (&started_q[part]);

    // COMMIT EFFECT
    assign restart[part] = commit_i && shadow_i[part].decay &&
                           (!active_i[part].decay ||
                            (shadow_i[part].epoch_log2 != active_i[part].epoch_log2));
    assign switch_off[part] = commit_i && !shadow_i[part].decay && active_i[part].decay;

    // NEXT STATE
    // The counter holds 1 in the first cycle of an epoch, so an epoch that is
    // not held lasts exactly 2^EPOCH_LOG2 cycles.
    always_comb begin
      count_d[part]   = count_q[part];
      epoch_d[part]   = epoch_q[part];
      armed_d[part]   = armed_q[part];
      steps_d[part]   = steps_q[part];
      started_d[part] = started_q[part];

      if (!active_i[part].decay) begin
        count_d[part] = '0;
      end else if (step[part]) begin
        count_d[part] = CountW'(1);
      end else if (!due[part]) begin
        count_d[part] = count_q[part] + 1'b1;
      end

      // A pass start in the step cycle or the cycle after it latched the old epoch.
      if (step[part]) begin
        epoch_d[part]   = epoch_q[part] + 1'b1;
        started_d[part] = '0;
        if (steps_q[part] != 2'(ArmSteps)) steps_d[part] = steps_q[part] + 1'b1;
        if (steps_q[part] == 2'(ArmSteps - 1)) armed_d[part] = 1'b1;
      end else if (!stepped_q[part]) begin
        started_d[part] = started_q[part] | pass_start_i;
      end

      if (restart[part] || switch_off[part]) begin
        count_d[part] = restart[part] ? CountW'(1) : '0;
        armed_d[part] = 1'b0;
        steps_d[part] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      epoch_q   <= '0;
      armed_q   <= '0;
      steps_q   <= '0;
      started_q <= '1;
      stepped_q <= '0;
    end else begin
      count_q   <= count_d;
      epoch_q   <= epoch_d;
      armed_q   <= armed_d;
      steps_q   <= steps_d;
      started_q <= started_d;
      stepped_q <= step;
    end
  end

  assign epoch_o = epoch_q;
  assign armed_o = armed_q;

  // ASSERTIONS
  for (genvar part = 0; part < PARTS; part++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(EpochStepsByOne,
                $stable(epoch_q[part]) || (epoch_q[part] == $past(epoch_q[part]) + 1'b1))
    `SLC_ASSERT(CountWithinEpoch,
                count_q[part] <= (CountW'(1) << active_i[part].epoch_log2))
    `SLC_ASSERT(CountIdleWithoutDecay, !active_i[part].decay |-> count_q[part] <= CountW'(1))
    `SLC_ASSERT(ArmedNeedsDecay, armed_q[part] |-> active_i[part].decay)
    `SLC_ASSERT(ArmedAfterThreeSteps, armed_q[part] |-> steps_q[part] == 2'(ArmSteps))
    `SLC_ASSERT(NoStepsBackToBack, stepped_q[part] |-> !step[part])
    // verilog_format: on
  end

endmodule
