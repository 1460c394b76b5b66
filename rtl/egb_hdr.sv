module egb_hdr
  import egb_pkg::*;
  import egb_hdr_pkg::*;
#(
    // the integration names of the parameters match the package constants they default to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    parameter int unsigned HDR_LINES = egb_pkg::HDR_LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              s_axis_video_tvalid,
    output logic                              s_axis_video_tready,
    input  logic            [AXIS_DATA_W-1:0] s_axis_video_tdata,
    input  logic                              s_axis_video_tuser,
    input  logic                              s_axis_video_tlast,
    input  logic                              s_axis_short_tvalid,
    output logic                              s_axis_short_tready,
    input  logic            [AXIS_DATA_W-1:0] s_axis_short_tdata,
    input  logic                              s_axis_short_tuser,
    input  logic                              s_axis_short_tlast,
    input  egb_hdr_cfg_t                      regs_hdr_cfg,
    input  logic                              regs_hold,
    output logic                              hdr_fc_valid,
    output logic            [AXIS_DATA_W-1:0] hdr_fc_data,
    output logic                              hdr_fc_user,
    output logic                              hdr_fc_last,
    output logic                              hdr_fc_merged,
    output logic                              hdr_fc_sof_held,
    output egb_hdr_events_t                   hdr_regs_events
);

  localparam int unsigned SLOT_W = $clog2(HDR_LINES);
  localparam int unsigned X_W = $clog2(MAX_WIDTH + 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(HDR_LINES - 1);

  typedef enum logic [1:0] {
    MODE_PASS,
    MODE_STORE,
    MODE_DROP
  } long_mode_e;

  // input transfers
  logic long_take;
  logic long_sof;
  logic short_take;
  logic short_sof;

  // settings and modes
  egb_hdr_cfg_t cfg_q;
  egb_hdr_cfg_t cfg_next;
  egb_hdr_cfg_t [1:0] cfg_copy_q;
  logic cfg_write;
  logic enable_last_q;
  logic enable_commit;
  long_mode_e long_mode_q;
  long_mode_e long_mode_start;
  long_mode_e long_mode_now;
  logic short_merge_q;
  logic short_merge_start;
  logic short_merge_now;
  logic short_end;
  logic short_sel_q;
  logic short_sel_now;
  logic copy_write;

  // entry toward the pair pipeline
  logic long_pass_beat;
  logic short_merge_beat;
  logic entry_valid_d;
  logic entry_flush_d;
  logic entry_valid_q;
  logic entry_flush_q;
  logic entry_user_q;
  logic entry_last_q;
  logic entry_merged_q;
  logic entry_sel_q;
  logic [AXIS_DATA_W-1:0] entry_data_q;

  // long lines
  logic long_store_q;
  logic long_cut_q;
  logic long_user_q;
  logic long_last_q;
  logic [HDR_PIX_W-1:0] long_pix_q;
  logic long_sof_s1;
  logic [X_W-1:0] long_x_q;
  logic [X_W-1:0] long_x;
  logic [X_W-1:0] long_width_q;
  logic long_width_known_q;
  logic long_width_seen;
  logic [COORD_W-1:0] long_y_q;
  logic [COORD_W-1:0] long_y;
  logic [HDR_SEQ_W-1:0] long_seq_q;
  logic [HDR_SEQ_W-1:0] long_seq;
  logic long_error_q;
  logic long_error_seen;
  logic [COORD_W-1:0] long_error_line_q;
  logic long_past_length;
  logic long_early_last;
  logic long_error_now;
  logic long_line_open_q;
  logic [SLOT_W-1:0] long_first_slot_q;
  logic [SLOT_W-1:0] long_first_slot;
  logic [SLOT_W-1:0] store_ctrl_next_slot;
  logic ctrl_store_long_valid;
  logic ctrl_store_long_claim;
  egb_hdr_tag_t ctrl_store_long_tag;
  logic ctrl_store_long_end;
  logic ctrl_store_long_abort;

  // short lines
  logic short_s1;
  logic short_sof_s1;
  logic short_line_start_q;
  logic short_line_first;
  logic [COORD_W-1:0] short_y_q;
  logic [COORD_W-1:0] short_y;
  logic [SLOT_W-1:0] short_slot_q;
  logic [SLOT_W-1:0] short_slot;
  logic [HDR_SEQ_W-1:0] short_seq_q;
  logic [HDR_SEQ_W-1:0] short_seq;
  logic short_track_q;
  logic short_error_q;
  logic [COORD_W-1:0] short_error_line_q;
  logic short_error;
  logic [COORD_W-1:0] short_error_line;
  logic ctrl_store_short_valid;
  logic ctrl_store_short_first;
  logic ctrl_store_short_allow;
  logic [SLOT_W-1:0] ctrl_store_short_slot;
  egb_hdr_tag_t ctrl_store_short_tag;

  // store and datapath, whose valids only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic store_ctrl_valid;
  logic merge_ctrl_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic store_ctrl_hit;
  logic [HDR_PIX_W-1:0] store_ctrl_pix;
  logic store_ctrl_unmerged;
  logic ctrl_merge_valid;
  egb_hdr_pair_t ctrl_merge_pair;
  logic [1:0][AXIS_DATA_W-1:0] merge_ctrl_data;

  // events
  logic drop_start;
  logic drop_owed_q;
  logic pair_regs_miss;
  logic off_drop_q;
  logic short_drop_q;
  logic long_error_event_q;
  logic unmerged_q;

  // input transfers
  assign s_axis_video_tready = rst_n;
  assign s_axis_short_tready = rst_n;
  assign long_take = s_axis_video_tvalid && s_axis_video_tready;
  assign long_sof = long_take && s_axis_video_tuser;
  assign short_take = s_axis_short_tvalid && s_axis_short_tready;
  assign short_sof = short_take && s_axis_short_tuser;

  // commit at the long start of frame
  assign cfg_write = long_sof && !regs_hold;
  assign cfg_next = cfg_write ? regs_hdr_cfg : cfg_q;
  assign enable_commit = regs_hold ? enable_last_q : regs_hdr_cfg.enable;

  // The enable lives in enable_last_q alone. The other fields of cfg_q are read only
  // by merged frames, whose long frame had a commit that set the enable and wrote them.
  always_ff @(posedge clk) begin
    if (cfg_write) begin
      cfg_q <= regs_hdr_cfg;
    end
  end

  always_comb begin
    if (enable_commit) begin
      long_mode_start = MODE_STORE;
    end else if (enable_last_q) begin
      long_mode_start = MODE_DROP;
    end else begin
      long_mode_start = MODE_PASS;
    end
  end

  assign long_mode_now = long_sof ? long_mode_start : long_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_mode_q   <= MODE_PASS;
      enable_last_q <= 1'b0;
    end else if (long_sof) begin
      long_mode_q   <= long_mode_start;
      enable_last_q <= enable_commit;
    end
  end

  // short frame pairing
  assign short_merge_start = (long_mode_now == MODE_STORE);
  assign short_end = long_sof && (long_mode_start == MODE_PASS) && short_merge_q;
  assign short_merge_now = short_sof ? short_merge_start : short_merge_q && !short_end;
  assign copy_write = short_sof && short_merge_start;
  assign short_sel_now = copy_write ? !short_sel_q : short_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_merge_q <= 1'b0;
      short_sel_q   <= 1'b0;
    end else begin
      short_merge_q <= short_merge_now;
      short_sel_q   <= short_sel_now;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_write) begin
      cfg_copy_q[short_sel_now] <= cfg_next;
    end
  end

  // beats of the selected stream
  assign long_pass_beat = long_take && (long_mode_now == MODE_PASS);
  assign short_merge_beat = short_take && short_merge_now;
  assign entry_valid_d = long_pass_beat || short_merge_beat;
  assign entry_flush_d = (long_sof && (long_mode_q == MODE_PASS)) || (short_sof && short_merge_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      entry_flush_q <= 1'b0;
    end else begin
      entry_valid_q <= entry_valid_d;
      entry_flush_q <= entry_flush_d;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid_d) begin
      entry_merged_q <= short_merge_beat;
      entry_sel_q <= short_sel_now;
      if (short_merge_beat) begin
        entry_user_q <= s_axis_short_tuser;
        entry_last_q <= s_axis_short_tlast;
        entry_data_q <= s_axis_short_tdata;
      end else begin
        entry_user_q <= s_axis_video_tuser;
        entry_last_q <= s_axis_video_tlast;
        entry_data_q <= s_axis_video_tdata;
      end
    end
  end

  // long beats of stored frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_store_q <= 1'b0;
      long_cut_q   <= 1'b0;
    end else begin
      long_store_q <= long_take && (long_mode_now == MODE_STORE);
      long_cut_q   <= long_sof;
    end
  end

  always_ff @(posedge clk) begin
    if (long_take) begin
      long_user_q <= s_axis_video_tuser;
      long_last_q <= s_axis_video_tlast;
      long_pix_q  <= s_axis_video_tdata[HDR_PIX_W-1:0];
    end
  end

  // line length checks
  assign long_sof_s1 = long_store_q && long_user_q;
  assign long_x = long_sof_s1 ? '0 : long_x_q;
  assign long_y = long_sof_s1 ? '0 : long_y_q;
  assign long_seq = long_sof_s1 ? long_seq_q + 1'b1 : long_seq_q;
  assign long_width_seen = !long_sof_s1 && long_width_known_q;
  assign long_error_seen = !long_sof_s1 && long_error_q;

  // A line that runs past its length stops at the beat that shows it, while one that ends
  // early is written to its tlast, which ends its slot.
  assign long_past_length = long_width_seen ? (long_x == long_width_q) :
      (long_x == X_W'(MAX_WIDTH));
  assign long_early_last = long_width_seen && long_last_q && (long_x + 1'b1 != long_width_q);
  assign long_error_now = long_store_q && !long_error_seen && (long_past_length || long_early_last);

  // store writes
  assign ctrl_store_long_valid = long_store_q && !long_error_seen && !long_past_length;
  assign ctrl_store_long_claim = ctrl_store_long_valid && (long_x == '0);
  assign ctrl_store_long_tag = '{seq: long_seq, line: long_y};
  assign ctrl_store_long_end = ctrl_store_long_valid && long_last_q;
  // a claim in the clock of a cut takes the store's write side, so no abort goes with it
  assign ctrl_store_long_abort = long_line_open_q &&
      ((long_store_q && !long_error_seen && long_past_length) ||
      (long_cut_q && !ctrl_store_long_claim));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_x_q <= '0;
      long_y_q <= '0;
      long_seq_q <= '0;
      long_width_q <= '0;
      long_width_known_q <= 1'b0;
      long_error_q <= 1'b0;
      long_error_line_q <= '0;
      long_line_open_q <= 1'b0;
      long_first_slot_q <= '0;
    end else begin
      if (long_store_q && !long_error_seen) begin
        long_x_q <= long_last_q ? '0 : long_x + 1'b1;
        long_y_q <= long_last_q ? long_y + 1'b1 : long_y;
        long_seq_q <= long_seq;
        long_error_q <= long_past_length || long_early_last;
        if (!long_width_seen && long_last_q) begin
          long_width_q <= long_x + 1'b1;
        end
        long_width_known_q <= long_width_seen || long_last_q;
      end
      if (long_error_now) begin
        long_error_line_q <= long_y;
      end
      if (ctrl_store_long_claim || ctrl_store_long_end || ctrl_store_long_abort) begin
        long_line_open_q <= ctrl_store_long_claim && !long_last_q;
      end
      if (ctrl_store_long_claim && (long_y == '0)) begin
        long_first_slot_q <= store_ctrl_next_slot;
      end
    end
  end

  // short lines of merged frames
  assign short_s1 = entry_valid_q && entry_merged_q;
  assign short_sof_s1 = short_s1 && entry_user_q;
  assign short_line_first = entry_user_q || short_line_start_q;
  assign long_first_slot = long_sof_s1 ? store_ctrl_next_slot : long_first_slot_q;
  assign short_y = entry_user_q ? '0 : short_y_q;
  assign short_slot = entry_user_q ? long_first_slot : short_slot_q;
  assign short_seq = entry_user_q ? long_seq : short_seq_q;

  // The paired long frame may still be arriving, so its error state is read live
  // until the next long start of frame and kept from then on.
  always_comb begin
    if (short_sof_s1) begin
      short_error = long_error_seen;
      short_error_line = long_error_line_q;
    end else if (short_track_q) begin
      short_error = long_error_q;
      short_error_line = long_error_line_q;
    end else begin
      short_error = short_error_q;
      short_error_line = short_error_line_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_line_start_q <= 1'b1;
      short_y_q <= '0;
      short_slot_q <= '0;
      short_seq_q <= '0;
      short_track_q <= 1'b0;
      short_error_q <= 1'b0;
      short_error_line_q <= '0;
    end else begin
      if (short_s1) begin
        short_line_start_q <= entry_last_q;
      end
      if (short_s1 && short_line_first) begin
        short_y_q <= short_y + 1'b1;
        short_slot_q <= (short_slot == SLOT_LAST) ? '0 : short_slot + 1'b1;
      end
      if (short_sof_s1) begin
        short_seq_q <= short_seq;
      end
      if (short_sof_s1 || long_cut_q) begin
        short_track_q <= short_sof_s1;
      end
      short_error_q <= short_error;
      short_error_line_q <= short_error_line;
    end
  end

  assign ctrl_store_short_valid = short_s1;
  assign ctrl_store_short_first = short_s1 && short_line_first;
  assign ctrl_store_short_allow = !(short_error && (short_y >= short_error_line));
  assign ctrl_store_short_slot  = short_slot;
  assign ctrl_store_short_tag   = '{seq: short_seq, line: short_y};

  egb_hdr_store #(
      .MAX_WIDTH(MAX_WIDTH),
      .HDR_LINES(HDR_LINES)
  ) u_store (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_store_long_valid (ctrl_store_long_valid),
      .ctrl_store_long_claim (ctrl_store_long_claim),
      .ctrl_store_long_tag   (ctrl_store_long_tag),
      .ctrl_store_long_pix   (long_pix_q),
      .ctrl_store_long_end   (ctrl_store_long_end),
      .ctrl_store_long_abort (ctrl_store_long_abort),
      .store_ctrl_next_slot  (store_ctrl_next_slot),
      .ctrl_store_short_valid(ctrl_store_short_valid),
      .ctrl_store_short_first(ctrl_store_short_first),
      .ctrl_store_short_allow(ctrl_store_short_allow),
      .ctrl_store_short_slot (ctrl_store_short_slot),
      .ctrl_store_short_tag  (ctrl_store_short_tag),
      .store_ctrl_valid      (store_ctrl_valid),
      .store_ctrl_hit        (store_ctrl_hit),
      .store_ctrl_pix        (store_ctrl_pix),
      .store_ctrl_unmerged   (store_ctrl_unmerged)
  );

  egb_hdr_pair u_pair (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_pair_valid (entry_valid_q),
      .ctrl_pair_flush (entry_flush_q),
      .ctrl_pair_user  (entry_user_q),
      .ctrl_pair_last  (entry_last_q),
      .ctrl_pair_merged(entry_merged_q),
      .ctrl_pair_sel   (entry_sel_q),
      .ctrl_pair_first (short_line_first),
      .ctrl_pair_data  (entry_data_q),
      .store_ctrl_hit  (store_ctrl_hit),
      .store_ctrl_pix  (store_ctrl_pix),
      .ctrl_merge_valid(ctrl_merge_valid),
      .ctrl_merge_pair (ctrl_merge_pair),
      .merge_ctrl_data (merge_ctrl_data),
      .hdr_fc_valid    (hdr_fc_valid),
      .hdr_fc_data     (hdr_fc_data),
      .hdr_fc_user     (hdr_fc_user),
      .hdr_fc_last     (hdr_fc_last),
      .hdr_fc_merged   (hdr_fc_merged),
      .hdr_fc_sof_held (hdr_fc_sof_held),
      .pair_regs_miss  (pair_regs_miss)
  );

  egb_hdr_merge u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_merge_valid(ctrl_merge_valid),
      .ctrl_merge_pair (ctrl_merge_pair),
      .ctrl_merge_cfg  (cfg_copy_q),
      .merge_ctrl_valid(merge_ctrl_valid),
      .merge_ctrl_data (merge_ctrl_data)
  );

  // events
  // A passed-through long frame can end a merged short frame in the clock in which the next
  // short frame starts and is dropped, so the second of the two drops is counted a clock later.
  assign drop_start = short_sof && !short_merge_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_owed_q <= 1'b0;
      off_drop_q <= 1'b0;
      short_drop_q <= 1'b0;
      long_error_event_q <= 1'b0;
      unmerged_q <= 1'b0;
    end else begin
      drop_owed_q <= (drop_start && short_end) || (drop_owed_q && (drop_start || short_end));
      off_drop_q <= long_sof && (long_mode_start == MODE_DROP);
      short_drop_q <= drop_start || short_end || drop_owed_q;
      long_error_event_q <= long_error_now;
      unmerged_q <= store_ctrl_unmerged;
    end
  end

  always_comb begin
    hdr_regs_events = '0;
    hdr_regs_events.start = long_sof;
    hdr_regs_events.miss = pair_regs_miss;
    hdr_regs_events.long_error = long_error_event_q;
    hdr_regs_events.unmerged = unmerged_q;
    hdr_regs_events.short_drop = short_drop_q;
    hdr_regs_events.off_drop = off_drop_q;
  end

endmodule
