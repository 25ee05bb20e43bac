// Exclusive reservation table of the slice commit point.
module slc_excl
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = 8,
  localparam int unsigned IndexW = $clog2(ENTRIES)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // Lookup at T3
  input  logic [PORT_W-1:0]   lookup_port_i,
  input  logic [S_ID_W-1:0]   lookup_id_i,
  input  line_addr_t          lookup_line_i,
  output logic [ENTRIES-1:0]  lookup_match_o,

  // Commit
  input  logic                set_valid_i,    // exclusive read committed
  input  logic                clear_valid_i,  // write committed
  input  logic [PORT_W-1:0]   port_i,
  input  logic [S_ID_W-1:0]   id_i,
  input  line_addr_t          line_i,
  output logic [ENTRIES-1:0]  changed_o       // entries rewritten or cleared this cycle
);

  `include "slc_assert.svh"

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [S_ID_W-1:0] id;
    line_addr_t        line;
  } reservation_t;

  logic         [ENTRIES-1:0]              valid_q, valid_d;
  reservation_t [ENTRIES-1:0]              table_q;
  logic         [ENTRIES-1:0][ENTRIES-1:0] older_q;  // [i][j]: i was set before j
  logic         [ENTRIES-1:0]              owner_match;
  logic         [ENTRIES-1:0]              line_match;
  logic         [ENTRIES-1:0]              oldest;
  logic         [ENTRIES-1:0]              free;
  logic         [ENTRIES-1:0]              target;
  logic         [IndexW-1:0]               target_index;

  // LOOKUP
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lookup_match_o[entry] = valid_q[entry] && (table_q[entry].port == lookup_port_i) &&
                              (table_q[entry].id == lookup_id_i) &&
                              (table_q[entry].line == lookup_line_i);
    end
  end

  // ENTRY FOR AN EXCLUSIVE READ
  // The entry of the same port and ID is reused; otherwise a free one, else the oldest.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owner_match[entry] = valid_q[entry] && (table_q[entry].port == port_i) &&
                           (table_q[entry].id == id_i);
      line_match[entry]  = valid_q[entry] && (table_q[entry].line == line_i);
      oldest[entry]      = valid_q[entry];
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (other != entry && valid_q[other] && older_q[other][entry]) oldest[entry] = 1'b0;
      end
    end
    free = ~valid_q;
  end

  always_comb begin
    logic [ENTRIES-1:0] pick;
    if (|owner_match) begin
      pick = owner_match;
    end else if (|free) begin
      pick = free;
    end else begin
      pick = oldest;
    end
    target       = pick & ~(pick - 1'b1);
    target_index = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (target[entry]) target_index = IndexW'(entry);
    end
  end

  // UPDATE
  always_comb begin
    valid_d   = valid_q;
    changed_o = '0;
    if (set_valid_i) begin
      valid_d[target_index]   = 1'b1;
      changed_o[target_index] = 1'b1;
    end
    if (clear_valid_i) begin
      valid_d   = valid_q & ~line_match;
      changed_o = line_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_valid_i) begin
      table_q[target_index] <= '{port: port_i, id: id_i, line: line_i};
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        older_q[entry][target_index] <= 1'b1;
        older_q[target_index][entry] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  `SLC_ASSERT(set_or_clear_a, !(set_valid_i && clear_valid_i))
  `SLC_ASSERT(owner_unique_a, $onehot0(owner_match))
  `SLC_ASSERT(target_onehot_a, set_valid_i |-> $onehot(target))

endmodule
