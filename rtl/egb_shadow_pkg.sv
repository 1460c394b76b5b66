package egb_shadow_pkg;

  import egb_pkg::*;

  // line buffer words
  localparam int unsigned WORD_PIX = 5;
  localparam int unsigned WORD_POS_W = 3;
  localparam int unsigned MU_W = 12;

  // window sums
  localparam int unsigned COL_LUMA_W = PIX_W + 2;
  localparam int unsigned COL_MU_W = MU_W + 2;
  localparam int unsigned SUM_LUMA_W = PIX_W + 4;
  localparam int unsigned SUM_MU_W = MU_W + 4;
  localparam int unsigned PRODUCT_W = SUM_MU_W + 8;
  localparam int unsigned LUMA_SCALE = 10;
  localparam int unsigned DIFF_W = MU_W + 2;

  // one pixel of a line buffer word, the line above the center and the center line
  typedef struct packed {
    logic [PIX_W-1:0] top_luma;
    logic [MU_W-1:0]  top_mu;
    logic [PIX_W-1:0] luma;
    logic [MU_W-1:0]  mu;
    logic             fg;
    logic             pad;
    logic             chroma_ok;
  } egb_shadow_cell_t;

  localparam int unsigned CELL_W = $bits(egb_shadow_cell_t);
  localparam int unsigned RAM_WORD_W = WORD_PIX * CELL_W;

  // column of the window: sums over three lines, center line flags
  typedef struct packed {
    logic [COL_LUMA_W-1:0] luma;
    logic [COL_MU_W-1:0]   mu;
    logic                  fg;
    logic                  pad;
    logic                  chroma_ok;
  } egb_shadow_col_t;

  // output pixel of a step
  typedef struct packed {
    logic               emit;
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               parity;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
  } egb_shadow_pos_t;

  // line buffer write of a step
  typedef struct packed {
    logic                  enable;
    logic                  word_end;
    logic [WORD_POS_W-1:0] pos;
    logic [COORD_W-1:0]    word;
  } egb_shadow_wr_t;

endpackage
