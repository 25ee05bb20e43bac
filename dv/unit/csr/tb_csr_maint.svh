  // REGISTER MODELS FOR FLUSH, WALKER, INTERRUPTS AND ERRORS
  localparam logic [31:0] FlushSelMask = 32'h000F_FFFF;
  localparam logic [31:0] AddrLoMask = 32'hFFFF_FFC0;
  localparam logic [31:0] BaseHiMask = 32'h0000_00FF;
  localparam logic [31:0] SizeHiMask = 32'h0000_01FF;
  localparam int unsigned IrqFlushDone = 6;
  localparam int unsigned IrqWalkLate = 7;
  localparam int unsigned ErrorLag = 4;  // quiet cycles before the error registers are read

  logic [31:0] flush_sel_model;
  logic [31:0] base_lo_model;
  logic [31:0] base_hi_model;
  logic [31:0] size_lo_model;
  logic [31:0] size_hi_model;
  bit          flush_busy_model;
  bit          flush_done_model;
  bit          toggle_model;       // toggle of the last accepted command
  bit          refused_model;
  bit          scrub_en_model;
  logic [3:0]  scrub_shift_model;
  logic [7:0]  late_model;
  logic [7:0]  irq_status_model;
  logic [7:0]  irq_enable_model;
  bit          log_valid_model;
  bit          overflow_model;
  err_evt_t    log_model;
  int unsigned log_slice_model;
  longint      lost_model;
  longint      count_model [6];

  task automatic reset_maint_models();
    flush_sel_model = '0;
    base_lo_model = '0;
    base_hi_model = '0;
    size_lo_model = '0;
    size_hi_model = '0;
    flush_busy_model = 1'b0;
    flush_done_model = 1'b0;
    toggle_model = 1'b0;
    refused_model = 1'b0;
    scrub_en_model = 1'b0;
    scrub_shift_model = '0;
    late_model = '0;
    irq_status_model = '0;
    irq_enable_model = IrqEnableReset[7:0];
    log_valid_model = 1'b0;
    overflow_model = 1'b0;
    log_model = '0;
    log_slice_model = 0;
    lost_model = 0;
    foreach (count_model[counter]) count_model[counter] = 0;
  endtask

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] wdata,
                                              logic [3:0] strb);
    logic [31:0] word;
    word = old;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) word[lane*8+:8] = wdata[lane*8+:8];
    end
    return word;
  endfunction

  function automatic logic [31:0] flush_status_model();
    return {29'b0, refused_model, flush_done_model, flush_busy_model};
  endfunction

  function automatic logic [31:0] walk_cfg_model();
    return {20'b0, scrub_shift_model, 7'b0, scrub_en_model};
  endfunction

  // Counter of an error kind, in register order
  function automatic int counter_of(err_kind_e kind);
    unique case (kind)
      ERR_TAG_CE:  return 0;
      ERR_TAG_UE:  return 1;
      ERR_DATA_CE: return 2;
      ERR_DATA_UE: return 3;
      ERR_FILL:    return 4;
      default:     return 5;
    endcase
  endfunction

  function automatic logic [31:0] err_info_model();
    logic [31:0] word;
    bit          fatal;
    fatal = log_model.kind inside {ERR_TAG_UE, ERR_WB_RESP};
    word = '0;
    if (log_valid_model) begin
      word[25:16] = log_model.set;
      word[15:12] = log_model.way;
      word[10:8]  = 3'(log_slice_model);
      word[7]     = fatal;
      word[6:4]   = log_model.kind;
      word[0]     = 1'b1;
    end
    word[1] = overflow_model;
    return word;
  endfunction

  task automatic check_maint_reset_values();
    expect_read(AddrFlushCmd, 32'h0);
    expect_read(AddrFlushSel, 32'h0);
    expect_read(AddrFlushBaseLo, 32'h0);
    expect_read(AddrFlushBaseHi, 32'h0);
    expect_read(AddrFlushSizeLo, 32'h0);
    expect_read(AddrFlushSizeHi, 32'h0);
    expect_read(AddrFlushStatus, 32'h0);
    expect_read(AddrWalkCfg, 32'h0);
    expect_read(AddrWalkStatus, 32'h0);
    expect_read(AddrIrqStatus, 32'h0);
    expect_read(AddrIrqEnable, IrqEnableReset);
    expect_read(AddrErrInfo, 32'h0);
    expect_read(AddrErrAddrLo, 32'h0);
    expect_read(AddrErrAddrHi, 32'h0);
    expect_read(AddrErrSyndrome, 32'h0);
    expect_read(AddrErrLost, 32'h0);
    for (int counter = 0; counter < 6; counter++)
      expect_read(AddrErrCount + 12'(4 * counter), 32'h0);
    check(flush_cmd === '0 && walk_cfg === '0 && irq === 1'b0, "outputs not at reset values");
  endtask

  // SLICE SIDE OF A FLUSH
  // Each slice returns the command's toggle flush_length cycles after the start, plus up to
  // flush_spread cycles of its own, and the last slice ends the flush.
  int unsigned flush_length;
  int unsigned flush_spread;
  int unsigned slice_remaining [NumSlices];
  bit          flush_pending;
  bit          busy_fallen;
  longint      busy_fall_cycle;
  int unsigned flush_starts;
  bit          start_expected;
  longint      start_cycle;
  flush_cmd_t  expected_cmd;
  flush_cmd_t  last_cmd;

  always @(negedge clk) begin
    if (!rst_n) begin
      flush_done = '0;
      flush_pending = 1'b0;
      foreach (slice_remaining[slice]) slice_remaining[slice] = 0;
    end else begin
      if (flush_pending) begin
        foreach (slice_remaining[slice]) begin
          slice_remaining[slice] = flush_length + $urandom_range(0, flush_spread);
        end
        flush_pending = 1'b0;
      end else begin
        bit finished;
        bit running;
        finished = 1'b0;
        running  = 1'b0;
        foreach (slice_remaining[slice]) begin
          if (slice_remaining[slice] == 0) continue;
          slice_remaining[slice]--;
          if (slice_remaining[slice] == 0) begin
            flush_done[slice] = last_cmd.toggle;
            finished = 1'b1;
          end else begin
            running = 1'b1;
          end
        end
        if (finished && !running) begin
          busy_fallen = 1'b1;
          busy_fall_cycle = cycle;
        end
      end
      if (flush_cmd.start) begin
        flush_starts++;
        check(start_expected, "flush started without an accepted command");
        start_cycle = cycle;
        last_cmd = flush_cmd;
        check(flush_cmd === expected_cmd, $sformatf(
              "flush command %h, expected %h", flush_cmd, expected_cmd));
        start_expected = 1'b0;
        flush_pending = 1'b1;
      end
    end
  end

  task automatic selector_write(input int register, input logic [31:0] wdata,
                                input logic [3:0] strb);
    unique case (register)
      0: begin
        apb_write(AddrFlushSel, wdata, strb);
        flush_sel_model = merge_bytes(flush_sel_model, wdata, strb) & FlushSelMask;
      end
      1: begin
        apb_write(AddrFlushBaseLo, wdata, strb);
        base_lo_model = merge_bytes(base_lo_model, wdata, strb) & AddrLoMask;
      end
      2: begin
        apb_write(AddrFlushBaseHi, wdata, strb);
        base_hi_model = merge_bytes(base_hi_model, wdata, strb) & BaseHiMask;
      end
      3: begin
        apb_write(AddrFlushSizeLo, wdata, strb);
        size_lo_model = merge_bytes(size_lo_model, wdata, strb) & AddrLoMask;
      end
      default: begin
        apb_write(AddrFlushSizeHi, wdata, strb);
        size_hi_model = merge_bytes(size_hi_model, wdata, strb) & SizeHiMask;
      end
    endcase
  endtask

  task automatic check_selector_reads();
    expect_read(AddrFlushSel, flush_sel_model);
    expect_read(AddrFlushBaseLo, base_lo_model);
    expect_read(AddrFlushBaseHi, base_hi_model);
    expect_read(AddrFlushSizeLo, size_lo_model);
    expect_read(AddrFlushSizeHi, size_hi_model);
  endtask

  // The command as the slices must see it, built from the register fields
  function automatic flush_cmd_t command_model(logic [1:0] op, logic [1:0] sel);
    flush_cmd_t  command;
    logic [40:0] base_bytes;
    logic [40:0] size_bytes;
    base_bytes = {1'b0, base_hi_model[7:0], base_lo_model};
    size_bytes = {size_hi_model[8:0], size_lo_model};
    command = '0;
    command.start = 1'b1;
    command.toggle = !toggle_model;
    command.op    = flush_op_e'(op);
    command.sel   = flush_sel_e'(sel);
    command.part  = flush_sel_model[19:16];
    command.ways  = flush_sel_model[15:0];
    command.base  = base_bytes[39:6];
    // A size past the top of the address space is cut to every line of it
    command.lines = size_bytes >= 41'h100_0000_0000 ? 35'h4_0000_0000 : 35'(size_bytes >> 6);
    return command;
  endfunction

  task automatic check_flush_status_read();
    logic [31:0] rdata;
    logic [31:0] expected;
    apb_read(AddrFlushStatus, rdata);
    expected = flush_status_model();
    if (busy_fallen && longint'(last_setup) >= busy_fall_cycle + 2) begin
      expected[0] = 1'b0;
      expected[1] = 1'b1;
    end else begin
      expected[0] = 1'b1;
    end
    check(rdata === expected, $sformatf(
          "FLUSH_STATUS = 0x%08h in cycle %0d, expected 0x%08h", rdata, last_setup, expected));
  endtask

  task automatic flush_command(input logic [1:0] op, input logic [1:0] sel, input logic [3:0] strb);
    bit valid;
    valid = (op != 2'd0) && (sel != 2'd3);
    if (strb[0] && valid && !flush_busy_model) begin
      expected_cmd = command_model(op, sel);
      start_expected = 1'b1;
      busy_fallen = 1'b0;
    end
    apb_write(AddrFlushCmd, {$urandom_range(255) << 8, 2'b00, sel, 2'b00, op}, strb);
    if (!strb[0]) return;
    if (valid && !flush_busy_model) begin
      check(!start_expected && start_cycle == longint'(last_access) + 1, $sformatf(
            "flush started in cycle %0d after an access in cycle %0d", start_cycle, last_access));
      flush_busy_model = 1'b1;
      toggle_model = !toggle_model;
    end else begin
      refused_model = 1'b1;
    end
  endtask

  int unsigned whole_space_commands;

  task automatic test_flush();
    int unsigned accepted;
    accepted = 0;
    whole_space_commands = 0;
    flush_starts = 0;

    // Selector registers with random strobes
    for (int step = 0; step < 300; step++) begin
      selector_write($urandom_range(4), $urandom(), 4'($urandom()));
      if ($urandom_range(7) == 0) check_selector_reads();
    end
    check_selector_reads();

    // Commands, refused ones included
    irq_enable_model = 8'hFF;
    apb_write(AddrIrqEnable, 32'hFF, 4'h1);
    for (int round = 0; round < 60; round++) begin
      logic [1:0] op;
      logic [1:0] sel;
      logic [3:0] strb;
      for (int register = 0; register < 5; register++) begin
        if ($urandom_range(1) == 0) selector_write(register, $urandom(), 4'hF);
      end
      if ($urandom_range(1) == 0) selector_write(4, size_hi_model & 32'h0FF, 4'hF);
      if ($urandom_range(5) == 0) begin
        selector_write(1, 32'h0, 4'hF);
        selector_write(2, 32'h0, 4'hF);
        selector_write(4, 32'h100, 4'h3);
        whole_space_commands++;
      end
      op = 2'($urandom_range(3));
      sel = 2'($urandom_range(3));
      if ($urandom_range(3) != 0) begin
        op = 2'($urandom_range(1, 3));
        sel = 2'($urandom_range(2));
      end
      strb = ($urandom_range(7) == 0) ? 4'b1110 : 4'($urandom()) | 4'b0001;
      flush_length = $urandom_range(1, 200);
      flush_spread = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 60);
      flush_command(op, sel, strb);
      if (flush_busy_model) begin
        accepted++;
        // A second command while busy is refused and changes nothing
        check_flush_status_read();
        if (flush_length > 10 && $urandom_range(1) == 0) begin
          flush_command(2'($urandom_range(1, 3)), 2'($urandom_range(2)), 4'h1);
          check(refused_model, "command while busy not refused in the model");
        end
        if (flush_length > 10) expect_read(AddrStatus, status_model());
        while (!(busy_fallen && longint'(last_setup) >= busy_fall_cycle + 2)) begin
          check_flush_status_read();
        end
        flush_busy_model = 1'b0;
        flush_done_model = 1'b1;
        irq_status_model[IrqFlushDone] = 1'b1;
      end else begin
        repeat (4) @(negedge clk);
        check(!start_expected, "refused command started");
      end
      expect_read(AddrFlushStatus, flush_status_model());
      expect_read(AddrStatus, status_model());
      expect_read(AddrIrqStatus, 32'(irq_status_model));
      check(irq === |(irq_status_model & irq_enable_model), "irq_o differs from its registers");

      // Clear DONE and REFUSED with random masks; BUSY is read-only
      if ($urandom_range(1) == 0) begin
        logic [31:0] wdata;
        logic [3:0]  wstrb;
        wdata = $urandom();
        wstrb = 4'($urandom());
        apb_write(AddrFlushStatus, wdata, wstrb);
        if (wstrb[0] && wdata[1]) flush_done_model = 1'b0;
        if (wstrb[0] && wdata[2]) refused_model = 1'b0;
        expect_read(AddrFlushStatus, flush_status_model());
      end
      if ($urandom_range(1) == 0) begin
        apb_write(AddrIrqStatus, 32'h40);
        irq_status_model[IrqFlushDone] = 1'b0;
        @(negedge clk);
        check(irq === |(irq_status_model & irq_enable_model), "irq_o differs after a clear");
      end
    end
    check(flush_starts == accepted, $sformatf(
          "%0d starts for %0d accepted commands", flush_starts, accepted));
    check(accepted > 20 && whole_space_commands > 3, "too few accepted commands");
    check_stale_done();
    check_whole_space();
  endtask

  // A command whose slices stay silent keeps BUSY set, although every slice still returns the
  // toggle of the command before it. STATUS and FLUSH_STATUS show BUSY in the transfer right
  // after the command, a second command is refused, and one slow slice holds BUSY alone.
  task automatic check_stale_done();
    logic [31:0] rdata;
    logic        error;
    int unsigned refused_starts;
    for (int round = 0; round < 4; round++) begin
      flush_length = (round % 2 == 0) ? 400 : 3;
      flush_spread = (round % 2 == 0) ? 0 : 250;
      check(flush_done == {NumSlices{toggle_model}}, "slices do not show the last toggle");
      flush_command(2'($urandom_range(1, 3)), 2'($urandom_range(2)), 4'h1);
      check(flush_busy_model, "command before the stale done check not accepted");
      apb_access(1'b0, AddrStatus, '0, '0, rdata, error, 1'b1);
      check(rdata[3] === 1'b1, $sformatf(
            "STATUS.FLUSH_BUSY clear right after the command, in cycle %0d", last_setup));
      apb_access(1'b0, AddrFlushStatus, '0, '0, rdata, error, 1'b1);
      check(rdata[0] === 1'b1, "FLUSH_STATUS.BUSY clear right after the command");
      refused_starts = flush_starts;
      flush_command(2'($urandom_range(1, 3)), 2'($urandom_range(2)), 4'h1);
      check(refused_model, "second command not refused");
      repeat (4) @(negedge clk);
      check(flush_starts == refused_starts, "refused command started");
      while (!(busy_fallen && longint'(last_setup) >= busy_fall_cycle + 2)) begin
        check_flush_status_read();
      end
      flush_busy_model = 1'b0;
      flush_done_model = 1'b1;
      irq_status_model[IrqFlushDone] = 1'b1;
      expect_read(AddrFlushStatus, flush_status_model());
      expect_read(AddrStatus, status_model());
    end
  endtask

  // Sizes of 2^34 lines and more at base 0 reach the slices as a range of 2^34 lines, checked
  // against fixed values rather than the command model
  task automatic check_whole_space();
    logic [31:0] size_hi[3];
    size_hi = '{32'h100, 32'h1FF, 32'h180};
    selector_write(0, 32'h0, 4'hF);
    selector_write(1, 32'h0, 4'hF);
    selector_write(2, 32'h0, 4'hF);
    foreach (size_hi[index]) begin
      selector_write(3, (index == 0) ? 32'h0 : $urandom(), 4'hF);
      selector_write(4, size_hi[index], 4'hF);
      flush_length = 5;
      flush_spread = 0;
      flush_command(2'd3, 2'd1, 4'h1);
      while (!(busy_fallen && longint'(last_setup) >= busy_fall_cycle + 2)) begin
        check_flush_status_read();
      end
      check(
        last_cmd.sel == SEL_RANGE && last_cmd.base == '0 && last_cmd.ways == '0 &&
            last_cmd.lines == 35'h4_0000_0000,
        $sformatf(
        "size 0x%03h_%08h at base 0 sent as selector %0d with %0h lines",
        size_hi_model,
        size_lo_model,
        last_cmd.sel,
        last_cmd.lines
        ));
      flush_busy_model = 1'b0;
      flush_done_model = 1'b1;
      irq_status_model[IrqFlushDone] = 1'b1;
      expect_read(AddrFlushStatus, flush_status_model());
    end
  endtask

  // WALKER
  task automatic test_walk();
    // Scrub settings, clamped to 10
    for (int step = 0; step < 200; step++) begin
      logic [31:0] wdata;
      logic [31:0] merged;
      logic [3:0]  strb;
      wdata = $urandom();
      strb = 4'($urandom());
      merged = merge_bytes(walk_cfg_model(), wdata, strb);
      apb_write(AddrWalkCfg, wdata, strb);
      scrub_en_model = merged[0];
      scrub_shift_model = (merged[11:8] > 4'd10) ? 4'd10 : merged[11:8];
      check(walk_cfg.scrub_en === scrub_en_model && walk_cfg.scrub_shift === scrub_shift_model,
            "walk_cfg_o differs from WALK_CFG");
      if ($urandom_range(3) == 0) expect_read(AddrWalkCfg, walk_cfg_model());
    end

    // Late passes: sticky bits per slice, W1C, and the WALK_LATE cause
    for (int round = 0; round < 100; round++) begin
      repeat ($urandom_range(
        1, 6
      )) begin
        @(negedge clk);
        walk_late = NumSlices'($urandom()) & NumSlices'($urandom());
        late_model |= 8'(walk_late);
        if (walk_late != '0) irq_status_model[IrqWalkLate] = 1'b1;
      end
      @(negedge clk);
      walk_late = '0;
      repeat (ErrorLag) @(negedge clk);
      expect_read(AddrWalkStatus, 32'(late_model));
      expect_read(AddrIrqStatus, 32'(irq_status_model));
      if ($urandom_range(1) == 0) begin
        logic [31:0] wdata;
        logic [3:0]  strb;
        wdata = $urandom();
        strb = 4'($urandom());
        apb_write(AddrWalkStatus, wdata, strb);
        if (strb[0]) late_model &= ~wdata[7:0];
        expect_read(AddrWalkStatus, 32'(late_model));
      end
      if ($urandom_range(1) == 0) begin
        logic [31:0] wdata;
        wdata = $urandom();
        apb_write(AddrIrqEnable, wdata, 4'hF);
        irq_enable_model = wdata[7:0];
        expect_read(AddrIrqEnable, 32'(irq_enable_model));
      end
      if ($urandom_range(1) == 0) begin
        logic [31:0] wdata;
        wdata = $urandom();
        apb_write(AddrIrqStatus, wdata, 4'hF);
        irq_status_model &= ~wdata[7:0];
      end
      @(negedge clk);
      check(irq === |(irq_status_model & irq_enable_model), "irq_o differs from its registers");
    end
  endtask

  // ERROR SOURCE
  function automatic logic [NumSlices-1:0] events_valid(err_evt_t [NumSlices-1:0] events);
    logic [NumSlices-1:0] valid;
    for (int slice = 0; slice < NumSlices; slice++) valid[slice] = events[slice].valid;
    return valid;
  endfunction

  int unsigned err_rate;   // percent per slice and cycle
  int unsigned lost_rate;  // per mille per slice and cycle
  bit          err_on;
  int unsigned err_events;
  int unsigned crowded_cycles;  // cycles with errors from more than one slice
  int unsigned lost_total;

  always @(negedge clk) begin
    err_evt_t [NumSlices-1:0] events;
    logic [NumSlices-1:0][ERR_LOST_W-1:0] dropped;
    events = '0;
    dropped = '0;
    if (slices_active() && err_on) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        if ($urandom_range(99) < err_rate) begin
          events[slice].valid = 1'b1;
          events[slice].kind = err_kind_e'($urandom_range(1, 6));
          events[slice].set = SET_W'($urandom());
          events[slice].way = WAY_W'($urandom());
          events[slice].line = {2'($urandom()), 32'($urandom())};
          events[slice].syndrome = 8'($urandom());
        end else begin
          // Idle events carry random payload
          events[slice] = err_evt_t'({$urandom(), $urandom()});
          events[slice].valid = 1'b0;
        end
        // A slice reports up to all of its sources dropping in one cycle
        if ($urandom_range(999) < lost_rate)
          dropped[slice] = ERR_LOST_W'($urandom_range(1, ERR_SOURCES));
      end
      if ($countones(events_valid(events)) > 1) crowded_cycles++;

      // The log takes the lowest slice when it is empty
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (events[slice].valid) begin
          err_events++;
          count_model[counter_of(events[slice].kind)]++;
          irq_status_model[counter_of(events[slice].kind)] = 1'b1;
          if (!log_valid_model) begin
            log_valid_model = 1'b1;
            log_model = events[slice];
            log_slice_model = slice;
          end else begin
            lost_model++;
            lost_total++;
            overflow_model = 1'b1;
          end
        end
        if (dropped[slice] != '0) begin
          lost_total += dropped[slice];
          lost_model += dropped[slice];
          overflow_model = 1'b1;
        end
      end
    end
    err_evt = events;
    err_lost = dropped;
  end

  task automatic check_error_registers();
    logic [31:0] syndrome;
    syndrome = (log_valid_model && !(log_model.kind inside {ERR_WB_RESP, ERR_FILL})) ?
               32'(log_model.syndrome) : 32'h0;
    expect_read(AddrErrInfo, err_info_model());
    expect_read(AddrErrAddrLo, log_valid_model ? {log_model.line[25:0], 6'b0} : 32'h0);
    expect_read(AddrErrAddrHi, log_valid_model ? 32'(log_model.line[33:26]) : 32'h0);
    expect_read(AddrErrSyndrome, syndrome);
    expect_read(AddrErrLost, 32'(lost_model));
    for (int counter = 0; counter < 6; counter++) begin
      expect_read(AddrErrCount + 12'(4 * counter), 32'(count_model[counter]));
    end
    expect_read(AddrIrqStatus, 32'(irq_status_model));
    check(irq === |(irq_status_model & irq_enable_model), "irq_o differs from its registers");
  endtask

  task automatic quiet_errors();
    err_on = 1'b0;
    repeat (ErrorLag) @(negedge clk);
  endtask

  task automatic single_error(int slice, err_kind_e kind);
    // One event from one slice, driven for one cycle outside the random source
    err_rate = 0;
    lost_rate = 0;
    err_on = 1'b0;
    @(negedge clk);
    #1;
    err_evt[slice].valid = 1'b1;
    err_evt[slice].kind = kind;
    err_evt[slice].set = SET_W'($urandom());
    err_evt[slice].way = WAY_W'($urandom());
    err_evt[slice].line = {2'($urandom()), 32'($urandom())};
    err_evt[slice].syndrome = 8'($urandom());
    count_model[counter_of(kind)]++;
    irq_status_model[counter_of(kind)] = 1'b1;
    if (!log_valid_model) begin
      log_valid_model = 1'b1;
      log_model = err_evt[slice];
      log_slice_model = slice;
    end else begin
      lost_model++;
      overflow_model = 1'b1;
    end
    repeat (ErrorLag) @(negedge clk);
  endtask

  task automatic clear_log();
    apb_write(AddrErrInfo, 32'h1, 4'h1);
    log_valid_model = 1'b0;
    overflow_model = 1'b0;
    lost_model = 0;
  endtask

  task automatic test_errors();
    // Fatal kinds raise the interrupt with the reset enables, the others do not
    check_error_registers();
    single_error(NumSlices - 1, ERR_DATA_CE);
    check_error_registers();
    check(!irq, "a correctable error raised the interrupt with the reset enables");
    clear_log();
    check_error_registers();
    apb_write(AddrIrqStatus, 32'hFF);
    irq_status_model = '0;
    single_error(0, ERR_WB_RESP);
    check_error_registers();
    check(irq, "no interrupt for a write-back error with the reset enables");
    apb_write(AddrIrqStatus, 32'hFF);
    irq_status_model = '0;
    single_error(NumSlices - 1, ERR_TAG_UE);
    check_error_registers();
    check(irq, "no interrupt for a tag UE with the reset enables");
    clear_log();

    // Random bursts from every slice, several in one cycle
    for (int round = 0; round < 80; round++) begin
      err_rate = (round % 4 == 0) ? 60 : $urandom_range(1, 20);
      lost_rate = (round % 3 == 0) ? 0 : $urandom_range(20);
      err_on = 1'b1;
      repeat ($urandom_range(1, 40)) @(negedge clk);
      quiet_errors();
      check_error_registers();
      if ($urandom_range(2) == 0) begin
        clear_log();
        check_error_registers();
      end
      if ($urandom_range(2) == 0) begin
        logic [31:0] wdata;
        wdata = $urandom();
        apb_write(AddrIrqStatus, wdata, 4'($urandom()) | 4'h1);
        irq_status_model &= ~wdata[7:0];
      end
      if ($urandom_range(3) == 0) begin
        logic [31:0] wdata;
        wdata = $urandom();
        apb_write(AddrIrqEnable, wdata, 4'h1);
        irq_enable_model = wdata[7:0];
      end
      // A write to the log that leaves VALID at 0 changes nothing
      if ($urandom_range(3) == 0) apb_write(AddrErrInfo, $urandom() & 32'hFFFF_FFFE);
      check_error_registers();
    end
    check(err_events > 100 * NumSlices && crowded_cycles > 50 && lost_total > 100, $sformatf(
          "only %0d error events, %0d cycles with several, %0d lost",
          err_events,
          crowded_cycles,
          lost_total
          ));
    $display("errors: %0d events, %0d cycles with several, %0d lost", err_events, crowded_cycles,
             lost_total);
  endtask
