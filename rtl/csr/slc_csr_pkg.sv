// Register offsets and fields of the APB register block.
package slc_csr_pkg;

  import slc_pkg::*;

  // The testbench uses the same constants, and the RTL only some of them.
  /* verilator lint_off UNUSEDPARAM */

  // OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PART_CFG      = 12'h100;  // + 4 x partition
  localparam logic [APB_ADDR_W-1:0] REG_OCCUPANCY     = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_RD_HITS       = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_RD_MISSES     = 12'h280;
  localparam int unsigned           PART_ARRAY_BYTES  = 4 * PARTS;

  // ID
  localparam logic [23:0] ID_CODE     = 24'h534C43;  // "SLC"
  localparam logic [7:0]  ID_REVISION = 8'h01;

  // CONFIG FIELDS
  localparam int unsigned CONFIG_VARIANT   = 0;
  localparam int unsigned CONFIG_DECAY     = 1;
  localparam int unsigned CONFIG_SLICES    = 4;
  localparam int unsigned CONFIG_PORTS     = 8;
  localparam int unsigned CONFIG_MEM_PORTS = 12;
  localparam int unsigned CONFIG_PARTS     = 16;
  localparam int unsigned CONFIG_WAYS      = 24;

  // STATUS FIELDS
  localparam int unsigned STATUS_COMMIT_DONE = 0;
  localparam int unsigned STATUS_INIT_DONE   = 1;
  localparam int unsigned STATUS_INEXACT     = 2;
  localparam int unsigned STATUS_FLUSH_BUSY  = 3;

  // PART_CFG FIELDS
  localparam int unsigned PART_CFG_WAYS       = 0;
  localparam int unsigned PART_CFG_DECAY      = 16;
  localparam int unsigned PART_CFG_EPOCH_LOG2 = 24;

  function automatic logic [APB_DATA_W-1:0] config_word(variant_e variant);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[CONFIG_VARIANT] = (variant == VARIANT_SLC2);
    word[CONFIG_DECAY] = decay_present(variant);
    word[CONFIG_SLICES+:4] = 4'(num_slices(variant));
    word[CONFIG_PORTS+:4] = 4'(num_ports(variant));
    word[CONFIG_MEM_PORTS+:4] = 4'(num_mem_ports(variant));
    word[CONFIG_PARTS+:8] = 8'(PARTS);
    word[CONFIG_WAYS+:8] = 8'(WAYS);
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] part_cfg_word(part_entry_t entry);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[PART_CFG_WAYS+:WAYS] = entry.ways;
    word[PART_CFG_DECAY] = entry.decay;
    word[PART_CFG_EPOCH_LOG2+:EPOCH_LOG2_W] = entry.epoch_log2;
    return word;
  endfunction

  function automatic part_entry_t part_cfg_entry(logic [APB_DATA_W-1:0] word);
    part_entry_t entry;
    entry.ways = word[PART_CFG_WAYS+:WAYS];
    entry.decay = word[PART_CFG_DECAY];
    entry.epoch_log2 = word[PART_CFG_EPOCH_LOG2+:EPOCH_LOG2_W];
    return entry;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
