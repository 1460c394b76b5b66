module egb_hdr_out_probe
  import egb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hdr_fc_valid,
    input logic [AXIS_DATA_W-1:0] hdr_fc_data,
    input logic                   hdr_fc_user,
    input logic                   hdr_fc_last,
    input logic                   hdr_fc_merged
);

  import "DPI-C" function void egb_hdr_probe_bound();
  import "DPI-C" function void egb_hdr_beat(
    input int unsigned data,
    input bit user,
    input bit last,
    input bit merged
  );

  initial begin
    egb_hdr_probe_bound();
  end

  // the harness compares the beat of this edge with the merge model's
  always_ff @(posedge clk) begin
    if (rst_n && hdr_fc_valid) begin
      egb_hdr_beat(32'(hdr_fc_data), hdr_fc_user, hdr_fc_last, hdr_fc_merged);
    end
  end

endmodule
