// Table request handshake proof of fl_regs, bound into the register block.
module fl_regs_tbl_props
  import fl_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input logic        o_fwd_tbl_valid,
  input fl_tbl_req_t o_fwd_tbl,
  input logic        i_fwd_tbl_done,
  input logic        o_egr_tbl_valid,
  input fl_tbl_req_t o_egr_tbl,
  input logic        i_egr_tbl_done,
  input logic [1:0]  win_state,
  input logic [1:0]  win_target
);

  localparam logic [1:0] WIN_OWNER = 2'd2;
  localparam logic [1:0] TGT_FWD = 2'd0;
  localparam logic [1:0] TGT_EGR = 2'd1;

  // PREVIOUS CYCLE
  logic        fwd_wait_r;
  logic        egr_wait_r;
  logic        fwd_end_r;
  logic        egr_end_r;
  fl_tbl_req_t fwd_tbl_r;
  fl_tbl_req_t egr_tbl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_wait_r <= 1'b0;
      egr_wait_r <= 1'b0;
      fwd_end_r  <= 1'b0;
      egr_end_r  <= 1'b0;
    end else begin
      fwd_wait_r <= o_fwd_tbl_valid && !i_fwd_tbl_done;
      egr_wait_r <= o_egr_tbl_valid && !i_egr_tbl_done;
      fwd_end_r  <= o_fwd_tbl_valid && i_fwd_tbl_done;
      egr_end_r  <= o_egr_tbl_valid && i_egr_tbl_done;
    end
    fwd_tbl_r <= o_fwd_tbl;
    egr_tbl_r <= o_egr_tbl;
  end

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  f_fwd_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !fwd_wait_r || (o_fwd_tbl_valid && o_fwd_tbl == fwd_tbl_r));
  f_egr_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !egr_wait_r || (o_egr_tbl_valid && o_egr_tbl == egr_tbl_r));
  f_fwd_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !fwd_end_r || !o_fwd_tbl_valid);
  f_egr_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !egr_end_r || !o_egr_tbl_valid);
  f_one_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fwd_tbl_valid && o_egr_tbl_valid));
  f_fwd_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_fwd_tbl_valid || (win_state == WIN_OWNER && win_target == TGT_FWD));
  f_egr_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_egr_tbl_valid || (win_state == WIN_OWNER && win_target == TGT_EGR));
  c_fwd_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_wait_r && o_fwd_tbl_valid && i_fwd_tbl_done);
  c_egr_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    egr_wait_r && o_egr_tbl_valid && i_egr_tbl_done);

  // CONCURRENT FORM FOR SIMULATION
  // a_fwd_hold, a_egr_hold, a_fwd_gap, a_egr_gap and a_one_owner of the unit are
  // the twins of the first five.
`else
  a_fwd_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fwd_tbl_valid |-> win_state == WIN_OWNER && win_target == TGT_FWD)
  else $error("fl_regs: forwarding table request outside the owner state");
  a_egr_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_egr_tbl_valid |-> win_state == WIN_OWNER && win_target == TGT_EGR)
  else $error("fl_regs: egress table request outside the owner state");
`endif

endmodule

bind fl_regs fl_regs_tbl_props u_regs_tbl_props (
  .win_state (win_state_r),
  .win_target(win_target_r),
  .*
);
