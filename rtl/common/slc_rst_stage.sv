// Reset tree stage: asserts with its parent reset and releases one cycle after it.
module slc_rst_stage (
  input  logic clk_i,
  input  logic rst_ni,  // parent stage
  output logic rst_no
);

  logic release_q;

  // Synthesis would otherwise merge the stages of one parent into a single
  // flop and rebuild the long net that the tree exists to split.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  assign rst_no = release_q;

endmodule
