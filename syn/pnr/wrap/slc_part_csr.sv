// Partition tables and registers laid out as one block.
module slc_part_csr
  import slc_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 8
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // APB4
  input  logic                                 psel_i,
  input  logic                                 penable_i,
  input  logic                                 pwrite_i,
  input  logic [APB_ADDR_W-1:0]                paddr_i,
  input  logic [APB_DATA_W-1:0]                pwdata_i,
  input  logic [APB_DATA_W/8-1:0]              pstrb_i,
  input  logic [2:0]                           pprot_i,
  output logic [APB_DATA_W-1:0]                prdata_o,
  output logic                                 pready_o,
  output logic                                 pslverr_o,
  output logic                                 irq_o,

  // SLICES
  output part_tables_t                         tables_o,
  input  logic         [NUM_SLICES-1:0]        pass_start_i,
  input  occ_evt_t     [NUM_SLICES-1:0]        occ_evt_i,
  input  logic                                 init_done_i,
  output flush_cmd_t                           flush_o,
  input  logic         [NUM_SLICES-1:0]        flush_done_i,
  output walk_cfg_t                            walk_cfg_o,
  input  logic         [NUM_SLICES-1:0]        walk_late_i,
  input  err_evt_t     [NUM_SLICES-1:0]        err_evt_i,
  input  logic         [NUM_SLICES-1:0][ERR_LOST_W-1:0] err_lost_i
);

  localparam variant_e Variant = (NUM_SLICES == 2) ? VARIANT_SLC2 : VARIANT_SLC8;
  localparam bit HasDecay = decay_present(Variant);

  logic                                  shadow_we;
  logic         [PART_W-1:0]             shadow_index;
  part_entry_t                           shadow_wdata;
  part_entry_t  [PARTS-1:0]              shadow;
  logic                                  commit;
  logic         [PARTS-1:0][OCC_W-1:0]   occupancy;
  logic         [PARTS-1:0][COUNT_W-1:0] rd_hits;
  logic         [PARTS-1:0][COUNT_W-1:0] rd_misses;
  logic                                  inexact;

  // PARTITION TABLES
  slc_part #(
    .NUM_SLICES (NUM_SLICES),
    .HAS_DECAY  (HasDecay)
  ) u_part (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .shadow_we_i    (shadow_we),
    .shadow_index_i (shadow_index),
    .shadow_i       (shadow_wdata),
    .shadow_o       (shadow),
    .commit_i       (commit),
    .tables_o       (tables_o),
    .pass_start_i   (pass_start_i),
    .occ_evt_i      (occ_evt_i),
    .occupancy_o    (occupancy),
    .rd_hits_o      (rd_hits),
    .rd_misses_o    (rd_misses),
    .inexact_o      (inexact)
  );

  // REGISTERS
  slc_csr #(
    .VARIANT(Variant)
  ) u_csr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .shadow_we_o    (shadow_we),
    .shadow_index_o (shadow_index),
    .shadow_o       (shadow_wdata),
    .shadow_i       (shadow),
    .commit_o       (commit),
    .version_i      (tables_o.version),
    .occupancy_i    (occupancy),
    .rd_hits_i      (rd_hits),
    .rd_misses_i    (rd_misses),
    .inexact_i      (inexact),
    .init_done_i    (init_done_i),
    .flush_o        (flush_o),
    .flush_done_i   (flush_done_i),
    .walk_cfg_o     (walk_cfg_o),
    .walk_late_i    (walk_late_i),
    .err_evt_i      (err_evt_i),
    .err_lost_i     (err_lost_i),
    .irq_o          (irq_o)
  );

endmodule
