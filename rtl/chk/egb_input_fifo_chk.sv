// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_input_fifo_chk #(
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

  // a push is never refused below the depth
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |=> count_q == $past(
      count_q
  ) + COUNT_W'(1) - COUNT_W'($past(
      pop_fire
  )))
  else $error("count out of step");

endmodule
