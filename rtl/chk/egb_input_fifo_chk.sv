// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_input_fifo_chk #(
    parameter int unsigned ENTRY_W = 23,
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WORD_ENTRIES = 11,
    parameter int unsigned RAM_WORDS = 373,
    parameter int unsigned INDEX_W = $clog2(WORD_ENTRIES + 1),
    parameter int unsigned RAM_COUNT_W = $clog2(RAM_WORDS + 1),
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_fire,
    input logic                   pop_fire,
    input logic                   push_full,
    input logic                   pop_valid,
    input logic [    ENTRY_W-1:0] push_data,
    input logic [    ENTRY_W-1:0] pop_data,
    input logic [    INDEX_W-1:0] pack_count_q,
    input logic                   pack_to_word,
    input logic                   write_valid_q,
    input logic                   write_ram,
    input logic [    INDEX_W-1:0] write_count_q,
    input logic [RAM_COUNT_W-1:0] ram_words_q,
    input logic                   incoming_valid,
    input logic [            1:0] slot_valid_q,
    input logic                   slot_head_done,
    input logic [    COUNT_W-1:0] count_q
);

  localparam int unsigned STALL_LIMIT = 3;

  logic tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [ENTRY_W-1:0] tracked_q;
  logic track_push;
  logic track_due;
  logic [3:0] stall_q;

  // one beat followed at a time, with the count of beats ahead of it
  assign track_push = push_fire && !tracking_q;
  assign track_due  = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (track_push) begin
      tracking_q <= 1'b1;
      ahead_q <= count_q - COUNT_W'(pop_fire);
    end else if (tracking_q && pop_fire) begin
      tracking_q <= (ahead_q != '0);
      ahead_q <= ahead_q - COUNT_W'(ahead_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      tracked_q <= push_data;
    end
  end

  // cycles with beats inside and none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if ((count_q != '0) && !pop_valid) begin
      stall_q <= stall_q + 4'(stall_q != '1);
    end else begin
      stall_q <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) push_full == (count_q == COUNT_W'(DEPTH)))
  else $error("fifo full flag other than at the depth");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> count_q != '0)
  else $error("fifo offers a beat while empty");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_fire && track_due |-> pop_data == tracked_q)
  else $error("fifo beat lost, duplicated or out of order");

  assert property (@(posedge clk) disable iff (!rst_n) stall_q < 4'(STALL_LIMIT))
  else $error("fifo holds beats and offers none for three cycles");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH))
  else $error("fifo count over its depth");

  assert property (@(posedge clk) disable iff (!rst_n) pack_count_q < INDEX_W'(WORD_ENTRIES))
  else $error("packer full, a push could be refused");

  assert property (@(posedge clk) disable iff (!rst_n) pack_to_word |-> !write_valid_q)
  else $error("word register overwritten");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_ram |-> (write_count_q == INDEX_W'(WORD_ENTRIES)) && (ram_words_q < RAM_COUNT_W'(RAM_WORDS)))
  else $error("partial word or full ram on a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      incoming_valid |-> !slot_valid_q[1] || slot_head_done)
  else $error("read slot overrun");

  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[1] |-> slot_valid_q[0])
  else $error("read slots out of order");

  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count_q != '0)
  else $error("pop from an empty fifo");

  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0) |-> !slot_valid_q[0] && (ram_words_q == '0) && !write_valid_q &&
      (pack_count_q == '0))
  else $error("storage holds beats the count does not");

  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [COUNT_W-1:0] count_prev_q;
  logic pop_fire_prev_q;

  always_ff @(posedge clk) begin
    count_prev_q <= count_q;
    pop_fire_prev_q <= pop_fire;
  end

  // a push is never refused below the depth
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |=> count_q == count_prev_q + COUNT_W'(1) - COUNT_W'(pop_fire_prev_q))
  else $error("count out of step");

endmodule
