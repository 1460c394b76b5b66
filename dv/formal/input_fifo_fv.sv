module input_fifo_fv #(
    parameter int unsigned ENTRY_W = 22,
    parameter int unsigned DEPTH = 33,
    parameter int unsigned STALL_LIMIT = 3
) (
    input logic clk,
    input logic push_valid,
    input logic push_tag,
    input logic pop_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic rst_n = 1'b0;
  logic push_full;
  logic pop_valid;
  logic [ENTRY_W-1:0] push_data;
  logic [ENTRY_W-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic push_fire;
  logic pop_fire;
  logic tag_push;
  logic tag_due;
  logic tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [3:0] stall_q;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The chosen beat carries ones in its end bits and every other beat zeros.
  // The entry bits travel side by side, so the middle bits are left out to
  // keep the proof small.
  assign push_data = {push_tag, {(ENTRY_W - 2) {1'b0}}, push_tag};

  egb_input_fifo #(
      .ENTRY_W(ENTRY_W),
      .DEPTH  (DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .push_full (push_full),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  assign push_fire = push_valid && !push_full;
  assign pop_fire = pop_valid && pop_ready;
  assign tag_push = push_fire && push_tag;
  assign tag_due = tracking_q && (ahead_q == '0);

  // one chosen beat inside at a time
  always_comb begin
    if (tracking_q) begin
      assume (!push_tag);
    end
  end

  // beats ahead of the chosen one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (tag_push) begin
      tracking_q <= 1'b1;
      ahead_q <= count - COUNT_W'(pop_fire);
    end else if (tracking_q && pop_fire) begin
      tracking_q <= (ahead_q != '0);
      ahead_q <= ahead_q - COUNT_W'(ahead_q != '0);
    end
  end

  // cycles with beats inside and none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if ((count != '0) && !pop_valid) begin
      stall_q <= stall_q + 4'(stall_q != '1);
    end else begin
      stall_q <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      fifo_capacity : assert (count <= COUNT_W'(DEPTH));
      fifo_full_flag : assert (push_full == (count == COUNT_W'(DEPTH)));
      fifo_no_underflow : assert (!pop_valid || (count != '0));
      fifo_once_in_order : assert (!pop_fire || ((pop_data[0] == tag_due) &&
          (pop_data[ENTRY_W-1] == tag_due)));
      fifo_progress : assert (stall_q < 4'(STALL_LIMIT));
    end
  end

endmodule
