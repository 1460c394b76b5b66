// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_hdr_store_chk
  import egb_pkg::*;
  import egb_hdr_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned MAX_WIDTH  = egb_pkg::MAX_WIDTH,
    parameter  int unsigned HDR_LINES  = egb_pkg::HDR_LINES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SLOT_W     = $clog2(HDR_LINES),
    localparam int unsigned WORD_PIX   = 256 / HDR_PIX_W,
    localparam int unsigned LINE_WORDS = (MAX_WIDTH + WORD_PIX - 1) / WORD_PIX,
    localparam int unsigned RAM_WORDS  = HDR_LINES * (LINE_WORDS - 1),
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ctrl_store_long_valid,
    input logic                                  ctrl_store_long_claim,
    input egb_hdr_tag_t                          ctrl_store_long_tag,
    input logic         [         HDR_PIX_W-1:0] ctrl_store_long_pix,
    input logic                                  ctrl_store_long_end,
    input logic                                  ctrl_store_long_abort,
    input logic         [            SLOT_W-1:0] store_ctrl_next_slot,
    input logic                                  ctrl_store_short_valid,
    input logic                                  ctrl_store_short_first,
    input logic                                  ctrl_store_short_allow,
    input logic         [            SLOT_W-1:0] ctrl_store_short_slot,
    input egb_hdr_tag_t                          ctrl_store_short_tag,
    input logic                                  store_ctrl_valid,
    input logic                                  store_ctrl_hit,
    input logic                                  store_ctrl_unmerged,
    input logic                                  ram_req,
    input logic                                  ram_read,
    input logic                                  ram_write,
    input logic         [        RAM_ADDR_W-1:0] ram_addr,
    input logic         [WORD_PIX*HDR_PIX_W-1:0] write_word_q,
    input logic                                  read_load_s1,
    input logic                                  read_pending_q,
    input logic                                  short_lookup_s1,
    input logic                                  short_hit_s1,
    input logic         [            SLOT_W-1:0] short_slot_q
);

  localparam int unsigned WORD_BITS = WORD_PIX * HDR_PIX_W;
  localparam int unsigned POSITION_W = $clog2(MAX_WIDTH + 2);

  typedef logic [WORD_PIX-1:0][HDR_PIX_W-1:0] word_t;

  // where the word of a short result came from
  typedef struct packed {
    logic              ok;
    logic [SLOT_W-1:0] slot;
    int unsigned       word;
  } source_t;

  // long lines as the control sends them
  logic [SLOT_W-1:0] claim_slot_q;
  logic line_open_q;
  logic [SLOT_W-1:0] line_slot_q;
  logic [POSITION_W-1:0] line_count_q;
  word_t pack_q;
  logic [HDR_LINES-1:0] held_q;
  logic [HDR_LINES-1:0] ended_q;
  logic [HDR_LINES-1:0] pending_q;
  egb_hdr_tag_t [HDR_LINES-1:0] tag_q;

  logic claim;
  logic store;
  logic lookup;
  logic lookup_match;
  logic [SLOT_W-1:0] store_slot;
  int unsigned store_position;
  int unsigned store_word;
  int unsigned store_index;
  logic word_done;
  word_t pack_word;

  assign claim = ctrl_store_long_valid && ctrl_store_long_claim;
  assign store = ctrl_store_long_valid && !ctrl_store_long_abort &&
      (ctrl_store_long_claim || line_open_q);
  assign store_slot = ctrl_store_long_claim ? claim_slot_q : line_slot_q;
  assign store_position = ctrl_store_long_claim ? 0 : int'(line_count_q);
  assign store_word = store_position / WORD_PIX;
  assign store_index = store_position % WORD_PIX;
  assign word_done = store && (ctrl_store_long_end || (store_index == WORD_PIX - 1));

  always_comb begin
    pack_word = pack_q;
    pack_word[store_index] = ctrl_store_long_pix;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_slot_q <= '0;
      line_open_q <= 1'b0;
      line_slot_q <= '0;
      line_count_q <= '0;
      held_q <= '0;
      ended_q <= '0;
      pending_q <= '0;
    end else begin
      if (claim) begin
        claim_slot_q <= claim_slot_q + 1'b1;
        line_slot_q <= claim_slot_q;
        held_q[claim_slot_q] <= 1'b1;
        ended_q[claim_slot_q] <= 1'b0;
        pending_q[claim_slot_q] <= 1'b1;
      end
      if (lookup_match) begin
        pending_q[ctrl_store_short_slot] <= 1'b0;
      end
      if (claim || ctrl_store_long_abort || (store && ctrl_store_long_end)) begin
        line_open_q <= claim && !ctrl_store_long_abort && !ctrl_store_long_end;
      end
      if (store) begin
        line_count_q <= POSITION_W'(store_position + 1);
      end
      if (store && ctrl_store_long_end) begin
        ended_q[store_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      tag_q[claim_slot_q] <= ctrl_store_long_tag;
    end
    if (store) begin
      pack_q <= word_done ? word_t'('0) : pack_word;
    end
  end

  // the write of every complete word after word 0, due in the next clock
  logic write_due_q;
  logic [RAM_ADDR_W-1:0] write_due_addr_q;
  word_t write_due_word_q;
  logic [WORD_BITS-1:0] write_due_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_due_q <= 1'b0;
    end else begin
      write_due_q <= word_done && (store_word != 0);
    end
  end

  always_ff @(posedge clk) begin
    if (word_done && (store_word != 0)) begin
      write_due_addr_q <= RAM_ADDR_W'((store_word - 1) * HDR_LINES + int'(store_slot));
      write_due_word_q <= pack_word;
      write_due_mask_q <= {WORD_BITS{1'b1}} >> (HDR_PIX_W * (WORD_PIX - 1 - store_index));
    end
  end

  // short lines, looked up with the rules of the line store
  logic line_claimed;
  logic live;
  logic live_q;
  logic [SLOT_W-1:0] short_line_slot_q;
  logic [POSITION_W-1:0] short_count_q;
  int unsigned short_position;

  assign lookup = ctrl_store_short_valid && ctrl_store_short_first;
  assign lookup_match = lookup && ctrl_store_short_allow && held_q[ctrl_store_short_slot] &&
      ended_q[ctrl_store_short_slot] && (tag_q[ctrl_store_short_slot] == ctrl_store_short_tag) &&
      !(claim && (claim_slot_q == ctrl_store_short_slot));
  assign line_claimed = claim && (claim_slot_q == short_line_slot_q);
  assign live = lookup ? lookup_match : (live_q && !line_claimed);
  assign short_position = lookup ? 0 : int'(short_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      short_line_slot_q <= '0;
      short_count_q <= '0;
    end else begin
      live_q <= live;
      if (lookup) begin
        short_line_slot_q <= ctrl_store_short_slot;
      end
      if (ctrl_store_short_valid && (short_position <= MAX_WIDTH)) begin
        short_count_q <= POSITION_W'(short_position + 1);
      end
    end
  end

  // each short pixel's wanted word, and whether its line was live, three clocks on
  logic [2:0] valid_pipe_q;
  logic [2:0] live_pipe_q;
  logic [1:0][SLOT_W-1:0] slot_pipe_q;
  int unsigned word_pipe_q[2];
  logic word_ok_q;
  logic unmerged_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
      live_pipe_q <= '0;
      unmerged_due_q <= 1'b0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[1:0], ctrl_store_short_valid};
      live_pipe_q <= {live_pipe_q[1:0], ctrl_store_short_valid && live};
      unmerged_due_q <= claim && held_q[claim_slot_q] && pending_q[claim_slot_q];
    end
  end

  always_ff @(posedge clk) begin
    slot_pipe_q <= {slot_pipe_q[0], lookup ? ctrl_store_short_slot : short_line_slot_q};
    word_pipe_q[0] <= short_position / WORD_PIX;
    word_pipe_q[1] <= word_pipe_q[0];
  end

  // The word that a result reads is followed from the RAM pins and the loads of the current
  // word, and compared with the word and slot that the pixel's position needs.
  logic read_flight_q;
  logic [RAM_ADDR_W-1:0] read_flight_addr_q;
  source_t flight_source;
  source_t next_source_q;
  source_t current_source_q;

  assign flight_source = '{
          ok: 1'b1,
          slot: SLOT_W'(int'(read_flight_addr_q) % HDR_LINES),
          word: int'(read_flight_addr_q) / HDR_LINES + 1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_flight_q <= 1'b0;
      next_source_q <= '0;
      current_source_q <= '0;
    end else begin
      read_flight_q <= ram_req && !ram_write;
      if (read_load_s1) begin
        next_source_q.ok <= 1'b0;
      end else if (read_flight_q) begin
        next_source_q <= flight_source;
      end
      if (read_load_s1) begin
        if (short_lookup_s1) begin
          current_source_q <= '{ok: 1'b1, slot: short_slot_q, word: 0};
        end else begin
          current_source_q <= next_source_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_req && !ram_write) begin
      read_flight_addr_q <= ram_addr;
    end
    word_ok_q <= current_source_q.ok && (current_source_q.slot == slot_pipe_q[1]) &&
        (current_source_q.word == word_pipe_q[1]);
  end

  // clocks that the pending read has waited behind writes
  logic [1:0] read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= '0;
    end else if (read_pending_q && !ram_read && !read_load_s1) begin
      read_wait_q <= read_wait_q + 2'(read_wait_q != 2'd3);
    end else begin
      read_wait_q <= '0;
    end
  end

  // ram port
  assert property (@(posedge clk) disable iff (!rst_n)
      write_due_q |-> ram_req && ram_write && (ram_addr == write_due_addr_q) &&
      ((write_word_q & write_due_mask_q) == (write_due_word_q & write_due_mask_q)))
  else $error("store word not written to the ram in the clock after it was complete");

  assert property (@(posedge clk) disable iff (!rst_n) ram_req && ram_write |-> write_due_q)
  else $error("store ram written with no word due");

  // holds by the form of the port select, kept against later edits
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("store ram read and written in one clock");

  // read-ahead
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q < 2'd3)
  else $error("store read held back by writes for more than two clocks");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_load_s1 && !short_lookup_s1 && short_hit_s1 |-> next_source_q.ok)
  else $error("store read-ahead word missing when a hit steps onto it");

  assert property (@(posedge clk) disable iff (!rst_n)
      store_ctrl_valid && store_ctrl_hit |-> word_ok_q)
  else $error("store result taken from a word that was not read for its slot and position");

  // results
  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_valid == valid_pipe_q[2])
  else $error("store result not exactly three clocks after its short pixel");

  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_hit |-> live_pipe_q[2])
  else $error("store hit on a line whose tag did not match or whose slot was claimed since");

  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_unmerged == unmerged_due_q)
  else $error("store unmerged pulse other than in the clock after a claim of a pending slot");

  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_next_slot == claim_slot_q)
  else $error("store next slot not the count of claims");

  // control side
  assert property (@(posedge clk) disable iff (!rst_n)
      store && !ctrl_store_long_claim |-> line_count_q < POSITION_W'(MAX_WIDTH))
  else $error("store given more than MAX_WIDTH pixels of one line");

endmodule
