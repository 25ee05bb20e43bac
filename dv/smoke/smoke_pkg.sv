// Shared state of the smoke testbench: variant sizes, burst records, memory and expected images.
package smoke_pkg;
  import slc_pkg::*;

  // VARIANT
`ifdef SLC_VARIANT_SLC2
  localparam variant_e VARIANT = VARIANT_SLC2;
`else
  localparam variant_e VARIANT = VARIANT_SLC8;
`endif
  localparam int unsigned NPORTS = num_ports(VARIANT);
  localparam int unsigned NMEM = num_mem_ports(VARIANT);
  localparam int unsigned NSLICES = num_slices(VARIANT);
  localparam int unsigned DATA_W = port_data_width(VARIANT);
  localparam int unsigned BUS_BYTES = DATA_W / 8;
  localparam int unsigned LANES = DATA_W / 64;
  localparam int unsigned MAX_SIZE = $clog2(BUS_BYTES);
  localparam int unsigned KBITS = slice_bits(VARIANT);

  typedef logic [PA_W-1:0] addr_t;

  // Above this address the 64-bit words of a line are owned by the ports in turn, so that
  // ports can write one line together and each still knows its own bytes.
  localparam addr_t SHARED_WRITE_BASE = 40'h02_0000_0000;

  function automatic bit owned(int unsigned port, addr_t addr);
    return addr < SHARED_WRITE_BASE || int'((addr >> 3) % NPORTS) == port;
  endfunction

  // ERRORS
  int unsigned errors;
  longint unsigned cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  // Contents of memory that nothing has written yet
  function automatic logic [7:0] init_byte(addr_t addr);
    logic [63:0] mixed;
    mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[47:40] ^ addr[7:0];
  endfunction

  // MEMORY IMAGE (both memory ports reach all of memory)
  logic [7:0]  mem_image[addr_t];
  bit          mem_poison[addr_t];  // keyed by the 64-bit word address
  int unsigned mem_reads[line_addr_t];
  int unsigned mem_writes[line_addr_t];

  function automatic logic [7:0] mem_byte(addr_t addr);
    return mem_image.exists(addr) ? mem_image[addr] : init_byte(addr);
  endfunction

  function automatic bit mem_word_poisoned(addr_t addr);
    addr_t word = addr >> 3;
    return mem_poison.exists(word) ? mem_poison[word] : 1'b0;
  endfunction

  function automatic int unsigned line_reads(addr_t addr);
    line_addr_t line = line_addr_t'(addr >> 6);
    return mem_reads.exists(line) ? mem_reads[line] : 0;
  endfunction

  // EXPECTED IMAGE (requester view, updated at B)
  logic [7:0] exp_image[addr_t];

  bit         exp_poison[addr_t];  // keyed by the 64-bit word address

  function automatic logic [7:0] exp_byte(addr_t addr);
    return exp_image.exists(addr) ? exp_image[addr] : init_byte(addr);
  endfunction

  function automatic bit exp_word_poisoned(addr_t addr);
    addr_t word = addr >> 3;
    return exp_poison.exists(word) ? exp_poison[word] : 1'b0;
  endfunction

  // BURSTS
  class burst_c;
    bit                     write;
    int unsigned            port;
    logic [S_ID_W-1:0]      id;
    addr_t                  addr;
    int unsigned            len;
    int unsigned            size;
    axi_burst_e             kind;
    logic [AXUSER_W-1:0]    user;
    logic [255:0]           wdata[$];
    logic [31:0]            wstrb[$];
    logic [3:0]             wuser[$];
    int unsigned            beats_seen;
    bit                     done;
    longint unsigned        request_cycle;
    longint unsigned        first_cycle;
    logic [1:0]             resp;

    // Byte range of transfer index, as AXI computes it
    function automatic void transfer(int unsigned index, output addr_t low, output addr_t high);
      addr_t bytes = addr_t'(1) << size;
      addr_t total = bytes * addr_t'(len + 1);
      addr_t start;
      unique case (kind)
        BURST_FIXED: start = addr;
        BURST_WRAP: begin
          addr_t base = addr & ~(total - 1);
          start = base + ((addr - base + addr_t'(index) * bytes) % total);
        end
        default: start = (index == 0) ? addr : (addr & ~(bytes - 1)) + addr_t'(index) * bytes;
      endcase
      low = start;
      high = start | (bytes - 1);
    endfunction

    // Lines the burst touches, as one range
    function automatic void lines(output line_addr_t first, output line_addr_t last);
      addr_t low, high, dummy;
      addr_t total = (addr_t'(1) << size) * addr_t'(len + 1);
      if (kind == BURST_WRAP) begin
        low = addr & ~(total - 1);
        high = low + total - 1;
      end else begin
        transfer(0, low, dummy);
        transfer(len, dummy, high);
        if (kind == BURST_FIXED) high = low | ((addr_t'(1) << size) - 1);
      end
      first = line_addr_t'(low >> 6);
      last = line_addr_t'(high >> 6);
    endfunction

    function automatic bit overlaps(burst_c other);
      line_addr_t first, last, other_first, other_last;
      lines(first, last);
      other.lines(other_first, other_last);
      return !(last < other_first || other_last < first);
    endfunction

    function automatic string describe();
      return $sformatf("%s port %0d id %0d addr %010h len %0d size %0d burst %0d user %02h",
                       write ? "write" : "read", port, id, addr, len, size, kind, user);
    endfunction
  endclass

  int unsigned poison_percent;  // transfers that carry one poisoned lane

  // Fill the write beats of a burst; full sets every strobe of every transfer
  function automatic void fill_write(burst_c burst, bit full);
    burst.wdata.delete();
    burst.wstrb.delete();
    burst.wuser.delete();
    for (int unsigned index = 0; index <= burst.len; index++) begin
      addr_t low, high;
      logic [255:0] data;
      logic [31:0] strb;
      burst.transfer(index, low, high);
      for (int unsigned word = 0; word < 8; word++) data[word*32+:32] = $urandom();
      strb = '0;
      for (addr_t byte_addr = low; byte_addr <= high; byte_addr++) begin
        strb[byte_addr % BUS_BYTES] = owned(burst.port, byte_addr) &&
                                      (full || $urandom_range(0, 3) != 0);
      end
      burst.wdata.push_back(data);
      burst.wstrb.push_back(strb);
      burst.wuser.push_back($urandom_range(1, 100) <= poison_percent ? 4'(1 << $urandom_range(0, LANES - 1)) : '0);
    end
  endfunction

  // Apply a write to the expected image once its B has arrived. Poison follows the line ops
  // of the burst: a word is poisoned when a transfer of the op writes it with its WUSER bit,
  // and cleaned when the op writes all eight of its bytes without poison.
  function automatic void apply_write(burst_c burst);
    logic [7:0] written[addr_t];
    bit         poisoned[addr_t];
    line_addr_t op_line;
    addr_t      wrap_base;

    wrap_base = burst.addr & ~((addr_t'(1) << burst.size) * addr_t'(burst.len + 1) - 1);
    for (int unsigned index = 0; index <= burst.len; index++) begin
      addr_t low, high;
      burst.transfer(index, low, high);

      // A new line op starts at a new line, at the wrap point, and at every FIXED transfer
      if (index != 0 && (line_addr_t'(low >> 6) != op_line || burst.kind == BURST_FIXED ||
                         (burst.kind == BURST_WRAP && low == wrap_base))) begin
        apply_poison(written, poisoned);
      end
      op_line = line_addr_t'(low >> 6);

      for (addr_t byte_addr = low; byte_addr <= high; byte_addr++) begin
        int unsigned lane = int'(byte_addr % BUS_BYTES);
        addr_t word = byte_addr >> 3;
        if (burst.wstrb[index][lane]) begin
          exp_image[byte_addr] = burst.wdata[index][lane*8+:8];
          if (!written.exists(word)) written[word] = '0;
          written[word][byte_addr % 8] = 1'b1;
          if (burst.wuser[index][lane / 8]) poisoned[word] = 1'b1;
        end
      end
    end
    apply_poison(written, poisoned);
  endfunction

  function automatic void apply_poison(ref logic [7:0] written[addr_t], ref bit poisoned[addr_t]);
    foreach (written[word]) begin
      if (poisoned.exists(word)) exp_poison[word] = 1'b1;
      else if (written[word] == '1) exp_poison[word] = 1'b0;
    end
    written.delete();
    poisoned.delete();
  endfunction

endpackage
