// Behavioral models of the ASAP7 RAM macros with the pins of their Liberty views.

// SINGLE-PORT MACRO
// Read data is driven only in the cycle after a read. Every other cycle,
// including the one after a write, gives X, which Verilator turns into
// random values, so a reader that breaks the read contract fails.
module slc_gate_fakeram #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned ADDR_W = 8,
  parameter int unsigned WIDTH = 64
) (
  input  wire              clk,
  input  wire              ce_in,
  input  wire              we_in,
  input  wire [ADDR_W-1:0] addr_in,
  input  wire [WIDTH-1:0]  wd_in,
  output reg  [WIDTH-1:0]  rd_out
);

  reg [WIDTH-1:0] memory_q[DEPTH];

  always @(posedge clk) begin
    if (ce_in && we_in) memory_q[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= memory_q[addr_in];
    else rd_out <= {WIDTH{1'bx}};
  end

endmodule

// ONE READ AND ONE WRITE PORT
// A read of the address written on the same edge returns the old word.
module slc_gate_fakeregfile #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned ADDR_W = 6,
  parameter int unsigned WIDTH = 64
) (
  input  wire              wclk,
  input  wire              wen_in,
  input  wire [ADDR_W-1:0] waddr_in,
  input  wire [WIDTH-1:0]  wdata_in,
  input  wire [WIDTH-1:0]  wmask_in,
  input  wire              rclk,
  input  wire              ren_in,
  input  wire [ADDR_W-1:0] raddr_in,
  output reg  [WIDTH-1:0]  rdata_out
);

  reg [WIDTH-1:0] memory_q[DEPTH];

  always @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end

endmodule

// MACROS
module fakeram7_2048x39 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [10:0] addr_in,
  input  wire [38:0] wd_in,
  output wire [38:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(2048),
    .ADDR_W(11),
    .WIDTH(39)
  ) u_model (
    .*
  );
endmodule

module fakeram7_256x256 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0] addr_in,
  input  wire [255:0] wd_in,
  output wire [255:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(256),
    .ADDR_W(8),
    .WIDTH(256)
  ) u_model (
    .*
  );
endmodule

module fakeram_256x128 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0] addr_in,
  input  wire [127:0] wd_in,
  output wire [127:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(256),
    .ADDR_W(8),
    .WIDTH(128)
  ) u_model (
    .*
  );
endmodule

module fakeram_256x64 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0] addr_in,
  input  wire [63:0] wd_in,
  output wire [63:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(256),
    .ADDR_W(8),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeram7_256x32 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0] addr_in,
  input  wire [31:0] wd_in,
  output wire [31:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(256),
    .ADDR_W(8),
    .WIDTH(32)
  ) u_model (
    .*
  );
endmodule

module fakeram7_128x64 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [6:0] addr_in,
  input  wire [63:0] wd_in,
  output wire [63:0] rd_out
);
  slc_gate_fakeram #(
    .DEPTH(128),
    .ADDR_W(7),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_128x64 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [6:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [6:0] raddr_in,
  output wire [63:0] rdata_out
);
  slc_gate_fakeregfile #(
    .DEPTH(128),
    .ADDR_W(7),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_64x64 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [5:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [5:0] raddr_in,
  output wire [63:0] rdata_out
);
  slc_gate_fakeregfile #(
    .DEPTH(64),
    .ADDR_W(6),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_32x46 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [4:0] waddr_in,
  input  wire [45:0] wdata_in,
  input  wire [45:0] wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [4:0] raddr_in,
  output wire [45:0] rdata_out
);
  slc_gate_fakeregfile #(
    .DEPTH(32),
    .ADDR_W(5),
    .WIDTH(46)
  ) u_model (
    .*
  );
endmodule
