package egb_tracker_pkg;

  import egb_pkg::*;

  // histogram
  localparam int unsigned TRK_BINS = 40;
  localparam int unsigned TRK_BIN_W = 6;
  localparam logic [TRK_BIN_W-1:0] TRK_BIN_CENTER = 6'd20;
  localparam int unsigned TRK_BIN_SPAN = 2 ** TRK_BIN_W;
  localparam int unsigned TRK_COUNT_W = 23;
  localparam int unsigned TRK_SUM_W = 33;

  // log ratio, units of 1/1024 octave
  localparam int unsigned TRK_EXP_W = 4;
  localparam int unsigned TRK_INDEX_W = 9;
  localparam int unsigned TRK_LOG_FRAC = 10;
  localparam int unsigned TRK_LOG_W = TRK_EXP_W + TRK_LOG_FRAC;
  localparam int unsigned TRK_DIFF_W = TRK_LOG_W + 1;
  localparam int unsigned TRK_BIN_SHIFT = 5;
  localparam int unsigned TRK_STEP_W = TRK_DIFF_W - TRK_BIN_SHIFT;

  // end of frame arithmetic
  localparam int unsigned TRK_MAJORITY_W = 8;
  localparam int unsigned TRK_SHARE_W = TRK_COUNT_W + TRK_MAJORITY_W;
  localparam int unsigned TRK_BAND_W = GAIN_W + 2;
  localparam logic [COORD_W-1:0] TRK_LINE_NONE = '1;

  typedef struct packed {
    logic [TRK_COUNT_W-1:0] count;
    logic [TRK_SUM_W-1:0]   luma_sum;
    logic [TRK_SUM_W-1:0]   mean_sum;
  } trk_bin_t;

  typedef enum logic [3:0] {
    TRK_COLLECT,
    TRK_SELECT,
    TRK_SUM_PAIR,
    TRK_SUM_ALL,
    TRK_MAJORITY_MUL,
    TRK_MAJORITY_CMP,
    TRK_DIVIDE,
    TRK_DEAD_BAND,
    TRK_CLAMP,
    TRK_COMMIT
  } trk_state_e;

endpackage
