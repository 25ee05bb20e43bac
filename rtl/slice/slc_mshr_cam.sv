// Line CAM of the MSHRs and the fill-pending ways of the set looked up at T1.
module slc_mshr_cam
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES    = MSHRS,
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // ALLOCATION
  input  logic               alloc_i,
  input  logic [MSHR_W-1:0]  alloc_index_i,
  // verilator lint_off UNUSEDSIGNAL
  input  line_addr_t         alloc_line_i,   // the bits below the slice hash are not kept
  // verilator lint_on UNUSEDSIGNAL
  input  logic [WAY_W-1:0]   alloc_way_i,

  // ENTRY STATE
  input  logic [ENTRIES-1:0] open_i,
  input  logic [ENTRIES-1:0] release_i,      // closes at the end of this cycle
  input  logic [ENTRIES-1:0] noalloc_i,
  input  logic [ENTRIES-1:0] has_reads_i,
  input  logic [ENTRIES-1:0] targets_full_i,

  // LOOKUP AT T1, ANSWER AT T2
  // verilator lint_off UNUSEDSIGNAL
  input  line_addr_t         lookup_line_i,  // only the tag bits are compared
  // verilator lint_on UNUSEDSIGNAL
  input  logic [SET_W-1:0]   lookup_set_i,
  output mshr_cam_t          cam_o
);

  `include "slc_assert.svh"

  // Every line held here maps to this slice, so its low SLICE_BITS follow from the rest
  // through the slice hash. Only the bits above them are kept and compared, and the set
  // is the low end of what is kept.
  localparam int unsigned KeyW = LA_W - SLICE_BITS;

  typedef logic [KeyW-1:0] key_t;

  key_t [ENTRIES-1:0]            key_q;
  logic [ENTRIES-1:0][WAY_W-1:0] way_q;
  logic [KeyW-SET_W-1:0]         lookup_tag;

  assign lookup_tag = lookup_line_i[LA_W-1:SLICE_BITS+SET_W];

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_i && alloc_index_i == MSHR_W'(entry)) begin
        key_q[entry] <= alloc_line_i[LA_W-1:SLICE_BITS];
        way_q[entry] <= alloc_way_i;
      end
    end
  end

  // COMPARE
  // The answer is registered and read in the next cycle. An entry released now is left out,
  // because the tag pipeline drops a hit only on a release it sees while the op is in T2-T4.
  // A commit of this cycle is not seen, which is safe because the tag pipeline never looks up
  // an op of the set that it commits in the same cycle. The set bits of the line are compared
  // with lookup_set_i, once for both answers. The tag pipeline drives it with the set of the
  // looked-up line for every request op, and other ops read only fill_pending, which needs
  // the set alone.
  logic [ENTRIES-1:0] set_match;
  logic [ENTRIES-1:0] line_match;
  mshr_cam_t          answer;
  mshr_cam_t          cam_q;

  always_comb begin
    answer = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      set_match[entry]  = open_i[entry] && !release_i[entry] &&
                          key_q[entry][SET_W-1:0] == lookup_set_i;
      line_match[entry] = set_match[entry] &&
                          key_q[entry][KeyW-1:SET_W] == lookup_tag;
      answer.index      = answer.index | (MSHR_W'(entry) & {MSHR_W{line_match[entry]}});
      for (int unsigned way = 0; way < WAYS; way++) begin
        answer.fill_pending[way] = answer.fill_pending[way] ||
                                   (set_match[entry] && !noalloc_i[entry] &&
                                    way_q[entry] == WAY_W'(way));
      end
    end
    answer.hit          = |line_match;
    answer.has_reads    = |(line_match & has_reads_i);
    answer.targets_full = |(line_match & targets_full_i);
    answer.noalloc      = |(line_match & noalloc_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
    end else begin
      cam_q <= answer;
    end
  end

  assign cam_o = cam_q;

  // ASSERTIONS
  // No two open entries hold one line. An allocation takes a line that no open entry holds,
  // which the tag pipeline keeps because it decides on the CAM with the allocations in flight.
  logic               key_shared;
  logic [ENTRIES-1:0] alloc_match;

  always_comb begin
    key_shared = 1'b0;
    for (int unsigned first = 0; first < ENTRIES; first++) begin
      alloc_match[first] = open_i[first] && key_q[first] == alloc_line_i[LA_W-1:SLICE_BITS];
      for (int unsigned second = first + 1; second < ENTRIES; second++) begin
        key_shared |= open_i[first] && open_i[second] && key_q[first] == key_q[second];
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  `SLC_ASSERT(open_keys_unique_a, !key_shared)
  `SLC_ASSERT(alloc_unique_line_a, alloc_i |-> alloc_match == '0)
  `SLC_ASSERT(one_line_match_a, $onehot0(line_match))
  // verilog_format: on
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!alloc_i || alloc_match == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      unique_p : assert (!key_shared);
    end
  end
`endif

endmodule
