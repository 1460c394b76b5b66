module egb_denoise_mix
  import egb_pkg::*;
  import egb_denoise_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            mask_mix_valid,
    output logic                            mix_mask_ready,
    input  egb_denoise_pair_t               mask_mix_pair,
    input  logic                            delay_mix_valid,
    output logic                            mix_delay_ready,
    input  egb_denoise_cand_t               delay_mix_cand,
    input  logic                            out_mix_room,
    input  logic                            out_mix_empty,
    output logic                            mix_out_valid,
    output egb_denoise_beat_t               mix_out_beat,
    output logic                            mix_out_cut_eof,
    output logic                            mix_idle,
    // pair and candidates as they meet, for the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                            mix_meet,
    output logic              [COORD_W-1:0] mix_meet_x,
    output logic              [COORD_W-1:0] mix_meet_line,
    output logic                            mix_meet_marker
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned PRODUCT_W = PIX_W + Q8_W;

  typedef enum logic [2:0] {
    ST_EVEN,
    ST_ODD,
    ST_DISCARD,
    ST_FILL,
    ST_CUT_EOF
  } state_e;

  // one output pixel before the blend
  typedef struct packed {
    logic             pad;
    logic             tuser;
    logic             tlast;
    logic             eof;
    logic [PIX_W-1:0] f_luma;
    logic [PIX_W-1:0] b_luma;
    logic [PIX_W-1:0] f_chroma;
    logic [PIX_W-1:0] b_chroma;
    logic [Q8_W-1:0]  luma_weight;
    logic [Q8_W-1:0]  luma_weight_inv;
    logic [Q8_W-1:0]  chroma_weight;
    logic [Q8_W-1:0]  chroma_weight_inv;
  } job_t;

  state_e state_q;
  egb_denoise_cand_t even_q;
  logic odd_pending_q;
  job_t odd_job_q;
  job_t even_job;
  job_t odd_job;
  job_t fill_job;
  job_t job_d;
  logic job_valid;
  logic take_even;
  logic take_odd;
  logic take_discard;
  logic marker;
  logic fill_issue;
  logic fill_last;
  logic cut_eof_fire;
  logic [COORD_W-1:0] out_x_q;
  logic [COORD_W-1:0] fill_last_x_q;
  logic luma_bg_even;
  logic luma_bg_odd;
  logic chroma_bg;

  logic [STAGES:1] valid_q;
  job_t job1_q;
  job_t job2_q;
  // only the flags and padding of the last job stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] luma_f2_q;
  logic [PRODUCT_W-1:0] luma_b2_q;
  logic [PRODUCT_W-1:0] chroma_f2_q;
  logic [PRODUCT_W-1:0] chroma_b2_q;
  logic [PRODUCT_W:0] luma_sum3_q;
  logic [PRODUCT_W:0] chroma_sum3_q;
  egb_denoise_beat_t beat4_q;

  // round half to even of a blend, eight fraction bits
  function automatic logic [PIX_W-1:0] rne8(input logic [PRODUCT_W:0] value);
    logic [PRODUCT_W:0] quotient;
    quotient = value >> WEIGHT_FRAC;
    if (value[WEIGHT_FRAC-1] && ((|value[WEIGHT_FRAC-2:0]) || quotient[0])) begin
      quotient = quotient + 1'b1;
    end
    return quotient[PIX_W-1:0];
  endfunction

  // candidates and classes of the pair at the head
  assign marker = delay_mix_cand.pad && delay_mix_cand.elig;
  assign luma_bg_even = mask_mix_pair.bg_even && even_q.elig;
  assign luma_bg_odd = mask_mix_pair.bg_odd && delay_mix_cand.elig;
  assign chroma_bg = luma_bg_even && luma_bg_odd;

  // the job takes a few fields of the candidate and the pair
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_t job_of(input egb_denoise_cand_t cand, input logic luma_bg,
                                  input logic chroma_bg_pair, input egb_denoise_pair_t pair);
    job_t job;
    job = '0;
    job.pad = cand.pad;
    job.f_luma = cand.f_luma;
    job.b_luma = cand.b_luma;
    job.f_chroma = cand.f_chroma;
    job.b_chroma = cand.b_chroma;
    job.luma_weight = luma_bg ? pair.feather : '0;
    job.luma_weight_inv = luma_bg ? pair.feather_inv : Q8_ONE;
    job.chroma_weight = chroma_bg_pair ? pair.feather : '0;
    job.chroma_weight_inv = chroma_bg_pair ? pair.feather_inv : Q8_ONE;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    even_job = job_of(even_q, luma_bg_even, chroma_bg, mask_mix_pair);
    even_job.tuser = mask_mix_pair.sof;
    odd_job = job_of(delay_mix_cand, luma_bg_odd, chroma_bg, mask_mix_pair);
    odd_job.tlast = mask_mix_pair.eol;
    odd_job.eof = mask_mix_pair.eof;
    fill_job = '0;
    fill_job.pad = 1'b1;
    fill_job.luma_weight_inv = Q8_ONE;
    fill_job.chroma_weight_inv = Q8_ONE;
    fill_job.tlast = fill_last;
    fill_job.eof = fill_last;
  end

  // pair, candidates and completion
  assign take_even = (state_q == ST_EVEN) && mask_mix_valid && !mask_mix_pair.cut
      && delay_mix_valid && out_mix_room && !marker;
  assign take_odd = (state_q == ST_ODD) && delay_mix_valid && !marker;
  assign take_discard = (state_q == ST_DISCARD) && delay_mix_valid;
  assign fill_last = (out_x_q == fill_last_x_q);
  assign fill_issue = (state_q == ST_FILL) && out_mix_room;
  assign cut_eof_fire = (state_q == ST_CUT_EOF) && (valid_q == '0) && !odd_pending_q
      && out_mix_empty;

  assign mix_delay_ready = take_even || take_odd || take_discard;
  assign mix_mask_ready = take_odd || (fill_issue && fill_last) || cut_eof_fire;

  assign job_valid = take_odd || odd_pending_q || fill_issue;
  always_comb begin
    job_d = even_job;
    if (odd_pending_q) begin
      job_d = odd_job_q;
    end else if (fill_issue) begin
      job_d = fill_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_EVEN;
      odd_pending_q <= 1'b0;
      out_x_q <= '0;
      fill_last_x_q <= '0;
    end else begin
      odd_pending_q <= take_odd;
      if (job_valid) begin
        out_x_q <= job_d.tlast ? '0 : out_x_q + 1'b1;
      end
      unique case (state_q)
        ST_EVEN: begin
          if (mask_mix_valid && mask_mix_pair.cut) begin
            fill_last_x_q <= mask_mix_pair.last_x;
          end
          if ((mask_mix_valid && mask_mix_pair.cut) || take_even) begin
            state_q <= (mask_mix_valid && mask_mix_pair.cut) ? ST_DISCARD : ST_ODD;
          end
        end
        ST_ODD: begin
          if (take_odd) begin
            state_q <= ST_EVEN;
          end
        end
        ST_DISCARD: begin
          if (take_discard && marker) begin
            state_q <= (out_x_q != '0) ? ST_FILL : ST_CUT_EOF;
          end
        end
        ST_FILL: begin
          if (fill_issue && fill_last) begin
            state_q <= ST_EVEN;
          end
        end
        ST_CUT_EOF: begin
          if (cut_eof_fire) begin
            state_q <= ST_EVEN;
          end
        end
        default: state_q <= ST_EVEN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_even) begin
      even_q <= delay_mix_cand;
    end
    if (take_odd) begin
      odd_job_q <= odd_job;
    end
  end

  // stage 1: job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      mix_out_cut_eof <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], job_valid};
      mix_out_cut_eof <= cut_eof_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      job1_q <= job_d;
    end
  end

  // stage 2: products
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      job2_q <= job1_q;
      luma_f2_q <= job1_q.f_luma * job1_q.luma_weight_inv;
      luma_b2_q <= job1_q.b_luma * job1_q.luma_weight;
      chroma_f2_q <= job1_q.f_chroma * job1_q.chroma_weight_inv;
      chroma_b2_q <= job1_q.b_chroma * job1_q.chroma_weight;
    end
  end

  // stage 3: sums
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      job3_q <= job2_q;
      luma_sum3_q <= luma_f2_q + luma_b2_q;
      chroma_sum3_q <= chroma_f2_q + chroma_b2_q;
    end
  end

  // stage 4: rounding and padding
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      beat4_q.eof <= job3_q.eof;
      beat4_q.tuser <= job3_q.tuser;
      beat4_q.tlast <= job3_q.tlast;
      beat4_q.luma <= job3_q.pad ? VOID_LUMA : rne8(luma_sum3_q);
      beat4_q.chroma <= job3_q.pad ? VOID_CHROMA : rne8(chroma_sum3_q);
    end
  end

  assign mix_out_valid = valid_q[STAGES];
  assign mix_out_beat = beat4_q;

  assign mix_meet = take_even || take_odd || take_discard;
  assign mix_meet_x = mask_mix_pair.x + COORD_W'(state_q == ST_ODD);
  assign mix_meet_line = mask_mix_pair.line;
  assign mix_meet_marker = take_discard;

  assign mix_idle = (state_q == ST_EVEN) && !odd_pending_q && (valid_q == '0);

endmodule
