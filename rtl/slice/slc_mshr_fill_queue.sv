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
  logic            valid_q;         // the queue holds a request
  logic            single;
  logic [PtrW-1:0] after_head;
  logic            pop;
  logic            popped_q;
  fill_req_t       ram_word;
  fill_req_t       next_word;
  fill_req_t       head_word_q;
  fill_req_t       bypass_q;
  logic            bypass_valid_q;

  // The head goes to an output register, which takes it whenever it is empty or sent.
  logic      out_valid_q;
  fill_req_t out_q;
  logic      out_load;
  fill_req_t head_word;

  assign out_load    = !out_valid_q || req_ready_i;
  assign pop         = valid_q && out_load;
  assign single      = tail_q == after_head;
  assign after_head  = head_q + 1'b1;

  // STORAGE
  // The word after the head is read in every cycle and the head is held in a register, so the
  // read address does not wait for req_ready_i, which comes from the memory port. A push into
  // the word being read is taken from a register, because that read returns the old word.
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
    .raddr_i(after_head),
    .rdata_o(ram_word)
  );

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      valid_q        <= 1'b0;
      popped_q       <= 1'b0;
      bypass_valid_q <= 1'b0;
    end else begin
      head_q         <= head_q + PtrW'(pop);
      tail_q         <= tail_q + PtrW'(push_i);
      valid_q        <= push_i || (valid_q && !(pop && single));
      popped_q       <= pop;
      bypass_valid_q <= push_i && tail_q == after_head;
    end
  end

  // HEAD
  assign next_word = bypass_valid_q ? bypass_q : ram_word;
  assign head_word = popped_q ? next_word : head_word_q;

  // A push into an empty queue is the next head
  always_ff @(posedge clk_i) begin
    bypass_q    <= push_req_i;
    head_word_q <= (push_i && tail_q == head_q) ? push_req_i : head_word;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) out_q <= head_word;
  end

  assign req_valid_o = out_valid_q;
  assign req_o       = out_q;
  assign count_o     = tail_q - head_q + PtrW'(out_valid_q);

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(push_room_a, push_i |-> count_o != '1)
  `SLC_ASSERT(valid_count_a, valid_q == (tail_q != head_q))
  // verilog_format: on

endmodule
