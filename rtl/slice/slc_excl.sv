// Exclusive reservation table of the slice commit point.
module slc_excl
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES    = 8,
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // Op in T4. The lowest SLICE_BITS bits of a line follow from the others within a slice.
  input  logic [PORT_W-1:0]   port_i,
  input  logic [S_ID_W-1:0]   id_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  line_addr_t          line_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                live_o,         // reservation of this port and ID on this line

  // Commit
  input  logic                set_valid_i,    // exclusive read committed
  input  logic                clear_valid_i   // write committed
);

  `include "slc_assert.svh"

  // The lowest SLICE_BITS bits of a line are not stored or compared.
  localparam int unsigned KeyW = LA_W - SLICE_BITS;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [S_ID_W-1:0] id;
    logic [KeyW-1:0]   key;
  } reservation_t;

  // The table is kept in age order by position, entry 0 the youngest. Writes clear entries
  // in place, so free entries may sit between valid ones.
  logic         [ENTRIES-1:0] valid_q;
  reservation_t [ENTRIES-1:0] table_q;
  logic         [KeyW-1:0]    key;
  logic         [ENTRIES-1:0] owner_match;
  logic         [ENTRIES-1:0] line_match;

  assign key = line_i[LA_W-1:SLICE_BITS];

  // LOOKUP
  // One compare per entry and field serves the check of an exclusive write, the entry an
  // exclusive read replaces and the entries a write clears.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owner_match[entry] = valid_q[entry] && (table_q[entry].port == port_i) &&
                           (table_q[entry].id == id_i);
      line_match[entry]  = table_q[entry].key == key;  // a free entry stays free when cleared
    end
  end

  assign live_o = |(owner_match & line_match);

  // ENTRY AN EXCLUSIVE READ REPLACES
  // The entry of the same port and ID, else the youngest free entry, else the oldest. The new
  // reservation enters at entry 0 and the younger entries move one place down over it.
  logic [ENTRIES-1:0] free_first;
  logic [ENTRIES-1:0] stop;
  logic [ENTRIES-1:0] shift;

  assign free_first = ~valid_q & (valid_q + 1'b1);

  always_comb begin
    if (|owner_match) begin
      stop = owner_match;
    end else if (!(&valid_q)) begin
      stop = free_first;
    end else begin
      stop = ENTRIES'(1) << (ENTRIES - 1);
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      shift[entry] = set_valid_i && ((stop >> entry) != '0);
    end
  end

  // UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (set_valid_i) begin
      valid_q[0] <= 1'b1;
      for (int unsigned entry = 1; entry < ENTRIES; entry++) begin
        if (shift[entry]) valid_q[entry] <= valid_q[entry-1];
      end
    end else if (clear_valid_i) begin
      valid_q <= valid_q & ~line_match;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift[0]) table_q[0] <= '{port: port_i, id: id_i, key: key};
    for (int unsigned entry = 1; entry < ENTRIES; entry++) begin
      if (shift[entry]) table_q[entry] <= table_q[entry-1];
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(set_or_clear_a, !(set_valid_i && clear_valid_i))
  `SLC_ASSERT(owner_unique_a, $onehot0(owner_match))
  `SLC_ASSERT(one_stop_a, set_valid_i |-> $onehot(stop))
  // verilog_format: on

endmodule
