// Tracked-item proof of fl_fifo, bound into every instance.
module fl_fifo_props #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 8,
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int CW = $clog2(DEPTH + 1)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [WIDTH-1:0] i_data,
  input logic [WIDTH-1:0] o_data,
  input logic             o_full,
  input logic             o_empty,
  input logic [WIDTH-1:0] mem_r[DEPTH],
  input logic [AW-1:0]    wr_ptr_r,
  input logic [AW-1:0]    rd_ptr_r,
  input logic [CW-1:0]    count_r,
  input logic             push,
  input logic             pop
);

  function automatic logic [AW-1:0] slot_after(logic [AW-1:0] base, logic [CW-1:0] offset);
    logic [CW:0] sum;
    sum = (CW + 1)'(base) + (CW + 1)'(offset);
    if (sum >= (CW + 1)'(DEPTH)) begin
      sum = sum - (CW + 1)'(DEPTH);
    end
    return AW'(sum);
  endfunction

  // TRACKED ITEM
  // Any push may be picked. The item is then followed by the number of items
  // ahead of it and by its slot, and must be the head when that number is zero.
`ifdef FORMAL
  (* anyseq *) wire pick;
`else
  logic pick;
  always_ff @(negedge i_clk) pick <= ($urandom_range(0, 3) == 0);
`endif

  logic             armed_r;
  logic [CW-1:0]    ahead_r;
  logic [AW-1:0]    slot_r;
  logic [WIDTH-1:0] value_r;
  logic             leave;

  assign leave = armed_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      ahead_r <= '0;
    end else if (armed_r) begin
      armed_r <= !leave;
      ahead_r <= ahead_r - CW'(pop && !leave);
    end else if (push && pick) begin
      armed_r <= 1'b1;
      ahead_r <= count_r - CW'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!armed_r && push && pick) begin
      slot_r  <= wr_ptr_r;
      value_r <= i_data;
    end
  end

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  f_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !leave || o_data == value_r);
  f_inside : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !armed_r || (ahead_r < count_r && mem_r[slot_r] == value_r
                 && slot_r == slot_after(rd_ptr_r, ahead_r)));
  f_count_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CW'(DEPTH) && o_full == (count_r == CW'(DEPTH)) && o_empty == (count_r == '0));
  f_pointer_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ptr_r == slot_after(rd_ptr_r, count_r));
  c_deepest : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    armed_r && ahead_r == CW'(DEPTH - 1) && count_r == CW'(DEPTH));
  c_leave : cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && push);

  // CONCURRENT FORM FOR SIMULATION
`else
  a_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave |-> o_data == value_r)
  else $error("fl_fifo: tracked item left out of order or changed");
  a_inside : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    armed_r |-> ahead_r < count_r && mem_r[slot_r] == value_r
                && slot_r == slot_after(rd_ptr_r, ahead_r))
  else $error("fl_fifo: tracked item lost");
  a_count_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CW'(DEPTH) && o_full == (count_r == CW'(DEPTH)) && o_empty == (count_r == '0))
  else $error("fl_fifo: count out of bounds");
  a_pointer_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ptr_r == slot_after(rd_ptr_r, count_r))
  else $error("fl_fifo: pointers and count disagree");
`endif

endmodule

bind fl_fifo fl_fifo_props #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_fifo_props (.*);
