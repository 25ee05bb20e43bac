// Unit testbench of the register block and the partition tables.
module tb_csr;

  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam variant_e Variant = VARIANT_SLC2;
  localparam logic [31:0] ConfigReset = 32'h1010_1221;
`else
  localparam variant_e Variant = VARIANT_SLC8;
  localparam logic [31:0] ConfigReset = 32'h1010_2482;
`endif
  localparam int unsigned NumSlices = num_slices(Variant);
  localparam bit HasDecay = decay_present(Variant);
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned CounterLag = 4;  // events of cycle n are read from access cycle n + 4 on
  localparam int unsigned History = 64;

  // Register map as documented
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrCommit = 12'h00C;
  localparam logic [11:0] AddrVersion = 12'h010;
  localparam logic [11:0] AddrPartCfg = 12'h100;
  localparam logic [11:0] AddrOccupancy = 12'h200;
  localparam logic [11:0] AddrRdHits = 12'h240;
  localparam logic [11:0] AddrRdMisses = 12'h280;
  localparam logic [11:0] AddrFlushCmd = 12'h020;
  localparam logic [11:0] AddrFlushSel = 12'h024;
  localparam logic [11:0] AddrFlushBaseLo = 12'h028;
  localparam logic [11:0] AddrFlushBaseHi = 12'h02C;
  localparam logic [11:0] AddrFlushSizeLo = 12'h030;
  localparam logic [11:0] AddrFlushSizeHi = 12'h034;
  localparam logic [11:0] AddrFlushStatus = 12'h038;
  localparam logic [11:0] AddrWalkCfg = 12'h040;
  localparam logic [11:0] AddrWalkStatus = 12'h044;
  localparam logic [11:0] AddrIrqStatus = 12'h060;
  localparam logic [11:0] AddrIrqEnable = 12'h064;
  localparam logic [11:0] AddrErrInfo = 12'h080;
  localparam logic [11:0] AddrErrAddrLo = 12'h084;
  localparam logic [11:0] AddrErrAddrHi = 12'h088;
  localparam logic [11:0] AddrErrSyndrome = 12'h08C;
  localparam logic [11:0] AddrErrLost = 12'h090;
  localparam logic [11:0] AddrErrCount = 12'h0C0;
  localparam logic [31:0] IrqEnableReset = 32'h0000_0022;
  localparam logic [31:0] IdReset = 32'h534C_4301;
  localparam logic [31:0] PartCfgReset = 32'h0C00_FFFF;
  localparam logic [31:0] PartCfgWritable = HasDecay ? 32'h1F01_FFFF : 32'h0000_FFFF;

  // CLOCK, RESET AND WATCHDOG
  // Reset starts high and falls at time zero, so the reset stages see an edge
  // and clear before the first clock edge.
  logic clk;
  logic rst_n = 1'b1;
  int unsigned cycle;
  int unsigned errors;
  bit          quiet_irq;  // the test raises no interrupt cause

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [APB_ADDR_W-1:0]         paddr;
  logic [APB_DATA_W-1:0]         pwdata;
  logic [APB_DATA_W/8-1:0]       pstrb;
  logic [APB_DATA_W-1:0]         prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          shadow_we;
  logic [PART_W-1:0]             shadow_index;
  part_entry_t                   shadow_wdata;
  part_entry_t [PARTS-1:0]       shadow;
  logic                          commit;
  part_tables_t                  tables;
  occ_evt_t [NumSlices-1:0]      occ_evt;
  err_evt_t [NumSlices-1:0]      err_evt;
  logic [PARTS-1:0][OCC_W-1:0]   occupancy;
  logic [PARTS-1:0][COUNT_W-1:0] rd_hits;
  logic [PARTS-1:0][COUNT_W-1:0] rd_misses;
  logic                          inexact;
  logic                          init_done;
  logic [NumSlices-1:0]          flush_done;
  flush_cmd_t                    flush_cmd;
  logic [NumSlices-1:0]          pass_start;
  walk_cfg_t                     walk_cfg;
  logic [NumSlices-1:0]          walk_late;
  logic [NumSlices-1:0][ERR_LOST_W-1:0] err_lost;

  slc_part #(
    .NUM_SLICES (NumSlices),
    .HAS_DECAY  (HasDecay)
  ) u_part (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .shadow_we_i    (shadow_we),
    .shadow_index_i (shadow_index),
    .shadow_i       (shadow_wdata),
    .shadow_o       (shadow),
    .commit_i       (commit),
    .tables_o       (tables),
    .pass_start_i   (pass_start),
    .occ_evt_i      (occ_evt),
    .occupancy_o    (occupancy),
    .rd_hits_o      (rd_hits),
    .rd_misses_o    (rd_misses),
    .inexact_o      (inexact)
  );

  slc_csr #(
    .VARIANT(Variant)
  ) u_csr (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (3'b000),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .shadow_we_o    (shadow_we),
    .shadow_index_o (shadow_index),
    .shadow_o       (shadow_wdata),
    .shadow_i       (shadow),
    .commit_o       (commit),
    .version_i      (tables.version),
    .occupancy_i    (occupancy),
    .rd_hits_i      (rd_hits),
    .rd_misses_i    (rd_misses),
    .inexact_i      (inexact),
    .init_done_i    (init_done),
    .flush_o        (flush_cmd),
    .flush_done_i   (flush_done),
    .walk_cfg_o     (walk_cfg),
    .walk_late_i    (walk_late),
    .err_evt_i      (err_evt),
    .err_lost_i     (err_lost),
    .irq_o          (irq)
  );

  // CHECKS
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("%%Error-CHECK cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    return word inside {AddrId, AddrConfig, AddrStatus, AddrCommit, AddrVersion,
                        AddrFlushCmd, AddrFlushSel, AddrFlushBaseLo, AddrFlushBaseHi,
                        AddrFlushSizeLo, AddrFlushSizeHi, AddrFlushStatus, AddrWalkCfg,
                        AddrWalkStatus, AddrIrqStatus, AddrIrqEnable, AddrErrInfo, AddrErrAddrLo,
                        AddrErrAddrHi, AddrErrSyndrome, AddrErrLost} ||
           (word >= AddrErrCount && word < AddrErrCount + 12'h018) ||
           (word >= AddrPartCfg && word < AddrPartCfg + 12'h040) ||
           (word >= AddrOccupancy && word < AddrRdMisses + 12'h040);
  endfunction

  // REFERENCE STATE
  logic [31:0] shadow_model [PARTS];
  logic [31:0] active_model [PARTS];
  logic [7:0]  version_model;
  bit          commit_done_model;

  function automatic logic [31:0] legal_part_cfg(logic [31:0] word);
    logic [31:0] legal;
    int unsigned epoch;
    legal = word & PartCfgWritable;
    if (!HasDecay) return legal | 32'h0C00_0000;
    epoch = legal[28:24];
    if (epoch < 12) legal[28:24] = 5'd12;
    if (epoch > 26) legal[28:24] = 5'd26;
    return legal;
  endfunction

  function automatic logic [31:0] entry_word(part_entry_t entry);
    return {3'b000, entry.epoch_log2, 7'b0, entry.decay, entry.ways};
  endfunction

  task automatic reset_models();
    for (int part = 0; part < PARTS; part++) begin
      shadow_model[part] = PartCfgReset;
      active_model[part] = PartCfgReset;
    end
    version_model = '0;
    commit_done_model = 1'b1;
    reset_maint_models();
  endtask

  // RESET WINDOW
  // The blocks leave reset one cycle after rst_ni rises, behind their own
  // reset stage, and PREADY rises one cycle later. The slices leave reset in
  // the same cycle as the blocks, so their events start then.
  localparam int unsigned LeafDelay = 1;
  localparam int unsigned ReadyDelay = 2;

  int unsigned active_cycle;  // first cycle out of reset
  int unsigned ready_cycle;  // first cycle with PREADY high

  always @(negedge rst_n) begin
    active_cycle = '1;
    ready_cycle  = '1;
  end

  always @(posedge rst_n) begin
    active_cycle = cycle + LeafDelay;
    ready_cycle  = cycle + ReadyDelay;
  end

  function automatic bit slices_active();
    return rst_n && cycle >= active_cycle;
  endfunction

  // APB DRIVER
  // Inputs change on the falling edge, so every transfer has clean setup and
  // hold. A transfer started at once begins its setup phase without waiting
  // for the next falling edge.
  int unsigned last_access;
  int unsigned last_setup;  // cycle whose register state the read returns
  int unsigned last_waits;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                            input bit at_once = 1'b0);
    if (!at_once) @(negedge clk);
    last_setup = cycle;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'(~wdata);
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    #1;
    while (cycle < ready_cycle) begin
      check(pready === 1'b0, $sformatf(
            "PREADY high in cycle %0d, before cycle %0d", cycle, ready_cycle));
      check(pslverr === 1'b0, "PSLVERR in a wait state");
      last_setup = cycle;
      last_waits++;
      @(negedge clk);
      #1;
    end
    check(pready === 1'b1, "PREADY low in the access phase");
    rdata = prdata;
    error = pslverr;
    last_access = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    #1;
    check(pslverr === 1'b0, "PSLVERR outside the access phase");
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, addr, wdata, strb, rdata, error);
    check(error === expect_error, $sformatf(
          "write 0x%03h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 1'b0);
    logic error;
    apb_access(1'b0, addr, 32'h0, 4'h0, rdata, error);
    check(error === expect_error, $sformatf(
          "read 0x%03h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check(rdata === expected, $sformatf(
          "read 0x%03h = 0x%08h, expected 0x%08h", addr, rdata, expected));
  endtask

  // Model side of a PART_CFG write
  task automatic part_write(input int part, input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] merged;
    merged = shadow_model[part];
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) merged[lane*8+:8] = wdata[lane*8+:8];
    end
    apb_write(AddrPartCfg + 12'(4 * part), wdata, strb);
    if (strb != 4'b0000) begin
      shadow_model[part] = legal_part_cfg(merged);
      commit_done_model = 1'b0;
    end
  endtask

  // EVENT SOURCE AND COUNTER MODEL
  typedef enum int {
    EVENTS_OFF,
    EVENTS_RANDOM,
    EVENTS_DRAIN,  // remove every line
    EVENTS_FILL    // install the whole cache into the last partition
  } event_mode_e;

  int unsigned   part_span;  // events use partitions below this bound
  int unsigned   install_rate;
  int unsigned   remove_rate;
  longint        occ_model [PARTS];
  longint        hit_model [PARTS];
  longint        miss_model [PARTS];
  bit            inexact_model;
  bit            inexact_pending;
  int unsigned   inexact_cycle;
  event_mode_e   event_mode;
  longint        occ_history [History][PARTS];
  longint        hit_history [History][PARTS];
  longint        miss_history [History][PARTS];

  task automatic reset_counter_model();
    for (int part = 0; part < PARTS; part++) begin
      occ_model[part] = 0;
      hit_model[part] = 0;
      miss_model[part] = 0;
      for (int age = 0; age < History; age++) begin
        occ_history[age][part] = 0;
        hit_history[age][part] = 0;
        miss_history[age][part] = 0;
      end
    end
    inexact_model = 1'b0;
    inexact_pending = 1'b0;
  endtask

  function automatic logic [31:0] status_model();
    return {28'b0, flush_busy_model, inexact_model, init_done, commit_done_model};
  endfunction

  function automatic int unsigned random_part();
    return $urandom_range(part_span - 1);
  endfunction

  always @(negedge clk) begin
    occ_evt_t [NumSlices-1:0] events;
    events = '0;
    if (slices_active()) begin
      unique case (event_mode)
        EVENTS_RANDOM: random_events(events);
        EVENTS_DRAIN: begin
          for (int slice = 0; slice < NumSlices; slice++) begin
            for (int part = 0; part < PARTS; part++) begin
              if (!events[slice].remove && occ_model[part] > 0) begin
                events[slice].remove = 1'b1;
                events[slice].remove_part = PART_W'(part);
                occ_model[part]--;
              end
            end
          end
        end
        EVENTS_FILL: begin
          for (int slice = 0; slice < NumSlices; slice++) begin
            if (occ_model[PARTS-1] < NumSlices * SETS * WAYS) begin
              events[slice].install = 1'b1;
              events[slice].install_part = PART_W'(PARTS - 1);
              occ_model[PARTS-1]++;
            end
          end
        end
        default: ;
      endcase
    end
    occ_evt <= events;
    for (int part = 0; part < PARTS; part++) begin
      occ_history[cycle % History][part] = occ_model[part];
      hit_history[cycle % History][part] = hit_model[part];
      miss_history[cycle % History][part] = miss_model[part];
    end
  end

  task automatic random_events(inout occ_evt_t [NumSlices-1:0] events);
    for (int slice = 0; slice < NumSlices; slice++) begin
      if ($urandom_range(99) < install_rate) begin
        events[slice].install = 1'b1;
        events[slice].install_part = PART_W'(random_part());
        occ_model[events[slice].install_part]++;
      end
      if ($urandom_range(99) < remove_rate) begin
        int unsigned part;
        part = random_part();
        if (occ_model[part] > 0) begin
          events[slice].remove = 1'b1;
          events[slice].remove_part = PART_W'(part);
          occ_model[part]--;
        end
      end
      if ($urandom_range(1) == 1) begin
        events[slice].rd_hit = 1'b1;
        events[slice].rd_hit_part = PART_W'(random_part());
        hit_model[events[slice].rd_hit_part]++;
      end
      if ($urandom_range(3) == 0) begin
        events[slice].rd_miss = 1'b1;
        events[slice].rd_miss_part = PART_W'(random_part());
        miss_model[events[slice].rd_miss_part]++;
      end
      // Idle fields carry random payload, as on a real event bus
      if (!events[slice].install) events[slice].install_part = PART_W'($urandom());
      if (!events[slice].remove) events[slice].remove_part = PART_W'($urandom());
    end
    if (inexact_pending) begin
      events[$urandom_range(NumSlices - 1)].inexact = 1'b1;
      inexact_pending = 1'b0;
      inexact_model = 1'b1;
      inexact_cycle = cycle;
    end
  endtask

  // Compares one counter read against the model as it stood CounterLag cycles earlier
  task automatic check_counter(input int kind, input int part);
    logic [11:0] base;
    logic [31:0] rdata;
    longint      expected;
    int unsigned slot;
    base = (kind == 0) ? AddrOccupancy : (kind == 1) ? AddrRdHits : AddrRdMisses;
    apb_read(base + 12'(4 * part), rdata);
    slot = (last_access - CounterLag) % History;
    expected = (kind == 0) ? occ_history[slot][part] :
               (kind == 1) ? hit_history[slot][part] : miss_history[slot][part];
    check(rdata === 32'(expected), $sformatf(
          "counter %0d of partition %0d = %0d, expected %0d", kind, part, rdata, 32'(expected)));
  endtask

  // The sticky inexact bit is read two cycles after its event at the earliest
  task automatic check_status_in_traffic();
    logic [31:0] rdata;
    logic [31:0] expected;
    apb_read(AddrStatus, rdata);
    expected = status_model();
    expected[2] = inexact_model && (inexact_cycle + 3 <= last_access);
    check(rdata === expected, $sformatf("STATUS = 0x%08h, expected 0x%08h", rdata, expected));
  endtask

  // TABLE MONITOR
  // The active tables may change only in the cycle after a commit write. The
  // epochs and armed flags move on their own and are checked against their model.
  part_tables_t tables_before;
  bit           commit_seen;
  int unsigned  table_changes;

  always @(posedge clk) begin
    tables_before <= tables;
    commit_seen   <= commit;
  end

  always @(negedge clk) begin
    if (rst_n && (tables.entry !== tables_before.entry ||
                  tables.version !== tables_before.version)) begin
      table_changes++;
      check(commit_seen, "active tables changed without a commit in the previous cycle");
      check(tables.version == tables_before.version + 8'd1, "version did not advance by one");
    end
    if (rst_n) begin
      check(tables.epoch === model_epoch && tables.armed === model_armed, $sformatf(
            "epochs %h armed %h, expected epochs %h armed %h",
            tables.epoch,
            tables.armed,
            model_epoch,
            model_armed
            ));
      check(!quiet_irq || irq === 1'b0, "interrupt raised");
    end
  end

  `include "tb_csr_epochs.svh"
  `include "tb_csr_maint.svh"

  // TESTS
  task automatic check_reset_values();
    logic [31:0] rdata;
    expect_read(AddrId, IdReset);
    expect_read(AddrConfig, ConfigReset);
    expect_read(AddrStatus, status_model());
    expect_read(AddrVersion, 32'h0);
    expect_read(AddrCommit, 32'h0);
    check_maint_reset_values();
    for (int part = 0; part < PARTS; part++) begin
      expect_read(AddrPartCfg + 12'(4 * part), PartCfgReset);
      expect_read(AddrOccupancy + 12'(4 * part), 32'h0);
      expect_read(AddrRdHits + 12'(4 * part), 32'h0);
      expect_read(AddrRdMisses + 12'(4 * part), 32'h0);
      check(tables.entry[part] === PART_ENTRY_RESET, "active entry not at reset value");
    end
    apb_read(12'h014, rdata, 1'b1);
  endtask

  task automatic check_shadow_reads();
    for (int part = 0; part < PARTS; part++) begin
      expect_read(AddrPartCfg + 12'(4 * part), shadow_model[part]);
    end
  endtask

  task automatic check_active_tables();
    for (int part = 0; part < PARTS; part++) begin
      check(entry_word(tables.entry[part]) === active_model[part], $sformatf(
            "active entry %0d = 0x%08h, expected 0x%08h",
            part,
            entry_word(
              tables.entry[part]
            ),
            active_model[part]
            ));
    end
    check(tables.version === version_model, "version differs from the commit count");
  endtask

  task automatic test_regs();
    logic [31:0] rdata;
    check_reset_values();

    // Every word of the map, read and written
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      addr = 12'(4 * word);
      apb_read(addr, rdata, !mapped(addr));
      if (!mapped(addr)) begin
        check(rdata === 32'h0, $sformatf("unmapped read 0x%03h returned 0x%08h", addr, rdata));
        apb_write(addr, $urandom(), 4'(1 + $urandom_range(14)), 1'b1);
      end
    end
    check_shadow_reads();
    check_active_tables();

    // Read-only registers ignore writes
    apb_write(AddrId, 32'hFFFF_FFFF);
    apb_write(AddrConfig, 32'h0);
    apb_write(AddrStatus, 32'hFFFF_FFFF);
    apb_write(AddrVersion, 32'hFF);
    apb_write(AddrErrAddrLo, 32'hFFFF_FFFF);
    apb_write(AddrErrAddrHi, 32'hFFFF_FFFF);
    apb_write(AddrErrSyndrome, 32'hFFFF_FFFF);
    apb_write(AddrErrLost, 32'hFFFF_FFFF);
    for (int counter = 0; counter < 6; counter++) begin
      apb_write(AddrErrCount + 12'(4 * counter), 32'hFFFF_FFFF);
    end
    apb_write(AddrFlushStatus, 32'hFFFF_FFFE);
    apb_write(AddrErrInfo, 32'hFFFF_FFFE);
    for (int part = 0; part < PARTS; part++) begin
      apb_write(AddrOccupancy + 12'(4 * part), $urandom());
      apb_write(AddrRdHits + 12'(4 * part), $urandom());
      apb_write(AddrRdMisses + 12'(4 * part), $urandom());
    end
    check_reset_values();

    // Partition entries with random strobes, out-of-range epochs included
    for (int step = 0; step < 600; step++) begin
      int part;
      part = $urandom_range(PARTS - 1);
      part_write(part, $urandom(), 4'($urandom()));
      if ($urandom_range(3) == 0) begin
        expect_read(AddrPartCfg + 12'(4 * part), shadow_model[part]);
        expect_read(AddrStatus, status_model());
      end
    end
    check_shadow_reads();
    check_active_tables();

    // Epoch bounds
    part_write(5, 32'h0B00_0000, 4'b1000);
    expect_read(AddrPartCfg + 12'h14, shadow_model[5]);
    part_write(5, 32'h1B00_0000, 4'b1000);
    expect_read(AddrPartCfg + 12'h14, shadow_model[5]);
    part_write(5, 32'h1A00_0000, 4'b1000);
    expect_read(AddrPartCfg + 12'h14, shadow_model[5]);
    part_write(5, 32'h0C00_0000, 4'b1000);
    expect_read(AddrPartCfg + 12'h14, shadow_model[5]);

    // Low address bits are ignored
    for (int offset = 1; offset < 4; offset++) begin
      expect_read(AddrId + 12'(offset), IdReset);
      expect_read(AddrPartCfg + 12'h14 + 12'(offset), shadow_model[5]);
    end

    // Status inputs
    for (int step = 0; step < 4; step++) begin
      @(negedge clk);
      init_done = step[0];
      expect_read(AddrStatus, status_model());
    end
    apb_write(AddrCommit, 32'h1);
    commit_done_model = 1'b1;
    for (int part = 0; part < PARTS; part++) active_model[part] = shadow_model[part];
    version_model++;
    expect_read(AddrStatus, status_model());
    check_active_tables();
  endtask

  task automatic commit_and_check(input logic [31:0] wdata, input logic [3:0] strb);
    part_tables_t previous;
    bit           takes;
    takes = strb[0] && wdata[0];
    @(negedge clk);
    previous = tables;
    fork
      apb_write(AddrCommit, wdata, strb);
      begin
        // Old tables through the access phase, new ones right after it
        @(negedge clk);
        check(tables.entry === previous.entry && tables.version === previous.version,
              "tables changed in the setup phase");
        @(negedge clk);
        check(tables.entry === previous.entry && tables.version === previous.version,
              "tables changed in the access phase");
        @(negedge clk);
        if (takes) begin
          for (int part = 0; part < PARTS; part++) active_model[part] = shadow_model[part];
          version_model++;
          commit_done_model = 1'b1;
        end
        check_active_tables();
      end
    join
  endtask

  task automatic test_commit();
    int unsigned taken;
    taken = 0;
    check_active_tables();
    for (int round = 0; round < 450; round++) begin
      int writes;
      writes = $urandom_range(4);
      for (int step = 0; step < writes; step++) begin
        part_write($urandom_range(PARTS - 1), $urandom(), 4'($urandom()));
        check_active_tables();
      end
      if ($urandom_range(7) == 0) begin
        commit_and_check($urandom() & 32'hFFFF_FFFE, 4'hF);
      end else if ($urandom_range(7) == 0) begin
        commit_and_check($urandom() | 32'h1, 4'hE);
      end else begin
        commit_and_check($urandom() | 32'h1, 4'($urandom()) | 4'h1);
        taken++;
      end
      expect_read(AddrVersion, 32'(version_model));
      if ($urandom_range(3) == 0) expect_read(AddrStatus, status_model());
    end
    check(table_changes == taken, $sformatf(
          "%0d table changes for %0d commits", table_changes, taken));
    check(taken > 256, "version never wrapped");
    check_shadow_reads();
  endtask

  task automatic test_counters();
    // Random traffic, reads checked at the documented lag
    for (int phase = 0; phase < 12; phase++) begin
      part_span = (phase % 3 == 0) ? 2 : (phase % 3 == 1) ? 5 : PARTS;
      install_rate = $urandom_range(10, 90);
      remove_rate = $urandom_range(10, 90);
      event_mode = EVENTS_RANDOM;
      if (phase == 6) inexact_pending = 1'b1;
      for (int step = 0; step < 200; step++) begin
        check_counter($urandom_range(2), $urandom_range(PARTS - 1));
        if ($urandom_range(15) == 0) check_status_in_traffic();
      end
    end

    // Quiet, then every counter
    event_mode = EVENTS_OFF;
    repeat (8) @(negedge clk);
    for (int part = 0; part < PARTS; part++) begin
      for (int kind = 0; kind < 3; kind++) check_counter(kind, part);
    end
    expect_read(AddrStatus, status_model());
    check(inexact_model, "inexact never reported");

    // Fill the whole cache into one partition to use every occupancy bit
    event_mode = EVENTS_DRAIN;
    repeat (NumSlices * SETS * WAYS / NumSlices + 16) @(negedge clk);
    event_mode = EVENTS_FILL;
    repeat (NumSlices * SETS * WAYS / NumSlices + 16) @(negedge clk);
    event_mode = EVENTS_OFF;
    check(occ_model[PARTS-1] == NumSlices * SETS * WAYS, "fill did not complete");
    repeat (8) @(negedge clk);
    for (int part = 0; part < PARTS; part++) begin
      for (int age = 0; age < History; age++) occ_history[age][part] = occ_model[part];
      check_counter(0, part);
    end
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      // Traffic, table writes and commits, then reset at a random point
      part_span = PARTS;
      install_rate = 60;
      remove_rate = 30;
      event_mode = EVENTS_RANDOM;
      fork
        begin
          repeat (20) begin
            part_write($urandom_range(PARTS - 1), $urandom(), 4'hF);
            if ($urandom_range(1) == 0) apb_write(AddrCommit, 32'h1);
          end
        end
        begin
          repeat ($urandom_range(30, 150)) @(posedge clk);
          #($urandom_range(1, 4));
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      event_mode = EVENTS_OFF;
      psel = 1'b0;
      penable = 1'b0;
      if (rst_n) begin
        @(negedge clk);
        #($urandom_range(1, 4));
        rst_n = 1'b0;
      end
      repeat (3) @(negedge clk);
      reset_models();
      reset_counter_model();
      check(
        tables.version === '0 && occupancy === '0 && rd_hits === '0 && rd_misses === '0 && !inexact,
        "state not reset");
      @(posedge clk);
      #1;
      rst_n = 1'b1;

      // First cycle after reset: a shadow write, a commit and reads
      part_write(9, 32'h1400_00F0, 4'hF);
      commit_and_check(32'h1, 4'hF);
      check_reset_values_after_commit();
    end
  endtask

  // An access presented in the cycle in which rst_ni rises waits for the
  // block to leave reset and then returns the reset state or takes its write.
  task automatic test_reset_access();
    for (int round = 0; round < 16; round++) begin
      logic [31:0] rdata;
      logic        error;
      int          part;
      logic [31:0] value;
      part  = $urandom_range(PARTS - 1);
      value = $urandom();
      repeat (4) part_write($urandom_range(PARTS - 1), $urandom(), 4'hF);
      part_write(part, ~value, 4'hF);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      #($urandom_range(1, 4));
      rst_n = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      reset_models();
      reset_counter_model();
      rst_n = 1'b1;
      if (round % 2 == 0) begin
        apb_access(1'b0, AddrPartCfg + 12'(4 * part), 32'h0, 4'h0, rdata, error, 1'b1);
        check(!error && rdata === PartCfgReset, $sformatf(
              "first read after reset of PART_CFG %0d = 0x%08h, PSLVERR %b, expected 0x%08h",
              part,
              rdata,
              error,
              PartCfgReset
              ));
      end else begin
        apb_access(1'b1, AddrPartCfg + 12'(4 * part), value, 4'hF, rdata, error, 1'b1);
        check(!error, "PSLVERR on the first write after reset");
        shadow_model[part] = legal_part_cfg(value);
        commit_done_model = 1'b0;
      end
      check(last_waits == ReadyDelay - 1, $sformatf(
            "first access after reset waited %0d cycles, expected %0d", last_waits, ReadyDelay - 1
            ));
      expect_read(AddrIrqEnable, IrqEnableReset);
      expect_read(AddrStatus, status_model());
      check_shadow_reads();
    end
  endtask

  task automatic check_reset_values_after_commit();
    expect_read(AddrId, IdReset);
    check_maint_reset_values();
    expect_read(AddrVersion, 32'h1);
    expect_read(AddrStatus, status_model());
    check_shadow_reads();
    check_active_tables();
    for (int part = 0; part < PARTS; part++) begin
      for (int kind = 0; kind < 3; kind++) check_counter(kind, part);
    end
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "regs";
    void'($urandom(seed));
    $display("tb_csr: test %s, variant %s, seed %0d", test, HasDecay ? "slc8" : "slc2", seed);

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    init_done = 1'b0;
    flush_done = '0;
    event_mode = EVENTS_OFF;
    inexact_cycle = 0;
    part_span = PARTS;
    install_rate = 50;
    remove_rate = 50;
    table_changes = 0;
    quiet_irq = (test == "regs") || (test == "commit") || (test == "counters") ||
                (test == "reset") || (test == "reset_access");
    pass_mode = PASSES_OFF;
    starved_slice = -1;
    err_on = 1'b0;
    pass_start = '0;
    walk_late = '0;
    err_lost = '0;
    err_evt = '0;
    reset_models();
    reset_counter_model();
    repeat (3) @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    case (test)
      "regs":     test_regs();
      "commit":   test_commit();
      "counters": test_counters();
      "reset":    test_reset();
      "reset_access": test_reset_access();
      "epochs":   test_epochs();
      "flush":    test_flush();
      "walk":     test_walk();
      "errors":   test_errors();
      default:    check(1'b0, {"unknown test ", test});
    endcase

    repeat (4) @(negedge clk);
    if (errors == 0) $display("RESULT: PASS %s", test);
    else $display("RESULT: FAIL %s with %0d errors", test, errors);
    $finish;
  end

endmodule
