  // EPOCH GENERATOR MODEL
  // Follows the partition notes cycle by cycle. An epoch lasts 2^EPOCH_LOG2
  // cycles from the first cycle in which it is visible, unless its step is
  // held. A pass start counts for the hold only from the second cycle after
  // the previous step of the partition.
  logic [PARTS-1:0][EPOCH_W-1:0] model_epoch;
  logic [PARTS-1:0]              model_armed;
  longint                        model_elapsed [PARTS];  // cycles of the epoch before this one
  int unsigned                   model_steps [PARTS];
  longint                        model_last_step [PARTS];
  logic [NumSlices-1:0]          model_started [PARTS];
  int unsigned                   steps_taken;
  int unsigned                   steps_held;
  int unsigned                   starts_ignored;
  int unsigned                   restarts;
  longint                        now;  // number of the cycle that ends at the next rising edge

  always @(negedge clk) now = cycle;

  function automatic bit model_due(int part);
    return tables.entry[part].decay &&
           (model_elapsed[part] + 1 >= (longint'(1) << tables.entry[part].epoch_log2));
  endfunction

  function automatic bit model_steps_now(int part);
    return model_due(part) && (&model_started[part]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        model_epoch[part] = '0;
        model_armed[part] = 1'b0;
        model_elapsed[part] = 0;
        model_steps[part] = 0;
        model_last_step[part] = -10;
        model_started[part] = '1;
      end
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        bit          step;
        bit          decay_now;
        bit          decay_next;
        logic [4:0]  log2_now;
        logic [4:0]  log2_next;
        decay_now = tables.entry[part].decay;
        log2_now  = tables.entry[part].epoch_log2;
        decay_next = shadow_model[part][16];
        log2_next  = shadow_model[part][28:24];
        step = model_steps_now(part);

        // Pass starts
        for (int slice = 0; slice < NumSlices; slice++) begin
          if (pass_start[slice] && decay_now && now <= model_last_step[part] + 1) begin
            starts_ignored++;
          end
        end
        if (step) begin
          model_started[part] = '0;
        end else begin
          for (int slice = 0; slice < NumSlices; slice++) begin
            if (pass_start[slice] && now >= model_last_step[part] + 2) begin
              model_started[part][slice] = 1'b1;
            end
          end
        end

        // Step or count
        if (model_due(part) && !step) steps_held++;
        if (step) begin
          steps_taken++;
          model_epoch[part]++;
          model_elapsed[part] = 0;
          model_last_step[part] = now;
          if (model_steps[part] < 3) model_steps[part]++;
          if (model_steps[part] == 3) model_armed[part] = 1'b1;
        end else if (decay_now) begin
          model_elapsed[part]++;
        end else begin
          model_elapsed[part] = 0;
        end

        // Commit
        if (commit && decay_next && (!decay_now || log2_next != log2_now)) begin
          restarts++;
          model_elapsed[part] = 0;
          model_steps[part] = 0;
          model_armed[part] = 1'b0;
        end else if (commit && !decay_next && decay_now) begin
          model_elapsed[part] = 0;
          model_steps[part] = 0;
          model_armed[part] = 1'b0;
        end
      end
    end
  end

  // PASS START SOURCE
  typedef enum int {
    PASSES_OFF,
    PASSES_REGULAR,
    PASSES_AT_STEPS  // pulses in step cycles and the cycles after them, rare regular passes
  } pass_mode_e;

  pass_mode_e  pass_mode;
  int unsigned pass_period;
  int unsigned pass_jitter;
  int          starved_slice;
  longint      starve_until;
  longint      next_pass [NumSlices];

  always @(negedge clk) begin
    logic [NumSlices-1:0] starts;
    bit                   near_step;
    starts = '0;
    near_step = 1'b0;
    for (int part = 0; part < PARTS; part++) begin
      if (model_steps_now(part) || model_last_step[part] == longint'(cycle) - 1) near_step = 1'b1;
    end
    if (slices_active() && pass_mode != PASSES_OFF) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (longint'(cycle) >= next_pass[slice]) begin
          starts[slice] = 1'b1;
          next_pass[slice] = longint'(cycle) + pass_period + $urandom_range(pass_jitter);
        end
        if (pass_mode == PASSES_AT_STEPS && near_step && $urandom_range(1) == 0) begin
          starts[slice] = 1'b1;
        end
        if (slice == starved_slice && longint'(cycle) < starve_until) starts[slice] = 1'b0;
      end
    end
    pass_start = starts;
  end

  task automatic set_passes(pass_mode_e mode, int unsigned period, int unsigned jitter);
    pass_mode = mode;
    pass_period = period;
    pass_jitter = jitter;
    for (int slice = 0; slice < NumSlices; slice++) begin
      next_pass[slice] = longint'(cycle) + $urandom_range(period);
    end
  endtask

  // Cycles in which the visible epoch of a partition changed
  longint epoch_changes [PARTS][$];
  longint armed_rises [PARTS][$];
  logic [PARTS-1:0][EPOCH_W-1:0] epoch_seen;
  logic [PARTS-1:0]              armed_seen;

  always @(negedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      if (rst_n && tables.epoch[part] !== epoch_seen[part]) epoch_changes[part].push_back(cycle);
      if (rst_n && tables.armed[part] && !armed_seen[part]) armed_rises[part].push_back(cycle);
    end
    epoch_seen = tables.epoch;
    armed_seen = tables.armed;
  end

  task automatic epoch_commit(int part, bit decay, int log2);
    part_write(part, {3'b000, 5'(log2), 7'b0, decay, 16'hFFFF}, 4'b1100);
    commit_and_check(32'h1, 4'h1);
  endtask

  task automatic test_epochs();
    longint commit_cycle;
    starved_slice = -1;
    starve_until = 0;

    // Regular passes: an epoch of exactly 2^12 cycles, armed by the third step
    set_passes(PASSES_REGULAR, 200, 50);
    repeat (50) @(negedge clk);
    epoch_commit(3, 1'b1, 12);
    commit_cycle = last_access;
    epoch_changes[3].delete();
    armed_rises[3].delete();
    repeat (4 * 4096 + 20) @(negedge clk);
    if (HasDecay) begin
      check(epoch_changes[3].size() == 4, $sformatf(
            "%0d steps in four epochs", epoch_changes[3].size()));
      foreach (epoch_changes[3][index]) begin
        check(epoch_changes[3][index] == commit_cycle + 1 + 4096 * (index + 1), $sformatf(
              "step %0d seen in cycle %0d, commit in cycle %0d",
              index,
              epoch_changes[3][index],
              commit_cycle
              ));
      end
      check(
        armed_rises[3].size() == 1 && epoch_changes[3].size() >= 3 &&
            armed_rises[3][0] == epoch_changes[3][2],
        "armed not set by the third step");
    end else begin
      check(epoch_changes[3].size() == 0 && tables.armed === '0, "slc2 epochs moved");
    end

    // A commit that leaves the settings alone does not touch the generator
    epoch_changes[3].delete();
    repeat (1000) @(negedge clk);
    part_write(3, 32'h0000_00F0, 4'b0001);
    commit_and_check(32'h1, 4'h1);
    repeat (4096) @(negedge clk);
    if (HasDecay) begin
      check(epoch_changes[3].size() == 1 && epoch_changes[3][0] == commit_cycle + 1 + 4096 * 5,
            "unchanged commit moved the step");
      check(tables.armed[3], "unchanged commit cleared armed");
    end

    // A starved slice holds the step, and only that partition's epoch stretches
    epoch_changes[3].delete();
    starved_slice = $urandom_range(NumSlices - 1);
    starve_until = longint'(cycle) + 2 * 4096 + 1500;
    repeat (4 * 4096) @(negedge clk);
    starved_slice = -1;
    if (HasDecay) check(steps_held > 1000, "the starved slice never held a step");

    // Random settings, commits and pass patterns
    for (int round = 0; round < 24; round++) begin
      unique case ($urandom_range(
        3
      ))
        0: set_passes(PASSES_REGULAR, 3000 + $urandom_range(2000), 1500);
        1: set_passes(PASSES_AT_STEPS, 9000, 4000);
        2: set_passes(PASSES_REGULAR, 100, 4000);
        default: set_passes(PASSES_OFF, 0, 0);
      endcase
      if ($urandom_range(2) == 0) begin
        starved_slice = $urandom_range(NumSlices - 1);
        starve_until = longint'(cycle) + $urandom_range(8000);
      end
      for (int change = 0; change < 1 + $urandom_range(3); change++) begin
        int part;
        part = $urandom_range(5);
        unique case ($urandom_range(
          4
        ))
          0: epoch_commit(part, 1'b0, 12);
          1: epoch_commit(part, 1'b1, 13);
          2: begin
            // Settings left as they are
            part_write(part, $urandom(), 4'b0011);
            commit_and_check(32'h1, 4'h1);
          end
          default: epoch_commit(part, 1'b1, 12);
        endcase
        repeat ($urandom_range(4000)) @(negedge clk);
      end
      repeat (2000 + $urandom_range(9000)) @(negedge clk);
    end
    if (HasDecay) begin
      check(steps_taken > 60, $sformatf("only %0d steps", steps_taken));
      check(starts_ignored > 0, "no pass start fell next to a step");
      check(restarts > 10, "too few restarting commits");
    end else begin
      check(tables.epoch === '0 && tables.armed === '0, "slc2 epochs moved");
    end
    $display("epochs: %0d steps, %0d held cycles, %0d pass starts next to a step, %0d restarts",
             steps_taken, steps_held, starts_ignored, restarts);
  endtask
