// Install requests of the MSHRs: round-robin choice of a filled entry and its place.
module slc_mshr_install
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = MSHRS,
  localparam int unsigned EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // PLACE AT ALLOCATION
  input  logic               alloc_i,
  input  logic [MSHR_W-1:0]  alloc_index_i,
  input  line_addr_t         alloc_line_i,
  input  logic [SET_W-1:0]   alloc_set_i,
  input  logic [WAY_W-1:0]   alloc_way_i,
  input  logic [PART_W-1:0]  alloc_part_i,

  // ENTRY STATE
  input  logic [ENTRIES-1:0] requests_i,      // filled allocating entries not yet sent
  input  logic [ENTRIES-1:0] dirty_i,
  input  logic [ENTRIES-1:0] error_i,
  input  logic               write_i,         // write merge committing now
  input  logic [MSHR_W-1:0]  write_index_i,

  // REQUEST
  output logic               valid_o,
  input  logic               ready_i,
  output install_req_t       install_o,
  output logic               fire_o
);

  `include "slc_assert.svh"

  typedef struct packed {
    line_addr_t        line;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [PART_W-1:0] part;
  } place_t;

  // SELECTION
  // The selected entry is held in a register until the tag pipeline takes it, so the request
  // stays stable while the set interlock holds it at T0.
  logic [ENTRIES-1:0] requests;
  logic [ENTRIES-1:0] grant;
  logic               select_valid;
  logic [MSHR_W-1:0]  select;
  logic               valid_q;
  logic [MSHR_W-1:0]  index_q;
  logic [ENTRIES-1:0] at_index;
  logic               load;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      at_index[entry] = index_q == MSHR_W'(entry);
    end
  end

  assign requests = requests_i & ~(at_index &{ENTRIES{valid_q}});

  slc_rr_arb #(
    .N(ENTRIES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (requests),
    .advance_i  (load && select_valid),
    .gnt_o      (grant),
    .gnt_idx_o  (select),
    .gnt_valid_o(select_valid)
  );

  assign valid_o = valid_q;
  assign fire_o  = valid_q && ready_i;
  assign load    = !valid_q || fire_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      index_q <= '0;
    end else if (load) begin
      valid_q <= select_valid;
      index_q <= select;
    end
  end

  // PLACE
  // The place of the selected entry is read again every cycle, so the word stays valid while
  // the request waits.
  place_t alloc_place;
  place_t place;

  assign alloc_place = '{
      line: alloc_line_i,
      set: alloc_set_i,
      way: alloc_way_i,
      part: alloc_part_i
    };

  slc_ram_1r1w #(
    .WIDTH($bits(place_t)),
    .DEPTH(ENTRIES),
    .MACRO(1'b1)
  ) u_place (
    .clk_i  (clk_i),
    .we_i   (alloc_i),
    .waddr_i(alloc_index_i[EntryW-1:0]),
    .wdata_i(alloc_place),
    .re_i   (1'b1),
    .raddr_i(load ? select[EntryW-1:0] : index_q[EntryW-1:0]),
    .rdata_o(place)
  );

  // A write merge committed in this cycle is not yet in the dirty flag. Withdrawing the
  // request instead would lose the one cycle in which a stream of merges leaves T0 free.
  always_comb begin
    install_o.mshr  = index_q;
    install_o.line  = place.line;
    install_o.set   = place.set;
    install_o.way   = place.way;
    install_o.part  = place.part;
    install_o.dirty = |(dirty_i & at_index) || (write_i && write_index_i == index_q);
    install_o.error = |(error_i & at_index);
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(grant_requested_a, (grant & ~requests) == '0)
  `SLC_ASSERT(stable_a, valid_o && !ready_i |=> valid_q && $stable(index_q))
  // verilog_format: on

endmodule
