// Request field table of the tag pipeline: the fields of a request that only its commit record
// and its data op read wait here, indexed by the request's slot, instead of riding T1-T4.
module slc_tagpipe_fields
  import slc_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // Issue of a new request at T0
  output logic [SLOT_W-1:0]  read_slot_o,    // slot a new read takes
  input  logic               store_i,        // a new request issues
  input  logic [SLOT_W-1:0]  store_slot_i,   // its slot, a read slot or its write data buffer line
  input  req_fields_t        store_fields_i,
  input  logic               take_read_i,    // the new request is a read and takes read_slot_o

  // Read for the op in T3
  input  logic               read_i,
  input  logic [SLOT_W-1:0]  read_slot_i,
  output req_fields_t        fields_o,       // valid in the cycle after a read

  // Critical beat of the read in T3, from flops
  input  logic [SLOT_W-2:0]  crit_slot_i,    // read slot without its top bit
  output logic               crit_beat_o,

  // A read committed without parking gives its slot back.
  input  logic               release_i,
  input  logic [SLOT_W-1:0]  release_slot_i
);

  `include "slc_assert.svh"

  localparam int unsigned ReadSlots = 1 << (SLOT_W - 1);
  localparam int unsigned ReadW = SLOT_W - 1;

  // READ SLOTS
  // Slots 0 to 15 are the lines of the write data buffer, which a write holds until its data
  // op is done, long after its commit. A read takes one of the upper 16 slots at issue and
  // gives it back at its commit, so a parked read keeps its slot. The park credit of T0
  // allows at most 16 requests that are parked or in T1-T4, so a slot is always free when a
  // new read issues.
  logic [ReadSlots-1:0] free_q;
  logic [ReadW-1:0]     first_free;

  always_comb begin
    first_free = '0;
    for (int slot = ReadSlots - 1; slot >= 0; slot--) begin
      if (free_q[slot]) first_free = ReadW'(slot);
    end
  end

  assign read_slot_o = {1'b1, first_free};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (take_read_i) free_q[first_free] <= 1'b0;
      if (release_i) free_q[ReadW'(release_slot_i)] <= 1'b1;
    end
  end

  // CRITICAL BEATS
  // The T4 launch of a read hit needs the critical beat in the first T4 cycle, a cycle before
  // the table can give it. Each read slot therefore keeps its beat in a flop as well, written
  // at issue and selected for the op in T3.
  logic [ReadSlots-1:0] crit_q;

  always_ff @(posedge clk_i) begin
    if (take_read_i) crit_q[first_free] <= store_fields_i.crit_beat;
  end

  assign crit_beat_o = crit_q[crit_slot_i];

  // TABLE
  // Read in every cycle that T3 holds an op, from the T3 slot register, so the word of an op
  // is out in its first T4 cycle.
  slc_ram_1r1w #(
    .WIDTH ($bits(req_fields_t)),
    .DEPTH (2 * ReadSlots),
    .MACRO (1'b1)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (store_i),
    .waddr_i (store_slot_i),
    .wdata_i (store_fields_i),
    .re_i    (read_i),
    .raddr_i (read_slot_i),
    .rdata_o (fields_o)
  );

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(read_slot_free_a, take_read_i |-> free_q != '0)
  `SLC_ASSERT(release_read_slot_a,
              release_i |-> release_slot_i[SLOT_W-1] && !free_q[ReadW'(release_slot_i)])
  `SLC_ASSERT(take_with_store_a, take_read_i |-> store_i && store_slot_i == read_slot_o)
  // verilog_format: on

endmodule
