// One bank of the data array, placed as a group with its own access and read registers.
module slc_data_group
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  parameter int unsigned BANK = 0,
  localparam int unsigned Parts = 1 << DATA_PART_W,
  localparam int unsigned WordW = WORDS_PER_BEAT * DATA_WORD_W
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,           // slice reset, before the group's leaf

  // ACCESS, AT THE MACROS IN THE NEXT CYCLE
  input  logic [Parts-1:0]           read_i,           // from the flight register
  input  logic [DATA_PART_ROW_W-1:0] read_row_i,
  input  logic                       launch_enable_i,
  input  data_launch_t               launch_i,
  input  logic [Parts-1:0]           write_i,
  input  logic [DATA_PART_ROW_W-1:0] write_row_i,
  input  logic [WordW-1:0]           write_word_i,

  // GROUP READ REGISTER
  output logic                       load_o,           // loads at this edge
  output logic [WordW-1:0]           word_o
);

  `include "slc_assert.svh"

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // LAUNCH DECODE
  // The launch comes over wire from the tag pipeline's T4 flops. The data unit's enable
  // flag is registered a cycle ahead and is only ANDed in here, at the row select.
  logic [DATA_ROW_W-1:0]      launch_row;
  logic                       launch_go;
  logic [Parts-1:0]           launch_read;
  logic [Parts-1:0]           read;
  logic [DATA_PART_ROW_W-1:0] row;

  assign launch_row = {launch_i.set[SET_W-1:DATA_BANK_W], launch_i.way, launch_i.beat};
  assign launch_go  = launch_enable_i && launch_i.valid;

  for (genvar part = 0; part < Parts; part++) begin : g_launch
    assign launch_read[part] = (launch_i.set[DATA_BANK_W-1:0] == DATA_BANK_W'(BANK)) &&
                               (launch_row[DATA_ROW_W-1-:DATA_PART_W] == DATA_PART_W'(part));
  end

  assign read = launch_go ? launch_read : read_i;
  assign row  = launch_go ? launch_row[DATA_PART_ROW_W-1:0] : read_row_i;

  // ACCESS REGISTERS
  // Every part has its own request, write enable and row, so that no access flop drives
  // more than the eight macros of one part.
  logic [Parts-1:0]                      request_q;
  logic [Parts-1:0]                      write_q;
  logic [Parts-1:0][DATA_PART_ROW_W-1:0] row_q;
  logic [WordW-1:0]                      write_word_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      write_q   <= '0;
    end else begin
      request_q <= read | write_i;
      write_q   <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|write_i) write_word_q <= write_word_i;
    for (int unsigned part = 0; part < Parts; part++) begin
      if (write_i[part]) begin
        row_q[part] <= write_row_i;
      end else if (read[part]) begin
        row_q[part] <= row;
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
  logic [Parts-1:0] read_q;  // part read in the last cycle
  logic [WordW-1:0] part_select;
  logic [WordW-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= request_q & ~write_q;
    end
  end

  // A part that was not read drives undefined data and is masked.
  always_comb begin
    part_select = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      part_select = part_select | (part_word[part] & {WordW{read_q[part]}});
    end
  end

  assign load_o = |read_q;

  always_ff @(posedge clk_i) begin
    if (load_o) word_q <= part_select;
  end

  assign word_o = word_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(one_part_a, $onehot0(request_q))
  `SLC_ASSERT(read_or_write_a, !((|read_i) && (|write_i)))
  `SLC_ASSERT(launch_alone_a, launch_go |-> !(|read_i) && !(|write_i))
  // verilog_format: on

endmodule
