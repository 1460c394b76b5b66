package egb_stats_pkg;

  import egb_pkg::*;

  // mask port words and bursts
  localparam int unsigned MASK_WORD_BYTES = MASK_DATA_W / 8;
  localparam int unsigned MASK_WORD_ADDR_W = MASK_ADDR_W - $clog2(MASK_WORD_BYTES);
  localparam int unsigned MASK_PIX_PER_WORD = MASK_DATA_W / CLASS_W;
  localparam int unsigned MASK_BURST_BEATS = 16;
  localparam int unsigned MASK_LEN_W = $clog2(MASK_BURST_BEATS);
  localparam int unsigned MASK_PAGE_WORDS = BOUNDARY_BYTES / MASK_WORD_BYTES;
  localparam int unsigned MASK_OUTSTANDING = 32;
  localparam int unsigned MASK_BUFFER_WORDS = 32;
  localparam logic [3:0] MASK_AWCACHE = 4'b0011;
  localparam logic [2:0] MASK_AWSIZE = 3'($clog2(MASK_WORD_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // tile table
  localparam int unsigned TILE_SIZE = 64;
  localparam int unsigned TILE_SHIFT = $clog2(TILE_SIZE);
  localparam int unsigned TILE_ENTRY_W = 16;
  localparam int unsigned TILE_COUNT_W = 2 * TILE_SHIFT + 1;
  localparam int unsigned TILE_ROW_BYTES = 128;
  localparam int unsigned TILE_ROW_WORDS = TILE_ROW_BYTES / MASK_WORD_BYTES;
  localparam int unsigned TILE_WORD_W = $clog2(TILE_ROW_WORDS);
  localparam int unsigned TILE_PER_WORD = MASK_DATA_W / TILE_ENTRY_W;

  // zone counts, a 3840x2160 frame needs 23 bits
  localparam int unsigned ZONE_COUNT_W = 23;
  localparam int unsigned ZONE_REG_W = 32;

  // one word toward the mask writer, a burst close without a word, or a frame end marker
  typedef struct packed {
    logic                        marker;
    logic                        flush;
    logic                        last;
    logic [MASK_WORD_ADDR_W-1:0] addr;
    logic [MASK_DATA_W-1:0]      data;
  } egb_mask_word_t;

endpackage
