// Per-partition occupancy, read hit and read miss counters summed over the slices.
module slc_part_counters
  import slc_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 8,
  localparam int unsigned SumW = $clog2(NUM_SLICES + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  occ_evt_t [NUM_SLICES-1:0]       occ_evt_i,
  output logic [PARTS-1:0][OCC_W-1:0]     occupancy_o,
  output logic [PARTS-1:0][COUNT_W-1:0]   rd_hits_o,
  output logic [PARTS-1:0][COUNT_W-1:0]   rd_misses_o,
  output logic                            inexact_o
);

  `include "slc_assert.svh"

  // Events arrive from every slice over long wires, so they are registered
  // before any decoding. A counter therefore lags occ_evt_i by three cycles.

  // EVENT REGISTER
  occ_evt_t [NUM_SLICES-1:0] events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= occ_evt_i;
    end
  end

  // PER-PARTITION SUMS
  logic [PARTS-1:0][SumW-1:0] installs_d, installs_q;
  logic [PARTS-1:0][SumW-1:0] removes_d, removes_q;
  logic [PARTS-1:0][SumW-1:0] hits_d, hits_q;
  logic [PARTS-1:0][SumW-1:0] misses_d, misses_q;
  logic inexact_d, inexact_q;

  always_comb begin
    installs_d = '0;
    removes_d  = '0;
    hits_d     = '0;
    misses_d   = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        installs_d[part] += SumW'(events_q[slice].install &&
                                  (events_q[slice].install_part == PART_W'(part)));
        removes_d[part]  += SumW'(events_q[slice].remove &&
                                  (events_q[slice].remove_part == PART_W'(part)));
        hits_d[part]     += SumW'(events_q[slice].rd_hit &&
                                  (events_q[slice].rd_hit_part == PART_W'(part)));
        misses_d[part]   += SumW'(events_q[slice].rd_miss &&
                                  (events_q[slice].rd_miss_part == PART_W'(part)));
      end
    end
  end

  always_comb begin
    inexact_d = inexact_q;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      inexact_d |= events_q[slice].inexact;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installs_q <= '0;
      removes_q  <= '0;
      hits_q     <= '0;
      misses_q   <= '0;
      inexact_q  <= 1'b0;
    end else begin
      installs_q <= installs_d;
      removes_q  <= removes_d;
      hits_q     <= hits_d;
      misses_q   <= misses_d;
      inexact_q  <= inexact_d;
    end
  end

  // ACCUMULATORS
  logic [PARTS-1:0][OCC_W-1:0]   occupancy_q;
  logic [PARTS-1:0][COUNT_W-1:0] rd_hits_q;
  logic [PARTS-1:0][COUNT_W-1:0] rd_misses_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
      rd_hits_q   <= '0;
      rd_misses_q <= '0;
    end else begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        occupancy_q[part] <= occupancy_q[part] + OCC_W'(installs_q[part]) -
                             OCC_W'(removes_q[part]);
        rd_hits_q[part]   <= rd_hits_q[part] + COUNT_W'(hits_q[part]);
        rd_misses_q[part] <= rd_misses_q[part] + COUNT_W'(misses_q[part]);
      end
    end
  end

  assign occupancy_o = occupancy_q;
  assign rd_hits_o   = rd_hits_q;
  assign rd_misses_o = rd_misses_q;
  assign inexact_o   = inexact_q;

  // ASSERTIONS
  // A lost tag entry sends no removal, so occupancy can only run high and never wraps below 0.
  for (genvar part = 0; part < PARTS; part++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(OccupancyNoUnderflow,
                (OCC_W + 1)'(occupancy_q[part]) + (OCC_W + 1)'(installs_q[part]) >=
                (OCC_W + 1)'(removes_q[part]))
    // verilog_format: on
  end

endmodule
