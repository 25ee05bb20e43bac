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
  output logic               fire_o,
  output logic               request_o,       // internal copies of valid_o and install_o.mshr
  output logic [MSHR_W-1:0]  request_index_o,
  output logic               held_o           // an install is selected and not yet taken
);

  `include "slc_assert.svh"

  typedef struct packed {
    line_addr_t        line;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [PART_W-1:0] part;
  } place_t;

  // SELECTION
  // The selected entry waits one cycle in the read stage while its place is read, and then
  // in the request register until the tag pipeline takes it, so the request stays stable
  // while the set interlock holds it at T0. Every field of the request leaves a flop.
  logic [ENTRIES-1:0] requests;
  logic [ENTRIES-1:0] grant;
  logic               select_valid;
  logic [MSHR_W-1:0]  select;
  logic               read_valid_q;      // read stage
  logic [MSHR_W-1:0]  read_index_q;
  logic               valid_q;           // request register
  logic [MSHR_W-1:0]  index_q;
  logic [ENTRIES-1:0] at_read;
  logic [ENTRIES-1:0] at_index;
  logic               load;              // the request register loads
  logic               read_load;         // the read stage loads

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      at_read[entry]  = read_index_q == MSHR_W'(entry);
      at_index[entry] = index_q == MSHR_W'(entry);
    end
  end

  assign requests = requests_i & ~(at_read &{ENTRIES{read_valid_q}}) &
                    ~(at_index &{ENTRIES{valid_q}});

  slc_rr_arb #(
    .N(ENTRIES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (requests),
    .advance_i  (read_load && select_valid),
    .gnt_o      (grant),
    .gnt_idx_o  (select),
    .gnt_valid_o(select_valid)
  );

  assign fire_o    = valid_q && ready_i;
  assign load      = !valid_q || fire_o;
  assign read_load = !read_valid_q || load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
    end else if (read_load) begin
      read_valid_q <= select_valid;
      read_index_q <= select;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      index_q <= '0;
    end else if (load) begin
      valid_q <= read_valid_q;
      index_q <= read_index_q;
    end
  end

  // PLACE
  // The place of the entry in the read stage is read again every cycle, so the word is valid
  // whenever the request register loads.
  place_t alloc_place;
  place_t place;
  place_t place_q;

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
    .raddr_i(read_load ? select[EntryW-1:0] : read_index_q[EntryW-1:0]),
    .rdata_o(place)
  );

  always_ff @(posedge clk_i) begin
    if (load) place_q <= place;
  end

  // FLAGS
  // The dirty and error flags of the request come from registers that follow the entry flags.
  // A write merge into the entry is shown from the cycle after its commit, so the tag pipeline
  // must set dirty itself on an install that it takes while that commit is on commit_i.
  logic dirty_read;
  logic error_read;
  logic write_here;
  logic dirty_q;
  logic error_q;

  assign dirty_read = |(dirty_i & at_read) || (write_i && write_index_i == read_index_q);
  assign error_read = |(error_i & at_read);
  assign write_here = write_i && write_index_i == index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b0;
      error_q <= 1'b0;
    end else if (load) begin
      dirty_q <= dirty_read;
      error_q <= error_read;
    end else if (write_here) begin
      dirty_q <= 1'b1;
    end
  end

  // Port copies of the request register, because the internal ones load the entry decoders.
  // Both copies are kept, or synthesis would merge them again.
  logic              port_valid_q;
  logic [MSHR_W-1:0] port_index_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else if (load) begin
      port_valid_q <= read_valid_q;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (load) port_index_q <= read_index_q;
  end

  assign valid_o         = port_valid_q;
  assign request_o       = valid_q;
  assign request_index_o = index_q;
  assign held_o  = read_valid_q || (valid_q && !ready_i);

  always_comb begin
    install_o.mshr  = port_index_q;
    install_o.line  = place_q.line;
    install_o.set   = place_q.set;
    install_o.way   = place_q.way;
    install_o.part  = place_q.part;
    install_o.dirty = dirty_q;
    install_o.error = error_q;
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(grant_requested_a, (grant & ~requests) == '0)
  `SLC_ASSERT(port_copy_a, port_valid_q == valid_q && (!valid_q || port_index_q == index_q))
  `SLC_ASSERT(read_not_request_a, read_valid_q |-> !(valid_q && index_q == read_index_q))
  `SLC_ASSERT(stable_a, valid_o && !ready_i |=> valid_q && $stable(index_q))
  `SLC_ASSERT(flags_follow_a, valid_q |-> dirty_q == |(dirty_i & at_index) &&
                                          error_q == |(error_i & at_index))
  `SLC_COVER(merge_at_take_c, fire_o && write_here)
  // verilog_format: on

endmodule
