module egb_zone_lookup
  import egb_pkg::*;
(
    input  logic                    clk,
    input  egb_zone_t [  ZONES-1:0] zone,
    input  logic      [  ZONES-1:0] pending,
    input  logic      [COORD_W-1:0] x,
    input  logic      [COORD_W-1:0] y,
    output logic      [  ZONES-1:0] zone_hit_s2,
    output logic                    freeze_s2,
    output logic                    init_s2
);

  logic [ZONES-1:0] enable_s1;
  logic [ZONES-1:0] freeze_s1;
  logic [ZONES-1:0] pending_s1;
  logic [ZONES-1:0] inside_x_s1;
  logic [ZONES-1:0] inside_y_s1;
  logic [ZONES-1:0] zone_hit;

  // corner compares
  always_ff @(posedge clk) begin
    for (int index = 0; index < ZONES; index++) begin
      enable_s1[index]   <= zone[index].enable;
      freeze_s1[index]   <= zone[index].freeze;
      inside_x_s1[index] <= (x >= zone[index].x0) && (x <= zone[index].x1);
      inside_y_s1[index] <= (y >= zone[index].y0) && (y <= zone[index].y1);
    end
    pending_s1 <= pending;
  end

  // zone flags
  assign zone_hit = enable_s1 & inside_x_s1 & inside_y_s1;

  always_ff @(posedge clk) begin
    zone_hit_s2 <= zone_hit;
    freeze_s2 <= |(zone_hit & freeze_s1);
    init_s2 <= |(zone_hit & pending_s1);
  end

endmodule
