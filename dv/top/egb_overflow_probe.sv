module egb_overflow_probe (
    input logic clk,
    input logic rst_n,
    input logic overflow_d
);

  import "DPI-C" function void egb_overflow_drop();

  // the harness takes the beat of this edge out of the model's input
  always_ff @(posedge clk) begin
    if (rst_n && overflow_d) begin
      egb_overflow_drop();
    end
  end

endmodule
