// Cuts the next line op off an AXI burst cursor.
module slc_port_split
  import slc_pkg::*;
#(
  parameter bit SPLIT_WRAP = 1'b0  // end an op where a wrap inside one line returns to its base
) (
  input  logic [PA_W-1:0]     addr_i,            // address of the next transfer
  input  logic [AXLEN_W:0]    remaining_i,       // transfers left, 1 to 256
  input  logic [AXSIZE_W-1:0] size_i,
  input  axi_burst_e          burst_i,
  input  logic [11:0]         wrap_mask_i,       // wrap container bytes minus one
  output line_addr_t          line_o,
  output logic [BEATS-1:0]    beat_mask_o,
  output logic                crit_beat_o,
  output logic [6:0]          count_o,           // transfers in the op
  output logic                last_o,            // op ends the burst
  output logic [5:0]          walk_mask_o,       // offset bits that wrap while the op is walked
  output logic [PA_W-1:0]     next_addr_o,
  output logic [AXLEN_W:0]    next_remaining_o
);

  localparam int unsigned OffW = 6;

  logic [OffW-1:0] offset;
  logic [OffW-1:0] size_mask;
  logic [OffW-1:0] offset_aligned;
  logic            fixed;
  logic            wrap;
  logic            small_wrap;
  logic [OffW:0]   op_end;
  logic [OffW:0]   blocks;
  logic [AXLEN_W:0] count;
  logic [OffW:0]   to_upper;
  logic            upper;
  logic [11:0]     step_addr;
  logic [11:0]     keep_mask;

  assign offset         = addr_i[OffW-1:0];
  assign size_mask      = ~(6'h3F << size_i);
  assign offset_aligned = offset & ~size_mask;
  assign fixed          = (burst_i == BURST_FIXED);
  assign wrap           = (burst_i == BURST_WRAP);
  assign small_wrap     = wrap && (wrap_mask_i[11:OffW] == '0);

  // TRANSFERS IN THIS LINE
  always_comb begin
    op_end = 7'd64;
    if (SPLIT_WRAP && small_wrap) op_end = {1'b0, offset | wrap_mask_i[OffW-1:0]} + 7'd1;
  end

  assign blocks = (op_end - {1'b0, offset_aligned}) >> size_i;

  always_comb begin
    if (fixed) begin
      count = 9'd1;
    end else if (small_wrap && !SPLIT_WRAP) begin
      count = remaining_i;
    end else if (remaining_i < {2'b0, blocks}) begin
      count = remaining_i;
    end else begin
      count = {2'b0, blocks};
    end
  end

  // The upper beat is decided from the remaining transfers rather than from the count, which
  // keeps it off the AR input's longest path. Below offset 32 the op reaches the upper beat
  // when it has more than to_upper transfers and its end lies beyond byte 32.
  assign to_upper = (7'd32 - {1'b0, offset_aligned}) >> size_i;
  assign upper    = offset[5] || ((remaining_i > {2'b0, to_upper}) && (op_end > 7'd32));

  // BEATS AND WALK
  always_comb begin
    if (fixed) begin
      beat_mask_o = offset[5] ? 2'b10 : 2'b01;
      walk_mask_o = 6'h3F;
    end else if (small_wrap && !SPLIT_WRAP) begin
      beat_mask_o = {offset[5] | wrap_mask_i[5], !(offset[5] & !wrap_mask_i[5])};
      walk_mask_o = wrap_mask_i[OffW-1:0];
    end else begin
      beat_mask_o = {upper, !offset[5]};
      walk_mask_o = 6'h3F;
    end
  end

  assign line_o      = addr_i[PA_W-1:OffW];
  assign crit_beat_o = offset[5];
  assign count_o     = count[6:0];
  assign last_o      = (remaining_i == count);

  // NEXT CURSOR
  assign step_addr = {addr_i[11:OffW], 6'b0} + {5'b0, op_end};
  assign keep_mask = wrap ? wrap_mask_i : 12'hFFF;

  always_comb begin
    next_addr_o = addr_i;
    if (!fixed) next_addr_o[11:0] = (addr_i[11:0] & ~keep_mask) | (step_addr & keep_mask);
  end

  assign next_remaining_o = remaining_i - count;

endmodule
