// Data op queue kept as a shift register, with an exit for its second entry.
module slc_data_opq #(
  parameter type         T     = logic [7:0],
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              push_i,
  input  T                  push_data_i,
  input  logic              pop_i,
  input  logic              pop_second_i,  // the second entry leaves, the first stays
  output logic [CountW-1:0] count_o,
  output T                  first_o,
  output T                  second_o
);

  `include "slc_assert.svh"

  T                  entry_q [DEPTH];
  logic [CountW-1:0] count_q;

  // ENTRIES
  // Each entry picks its next value before the pop is known, because the pop comes
  // late in the cycle. The pop then only selects between the shifted and the
  // standing value.
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    T     stay;
    T     shifted;
    logic shift;

    assign stay  = (push_i && (count_q == CountW'(index))) ? push_data_i : entry_q[index];
    assign shift = pop_i && ((index != 0) || !pop_second_i);

    if (index < DEPTH - 1) begin : g_next
      assign shifted = (push_i && (count_q == CountW'(index + 1))) ? push_data_i : entry_q[index+1];
    end else begin : g_last
      assign shifted = stay;
    end

    always_ff @(posedge clk_i) begin
      entry_q[index] <= shift ? shifted : stay;
    end
  end

  // COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  assign count_o  = count_q;
  assign first_o  = entry_q[0];
  assign second_o = entry_q[1];

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(overflow_a, push_i |-> count_q < CountW'(DEPTH))
  `SLC_ASSERT(underflow_a, pop_i |-> count_q != '0)
  `SLC_ASSERT(second_present_a, pop_i && pop_second_i |-> count_q >= CountW'(2))
  // verilog_format: on

endmodule
