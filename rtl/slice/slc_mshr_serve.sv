// Read targets of the MSHRs: target list and the choice of the next response beat.
module slc_mshr_serve
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = MSHRS,
  parameter int unsigned TARGETS = MSHR_TARGETS,
  localparam int unsigned CountW  = $clog2(TARGETS + 1),
  localparam int unsigned TargetW = (TARGETS > 1) ? $clog2(TARGETS) : 1,
  localparam int unsigned EntryW  = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // TARGET WRITE AT COMMIT
  input  logic                           add_i,
  input  logic [MSHR_W-1:0]              add_entry_i,
  input  logic [TargetW-1:0]             add_index_i,
  input  logic [PORT_W-1:0]              add_port_i,
  input  logic [RB_SLOT_W-1:0]           add_slot_i,
  input  logic                           add_excl_i,
  input  logic [BEATS-1:0]               add_beat_mask_i,
  input  logic                           add_crit_beat_i,

  // ENTRY STATE
  input  logic [ENTRIES-1:0]             ready_i,          // filled, no merge owed
  input  logic [ENTRIES-1:0][CountW-1:0] count_i,
  input  logic                           alloc_i,
  input  logic [MSHR_W-1:0]              alloc_entry_i,
  output logic [ENTRIES-1:0]             answered_o,

  // RESPONSE BEAT
  input  logic                           go_allowed_i,     // line buffer port free, room for the beat
  output logic                           go_o,
  output logic [MSHR_W-1:0]              entry_o,
  output logic                           beat_o,
  output logic                           last_o,
  output logic [PORT_W-1:0]              port_o,           // in the cycle after go_o
  output logic [RB_SLOT_W-1:0]           slot_o,
  output logic                           excl_o
);

  `include "slc_assert.svh"

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [RB_SLOT_W-1:0] slot;
    logic                 excl;
  } target_t;

  logic [ENTRIES-1:0][CountW-1:0]  served_q;        // read targets answered
  logic [ENTRIES-1:0]              second_q;        // next beat is the second of its target
  // Beat order of each target, needed in the cycle the response beat is chosen
  logic [ENTRIES-1:0][TARGETS-1:0] first_beat_q;
  logic [ENTRIES-1:0][TARGETS-1:0] both_beats_q;

  // ARBITRATION
  logic [ENTRIES-1:0] requests;
  logic [ENTRIES-1:0] grant;
  logic               request_valid;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered_o[entry] = served_q[entry] == count_i[entry];
      requests[entry]   = ready_i[entry] && !answered_o[entry];
    end
  end

  slc_rr_arb #(
    .N(ENTRIES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (requests),
    .advance_i  (go_o),
    .gnt_o      (grant),
    .gnt_idx_o  (entry_o),
    .gnt_valid_o(request_valid)
  );

  assign go_o = request_valid && go_allowed_i;

  // BEAT OF THE GRANTED ENTRY
  // Critical beat first, then the other beat if the target asked for it
  logic [CountW-1:0]  served;
  logic               second;
  logic [TARGETS-1:0] first_beats;
  logic [TARGETS-1:0] both_beats;
  logic [TargetW-1:0] index;

  always_comb begin
    served      = '0;
    second      = 1'b0;
    first_beats = '0;
    both_beats  = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      served |= served_q[entry] & {CountW{grant[entry]}};
      second |= second_q[entry] && grant[entry];
      first_beats |= first_beat_q[entry] & {TARGETS{grant[entry]}};
      both_beats |= both_beats_q[entry] & {TARGETS{grant[entry]}};
    end
    index = served[TargetW-1:0];
  end

  assign beat_o = second ^ first_beats[index];
  assign last_o = second || !both_beats[index];

  // TARGET ARRAY
  // The word address is the entry above the target index, so TARGETS is a power of two.
  target_t add_target;
  target_t read_target;

  assign add_target = '{port: add_port_i, slot: add_slot_i, excl: add_excl_i};

  slc_ram_1r1w #(
    .WIDTH($bits(target_t)),
    .DEPTH(ENTRIES * TARGETS),
    .MACRO(1'b1)
  ) u_targets (
    .clk_i  (clk_i),
    .we_i   (add_i),
    .waddr_i({add_entry_i[EntryW-1:0], add_index_i}),
    .wdata_i(add_target),
    .re_i   (go_o),
    .raddr_i({entry_o[EntryW-1:0], index}),
    .rdata_o(read_target)
  );

  // The port and slot of a target are needed only when the beat leaves the buffer access stage,
  // so they are read with the beat and reach the buffer a cycle later.
  assign port_o = read_target.port;
  assign slot_o = read_target.slot;
  assign excl_o = read_target.excl;

  // COUNTERS AND BEAT ORDER
  logic               first_beat;
  logic [CountW-1:0]  served_next;

  assign first_beat  = add_beat_mask_i[add_crit_beat_i] ? add_crit_beat_i : !add_crit_beat_i;
  assign served_next = served + 1'b1;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        served_q[entry] <= '0;
        second_q[entry] <= 1'b0;
      end else if (alloc_i && alloc_entry_i == MSHR_W'(entry)) begin
        served_q[entry] <= '0;
        second_q[entry] <= 1'b0;
      end else if (go_o && grant[entry]) begin
        if (last_o) begin
          served_q[entry] <= served_next;
          second_q[entry] <= 1'b0;
        end else begin
          second_q[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned target = 0; target < TARGETS; target++) begin
        if (add_i && add_entry_i == MSHR_W'(entry) && add_index_i == TargetW'(target)) begin
          first_beat_q[entry][target] <= first_beat;
          both_beats_q[entry][target] <= &add_beat_mask_i;
        end
      end
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(go_granted_a, go_o |-> $onehot(grant))
  `SLC_ASSERT(served_in_range_a, go_o |-> served < CountW'(TARGETS))
  // verilog_format: on

endmodule
