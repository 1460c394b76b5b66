module egb_hdr_store
  import egb_pkg::*;
  import egb_hdr_pkg::*;
#(
    // the integration names of the parameters match the package constants they default to
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    parameter  int unsigned HDR_LINES = egb_pkg::HDR_LINES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SLOT_W    = $clog2(HDR_LINES)
) (
    input logic clk,
    input logic rst_n,

    // long side
    input  logic                         ctrl_store_long_valid,
    input  logic                         ctrl_store_long_claim,
    input  egb_hdr_tag_t                 ctrl_store_long_tag,
    input  logic         [HDR_PIX_W-1:0] ctrl_store_long_pix,
    input  logic                         ctrl_store_long_end,
    input  logic                         ctrl_store_long_abort,
    output logic         [   SLOT_W-1:0] store_ctrl_next_slot,

    // short side
    input logic                      ctrl_store_short_valid,
    input logic                      ctrl_store_short_first,
    input logic                      ctrl_store_short_allow,
    input logic         [SLOT_W-1:0] ctrl_store_short_slot,
    input egb_hdr_tag_t              ctrl_store_short_tag,

    // results
    output logic                 store_ctrl_valid,
    output logic                 store_ctrl_hit,
    output logic [HDR_PIX_W-1:0] store_ctrl_pix,
    output logic                 store_ctrl_unmerged
);

  localparam int unsigned RAM_W = 256;
  localparam int unsigned WORD_PIX = RAM_W / HDR_PIX_W;
  localparam int unsigned LINE_WORDS = (MAX_WIDTH + WORD_PIX - 1) / WORD_PIX;
  localparam int unsigned RAM_WORDS = HDR_LINES * (LINE_WORDS - 1);
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned LEN_W = $clog2(MAX_WIDTH + 1);
  localparam int unsigned WORD_W = $clog2(LINE_WORDS);
  localparam int unsigned INDEX_W = $clog2(WORD_PIX);

  if ((HDR_LINES < 2) || (HDR_LINES != 2 ** SLOT_W)) begin : g_lines_bad
    $error("HDR_LINES must be a power of two of at least 2");
  end
  if (MAX_WIDTH <= WORD_PIX) begin : g_width_bad
    $error("MAX_WIDTH must exceed one RAM word of pixels");
  end

  typedef logic [WORD_PIX-1:0][HDR_PIX_W-1:0] word_t;

  // line held by a slot, the tag from its claim and the rest from its end
  typedef struct packed {
    egb_hdr_tag_t      tag;
    logic [LEN_W-1:0]  length;
    logic [WORD_W-1:0] last_word;
  } slot_line_t;

  // Word 0 of every line is held in flops and words 1 on are held in the RAM at {word - 1, slot}.
  function automatic logic [RAM_ADDR_W-1:0] ram_address(logic [WORD_W-1:0] row,
                                                        logic [SLOT_W-1:0] slot);
    return RAM_ADDR_W'({row, slot});
  endfunction

  logic [SLOT_W-1:0] next_slot_q;
  logic [HDR_LINES-1:0] next_slot_onehot_q;
  logic [HDR_LINES-1:0] slot_valid_q;
  logic [HDR_LINES-1:0] slot_ended_q;
  logic [HDR_LINES-1:0] slot_pending_q;
  slot_line_t [HDR_LINES-1:0] slot_line_q;
  word_t [HDR_LINES-1:0] slot_head_q;
  logic [HDR_LINES-1:0] slot_claim;
  logic [HDR_LINES-1:0] slot_end;
  logic [HDR_LINES-1:0] slot_match;

  logic long_claim_s0;
  logic long_write_s0;
  logic long_end_s0;
  logic long_word_done_s0;
  logic long_ram_word_s0;
  logic [SLOT_W-1:0] long_slot_s0;
  logic [LEN_W-1:0] long_position_s0;
  logic [INDEX_W-1:0] long_index_s0;
  logic [WORD_W-1:0] long_word_s0;
  word_t long_pack_word_s0;

  logic long_open_q;
  logic [SLOT_W-1:0] long_slot_q;
  logic [LEN_W-1:0] long_count_q;
  logic [INDEX_W-1:0] long_index_q;
  logic [WORD_W-1:0] long_word_q;
  logic [WORD_PIX-2:0][HDR_PIX_W-1:0] long_pack_q;

  logic write_valid_q;
  word_t write_word_q;
  logic [RAM_ADDR_W-1:0] write_addr_q;

  logic short_lookup_s0;
  logic short_match_s0;
  logic short_claimed_s0;
  logic short_live_s0;
  logic short_hit_s0;
  logic short_step_s0;
  logic [LEN_W-1:0] short_position_s0;
  logic [LEN_W-1:0] short_length_s0;
  logic [INDEX_W-1:0] short_index_s0;
  slot_line_t short_found_s0;

  logic short_live_q;
  logic [SLOT_W-1:0] short_slot_q;
  logic [LEN_W-1:0] short_length_q;
  logic [WORD_W-1:0] short_last_word_q;
  logic [LEN_W-1:0] short_count_q;
  logic [INDEX_W-1:0] short_index_q;

  logic short_valid_s1;
  logic short_lookup_s1;
  logic short_step_s1;
  logic short_hit_s1;
  logic [INDEX_W-1:0] short_index_s1;

  logic read_load_s1;
  logic read_want_s1;
  logic [WORD_W-1:0] read_word_s1;
  logic [WORD_W-1:0] read_word_q;
  logic read_pending_q;
  logic [RAM_ADDR_W-1:0] read_addr_q;
  logic read_busy_q;
  word_t read_next_q;
  word_t read_current_q;

  logic short_valid_s2;
  logic short_hit_s2;
  logic [INDEX_W-1:0] short_index_s2;
  logic [HDR_PIX_W-1:0] short_pix_s2;

  logic ram_read;
  logic ram_write;
  logic ram_req;
  logic [RAM_ADDR_W-1:0] ram_addr;
  // the bits above the last pixel are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t ram_word;

  logic unmerged_q;
  logic result_valid_q;
  logic result_hit_q;
  logic [HDR_PIX_W-1:0] result_pix_q;

  // long line
  assign long_claim_s0 = ctrl_store_long_valid && ctrl_store_long_claim;
  assign long_write_s0 = ctrl_store_long_valid && !ctrl_store_long_abort &&
      (ctrl_store_long_claim || long_open_q);
  assign long_end_s0 = long_write_s0 && ctrl_store_long_end;
  assign long_slot_s0 = ctrl_store_long_claim ? next_slot_q : long_slot_q;
  assign long_position_s0 = ctrl_store_long_claim ? '0 : long_count_q;
  assign long_index_s0 = ctrl_store_long_claim ? '0 : long_index_q;
  assign long_word_s0 = ctrl_store_long_claim ? '0 : long_word_q;
  assign long_word_done_s0 = long_write_s0 &&
      (ctrl_store_long_end || (long_index_s0 == INDEX_W'(WORD_PIX - 1)));
  assign long_ram_word_s0 = long_word_done_s0 && (long_word_s0 != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
      next_slot_onehot_q <= HDR_LINES'(1);
      long_open_q <= 1'b0;
      long_slot_q <= '0;
      long_count_q <= '0;
      long_index_q <= '0;
      long_word_q <= '0;
    end else begin
      if (long_claim_s0) begin
        next_slot_q <= next_slot_q + 1'b1;
        next_slot_onehot_q <= {next_slot_onehot_q[HDR_LINES-2:0], next_slot_onehot_q[HDR_LINES-1]};
        long_slot_q <= next_slot_q;
      end
      if (long_claim_s0 || ctrl_store_long_abort || long_end_s0) begin
        long_open_q <= long_claim_s0 && !ctrl_store_long_abort && !ctrl_store_long_end;
      end
      if (long_write_s0) begin
        long_count_q <= long_position_s0 + 1'b1;
        long_index_q <= (long_index_s0 == INDEX_W'(WORD_PIX - 1)) ? '0 : long_index_s0 + 1'b1;
        long_word_q  <= long_word_s0 + WORD_W'(long_index_s0 == INDEX_W'(WORD_PIX - 1));
      end
    end
  end

  // packing, the last position completes the word and is never held
  always_comb begin
    long_pack_word_s0 = {ctrl_store_long_pix, long_pack_q};
    for (int position = 0; position < WORD_PIX - 1; position++) begin
      if (long_index_s0 == INDEX_W'(position)) begin
        long_pack_word_s0[position] = ctrl_store_long_pix;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < WORD_PIX - 1; position++) begin
      if (long_write_s0 && (long_index_s0 == INDEX_W'(position))) begin
        long_pack_q[position] <= ctrl_store_long_pix;
      end
    end
  end

  // slots
  always_comb begin
    for (int slot = 0; slot < HDR_LINES; slot++) begin
      slot_claim[slot] = long_claim_s0 && next_slot_onehot_q[slot];
      slot_end[slot]   = long_end_s0 && (long_slot_s0 == SLOT_W'(slot));
      slot_match[slot] = short_match_s0 && (ctrl_store_short_slot == SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_ended_q   <= '0;
      slot_pending_q <= '0;
    end else begin
      for (int slot = 0; slot < HDR_LINES; slot++) begin
        if (slot_claim[slot]) begin
          slot_valid_q[slot] <= 1'b1;
        end
        // a lookup never matches a slot claimed in its clock
        if (slot_claim[slot] || slot_match[slot]) begin
          slot_pending_q[slot] <= slot_claim[slot];
        end
        if (slot_claim[slot] || slot_end[slot]) begin
          slot_ended_q[slot] <= slot_end[slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HDR_LINES; slot++) begin
      if (slot_claim[slot]) begin
        slot_line_q[slot].tag <= ctrl_store_long_tag;
      end
      if (slot_end[slot]) begin
        slot_line_q[slot].length <= long_position_s0 + 1'b1;
        slot_line_q[slot].last_word <= long_word_s0;
      end
      if (long_word_done_s0 && (long_word_s0 == '0) && (long_slot_s0 == SLOT_W'(slot))) begin
        slot_head_q[slot] <= long_pack_word_s0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unmerged_q <= 1'b0;
    end else begin
      unmerged_q <= long_claim_s0 && |(next_slot_onehot_q & slot_valid_q & slot_pending_q);
    end
  end

  // write buffer
  // A complete word is written in the next clock and always takes the port. Words complete at
  // most twice in 13 clocks, so a read waits two clocks at most, and the last word of a line is
  // in the RAM in the clock after its end, ahead of any read for a short line that matches it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (long_ram_word_s0 || write_valid_q) begin
      write_valid_q <= long_ram_word_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (long_ram_word_s0) begin
      write_word_q <= long_pack_word_s0;
      write_addr_q <= ram_address(long_word_s0 - 1'b1, long_slot_s0);
    end
  end

  // lookup
  assign short_lookup_s0 = ctrl_store_short_valid && ctrl_store_short_first;
  assign short_found_s0 = slot_line_q[ctrl_store_short_slot];
  assign short_match_s0 = short_lookup_s0 && ctrl_store_short_allow &&
      slot_valid_q[ctrl_store_short_slot] && slot_ended_q[ctrl_store_short_slot] &&
      (short_found_s0.tag == ctrl_store_short_tag) &&
      !(long_claim_s0 && next_slot_onehot_q[ctrl_store_short_slot]);
  assign short_claimed_s0 = long_claim_s0 && next_slot_onehot_q[short_slot_q];
  assign short_live_s0 = short_lookup_s0 ? short_match_s0 : (short_live_q && !short_claimed_s0);
  assign short_position_s0 = short_lookup_s0 ? '0 : short_count_q;
  assign short_length_s0 = short_lookup_s0 ? short_found_s0.length : short_length_q;
  assign short_index_s0 = short_lookup_s0 ? '0 : short_index_q;
  assign short_hit_s0 = short_live_s0 && (short_position_s0 < short_length_s0);
  assign short_step_s0 = !short_lookup_s0 && (short_index_q == '0) && (short_count_q != '0) &&
      (short_count_q != LEN_W'(MAX_WIDTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_live_q  <= 1'b0;
      short_slot_q  <= '0;
      short_count_q <= '0;
      short_index_q <= '0;
    end else begin
      short_live_q <= short_live_s0;
      if (short_lookup_s0) begin
        short_slot_q <= ctrl_store_short_slot;
      end
      if (ctrl_store_short_valid) begin
        if (short_position_s0 != LEN_W'(MAX_WIDTH)) begin
          short_count_q <= short_position_s0 + 1'b1;
        end
        short_index_q <= (short_index_s0 == INDEX_W'(WORD_PIX - 1)) ? '0 : short_index_s0 + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (short_lookup_s0) begin
      short_length_q <= short_found_s0.length;
      short_last_word_q <= short_found_s0.last_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_valid_s1 <= 1'b0;
    end else begin
      short_valid_s1 <= ctrl_store_short_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_store_short_valid) begin
      short_lookup_s1 <= short_lookup_s0;
      short_step_s1 <= short_step_s0;
      short_hit_s1 <= short_hit_s0;
      short_index_s1 <= short_index_s0;
    end
  end

  // read-ahead
  // A short line takes word 0 from its slot's flops and asks for word 1 at once. Each later
  // word is asked for when the line steps onto the word before it, 12 clocks or more before it
  // is needed, which leaves room for the writes that go first.
  assign read_load_s1 = short_valid_s1 && (short_lookup_s1 || short_step_s1);
  assign read_word_s1 = short_lookup_s1 ? '0 : read_word_q + 1'b1;
  assign read_want_s1 = short_live_q && (read_word_s1 < short_last_word_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q <= '0;
      read_pending_q <= 1'b0;
      read_busy_q <= 1'b0;
    end else begin
      read_busy_q <= ram_read;
      if (read_load_s1) begin
        read_word_q <= read_word_s1;
      end
      if (read_load_s1 || ram_read) begin
        read_pending_q <= read_load_s1 && read_want_s1;
      end
    end
  end

  // a word that returns in the clock of a lookup belongs to the line before and is dropped
  always_ff @(posedge clk) begin
    if (read_load_s1 && read_want_s1) begin
      read_addr_q <= ram_address(read_word_s1, short_slot_q);
    end
    if (read_busy_q && !read_load_s1) begin
      read_next_q <= ram_word;
    end
    if (read_load_s1) begin
      read_current_q <= short_lookup_s1 ? slot_head_q[short_slot_q] : read_next_q;
    end
  end

  // ram port, writes first
  assign ram_write = write_valid_q;
  assign ram_read  = read_pending_q && !write_valid_q && !read_load_s1;
  assign ram_req   = ram_write || ram_read;
  assign ram_addr  = ram_write ? write_addr_q : read_addr_q;
  assign ram_word  = word_t'(ram_rdata[WORD_PIX*HDR_PIX_W-1:0]);

  egb_ram_1p #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_WORDS)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(RAM_W'(write_word_q)),
      .rdata(ram_rdata)
  );

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_valid_s2 <= 1'b0;
    end else begin
      short_valid_s2 <= short_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (short_valid_s1) begin
      short_hit_s2   <= short_hit_s1;
      short_index_s2 <= short_index_s1;
    end
  end

  always_comb begin
    short_pix_s2 = '0;
    for (int position = 0; position < WORD_PIX; position++) begin
      if (short_index_s2 == INDEX_W'(position)) begin
        short_pix_s2 = read_current_q[position];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_hit_q   <= 1'b0;
    end else begin
      result_valid_q <= short_valid_s2;
      result_hit_q   <= short_valid_s2 && short_hit_s2;
    end
  end

  always_ff @(posedge clk) begin
    result_pix_q <= (short_valid_s2 && short_hit_s2) ? short_pix_s2 : '0;
  end

  assign store_ctrl_next_slot = next_slot_q;
  assign store_ctrl_valid = result_valid_q;
  assign store_ctrl_hit = result_hit_q;
  assign store_ctrl_pix = result_pix_q;
  assign store_ctrl_unmerged = unmerged_q;

endmodule
