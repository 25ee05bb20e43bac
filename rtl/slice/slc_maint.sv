// Slice maintenance: tag and PLRU initialization after reset.
module slc_maint
  import slc_pkg::*;
#(
  // Stamps concern only the walker, which is not built yet.
  /* verilator lint_off UNUSEDPARAM */
  parameter bit HAS_STAMP = 1'b1
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  output logic       maint_valid_o,
  input  logic       maint_ready_i,
  output maint_op_t  maint_o,
  output logic       init_done_o,
  // The flush engine and walker are not built yet, so the command is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flush_cmd_t flush_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       flush_busy_o
);

  `include "slc_assert.svh"

  // Cycles from the last step to its set write, with margin
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  typedef enum logic [1:0] {
    INIT_WALK  = 2'd0,
    INIT_DRAIN = 2'd1,
    INIT_DONE  = 2'd2
  } init_state_e;

  init_state_e      state_q;
  logic [SET_W-1:0] set_q;
  logic [DrainW-1:0] drain_q;
  logic             step;

  assign step = maint_valid_o && maint_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT_WALK;
      set_q   <= '0;
      drain_q <= '0;
    end else begin
      case (state_q)
        INIT_WALK: begin
          if (step) begin
            set_q <= set_q + 1'b1;
            if (set_q == SET_W'(SETS - 1)) begin
              state_q <= INIT_DRAIN;
              drain_q <= DrainW'(DrainCycles);
            end
          end
        end
        INIT_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DrainW'(1)) state_q <= INIT_DONE;
        end
        default: begin
          state_q <= INIT_DONE;
        end
      endcase
    end
  end

  assign maint_valid_o = state_q == INIT_WALK;
  assign maint_o       = '{op: OP_INIT, set: set_q, default: '0};
  assign init_done_o   = state_q == INIT_DONE;
  assign flush_busy_o  = 1'b0;

  // ASSERTIONS
  `SLC_ASSERT(valid_stable_a, maint_valid_o && !maint_ready_i |=> maint_valid_o && $stable(maint_o))

endmodule
