// Merge of the error events of one slice into a single registered event stream.
module slc_slice_err
  import slc_pkg::*;
#(
  parameter int unsigned SOURCES = 4,
  parameter int unsigned DEPTH   = 4
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  err_evt_t [SOURCES-1:0]   evt_i,
  output err_evt_t                 evt_o,
  output logic                     lost_o   // one cycle per event that found its queue full
);

  `include "slc_assert.svh"

  localparam int unsigned IdxW = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // The valid bit is not stored
  typedef struct packed {
    err_kind_e          kind;
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    line_addr_t         line;
    logic [7:0]         syndrome;
  } payload_t;

  logic     [SOURCES-1:0] pending;
  logic     [SOURCES-1:0] grant;
  logic     [SOURCES-1:0] lost;
  payload_t [SOURCES-1:0] head;
  logic     [IdxW-1:0]    grant_index;
  logic                   grant_valid;

  // SOURCE QUEUES
  // Each queue keeps its events in its own RAM and reads the head again every cycle, because
  // the word is valid only in the cycle after its read. An event written into an empty queue
  // reaches the head one cycle later than the pointers.
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic [PtrW-1:0]   head_q;
    logic [PtrW-1:0]   head_d;
    logic [PtrW-1:0]   tail_q;
    logic [CountW-1:0] count_q;
    logic              fresh_q;   // the only event was written in the previous cycle
    logic              push;
    logic              pop;
    payload_t          payload;

    assign push    = evt_i[source].valid && count_q != CountW'(DEPTH);
    assign pop     = grant[source];
    assign lost[source] = evt_i[source].valid && count_q == CountW'(DEPTH);
    assign pending[source] = count_q != '0 && !(fresh_q && count_q == CountW'(1));

    assign head_d  = (pop && head_q == PtrW'(DEPTH - 1)) ? '0 : head_q + PtrW'(pop);
    assign payload = '{
      kind:     evt_i[source].kind,
      set:      evt_i[source].set,
      way:      evt_i[source].way,
      line:     evt_i[source].line,
      syndrome: evt_i[source].syndrome
    };

    slc_ram_1r1w #(
      .WIDTH ($bits(payload_t)),
      .DEPTH (DEPTH),
      .MACRO (1'b1)
    ) u_ram (
      .clk_i   (clk_i),
      .we_i    (push),
      .waddr_i (tail_q),
      .wdata_i (payload),
      .re_i    (count_q != '0),
      .raddr_i (head_d),
      .rdata_o (head[source])
    );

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
        if (push) tail_q <= (tail_q == PtrW'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
    end

    `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
    `SLC_ASSERT(pop_pending_a, pop |-> pending[source])
  end

  // OUTPUT
  slc_rr_arb #(
    .N (SOURCES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (pending),
    .advance_i   (grant_valid),
    .gnt_o       (grant),
    .gnt_idx_o   (grant_index),
    .gnt_valid_o (grant_valid)
  );

  // LOSS PULSES
  // Losses in one cycle from several sources leave one pulse each, in the cycles that follow.
  localparam int unsigned LossW = $clog2(SOURCES + 1) + 2;

  logic [LossW-1:0] losses_q;
  logic [LossW:0]   losses_sum;

  assign losses_sum = (LossW + 1)'(losses_q) + (LossW + 1)'($countones(lost)) -
                      (LossW + 1)'(losses_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o    <= '0;
      losses_q <= '0;
    end else begin
      evt_o.valid    <= grant_valid;
      evt_o.kind     <= head[grant_index].kind;
      evt_o.set      <= head[grant_index].set;
      evt_o.way      <= head[grant_index].way;
      evt_o.line     <= head[grant_index].line;
      evt_o.syndrome <= head[grant_index].syndrome;
      losses_q       <= losses_sum[LossW] ? '1 : losses_sum[LossW-1:0];
    end
  end

  assign lost_o = losses_q != '0;

  // ASSERTIONS
  `SLC_COVER(event_lost_c, |lost)

endmodule
