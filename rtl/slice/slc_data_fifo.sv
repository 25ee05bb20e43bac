// Flop FIFO kept as a shift register, so that its head is always the first entry.
module slc_data_fifo #(
  parameter type         T     = logic [7:0],
  parameter int unsigned DEPTH = 2,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  T                  push_data_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output T                  pop_data_o,
  output logic [CountW-1:0] count_o
);

  `include "slc_assert.svh"

  T                  entry_q [DEPTH];
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              valid_q;  // drives the output alone
  logic              push;
  logic              pop;

  assign push_ready_o = (count_q != CountW'(DEPTH));
  assign push         = push_valid_i && push_ready_o;
  assign pop          = (count_q != '0) && pop_ready_i;

  // ENTRIES
  // Each entry picks its next value from the push alone, and the pop, which comes late
  // in the cycle, then only selects between the shifted and the standing value. A push
  // into an empty FIFO lands in the head, so it leaves in the next cycle.
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    T stay;
    T shifted;

    assign stay = (push && (count_q == CountW'(index))) ? push_data_i : entry_q[index];

    if (index < DEPTH - 1) begin : g_next
      assign shifted = (push && (count_q == CountW'(index + 1))) ? push_data_i : entry_q[index+1];
    end else begin : g_last
      assign shifted = stay;
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      entry_q[index] <= pop ? shifted : stay;
    end
  end

  // COUNT
  assign count_d = count_q + CountW'(push) - CountW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      valid_q <= (count_d != '0);
    end
  end

  assign pop_valid_o = valid_q;
  assign pop_data_o  = entry_q[0];
  assign count_o     = count_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
  `SLC_ASSERT(valid_matches_a, valid_q == (count_q != '0))
  `SLC_ASSERT(push_stable_a, push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_data_i))
  `SLC_ASSERT(pop_stable_a, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))
  // verilog_format: on

endmodule
