// Fill requests of the MSHRs, sent to memory in allocation order from an array.
module slc_mshr_fill_queue
  import slc_pkg::*;
#(
  parameter int unsigned DEPTH = 32,   // a power of two above the number of entries
  localparam int unsigned PtrW = $clog2(DEPTH)
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  input  logic      push_i,
  input  fill_req_t push_req_i,

  output logic      req_valid_o,
  input  logic      req_ready_i,
  output fill_req_t req_o,
  output logic [PtrW-1:0] count_o
);

  `include "slc_assert.svh"

  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW-1:0] head_next;
  logic            pop;
  fill_req_t       ram_word;
  fill_req_t       bypass_q;
  logic            bypass_valid_q;

  assign req_valid_o = head_q != tail_q;
  assign pop         = req_valid_o && req_ready_i;
  assign head_next   = head_q + PtrW'(pop);

  // STORAGE
  // The head is read every cycle. A push into the word being read is taken from a register,
  // because that read returns the old word.
  slc_ram_1r1w #(
    .WIDTH($bits(fill_req_t)),
    .DEPTH(DEPTH),
    .MACRO(1'b1)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (push_i),
    .waddr_i(tail_q),
    .wdata_i(push_req_i),
    .re_i   (1'b1),
    .raddr_i(head_next),
    .rdata_o(ram_word)
  );

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      bypass_valid_q <= 1'b0;
    end else begin
      head_q         <= head_next;
      tail_q         <= tail_q + PtrW'(push_i);
      bypass_valid_q <= push_i && tail_q == head_next;
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_q <= push_req_i;
  end

  assign req_o   = bypass_valid_q ? bypass_q : ram_word;
  assign count_o = tail_q - head_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(push_room_a, push_i |-> count_o != '1)
  // verilog_format: on

endmodule
