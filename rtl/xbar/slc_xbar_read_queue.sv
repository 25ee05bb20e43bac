// Read request queue of one port, from which the head and the entry behind it can leave together.
module slc_xbar_read_queue
  import slc_pkg::*;
#(
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // FROM THE PORT
  input  logic               push_valid_i,
  output logic               push_ready_o,
  input  rd_req_t            push_i,
  input  logic [SLICE_W-1:0] push_slice_i,

  // TO THE SLICE ARBITERS
  output logic               first_valid_o,
  output rd_req_t            first_o,
  output logic [SLICE_W-1:0] first_slice_o,
  output logic               second_valid_o,  // never the slice of first_o
  output rd_req_t            second_o,
  output logic [SLICE_W-1:0] second_slice_o,
  input  logic               first_take_i,
  input  logic               second_take_i
);

  `include "slc_assert.svh"

  typedef struct packed {
    rd_req_t            req;
    logic [SLICE_W-1:0] slice;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q, entry_d;
  logic [CountW-1:0] count_q, count_d;
  entry_t            arriving;
  entry_t [DEPTH+1:0] view;  // queued entries in age order, then the arriving one
  logic              push;
  logic              queued_second;
  logic              ready_q;
  logic              ready_port_q;  // copy that drives only the port
  logic              full_next;

  assign arriving.req   = push_i;
  assign arriving.slice = push_slice_i;

  assign push = push_valid_i && ready_q;

  for (genvar index = 0; index < DEPTH; index++) begin : g_view
    assign view[index] = (CountW'(index) < count_q) ? entry_q[index] : arriving;
  end

  assign view[DEPTH]   = arriving;
  assign view[DEPTH+1] = arriving;

  // CANDIDATES
  // An empty queue passes the arriving request straight to the arbiters, and a queue of one
  // offers it as the second candidate.
  assign queued_second = (count_q > CountW'(1)) || ((count_q == CountW'(1)) && push);

  assign first_valid_o  = (count_q != '0) || push;
  assign first_o        = view[0].req;
  assign first_slice_o  = view[0].slice;
  assign second_valid_o = queued_second && (view[1].slice != view[0].slice);
  assign second_o       = view[1].req;
  assign second_slice_o = view[1].slice;

  // SHIFT
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (first_take_i && second_take_i) begin
        entry_d[index] = view[index+2];
      end else if (first_take_i || (second_take_i && index > 0)) begin
        entry_d[index] = view[index+1];
      end else begin
        entry_d[index] = view[index];
      end
    end
    count_d = count_q + CountW'(push) - CountW'(first_take_i) - CountW'(second_take_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // READY
  // The queue can only fill in a cycle with no take, and a push needs room, so the takes come
  // last and gate a compare on the registered count alone. The ready is low in reset and in the
  // cycle after it.
  assign full_next = !first_take_i && !second_take_i && (count_q + CountW'(push) == CountW'(DEPTH));

  // Synthesis would otherwise merge the ready with its port copy, and the port would carry the
  // queue's load. Both copies are kept for that reason.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !full_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_port_q <= 1'b0;
    end else begin
      ready_port_q <= !full_next;
    end
  end

  assign push_ready_o = ready_port_q;

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
  `SLC_ASSERT(ready_copy_a, push_ready_o == ready_q)
  `SLC_ASSERT(ready_is_room_a, $past(rst_ni) |-> ready_q == (count_q < CountW'(DEPTH)))
  `SLC_ASSERT(no_overflow_a,
              int'(count_q) + int'(push) - int'(first_take_i) - int'(second_take_i) inside
                {[0 : DEPTH]})
  `SLC_ASSERT(first_take_valid_a, first_take_i |-> first_valid_o)
  `SLC_ASSERT(second_take_valid_a, second_take_i |-> second_valid_o)
  `SLC_ASSERT(no_same_slice_pass_a,
              second_take_i |-> first_valid_o && second_slice_o != first_slice_o)
  `SLC_ASSERT(head_hold_a,
              first_valid_o && !first_take_i |=> first_valid_o && $past(first_o) == first_o &&
                                                 $past(first_slice_o) == first_slice_o)
  `SLC_COVER(two_taken_c, first_take_i && second_take_i)
  `SLC_COVER(second_passes_c, second_take_i && !first_take_i)
  `SLC_COVER(full_c, count_q == CountW'(DEPTH))
  // verilog_format: on

endmodule
