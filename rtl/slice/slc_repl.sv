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
  output logic [WAY_W-1:0]  way_o
);

  localparam int unsigned Nodes = 2 * WAYS - 1;

  logic [WAYS-1:0]  candidate;
  logic [WAYS-1:0]  invalid;
  logic [WAYS-1:0]  dead;
  logic [WAY_W-1:0] invalid_way;
  logic [WAY_W-1:0] dead_way;
  logic [WAY_W-1:0] plru_way;
  logic [Nodes-1:0] any;  // heap of subtree candidate flags, leaves at WAYS-1 and up

  assign candidate = mask_i & ~fill_pending_i;
  assign invalid   = candidate & ~valid_i;
  assign dead      = candidate & valid_i & dead_i;

  // LOWEST INVALID AND DEAD WAYS
  always_comb begin
    invalid_way = '0;
    dead_way    = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (invalid[way]) invalid_way = WAY_W'(way);
      if (dead[way]) dead_way = WAY_W'(way);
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
  // where both subtrees hold candidates.
  always_comb begin
    int unsigned node;
    logic        upper;
    node = 0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      if (!any[2*node+1]) begin
        upper = 1'b1;
      end else if (!any[2*node+2]) begin
        upper = 1'b0;
      end else begin
        upper = plru_i[node];
      end
      node = 2 * node + 1 + int'(upper);
    end
    plru_way = WAY_W'(node - (WAYS - 1));
  end

  assign found_o = |candidate;
  assign way_o   = (|invalid) ? invalid_way :
                   (|dead)    ? dead_way    : plru_way;

endmodule
