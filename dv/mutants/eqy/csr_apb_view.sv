// APB view of the register block: PRDATA is only looked at where a master samples it.
module csr_apb_view
  import slc_pkg::*;
  import slc_csr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            psel_i,
  input  logic                            penable_i,
  input  logic                            pwrite_i,
  input  logic [APB_ADDR_W-1:0]           paddr_i,
  input  logic [APB_DATA_W-1:0]           pwdata_i,
  input  logic [APB_DATA_W/8-1:0]         pstrb_i,
  input  logic [2:0]                      pprot_i,
  output logic [APB_DATA_W-1:0]           prdata_o,
  output logic                            pslverr_o,
  output logic                            shadow_we_o,
  output logic [PART_W-1:0]               shadow_index_o,
  output part_entry_t                     shadow_o,
  input  part_entry_t [PARTS-1:0]         shadow_i,
  output logic                            commit_o,
  input  logic [TBL_VER_W-1:0]            version_i,
  input  logic [PARTS-1:0][OCC_W-1:0]     occupancy_i,
  input  logic [PARTS-1:0][COUNT_W-1:0]   rd_hits_i,
  input  logic [PARTS-1:0][COUNT_W-1:0]   rd_misses_i,
  input  logic                            inexact_i,
  input  logic                            init_done_i,
  output flush_cmd_t                      flush_o,
  input  logic [num_slices(VARIANT_SLC8)-1:0] flush_done_i,
  input  err_evt_t [num_slices(VARIANT_SLC8)-1:0] err_evt_i,
  output walk_cfg_t                       walk_cfg_o,
  input  logic [num_slices(VARIANT_SLC8)-1:0] walk_late_i,
  input  logic [num_slices(VARIANT_SLC8)-1:0][ERR_LOST_W-1:0] err_lost_i,
  output logic                            irq_o
);

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  view_open_q;  // setup phase or wait state in the cycle before

  slc_csr #(
    .VARIANT(VARIANT_SLC8)
  ) u_csr (
    .prdata_o (prdata),
    .pready_o (pready),
    .*
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_open_q <= 1'b0;
    end else begin
      view_open_q <= psel_i && !(penable_i && pready);
    end
  end

  // An access phase with PREADY high that follows a setup phase or a wait state
  assign prdata_o = (psel_i && penable_i && pready && view_open_q) ? prdata : '0;

endmodule
