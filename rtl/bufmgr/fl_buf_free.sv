// Free-cell FIFO of the buffer manager, filled with every cell after reset.
module fl_buf_free
  import fl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RETURNED CELLS
    input logic     i_push,
    input fl_cell_t i_push_cell,

    // ALLOCATION
    input  logic     i_pop,
    output logic     o_head_valid,
    output fl_cell_t o_head,

    // STATUS
    output logic [CNT_CELLS_W-1:0] o_count,
    output logic                   o_filled
);

  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  // FILL AFTER RESET
  fl_cell_t fill_idx_r;
  logic     filled_r;
  logic     push;
  fl_cell_t push_cell;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_idx_r <= '0;
      filled_r   <= 1'b0;
    end else if (!filled_r) begin
      fill_idx_r <= fill_idx_r + 1'b1;
      filled_r   <= (fill_idx_r == CELL_W'(NUM_CELLS - 1));
    end
  end

  assign push      = !filled_r || i_push;
  assign push_cell = filled_r ? i_push_cell : fill_idx_r;
  assign o_filled  = filled_r;

  // BODY IN RAM
  // A push goes straight to the prefetch FIFO while the RAM holds nothing, so a
  // cell is never stuck in the RAM while the prefetch FIFO is empty.
  fl_cell_t                      wr_ptr_r;
  fl_cell_t                      rd_ptr_r;
  logic     [   CNT_CELLS_W-1:0] body_count_r;
  logic                          inflight_r;
  logic                          bypass;
  logic                          body_push;
  logic                          body_read;
  fl_cell_t                      ram_rdata;
  logic                          prefetch_full;
  logic                          prefetch_empty;
  logic     [PREFETCH_CNT_W-1:0] prefetch_count;

  assign bypass = push && (body_count_r == '0) && !inflight_r && !prefetch_full;
  assign body_push = push && !bypass;
  assign body_read = (body_count_r != '0)
                   && ((PREFETCH_CNT_W + 1)'(prefetch_count) + (PREFETCH_CNT_W + 1)'(inflight_r)
                       < (PREFETCH_CNT_W + 1)'(PREFETCH_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      body_count_r <= '0;
      inflight_r   <= 1'b0;
    end else begin
      if (body_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (body_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      body_count_r <= body_count_r + CNT_CELLS_W'(body_push) - CNT_CELLS_W'(body_read);
      inflight_r   <= body_read;
    end
  end

  fl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_body (
      .i_clk    (i_clk),
      .i_wr_en  (body_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(push_cell),
      .i_rd_en  (body_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rdata)
  );

  // PREFETCH
  fl_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(CELL_W)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (inflight_r || bypass),
      .i_data (inflight_r ? ram_rdata : push_cell),
      .i_pop  (i_pop),
      .o_data (o_head),
      .o_full (prefetch_full),
      .o_empty(prefetch_empty),
      .o_count(prefetch_count)
  );

  assign o_head_valid = !prefetch_empty;

  // COUNT
  logic [CNT_CELLS_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_CELLS_W'(push) - CNT_CELLS_W'(i_pop && o_head_valid);
    end
  end

  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !filled_r |-> !i_push)
  else $error("fl_buf_free: cell returned during the fill");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> count_r < CNT_CELLS_W'(NUM_CELLS))
  else $error("fl_buf_free: more than every cell pushed");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("fl_buf_free: pop while empty");

  // The head can lag the count by one RAM read after a push and pop in one cycle.
  a_head_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r != '0) |-> (o_head_valid || inflight_r))
  else $error("fl_buf_free: free cells not at the head");

  a_head_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> (count_r != '0))
  else $error("fl_buf_free: head without a free cell");

  a_count_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == body_count_r + CNT_CELLS_W'(inflight_r) + CNT_CELLS_W'(prefetch_count))
  else $error("fl_buf_free: count out of step with its parts");
`endif

endmodule
