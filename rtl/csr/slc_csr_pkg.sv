// Register offsets and fields of the APB register block.
package slc_csr_pkg;

  import slc_pkg::*;

  // The testbench uses the same constants, and the RTL only some of them.
  /* verilator lint_off UNUSEDPARAM */

  // OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_CMD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_SEL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_BASE_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_BASE_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_SIZE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_SIZE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_INFO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_ADDR_LO = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_ADDR_HI = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_SYNDROME = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_LOST = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h0C0;  // + 4 x kind
  localparam logic [APB_ADDR_W-1:0] REG_PART_CFG = 12'h100;  // + 4 x partition
  localparam logic [APB_ADDR_W-1:0] REG_OCCUPANCY = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_RD_HITS = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_RD_MISSES = 12'h280;
  localparam int unsigned PART_ARRAY_BYTES = 4 * PARTS;

  // ID
  localparam logic [23:0] ID_CODE = 24'h534C43;  // "SLC"
  localparam logic [7:0] ID_REVISION = 8'h01;

  // CONFIG FIELDS
  localparam int unsigned CONFIG_VARIANT = 0;
  localparam int unsigned CONFIG_DECAY = 1;
  localparam int unsigned CONFIG_SLICES = 4;
  localparam int unsigned CONFIG_PORTS = 8;
  localparam int unsigned CONFIG_MEM_PORTS = 12;
  localparam int unsigned CONFIG_PARTS = 16;
  localparam int unsigned CONFIG_WAYS = 24;

  // STATUS FIELDS
  localparam int unsigned STATUS_COMMIT_DONE = 0;
  localparam int unsigned STATUS_INIT_DONE = 1;
  localparam int unsigned STATUS_INEXACT = 2;
  localparam int unsigned STATUS_FLUSH_BUSY = 3;

  // FLUSH FIELDS
  localparam int unsigned FLUSH_CMD_OP = 0;
  localparam int unsigned FLUSH_CMD_SEL = 4;
  localparam int unsigned FLUSH_SEL_WAYS = 0;
  localparam int unsigned FLUSH_SEL_PART = 16;
  localparam int unsigned FLUSH_STATUS_BUSY = 0;
  localparam int unsigned FLUSH_STATUS_DONE = 1;
  localparam int unsigned FLUSH_STATUS_REFUSED = 2;
  localparam int unsigned ADDR_LO_SHIFT = 6;  // byte address bits 31:6 in bits 31:6
  localparam int unsigned ADDR_LO_BITS = 26;
  localparam int unsigned BASE_HI_BITS = 8;  // byte address bits 39:32
  localparam int unsigned SIZE_HI_BITS = 9;  // size bits 40:32

  // WALKER FIELDS
  localparam int unsigned WALK_CFG_SCRUB_EN = 0;
  localparam int unsigned WALK_CFG_SCRUB_SHIFT = 8;
  localparam int unsigned SCRUB_SHIFT_MAX = 10;

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_TAG_CE = 0;
  localparam int unsigned IRQ_TAG_UE = 1;
  localparam int unsigned IRQ_DATA_CE = 2;
  localparam int unsigned IRQ_DATA_UE = 3;
  localparam int unsigned IRQ_FILL_ERR = 4;
  localparam int unsigned IRQ_WB_ERR = 5;
  localparam int unsigned IRQ_FLUSH_DONE = 6;
  localparam int unsigned IRQ_WALK_LATE = 7;
  localparam int unsigned IRQ_CAUSES = 8;
  localparam logic [IRQ_CAUSES-1:0] IRQ_ENABLE_RESET = 8'h22;

  // ERROR LOG FIELDS
  localparam int unsigned ERR_INFO_VALID = 0;
  localparam int unsigned ERR_INFO_OVERFLOW = 1;
  localparam int unsigned ERR_INFO_KIND = 4;
  localparam int unsigned ERR_INFO_FATAL = 7;
  localparam int unsigned ERR_INFO_SLICE = 8;
  localparam int unsigned ERR_INFO_WAY = 12;
  localparam int unsigned ERR_INFO_SET = 16;

  // Error counters, in register order
  localparam int unsigned ERR_COUNTERS = 6;
  localparam int unsigned ERR_COUNT_TAG_CE = 0;
  localparam int unsigned ERR_COUNT_TAG_UE = 1;
  localparam int unsigned ERR_COUNT_DATA_CE = 2;
  localparam int unsigned ERR_COUNT_DATA_UE = 3;
  localparam int unsigned ERR_COUNT_FILL = 4;
  localparam int unsigned ERR_COUNT_WB = 5;

  // PART_CFG FIELDS
  localparam int unsigned PART_CFG_WAYS = 0;
  localparam int unsigned PART_CFG_DECAY = 16;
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

  // Kind counted by each error counter, which is also the order of the first interrupt causes
  localparam err_kind_e COUNTED_KIND[ERR_COUNTERS] = '{
    ERR_TAG_CE,
    ERR_TAG_UE,
    ERR_DATA_CE,
    ERR_DATA_UE,
    ERR_FILL,
    ERR_WB_RESP
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
