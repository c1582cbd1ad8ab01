// Grant and progress proof of fl_rr_arb, bound into every instance.
module fl_rr_arb_props #(
  parameter int N = 8,
  localparam int IW = (N > 1) ? $clog2(N) : 1,
  localparam int WW = $clog2(N + 1)
) (
  input logic          i_clk,
  input logic          i_rst_n,
  input logic [N-1:0]  i_req,
  input logic          i_take,
  input logic [N-1:0]  o_grant,
  input logic [IW-1:0] o_grant_idx,
  input logic          o_valid,
  input logic [IW-1:0] ptr_r
);

  // WAITING TIME
  // wait_r[r] counts the grants taken by others while r keeps its request. A
  // waiting requester has seen fewer than N-1 of them, so it is granted within N
  // cycles when every grant is taken.
  logic [N-1:0][WW-1:0] wait_r;
  logic [N-1:0][IW-1:0] distance;

  always_comb begin
    for (int r = 0; r < N; r++) begin
      distance[r] = (IW'(r) >= ptr_r) ? IW'(r) - ptr_r
                                      : IW'((IW + 1)'(N) - (IW + 1)'(ptr_r) + (IW + 1)'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N; r++) begin
      if (!i_rst_n || !i_req[r] || o_grant[r]) begin
        wait_r[r] <= '0;
      end else if (i_take && o_valid) begin
        wait_r[r] <= wait_r[r] + 1'b1;
      end
    end
  end

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  f_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & (o_grant - 1'b1)) == '0 && o_valid == (o_grant != '0)
    && (!o_valid || o_grant[o_grant_idx]));
  f_grant_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0 && o_valid == (i_req != '0));
  f_pointer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (IW + 1)'(ptr_r) < (IW + 1)'(N));
  c_longest_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant[N-1] && wait_r[N-1] == WW'(N - 1));

  for (genvar r = 0; r < N; r++) begin : g_wait
    f_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_req[r] && !o_grant[r]) || wait_r[r] < WW'(N - 1));
    f_distance : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_req[r] || WW'(distance[r]) + wait_r[r] <= WW'(N - 1));
  end

  // CONCURRENT FORM FOR SIMULATION
`else
  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & (o_grant - 1'b1)) == '0 && o_valid == (o_grant != '0)
    && (!o_valid || o_grant[o_grant_idx]))
  else $error("fl_rr_arb: grant not one-hot or index wrong");
  a_grant_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0 && o_valid == (i_req != '0))
  else $error("fl_rr_arb: grant without request or request without grant");
  a_pointer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (IW + 1)'(ptr_r) < (IW + 1)'(N))
  else $error("fl_rr_arb: pointer out of range");

  for (genvar r = 0; r < N; r++) begin : g_wait
    a_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[r] && !o_grant[r] |-> wait_r[r] < WW'(N - 1))
    else $error("fl_rr_arb: requester %0d passed over %0d times", r, N);
    a_distance : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[r] |-> WW'(distance[r]) + wait_r[r] <= WW'(N - 1))
    else $error("fl_rr_arb: requester %0d behind the pointer", r);
  end
`endif

endmodule

bind fl_rr_arb fl_rr_arb_props #(.N(N)) u_rr_arb_props (.*);
