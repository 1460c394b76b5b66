module egb_stats_fork
  import egb_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 64
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        eng_out_valid,
    // positions are counted again behind the queues, zones and the rank are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_result_t eng_out_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        fork_eng_credit,
    output logic        fork_shadow_valid,
    input  logic        shadow_fork_ready,
    output egb_result_t fork_shadow_result,
    output logic        fork_denoise_valid,
    input  logic        denoise_fork_ready,
    output egb_result_t fork_denoise_result
);

  localparam int unsigned PENDING_W = $clog2(OUT_CREDITS + 1);

  // the result fields that the shadow classifier and its checker read
  typedef struct packed {
    logic             cut;
    logic             sof;
    logic             eol;
    logic             eof;
    logic             parity;
    logic             pad;
    logic             fg;
    logic [11:0]      mu_rank0;
    logic [11:0]      cmu_cb;
    logic [11:0]      cmu_cr;
    logic [PIX_W-1:0] luma;
    logic [PIX_W-1:0] chroma;
  } entry_t;

  // the result fields that the blender reads, with the two means it can use already chosen
  typedef struct packed {
    logic             cut;
    logic             sof;
    logic             eol;
    logic             eof;
    logic             parity;
    logic             pad;
    logic             matched;
    logic             near_rank0;
    logic [7:0]       confidence;
    logic [11:0]      target;
    logic [11:0]      chroma_mean;
    logic [PIX_W-1:0] luma;
    logic [PIX_W-1:0] chroma;
  } denoise_entry_t;

  entry_t entry_push;
  entry_t entry_head;
  denoise_entry_t denoise_push;
  denoise_entry_t denoise_head;
  // only the bound checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  logic entry_push_ready;
  logic denoise_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_pop;
  logic denoise_pop;
  logic shadow_credit_q;
  logic denoise_credit_q;
  logic [PENDING_W-1:0] shadow_pending_q;
  logic [PENDING_W-1:0] denoise_pending_q;
  logic credit;
  logic [COORD_W-1:0] x_q;
  logic [COORD_W-1:0] line_q;
  logic [COORD_W-1:0] denoise_x_q;
  logic [COORD_W-1:0] denoise_line_q;

  // chain entry queue
  assign entry_push = '{
          cut: eng_out_result.cut,
          sof: eng_out_result.sof,
          eol: eng_out_result.eol,
          eof: eng_out_result.eof,
          parity: eng_out_result.parity,
          pad: eng_out_result.pad,
          fg: eng_out_result.fg,
          mu_rank0: eng_out_result.mu_rank0,
          cmu_cb: eng_out_result.cmu_cb,
          cmu_cr: eng_out_result.cmu_cr,
          luma: eng_out_result.luma,
          chroma: eng_out_result.chroma
      };

  egb_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_CREDITS)
  ) u_entry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(eng_out_valid),
      .push_ready(entry_push_ready),
      .push_data (entry_push),
      .pop_valid (fork_shadow_valid),
      .pop_ready (shadow_fork_ready),
      .pop_data  (entry_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // positions counted again in raster order, so the queue need not hold them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '0;
      line_q <= '0;
    end else if (entry_pop && !entry_head.cut) begin
      x_q <= entry_head.eol ? '0 : fork_shadow_result.x + 1'b1;
      line_q <= fork_shadow_result.line + COORD_W'(entry_head.eol);
    end
  end

  // The beat reads as zero while the queue is empty, so the port is the read
  // mux of the queue behind the valid gate.
  always_comb begin
    fork_shadow_result = '0;
    if (fork_shadow_valid) begin
      fork_shadow_result.cut = entry_head.cut;
      fork_shadow_result.sof = entry_head.sof;
      fork_shadow_result.eol = entry_head.eol;
      fork_shadow_result.eof = entry_head.eof;
      fork_shadow_result.parity = entry_head.parity;
      fork_shadow_result.pad = entry_head.pad;
      fork_shadow_result.fg = entry_head.fg;
      fork_shadow_result.mu_rank0 = entry_head.mu_rank0;
      fork_shadow_result.cmu_cb = entry_head.cmu_cb;
      fork_shadow_result.cmu_cr = entry_head.cmu_cr;
      fork_shadow_result.luma = entry_head.luma;
      fork_shadow_result.chroma = entry_head.chroma;
      if (!entry_head.cut && !entry_head.sof) begin
        fork_shadow_result.x = x_q;
        fork_shadow_result.line = line_q;
      end
    end
  end

  assign entry_pop = fork_shadow_valid && shadow_fork_ready;

  // blender queue
  // The blender reads mu_rank0 only with near_rank0 set and mu_match only
  // without, and one chroma mean per pixel, so the queue keeps the one it will
  // read of each pair. Each is handed out in both fields of the pair.
  assign denoise_push = '{
          cut: eng_out_result.cut,
          sof: eng_out_result.sof,
          eol: eng_out_result.eol,
          eof: eng_out_result.eof,
          parity: eng_out_result.parity,
          pad: eng_out_result.pad,
          matched: eng_out_result.matched,
          near_rank0: eng_out_result.near_rank0,
          confidence: eng_out_result.confidence,
          target: eng_out_result.near_rank0 ? eng_out_result.mu_rank0 : eng_out_result.mu_match,
          chroma_mean: eng_out_result.x[0] ? eng_out_result.cmu_cr : eng_out_result.cmu_cb,
          luma: eng_out_result.luma,
          chroma: eng_out_result.chroma
      };

  egb_fifo #(
      .WIDTH($bits(denoise_entry_t)),
      .DEPTH(OUT_CREDITS)
  ) u_denoise_entry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(eng_out_valid),
      .push_ready(denoise_push_ready),
      .push_data (denoise_push),
      .pop_valid (fork_denoise_valid),
      .pop_ready (denoise_fork_ready),
      .pop_data  (denoise_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denoise_x_q <= '0;
      denoise_line_q <= '0;
    end else if (denoise_pop && !denoise_head.cut) begin
      denoise_x_q <= denoise_head.eol ? '0 : fork_denoise_result.x + 1'b1;
      denoise_line_q <= fork_denoise_result.line + COORD_W'(denoise_head.eol);
    end
  end

  // zero while empty, a read mux and the valid gate from the port
  always_comb begin
    fork_denoise_result = '0;
    if (fork_denoise_valid) begin
      fork_denoise_result.cut = denoise_head.cut;
      fork_denoise_result.sof = denoise_head.sof;
      fork_denoise_result.eol = denoise_head.eol;
      fork_denoise_result.eof = denoise_head.eof;
      fork_denoise_result.parity = denoise_head.parity;
      fork_denoise_result.pad = denoise_head.pad;
      fork_denoise_result.matched = denoise_head.matched;
      fork_denoise_result.near_rank0 = denoise_head.near_rank0;
      fork_denoise_result.confidence = denoise_head.confidence;
      fork_denoise_result.mu_match = denoise_head.target;
      fork_denoise_result.mu_rank0 = denoise_head.target;
      fork_denoise_result.cmu_cb = denoise_head.chroma_mean;
      fork_denoise_result.cmu_cr = denoise_head.chroma_mean;
      fork_denoise_result.luma = denoise_head.luma;
      fork_denoise_result.chroma = denoise_head.chroma;
      if (!denoise_head.cut && !denoise_head.sof) begin
        fork_denoise_result.x = denoise_x_q;
        fork_denoise_result.line = denoise_line_q;
      end
    end
  end

  assign denoise_pop = fork_denoise_valid && denoise_fork_ready;

  // an engine credit once both queues freed the entry
  assign credit = ((shadow_pending_q != '0) || shadow_credit_q) &&
      ((denoise_pending_q != '0) || denoise_credit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_credit_q   <= 1'b0;
      denoise_credit_q  <= 1'b0;
      shadow_pending_q  <= '0;
      denoise_pending_q <= '0;
      fork_eng_credit   <= 1'b0;
    end else begin
      shadow_credit_q  <= entry_pop;
      denoise_credit_q <= denoise_pop;
      if (shadow_credit_q != credit) begin
        shadow_pending_q <= shadow_credit_q ? shadow_pending_q + 1'b1 : shadow_pending_q - 1'b1;
      end
      if (denoise_credit_q != credit) begin
        denoise_pending_q <= denoise_credit_q ? denoise_pending_q + 1'b1 : denoise_pending_q - 1'b1;
      end
      fork_eng_credit <= credit;
    end
  end

endmodule
