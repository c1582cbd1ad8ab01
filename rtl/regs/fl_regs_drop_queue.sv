// Show-ahead queue of per-link updates that takes one push from every source in a cycle.
module fl_regs_drop_queue
  import fl_pkg::*;
#(
    parameter  int NUM_INPUTS = 8,
    parameter  int ROWS       = 8,
    localparam int DEPTH      = NUM_INPUTS * ROWS,
    localparam int CW         = $clog2(DEPTH + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [NUM_INPUTS-1:0]               i_push,
    input  logic [NUM_INPUTS-1:0][VL_IDX_W-1:0] i_data,
    input  logic                                i_pop,
    output logic [  VL_IDX_W-1:0]               o_head,
    output logic                                o_empty,
    output logic [        CW-1:0]               o_count
);

  localparam int COL_W = (NUM_INPUTS > 1) ? $clog2(NUM_INPUTS) : 1;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int RANK_W = $clog2(NUM_INPUTS + 1);

  typedef logic [COL_W-1:0] col_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [RANK_W-1:0] rank_t;

  // Entries run along a row, one column per input, so the pushes of one cycle
  // never meet in a column.
  logic [VL_IDX_W-1:0] mem_r    [ROWS][NUM_INPUTS];
  col_t                wr_col_r;
  row_t                wr_row_r;
  col_t                rd_col_r;
  row_t                rd_row_r;
  logic [      CW-1:0] count_r;

  function automatic row_t next_row(input row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  // RANKS
  rank_t [NUM_INPUTS-1:0] rank;
  rank_t                  push_count;

  always_comb begin
    push_count = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rank[i]    = push_count;
      push_count = push_count + rank_t'(i_push[i]);
    end
  end

  // COLUMN WRITES
  logic [NUM_INPUTS-1:0]               col_write;
  logic [NUM_INPUTS-1:0][VL_IDX_W-1:0] col_data;
  row_t [NUM_INPUTS-1:0]               col_row;

  // Pushes are rare, so the column steering is skipped in a cycle without one.
  always_comb begin
    logic [COL_W:0] offset;

    offset    = '0;
    col_write = '0;
    col_data  = '0;
    col_row   = '0;
    if (i_push != '0) begin
      for (int c = 0; c < NUM_INPUTS; c++) begin
        offset = (COL_W + 1)'(c) + (COL_W + 1)'(NUM_INPUTS) - (COL_W + 1)'(wr_col_r);
        if (offset >= (COL_W + 1)'(NUM_INPUTS)) begin
          offset = offset - (COL_W + 1)'(NUM_INPUTS);
        end
        col_write[c] = rank_t'(offset) < push_count;
        col_row[c]   = (col_t'(c) < wr_col_r) ? next_row(wr_row_r) : wr_row_r;
        for (int i = 0; i < NUM_INPUTS; i++) begin
          if (i_push[i] && rank[i] == rank_t'(offset)) begin
            col_data[c] = col_data[c] | i_data[i];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push != '0) begin
      for (int c = 0; c < NUM_INPUTS; c++) begin
        if (col_write[c]) begin
          mem_r[col_row[c]][c] <= col_data[c];
        end
      end
    end
  end

  // POINTERS
  logic [COL_W:0] wr_col_sum;

  assign wr_col_sum = (COL_W + 1)'(wr_col_r) + (COL_W + 1)'(push_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_col_r <= '0;
      wr_row_r <= '0;
      rd_col_r <= '0;
      rd_row_r <= '0;
      count_r  <= '0;
    end else begin
      if (wr_col_sum >= (COL_W + 1)'(NUM_INPUTS)) begin
        wr_col_r <= col_t'(wr_col_sum - (COL_W + 1)'(NUM_INPUTS));
        wr_row_r <= next_row(wr_row_r);
      end else begin
        wr_col_r <= col_t'(wr_col_sum);
      end
      if (i_pop) begin
        if (rd_col_r == col_t'(NUM_INPUTS - 1)) begin
          rd_col_r <= '0;
          rd_row_r <= next_row(rd_row_r);
        end else begin
          rd_col_r <= rd_col_r + 1'b1;
        end
      end
      count_r <= count_r + CW'(push_count) - CW'(i_pop);
    end
  end

  assign o_head  = mem_r[rd_row_r][rd_col_r];
  assign o_empty = count_r == '0;
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (CW + 1)'(count_r) + (CW + 1)'(push_count) <= (CW + 1)'(DEPTH))
  else
    $error(
        "fl_regs_drop_queue: %0d updates pushed with %0d queued, depth %0d",
        push_count,
        count_r,
        DEPTH
    );

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("fl_regs_drop_queue: pop while empty");
`endif

endmodule
