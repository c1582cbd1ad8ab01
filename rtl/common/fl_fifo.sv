// Show-ahead FIFO in flops.
module fl_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_full,
    output logic             o_empty,
    output logic [   CW-1:0] o_count
);

  logic [WIDTH-1:0] mem_r    [DEPTH];
  logic [   AW-1:0] wr_ptr_r;
  logic [   AW-1:0] rd_ptr_r;
  logic [   CW-1:0] count_r;
  logic             push;
  logic             pop;

  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;

  assign o_full = (count_r == CW'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_data = mem_r[rd_ptr_r];

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == AW'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == AW'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CW'(push) - CW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic overflow;
  logic underflow;

  assign overflow  = i_push && o_full;
  assign underflow = i_pop && o_empty;

  // Both checks share one assertion to keep the simulation cost of this widely used FIFO down.
  a_no_overflow_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow && !underflow)
  else $error("fl_fifo: %s", $sampled(overflow) ? "push while full" : "pop while empty");
`endif

endmodule
