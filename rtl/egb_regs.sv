module egb_regs
  import egb_pkg::*;
  import egb_hdr_curve_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic        [  APB_ADDR_W-1:0]       apb_paddr,
    input  logic        [  APB_DATA_W-1:0]       apb_pwdata,
    input  logic        [APB_DATA_W/8-1:0]       apb_pstrb,
    input  logic        [             2:0]       apb_pprot,
    output logic        [  APB_DATA_W-1:0]       apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic                                 irq,
    input  logic                                 fc_regs_commit,
    output egb_cfg_t                             regs_cfg,
    output egb_hdr_cfg_t                         regs_hdr_cfg,
    output logic                                 regs_hold,
    input  egb_events_t                          regs_events,
    input  logic        [      GAIN_W-1:0]       trk_regs_gain,
    input  logic                                 stats_regs_zone_valid,
    input  logic        [       ZONES-1:0][31:0] stats_regs_zone_count,
    input  logic        [            31:0]       stats_regs_zone_frame
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned FC_COUNTERS = 8;
  localparam int unsigned HDR_COUNTERS = 5;
  localparam int unsigned ERROR_COUNTERS = FC_COUNTERS + HDR_COUNTERS;
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam int unsigned FRAME_COUNT_W = 32;

  // word addresses
  localparam logic [WORD_W-1:0] ADDR_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] ADDR_VERSION = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CTRL = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] ADDR_FRAME_COUNT = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_STATUS = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_ENABLE = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] ADDR_GAIN = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DONE_COUNT = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_FRAME_COUNT = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] ADDR_FRAME_SIZE = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MODE = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] ADDR_LEARN = WORD_W'(12'h048 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MATCH = WORD_W'(12'h04C >> 2);
  localparam logic [WORD_W-1:0] ADDR_INIT_WEIGHT = WORD_W'(12'h050 >> 2);
  localparam logic [WORD_W-1:0] ADDR_INIT_VAR = WORD_W'(12'h054 >> 2);
  localparam logic [WORD_W-1:0] ADDR_VAR_LIMIT = WORD_W'(12'h058 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CHROMA_THRESH = WORD_W'(12'h05C >> 2);
  localparam logic [WORD_W-1:0] ADDR_SHADOW = WORD_W'(12'h060 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_DEAD = WORD_W'(12'h064 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_CLAMP = WORD_W'(12'h068 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_MAJORITY = WORD_W'(12'h06C >> 2);
  localparam logic [WORD_W-1:0] ADDR_MODEL_BASE_LO = WORD_W'(12'h080 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MODEL_BASE_HI = WORD_W'(12'h084 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MASK_BASE0_LO = WORD_W'(12'h088 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MASK_BASE0_HI = WORD_W'(12'h08C >> 2);
  localparam logic [WORD_W-1:0] ADDR_MASK_BASE1_LO = WORD_W'(12'h090 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MASK_BASE1_HI = WORD_W'(12'h094 >> 2);
  localparam logic [WORD_W-1:0] ADDR_MASK_STRIDE = WORD_W'(12'h098 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TILE_BASE0_LO = WORD_W'(12'h0A0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TILE_BASE0_HI = WORD_W'(12'h0A4 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TILE_BASE1_LO = WORD_W'(12'h0A8 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TILE_BASE1_HI = WORD_W'(12'h0AC >> 2);
  localparam logic [WORD_W-1:0] ADDR_ERROR_COUNT = WORD_W'(12'h0C0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_COUNT = WORD_W'(12'h0E0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ZONE = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ZONE_COUNT = WORD_W'(12'h200 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ZONE_FRAME = WORD_W'(12'h240 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_CTRL = WORD_W'(12'h300 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_RATIO = WORD_W'(12'h304 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_BLEND = WORD_W'(12'h308 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_GHOST = WORD_W'(12'h30C >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_CURVE = WORD_W'(12'h400 >> 2);
  localparam logic [WORD_W-1:0] ADDR_HDR_CURVE_LAST = ADDR_HDR_CURVE + WORD_W'(HDR_KNOTS - 1);

  // zone register within a zone's four words
  localparam logic [1:0] ZONE_REG_X = 2'd0;
  localparam logic [1:0] ZONE_REG_Y = 2'd1;
  localparam logic [1:0] ZONE_REG_CTRL = 2'd2;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4547_4253;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;

  localparam logic [COORD_W-1:0] WIDTH_MIN = COORD_W'(MIN_WIDTH);
  localparam logic [COORD_W-1:0] WIDTH_MAX = COORD_W'(MAX_WIDTH);
  localparam logic [COORD_W-1:0] HEIGHT_MIN = COORD_W'(MIN_HEIGHT);
  localparam logic [COORD_W-1:0] HEIGHT_MAX = COORD_W'(MAX_HEIGHT);

  function automatic egb_cfg_t reset_config();
    egb_cfg_t cfg;
    cfg                  = '0;
    cfg.width            = COORD_W'(MAX_WIDTH);
    cfg.height           = COORD_W'(MAX_HEIGHT);
    cfg.color            = 1'b1;
    cfg.alpha            = 16'h0800;
    cfg.fast_count       = 6'd16;
    cfg.k2               = 8'h64;
    cfg.bg_thresh        = 16'hB333;
    cfg.init_weight      = 16'h0CCD;
    cfg.init_var         = 15'h1C20;
    cfg.var_min          = 15'h0080;
    cfg.var_max          = 15'h7D00;
    cfg.chroma_thresh    = 21'h000190;
    cfg.shadow_en        = 1'b1;
    cfg.shadow_lo        = 8'h80;
    cfg.shadow_hi        = 8'hF3;
    cfg.shadow_chroma    = 8'h10;
    cfg.denoise_strength = 4'h8;
    cfg.track_en         = 1'b1;
    cfg.track_dead       = 16'h0148;
    cfg.track_clamp_lo   = 16'h2000;
    cfg.track_clamp_hi   = 16'h8000;
    cfg.track_majority   = 8'h80;
    cfg.mask_stride      = 16'h03C0;
    for (int zone = 0; zone < ZONES; zone++) begin
      cfg.zone[zone].x1 = COORD_W'(MAX_WIDTH - 1);
      cfg.zone[zone].y1 = COORD_W'(MAX_HEIGHT - 1);
    end
    return cfg;
  endfunction

  localparam egb_cfg_t CFG_RESET = reset_config();

  function automatic egb_hdr_cfg_t reset_hdr_config();
    egb_hdr_cfg_t cfg;
    cfg        = '0;
    cfg.ratio  = 13'h1000;
    cfg.knee   = 10'h300;
    cfg.slope  = 16'h0040;
    cfg.ghost  = 14'h0100;
    cfg.curve  = HDR_CURVE_RESET;
    return cfg;
  endfunction

  localparam egb_hdr_cfg_t HDR_CFG_RESET = reset_hdr_config();

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_RESPOND
  } apb_state_e;

  apb_state_e apb_state_q;
  apb_state_e apb_state_d;
  logic [WORD_W-1:0] request_addr_q;
  logic request_write_q;
  logic [APB_DATA_W-1:0] request_wdata_q;
  logic [STRB_W-1:0] request_strb_q;
  logic request_capture;
  logic access_sample;
  logic [APB_DATA_W-1:0] read_word;
  logic read_hit;
  logic [APB_DATA_W-1:0] regs_apb_rdata_q;
  logic regs_apb_ready_q;
  logic regs_apb_error_q;
  logic write_fire;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_bits;
  logic [APB_DATA_W-1:0] write_word;

  egb_cfg_t cfg_shadow_q;
  egb_cfg_t cfg_shadow_d;
  egb_cfg_t cfg_active_q;
  egb_cfg_t cfg_active_d;
  logic ctrl_hold_q;
  logic commit_take;
  logic [FRAME_COUNT_W-1:0] frame_count_q;
  logic [FRAME_COUNT_W-1:0] done_count_q;
  logic [FRAME_COUNT_W-1:0] hdr_frame_count_q;
  egb_hdr_cfg_t hdr_shadow_q;
  egb_hdr_cfg_t hdr_shadow_d;
  egb_hdr_cfg_t hdr_limited;
  logic hdr_write;
  logic [EVENTS_W-1:0] irq_status_q;
  logic [EVENTS_W-1:0] irq_status_d;
  logic [EVENTS_W-1:0] irq_enable_q;
  logic regs_irq_q;
  logic [EVENTS_W-1:0] event_pulse;
  logic [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_count_q;
  logic [ERROR_COUNTERS-1:0] error_clear;
  logic [ERROR_COUNTERS-1:0] error_increment;
  logic [ZONES-1:0][31:0] zone_count_q;
  logic [31:0] zone_frame_q;

  logic [3:0] request_zone;
  logic [3:0] request_count_zone;
  logic [1:0] request_zone_reg;
  logic request_in_zones;
  logic request_in_zone_counts;
  logic [2:0] request_counter;
  logic request_in_counters;
  logic request_in_hdr_counters;
  logic [$clog2(HDR_KNOTS)-1:0] request_knot;
  logic request_in_curve;
  // both read at an index of full span, so no read passes the end of an array
  logic [7:0][ERROR_COUNT_W-1:0] hdr_count_words;
  logic [2**$clog2(HDR_KNOTS)-1:0][HDR_KNOT_W-1:0] curve_words;

  assign event_pulse = regs_events;

  // address fields
  assign request_zone = request_addr_q[5:2];
  assign request_zone_reg = request_addr_q[1:0];
  assign request_count_zone = request_addr_q[3:0];
  assign request_in_zones = (request_addr_q[WORD_W-1:6] == ADDR_ZONE[WORD_W-1:6]);
  assign request_in_zone_counts = (request_addr_q[WORD_W-1:4] == ADDR_ZONE_COUNT[WORD_W-1:4]);
  assign request_counter = request_addr_q[2:0];
  assign request_in_counters = (request_addr_q[WORD_W-1:3] == ADDR_ERROR_COUNT[WORD_W-1:3]);
  assign request_in_hdr_counters = (request_addr_q[WORD_W-1:3] == ADDR_HDR_COUNT[WORD_W-1:3])
      && (request_counter < 3'(HDR_COUNTERS));
  assign request_knot = ($clog2(HDR_KNOTS))'(request_addr_q - ADDR_HDR_CURVE);
  assign request_in_curve = (request_addr_q >= ADDR_HDR_CURVE)
      && (request_addr_q <= ADDR_HDR_CURVE_LAST);

  // apb sequencing
  always_comb begin
    apb_state_d = apb_state_q;
    unique case (apb_state_q)
      APB_IDLE: begin
        if (apb_psel) begin
          apb_state_d = APB_DECODE;
        end
      end
      APB_DECODE: begin
        if (!apb_psel) begin
          apb_state_d = APB_IDLE;
        end else if (apb_penable) begin
          apb_state_d = APB_RESPOND;
        end
      end
      APB_RESPOND: begin
        apb_state_d = APB_IDLE;
      end
      default: begin
        apb_state_d = APB_IDLE;
      end
    endcase
  end

  assign request_capture = apb_psel && (apb_state_q != APB_RESPOND);
  assign access_sample   = (apb_state_q == APB_DECODE) && apb_psel && apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
    end else begin
      apb_state_q <= apb_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_addr_q  <= '0;
      request_write_q <= 1'b0;
      request_strb_q  <= '0;
    end else if (request_capture) begin
      request_addr_q  <= apb_paddr[APB_ADDR_W-1:2];
      request_write_q <= apb_pwrite;
      request_strb_q  <= apb_pstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (request_capture) begin
      request_wdata_q <= apb_pwdata;
    end
  end

  // read multiplexer
  assign hdr_count_words = $bits(hdr_count_words)'(error_count_q[ERROR_COUNTERS-1:FC_COUNTERS]);
  assign curve_words = $bits(curve_words)'(hdr_shadow_q.curve);

  always_comb begin
    read_word = '0;
    read_hit  = 1'b1;
    unique case (request_addr_q)
      ADDR_ID: read_word = ID_VALUE;
      ADDR_VERSION: read_word = VERSION_VALUE;
      ADDR_CTRL: begin
        read_word[0] = ctrl_hold_q;
        read_word[1] = cfg_shadow_q.bypass;
        read_word[2] = cfg_shadow_q.model_reset;
      end
      ADDR_FRAME_COUNT: read_word = frame_count_q;
      ADDR_IRQ_STATUS: read_word[EVENTS_W-1:0] = irq_status_q;
      ADDR_IRQ_ENABLE: read_word[EVENTS_W-1:0] = irq_enable_q;
      ADDR_GAIN: read_word[GAIN_W-1:0] = trk_regs_gain;
      ADDR_DONE_COUNT: read_word = done_count_q;
      ADDR_HDR_FRAME_COUNT: read_word = hdr_frame_count_q;
      ADDR_FRAME_SIZE: begin
        read_word[11:0]  = cfg_shadow_q.width;
        read_word[27:16] = cfg_shadow_q.height;
      end
      ADDR_MODE: begin
        read_word[0]    = cfg_shadow_q.color;
        read_word[1]    = cfg_shadow_q.shadow_en;
        read_word[2]    = cfg_shadow_q.morph_5x5;
        read_word[3]    = cfg_shadow_q.track_en;
        read_word[11:8] = cfg_shadow_q.denoise_strength;
      end
      ADDR_LEARN: begin
        read_word[15:0]  = cfg_shadow_q.alpha;
        read_word[21:16] = cfg_shadow_q.fast_count;
      end
      ADDR_MATCH: begin
        read_word[7:0]   = cfg_shadow_q.k2;
        read_word[31:16] = cfg_shadow_q.bg_thresh;
      end
      ADDR_INIT_WEIGHT: read_word[15:0] = cfg_shadow_q.init_weight;
      ADDR_INIT_VAR: read_word[14:0] = cfg_shadow_q.init_var;
      ADDR_VAR_LIMIT: begin
        read_word[14:0]  = cfg_shadow_q.var_min;
        read_word[30:16] = cfg_shadow_q.var_max;
      end
      ADDR_CHROMA_THRESH: read_word[20:0] = cfg_shadow_q.chroma_thresh;
      ADDR_SHADOW: begin
        read_word[7:0]   = cfg_shadow_q.shadow_lo;
        read_word[15:8]  = cfg_shadow_q.shadow_hi;
        read_word[23:16] = cfg_shadow_q.shadow_chroma;
      end
      ADDR_TRACK_DEAD: read_word[15:0] = cfg_shadow_q.track_dead;
      ADDR_TRACK_CLAMP: begin
        read_word[15:0]  = cfg_shadow_q.track_clamp_lo;
        read_word[31:16] = cfg_shadow_q.track_clamp_hi;
      end
      ADDR_TRACK_MAJORITY: read_word[7:0] = cfg_shadow_q.track_majority;
      ADDR_MODEL_BASE_LO: read_word[31:6] = cfg_shadow_q.model_base[31:6];
      ADDR_MODEL_BASE_HI: read_word[7:0] = cfg_shadow_q.model_base[39:32];
      ADDR_MASK_BASE0_LO: read_word[31:4] = cfg_shadow_q.mask_base0[31:4];
      ADDR_MASK_BASE0_HI: read_word[7:0] = cfg_shadow_q.mask_base0[39:32];
      ADDR_MASK_BASE1_LO: read_word[31:4] = cfg_shadow_q.mask_base1[31:4];
      ADDR_MASK_BASE1_HI: read_word[7:0] = cfg_shadow_q.mask_base1[39:32];
      ADDR_MASK_STRIDE: read_word[15:4] = cfg_shadow_q.mask_stride[15:4];
      ADDR_TILE_BASE0_LO: read_word[31:4] = cfg_shadow_q.tile_base0[31:4];
      ADDR_TILE_BASE0_HI: read_word[7:0] = cfg_shadow_q.tile_base0[39:32];
      ADDR_TILE_BASE1_LO: read_word[31:4] = cfg_shadow_q.tile_base1[31:4];
      ADDR_TILE_BASE1_HI: read_word[7:0] = cfg_shadow_q.tile_base1[39:32];
      ADDR_ZONE_FRAME: read_word = zone_frame_q;
      ADDR_HDR_CTRL: read_word[0] = hdr_shadow_q.enable;
      ADDR_HDR_RATIO: read_word[HDR_RATIO_W-1:0] = hdr_shadow_q.ratio;
      ADDR_HDR_BLEND: begin
        read_word[PIX_W-1:0] = hdr_shadow_q.knee;
        read_word[31:16] = hdr_shadow_q.slope;
      end
      ADDR_HDR_GHOST: read_word[HDR_GHOST_W-1:0] = hdr_shadow_q.ghost;
      default: begin
        if (request_in_counters) begin
          read_word[ERROR_COUNT_W-1:0] = error_count_q[request_counter];
        end else if (request_in_hdr_counters) begin
          read_word[ERROR_COUNT_W-1:0] = hdr_count_words[request_counter];
        end else if (request_in_curve) begin
          read_word[HDR_KNOT_W-1:0] = curve_words[request_knot];
        end else if (request_in_zone_counts) begin
          read_word = zone_count_q[request_count_zone];
        end else if (request_in_zones && (request_zone_reg == ZONE_REG_X)) begin
          read_word[11:0]  = cfg_shadow_q.zone[request_zone].x0;
          read_word[27:16] = cfg_shadow_q.zone[request_zone].x1;
        end else if (request_in_zones && (request_zone_reg == ZONE_REG_Y)) begin
          read_word[11:0]  = cfg_shadow_q.zone[request_zone].y0;
          read_word[27:16] = cfg_shadow_q.zone[request_zone].y1;
        end else if (request_in_zones && (request_zone_reg == ZONE_REG_CTRL)) begin
          read_word[0] = cfg_shadow_q.zone[request_zone].enable;
          read_word[1] = cfg_shadow_q.zone[request_zone].freeze;
          read_word[2] = cfg_shadow_q.zone_reset[request_zone];
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_apb_ready_q <= 1'b0;
      regs_apb_error_q <= 1'b0;
    end else begin
      regs_apb_ready_q <= access_sample;
      regs_apb_error_q <= access_sample && !read_hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_apb_rdata_q <= '0;
    end else if (access_sample) begin
      regs_apb_rdata_q <= read_word;
    end
  end

  assign apb_prdata  = regs_apb_rdata_q;
  assign apb_pready  = regs_apb_ready_q;
  assign apb_pslverr = regs_apb_error_q;

  // write data merged with the word sampled in the first access cycle
  assign write_fire  = regs_apb_ready_q && request_write_q;

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_mask[lane*8+:8] = {8{request_strb_q[lane]}};
    end
  end

  assign write_bits = request_wdata_q & write_mask;
  assign write_word = (regs_apb_rdata_q & ~write_mask) | write_bits;

  function automatic logic [COORD_W-1:0] clamp_width(logic [COORD_W-1:0] value);
    logic [COORD_W-1:0] result;
    if (value < WIDTH_MIN) begin
      result = WIDTH_MIN;
    end else if (value > WIDTH_MAX) begin
      result = WIDTH_MAX;
    end else begin
      result = {value[COORD_W-1:1], 1'b0};
    end
    return result;
  endfunction

  function automatic logic [COORD_W-1:0] clamp_height(logic [COORD_W-1:0] value);
    logic [COORD_W-1:0] result;
    if (value < HEIGHT_MIN) begin
      result = HEIGHT_MIN;
    end else if (value > HEIGHT_MAX) begin
      result = HEIGHT_MAX;
    end else begin
      result = value;
    end
    return result;
  endfunction

  // shadow copy
  assign commit_take = fc_regs_commit && !ctrl_hold_q;

  always_comb begin
    cfg_shadow_d = cfg_shadow_q;

    if (commit_take) begin
      cfg_shadow_d.model_reset = 1'b0;
      cfg_shadow_d.zone_reset  = '0;
    end

    if (write_fire) begin
      unique case (request_addr_q)
        ADDR_CTRL: begin
          cfg_shadow_d.bypass = write_word[1];
          if (write_bits[2]) begin
            cfg_shadow_d.model_reset = 1'b1;
          end
        end
        ADDR_FRAME_SIZE: begin
          cfg_shadow_d.width  = clamp_width(write_word[11:0]);
          cfg_shadow_d.height = clamp_height(write_word[27:16]);
        end
        ADDR_MODE: begin
          cfg_shadow_d.color            = write_word[0];
          cfg_shadow_d.shadow_en        = write_word[1];
          cfg_shadow_d.morph_5x5        = write_word[2];
          cfg_shadow_d.track_en         = write_word[3];
          cfg_shadow_d.denoise_strength = write_word[11:8];
        end
        ADDR_LEARN: begin
          cfg_shadow_d.alpha      = write_word[15:0];
          cfg_shadow_d.fast_count = write_word[21:16];
        end
        ADDR_MATCH: begin
          cfg_shadow_d.k2        = write_word[7:0];
          cfg_shadow_d.bg_thresh = write_word[31:16];
        end
        ADDR_INIT_WEIGHT:    cfg_shadow_d.init_weight = write_word[15:0];
        ADDR_INIT_VAR:       cfg_shadow_d.init_var = write_word[14:0];
        ADDR_VAR_LIMIT: begin
          cfg_shadow_d.var_min = write_word[14:0];
          cfg_shadow_d.var_max = write_word[30:16];
        end
        ADDR_CHROMA_THRESH:  cfg_shadow_d.chroma_thresh = write_word[20:0];
        ADDR_SHADOW: begin
          cfg_shadow_d.shadow_lo     = write_word[7:0];
          cfg_shadow_d.shadow_hi     = write_word[15:8];
          cfg_shadow_d.shadow_chroma = write_word[23:16];
        end
        ADDR_TRACK_DEAD:     cfg_shadow_d.track_dead = write_word[15:0];
        ADDR_TRACK_CLAMP: begin
          cfg_shadow_d.track_clamp_lo = write_word[15:0];
          cfg_shadow_d.track_clamp_hi = write_word[31:16];
        end
        ADDR_TRACK_MAJORITY: cfg_shadow_d.track_majority = write_word[7:0];
        ADDR_MODEL_BASE_LO:  cfg_shadow_d.model_base[31:6] = write_word[31:6];
        ADDR_MODEL_BASE_HI:  cfg_shadow_d.model_base[39:32] = write_word[7:0];
        ADDR_MASK_BASE0_LO:  cfg_shadow_d.mask_base0[31:4] = write_word[31:4];
        ADDR_MASK_BASE0_HI:  cfg_shadow_d.mask_base0[39:32] = write_word[7:0];
        ADDR_MASK_BASE1_LO:  cfg_shadow_d.mask_base1[31:4] = write_word[31:4];
        ADDR_MASK_BASE1_HI:  cfg_shadow_d.mask_base1[39:32] = write_word[7:0];
        ADDR_MASK_STRIDE:    cfg_shadow_d.mask_stride[15:4] = write_word[15:4];
        ADDR_TILE_BASE0_LO:  cfg_shadow_d.tile_base0[31:4] = write_word[31:4];
        ADDR_TILE_BASE0_HI:  cfg_shadow_d.tile_base0[39:32] = write_word[7:0];
        ADDR_TILE_BASE1_LO:  cfg_shadow_d.tile_base1[31:4] = write_word[31:4];
        ADDR_TILE_BASE1_HI:  cfg_shadow_d.tile_base1[39:32] = write_word[7:0];
        default: begin
          if (request_in_zones && (request_zone_reg == ZONE_REG_X)) begin
            cfg_shadow_d.zone[request_zone].x0 = write_word[11:0];
            cfg_shadow_d.zone[request_zone].x1 = write_word[27:16];
          end else if (request_in_zones && (request_zone_reg == ZONE_REG_Y)) begin
            cfg_shadow_d.zone[request_zone].y0 = write_word[11:0];
            cfg_shadow_d.zone[request_zone].y1 = write_word[27:16];
          end else if (request_in_zones && (request_zone_reg == ZONE_REG_CTRL)) begin
            cfg_shadow_d.zone[request_zone].enable = write_word[0];
            cfg_shadow_d.zone[request_zone].freeze = write_word[1];
            if (write_bits[2]) begin
              cfg_shadow_d.zone_reset[request_zone] = 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow_q <= CFG_RESET;
    end else if (commit_take || write_fire) begin
      cfg_shadow_q <= cfg_shadow_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_hold_q <= 1'b0;
    end else if (write_fire && (request_addr_q == ADDR_CTRL)) begin
      ctrl_hold_q <= write_word[0];
    end
  end

  assign regs_hold = ctrl_hold_q;

  // hdr merge settings, shadow copy only
  assign hdr_write = write_fire && ((request_addr_q[WORD_W-1:2] == ADDR_HDR_CTRL[WORD_W-1:2])
      || request_in_curve);

  always_comb begin
    hdr_shadow_d = hdr_shadow_q;
    unique case (request_addr_q)
      ADDR_HDR_CTRL:  hdr_shadow_d.enable = write_word[0];
      ADDR_HDR_RATIO: hdr_shadow_d.ratio = write_word[HDR_RATIO_W-1:0];
      ADDR_HDR_BLEND: begin
        hdr_shadow_d.knee  = write_word[PIX_W-1:0];
        hdr_shadow_d.slope = write_word[31:16];
      end
      ADDR_HDR_GHOST: hdr_shadow_d.ghost = write_word[HDR_GHOST_W-1:0];
      default: begin
        if (request_in_curve) begin
          hdr_shadow_d.curve[request_knot] = write_word[HDR_KNOT_W-1:0];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_shadow_q <= HDR_CFG_RESET;
    end else if (hdr_write) begin
      hdr_shadow_q <= hdr_shadow_d;
    end
  end

  // the ratio limit of the hdr commit, which the merge takes at each long start of frame
  always_comb begin
    hdr_limited = hdr_shadow_q;
    if (hdr_shadow_q.ratio < HDR_RATIO_MIN) begin
      hdr_limited.ratio = HDR_RATIO_MIN;
    end else if (hdr_shadow_q.ratio > HDR_RATIO_MAX) begin
      hdr_limited.ratio = HDR_RATIO_MAX;
    end
  end

  assign regs_hdr_cfg = hdr_limited;

  // field limits applied by the commit
  localparam int unsigned STRIDE_W = 12;
  localparam int unsigned MASK_BEAT_PIXELS_W = 6;

  egb_cfg_t cfg_limited;
  logic [STRIDE_W-1:0] mask_line_beats;

  assign mask_line_beats = STRIDE_W'(cfg_shadow_q.width[COORD_W-1:MASK_BEAT_PIXELS_W])
      + STRIDE_W'(|cfg_shadow_q.width[MASK_BEAT_PIXELS_W-1:0]);

  always_comb begin
    cfg_limited = cfg_shadow_q;

    if (cfg_shadow_q.alpha == '0) begin
      cfg_limited.alpha = ALPHA_W'(1);
    end
    if (cfg_shadow_q.k2 == '0) begin
      cfg_limited.k2 = K2_W'(1);
    end
    if (cfg_shadow_q.init_weight == '0) begin
      cfg_limited.init_weight = WEIGHT_W'(1);
    end

    // variance floor, ceiling and initial value in that order
    if (cfg_shadow_q.var_min == '0) begin
      cfg_limited.var_min = VARREG_W'(1);
    end
    if (cfg_shadow_q.var_max < cfg_limited.var_min) begin
      cfg_limited.var_max = cfg_limited.var_min;
    end
    if (cfg_shadow_q.init_var < cfg_limited.var_min) begin
      cfg_limited.init_var = cfg_limited.var_min;
    end else if (cfg_shadow_q.init_var > cfg_limited.var_max) begin
      cfg_limited.init_var = cfg_limited.var_max;
    end

    if (cfg_shadow_q.track_clamp_lo > GAIN_ONE) begin
      cfg_limited.track_clamp_lo = GAIN_ONE;
    end
    if (cfg_shadow_q.track_clamp_hi < GAIN_ONE) begin
      cfg_limited.track_clamp_hi = GAIN_ONE;
    end

    if (cfg_shadow_q.shadow_lo > cfg_shadow_q.shadow_hi) begin
      cfg_limited.shadow_en = 1'b0;
    end

    if (cfg_shadow_q.mask_stride[15:4] < mask_line_beats) begin
      cfg_limited.mask_stride[15:4] = mask_line_beats;
    end

    // zones cover whole pixel pairs
    for (int zone = 0; zone < ZONES; zone++) begin
      cfg_limited.zone[zone].x0 = {cfg_shadow_q.zone[zone].x0[COORD_W-1:1], 1'b0};
      cfg_limited.zone[zone].x1 = {cfg_shadow_q.zone[zone].x1[COORD_W-1:1], 1'b1};
    end
  end

  // active copy
  always_comb begin
    if (commit_take) begin
      cfg_active_d = cfg_limited;
    end else begin
      cfg_active_d = cfg_active_q;
      cfg_active_d.model_reset = 1'b0;
      cfg_active_d.zone_reset = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active_q <= CFG_RESET;
    end else if (fc_regs_commit) begin
      cfg_active_q <= cfg_active_d;
    end
  end

  assign regs_cfg = cfg_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else if (commit_take) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_frame_count_q <= '0;
    end else if (regs_events.hdr.start && !ctrl_hold_q) begin
      hdr_frame_count_q <= hdr_frame_count_q + 1'b1;
    end
  end

  // frames done, one per pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else if (regs_events.frame_done) begin
      done_count_q <= done_count_q + 1'b1;
    end
  end

  // interrupts
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_fire && (request_addr_q == ADDR_IRQ_STATUS)) begin
      irq_status_d = irq_status_d & ~write_bits[EVENTS_W-1:0];
    end
    irq_status_d = irq_status_d | event_pulse;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_fire && (request_addr_q == ADDR_IRQ_ENABLE)) begin
      irq_enable_q <= write_word[EVENTS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_q <= 1'b0;
    end else begin
      regs_irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = regs_irq_q;

  // error counters, saturating
  for (genvar counter = 0; counter < ERROR_COUNTERS; counter++) begin : g_error_count
    if (counter < FC_COUNTERS) begin : g_fc
      assign error_increment[counter] = event_pulse[int'(EV_OVERFLOW)+counter];
      assign error_clear[counter] = write_fire && request_in_counters
          && (request_counter == 3'(counter));
    end else begin : g_hdr
      assign error_increment[counter] = event_pulse[int'(EV_HDR_MISS)+counter-FC_COUNTERS];
      assign error_clear[counter] = write_fire && request_in_hdr_counters
          && (request_counter == 3'(counter - FC_COUNTERS));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_count_q[counter] <= '0;
      end else if (error_clear[counter]) begin
        error_count_q[counter] <= ERROR_COUNT_W'(error_increment[counter]);
      end else if (error_increment[counter] && (error_count_q[counter] != '1)) begin
        error_count_q[counter] <= error_count_q[counter] + 1'b1;
      end
    end
  end

  // readable zone bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_count_q <= '0;
      zone_frame_q <= '0;
    end else if (stats_regs_zone_valid) begin
      zone_count_q <= stats_regs_zone_count;
      zone_frame_q <= stats_regs_zone_frame;
    end
  end

  // protection attributes and the byte offset within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_apb;
  assign unused_apb = ^{apb_pprot, apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
