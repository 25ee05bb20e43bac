// Queue whose payload sits in a RAM, with the head read straight from the RAM word.
module slc_wb_queue #(
  parameter type         T     = logic [7:0],
  parameter int unsigned DEPTH = 8,
  parameter bit          EARLY = 1'b0,  // entry pushed into an empty queue is at the head next cycle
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

  logic [PtrW-1:0]   head_q;
  logic [PtrW-1:0]   head_d;
  logic [PtrW-1:0]   tail_q;
  logic [CountW-1:0] count_q;
  logic              fresh_q;     // the only entry was written in the previous cycle
  logic              push;
  logic              pop;
  T                  ram_word;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = count_q != CountW'(DEPTH);
  assign count_o      = count_q;

  // A word written in one cycle can be read from the next, so an entry pushed into an empty
  // queue is a cycle late at the head unless EARLY keeps a copy of it.
  if (EARLY) begin : g_early
    assign pop_valid_o = count_q != '0;
  end else begin : g_late
    assign pop_valid_o = count_q != '0 && !(fresh_q && count_q == CountW'(1));
  end

  assign push   = push_valid_i && push_ready_o;
  assign pop    = pop_valid_o && pop_ready_i;
  assign head_d = pop ? next_ptr(head_q) : head_q;

  // STORAGE
  // The head is read again every cycle, because the word is valid only in the cycle after
  // its read.
  slc_ram_1r1w #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH),
    .MACRO(1'b1)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (push),
    .waddr_i(tail_q),
    .wdata_i(push_data_i),
    .re_i   (count_q != '0),
    .raddr_i(head_d),
    .rdata_o(ram_word)
  );

  if (EARLY) begin : g_copy
    T fresh_word_q;

    always_ff @(posedge clk_i) begin
      if (push) fresh_word_q <= push_data_i;
    end

    assign pop_data_o = fresh_q ? fresh_word_q : ram_word;
  end else begin : g_no_copy
    assign pop_data_o = ram_word;
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      head_q  <= head_d;
      count_q <= count_q + CountW'(push) - CountW'(pop);
      fresh_q <= push && count_q == CountW'(pop);
      if (push) tail_q <= next_ptr(tail_q);
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
  `SLC_ASSERT(push_stable_a, push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_data_i))
  // verilog_format: on

endmodule
