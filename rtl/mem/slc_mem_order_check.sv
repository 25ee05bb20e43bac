// Simulation checker: no read and write, or two writes, to one line outstanding on a memory port.
module slc_mem_order_check
  import slc_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              ar_fire_i,
  input  logic [M_ID_W-1:0] arid_i,
  input  line_addr_t        ar_line_i,
  input  logic              r_done_i,   // last R beat taken
  input  logic [M_ID_W-1:0] rid_i,
  input  logic              aw_fire_i,
  input  logic [M_ID_W-1:0] awid_i,
  input  line_addr_t        aw_line_i,
  input  logic              b_fire_i,
  input  logic [M_ID_W-1:0] bid_i
);

  localparam int unsigned Ids = 1 << M_ID_W;

  logic       read_open_q  [Ids];
  line_addr_t read_line_q  [Ids];
  logic       write_open_q [Ids];
  line_addr_t write_line_q [Ids];

  // Completions are applied before the checks, so a line may be reissued in the cycle it closes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < Ids; id++) begin
        read_open_q[id]  <= 1'b0;
        write_open_q[id] <= 1'b0;
      end
    end else begin
      logic       read_open  [Ids];
      logic       write_open [Ids];
      line_addr_t read_line  [Ids];
      line_addr_t write_line [Ids];
      line_addr_t line;

      read_open  = read_open_q;
      write_open = write_open_q;
      read_line  = read_line_q;
      write_line = write_line_q;

      if (r_done_i) begin
        assert (read_open[rid_i])
        else $error("R completes ID %0h with no read outstanding", rid_i);
        read_open[rid_i] = 1'b0;
      end
      if (b_fire_i) begin
        assert (write_open[bid_i])
        else $error("B for ID %0h with no write outstanding", bid_i);
        write_open[bid_i] = 1'b0;
      end

      if (ar_fire_i) begin
        line = ar_line_i;
        assert (!read_open[arid_i])
        else $error("ARID %0h reused while outstanding", arid_i);
        for (int unsigned id = 0; id < Ids; id++) begin
          assert (!(write_open[id] && write_line[id] == line))
          else $error("read of line %0h while a write to it is outstanding", line);
        end
        read_open[arid_i] = 1'b1;
        read_line[arid_i] = line;
      end

      if (aw_fire_i) begin
        line = aw_line_i;
        assert (!write_open[awid_i])
        else $error("AWID %0h reused while outstanding", awid_i);
        for (int unsigned id = 0; id < Ids; id++) begin
          assert (!(write_open[id] && write_line[id] == line))
          else $error("two writes to line %0h outstanding", line);
          assert (!(read_open[id] && read_line[id] == line))
          else $error("write to line %0h while a read of it is outstanding", line);
        end
        write_open[awid_i] = 1'b1;
        write_line[awid_i] = line;
      end

      read_open_q  <= read_open;
      write_open_q <= write_open;
      read_line_q  <= read_line;
      write_line_q <= write_line;
    end
  end

endmodule
