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
  logic     [SOURCES-1:0] fresh;
  logic     [SOURCES-1:0] arrive;      // event into an empty queue
  payload_t [SOURCES-1:0] payload;
  payload_t [SOURCES-1:0] head;
  logic     [IdxW-1:0]    grant_index;
  logic                   grant_valid;
  logic     [SOURCES-1:0] mask_q;
  logic     [SOURCES-1:0] mask_d;
  logic     [SOURCES-1:0] pending_next;
  logic     [SOURCES-1:0] grant_next;
  payload_t               copy_q;

  // SOURCE QUEUES
  // Each queue keeps its events in its own RAM and reads the head again every cycle, because
  // the word is valid only in the cycle after its read.
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic [PtrW-1:0]   head_q;
    logic [PtrW-1:0]   head_d;
    logic [PtrW-1:0]   tail_q;
    logic [CountW-1:0] count_q;
    logic              fresh_q;   // the only event was written in the previous cycle
    logic              push;
    logic              pop;

    assign push   = evt_i[source].valid && count_q != CountW'(DEPTH);
    assign pop    = grant[source];
    assign head_d = (pop && head_q == PtrW'(DEPTH - 1)) ? '0 : head_q + PtrW'(pop);

    assign lost[source]   = evt_i[source].valid && count_q == CountW'(DEPTH);
    assign arrive[source] = push && count_q == CountW'(pop);
    assign fresh[source]  = fresh_q;

    assign pending[source]      = count_q != '0;
    assign pending_next[source] = count_q + CountW'(push) - CountW'(pop) != '0;

    assign payload[source] = '{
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
      .wdata_i (payload[source]),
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
        fresh_q <= arrive[source];
        if (push) tail_q <= (tail_q == PtrW'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
    end

    `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
    `SLC_ASSERT(fresh_alone_a, fresh_q |-> count_q == CountW'(1))
  end

  // OUTPUT
  // Round robin, written out here so that the next grant is known a cycle ahead. An event
  // that arrives into an empty queue is not in its RAM word in the next cycle, so the event
  // that will be granted then is copied into a register as it arrives.
  function automatic logic [SOURCES-1:0] pick(logic [SOURCES-1:0] request,
                                              logic [SOURCES-1:0] mask);
    logic [SOURCES-1:0] masked;
    masked = request & mask;
    if (masked != '0) return masked & ~(masked - 1'b1);
    return request & ~(request - 1'b1);
  endfunction

  assign grant       = pick(pending, mask_q);
  assign grant_valid = |pending;
  assign grant_next  = pick(pending_next, mask_d);

  always_comb begin
    mask_d = mask_q;
    if (grant_valid) begin
      mask_d = grant[SOURCES-1] ? '1 : ~((grant << 1) - 1'b1);
    end
  end

  always_comb begin
    grant_index = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (grant[source]) grant_index = IdxW'(source);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (grant_next[source] && arrive[source]) copy_q <= payload[source];
    end
  end

  payload_t granted;

  assign granted = fresh[grant_index] ? copy_q : head[grant_index];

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
      evt_o.kind     <= granted.kind;
      evt_o.set      <= granted.set;
      evt_o.way      <= granted.way;
      evt_o.line     <= granted.line;
      evt_o.syndrome <= granted.syndrome;
      losses_q       <= losses_sum[LossW] ? '1 : losses_sum[LossW-1:0];
    end
  end

  assign lost_o = losses_q != '0;

  // ASSERTIONS
  `SLC_ASSERT(onehot_grant_a, $onehot0(grant))
  `SLC_COVER(event_lost_c, |lost)

endmodule
