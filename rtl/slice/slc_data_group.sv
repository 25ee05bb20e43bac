// One bank of the data array, placed as a group with its own access and read registers.
module slc_data_group
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  localparam int unsigned Parts = 1 << DATA_PART_W,
  localparam int unsigned WordW = WORDS_PER_BEAT * DATA_WORD_W
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,        // reset leaf of this group

  // ACCESS, AT THE MACROS IN THE NEXT CYCLE
  input  logic [Parts-1:0]           read_i,
  input  logic [DATA_PART_ROW_W-1:0] read_row_i,
  input  logic                       hold_i,        // repeat the held read
  input  logic [Parts-1:0]           write_i,
  input  logic [DATA_PART_ROW_W-1:0] write_row_i,
  input  logic [WordW-1:0]           write_word_i,

  // GROUP READ REGISTER
  output logic                       load_o,        // loads at this edge
  output logic [WordW-1:0]           word_o
);

  `include "slc_assert.svh"

  // ACCESS REGISTERS
  // Every part has its own request, write enable and row, so that no access flop drives
  // more than the eight macros of one part.
  logic [Parts-1:0]                      request_q;
  logic [Parts-1:0]                      write_q;
  logic [Parts-1:0][DATA_PART_ROW_W-1:0] row_q;
  logic [WordW-1:0]                      write_word_q;
  logic [Parts-1:0]                      held_read;

  assign held_read = request_q & ~write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      write_q   <= '0;
    end else begin
      request_q <= (hold_i ? held_read : read_i) | write_i;
      write_q   <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|write_i) write_word_q <= write_word_i;
    for (int unsigned part = 0; part < Parts; part++) begin
      if (write_i[part]) begin
        row_q[part] <= write_row_i;
      end else if (!hold_i && read_i[part]) begin
        row_q[part] <= read_row_i;
      end
    end
  end

  // PARTS
  logic [Parts-1:0][WordW-1:0] part_word;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    slc_ram_sp #(
      .WIDTH (WordW),
      .DEPTH (1 << DATA_PART_ROW_W)
    ) u_ram (
      .clk_i   (clk_i),
      .req_i   (request_q[part]),
      .we_i    (write_q[part]),
      .addr_i  (row_q[part]),
      .wdata_i (write_word_q),
      .rdata_o (part_word[part])
    );
  end

  // READ REGISTER
  // The register loads only the word of a read that was not a repeat. While S1 stands
  // still it keeps the word of the beat waiting in G, and the repeated read of the beat
  // in A refreshes the macro outputs alone.
  logic [Parts-1:0] read_q;  // part read in the last cycle
  logic             hold_q;  // that read was a repeat
  logic [WordW-1:0] part_select;
  logic [WordW-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      hold_q <= 1'b0;
    end else begin
      read_q <= held_read;
      hold_q <= hold_i;
    end
  end

  // A part that was not read drives undefined data and is masked.
  always_comb begin
    part_select = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      part_select = part_select | (part_word[part] & {WordW{read_q[part]}});
    end
  end

  assign load_o = (|read_q) && !hold_q;

  always_ff @(posedge clk_i) begin
    if (load_o) word_q <= part_select;
  end

  assign word_o = word_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(one_part_a, $onehot0(request_q))
  `SLC_ASSERT(read_or_write_a, !((|read_i) && (|write_i)))
  `SLC_ASSERT(no_read_in_hold_a, hold_i |-> !(|read_i))
  `SLC_ASSERT(held_group_not_written_a, hold_i && (|write_i) |-> !(|held_read))
  `SLC_ASSERT(held_read_repeats_a,
              hold_i && (|held_read) |=> (held_read == $past(held_read)) &&
                                         (row_q == $past(row_q)))
  // verilog_format: on

endmodule
