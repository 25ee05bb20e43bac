// WALKER EVENTS
package tb_walk_pkg;

  localparam int MAX_SLICES = 8;

  // Per slice, in order
  longint offer_cycle[MAX_SLICES][$];  // first offer of the walk step of set 0
  longint take_cycle[MAX_SLICES][$];  // cycle the tag pipeline took that step
  longint late_cycle[MAX_SLICES][$];  // walk_late_o pulses

  // Every walk step the tag pipeline took, until its commit
  typedef struct {
    int     set;
    longint first_offer;  // first cycle on the channel since the previous walk step was taken
    longint take;
  } walk_take_t;

  walk_take_t walk_taken[MAX_SLICES][$];
  longint walk_wait_longest[MAX_SLICES];  // offer to take, over every walk step

  // Cycles that the walk step of set 0 spent waiting at the tag pipeline, per pass
  typedef struct {
    longint first_seen;  // first cycle the step reached the tag pipeline
    longint first_urgent;  // first cycle the step was offered urgent, -1 if never
    int     withheld;  // not offered to the tag pipeline while the walker offered it
    int     urgent;  // offered urgent and not taken
    int     data_held;  // data_ready_i low
    int     install;  // an install was offered
    int     request;  // a new request was offered
  } set0_wait_t;

  set0_wait_t set0_wait[MAX_SLICES][$];

  // Slice index from the instance path, g_slice[N] in the top level
  function automatic int path_slice(string path);
    for (int i = 0; i + 8 < path.len(); i++) begin
      if (path.substr(i, i + 7) == "g_slice[") begin
        int value;
        value = 0;
        for (int j = i + 8; j < path.len() && path[j] != "]"; j++)
        value = value * 10 + (path[j] - "0");
        return value;
      end
    end
    return -1;
  endfunction

endpackage

// PROBE
module tb_walk_probe
  import slc_pkg::*;
  import tb_pkg::cycle;
  import tb_walk_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      maint_valid_i,
  input logic      maint_ready_i,
  input maint_op_t maint_i,
  input logic      walk_late_i
);

  int slice;
  bit offered;  // the walk step of set 0 is on the channel and not yet taken
  longint step_offer;  // first offer of the next walk step, -1 before it shows

  initial slice = path_slice($sformatf("%m"));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered <= 0;
      step_offer = -1;
      if (slice >= 0) walk_taken[slice].delete();
    end else begin
      if (slice >= 0 && maint_valid_i && maint_i.op == OP_WALK && maint_i.set == '0) begin
        if (!offered) offer_cycle[slice].push_back(cycle);
        offered <= !maint_ready_i;
        if (maint_ready_i) take_cycle[slice].push_back(cycle);
      end

      // Any walk step
      if (slice >= 0 && maint_valid_i && maint_i.op == OP_WALK) begin
        if (step_offer < 0) step_offer = cycle;
        if (maint_ready_i) begin
          walk_taken[slice].push_back('{set: int'(maint_i.set), first_offer: step_offer,
                                      take: cycle});
          if (cycle - step_offer > walk_wait_longest[slice])
            walk_wait_longest[slice] = cycle - step_offer;
          step_offer = -1;
        end
      end
      if (slice >= 0 && walk_late_i) late_cycle[slice].push_back(cycle);
    end
  end

endmodule

bind slc_maint tb_walk_probe u_walk_probe (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .maint_valid_i(maint_valid_o),
  .maint_ready_i(maint_ready_i),
  .maint_i      (maint_o),
  .walk_late_i  (walk_late_o)
);

// TAG PIPELINE SIDE
// Why the walk step of set 0 waits: withheld by the slice, held at T4, or behind installs
module tb_tagpipe_walk_probe
  import slc_pkg::*;
  import tb_pkg::cycle;
  import tb_walk_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      maint_valid_i,
  input logic      maint_ready_i,
  input maint_op_t maint_i,
  input logic      install_valid_i,
  input logic      req_valid_i,
  input logic      data_ready_i
);

  int         slice;
  bit         waiting;
  set0_wait_t wait_now;

  initial slice = path_slice($sformatf("%m"));

  always @(posedge clk_i) begin
    if (rst_ni && slice >= 0) begin
      if (maint_valid_i && maint_i.op == OP_WALK && maint_i.set == '0 && !waiting) begin
        waiting = 1;
        wait_now = '{first_seen: cycle, first_urgent: -1, default: 0};
      end
      if (waiting) begin
        if (!maint_valid_i) wait_now.withheld++;
        else if (!maint_ready_i && maint_i.urgent) wait_now.urgent++;
        if (maint_valid_i && maint_i.urgent && wait_now.first_urgent < 0)
          wait_now.first_urgent = cycle;
        if (!data_ready_i) wait_now.data_held++;
        if (install_valid_i) wait_now.install++;
        if (req_valid_i) wait_now.request++;
        if (maint_valid_i && maint_ready_i && maint_i.op == OP_WALK && maint_i.set == '0) begin
          set0_wait[slice].push_back(wait_now);
          waiting = 0;
        end
      end
    end
  end

endmodule

bind slc_tagpipe tb_tagpipe_walk_probe u_walk_probe (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .maint_valid_i  (maint_valid_i),
  .maint_ready_i  (maint_ready_o),
  .maint_i        (maint_i),
  .install_valid_i(install_valid_i),
  .req_valid_i    (req_valid_i),
  .data_ready_i   (data_ready_i)
);
