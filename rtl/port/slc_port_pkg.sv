// AXI request decoding shared by the read and write paths of the request port.
package slc_port_pkg;

  import slc_pkg::*;

  // Container bytes minus one of a WRAP burst (len + 1 is a power of two)
  function automatic logic [11:0] slc_port_wrap_mask(logic [AXLEN_W-1:0] len,
                                                     logic [AXSIZE_W-1:0] size);
    return (12'(len) << size) | ~(12'hFFF << size);
  endfunction

  // Hint 3 is reserved and goes to the slices as normal
  function automatic hint_e slc_port_hint(logic [1:0] hint);
    return (hint == 2'd3) ? HINT_NORMAL : hint_e'(hint);
  endfunction

  // An exclusive access is kept only when it fits one line and follows the AXI rules
  function automatic logic slc_port_excl_ok(logic lock, logic [11:0] addr, logic [AXLEN_W-1:0] len,
                                            logic [AXSIZE_W-1:0] size, logic [1:0] burst);
    logic [11:0] total;
    logic        power_of_two;
    logic        aligned;
    total        = (12'(len) + 12'd1) << size;
    power_of_two = (len[3:0] & (len[3:0] + 4'd1)) == 4'd0;
    aligned      = (addr & (total - 12'd1)) == 12'd0;
    return lock && (len < 8'd16) && power_of_two && (total <= 12'd64) && aligned &&
           ((burst == BURST_INCR) || (burst == BURST_WRAP));
  endfunction

endpackage
