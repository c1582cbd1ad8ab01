// Two-port RAM wrapper, one write and one registered read port.
module fl_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

`ifdef FL_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO TILING
    localparam int MACRO_W = 64;
    localparam int MACRO_D = (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_AW = $clog2(MACRO_D);
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0]                   wdata_wide;
    logic [       ROW_W-1:0]                   wr_row;
    logic [       ROW_W-1:0]                   rd_row;
    logic [       ROW_W-1:0]                   rd_row_r;

    logic [    MACRO_AW-1:0]                   rd_addr_low;
    logic [    MACRO_AW-1:0]                   wr_addr_low;

    // Arrays shallower than the macro use its low addresses only.
    assign rd_addr_low = MACRO_AW'(i_rd_addr);
    assign wr_addr_low = MACRO_AW'(i_wr_addr);
    assign wdata_wide  = (COLS * MACRO_W)'(i_wr_data);
    if (ROWS > 1) begin : g_row_sel
      assign wr_row = i_wr_addr[AW-1:MACRO_AW];
      assign rd_row = i_rd_addr[AW-1:MACRO_AW];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign o_rd_data = row_rdata[rd_row_r][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_D == 64) begin : g_64x64
          fakeregfile_64x64 u_ram (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
              .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
              .raddr_in (rd_addr_low),
              .waddr_in (wr_addr_low),
              .wdata_in (wdata_wide[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_ram (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
              .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
              .raddr_in (rd_addr_low),
              .waddr_in (wr_addr_low),
              .wdata_in (wdata_wide[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  end else begin : g_array
    // ARRAY
    // A read of the address being written returns the old contents; callers bypass.
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end
  end

endmodule
