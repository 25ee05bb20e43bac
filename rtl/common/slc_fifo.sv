// Flop-based FIFO with valid/ready on both sides.
module slc_fifo #(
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

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T storage_q[DEPTH];
  logic [PtrW-1:0] head_q, head_d;
  logic [PtrW-1:0] tail_q, tail_d;
  logic [CountW-1:0] count_q, count_d;
  logic              push;
  logic              pop;

  assign push_ready_o = (count_q != CountW'(DEPTH));
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = storage_q[head_q];
  assign count_o      = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    head_d  = pop ? next_ptr(head_q) : head_q;
    tail_d  = push ? next_ptr(tail_q) : tail_q;
    count_d = count_q + CountW'(push) - CountW'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (push) storage_q[tail_q] <= push_data_i;
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
  `SLC_ASSERT(push_stable_a, push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_data_i))
  // verilog_format: on

endmodule
