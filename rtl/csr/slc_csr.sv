// APB4 register block: identification, partition tables, flush, walker, interrupts, errors and counters.
module slc_csr
  import slc_pkg::*;
  import slc_csr_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_SLC8,
  localparam int unsigned NumSlices = num_slices(VARIANT)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,  // first stage of the registers' reset tree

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
  input  logic [NumSlices-1:0]            flush_done_i,  // toggle of each slice's last flush
  output walk_cfg_t                       walk_cfg_o,
  input  logic [NumSlices-1:0]            walk_late_i,
  input  err_evt_t [NumSlices-1:0]        err_evt_i,
  input  logic [NumSlices-1:0][ERR_LOST_W-1:0] err_lost_i,
  output logic                            irq_o
);

  `include "slc_assert.svh"

  localparam int unsigned StrbW = APB_DATA_W / 8;
  localparam int unsigned SizeW = ADDR_LO_BITS + SIZE_HI_BITS;  // range size in lines

  // RESET
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // DECODE
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_STATUS,
    SEL_COMMIT,
    SEL_VERSION,
    SEL_FLUSH_CMD,
    SEL_FLUSH_SEL,
    SEL_FLUSH_BASE_LO,
    SEL_FLUSH_BASE_HI,
    SEL_FLUSH_SIZE_LO,
    SEL_FLUSH_SIZE_HI,
    SEL_FLUSH_STATUS,
    SEL_WALK_CFG,
    SEL_WALK_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ERR_INFO,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_ERR_SYNDROME,
    SEL_ERR_LOST,
    SEL_ERR_COUNT,
    SEL_PART_CFG,
    SEL_OCCUPANCY,
    SEL_RD_HITS,
    SEL_RD_MISSES
  } reg_sel_e;

  function automatic reg_sel_e decode(logic [APB_ADDR_W-1:0] word_addr);
    logic [APB_ADDR_W-1:0] array_base;
    array_base = word_addr & ~APB_ADDR_W'(PART_ARRAY_BYTES - 1);
    unique case (word_addr)
      REG_ID:               return SEL_ID;
      REG_CONFIG:           return SEL_CONFIG;
      REG_STATUS:           return SEL_STATUS;
      REG_COMMIT:           return SEL_COMMIT;
      REG_VERSION:          return SEL_VERSION;
      REG_FLUSH_CMD:        return SEL_FLUSH_CMD;
      REG_FLUSH_SEL:        return SEL_FLUSH_SEL;
      REG_FLUSH_BASE_LO:    return SEL_FLUSH_BASE_LO;
      REG_FLUSH_BASE_HI:    return SEL_FLUSH_BASE_HI;
      REG_FLUSH_SIZE_LO:    return SEL_FLUSH_SIZE_LO;
      REG_FLUSH_SIZE_HI:    return SEL_FLUSH_SIZE_HI;
      REG_FLUSH_STATUS:     return SEL_FLUSH_STATUS;
      REG_WALK_CFG:         return SEL_WALK_CFG;
      REG_WALK_STATUS:      return SEL_WALK_STATUS;
      REG_IRQ_STATUS:       return SEL_IRQ_STATUS;
      REG_IRQ_ENABLE:       return SEL_IRQ_ENABLE;
      REG_ERR_LOG_INFO:     return SEL_ERR_INFO;
      REG_ERR_LOG_ADDR_LO:  return SEL_ERR_ADDR_LO;
      REG_ERR_LOG_ADDR_HI:  return SEL_ERR_ADDR_HI;
      REG_ERR_LOG_SYNDROME: return SEL_ERR_SYNDROME;
      REG_ERR_LOG_LOST:     return SEL_ERR_LOST;
      default: begin
        if (word_addr >= REG_ERR_COUNT &&
            word_addr < REG_ERR_COUNT + APB_ADDR_W'(4 * ERR_COUNTERS)) begin
          return SEL_ERR_COUNT;
        end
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

  // Bytes of a register after a write with the given strobes
  function automatic logic [APB_DATA_W-1:0] merge(
    logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] wdata, logic [StrbW-1:0] strb);
    logic [APB_DATA_W-1:0] word;
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      word[lane*8+:8] = strb[lane] ? wdata[lane*8+:8] : old[lane*8+:8];
    end
    return word;
  endfunction

  // PREADY is held low until the cycle after the block leaves reset. From
  // then on every transfer completes in the cycle after its setup phase.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  reg_sel_e              reg_sel;
  logic [PART_W-1:0]     part_index;
  logic [2:0]            counter_index;
  logic                  setup;
  logic                  access;
  logic                  complete;
  logic                  waiting;
  logic                  write_access;
  logic [APB_DATA_W-1:0] clear_bits;  // W1C mask of the written bytes

  assign reg_sel       = decode({paddr_i[APB_ADDR_W-1:2], 2'b00});
  assign part_index    = paddr_i[2+:PART_W];
  assign counter_index = paddr_i[4:2];
  assign setup         = psel_i && !penable_i;
  assign access        = psel_i && penable_i;
  assign complete      = access && ready_q;
  assign waiting       = psel_i && !complete;
  assign write_access  = complete && pwrite_i;
  assign clear_bits    = merge('0, pwdata_i, pstrb_i);

  function automatic logic written(reg_sel_e selected, reg_sel_e target, logic write);
    return write && (selected == target);
  endfunction

  // PARTITION TABLES
  // Writes act in the access phase, so a commit reaches the active tables at
  // the clock edge that completes its APB transfer.
  logic [APB_DATA_W-1:0] part_cfg_old;
  logic [APB_DATA_W-1:0] part_cfg_new;
  logic                  commit_done_q;

  assign part_cfg_old = part_cfg_word(shadow_i[part_index]);
  assign part_cfg_new = merge(part_cfg_old, pwdata_i, pstrb_i);

  assign shadow_we_o    = written(reg_sel, SEL_PART_CFG, write_access) && (pstrb_i != '0);
  assign shadow_index_o = part_index;
  assign shadow_o       = part_cfg_entry(part_cfg_new);
  assign commit_o       = written(reg_sel, SEL_COMMIT, write_access) && pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      commit_done_q <= 1'b1;
    end else if (commit_o) begin
      commit_done_q <= 1'b1;
    end else if (shadow_we_o) begin
      commit_done_q <= 1'b0;
    end
  end

  // FLUSH SELECTOR
  logic [PART_W-1:0]  flush_part_q;
  logic [WAYS-1:0]    flush_ways_q;
  line_addr_t         flush_base_q;
  logic [SizeW-1:0]   flush_size_q;
  logic [APB_DATA_W-1:0] flush_sel_word;
  logic [APB_DATA_W-1:0] base_lo_word;
  logic [APB_DATA_W-1:0] base_hi_word;
  logic [APB_DATA_W-1:0] size_lo_word;
  logic [APB_DATA_W-1:0] size_hi_word;
  logic [APB_DATA_W-1:0] flush_sel_new;
  logic [APB_DATA_W-1:0] base_lo_new;
  logic [APB_DATA_W-1:0] base_hi_new;
  logic [APB_DATA_W-1:0] size_lo_new;
  logic [APB_DATA_W-1:0] size_hi_new;

  always_comb begin
    flush_sel_word = '0;
    flush_sel_word[FLUSH_SEL_WAYS+:WAYS]   = flush_ways_q;
    flush_sel_word[FLUSH_SEL_PART+:PART_W] = flush_part_q;
    base_lo_word = {flush_base_q[ADDR_LO_BITS-1:0], ADDR_LO_SHIFT'(0)};
    base_hi_word = APB_DATA_W'(flush_base_q[LA_W-1:ADDR_LO_BITS]);
    size_lo_word = {flush_size_q[ADDR_LO_BITS-1:0], ADDR_LO_SHIFT'(0)};
    size_hi_word = APB_DATA_W'(flush_size_q[SizeW-1:ADDR_LO_BITS]);
  end

  assign flush_sel_new = merge(flush_sel_word, pwdata_i, pstrb_i);
  assign base_lo_new   = merge(base_lo_word, pwdata_i, pstrb_i);
  assign base_hi_new   = merge(base_hi_word, pwdata_i, pstrb_i);
  assign size_lo_new   = merge(size_lo_word, pwdata_i, pstrb_i);
  assign size_hi_new   = merge(size_hi_word, pwdata_i, pstrb_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flush_part_q <= '0;
      flush_ways_q <= '0;
      flush_base_q <= '0;
      flush_size_q <= '0;
    end else begin
      if (written(reg_sel, SEL_FLUSH_SEL, write_access)) begin
        flush_part_q <= flush_sel_new[FLUSH_SEL_PART+:PART_W];
        flush_ways_q <= flush_sel_new[FLUSH_SEL_WAYS+:WAYS];
      end
      if (written(reg_sel, SEL_FLUSH_BASE_LO, write_access)) begin
        flush_base_q[ADDR_LO_BITS-1:0] <= base_lo_new[APB_DATA_W-1:ADDR_LO_SHIFT];
      end
      if (written(reg_sel, SEL_FLUSH_BASE_HI, write_access)) begin
        flush_base_q[LA_W-1:ADDR_LO_BITS] <= base_hi_new[BASE_HI_BITS-1:0];
      end
      if (written(reg_sel, SEL_FLUSH_SIZE_LO, write_access)) begin
        flush_size_q[ADDR_LO_BITS-1:0] <= size_lo_new[APB_DATA_W-1:ADDR_LO_SHIFT];
      end
      if (written(reg_sel, SEL_FLUSH_SIZE_HI, write_access)) begin
        flush_size_q[SizeW-1:ADDR_LO_BITS] <= size_hi_new[SIZE_HI_BITS-1:0];
      end
    end
  end

  // FLUSH COMMAND
  // BUSY is set when a command is accepted, and each command flips the toggle it carries to
  // the slices. A slice returns the toggle of the last command it finished, so BUSY clears once
  // every slice has returned the toggle of the running command, and a done left from an
  // earlier command cannot end it.
  flush_cmd_t flush_d, flush_q;
  logic                 busy_q;
  logic                 toggle_q;
  logic [NumSlices-1:0] slices_done_q;
  logic                 command;
  logic                 refuse;
  logic                 accept;
  logic                 flush_done;
  flush_op_e            command_op;
  flush_sel_e           command_sel;

  assign command     = written(reg_sel, SEL_FLUSH_CMD, write_access) && pstrb_i[0];
  assign command_op  = flush_op_e'(pwdata_i[FLUSH_CMD_OP+:2]);
  assign command_sel = flush_sel_e'(pwdata_i[FLUSH_CMD_SEL+:2]);
  assign refuse      = command && (busy_q || (command_op == FLUSH_NONE) || (command_sel == SEL_RSVD));
  assign accept      = command && !refuse;
  assign flush_done  = busy_q && (slices_done_q == {NumSlices{toggle_q}});

  // A size beyond the address space is cut to the whole space, which keeps the range end
  // inside the width of a line count. A range over the whole space is sent as a range.
  line_count_t range_lines;

  assign range_lines = flush_size_q[LA_W] ? {1'b1, LA_W'(0)} : flush_size_q;

  always_comb begin
    flush_d = flush_q;
    flush_d.start = accept;
    if (accept) begin
      flush_d.toggle = !toggle_q;
      flush_d.op     = command_op;
      flush_d.sel    = command_sel;
      flush_d.part   = flush_part_q;
      flush_d.base   = flush_base_q;
      flush_d.lines  = range_lines;
      flush_d.ways   = flush_ways_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      toggle_q      <= 1'b0;
      flush_q       <= '0;
      slices_done_q <= '0;
    end else begin
      flush_q       <= flush_d;
      slices_done_q <= flush_done_i;
      if (accept) begin
        busy_q   <= 1'b1;
        toggle_q <= !toggle_q;
      end else if (flush_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign flush_o = flush_q;

  // FLUSH STATUS
  logic flush_done_q;
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
      refused_q    <= 1'b0;
    end else begin
      if (flush_done) begin
        flush_done_q <= 1'b1;
      end else if (written(
          reg_sel, SEL_FLUSH_STATUS, write_access
        ) && clear_bits[FLUSH_STATUS_DONE]) begin
        flush_done_q <= 1'b0;
      end
      if (refuse) begin
        refused_q <= 1'b1;
      end else if (written(
          reg_sel, SEL_FLUSH_STATUS, write_access
        ) && clear_bits[FLUSH_STATUS_REFUSED]) begin
        refused_q <= 1'b0;
      end
    end
  end

  // WALKER
  walk_cfg_t             walk_cfg_q;
  logic [NumSlices-1:0]  walk_late_q;
  logic [NumSlices-1:0]  late_q;
  logic [APB_DATA_W-1:0] walk_cfg_word;
  logic [APB_DATA_W-1:0] walk_cfg_new;
  logic [3:0]            scrub_shift_new;

  always_comb begin
    walk_cfg_word = '0;
    walk_cfg_word[WALK_CFG_SCRUB_EN]      = walk_cfg_q.scrub_en;
    walk_cfg_word[WALK_CFG_SCRUB_SHIFT+:4] = walk_cfg_q.scrub_shift;
  end

  assign walk_cfg_new    = merge(walk_cfg_word, pwdata_i, pstrb_i);
  assign scrub_shift_new = walk_cfg_new[WALK_CFG_SCRUB_SHIFT+:4] > 4'(SCRUB_SHIFT_MAX) ?
                           4'(SCRUB_SHIFT_MAX) : walk_cfg_new[WALK_CFG_SCRUB_SHIFT+:4];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walk_cfg_q  <= '0;
      walk_late_q <= '0;
      late_q      <= '0;
    end else begin
      if (written(reg_sel, SEL_WALK_CFG, write_access)) begin
        walk_cfg_q.scrub_en    <= walk_cfg_new[WALK_CFG_SCRUB_EN];
        walk_cfg_q.scrub_shift <= scrub_shift_new;
      end
      walk_late_q <= walk_late_i;
      if (written(reg_sel, SEL_WALK_STATUS, write_access)) begin
        late_q <= (late_q & ~clear_bits[NumSlices-1:0]) | walk_late_q;
      end else begin
        late_q <= late_q | walk_late_q;
      end
    end
  end

  assign walk_cfg_o = walk_cfg_q;

  // ERROR LOG AND COUNTERS
  logic                                 log_clear;
  logic                                 log_valid;
  logic                                 log_overflow;
  err_evt_t                             log_entry;
  logic [SLICE_W-1:0]                   log_slice;
  logic [COUNT_W-1:0]                   lost;
  logic [ERR_COUNTERS-1:0][COUNT_W-1:0] err_count;
  logic [ERR_COUNTERS-1:0]              err_cause;

  assign log_clear = written(reg_sel, SEL_ERR_INFO, write_access) && clear_bits[ERR_INFO_VALID];

  slc_csr_errors #(
    .NUM_SLICES(NumSlices)
  ) u_errors (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .err_evt_i      (err_evt_i),
    .err_lost_i     (err_lost_i),
    .clear_i        (log_clear),
    .log_valid_o    (log_valid),
    .log_overflow_o (log_overflow),
    .log_o          (log_entry),
    .log_slice_o    (log_slice),
    .lost_o         (lost),
    .count_o        (err_count),
    .cause_o        (err_cause)
  );

  // INTERRUPTS
  // A cause that arrives in the cycle of its W1C write stays set. The line is registered from
  // the next status and enable, so it follows a write from the next cycle.
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_status_d;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic [IRQ_CAUSES-1:0] irq_enable_d;
  logic [IRQ_CAUSES-1:0] irq_cause;
  logic [APB_DATA_W-1:0] irq_enable_new;
  logic                  irq_q;

  always_comb begin
    irq_cause = '0;
    irq_cause[ERR_COUNTERS-1:0] = err_cause;
    irq_cause[IRQ_FLUSH_DONE]   = flush_done;
    irq_cause[IRQ_WALK_LATE]    = |walk_late_q;
  end

  assign irq_enable_new = merge(APB_DATA_W'(irq_enable_q), pwdata_i, pstrb_i);

  always_comb begin
    if (written(reg_sel, SEL_IRQ_STATUS, write_access)) begin
      irq_status_d = (irq_status_q & ~clear_bits[IRQ_CAUSES-1:0]) | irq_cause;
    end else begin
      irq_status_d = irq_status_q | irq_cause;
    end
    if (written(reg_sel, SEL_IRQ_ENABLE, write_access)) begin
      irq_enable_d = irq_enable_new[IRQ_CAUSES-1:0];
    end else begin
      irq_enable_d = irq_enable_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= IRQ_ENABLE_RESET;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // READ WORDS
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] flush_status_word;
  logic [APB_DATA_W-1:0] err_info_word;
  logic                  fatal;
  logic                  memory_error;

  assign fatal        = (log_entry.kind == ERR_TAG_UE) || (log_entry.kind == ERR_WB_RESP);
  assign memory_error = (log_entry.kind == ERR_WB_RESP) || (log_entry.kind == ERR_FILL);

  always_comb begin
    status_word = '0;
    status_word[STATUS_COMMIT_DONE] = commit_done_q;
    status_word[STATUS_INIT_DONE]   = init_done_i;
    status_word[STATUS_INEXACT]     = inexact_i;
    status_word[STATUS_FLUSH_BUSY]  = busy_q;

    flush_status_word = '0;
    flush_status_word[FLUSH_STATUS_BUSY]    = busy_q;
    flush_status_word[FLUSH_STATUS_DONE]    = flush_done_q;
    flush_status_word[FLUSH_STATUS_REFUSED] = refused_q;

    err_info_word = '0;
    err_info_word[ERR_INFO_VALID]         = log_valid;
    err_info_word[ERR_INFO_OVERFLOW]      = log_overflow;
    err_info_word[ERR_INFO_KIND+:3]       = log_entry.kind;
    err_info_word[ERR_INFO_FATAL]         = log_valid && fatal;
    err_info_word[ERR_INFO_SLICE+:SLICE_W] = log_slice;
    err_info_word[ERR_INFO_WAY+:WAY_W]    = log_entry.way;
    err_info_word[ERR_INFO_SET+:SET_W]    = log_entry.set;
  end

  logic [APB_DATA_W-1:0] read_word;

  always_comb begin
    unique case (reg_sel)
      SEL_ID:            read_word = {ID_CODE, ID_REVISION};
      SEL_CONFIG:        read_word = config_word(VARIANT);
      SEL_STATUS:        read_word = status_word;
      SEL_VERSION:       read_word = APB_DATA_W'(version_i);
      SEL_FLUSH_SEL:     read_word = flush_sel_word;
      SEL_FLUSH_BASE_LO: read_word = base_lo_word;
      SEL_FLUSH_BASE_HI: read_word = base_hi_word;
      SEL_FLUSH_SIZE_LO: read_word = size_lo_word;
      SEL_FLUSH_SIZE_HI: read_word = size_hi_word;
      SEL_FLUSH_STATUS:  read_word = flush_status_word;
      SEL_WALK_CFG:      read_word = walk_cfg_word;
      SEL_WALK_STATUS:   read_word = APB_DATA_W'(late_q);
      SEL_IRQ_STATUS:    read_word = APB_DATA_W'(irq_status_q);
      SEL_IRQ_ENABLE:    read_word = APB_DATA_W'(irq_enable_q);
      SEL_ERR_INFO:      read_word = err_info_word;
      SEL_ERR_ADDR_LO:   read_word = {log_entry.line[ADDR_LO_BITS-1:0], ADDR_LO_SHIFT'(0)};
      SEL_ERR_ADDR_HI:   read_word = APB_DATA_W'(log_entry.line[LA_W-1:ADDR_LO_BITS]);
      SEL_ERR_SYNDROME:  read_word = memory_error ? '0 : APB_DATA_W'(log_entry.syndrome);
      SEL_ERR_LOST:      read_word = lost;
      SEL_ERR_COUNT:     read_word = err_count[counter_index];
      SEL_PART_CFG:      read_word = part_cfg_old;
      SEL_OCCUPANCY:     read_word = APB_DATA_W'(occupancy_i[part_index]);
      SEL_RD_HITS:       read_word = APB_DATA_W'(rd_hits_i[part_index]);
      SEL_RD_MISSES:     read_word = APB_DATA_W'(rd_misses_i[part_index]);
      default:           read_word = '0;
    endcase
  end

  // RESPONSE
  // The read word and the error are taken in the setup phase and again in every wait state,
  // so PRDATA and PSLVERR come from flops and a transfer needs no wait state once the block
  // is out of reset. The error flop clears after the access phase, and PREADY masks it in wait
  // states, so PSLVERR is high only in the access phase of a failing transfer.
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  error_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
      error_q  <= 1'b0;
    end else if (waiting) begin
      prdata_q <= read_word;
      error_q  <= (reg_sel == SEL_NONE);
    end else begin
      error_q <= 1'b0;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = error_q && ready_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{pprot_i, paddr_i[1:0], clear_bits, log_entry.valid, flush_sel_new, base_lo_new, base_hi_new,
                    size_lo_new, size_hi_new, walk_cfg_new, irq_enable_new};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `SLC_ASSERT(ApbSetupThenAccess, setup |=> access)
  `SLC_ASSERT(ApbHeldInWait, access && !ready_q |=> access)
  // The check starts at the second clock edge, because until the first one
  // the flops may still hold their power-up values.
  `SLC_ASSERT_INIT(NoReadyInReset, 1'b1 ##1 !rst_n |-> !pready_o)
  `SLC_ASSERT(ApbStableInAccess,
              access |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) &&
              $stable(pstrb_i))
  `SLC_ASSERT(CommitNotWithShadowWrite, !(commit_o && shadow_we_o))
  `SLC_ASSERT(FlushStartSetsBusy, flush_q.start |-> busy_q && flush_q.toggle == toggle_q)
  `SLC_ASSERT(StaleDoneIgnored, flush_q.start |-> (slices_done_q ^ {NumSlices{toggle_q}}) == '1)
  `SLC_ASSERT(ScrubShiftInRange, walk_cfg_q.scrub_shift <= 4'(SCRUB_SHIFT_MAX))
  `SLC_ASSERT(RangeInSpace, flush_q.start && flush_q.sel == SEL_RANGE |->
                            flush_q.lines <= {1'b1, LA_W'(0)})
  // verilog_format: on

  if (SizeW != $bits(line_count_t)) begin : g_size_width_check
    $error(
      "FLUSH_SIZE holds %0d bits of line count, the line count has %0d", SizeW, $bits(line_count_t)
    );
  end

endmodule
