// Round-robin arbiter; the pointer moves past the winner when the grant is taken.
module fl_rr_arb #(
    parameter  int N  = 8,
    localparam int IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic [ N-1:0] i_req,
    input  logic          i_take,
    output logic [ N-1:0] o_grant,
    output logic [IW-1:0] o_grant_idx,
    output logic          o_valid
);

  logic [IW-1:0] ptr_r;

  // SELECT
  // First requester at or after the pointer, found by a fixed scan of N positions.
  always_comb begin
    o_grant     = '0;
    o_grant_idx = '0;
    o_valid     = 1'b0;
    for (int k = 0; k < N; k++) begin
      logic [IW:0] idx;
      idx = {1'b0, ptr_r} + (IW + 1)'(k);
      if (idx >= (IW + 1)'(N)) begin
        idx = idx - (IW + 1)'(N);
      end
      if (!o_valid && i_req[idx[IW-1:0]]) begin
        o_valid = 1'b1;
        o_grant_idx = idx[IW-1:0];
        o_grant[idx[IW-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (i_take && o_valid) begin
      ptr_r <= (o_grant_idx == IW'(N - 1)) ? '0 : o_grant_idx + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic several;
  logic unrequested;

  assign several     = !$onehot0(o_grant);
  assign unrequested = (o_grant & ~i_req) != '0;

  a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !several && !unrequested)
  else $error("fl_rr_arb: %s", $sampled(several) ? "grant not one-hot" : "grant without request");
`endif

endmodule
