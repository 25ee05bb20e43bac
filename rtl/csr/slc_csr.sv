// APB4 register block: identification, partition tables, status and counters.
module slc_csr
  import slc_pkg::*;
  import slc_csr_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_SLC8,
  localparam int unsigned NumSlices = num_slices(VARIANT)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // APB4 SLAVE
  input  logic                            psel_i,
  input  logic                            penable_i,
  input  logic                            pwrite_i,
  input  logic [APB_ADDR_W-1:0]           paddr_i,
  input  logic [APB_DATA_W-1:0]           pwdata_i,
  input  logic [APB_DATA_W/8-1:0]         pstrb_i,
  input  logic [2:0]                      pprot_i,
  output logic [APB_DATA_W-1:0]           prdata_o,
  output logic                            pready_o,
  output logic                            pslverr_o,

  // PARTITION TABLES
  output logic                            shadow_we_o,
  output logic [PART_W-1:0]               shadow_index_o,
  output part_entry_t                     shadow_o,
  input  part_entry_t [PARTS-1:0]         shadow_i,
  output logic                            commit_o,
  input  logic [TBL_VER_W-1:0]            version_i,

  // COUNTERS AND STATUS
  input  logic [PARTS-1:0][OCC_W-1:0]     occupancy_i,
  input  logic [PARTS-1:0][COUNT_W-1:0]   rd_hits_i,
  input  logic [PARTS-1:0][COUNT_W-1:0]   rd_misses_i,
  input  logic                            inexact_i,
  input  logic                            init_done_i,

  // MAINTENANCE AND ERRORS
  output flush_cmd_t                      flush_o,
  input  logic                            flush_busy_i,
  input  err_evt_t [NumSlices-1:0]        err_evt_i,
  output logic                            irq_o
);

  `include "slc_assert.svh"

  localparam int unsigned StrbW = APB_DATA_W / 8;

  // DECODE
  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_STATUS,
    SEL_COMMIT,
    SEL_VERSION,
    SEL_PART_CFG,
    SEL_OCCUPANCY,
    SEL_RD_HITS,
    SEL_RD_MISSES
  } reg_sel_e;

  function automatic reg_sel_e decode(logic [APB_ADDR_W-1:0] word_addr);
    logic [APB_ADDR_W-1:0] array_base;
    array_base = word_addr & ~APB_ADDR_W'(PART_ARRAY_BYTES - 1);
    unique case (word_addr)
      REG_ID:      return SEL_ID;
      REG_CONFIG:  return SEL_CONFIG;
      REG_STATUS:  return SEL_STATUS;
      REG_COMMIT:  return SEL_COMMIT;
      REG_VERSION: return SEL_VERSION;
      default: begin
        unique case (array_base)
          REG_PART_CFG:  return SEL_PART_CFG;
          REG_OCCUPANCY: return SEL_OCCUPANCY;
          REG_RD_HITS:   return SEL_RD_HITS;
          REG_RD_MISSES: return SEL_RD_MISSES;
          default:       return SEL_NONE;
        endcase
      end
    endcase
  endfunction

  reg_sel_e          reg_sel;
  logic [PART_W-1:0] part_index;
  logic              setup;
  logic              access;
  logic              write_access;

  assign reg_sel      = decode({paddr_i[APB_ADDR_W-1:2], 2'b00});
  assign part_index   = paddr_i[2+:PART_W];
  assign setup        = psel_i && !penable_i;
  assign access       = psel_i && penable_i;
  assign write_access = access && pwrite_i;

  // STATUS
  logic commit_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q <= 1'b1;
    end else if (commit_o) begin
      commit_done_q <= 1'b1;
    end else if (shadow_we_o) begin
      commit_done_q <= 1'b0;
    end
  end

  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_COMMIT_DONE] = commit_done_q;
    status_word[STATUS_INIT_DONE]   = init_done_i;
    status_word[STATUS_INEXACT]     = inexact_i;
    status_word[STATUS_FLUSH_BUSY]  = flush_busy_i;
  end

  // WRITES
  // Writes act in the access phase, so a commit reaches the active tables at
  // the clock edge that completes its APB transfer.
  logic [APB_DATA_W-1:0] part_cfg_old;
  logic [APB_DATA_W-1:0] part_cfg_new;

  assign part_cfg_old = part_cfg_word(shadow_i[part_index]);

  always_comb begin
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      part_cfg_new[lane*8+:8] = pstrb_i[lane] ? pwdata_i[lane*8+:8] : part_cfg_old[lane*8+:8];
    end
  end

  assign shadow_we_o    = write_access && (reg_sel == SEL_PART_CFG) && (pstrb_i != '0);
  assign shadow_index_o = part_index;
  assign shadow_o       = part_cfg_entry(part_cfg_new);
  assign commit_o       = write_access && (reg_sel == SEL_COMMIT) && pstrb_i[0] && pwdata_i[0];

  // READS
  logic [APB_DATA_W-1:0] read_word;

  always_comb begin
    unique case (reg_sel)
      SEL_ID:        read_word = {ID_CODE, ID_REVISION};
      SEL_CONFIG:    read_word = config_word(VARIANT);
      SEL_STATUS:    read_word = status_word;
      SEL_VERSION:   read_word = APB_DATA_W'(version_i);
      SEL_PART_CFG:  read_word = part_cfg_old;
      SEL_OCCUPANCY: read_word = APB_DATA_W'(occupancy_i[part_index]);
      SEL_RD_HITS:   read_word = APB_DATA_W'(rd_hits_i[part_index]);
      SEL_RD_MISSES: read_word = APB_DATA_W'(rd_misses_i[part_index]);
      default:       read_word = '0;
    endcase
  end

  // RESPONSE
  // The read word and the error are taken in the setup phase, so PRDATA and
  // PSLVERR come from flops and the slave still needs no wait state.
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
      error_q  <= 1'b0;
    end else if (setup) begin
      prdata_q <= read_word;
      error_q  <= (reg_sel == SEL_NONE);
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = 1'b1;
  assign pslverr_o = access && error_q;

  // NOT YET BUILT
  // The flush engine and the error log come later: flush stays idle and the
  // interrupt low until then.
  assign flush_o = '0;
  assign irq_o   = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{pprot_i, paddr_i[1:0], err_evt_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `SLC_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `SLC_ASSERT(ApbSetupThenAccess, setup |=> access)
  `SLC_ASSERT(ApbStableInAccess,
              access |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) &&
              $stable(pstrb_i))
  `SLC_ASSERT(CommitNotWithShadowWrite, !(commit_o && shadow_we_o))

endmodule
