module egb_input_fifo #(
    parameter  int unsigned ENTRY_W = 23,
    parameter  int unsigned DEPTH   = 4096,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [ENTRY_W-1:0] push_data,
    output logic               push_full,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [ENTRY_W-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned RAM_W = 256;
  localparam int unsigned WORD_ENTRIES = RAM_W / ENTRY_W;
  localparam int unsigned RAM_WORDS = (DEPTH + WORD_ENTRIES - 1) / WORD_ENTRIES;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned RAM_COUNT_W = $clog2(RAM_WORDS + 1);
  localparam int unsigned INDEX_W = $clog2(WORD_ENTRIES + 1);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned INDEX_SPAN = 2 ** INDEX_W;

  typedef logic [WORD_ENTRIES-1:0][ENTRY_W-1:0] word_t;

  logic [COUNT_W-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  logic [WORD_ENTRIES-1:0][ENTRY_W-1:0] pack_q;
  logic [INDEX_W-1:0] pack_count_q;
  word_t pack_word;
  logic [INDEX_W-1:0] pack_word_count;
  logic pack_flush_ok;
  logic pack_to_word;

  word_t write_word_q;
  logic [INDEX_W-1:0] write_count_q;
  logic write_valid_q;
  logic write_direct;
  logic write_ram;

  logic [RAM_ADDR_W-1:0] ram_write_ptr_q;
  logic [RAM_ADDR_W-1:0] ram_read_ptr_q;
  logic [RAM_COUNT_W-1:0] ram_words_q;
  logic ram_read;
  logic ram_read_pending_q;
  logic ram_req;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_W-1:0] ram_wdata;
  // the bits above the last entry are never written
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  word_t [SLOTS-1:0] slot_q;
  logic [SLOTS-1:0][INDEX_W-1:0] slot_count_q;
  logic [SLOTS-1:0] slot_valid_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [ENTRY_W-1:0] head_entries[INDEX_SPAN];
  logic [1:0] slot_used;
  logic slot_head_done;
  logic incoming_valid;
  word_t incoming_word;
  logic [INDEX_W-1:0] incoming_count;

  // occupancy
  assign push_fire = push_valid && (count_q != COUNT_W'(DEPTH));
  assign pop_fire = pop_valid && pop_ready;
  assign push_full = (count_q == COUNT_W'(DEPTH));
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // packing
  // A partial word leaves the packer only while the RAM and the read slots
  // are nearly empty, so partial words never reach the RAM and a lone pixel
  // is not held back.
  assign slot_used = 2'(slot_valid_q[0]) + 2'(slot_valid_q[1]);
  assign pack_flush_ok = !write_valid_q && (ram_words_q == '0) && !ram_read_pending_q &&
      (slot_used < 2'd2);

  always_comb begin
    pack_word = pack_q;
    if (push_fire) begin
      pack_word[pack_count_q] = push_data;
    end
    pack_word_count = pack_count_q + INDEX_W'(push_fire);
  end

  assign pack_to_word = (pack_word_count == INDEX_W'(WORD_ENTRIES)) ||
      (pack_flush_ok && (pack_word_count != '0));

  always_ff @(posedge clk) begin
    if (push_fire) begin
      pack_q[pack_count_q] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= '0;
    end else if (pack_to_word) begin
      pack_count_q <= '0;
    end else if (push_fire) begin
      pack_count_q <= pack_word_count;
    end
  end

  // word register
  assign write_direct = write_valid_q && (ram_words_q == '0) && !ram_read_pending_q &&
      (slot_used < 2'd2);
  assign write_ram = write_valid_q && !write_direct;

  always_ff @(posedge clk) begin
    if (pack_to_word) begin
      write_word_q  <= pack_word;
      write_count_q <= pack_word_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (pack_to_word || write_valid_q) begin
      write_valid_q <= pack_to_word;
    end
  end

  // ram port, writes first
  assign ram_read = !write_ram && (ram_words_q != '0) &&
      ((slot_used + 2'(ram_read_pending_q)) < 2'd2);
  assign ram_req = write_ram || ram_read;
  assign ram_addr = write_ram ? ram_write_ptr_q : ram_read_ptr_q;
  assign ram_wdata = RAM_W'(write_word_q);

  egb_ram_1p #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_WORDS)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(write_ram),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_ptr_q <= '0;
      ram_read_ptr_q <= '0;
      ram_words_q <= '0;
      ram_read_pending_q <= 1'b0;
    end else begin
      if (write_ram) begin
        ram_write_ptr_q <= (ram_write_ptr_q == RAM_ADDR_W'(RAM_WORDS - 1)) ? '0 :
            ram_write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr_q <= (ram_read_ptr_q == RAM_ADDR_W'(RAM_WORDS - 1)) ? '0 :
            ram_read_ptr_q + 1'b1;
      end
      if (write_ram != ram_read) begin
        ram_words_q <= write_ram ? ram_words_q + 1'b1 : ram_words_q - 1'b1;
      end
      if (ram_read || ram_read_pending_q) begin
        ram_read_pending_q <= ram_read;
      end
    end
  end

  // read slots
  assign incoming_valid = ram_read_pending_q || write_direct;
  assign incoming_word = ram_read_pending_q ? word_t'(ram_rdata[WORD_ENTRIES*ENTRY_W-1:0]) :
      write_word_q;
  assign incoming_count = ram_read_pending_q ? INDEX_W'(WORD_ENTRIES) : write_count_q;

  assign pop_valid = slot_valid_q[0];
  assign pop_data = head_entries[read_index_q];

  // the index stays below the slot's count, and index values past the word read its last entry
  for (genvar entry = 0; entry < INDEX_SPAN; entry++) begin : g_head
    assign head_entries[entry] = slot_q[0][(entry<WORD_ENTRIES)?entry : WORD_ENTRIES-1];
  end
  assign slot_head_done = pop_fire && (read_index_q == slot_count_q[0] - 1'b1);

  always_ff @(posedge clk) begin
    if (!slot_valid_q[0] || slot_head_done) begin
      slot_q[0] <= slot_valid_q[1] ? slot_q[1] : incoming_word;
      slot_count_q[0] <= slot_valid_q[1] ? slot_count_q[1] : incoming_count;
      if (slot_valid_q[1]) begin
        slot_q[1] <= incoming_word;
        slot_count_q[1] <= incoming_count;
      end
    end else if (!slot_valid_q[1] && incoming_valid) begin
      slot_q[1] <= incoming_word;
      slot_count_q[1] <= incoming_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      read_index_q <= '0;
    end else begin
      if (!slot_valid_q[0] || slot_head_done) begin
        slot_valid_q[0] <= slot_valid_q[1] || incoming_valid;
        slot_valid_q[1] <= slot_valid_q[1] && incoming_valid;
        read_index_q <= '0;
      end else begin
        if (!slot_valid_q[1] && incoming_valid) begin
          slot_valid_q[1] <= 1'b1;
        end
        if (pop_fire) begin
          read_index_q <= read_index_q + 1'b1;
        end
      end
    end
  end

endmodule
