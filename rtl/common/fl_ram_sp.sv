// One-port RAM wrapper with a registered read port.
module fl_ram_sp #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 32,
  localparam int AW = $clog2(DEPTH)
) (
  input  logic             i_clk,
  input  logic             i_en,
  input  logic             i_we,
  input  logic [AW-1:0]    i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

`ifdef FL_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO SELECTION
    localparam int MACRO_W = (WIDTH > 128) ? 256 : (WIDTH > 64) ? 128 : (WIDTH > 39) ? 64 :
        (WIDTH > 32 || DEPTH >= 2048) ? 39 : 32;
    localparam int MACRO_D = (MACRO_W == 39) ? 2048 : 256;
    localparam int MACRO_AW = $clog2(MACRO_D);
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0]           wdata_wide;
    logic [ROW_W-1:0]                  row_sel;
    logic [ROW_W-1:0]                  row_sel_r;

    assign wdata_wide = (COLS * MACRO_W)'(i_wdata);
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[AW-1:MACRO_AW];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    assign o_rdata = row_rdata[row_sel_r][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = i_en && (row_sel == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_W-1:0] macro_rdata;
        assign row_rdata[row][col*MACRO_W+:MACRO_W] = macro_rdata;
        if (MACRO_W == 256) begin : g_256x256
          fakeram7_256x256 u_ram (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_AW-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (macro_rdata)
          );
        end else if (MACRO_W == 128) begin : g_256x128
          fakeram_256x128 u_ram (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_AW-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (macro_rdata)
          );
        end else if (MACRO_W == 64) begin : g_256x64
          fakeram_256x64 u_ram (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_AW-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (macro_rdata)
          );
        end else if (MACRO_W == 39) begin : g_2048x39
          fakeram7_2048x39 u_ram (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_AW-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (macro_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_ram (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_AW-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (macro_rdata)
          );
        end
      end
    end
  end else begin : g_array
    // ARRAY
    // Contents are not reset; every owner clears its RAM by a sweep after reset.
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end
  end

endmodule
