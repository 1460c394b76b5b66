package egb_hdr_pkg;

  import egb_pkg::*;

  localparam int unsigned HDR_PIX_W = 2 * PIX_W;
  localparam int unsigned HDR_SEQ_W = 6;
  localparam int unsigned HDR_STORE_DELAY = 3;
  localparam int unsigned HDR_MERGE_STAGES = 20;

  // line held by a slot
  typedef struct packed {
    logic [HDR_SEQ_W-1:0] seq;
    logic [COORD_W-1:0]   line;
  } egb_hdr_tag_t;

  // one pair, or a lone pixel, into the merge datapath; pixels as {C, Y}
  typedef struct packed {
    logic                            pass;
    logic                            lone;
    logic                            cfg_sel;
    logic [1:0]                      has_long;
    logic [1:0][HDR_PIX_W-1:0]       short_pix;
    logic [1:0][HDR_PIX_W-1:0]       long_pix;
  } egb_hdr_pair_t;

endpackage
