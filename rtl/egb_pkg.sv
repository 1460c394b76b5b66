package egb_pkg;

  // geometry
  localparam int unsigned MAX_WIDTH = 3840;
  localparam int unsigned MAX_HEIGHT = 2160;
  localparam int unsigned MIN_WIDTH = 64;
  localparam int unsigned MIN_HEIGHT = 32;
  localparam int unsigned COORD_W = 12;
  localparam int unsigned PAIR_W = COORD_W - 1;
  localparam int unsigned ZONES = 16;
  localparam int unsigned FRAME_SEQ_W = 8;

  // video
  localparam int unsigned PIX_W = 10;
  localparam int unsigned AXIS_DATA_W = 24;
  localparam logic [PIX_W-1:0] PIX_MAX = 10'd1023;
  localparam logic [PIX_W-1:0] CHROMA_ZERO = 10'd512;
  localparam logic [PIX_W-1:0] VOID_LUMA = 10'd64;
  localparam logic [PIX_W-1:0] VOID_CHROMA = 10'd512;

  // model port
  localparam int unsigned MODEL_ADDR_W = 40;
  localparam int unsigned MODEL_DATA_W = 512;
  localparam int unsigned MODEL_ID_W = 4;
  localparam int unsigned MODEL_BEAT_BYTES = MODEL_DATA_W / 8;
  localparam int unsigned REC_W = 256;
  localparam int unsigned REC_BYTES = REC_W / 8;
  localparam int unsigned RECS_PER_BEAT = MODEL_DATA_W / REC_W;
  localparam int unsigned BURST_MAX_BEATS = 16;
  localparam int unsigned BOUNDARY_BYTES = 4096;
  localparam logic [MODEL_ID_W-1:0] MODEL_ARID = '0;
  localparam logic [MODEL_ID_W-1:0] MODEL_AWID = '0;

  // mask port
  localparam int unsigned MASK_ADDR_W = 40;
  localparam int unsigned MASK_DATA_W = 128;
  localparam int unsigned MASK_ID_W = 4;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // fixed-point formats
  localparam int unsigned WEIGHT_W = 16;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = 16'hFFFF;
  localparam int unsigned ALPHA_W = 16;
  localparam int unsigned K2_W = 8;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 14;
  localparam logic [GAIN_W-1:0] GAIN_ONE = 16'h4000;
  localparam int unsigned COUNT_W = 6;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  localparam int unsigned MU0_W = 18;
  localparam int unsigned MU0_FRAC = 8;
  localparam int unsigned VAR0_W = 15;
  localparam int unsigned VAR0_FRAC = 5;
  localparam int unsigned MU12_W = 12;
  localparam int unsigned MU12_FRAC = 2;
  localparam int unsigned VAR12_W = 10;
  localparam int unsigned VAR12_FRAC = 0;
  localparam int unsigned CMU_W = 14;
  localparam int unsigned CMU_FRAC = 4;
  localparam int unsigned VARREG_W = 15;
  localparam int unsigned CHROMA_THRESH_W = 21;

  // model record, one pixel of a pair
  typedef struct packed {
    logic [VAR12_W-1:0]  var2;
    logic [MU12_W-1:0]   mu2;
    logic [VAR12_W-1:0]  var1;
    logic [MU12_W-1:0]   mu1;
    logic [VAR0_W-1:0]   var0;
    logic [MU0_W-1:0]    mu0;
    logic [WEIGHT_W-1:0] w1;
    logic [WEIGHT_W-1:0] w0;
  } egb_pix_model_t;

  // model record of a pixel pair, pixel 0 in the low bits
  typedef struct packed {
    logic [3:0]         reserved;
    logic [COUNT_W-1:0] count;
    logic [CMU_W-1:0]   cr;
    logic [CMU_W-1:0]   cb;
    egb_pix_model_t     pix1;
    egb_pix_model_t     pix0;
  } egb_record_t;

  // zone rectangle, inclusive corners
  typedef struct packed {
    logic               enable;
    logic               freeze;
    logic [COORD_W-1:0] x0;
    logic [COORD_W-1:0] y0;
    logic [COORD_W-1:0] x1;
    logic [COORD_W-1:0] y1;
  } egb_zone_t;

  // active configuration, committed at start of frame
  typedef struct packed {
    logic [COORD_W-1:0]         width;
    logic [COORD_W-1:0]         height;
    logic                       color;
    logic                       bypass;
    logic [ALPHA_W-1:0]         alpha;
    logic [COUNT_W-1:0]         fast_count;
    logic [K2_W-1:0]            k2;
    logic [WEIGHT_W-1:0]        bg_thresh;
    logic [WEIGHT_W-1:0]        init_weight;
    logic [VARREG_W-1:0]        init_var;
    logic [VARREG_W-1:0]        var_min;
    logic [VARREG_W-1:0]        var_max;
    logic [CHROMA_THRESH_W-1:0] chroma_thresh;
    logic                       shadow_en;
    logic [7:0]                 shadow_lo;
    logic [7:0]                 shadow_hi;
    logic [7:0]                 shadow_chroma;
    logic                       morph_5x5;
    logic [3:0]                 denoise_strength;
    logic                       track_en;
    logic [GAIN_W-1:0]          track_dead;
    logic [GAIN_W-1:0]          track_clamp_lo;
    logic [GAIN_W-1:0]          track_clamp_hi;
    logic [7:0]                 track_majority;
    egb_zone_t [ZONES-1:0]      zone;
    logic [ZONES-1:0]           zone_reset;
    logic                       model_reset;
    logic [MODEL_ADDR_W-1:0]    model_base;
    logic [MASK_ADDR_W-1:0]     mask_base0;
    logic [MASK_ADDR_W-1:0]     mask_base1;
    logic [15:0]                mask_stride;
    logic [MASK_ADDR_W-1:0]     tile_base0;
    logic [MASK_ADDR_W-1:0]     tile_base1;
  } egb_cfg_t;

  // per-frame snapshot that travels with a frame
  typedef struct packed {
    egb_cfg_t               cfg;
    logic [FRAME_SEQ_W-1:0] seq;
    logic                   invalidate;
    logic                   geom_change;
  } egb_snap_t;

  // frame controller to engine, one beat per pixel or a cut marker
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               pad;
    logic               init;
    logic               freeze;
    logic [ZONES-1:0]   zone_hit;
    logic               parity;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic [PIX_W-1:0]   luma;
    logic [PIX_W-1:0]   chroma;
  } egb_pix_t;

  // fetch to engine, one per pair
  typedef struct packed {
    logic        err;
    egb_record_t rec;
  } egb_fetch_rec_t;

  // engine to writeback, one per pair or a cut marker
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               parity;
    logic [COORD_W-1:0] line;
    egb_record_t        rec;
  } egb_wb_rec_t;

  // per-pixel result toward the chain
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               pad;
    logic               parity;
    logic [ZONES-1:0]   zone_hit;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic               fg;
    logic               matched;
    logic [1:0]         match_rank;
    logic [11:0]        mu_match;
    logic [11:0]        mu_rank0;
    logic               near_rank0;
    logic [11:0]        cmu_cb;
    logic [11:0]        cmu_cr;
    logic [7:0]         confidence;
    logic [PIX_W-1:0]   luma;
    logic [PIX_W-1:0]   chroma;
  } egb_result_t;

  // engine to tracker, one per pixel
  typedef struct packed {
    logic               sof;
    logic               eof;
    logic               cut;
    logic               stable;
    logic               parity;
    logic [COORD_W-1:0] line;
    logic [PIX_W-1:0]   luma;
    logic [PIX_W-1:0]   mu0;
  } egb_track_sample_t;

  // mask class width and codes
  localparam int unsigned CLASS_W = 2;
  localparam logic [CLASS_W-1:0] CLASS_BG = 2'd0;
  localparam logic [CLASS_W-1:0] CLASS_FG = 2'd1;
  localparam logic [CLASS_W-1:0] CLASS_SHADOW = 2'd2;

  // raw classification into the mask chain, one per pixel or a cut marker
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               pad;
    logic               parity;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic               fg;
    logic               shadow;
  } egb_class_t;

  // final mask class toward the statistics, one per pixel or a cut marker
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               parity;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic [CLASS_W-1:0] cls;
  } egb_mask_pix_t;

  // tracker to engine, gains for the next frame
  typedef struct packed {
    logic [GAIN_W-1:0]  gain;
    logic [COORD_W-1:0] init_line;
    logic [COORD_W-1:0] fresh_line;
  } egb_gain_t;

  // writeback to fetch
  typedef struct packed {
    logic [FRAME_SEQ_W-1:0] seq;
    logic                   open;
    logic [COORD_W-1:0]     lines_done;
    logic                   closed;
  } egb_fence_t;

  // writeback to line map
  typedef struct packed {
    logic [FRAME_SEQ_W-1:0] seq;
    logic [COORD_W-1:0]     line;
    logic                   error;
  } egb_line_done_t;

  // hdr merge
  localparam int unsigned HDR_LINES = 16;
  localparam int unsigned HDR_DELAY = 26;
  localparam int unsigned HDR_RATIO_W = 13;
  localparam logic [HDR_RATIO_W-1:0] HDR_RATIO_MIN = 13'h0100;
  localparam logic [HDR_RATIO_W-1:0] HDR_RATIO_MAX = 13'h1000;
  localparam int unsigned HDR_SLOPE_W = 16;
  localparam int unsigned HDR_GHOST_W = 14;
  localparam int unsigned HDR_WEIGHT_W = 13;
  localparam logic [HDR_WEIGHT_W-1:0] HDR_WEIGHT_ONE = 13'd4096;
  localparam int unsigned HDR_LUMA_W = 20;
  localparam int unsigned HDR_CHROMA_W = 20;
  localparam int unsigned HDR_KNOTS = 65;
  localparam int unsigned HDR_KNOT_W = 24;

  // merge settings, committed at each long start of frame
  typedef struct packed {
    logic                                 enable;
    logic [HDR_RATIO_W-1:0]               ratio;
    logic [PIX_W-1:0]                     knee;
    logic [HDR_SLOPE_W-1:0]               slope;
    logic [HDR_GHOST_W-1:0]               ghost;
    logic [HDR_KNOTS-1:0][HDR_KNOT_W-1:0] curve;
  } egb_hdr_cfg_t;

  // merge event pulses
  typedef struct packed {
    logic off_drop;
    logic short_drop;
    logic unmerged;
    logic long_error;
    logic miss;
    logic start;
  } egb_hdr_events_t;

  // event pulses to the register file
  typedef struct packed {
    egb_hdr_events_t hdr;
    logic mask_error;
    logic write_error;
    logic read_error;
    logic cut_frame;
    logic extra_line;
    logic long_line;
    logic short_line;
    logic overflow;
    logic frame_done;
    logic frame_start;
  } egb_events_t;

  localparam int unsigned EVENTS_W = $bits(egb_events_t);

  typedef enum logic [3:0] {
    EV_FRAME_START = 4'd0,
    EV_FRAME_DONE  = 4'd1,
    EV_OVERFLOW    = 4'd2,
    EV_SHORT_LINE  = 4'd3,
    EV_LONG_LINE   = 4'd4,
    EV_EXTRA_LINE  = 4'd5,
    EV_CUT_FRAME   = 4'd6,
    EV_READ_ERROR  = 4'd7,
    EV_WRITE_ERROR = 4'd8,
    EV_MASK_ERROR  = 4'd9,
    EV_HDR_START   = 4'd10,
    EV_HDR_MISS    = 4'd11,
    EV_HDR_LONG_ERROR = 4'd12,
    EV_HDR_UNMERGED = 4'd13,
    EV_HDR_SHORT_DROP = 4'd14,
    EV_HDR_OFF_DROP = 4'd15
  } egb_event_e;

  // mask values
  typedef enum logic [1:0] {
    MASK_BG     = 2'd0,
    MASK_FG     = 2'd1,
    MASK_SHADOW = 2'd2
  } egb_mask_e;

endpackage
