module egb_line_map
  import egb_pkg::*;
#(
    parameter int unsigned LOOKUPS = 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          invalidate,
    input  logic           [FRAME_SEQ_W-1:0]              invalidate_seq,
    input  logic           [FRAME_SEQ_W-1:0]              frame_seq,
    input  logic                                          wb_fc_line_valid,
    input  egb_line_done_t                                wb_fc_line,
    input  logic           [    COORD_W-1:0]              lookup_line,
    output logic                                          lookup_init,
    input  logic           [    LOOKUPS-1:0][COORD_W-1:0] lookup_next_line,
    output logic           [    LOOKUPS-1:0]              lookup_next_init
);

  // a guard older than this is dropped, long after every earlier frame closed
  localparam logic [FRAME_SEQ_W-1:0] GUARD_FRAMES = FRAME_SEQ_W'(64);
  localparam int unsigned LINE_SPAN = 2 ** COORD_W;

  logic [MAX_HEIGHT-1:0] map_q;
  logic [LINE_SPAN-1:0] lookup_map;
  logic guard_q;
  logic [FRAME_SEQ_W-1:0] guard_seq_q;
  logic [FRAME_SEQ_W-1:0] report_age;
  logic [FRAME_SEQ_W-1:0] guard_age;
  logic report_current;
  logic report_in_range;

  // seq guard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= 1'b0;
      guard_seq_q <= '0;
    end else if (invalidate) begin
      guard_q <= 1'b1;
      guard_seq_q <= invalidate_seq;
    end else if (guard_q && (guard_age >= GUARD_FRAMES)) begin
      guard_q <= 1'b0;
    end
  end

  assign report_age = wb_fc_line.seq - guard_seq_q;
  assign guard_age = frame_seq - guard_seq_q;
  assign report_current = !guard_q || !report_age[FRAME_SEQ_W-1];

  // map
  assign report_in_range = (wb_fc_line.line < COORD_W'(MAX_HEIGHT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '1;
    end else if (invalidate) begin
      map_q <= '1;
    end else if (wb_fc_line_valid && report_in_range) begin
      if (wb_fc_line.error) begin
        map_q[wb_fc_line.line] <= 1'b1;
      end else if (report_current) begin
        map_q[wb_fc_line.line] <= 1'b0;
      end
    end
  end

  // lines past the map read as initialized
  if (LINE_SPAN > MAX_HEIGHT) begin : g_pad
    assign lookup_map = {{(LINE_SPAN - MAX_HEIGHT) {1'b1}}, map_q};
  end else begin : g_full
    assign lookup_map = map_q;
  end

  assign lookup_init = lookup_map[lookup_line];

  // the bits as they will read after this clock, for lookups that are registered
  always_comb begin
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      lookup_next_init[lookup] = lookup_map[lookup_next_line[lookup]];
      if (invalidate) begin
        lookup_next_init[lookup] = 1'b1;
      end else if (wb_fc_line_valid && report_in_range
                   && (wb_fc_line.line == lookup_next_line[lookup])) begin
        if (wb_fc_line.error) begin
          lookup_next_init[lookup] = 1'b1;
        end else if (report_current) begin
          lookup_next_init[lookup] = 1'b0;
        end
      end
    end
  end

endmodule
