package egb_morph_pkg;

  import egb_pkg::COORD_W;

  // line buffer words
  localparam int unsigned WORD_PIX = 64;
  localparam int unsigned WORD_SHIFT = 6;
  localparam int unsigned WORD_INDEX_W = COORD_W - WORD_SHIFT;
  localparam int unsigned HIST_LINES = 4;
  localparam int unsigned HIST_W = HIST_LINES * WORD_PIX;
  localparam int unsigned WINDOW_LINES = HIST_LINES + 1;
  localparam int unsigned SHADOW_LINES = 2;
  localparam int unsigned SHADOW_HIST_W = SHADOW_LINES * WORD_PIX;
  localparam int unsigned LINE_RAM_W = HIST_W + SHADOW_HIST_W;

  // mask row as it passes between the passes
  typedef struct packed {
    logic                    first;
    logic                    last;
    logic                    parity;
    logic                    size5;
    logic [COORD_W-1:0]      line;
    logic [WORD_INDEX_W-1:0] last_word;
    logic [WORD_SHIFT-1:0]   last_bit;
  } egb_morph_row_t;

  // one word of a row, or a cut marker carrying only the parity
  typedef struct packed {
    logic                    cut;
    egb_morph_row_t          row;
    logic [WORD_INDEX_W-1:0] word;
    logic [WORD_PIX-1:0]     shadow;
    logic [WORD_PIX-1:0]     bits;
  } egb_morph_word_t;

endpackage
