module egb_ram_1p #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned ADDR_SPAN = 2 ** ADDR_W;

`ifdef EGB_RAM_MACROS
  localparam bit WIDE = (WIDTH > 64);
  localparam int unsigned MACRO_W = WIDE ? 256 : ((DEPTH >= 2048) ? 39 : 64);
  localparam int unsigned MACRO_D = WIDE ? ((DEPTH >= 256) ? 256 : 64) : ((DEPTH >= 2048) ? 2048 : 128);
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SPAN = (ROWS > 1) ? 2 ** ROW_W : 1;
`endif

  if (BITS <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] read_rows[ADDR_SPAN];

    // addresses past the last entry read the last entry
    for (genvar entry = 0; entry < ADDR_SPAN; entry++) begin : g_read
      assign read_rows[entry] = mem_q[(entry<DEPTH)?entry : DEPTH-1];
    end

    always_ff @(posedge clk) begin
      if (req) begin
        if (write) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata <= read_rows[addr];
        end
      end
    end
  end else begin : g_array
`ifdef EGB_RAM_MACROS
    logic [ROW_SPAN-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [ROW_W-1:0] row_sel;
    logic [COLS*MACRO_W-1:0] wdata_wide;

    assign wdata_wide = (COLS * MACRO_W)'(wdata);

    // row select, rows past the last macro row read zero
    if (ROWS > 1) begin : g_row_sel
      logic [ROW_W-1:0] row_sel_q;

      assign row_sel = addr[ADDR_W-1:MACRO_A];

      always_ff @(posedge clk) begin
        if (req && !write) begin
          row_sel_q <= row_sel;
        end
      end

      for (genvar row = ROWS; row < ROW_SPAN; row++) begin : g_no_row
        assign row_rdata[row] = '0;
      end

      assign rdata = row_rdata[row_sel_q][WIDTH-1:0];
    end else begin : g_one_row
      assign row_sel = '0;
      assign rdata   = row_rdata[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = req && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_W == 256 && MACRO_D == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (write),
              .addr_in(addr[MACRO_A-1:0]),
              .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (write),
              .addr_in(addr[MACRO_A-1:0]),
              .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (write),
              .addr_in(addr[MACRO_A-1:0]),
              .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (write),
              .addr_in(addr[MACRO_A-1:0]),
              .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end
      end
    end

`else
    // sized to the whole address range, so that every read stays in the array
    logic [WIDTH-1:0] mem_q[ADDR_SPAN];

    always_ff @(posedge clk) begin
      if (req) begin
        if (write) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata <= mem_q[addr];
        end
      end
    end
`endif
  end

endmodule
