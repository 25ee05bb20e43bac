// MSHR line buffer: fill and merge read-modify-writes, install reads and target response beats.
module slc_mshr_buf
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = MSHRS,
  localparam int unsigned AddrW = ((ENTRIES > 1) ? $clog2(ENTRIES) : 1) + BEAT_IDX_W
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // ACCESS (a response read when neither fill, merge nor install)
  input  logic                      valid_i,
  input  logic                      fill_i,
  input  logic                      merge_i,
  input  logic                      install_i,
  input  logic [AddrW-1:0]          addr_i,
  input  logic                      touched_i,     // beat holds data of the current allocation
  input  logic                      error_i,
  input  axi_resp_e                 error_resp_i,
  input  logic                      last_i,
  input  logic [BEAT_W-1:0]         data_i,
  input  logic [BEAT_STRB_W-1:0]    strb_i,
  input  logic [WORDS_PER_BEAT-1:0] poison_i,

  // TARGET (in the cycle after its response access)
  input  logic [PORT_W-1:0]         port_i,
  input  logic [RB_SLOT_W-1:0]      slot_i,
  input  logic                      excl_i,

  // OUTPUTS
  output logic                      rsp_room_o,
  output logic                      rsp_valid_o,
  input  logic                      rsp_ready_i,
  output rd_rsp_t                   rsp_o,
  output logic                      inst_valid_o,
  output beat_t                     inst_o
);

  `include "slc_assert.svh"

  localparam int unsigned Depth = ENTRIES * BEATS;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned RspDepth = 2;

  typedef struct packed {
    logic [WORDS_PER_BEAT-1:0] covered;       // word written whole by one write
    logic [WORDS_PER_BEAT-1:0] write_poison;  // poison carried in by merged writes
    logic [WORDS_PER_BEAT-1:0] fill_poison;
    logic [BEAT_STRB_W-1:0]    written;
    logic [BEAT_W-1:0]         data;
  } buf_word_t;

  // ACCESS STAGE
  logic                      valid_q;
  logic                      fill_q;
  logic                      merge_q;
  logic                      install_q;
  logic [AddrW-1:0]          addr_q;
  logic                      forward_q;
  logic                      touched_q;
  logic                      error_q;
  axi_resp_e                 error_resp_q;
  logic                      last_q;
  logic [BEAT_W-1:0]         data_q;
  logic [BEAT_STRB_W-1:0]    strb_q;
  logic [WORDS_PER_BEAT-1:0] poison_q;

  logic                      write;
  buf_word_t                 ram_word;
  buf_word_t                 old_word;
  buf_word_t                 new_word;
  buf_word_t                 forward_word_q;

  assign write = valid_q && (fill_q || merge_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      fill_q    <= 1'b0;
      merge_q   <= 1'b0;
      install_q <= 1'b0;
    end else begin
      valid_q   <= valid_i;
      fill_q    <= valid_i && fill_i;
      merge_q   <= valid_i && merge_i;
      install_q <= valid_i && install_i;
    end
  end

  // A read of the word written in the same cycle returns the old word, so the access that
  // follows a write to its own address takes the written word from a register instead. These
  // registers load in every cycle and are used only behind valid_q and forward_q.
  always_ff @(posedge clk_i) begin
    addr_q         <= addr_i;
    forward_q      <= write && addr_q == addr_i;
    touched_q      <= touched_i;
    error_q        <= error_i;
    error_resp_q   <= error_resp_i;
    last_q         <= last_i;
    data_q         <= data_i;
    strb_q         <= strb_i;
    poison_q       <= poison_i;
    forward_word_q <= new_word;
  end

  slc_ram_1r1w #(
    .WIDTH($bits(buf_word_t)),
    .DEPTH(Depth)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (write),
    .waddr_i(addr_q),
    .wdata_i(new_word),
    .re_i   (valid_i),
    .raddr_i(addr_i),
    .rdata_o(ram_word)
  );

  // A beat not yet written since allocation still holds the previous owner's masks
  always_comb begin
    if (forward_q) begin
      old_word = forward_word_q;
    end else if (touched_q) begin
      old_word = ram_word;
    end else begin
      old_word = '0;
    end
  end

  // MERGE
  // Written bytes win over fill bytes in either arrival order. A word takes the poison of a
  // write only when the write covers all eight bytes, otherwise the poison accumulates.
  always_comb begin
    new_word = old_word;
    if (fill_q) begin
      for (int unsigned byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin
        if (!old_word.written[byte_index]) begin
          new_word.data[byte_index*8+:8] = data_q[byte_index*8+:8];
        end
      end
      new_word.fill_poison = poison_q;
    end else begin
      for (int unsigned byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin
        if (strb_q[byte_index]) begin
          new_word.data[byte_index*8+:8] = data_q[byte_index*8+:8];
        end
      end
      new_word.written = old_word.written | strb_q;
      for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
        if (&strb_q[word*WordBytes+:WordBytes]) begin
          new_word.covered[word]      = 1'b1;
          new_word.write_poison[word] = poison_q[word];
        end else if (|strb_q[word*WordBytes+:WordBytes]) begin
          new_word.write_poison[word] = old_word.write_poison[word] | poison_q[word];
        end
      end
    end
  end

  // READ RESULTS
  // A word keeps the fill poison unless one write covered all of it, because the fill is older
  // than every merged write and a partial write leaves a poisoned word poisoned. An install
  // after an error fill also poisons every word that no write covered.
  logic [WORDS_PER_BEAT-1:0] held_poison;
  logic [WORDS_PER_BEAT-1:0] install_poison;
  axi_resp_e                 rsp_resp;
  rd_rsp_t                   rsp_word;

  always_comb begin
    held_poison    = old_word.write_poison | (old_word.fill_poison & ~old_word.covered);
    install_poison = held_poison | (~old_word.covered & {WORDS_PER_BEAT{error_q}});
    if (error_q) begin
      rsp_resp = error_resp_q;
    end else if (|held_poison) begin
      rsp_resp = RESP_SLVERR;
    end else if (excl_i) begin
      rsp_resp = RESP_EXOKAY;
    end else begin
      rsp_resp = RESP_OKAY;
    end
  end

  assign rsp_word = '{
    port:   port_i,
    slot:   slot_i,
    beat:   addr_q[0],
    last:   last_q,
    resp:   rsp_resp,
    data:   old_word.data,
    poison: held_poison
  };

  // RESPONSE QUEUE
  // Room is kept for the beat in flight in the access stage.
  logic                           rsp_push;
  logic                           rsp_push_ready;
  logic [$clog2(RspDepth+1)-1:0]  rsp_count;

  assign rsp_push   = valid_q && !fill_q && !merge_q && !install_q;
  assign rsp_room_o = 32'(rsp_count) + 32'(rsp_push) < RspDepth + 32'(rsp_valid_o && rsp_ready_i);

  slc_fifo #(
    .T    (rd_rsp_t),
    .DEPTH(RspDepth)
  ) u_rsp_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rsp_push),
    .push_ready_o(rsp_push_ready),
    .push_data_i (rsp_word),
    .pop_valid_o (rsp_valid_o),
    .pop_ready_i (rsp_ready_i),
    .pop_data_o  (rsp_o),
    .count_o     (rsp_count)
  );

  // INSTALL READ DATA
  logic  inst_valid_q;
  beat_t inst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_q <= 1'b0;
    end else begin
      inst_valid_q <= install_q;
    end
  end

  always_ff @(posedge clk_i) begin
    inst_q <= '{data: old_word.data, strb: '1, poison: install_poison};
  end

  assign inst_valid_o = inst_valid_q;
  assign inst_o       = inst_q;

  // ASSERTIONS
  `SLC_ASSERT(one_access_kind_a, valid_i |-> $onehot0({fill_i, merge_i, install_i}))
  `SLC_ASSERT(rsp_no_overflow_a, rsp_push |-> rsp_push_ready)
  `SLC_ASSERT(reader_sees_data_a, valid_q && !write |-> touched_q || forward_q)

endmodule
