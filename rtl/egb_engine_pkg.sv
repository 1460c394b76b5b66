package egb_engine_pkg;

  import egb_pkg::*;

  localparam int unsigned SLOTS = 3;

  // pipeline stages
  localparam int unsigned MATCH_STAGE = 9;
  localparam int unsigned OUT_STAGE = MATCH_STAGE + 1;
  localparam int unsigned SORT_STAGE = 21;
  localparam int unsigned PACK_STAGE = 27;
  localparam int unsigned LAST_STAGE = PACK_STAGE + 1;

  // working formats, every slot at slot 0 precision
  localparam int unsigned MU_W = MU0_W;
  localparam int unsigned MU_FRAC = MU0_FRAC;
  localparam int unsigned VAR_W = VAR0_W;
  localparam int unsigned VAR_FRAC = VAR0_FRAC;
  localparam int unsigned MU_PROMOTE = MU0_FRAC - MU12_FRAC;
  localparam int unsigned VAR_PROMOTE = VAR0_FRAC - VAR12_FRAC;
  localparam logic [MU_W-1:0] MU_MAX = '1;

  // match
  localparam int unsigned DIST_W = MU_W + 1;
  localparam int unsigned DIST2_W = 2 * MU_W;
  localparam int unsigned K2_FRAC = 4;
  localparam int unsigned THR_W = K2_W + VAR_W;
  localparam int unsigned THR_SHIFT = 2 * MU_FRAC - VAR_FRAC - K2_FRAC;

  // a matched slot has d^2 <= k^2 var < 16 * 1024, so its distance and the
  // variance error fit these widths for every register setting
  localparam int unsigned UPD_DIST_W = MU_W - 1;
  localparam int unsigned VAR_ERR_SHIFT = 2 * MU_FRAC - VAR_FRAC;
  localparam int unsigned VAR_ERR_W = VAR_W + 5;

  // rank-0 distance, d^2 against 25 var
  localparam int unsigned NEAR_W = VAR_W + 5;
  localparam int unsigned NEAR_SHIFT = 2 * MU_FRAC - VAR_FRAC;

  // rates
  localparam int unsigned RECIP_INDEX_W = 8;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned RHO_FRAC = 20;
  localparam int unsigned RHO_W = RHO_FRAC + 1;
  localparam int unsigned RATE_FRAC = 16;
  localparam int unsigned WSUM_W = WEIGHT_W + 2;
  localparam int unsigned WDIFF_W = WSUM_W + 1;

  // chroma
  localparam int unsigned COFF_W = CMU_W + 1;
  localparam logic [CMU_W-1:0] CMU_ZERO = CMU_W'(CHROMA_ZERO) << CMU_FRAC;
  localparam logic [CMU_W-1:0] CMU_MAX = '1;
  localparam int unsigned CDIST2_W = 2 * CMU_W + 1;
  localparam int unsigned DITHER_W = 16;
  localparam logic [31:0] DITHER_MULT = 32'h9E37_79B1;

  // results
  localparam int unsigned RES_MU_W = 12;
  localparam int unsigned RES_MU_FRAC = 2;
  localparam int unsigned CONF_W = 8;

  // per-frame constants derived at the commit of a snapshot
  typedef struct packed {
    logic                       color;
    logic [ALPHA_W-1:0]         alpha;
    logic [COUNT_W-1:0]         fast_count;
    logic [K2_W-1:0]            k2;
    logic [WEIGHT_W-1:0]        bg_thresh;
    logic [WEIGHT_W-1:0]        init_weight;
    logic [VAR_W-1:0]           var_init;
    logic [VAR_W-1:0]           var_floor;
    logic [VAR_W-1:0]           var_ceil;
    logic [VAR12_W-1:0]         var12_floor;
    logic [VAR12_W-1:0]         var12_ceil;
    logic [CHROMA_THRESH_W-1:0] chroma_thresh;
    logic [FRAME_SEQ_W-1:0]     seq;
    logic [COORD_W-1:0]         width;
  } egb_engine_const_t;

  // one beat of the pipeline, a pixel or a cut marker
  typedef struct packed {
    egb_pix_t pix;
    logic     odd;
    logic     phantom;
  } egb_engine_beat_t;

  // pair state decided at issue
  typedef struct packed {
    logic               init;
    logic               learn_even;
    logic               learn_odd;
    logic               pad_any;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] count_next;
    logic [CMU_W-1:0]   cb;
    logic [CMU_W-1:0]   cr;
    logic [PIX_W-1:0]   sample_cb;
    logic [PIX_W-1:0]   sample_cr;
  } egb_engine_pair_t;

  // one component in working precision
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [MU_W-1:0]     mu;
    logic [VAR_W-1:0]    variance;
  } egb_engine_comp_t;

endpackage
