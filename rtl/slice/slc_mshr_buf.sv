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
  input  logic                      retry_i,       // response read of the dropped beat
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
  output logic                      rsp_free_o,    // a response read now can land
  output logic                      retry_valid_o,
  output logic [AddrW-1:0]          retry_addr_o,
  output logic                      retry_last_o,
  output logic                      rsp_valid_o,
  input  logic                      rsp_ready_i,
  output rd_rsp_t                   rsp_o,
  output logic                      inst_valid_o,
  output beat_t                     inst_o
);

  `include "slc_assert.svh"

  localparam int unsigned Depth = ENTRIES * BEATS;
  localparam int unsigned WordBytes = 8;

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
  logic                      retry_q;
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
      retry_q   <= 1'b0;
    end else begin
      valid_q   <= valid_i;
      fill_q    <= valid_i && fill_i;
      merge_q   <= valid_i && merge_i;
      install_q <= valid_i && install_i;
      retry_q   <= valid_i && retry_i;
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
  logic [PORT_W-1:0]         access_port;   // target of the beat, from the retry register
  logic [RB_SLOT_W-1:0]      access_slot;   // when the beat is read again
  logic                      access_excl;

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
    end else if (access_excl) begin
      rsp_resp = RESP_EXOKAY;
    end else begin
      rsp_resp = RESP_OKAY;
    end
  end

  assign rsp_word = '{
      port: access_port,
      slot: access_slot,
      beat: addr_q[0],
      last: last_q,
      resp: rsp_resp,
      data: old_word.data,
      poison: held_poison
    };

  // RESPONSE OUTPUT
  // A response is read only when the output register is empty or being taken. The word lands
  // in the register in the next cycle, or is dropped when the register is still held then.
  // The dropped beat is read again ahead of every other response, from the retry register,
  // because its target has already moved on. Its entry is not released while it waits.
  logic                 rsp_access;
  logic                 out_free;
  logic                 land;
  logic                 drop;
  logic                 out_valid_q;
  rd_rsp_t              out_q;
  logic                 retry_valid_q;
  logic [AddrW-1:0]     retry_addr_q;
  logic                 retry_last_q;
  logic [PORT_W-1:0]    retry_port_q;
  logic [RB_SLOT_W-1:0] retry_slot_q;
  logic                 retry_excl_q;

  assign rsp_access = valid_q && !fill_q && !merge_q && !install_q;
  assign out_free   = !out_valid_q || rsp_ready_i;
  assign land       = rsp_access && out_free;
  assign drop       = rsp_access && !out_free;

  assign access_port = retry_q ? retry_port_q : port_i;
  assign access_slot = retry_q ? retry_slot_q : slot_i;
  assign access_excl = retry_q ? retry_excl_q : excl_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      retry_valid_q <= 1'b0;
    end else begin
      if (land) begin
        out_valid_q <= 1'b1;
      end else if (rsp_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (drop) begin
        retry_valid_q <= 1'b1;
      end else if (valid_i && retry_i) begin
        retry_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      out_q <= rsp_word;
    end
    if (drop) begin
      retry_addr_q <= addr_q;
      retry_last_q <= last_q;
      retry_port_q <= access_port;
      retry_slot_q <= access_slot;
      retry_excl_q <= access_excl;
    end
  end

  assign rsp_free_o    = out_free;
  assign retry_valid_o = retry_valid_q;
  assign retry_addr_o  = retry_addr_q;
  assign retry_last_o  = retry_last_q;
  assign rsp_valid_o   = out_valid_q;
  assign rsp_o         = out_q;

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
  // verilog_format: off
  `SLC_ASSERT(one_access_kind_a, valid_i |-> $onehot0({fill_i, merge_i, install_i}))
  `SLC_ASSERT(drop_alone_a, drop |-> !(valid_i && !fill_i && !merge_i && !install_i))
  `SLC_ASSERT(retry_first_a, retry_valid_q && valid_i && !fill_i && !merge_i && !install_i |->
                             retry_i && addr_i == retry_addr_q)
  `SLC_ASSERT(rsp_stable_a, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `SLC_ASSERT(reader_sees_data_a, valid_q && !write |-> touched_q || forward_q)
  // verilog_format: on

endmodule
