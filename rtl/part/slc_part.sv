// Shadow and active partition tables with the per-partition event counters.
module slc_part
  import slc_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 8,
  parameter bit          HAS_DECAY  = 1'b1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,  // first stage of the registers' reset tree

  // SHADOW TABLE
  input  logic                            shadow_we_i,
  input  logic [PART_W-1:0]               shadow_index_i,
  input  part_entry_t                     shadow_i,
  output part_entry_t [PARTS-1:0]         shadow_o,

  // ACTIVE TABLES
  input  logic                            commit_i,
  output part_tables_t                    tables_o,

  // EPOCH GENERATORS
  input  logic [NUM_SLICES-1:0]           pass_start_i,

  // COUNTERS
  input  occ_evt_t [NUM_SLICES-1:0]       occ_evt_i,
  output logic [PARTS-1:0][OCC_W-1:0]     occupancy_o,
  output logic [PARTS-1:0][COUNT_W-1:0]   rd_hits_o,
  output logic [PARTS-1:0][COUNT_W-1:0]   rd_misses_o,
  output logic                            inexact_o
);

  `include "slc_assert.svh"

  // RESET
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // Decay settings are kept at their reset values where the variant has no decay.
  function automatic part_entry_t legalize(part_entry_t entry);
    part_entry_t legal;
    legal = entry;
    if (!HAS_DECAY) begin
      legal.decay      = PART_ENTRY_RESET.decay;
      legal.epoch_log2 = PART_ENTRY_RESET.epoch_log2;
    end else if (entry.epoch_log2 < EPOCH_LOG2_W'(EPOCH_LOG2_MIN)) begin
      legal.epoch_log2 = EPOCH_LOG2_W'(EPOCH_LOG2_MIN);
    end else if (entry.epoch_log2 > EPOCH_LOG2_W'(EPOCH_LOG2_MAX)) begin
      legal.epoch_log2 = EPOCH_LOG2_W'(EPOCH_LOG2_MAX);
    end
    return legal;
  endfunction

  // SHADOW TABLE
  part_entry_t [PARTS-1:0] shadow_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {PARTS{PART_ENTRY_RESET}};
    end else if (shadow_we_i) begin
      shadow_q[shadow_index_i] <= legalize(shadow_i);
    end
  end

  assign shadow_o = shadow_q;

  // ACTIVE TABLES
  part_entry_t [PARTS-1:0] active_q;
  logic [TBL_VER_W-1:0]    version_q;

  part_entry_t [PARTS-1:0] active_out_n_q;  // inverted copy for the slices

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= {PARTS{PART_ENTRY_RESET}};
      version_q <= '0;
    end else if (commit_i) begin
      active_q  <= shadow_q;
      version_q <= version_q + 1'b1;
    end
  end

  // The slices get a copy of the active table apart from the one that the
  // epoch generators load. It is held inverted because synthesis merges
  // identical flops, which would put the internal loads back on the output.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_out_n_q <= ~{PARTS{PART_ENTRY_RESET}};
    end else if (commit_i) begin
      active_out_n_q <= ~shadow_q;
    end
  end

  // EPOCH GENERATORS
  logic [PARTS-1:0][EPOCH_W-1:0] epoch;
  logic [PARTS-1:0]              armed;

  if (HAS_DECAY) begin : g_epochs
    slc_part_epochs #(
      .NUM_SLICES(NUM_SLICES)
    ) u_epochs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .commit_i     (commit_i),
      .shadow_i     (shadow_q),
      .active_i     (active_q),
      .pass_start_i (pass_start_i),
      .epoch_o      (epoch),
      .armed_o      (armed)
    );
  end else begin : g_no_epochs
    assign epoch = '0;
    assign armed = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^pass_start_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign tables_o.entry   = ~active_out_n_q;
  assign tables_o.epoch   = epoch;
  assign tables_o.armed   = armed;
  assign tables_o.version = version_q;

  // COUNTERS
  slc_part_counters #(
    .NUM_SLICES(NUM_SLICES)
  ) u_counters (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .occ_evt_i   (occ_evt_i),
    .occupancy_o (occupancy_o),
    .rd_hits_o   (rd_hits_o),
    .rd_misses_o (rd_misses_o),
    .inexact_o   (inexact_o)
  );

  // ASSERTIONS
  for (genvar part = 0; part < PARTS; part++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(ShadowEpochInRange,
                shadow_q[part].epoch_log2 >= EPOCH_LOG2_W'(EPOCH_LOG2_MIN) &&
                shadow_q[part].epoch_log2 <= EPOCH_LOG2_W'(EPOCH_LOG2_MAX))
    `SLC_ASSERT(NoDecayWithoutStamps, HAS_DECAY || !active_q[part].decay)
    `SLC_ASSERT(ActiveCopyEqual, ~active_out_n_q[part] == active_q[part])
    // verilog_format: on
  end

endmodule
