package egb_denoise_pkg;

  import egb_pkg::*;

  // weights and tables
  localparam int unsigned WEIGHT_FRAC = 8;
  localparam int unsigned Q8_W = WEIGHT_FRAC + 1;
  localparam logic [Q8_W-1:0] Q8_ONE = 9'd256;
  localparam int unsigned Q16_W = 2 * WEIGHT_FRAC + 1;
  localparam logic [Q16_W-1:0] Q16_ONE = 17'd65536;
  localparam int unsigned STRENGTH_W = 4;
  localparam int unsigned THRESH_W = STRENGTH_W + 1;
  localparam int unsigned RECIP_W = 20;
  localparam int unsigned RECIP_SHIFT = 20;
  localparam int unsigned FEATHER_COUNT_W = 4;
  localparam int unsigned MU_W = 12;

  // filter window
  localparam int unsigned WIN = 5;
  localparam int unsigned WIN_POS = WIN * WIN;
  localparam int unsigned CHROMA_POS = 15;
  localparam int unsigned TAP_SUM_W = 6;
  localparam int unsigned VALUE_SUM_W = 16;
  localparam int unsigned FILT_W = MU_W;
  localparam int unsigned DIFF_W = PIX_W + 1;

  // delay line
  localparam int unsigned CAND_W = 4 * PIX_W + 2;

  // output lines
  localparam int unsigned OUT_BEATS = 11;
  localparam int unsigned OUT_INDEX_W = 4;

  // one sample of the window lines, outside the frame reads as padding
  typedef struct packed {
    logic             pad;
    logic [PIX_W-1:0] luma;
    logic [PIX_W-1:0] chroma;
  } egb_denoise_sample_t;

  // background candidate of one pixel
  typedef struct packed {
    logic             elig;
    logic [PIX_W-1:0] luma;
    logic [PIX_W-1:0] chroma;
  } egb_denoise_bg_t;

  // one pair column of the window lines, oldest row first
  typedef struct packed {
    egb_denoise_sample_t [3:0][1:0] rows;
    egb_denoise_bg_t [1:0][1:0]     bg;
  } egb_denoise_word_t;

  // window column, five rows of a pair column and the background of its center row
  typedef struct packed {
    egb_denoise_sample_t [4:0][1:0] rows;
    egb_denoise_bg_t [1:0]          bg;
  } egb_denoise_column_t;

  // pair of centers handed to the filter
  typedef struct packed {
    logic                      cut;
    logic [COORD_W-1:0]        x;
    logic [COORD_W-1:0]        line;
    egb_denoise_column_t [2:0] cols;
  } egb_denoise_job_t;

  // round half to even of a value narrowed by shift bits
  localparam int unsigned RNE_W = VALUE_SUM_W + RECIP_W;

  function automatic logic [RNE_W-1:0] rne(input logic [RNE_W-1:0] value, input int unsigned shift);
    logic [RNE_W-1:0] quotient;
    logic [RNE_W-1:0] rest;
    logic [RNE_W-1:0] half;
    quotient = value >> shift;
    rest = value & ((RNE_W'(1) << shift) - 1'b1);
    half = RNE_W'(1) << (shift - 1);
    if ((rest > half) || ((rest == half) && quotient[0])) begin
      quotient = quotient + 1'b1;
    end
    return quotient;
  endfunction

  // frame settings, copied from the snapshot as a result enters the skid buffer
  typedef struct packed {
    logic [COORD_W-1:0]    width;
    logic [COORD_W-1:0]    height;
    logic                  color;
    logic [STRENGTH_W-1:0] strength;
  } egb_denoise_settings_t;

  // delay line entry, padding with elig marks the end of a cut frame
  typedef struct packed {
    logic             pad;
    logic             elig;
    logic [PIX_W-1:0] b_luma;
    logic [PIX_W-1:0] b_chroma;
    logic [PIX_W-1:0] f_luma;
    logic [PIX_W-1:0] f_chroma;
  } egb_denoise_cand_t;

  // pair of clean classes with its feather weight, or a cut marker
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic [COORD_W-1:0] last_x;
    logic               bg_even;
    logic               bg_odd;
    logic [Q8_W-1:0]    feather;
    logic [Q8_W-1:0]    feather_inv;
  } egb_denoise_pair_t;

  // output beat
  typedef struct packed {
    logic             eof;
    logic             tuser;
    logic             tlast;
    logic [PIX_W-1:0] chroma;
    logic [PIX_W-1:0] luma;
  } egb_denoise_beat_t;

  // spatial weights as shifts, row j then column i
  localparam logic [1:0] TAP_SHIFT[WIN][WIN] = '{
      '{2'd0, 2'd0, 2'd1, 2'd0, 2'd0},
      '{2'd0, 2'd1, 2'd2, 2'd1, 2'd0},
      '{2'd1, 2'd2, 2'd3, 2'd2, 2'd1},
      '{2'd0, 2'd1, 2'd2, 2'd1, 2'd0},
      '{2'd0, 2'd0, 2'd1, 2'd0, 2'd0}
  };

endpackage
