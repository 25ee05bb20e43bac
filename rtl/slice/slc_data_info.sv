// Entries of the data op fields that only S1 reads, with their free vector.
module slc_data_info #(
  parameter type         T    = logic [7:0],
  parameter int unsigned TagW = 3,
  localparam int unsigned Tags = 1 << TagW
) (
  input  logic            clk_i,
  input  logic            rst_ni,

  // ALLOCATION AT THE COMMIT
  input  logic            alloc_i,
  input  T                alloc_data_i,
  output logic [TagW-1:0] alloc_tag_o,

  // RELEASE
  input  logic            free_s0_i,     // op done without a beat in this cycle
  input  logic [TagW-1:0] free_s0_tag_i,
  input  logic            free_s1_i,     // last beat of an op leaves S1
  input  logic [TagW-1:0] free_s1_tag_i,

  // READ, DATA IN THE NEXT CYCLE
  input  logic            read_i,
  input  logic [TagW-1:0] read_tag_i,
  output T                read_data_o
);

  `include "slc_assert.svh"

  logic [Tags-1:0] busy_q;
  logic [TagW-1:0] free_tag;

  // FREE VECTOR
  // Entries are not taken in commit order, because hit reads may pass a waiting hit
  // read for as long as its port is full.
  always_comb begin
    free_tag = '0;
    for (int tag = Tags - 1; tag >= 0; tag--) begin
      if (!busy_q[tag]) free_tag = TagW'(tag);
    end
  end

  // A release comes last, so an op that is done in its commit cycle leaves its entry free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (alloc_i) busy_q[free_tag] <= 1'b1;
      if (free_s1_i) busy_q[free_s1_tag_i] <= 1'b0;
      if (free_s0_i) busy_q[free_s0_tag_i] <= 1'b0;
    end
  end

  assign alloc_tag_o = free_tag;

  // ENTRIES
  slc_ram_1r1w #(
    .WIDTH ($bits(T)),
    .DEPTH (Tags),
    .MACRO (1'b1)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (alloc_i),
    .waddr_i (free_tag),
    .wdata_i (alloc_data_i),
    .re_i    (read_i),
    .raddr_i (read_tag_i),
    .rdata_o (read_data_o)
  );

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(entry_left_a, alloc_i |-> !(&busy_q))
  `SLC_ASSERT(free_busy_s1_a, free_s1_i |-> busy_q[free_s1_tag_i])
  `SLC_ASSERT(free_busy_s0_a, free_s0_i |-> busy_q[free_s0_tag_i] || alloc_i)
  // verilog_format: on

endmodule
