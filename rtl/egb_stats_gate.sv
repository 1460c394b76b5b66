module egb_stats_gate
  import egb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic fc_gate_valid,
    output logic gate_fc_ready,
    input  logic fc_gate_sof,
    output logic gate_eng_valid,
    input  logic eng_gate_ready,
    input  logic stats_gate_start,
    input  logic denoise_gate_start
);

  localparam int unsigned FRAMES_AHEAD = 2;
  localparam int unsigned AHEAD_W = $clog2(FRAMES_AHEAD + 1);

  logic [AHEAD_W-1:0] ahead_q;
  logic [AHEAD_W-1:0] denoise_ahead_q;
  logic hold;
  logic sof_fire;

  // frames in the engine and the chain that the statistics or the blender has not latched
  assign hold = fc_gate_sof && ((ahead_q == AHEAD_W'(FRAMES_AHEAD))
      || (denoise_ahead_q == AHEAD_W'(FRAMES_AHEAD)));
  assign gate_eng_valid = fc_gate_valid && !hold;
  assign gate_fc_ready = eng_gate_ready && !hold;
  assign sof_fire = gate_eng_valid && eng_gate_ready && fc_gate_sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (sof_fire != stats_gate_start) begin
      ahead_q <= sof_fire ? ahead_q + 1'b1 : ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denoise_ahead_q <= '0;
    end else if (sof_fire != denoise_gate_start) begin
      denoise_ahead_q <= sof_fire ? denoise_ahead_q + 1'b1 : denoise_ahead_q - 1'b1;
    end
  end

endmodule
