module egb_hdr_pair
  import egb_pkg::*;
  import egb_hdr_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             ctrl_pair_valid,
    input  logic                                             ctrl_pair_flush,
    input  logic                                             ctrl_pair_user,
    input  logic                                             ctrl_pair_last,
    input  logic                                             ctrl_pair_merged,
    input  logic                                             ctrl_pair_sel,
    input  logic                                             ctrl_pair_first,
    input  logic          [AXIS_DATA_W-1:0]                  ctrl_pair_data,
    input  logic                                             store_ctrl_hit,
    input  logic          [  HDR_PIX_W-1:0]                  store_ctrl_pix,
    output logic                                             ctrl_merge_valid,
    output egb_hdr_pair_t                                    ctrl_merge_pair,
    // bits 23:20 of the datapath are not used, the side pipeline carries them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [            1:0][AXIS_DATA_W-1:0] merge_ctrl_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             hdr_fc_valid,
    output logic          [AXIS_DATA_W-1:0]                  hdr_fc_data,
    output logic                                             hdr_fc_user,
    output logic                                             hdr_fc_last,
    output logic                                             hdr_fc_merged,
    output logic                                             hdr_fc_sof_held,
    output logic                                             pair_regs_miss
);

  localparam int unsigned WAIT = HDR_STORE_DELAY;
  localparam int unsigned STAGES = HDR_MERGE_STAGES;
  localparam int unsigned EXT_W = AXIS_DATA_W - HDR_PIX_W;

  // the input register, the store, the pair register, the datapath and the output register
  if (1 + WAIT + 1 + STAGES + 1 != HDR_DELAY) begin : g_delay_bad
    $error("the merge pipeline does not add up to HDR_DELAY");
  end

  typedef struct packed {
    logic                   user;
    logic                   last;
    logic                   merged;
    logic                   sel;
    logic                   first;
    logic [AXIS_DATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic                 user;
    logic                 last;
    logic                 merged;
    logic                 sel;
    logic                 has_long;
    logic [EXT_W-1:0]     ext;
    logic [HDR_PIX_W-1:0] short_pix;
    logic [HDR_PIX_W-1:0] long_pix;
  } pixel_t;

  // what travels beside the datapath
  typedef struct packed {
    logic                  lone;
    logic                  merged;
    logic [1:0]            user;
    logic [1:0]            last;
    logic [1:0][EXT_W-1:0] ext;
  } side_t;

  typedef struct packed {
    logic                   user;
    logic                   last;
    logic                   merged;
    logic [AXIS_DATA_W-1:0] data;
  } out_t;

  // store wait
  beat_t wait_in;
  logic [WAIT-1:0] wait_valid_q;
  logic [WAIT-1:0] wait_flush_q;
  beat_t [WAIT-1:0] wait_q;

  // pair assembly
  beat_t arrive;
  logic arrive_valid;
  logic arrive_flush;
  logic arrive_merged;
  logic arrive_hit;
  pixel_t arrive_pix;
  logic pend_valid_q;
  pixel_t pend_q;
  logic hold_valid_q;
  pixel_t hold_q;
  logic pair_now;
  logic cut_now;
  logic lone_last;
  logic pend_load;
  logic entry_now;
  pixel_t entry_first;
  // the partner's frame fields are those of the first pixel
  /* verilator lint_off UNUSEDSIGNAL */
  pixel_t entry_second;
  /* verilator lint_on UNUSEDSIGNAL */
  egb_hdr_pair_t entry_pair;
  side_t entry_side;

  // side pipeline and output
  side_t side_entry_q;
  logic [STAGES:1] side_valid_q;
  side_t [STAGES:1] side_q;
  side_t side_out;
  logic side_out_valid;
  out_t out_first;
  out_t out_second;
  logic second_valid_q;
  out_t second_q;
  out_t out_q;
  logic out_valid_q;

  // start of frame held
  logic pend_next_valid;
  logic pend_next_user;
  logic pipe_next_empty;
  logic sof_held_q;

  // misses
  logic line_missed_q;
  logic miss_now;
  logic miss_q;

  // store wait
  assign wait_in = '{
          user: ctrl_pair_user,
          last: ctrl_pair_last,
          merged: ctrl_pair_merged,
          sel: ctrl_pair_sel,
          first: ctrl_pair_first,
          data: ctrl_pair_data
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_flush_q <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[WAIT-2:0], ctrl_pair_valid};
      wait_flush_q <= {wait_flush_q[WAIT-2:0], ctrl_pair_flush};
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_pair_valid) begin
      wait_q[0] <= wait_in;
    end
    for (int stage = 1; stage < WAIT; stage++) begin
      if (wait_valid_q[stage-1]) begin
        wait_q[stage] <= wait_q[stage-1];
      end
    end
  end

  // arrival beside the store's answer
  assign arrive = wait_q[WAIT-1];
  assign arrive_valid = wait_valid_q[WAIT-1];
  assign arrive_flush = wait_flush_q[WAIT-1] || (arrive_valid && arrive.user);
  assign arrive_merged = arrive_valid && arrive.merged;
  assign arrive_hit = arrive_merged && store_ctrl_hit;

  // the long pixel is zeroed when absent, so that no unwritten store word reaches the datapath
  assign arrive_pix = '{
          user: arrive.user,
          last: arrive.last,
          merged: arrive.merged,
          sel: arrive.sel,
          has_long: arrive_hit,
          ext: arrive.merged ? '0 : arrive.data[AXIS_DATA_W-1:HDR_PIX_W],
          short_pix: arrive.data[HDR_PIX_W-1:0],
          long_pix: arrive_hit ? store_ctrl_pix : '0
      };

  // pairs and lone pixels
  assign pair_now = arrive_valid && pend_valid_q && !arrive_flush;
  assign cut_now = arrive_flush && pend_valid_q;
  assign lone_last = arrive_valid && arrive.last && !pair_now;
  assign pend_load = arrive_valid && !pair_now && !arrive.last;

  // A lone pixel with tlast enters the datapath a clock after its beat, so that it leaves
  // in the first-pixel slot one clock later than a pair would. It can then never meet an
  // entry of its own clock, such as the pixel that its start of frame cut.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      if (pend_load || pair_now || cut_now) begin
        pend_valid_q <= pend_load;
      end
      hold_valid_q <= lone_last;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_load) begin
      pend_q <= arrive_pix;
    end
    if (lone_last) begin
      hold_q <= arrive_pix;
    end
  end

  // datapath entry
  assign entry_now = hold_valid_q || pair_now || cut_now;
  assign entry_first = hold_valid_q ? hold_q : pend_q;
  assign entry_second = pair_now ? arrive_pix : entry_first;

  assign entry_pair = '{
          pass: !entry_first.merged,
          lone: !pair_now,
          cfg_sel: entry_first.sel,
          has_long: {entry_second.has_long, entry_first.has_long},
          short_pix: {entry_second.short_pix, entry_first.short_pix},
          long_pix: {entry_second.long_pix, entry_first.long_pix}
      };

  assign entry_side = '{
          lone: !pair_now,
          merged: entry_first.merged,
          user: {entry_second.user, entry_first.user},
          last: {entry_second.last, entry_first.last},
          ext: {entry_second.ext, entry_first.ext}
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_merge_valid <= 1'b0;
    end else begin
      ctrl_merge_valid <= entry_now;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_now) begin
      ctrl_merge_pair <= entry_pair;
      side_entry_q <= entry_side;
    end
  end

  // side pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[STAGES-1:1], ctrl_merge_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_merge_valid) begin
      side_q[1] <= side_entry_q;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (side_valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // output, the second pixel of a pair a clock after the first
  assign side_out = side_q[STAGES];
  assign side_out_valid = side_valid_q[STAGES];

  assign out_first = '{
          user: side_out.user[0],
          last: side_out.last[0],
          merged: side_out.merged,
          data: {side_out.ext[0], merge_ctrl_data[0][HDR_PIX_W-1:0]}
      };

  assign out_second = '{
          user: side_out.user[1],
          last: side_out.last[1],
          merged: side_out.merged,
          data: {side_out.ext[1], merge_ctrl_data[1][HDR_PIX_W-1:0]}
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      second_valid_q <= side_out_valid && !side_out.lone;
      out_valid_q <= side_out_valid || second_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (side_out_valid && !side_out.lone) begin
      second_q <= out_second;
    end
    if (side_out_valid || second_valid_q) begin
      out_q <= side_out_valid ? out_first : second_q;
    end
  end

  assign hdr_fc_valid = out_valid_q;
  assign hdr_fc_data = out_q.data;
  assign hdr_fc_user = out_q.user;
  assign hdr_fc_last = out_q.last;
  assign hdr_fc_merged = out_q.merged;

  // start of frame held
  // Taken from the next clock's pair register and pipeline, so the flop rises in the first
  // clock in which nothing sent ahead of the pending start of frame is left in the merge.
  assign pend_next_valid = (pend_load || pair_now || cut_now) ? pend_load : pend_valid_q;
  assign pend_next_user = pend_load ? arrive_pix.user : pend_q.user;
  assign pipe_next_empty = !entry_now && !ctrl_merge_valid && (side_valid_q == '0) &&
      !second_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_held_q <= 1'b0;
    end else begin
      sof_held_q <= pend_next_valid && pend_next_user && pipe_next_empty;
    end
  end

  assign hdr_fc_sof_held = sof_held_q;

  // one miss per short line with a pixel that has no long pixel
  assign miss_now = arrive_merged && !store_ctrl_hit && !(line_missed_q && !arrive.first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_missed_q <= 1'b0;
      miss_q <= 1'b0;
    end else begin
      if (arrive_merged) begin
        line_missed_q <= (line_missed_q && !arrive.first) || !store_ctrl_hit;
      end
      miss_q <= miss_now;
    end
  end

  assign pair_regs_miss = miss_q;

endmodule
