module egb_morph_pass
  import egb_pkg::*;
  import egb_morph_pkg::*;
#(
    parameter  bit          DILATE    = 1'b0,
    parameter  int unsigned RAM_DEPTH = 60,
    localparam int unsigned ADDR_W    = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    output logic                             in_ready,
    // words arrive in order, so their index is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_morph_word_t                  in_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             out_valid,
    input  logic                             out_ready,
    output egb_morph_word_t                  out_word,
    output logic                             ram_req,
    output logic                             ram_write,
    output logic            [    ADDR_W-1:0] ram_addr,
    output logic            [LINE_RAM_W-1:0] ram_wdata,
    input  logic            [LINE_RAM_W-1:0] ram_rdata,
    output logic                             idle
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_LOAD,
    ST_CALC,
    ST_EMIT,
    ST_LAST,
    ST_CUT
  } state_e;

  state_e state_q;
  state_e state_d;

  // window rows, 0 is the row entering in this slot, rows past the center keep their valid bit only
  egb_morph_row_t [2:0] hist_q;
  logic [WINDOW_LINES-1:0] hist_valid_q;
  logic [1:0] drain_q;
  logic size5_q;
  logic [WORD_INDEX_W-1:0] word_q;
  logic [WORD_INDEX_W-1:0] slot_last_q;
  logic [WORD_PIX-1:0] edge_mask_q;

  // word datapath
  logic [WORD_PIX-1:0] in_bits_q;
  logic [HIST_W-1:0] lines_q;
  logic [WORD_PIX-1:0] vert_q;
  logic [WORD_PIX-1:0] vert_prev_q;
  logic [1:0] tail_q;

  // shadow bits, delayed to the center row
  logic [WORD_PIX-1:0] in_shadow_q;
  logic [SHADOW_HIST_W-1:0] shadow_lines_q;
  logic [WORD_PIX-1:0] shadow_q;
  logic [WORD_PIX-1:0] shadow_prev_q;

  logic out_valid_q;
  egb_morph_word_t out_word_q;

  egb_morph_row_t center_row;
  logic center_valid;
  egb_morph_row_t start_row;
  logic window_full;
  logic [WORD_PIX-1:0] window_line[WINDOW_LINES];
  logic [WORD_PIX-1:0] vert_d;
  logic [WORD_PIX+3:0] horiz_ext;
  logic [WORD_PIX-1:0] horiz_bits;
  logic out_free;
  logic out_load;
  egb_morph_word_t out_word_d;
  logic slot_start;
  logic slot_bubble;
  logic slot_end;
  logic word_take;
  logic cut_take;

  // center row
  assign center_row = size5_q ? hist_q[2] : hist_q[1];
  assign center_valid = size5_q ? hist_valid_q[2] : hist_valid_q[1];
  assign window_full = size5_q ? (&hist_valid_q) : (&hist_valid_q[2:0]);
  assign out_free = !out_valid_q || out_ready;

  // slot control
  assign slot_bubble = (drain_q != 2'd0);
  assign slot_start = (state_q == ST_IDLE) && (slot_bubble || (in_valid && !in_word.cut));
  assign start_row = slot_bubble ? center_row : in_word.row;
  assign word_take = (state_q == ST_READ) && hist_valid_q[0] && in_valid && !in_word.cut;
  // a cut waits for an empty output register, so no ready path runs through the passes
  assign cut_take = (state_q == ST_CUT) && !out_valid_q;
  assign in_ready = word_take || cut_take;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (slot_start) begin
          state_d = ST_READ;
        end else if (in_valid && in_word.cut) begin
          state_d = ST_CUT;
        end
      end
      ST_READ: begin
        if (hist_valid_q[0] && in_valid && in_word.cut) begin
          state_d = ST_CUT;
        end else if (!hist_valid_q[0] || in_valid) begin
          state_d = ST_LOAD;
        end
      end
      ST_LOAD: state_d = ST_CALC;
      ST_CALC: state_d = ST_EMIT;
      ST_EMIT: begin
        if (out_load || !center_valid || (word_q == '0)) begin
          state_d = (word_q == slot_last_q) ? ST_LAST : ST_READ;
        end
      end
      ST_LAST: begin
        if (out_load || !center_valid) begin
          state_d = ST_IDLE;
        end
      end
      ST_CUT: begin
        if (!out_valid_q) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  assign slot_end = (state_q == ST_LAST) && (state_d == ST_IDLE);

  // line buffer access, one read and one write per word
  assign ram_req = ((state_q == ST_READ) && (state_d == ST_LOAD)) || (state_q == ST_CALC);
  assign ram_write = (state_q == ST_CALC);
  assign ram_addr = ADDR_W'(word_q);
  assign ram_wdata = {
    shadow_lines_q[SHADOW_HIST_W-WORD_PIX-1:0], in_shadow_q, lines_q[HIST_W-WORD_PIX-1:0], in_bits_q
  };

  // vertical pass over the window, rows outside the frame are background
  assign window_line[0] = in_bits_q;
  for (genvar line = 1; line < WINDOW_LINES; line++) begin : g_window_line
    assign window_line[line] = lines_q[(line-1)*WORD_PIX+:WORD_PIX];
  end

  always_comb begin
    if (DILATE) begin
      vert_d = '0;
      for (int line = 0; line < WINDOW_LINES; line++) begin
        if (hist_valid_q[line] && (size5_q || (line < 3))) begin
          vert_d = vert_d | window_line[line];
        end
      end
    end else begin
      vert_d = window_full ? '1 : '0;
      for (int line = 0; line < WINDOW_LINES; line++) begin
        if (size5_q || (line < 3)) begin
          vert_d = vert_d & window_line[line];
        end
      end
    end
  end

  // horizontal pass, bit j of the extension is column j-2 of the word
  assign horiz_ext = {(state_q == ST_LAST) ? 2'b00 : vert_q[1:0], vert_prev_q, tail_q};

  always_comb begin
    for (int bit_index = 0; bit_index < WORD_PIX; bit_index++) begin
      if (DILATE) begin
        horiz_bits[bit_index] = (|horiz_ext[bit_index+1+:3])
            || (size5_q && (horiz_ext[bit_index] || horiz_ext[bit_index+4]));
      end else begin
        horiz_bits[bit_index] = (&horiz_ext[bit_index+1+:3])
            && (!size5_q || (horiz_ext[bit_index] && horiz_ext[bit_index+4]));
      end
    end
  end

  // output word of the center row
  assign out_load = center_valid && out_free && (((state_q == ST_EMIT) && (word_q != '0))
      || (state_q == ST_LAST));

  always_comb begin
    out_word_d = '0;
    if (state_q == ST_CUT) begin
      out_word_d.cut = 1'b1;
      out_word_d.row.parity = in_word.row.parity;
    end else begin
      out_word_d.row = center_row;
      out_word_d.word = (state_q == ST_LAST) ? word_q : word_q - 1'b1;
      out_word_d.bits = (state_q == ST_LAST) ? (horiz_bits & edge_mask_q) : horiz_bits;
      out_word_d.shadow = (state_q == ST_LAST) ? (shadow_prev_q & edge_mask_q) : shadow_prev_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load || cut_take) begin
      out_valid_q <= 1'b1;
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load || cut_take) begin
      out_word_q <= out_word_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_word  = out_word_q;

  // slot and frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      hist_valid_q <= '0;
      drain_q <= '0;
      size5_q <= 1'b0;
      word_q <= '0;
      slot_last_q <= '0;
    end else begin
      state_q <= state_d;
      if (slot_start) begin
        hist_valid_q[0] <= !slot_bubble;
        if (!slot_bubble) begin
          size5_q <= in_word.row.size5;
        end
        word_q <= '0;
        slot_last_q <= start_row.last_word;
      end
      if ((state_q == ST_EMIT) && (state_d == ST_READ)) begin
        word_q <= word_q + 1'b1;
      end
      if (slot_end) begin
        if (slot_bubble && (drain_q == 2'd1)) begin
          hist_valid_q <= '0;
        end else begin
          hist_valid_q <= {hist_valid_q[WINDOW_LINES-2:0], 1'b0};
        end
        if (hist_valid_q[0] && hist_q[0].last) begin
          drain_q <= size5_q ? 2'd2 : 2'd1;
        end else if (slot_bubble) begin
          drain_q <= drain_q - 1'b1;
        end
      end
      if (cut_take) begin
        hist_valid_q <= '0;
        drain_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      hist_q[0] <= start_row;
      for (int bit_index = 0; bit_index < WORD_PIX; bit_index++) begin
        edge_mask_q[bit_index] <= (WORD_SHIFT'(bit_index) <= start_row.last_bit);
      end
    end
    if (slot_end) begin
      hist_q[2:1] <= hist_q[1:0];
    end
  end

  // word datapath
  always_ff @(posedge clk) begin
    if ((state_q == ST_READ) && (state_d == ST_LOAD)) begin
      in_bits_q   <= hist_valid_q[0] ? in_word.bits : '0;
      in_shadow_q <= hist_valid_q[0] ? in_word.shadow : '0;
    end
    if (state_q == ST_LOAD) begin
      lines_q <= ram_rdata[HIST_W-1:0];
      shadow_lines_q <= ram_rdata[HIST_W+:SHADOW_HIST_W];
    end
    if (state_q == ST_CALC) begin
      vert_q   <= vert_d;
      shadow_q <= size5_q ? shadow_lines_q[WORD_PIX+:WORD_PIX] : shadow_lines_q[WORD_PIX-1:0];
    end
    if ((state_q == ST_EMIT) && (state_d != ST_EMIT)) begin
      vert_prev_q <= vert_q;
      shadow_prev_q <= shadow_q;
      tail_q <= (word_q == '0) ? 2'b00 : vert_prev_q[WORD_PIX-1-:2];
    end
  end

  assign idle = (state_q == ST_IDLE) && (hist_valid_q == '0) && (drain_q == 2'd0) && !out_valid_q;

endmodule
