// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_hdr_merge_chk
  import egb_pkg::*;
  import egb_hdr_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 ctrl_merge_valid,
    // the long pixels, the knots and the enable are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input egb_hdr_pair_t                                        ctrl_merge_pair,
    input egb_hdr_cfg_t  [               1:0]                   ctrl_merge_cfg,
    input logic          [HDR_MERGE_STAGES:1]                   valid_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 merge_ctrl_valid,
    input logic          [               1:0][ AXIS_DATA_W-1:0] merge_ctrl_data,
    input logic          [               1:0][HDR_WEIGHT_W-1:0] weight_s4,
    input logic          [               1:0][  HDR_LUMA_W-1:0] merged_luma_s7,
    input logic signed   [               1:0][HDR_CHROMA_W-1:0] merged_chroma_s8
);

  localparam logic [HDR_LUMA_W-1:0] LUMA_LIMIT = 20'd1047552;
  localparam logic signed [HDR_CHROMA_W-1:0] CHROMA_LIMIT = 20'sd523264;

  // the pair that entered k clocks ago, whether valid or not
  logic [HDR_MERGE_STAGES:1] expect_valid_q;
  logic [HDR_MERGE_STAGES:1] pass_q;
  logic [HDR_MERGE_STAGES:1] lone_q;
  logic [HDR_MERGE_STAGES:1][1:0][HDR_PIX_W-1:0] short_q;
  logic [8:1][1:0] merged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[HDR_MERGE_STAGES-1:1], ctrl_merge_valid};
    end
  end

  always_ff @(posedge clk) begin
    pass_q <= {pass_q[HDR_MERGE_STAGES-1:1], ctrl_merge_pair.pass};
    lone_q <= {lone_q[HDR_MERGE_STAGES-1:1], ctrl_merge_pair.lone};
    short_q <= {short_q[HDR_MERGE_STAGES-1:1], ctrl_merge_pair.short_pix};
    merged_q <= {
      merged_q[7:1], !ctrl_merge_pair.pass && !ctrl_merge_pair.lone, !ctrl_merge_pair.pass
    };
  end

  logic second_out;

  assign second_out = merge_ctrl_valid && !lone_q[HDR_MERGE_STAGES];

  // input settings
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_merge_valid && !ctrl_merge_pair.pass |->
      (ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].ratio >= HDR_RATIO_MIN)
      && (ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].ratio <= HDR_RATIO_MAX))
  else $error("merge pair takes a ratio outside the commit's limits");

  // latency
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(merge_ctrl_valid))
  else $error("unknown merge output valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctrl_valid == expect_valid_q[HDR_MERGE_STAGES])
  else $error("merge output valid not exactly HDR_MERGE_STAGES clocks after its pair");

  // output words
  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_valid |-> !$isunknown(
      merge_ctrl_data[0]
  ) && (merge_ctrl_data[0][23:20] == '0))
  else $error("merge output pixel 0 unknown or with upper bits set");

  assert property (@(posedge clk) disable iff (!rst_n) second_out |-> !$isunknown(
      merge_ctrl_data[1]
  ) && (merge_ctrl_data[1][23:20] == '0))
  else $error("merge output pixel 1 unknown or with upper bits set");

  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_valid && pass_q[HDR_MERGE_STAGES]
      |-> merge_ctrl_data[0][HDR_PIX_W-1:0] == short_q[HDR_MERGE_STAGES][0])
  else $error("passed-through pixel 0 changed");

  assert property (@(posedge clk) disable iff (!rst_n) second_out && pass_q[HDR_MERGE_STAGES]
      |-> merge_ctrl_data[1][HDR_PIX_W-1:0] == short_q[HDR_MERGE_STAGES][1])
  else $error("passed-through pixel 1 changed");

  // ranges of the merge arithmetic with the ratio inside its limits
  for (genvar pixel = 0; pixel < 2; pixel++) begin : g_pixel
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[4] && merged_q[4][pixel] |-> weight_s4[pixel] <= HDR_WEIGHT_ONE)
    else $error("blend weight above one");

    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[7] && merged_q[7][pixel] |-> merged_luma_s7[pixel] <= LUMA_LIMIT)
    else $error("merged luma above 1047552");

    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[8] && merged_q[8][pixel] |-> $signed(
        merged_chroma_s8[pixel]
    ) <= CHROMA_LIMIT)
    else $error("merged chroma above 523264");
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
