// Merge of the error events of one slice into a single registered event stream.
module slc_slice_err
  import slc_pkg::*;
#(
  parameter int unsigned SOURCES = ERR_SOURCES,
  parameter int unsigned DEPTH   = 4
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  err_evt_t [SOURCES-1:0]   evt_i,
  output err_evt_t                 evt_o,
  output logic [$clog2(SOURCES+1)-1:0] lost_o  // events that found their queue full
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
  logic     [IdxW-1:0]    read_index_q;
  logic                   read_valid_q;

  // SOURCE QUEUES
  // The granted event is read from its RAM and registered in the cycle after the grant.
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic [PtrW-1:0]   head_q;
    logic [PtrW-1:0]   tail_q;
    logic [CountW-1:0] count_q;
    logic              push;
    payload_t          payload;

    assign push = evt_i[source].valid && count_q != CountW'(DEPTH);

    assign lost[source]    = evt_i[source].valid && count_q == CountW'(DEPTH);
    assign pending[source] = count_q != '0;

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
      .re_i    (grant[source]),
      .raddr_i (head_q),
      .rdata_o (head[source])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        count_q <= count_q + CountW'(push) - CountW'(grant[source]);
        if (push) tail_q <= (tail_q == PtrW'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
        if (grant[source]) head_q <= (head_q == PtrW'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
    end

    // verilog_format: off
    `SLC_ASSERT(count_in_range_a, count_q <= CountW'(DEPTH))
    // verilog_format: on
  end

  // OUTPUT
  slc_rr_arb #(
    .N(SOURCES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (pending),
    .advance_i   (grant_valid),
    .gnt_o       (grant),
    .gnt_idx_o   (grant_index),
    .gnt_valid_o (grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
    end else begin
      read_valid_q <= grant_valid;
      read_index_q <= grant_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o  <= '0;
      lost_o <= '0;
    end else begin
      evt_o.valid    <= read_valid_q;
      evt_o.kind     <= head[read_index_q].kind;
      evt_o.set      <= head[read_index_q].set;
      evt_o.way      <= head[read_index_q].way;
      evt_o.line     <= head[read_index_q].line;
      evt_o.syndrome <= head[read_index_q].syndrome;
      lost_o         <= $bits(lost_o)'($countones(lost));
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_COVER(event_lost_c, |lost)
  // verilog_format: on

endmodule
