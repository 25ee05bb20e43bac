// Flush marks of the MSHR entries, compared one entry per cycle after the mark.
module slc_mshr_mark
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = MSHRS
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // MARK
  input  logic              flush_mark_i,
  // verilator lint_off UNUSEDSIGNAL
  input  flush_cmd_t        flush_sel_i,    // the operation does not change what is marked
  // verilator lint_on UNUSEDSIGNAL
  input  logic [ENTRIES-1:0]  candidates_i,   // allocating entries whose install is not taken

  // ENTRY PLACE AT ALLOCATION
  input  logic              alloc_i,
  input  logic [MSHR_W-1:0] alloc_index_i,
  input  line_addr_t        alloc_line_i,
  input  logic [WAY_W-1:0]  alloc_way_i,
  input  logic [PART_W-1:0] alloc_part_i,

  // INSTALL REQUEST AND COMMIT
  input  logic              request_i,       // install request shown to the tag pipeline
  input  logic [MSHR_W-1:0] request_index_i,
  input  logic              install_i,       // install committed
  input  logic [MSHR_W-1:0] install_index_i,

  input  logic [ENTRIES-1:0]  retire_i,
  output logic [ENTRIES-1:0]  marked_o
);

  `include "slc_assert.svh"

  typedef struct packed {
    line_addr_t        line;
    logic [WAY_W-1:0]  way;
    logic [PART_W-1:0] part;
  } mark_place_t;

  // SELECTOR
  flush_sel_e        sel_q;
  logic [PART_W-1:0] part_q;
  logic [WAYS-1:0]   ways_q;
  line_addr_t        base_q;
  line_count_t       end_q;

  always_ff @(posedge clk_i) begin
    if (flush_mark_i) begin
      sel_q  <= flush_sel_i.sel;
      part_q <= flush_sel_i.part;
      ways_q <= flush_sel_i.ways;
      base_q <= flush_sel_i.base;
      end_q  <= range_end(flush_sel_i.base, flush_sel_i.lines);
    end
  end

  function automatic logic selects(mark_place_t place);
    unique case (sel_q)
      SEL_PART:  return place.part == part_q;
      SEL_RANGE: return in_range(place.line, base_q, end_q);
      SEL_WAY:   return ways_q[place.way];
      default:   return 1'b0;
    endcase
  endfunction

  // PLACE COPY
  // One entry is compared per cycle, read from its own copy of the place so that no wide mux
  // over the entry flops is needed. The entry of the install request goes ahead of the scan
  // while it is unmarked and not yet compared, so that its mark is out by the time its install
  // can commit.
  logic [ENTRIES-1:0]  pending_q;
  logic [ENTRIES-1:0]  uncompared;
  logic              scan_active_q;
  logic [MSHR_W-1:0] scan_index_q;
  logic              scan_last;
  logic              read_ahead;
  logic              read_scan;
  logic [MSHR_W-1:0] read_index;
  logic              read_q;
  logic [MSHR_W-1:0] read_index_q;
  mark_place_t       alloc_place;
  mark_place_t       read_place;

  assign scan_last  = scan_index_q == MSHR_W'(ENTRIES - 1);
  assign read_ahead = request_i && uncompared[request_index_i];
  assign read_scan  = scan_active_q && !read_ahead;
  assign read_index = read_ahead ? request_index_i : scan_index_q;

  assign alloc_place = '{
    line: alloc_line_i,
    way:  alloc_way_i,
    part: alloc_part_i
  };

  slc_ram_1r1w #(
    .WIDTH($bits(mark_place_t)),
    .DEPTH(ENTRIES),
    .MACRO(1'b1)
  ) u_place (
    .clk_i  (clk_i),
    .we_i   (alloc_i),
    .waddr_i(alloc_index_i),
    .wdata_i(alloc_place),
    .re_i   (read_ahead || read_scan),
    .raddr_i(read_index),
    .rdata_o(read_place)
  );

  // SCAN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      read_q        <= 1'b0;
      read_index_q  <= '0;
    end else begin
      read_q       <= read_ahead || read_scan;
      read_index_q <= read_index;
      if (flush_mark_i) begin
        scan_active_q <= 1'b1;
        scan_index_q  <= '0;
      end else if (read_scan) begin
        scan_active_q <= !scan_last;
        scan_index_q  <= scan_index_q + 1'b1;
      end
    end
  end

  // COMPARE
  logic [ENTRIES-1:0] marked_q;
  logic [ENTRIES-1:0] compared;
  logic [ENTRIES-1:0] selected;
  logic             read_selects;

  assign read_selects = selects(read_place);

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      compared[entry] = read_q && read_index_q == MSHR_W'(entry);
    end
    selected   = pending_q & compared & {ENTRIES{read_selects}};
    uncompared = pending_q & ~compared;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      marked_q  <= '0;
    end else begin
      if (flush_mark_i) begin
        pending_q <= candidates_i & ~retire_i;
      end else begin
        pending_q <= uncompared & ~retire_i;
      end
      marked_q <= (marked_q | selected) & ~retire_i;
    end
  end

  assign marked_o = marked_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(mark_during_scan_a, flush_mark_i |-> !scan_active_q && !read_q)
  `SLC_ASSERT(pending_scanned_a, !scan_active_q && !read_q |-> pending_q == '0)
  `SLC_ASSERT(install_compared_a, install_i |-> !pending_q[install_index_i])
  `SLC_ASSERT(alloc_not_pending_a, alloc_i |-> !pending_q[alloc_index_i] && !marked_q[alloc_index_i])
  // verilog_format: on

endmodule
