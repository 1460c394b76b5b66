module line_map_fv
  import egb_pkg::*;
#(
    parameter int unsigned MAX_AGE = 64
) (
    input logic                                      clk,
    input logic                                      commit,
    input logic                                      commit_invalidate,
    input logic                                      wb_fc_line_valid,
    input egb_line_done_t                            wb_fc_line,
    input logic           [COORD_W-1:0]              lookup_line,
    input logic           [        1:0][COORD_W-1:0] lookup_next_line,
    input logic           [COORD_W-1:0]              line_choice
);

  localparam int unsigned DIST_W = 8;

  logic rst_n = 1'b0;
  logic invalidate;
  logic lookup_init;
  logic [1:0] lookup_next_init;
  logic [FRAME_SEQ_W-1:0] seq_q;
  logic [FRAME_SEQ_W-1:0] report_age;
  logic [COORD_W-1:0] line_q;
  logic seen_q;
  logic [DIST_W-1:0] dist_q;
  logic clear_allowed;
  logic spec_q;
  logic spec_d;
  logic design_prev_q;
  logic clear_allowed_q;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // chosen line, any value held for the whole run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= line_choice;
    end
  end

  always_comb begin
    assume (line_q < COORD_W'(MAX_HEIGHT));
  end

  // frame sequence as the frame controller drives it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (commit) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  assign invalidate = commit && commit_invalidate;

  // a report comes from a committed frame at most MAX_AGE frames back
  assign report_age = seq_q - wb_fc_line.seq;

  always_comb begin
    if (wb_fc_line_valid) begin
      assume ((report_age != '0) && (report_age <= FRAME_SEQ_W'(MAX_AGE)));
    end
  end

  egb_line_map u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate      (invalidate),
      .invalidate_seq  (seq_q),
      .frame_seq       (seq_q),
      .wb_fc_line_valid(wb_fc_line_valid),
      .wb_fc_line      (wb_fc_line),
      .lookup_line     (lookup_line),
      .lookup_init     (lookup_init),
      .lookup_next_line(lookup_next_line),
      .lookup_next_init(lookup_next_init)
  );

  // frames since the last invalidation, counted without wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      dist_q <= '0;
    end else if (invalidate) begin
      seen_q <= 1'b1;
      dist_q <= DIST_W'(1);
    end else if (commit && (dist_q != '1)) begin
      dist_q <= dist_q + 1'b1;
    end
  end

  // reference bit of the chosen line
  assign clear_allowed = wb_fc_line_valid && !wb_fc_line.error && !invalidate &&
      (!seen_q || (DIST_W'(report_age) <= dist_q));

  always_comb begin
    spec_d = spec_q;
    if (invalidate) begin
      spec_d = 1'b1;
    end else if (wb_fc_line_valid && (wb_fc_line.line == line_q)) begin
      if (wb_fc_line.error) begin
        spec_d = 1'b1;
      end else if (clear_allowed) begin
        spec_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q <= 1'b1;
    end else begin
      spec_q <= spec_d;
    end
  end

  // design bit of the chosen line, one cycle back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      design_prev_q   <= 1'b1;
      clear_allowed_q <= 1'b0;
    end else begin
      design_prev_q   <= u_dut.map_q[line_q];
      clear_allowed_q <= clear_allowed && (wb_fc_line.line == line_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      map_clear_rule : assert (!(design_prev_q && !u_dut.map_q[line_q]) || clear_allowed_q);
      map_matches_spec : assert ((lookup_line != line_q) || (lookup_init == spec_q));
      next_matches_spec :
      assert ((lookup_next_line[0] != line_q) || (lookup_next_init[0] == spec_d));
      next_matches_spec_second :
      assert ((lookup_next_line[1] != line_q) || (lookup_next_init[1] == spec_d));

      // strengthening for induction
      map_bit_state : assert (u_dut.map_q[line_q] == spec_q);
      guard_only_after_invalidate : assert (!u_dut.guard_q || seen_q);
      guard_distance :
      assert (!u_dut.guard_q || ((seq_q - u_dut.guard_seq_q) == dist_q) &&
          (dist_q <= DIST_W'(MAX_AGE)));
      guard_dropped_late : assert (u_dut.guard_q || !seen_q || (dist_q >= DIST_W'(MAX_AGE)));
    end
  end

endmodule
