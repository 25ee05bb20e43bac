// Per-entry state of the MSHRs: allocation, fill, merges owed, install progress and release.
module slc_mshr_state
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = MSHRS,
  parameter int unsigned TARGETS = MSHR_TARGETS,
  parameter int unsigned OWED_W  = 6,
  localparam int unsigned CountW = $clog2(TARGETS + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // COMMIT
  input  logic [MSHR_W-1:0]             commit_index_i,
  input  logic                          alloc_i,
  input  logic                          alloc_noalloc_i,
  input  logic                          write_i,          // allocating or merging write
  input  logic [OWED_W-1:0]             write_beats_i,
  input  logic                          rd_merge_i,
  input  logic                          wr_merge_i,
  input  logic                          install_i,
  input  logic                          install_drop_i,
  input  logic                          names_entry_i,    // commit that holds the release
  output logic [CountW-1:0]             commit_count_o,

  // LINE BUFFER EVENTS
  input  logic                          fill_i,
  input  logic [MSHR_W-1:0]             fill_index_i,
  input  logic                          fill_beat_i,
  input  axi_resp_e                     fill_resp_i,
  input  logic                          merge_i,
  input  logic [MSHR_W-1:0]             merge_index_i,
  input  logic                          merge_beat_i,
  input  logic                          inst_read_i,
  input  logic [MSHR_W-1:0]             inst_read_index_i,
  input  logic                          inst_read_beat_i,
  output logic                          fill_complete_o,  // the fill beat is the last one
  output logic                          fill_failed_o,

  // LINE BUFFER ACCESS
  input  logic [MSHR_W-1:0]             access_index_i,
  input  logic                          access_beat_i,
  output logic                          access_touched_o,
  output logic                          access_error_o,
  output axi_resp_e                     access_error_resp_o,

  // INSTALL
  input  logic                          sent_i,
  input  logic [MSHR_W-1:0]             sent_index_i,

  // TARGETS
  input  logic [ENTRIES-1:0]            answered_i,       // every target beat read out

  // ENTRY STATE
  output logic [ENTRIES-1:0]            valid_o,
  output logic [ENTRIES-1:0]            open_o,
  output logic [ENTRIES-1:0]            noalloc_o,
  output logic [ENTRIES-1:0]            dirty_o,
  output logic [ENTRIES-1:0]            error_o,
  output logic [ENTRIES-1:0]            filled_o,         // every fill beat in
  output logic [ENTRIES-1:0]            owed_o,           // merge beats owed
  output logic [ENTRIES-1:0]            sent_o,
  output logic [ENTRIES-1:0]            installed_o,
  output logic [ENTRIES-1:0]            dropped_o,
  output logic [ENTRIES-1:0]            inst_done_o,      // both install reads taken
  output logic [ENTRIES-1:0][CountW-1:0] count_o,

  // RELEASE
  output logic [ENTRIES-1:0]            release_o,
  output logic [ENTRIES-1:0]            retire_o
);

  `include "slc_assert.svh"

  // STATE
  logic      [ENTRIES-1:0]              valid_q;
  logic      [ENTRIES-1:0]              open_q;        // matchable by the CAM, implies valid
  logic      [ENTRIES-1:0]              noalloc_q;
  logic      [ENTRIES-1:0]              dirty_q;       // writes merged
  logic      [ENTRIES-1:0]              error_q;       // fill answered with an error
  axi_resp_e [ENTRIES-1:0]              error_resp_q;
  logic      [ENTRIES-1:0][BEATS-1:0]   filled_q;
  logic      [ENTRIES-1:0][BEATS-1:0]   touched_q;     // line buffer beat written since allocation
  logic      [ENTRIES-1:0][OWED_W-1:0]  owed_q;
  logic      [ENTRIES-1:0][CountW-1:0]  count_q;       // read targets
  logic      [ENTRIES-1:0]              sent_q;        // install op taken by the tag pipeline
  logic      [ENTRIES-1:0]              installed_q;   // install committed
  logic      [ENTRIES-1:0]              dropped_q;     // install committed as a drop
  logic      [ENTRIES-1:0][BEATS-1:0]   inst_read_q;
  logic      [ENTRIES-1:0]              release_q;

  // ENTRY DECODE
  logic [ENTRIES-1:0] at_commit;
  logic [ENTRIES-1:0] at_fill;
  logic [ENTRIES-1:0] at_merge;
  logic [ENTRIES-1:0] at_inst_read;
  logic [ENTRIES-1:0] at_access;
  logic [ENTRIES-1:0] at_sent;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      at_commit[entry]    = commit_index_i == MSHR_W'(entry);
      at_fill[entry]      = fill_index_i == MSHR_W'(entry);
      at_merge[entry]     = merge_index_i == MSHR_W'(entry);
      at_inst_read[entry] = inst_read_index_i == MSHR_W'(entry);
      at_access[entry]    = access_index_i == MSHR_W'(entry);
      at_sent[entry]      = sent_index_i == MSHR_W'(entry);
    end
  end

  // SHARED COUNTER UPDATES
  // At most one entry takes a commit and one a merge beat in a cycle, so the counters of those
  // two are read through one-hot muxes and updated by one adder each.
  logic [OWED_W-1:0] owed_commit;
  logic [OWED_W-1:0] owed_merge;
  logic [OWED_W-1:0] owed_commit_next;
  logic [OWED_W-1:0] owed_merge_next;
  logic              merge_at_commit;
  logic [BEATS-1:0]  filled_at_fill;

  always_comb begin
    owed_commit         = '0;
    owed_merge          = '0;
    commit_count_o      = '0;
    filled_at_fill      = '0;
    fill_failed_o       = 1'b0;
    access_touched_o    = 1'b0;
    access_error_o      = 1'b0;
    access_error_resp_o = RESP_OKAY;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owed_commit |= owed_q[entry] & {OWED_W{at_commit[entry]}};
      owed_merge |= owed_q[entry] & {OWED_W{at_merge[entry]}};
      commit_count_o |= count_q[entry] & {CountW{at_commit[entry]}};
      filled_at_fill |= filled_q[entry] & {BEATS{at_fill[entry]}};
      fill_failed_o |= error_q[entry] && at_fill[entry];
      access_touched_o |= touched_q[entry][access_beat_i] && at_access[entry];
      access_error_o |= error_q[entry] && at_access[entry];
      access_error_resp_o = axi_resp_e'(access_error_resp_o |
                                        (error_resp_q[entry] & {2{at_access[entry]}}));
    end
    fill_complete_o = &(filled_at_fill | (BEATS'(1) << fill_beat_i));
    fill_failed_o   = fill_failed_o || fill_resp_i[1];
  end

  assign merge_at_commit  = merge_i && merge_index_i == commit_index_i;
  assign owed_commit_next = owed_commit + (write_i ? write_beats_i : '0) - OWED_W'(merge_at_commit);
  assign owed_merge_next  = owed_merge - 1'b1;

  // RELEASE
  // The release goes out from a register, a cycle after the entry is ready, to keep the commit
  // record off the path into the replay wake. Only merges, installs and parks hold it; the
  // other commits carry a zero entry field. A read merge that the tag pipeline decided before
  // seeing the release can still commit into a no-allocate entry in the release cycle. The
  // entry then stays valid but closed, serves the target and is released again later.
  logic [ENTRIES-1:0] ready;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ready[entry] = valid_q[entry] && (&filled_q[entry]) && owed_q[entry] == '0 &&
                     answered_i[entry] &&
                     (noalloc_q[entry] ||
                      (installed_q[entry] && (dropped_q[entry] || (&inst_read_q[entry])))) &&
                     !(names_entry_i && at_commit[entry]) && !release_q[entry];
      retire_o[entry] = release_q[entry] && !(rd_merge_i && at_commit[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= ready;
    end
  end

  assign release_o = release_q;

  // ENTRY UPDATE
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    logic alloc;
    logic commit_here;
    logic fill_here;
    logic merge_here;

    assign commit_here = at_commit[entry];
    assign alloc       = alloc_i && commit_here;
    assign fill_here   = fill_i && at_fill[entry];
    assign merge_here  = merge_i && at_merge[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]      <= 1'b0;
        open_q[entry]       <= 1'b0;
        noalloc_q[entry]    <= 1'b0;
        dirty_q[entry]      <= 1'b0;
        error_q[entry]      <= 1'b0;
        error_resp_q[entry] <= RESP_OKAY;
        filled_q[entry]     <= '0;
        touched_q[entry]    <= '0;
        owed_q[entry]       <= '0;
        count_q[entry]      <= '0;
        sent_q[entry]       <= 1'b0;
        installed_q[entry]  <= 1'b0;
        dropped_q[entry]    <= 1'b0;
        inst_read_q[entry]  <= '0;
      end else begin
        // Allocation and release
        if (alloc) begin
          valid_q[entry]      <= 1'b1;
          open_q[entry]       <= 1'b1;
          noalloc_q[entry]    <= alloc_noalloc_i;
          dirty_q[entry]      <= write_i;
          error_q[entry]      <= 1'b0;
          error_resp_q[entry] <= RESP_OKAY;
          filled_q[entry]     <= '0;
          touched_q[entry]    <= '0;
          count_q[entry]      <= CountW'(!write_i);
          sent_q[entry]       <= 1'b0;
          installed_q[entry]  <= 1'b0;
          dropped_q[entry]    <= 1'b0;
          inst_read_q[entry]  <= '0;
        end else if (release_q[entry]) begin
          valid_q[entry] <= !retire_o[entry];
          open_q[entry]  <= 1'b0;
        end

        // Secondary misses and install commit
        if (rd_merge_i && commit_here) begin
          count_q[entry] <= commit_count_o + 1'b1;
        end
        if (wr_merge_i && commit_here) begin
          dirty_q[entry] <= 1'b1;
        end
        if (install_i && commit_here) begin
          open_q[entry]      <= 1'b0;
          installed_q[entry] <= 1'b1;
          dropped_q[entry]   <= install_drop_i;
        end

        // Merge beats owed
        if (write_i && commit_here) begin
          owed_q[entry] <= owed_commit_next;
        end else if (merge_here) begin
          owed_q[entry] <= owed_merge_next;
        end

        // Fill beats
        if (fill_here) begin
          filled_q[entry][fill_beat_i] <= 1'b1;
          if (fill_resp_i[1] && !error_q[entry]) begin
            error_q[entry]      <= 1'b1;
            error_resp_q[entry] <= fill_resp_i;
          end
        end

        // Line buffer beats holding data of this allocation
        if (fill_here) touched_q[entry][fill_beat_i] <= 1'b1;
        if (merge_here) touched_q[entry][merge_beat_i] <= 1'b1;

        // Install path
        if (sent_i && at_sent[entry]) begin
          sent_q[entry] <= 1'b1;
        end
        if (inst_read_i && at_inst_read[entry]) begin
          inst_read_q[entry][inst_read_beat_i] <= 1'b1;
        end
      end
    end

    assign filled_o[entry]    = &filled_q[entry];
    assign owed_o[entry]      = owed_q[entry] != '0;
    assign inst_done_o[entry] = &inst_read_q[entry];
  end

  assign valid_o     = valid_q;
  assign open_o      = open_q;
  assign noalloc_o   = noalloc_q;
  assign dirty_o     = dirty_q;
  assign error_o     = error_q;
  assign sent_o      = sent_q;
  assign installed_o = installed_q;
  assign dropped_o   = dropped_q;
  assign count_o     = count_q;

  // ASSERTIONS
  logic               commit_open;
  logic               commit_rule;
  logic               fill_rule;
  logic               merge_rule;
  logic               inst_read_rule;
  logic [ENTRIES-1:0] inst_read_beat;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      inst_read_beat[entry] = inst_read_q[entry][inst_read_beat_i];
    end
  end

  // Rules of the inputs, checked in simulation and assumed by the proofs. The proofs check the
  // allocation rule instead, against a free vector built from the releases.
  logic alloc_rule;

  assign alloc_rule  = !alloc_i || !(|(at_commit & valid_q));
  assign commit_open = |(at_commit & open_q);
  assign commit_rule =
      (!write_i || owed_commit <= OWED_W'((1 << OWED_W) - 1 - BEATS)) &&
      (!rd_merge_i || (commit_open && commit_count_o < CountW'(TARGETS))) &&
      (!wr_merge_i || (commit_open && commit_count_o == '0)) &&
      (!install_i || |(at_commit & valid_q & sent_q & ~installed_q)) &&
      (!(names_entry_i && |(at_commit & release_q)) ||
       (rd_merge_i && |(at_commit & noalloc_q)) || (!rd_merge_i && !wr_merge_i && !install_i));
  assign fill_rule = !fill_i || (|(valid_q & at_fill) && !filled_at_fill[fill_beat_i]);
  assign merge_rule = !merge_i || owed_merge != '0;
  assign inst_read_rule =
      !inst_read_i ||
      (|(at_inst_read & valid_q & installed_q & ~dropped_q) &&
       !(|(at_inst_read & inst_read_beat)));

`ifndef SYNTHESIS
  // verilog_format: off
  `SLC_ASSERT(alloc_free_a, alloc_rule)
  `SLC_ASSERT(commit_rule_a, commit_rule)
  `SLC_ASSERT(fill_expected_a, fill_rule)
  `SLC_ASSERT(merge_owed_a, merge_rule)
  `SLC_ASSERT(inst_read_expected_a, inst_read_rule)
  `SLC_ASSERT(open_valid_a, (open_q & ~valid_q) == '0)
  // verilog_format: on
`endif

`ifdef FORMAL
  // FREE VECTOR OF THE TAG PIPELINE
  // A release adds the entry from the next cycle, unless a read merge commits into it in the
  // release cycle, and an allocation takes it out.
  logic [ENTRIES-1:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q | retire_o) & ~(at_commit &{ENTRIES{alloc_i}});
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!alloc_i || |(at_commit & free_q));
      assume (commit_rule);
      assume (fill_rule);
      assume (merge_rule);
      assume (inst_read_rule);
      assume (!fill_i || 32'(fill_index_i) < ENTRIES);
      assume (!merge_i || 32'(merge_index_i) < ENTRIES);
      assume (!inst_read_i || 32'(inst_read_index_i) < ENTRIES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      open_valid_p : assert ((open_q & ~valid_q) == '0);
      free_idle_p : assert ((free_q & valid_q) == '0);
      alloc_free_p : assert (alloc_rule);
    end
  end
`endif

endmodule
