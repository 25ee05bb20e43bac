// slc_slice_err alone: error bursts from one to four sources against a model of the source queues.
module tb_slice_err;
  import slc_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned DrainCycles = 150;
  localparam int unsigned WatchdogCycles = 100_000;

  typedef struct {
    int unsigned source;
    int unsigned arrival;
    err_evt_t    value;
    int          seen_at;  // cycle on err_evt_o, -1 while not seen
  } sent_t;

  // DUT SIGNALS
  logic                   clk;
  logic                   rst_n;
  err_evt_t [Sources-1:0] evt_in;
  err_evt_t               evt_out;
  logic [2:0]             lost;

  slc_slice_err #(
    .SOURCES(Sources),
    .DEPTH  (Depth)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .evt_i  (evt_in),
    .evt_o  (evt_out),
    .lost_o (lost)
  );

  // STATE
  sent_t       sent [$];
  int          sent_index [longint];  // by source and sequence number
  int unsigned next_sequence [Sources];
  int unsigned rate [Sources];        // percent of cycles with an event
  int          lost_at [int];
  int          seen_at_cycle [int];   // sent index shown in a cycle
  int unsigned cycles;
  int unsigned errors;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    if (cycles > WatchdogCycles) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // SOURCES
  // The line field carries the source and a sequence number, so every event on the output
  // names the one it must be.
  function automatic err_evt_t make_event(int unsigned source);
    err_evt_t value;
    value.valid    = 1'b1;
    value.kind     = err_kind_e'($urandom_range(1, 6));
    value.set      = SET_W'($urandom);
    value.way      = WAY_W'($urandom);
    value.line     = line_addr_t'({2'(source), 32'(next_sequence[source])});
    value.syndrome = 8'($urandom);
    return value;
  endfunction

  always @(negedge clk) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      evt_in[source] = '0;
      if (rst_n && $urandom_range(0, 99) < rate[source]) begin
        evt_in[source] = make_event(source);
        sent_index[longint'(evt_in[source].line)] = sent.size();
        sent.push_back('{source: source, arrival: cycles, value: evt_in[source], seen_at: -1});
        next_sequence[source]++;
      end
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      lost_at[cycles] = lost;
      if (evt_out.valid) begin
        longint key;
        key = longint'(evt_out.line);
        if (!sent_index.exists(key)) begin
          fail($sformatf("event with line %h was never sent", evt_out.line));
        end else if (sent[sent_index[key]].seen_at >= 0) begin
          fail($sformatf("event with line %h shown twice", evt_out.line));
        end else begin
          if (evt_out != sent[sent_index[key]].value) begin
            fail($sformatf("event with line %h has other fields than were sent", evt_out.line));
          end
          sent[sent_index[key]].seen_at = cycles;
          seen_at_cycle[cycles] = sent_index[key];
        end
      end
    end
    cycles++;
  end

  // PHASE CHECK
  // An event is granted two cycles before it is shown. It is queued when fewer than Depth
  // earlier events of its source arrived and were not granted before its own cycle, and it is
  // dropped otherwise. The loss count of each cycle gives the drops of the cycle before.
  typedef struct {
    int drops;
    int reported;
  } phase_result_t;

  function automatic phase_result_t check_phase(string name, int unsigned first, int unsigned last);
    phase_result_t result;
    int            drops_at [int];
    bit            pending [Sources][int];
    bit            granted [Sources][int];
    int            reported;
    result = '{drops: 0, reported: 0};

    // Queue rule and order of each source
    for (int unsigned source = 0; source < Sources; source++) begin
      int grants[$];
      int last_seen;
      last_seen = -1;
      foreach (sent[index]) begin
        int  occupancy;
        int  grant;
        bit  queued;
        if (sent[index].source != source || sent[index].arrival < first ||
            sent[index].arrival > last) begin
          continue;
        end
        occupancy = 0;
        for (int earlier = grants.size() - 1; earlier >= 0; earlier--) begin
          if (grants[earlier] < int'(sent[index].arrival)) break;
          occupancy++;
        end
        queued = sent[index].seen_at >= 0;
        if (queued != (occupancy < Depth)) begin
          fail($sformatf(
               "%s: source %0d event of cycle %0d %s with %0d queued before it",
               name,
               source,
               sent[index].arrival,
               queued ? "shown" : "dropped",
               occupancy
               ));
        end
        if (!queued) begin
          drops_at[sent[index].arrival]++;
          result.drops++;
          continue;
        end
        grant = sent[index].seen_at - 2;
        if (grant <= int'(sent[index].arrival)) begin
          fail($sformatf(
               "%s: source %0d event of cycle %0d shown in cycle %0d",
               name,
               source,
               sent[index].arrival,
               sent[index].seen_at
               ));
        end
        if (sent[index].seen_at <= last_seen) begin
          fail($sformatf("%s: source %0d events shown out of order", name, source));
        end
        last_seen = sent[index].seen_at;
        grants.push_back(grant);
        granted[source][grant] = 1'b1;
        for (int cycle = sent[index].arrival + 1; cycle <= grant; cycle++) begin
          pending[source][cycle] = 1'b1;
        end
      end
    end

    // One grant in every cycle with a queued event, and round-robin service
    for (int cycle = first; cycle <= last + DrainCycles; cycle++) begin
      bit any_pending;
      any_pending = 1'b0;
      for (int unsigned source = 0; source < Sources; source++) begin
        bit waited;
        any_pending |= pending[source].exists(cycle);
        waited = 1'b1;
        for (int offset = 0; offset < Sources; offset++) begin
          waited &= pending[source].exists(cycle + offset) &&
            !granted[source].exists(cycle + offset);
        end
        if (waited) begin
          fail($sformatf(
               "%s: source %0d waited %0d cycles from cycle %0d", name, source, Sources, cycle));
        end
      end
      if (any_pending && !seen_at_cycle.exists(cycle + 2)) begin
        fail($sformatf("%s: no grant in cycle %0d with events queued", name, cycle));
      end
    end

    // Loss counts
    for (int cycle = first; cycle <= last + DrainCycles; cycle++) begin
      int expected;
      expected = drops_at.exists(cycle - 1) ? drops_at[cycle - 1] : 0;
      reported = lost_at.exists(cycle) ? lost_at[cycle] : 0;
      if (reported != expected) begin
        fail($sformatf(
             "%s: loss count %0d in cycle %0d for %0d drops in the cycle before",
             name,
             reported,
             cycle,
             expected
             ));
      end
      result.reported += reported;
    end
    $display("%s: %0d dropped, %0d reported lost", name, result.drops, result.reported);
    return result;
  endfunction

  // Sources fire at the given rates for a number of cycles, then the queues drain. Rates
  // change just after a falling edge, so they apply from the next cycle.
  task automatic run_phase(string name, int unsigned rates[Sources], int unsigned length,
                           output phase_result_t result);
    int unsigned first;
    int unsigned last;
    @(negedge clk);
    #1;
    first = cycles + 1;
    rate  = rates;
    repeat (length) @(negedge clk);
    #1;
    rate = '{default: 0};
    last = cycles;
    repeat (DrainCycles + 3) @(negedge clk);
    for (int cycle = last + DrainCycles - 20; cycle <= last + DrainCycles; cycle++) begin
      if ((lost_at.exists(cycle) && lost_at[cycle]) || seen_at_cycle.exists(cycle)) begin
        fail($sformatf("%s: output still busy %0d cycles after the phase", name, cycle - last));
        break;
      end
    end
    result = check_phase(name, first, last);
  endtask

  // STIMULUS
  initial begin
    phase_result_t result;
    rate   = '{default: 0};
    evt_in = '0;
    cycles = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(negedge clk);
    #1;
    rst_n = 1'b1;

    // One source in every cycle is moved as it arrives.
    run_phase("one source", '{0, 0, 100, 0}, 300, result);
    if (result.drops != 0) fail("a single source lost events");

    // Two sources in every cycle fill both queues and drop about one event per cycle.
    run_phase("two sources", '{100, 0, 0, 100}, 60, result);
    if (result.drops == 0) fail("two full-rate sources lost nothing");

    // Random rates of one to 1.65 events per cycle in all
    run_phase("light random", '{25, 25, 25, 25}, 3000, result);
    run_phase("heavy random", '{40, 40, 40, 40}, 3000, result);
    run_phase("uneven random", '{90, 10, 60, 5}, 3000, result);

    // Three sources for a short burst
    run_phase("three sources", '{100, 100, 0, 100}, 12, result);
    if (result.drops == 0) fail("three full-rate sources lost nothing");

    // All four sources in every cycle drop up to three events per cycle.
    run_phase("four sources", '{100, 100, 100, 100}, 100, result);
    if (result.drops < 100) fail("the four-source burst dropped fewer than 100 events");

    // Counting goes on after the burst.
    run_phase("after the burst", '{100, 0, 100, 0}, 60, result);

    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
