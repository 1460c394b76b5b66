module egb_stats_fork
  import egb_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 64
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        eng_out_valid,
    // the chain takes the position and the decision, the output stage the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_result_t eng_out_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        out_fork_credit,
    output logic        fork_eng_credit,
    output logic        fork_morph_valid,
    input  logic        morph_fork_ready,
    output egb_class_t  fork_morph_class
);

  localparam int unsigned PENDING_W = $clog2(OUT_CREDITS + 1);

  egb_class_t entry_push;
  // only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic entry_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_pop;
  logic chain_credit_q;
  logic [PENDING_W-1:0] out_pending_q;
  logic [PENDING_W-1:0] chain_pending_q;
  logic credit;

  // chain entry queue
  assign entry_push = '{
          cut: eng_out_result.cut,
          sof: eng_out_result.sof,
          eol: eng_out_result.eol,
          eof: eng_out_result.eof,
          pad: eng_out_result.pad,
          parity: eng_out_result.parity,
          x: eng_out_result.x,
          line: eng_out_result.line,
          fg: eng_out_result.fg && !eng_out_result.pad,
          shadow: 1'b0
      };

  egb_fifo #(
      .WIDTH($bits(egb_class_t)),
      .DEPTH(OUT_CREDITS)
  ) u_entry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(eng_out_valid),
      .push_ready(entry_push_ready),
      .push_data (entry_push),
      .pop_valid (fork_morph_valid),
      .pop_ready (morph_fork_ready),
      .pop_data  (fork_morph_class),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign entry_pop = fork_morph_valid && morph_fork_ready;

  // an engine credit once both the output stage and the chain freed the entry
  assign credit = ((out_pending_q != '0) || out_fork_credit) &&
      ((chain_pending_q != '0) || chain_credit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_credit_q  <= 1'b0;
      out_pending_q   <= '0;
      chain_pending_q <= '0;
      fork_eng_credit <= 1'b0;
    end else begin
      chain_credit_q <= entry_pop;
      if (out_fork_credit != credit) begin
        out_pending_q <= out_fork_credit ? out_pending_q + 1'b1 : out_pending_q - 1'b1;
      end
      if (chain_credit_q != credit) begin
        chain_pending_q <= chain_credit_q ? chain_pending_q + 1'b1 : chain_pending_q - 1'b1;
      end
      fork_eng_credit <= credit;
    end
  end

endmodule
