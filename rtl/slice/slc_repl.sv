// Victim choice inside the requester's way mask: invalid, then dead, then masked tree PLRU.
module slc_repl
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
(
  input  logic [WAYS-1:0]   valid_i,
  input  logic [WAYS-1:0]   dead_i,
  input  logic [WAYS-1:0]   fill_pending_i,
  input  logic [WAYS-1:0]   mask_i,
  input  logic [PLRU_W-1:0] plru_i,
  output logic              found_o,
  output logic [WAYS-1:0]   select_o,   // one-hot victim
  output logic [WAY_W-1:0]  way_o
);

  localparam int unsigned Nodes = 2 * WAYS - 1;

  logic [WAYS-1:0]   candidate;
  logic [WAYS-1:0]   invalid;
  logic [WAYS-1:0]   dead;
  logic [WAYS-1:0]   invalid_first;
  logic [WAYS-1:0]   dead_first;
  logic [WAYS-1:0]   plru_pick;
  logic [Nodes-1:0]  any;    // heap of subtree candidate flags, leaves at WAYS-1 and up
  logic [WAYS-2:0]   upper;  // walk turns to the upper subtree at this node

  assign candidate = mask_i & ~fill_pending_i;
  assign invalid   = candidate & ~valid_i;
  assign dead      = candidate & valid_i & dead_i;

  // LOWEST INVALID AND DEAD WAYS
  always_comb begin
    logic below_invalid;
    logic below_dead;
    below_invalid = 1'b0;
    below_dead    = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      invalid_first[way] = invalid[way] && !below_invalid;
      dead_first[way]    = dead[way] && !below_dead;
      below_invalid      = below_invalid || invalid[way];
      below_dead         = below_dead || dead[way];
    end
  end

  // SUBTREE FLAGS
  always_comb begin
    any = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      any[WAYS-1+way] = candidate[way];
    end
    for (int node = WAYS - 2; node >= 0; node--) begin
      any[node] = any[2*node+1] | any[2*node+2];
    end
  end

  // MASKED PLRU WALK
  // A side with no candidate is never entered, so the walk follows the PLRU bit only
  // where both subtrees hold candidates. Every node decides at once, and a leaf is picked
  // when each turn on its path leads to it, which keeps the walk flat.
  always_comb begin
    for (int unsigned node = 0; node < WAYS - 1; node++) begin
      upper[node] = !any[2*node+1] || (any[2*node+2] && plru_i[node]);
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      int unsigned node;
      logic        turn;
      plru_pick[way] = 1'b1;
      node = 0;
      for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
        turn = way[WAY_W-1-level];
        plru_pick[way] &= (upper[node] == turn);
        node = 2 * node + 1 + int'(turn);
      end
    end
  end

  // CHOICE
  assign found_o  = |candidate;
  assign select_o = (|invalid) ? invalid_first :
                    (|dead)    ? dead_first    : plru_pick;

  always_comb begin
    way_o = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (select_o[way]) way_o |= WAY_W'(way);
    end
  end

endmodule
