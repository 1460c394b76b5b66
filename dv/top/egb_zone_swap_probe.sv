module egb_zone_swap_probe (
    input logic clk,
    input logic rst_n,
    input logic stats_regs_zone_valid
);

  import "DPI-C" function void egb_zone_swap();

  // the harness takes the edge of this call as the one that loads the readable zone bank
  always_ff @(posedge clk) begin
    if (rst_n && stats_regs_zone_valid) begin
      egb_zone_swap();
    end
  end

endmodule
