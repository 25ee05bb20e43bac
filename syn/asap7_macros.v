// Black-box views of the ASAP7 fakeram and fakeregfile macros used by the RAM wrappers.
(* blackbox *)
module fakeram7_2048x39 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [10:0]  addr_in,
  input  wire [38:0]  wd_in,
  output wire [38:0]  rd_out
);
endmodule

(* blackbox *)
module fakeram7_256x256 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0]   addr_in,
  input  wire [255:0] wd_in,
  output wire [255:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_256x128 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0]   addr_in,
  input  wire [127:0] wd_in,
  output wire [127:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_256x64 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0]   addr_in,
  input  wire [63:0]  wd_in,
  output wire [63:0]  rd_out
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [7:0]   addr_in,
  input  wire [31:0]  wd_in,
  output wire [31:0]  rd_out
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [6:0]   addr_in,
  input  wire [63:0]  wd_in,
  output wire [63:0]  rd_out
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [6:0]   waddr_in,
  input  wire [63:0]  wdata_in,
  input  wire [63:0]  wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [6:0]   raddr_in,
  output wire [63:0]  rdata_out
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [5:0]   waddr_in,
  input  wire [63:0]  wdata_in,
  input  wire [63:0]  wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [5:0]   raddr_in,
  output wire [63:0]  rdata_out
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
  input  wire         wclk,
  input  wire         wen_in,
  input  wire [4:0]   waddr_in,
  input  wire [45:0]  wdata_in,
  input  wire [45:0]  wmask_in,
  input  wire         rclk,
  input  wire         ren_in,
  input  wire [4:0]   raddr_in,
  output wire [45:0]  rdata_out
);
endmodule
