module fl_cov_ingress
  import fl_pkg::*;
#(
    parameter type DROP_EV_T = logic
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_stage_full,
    input logic     i_vl_full,
    input logic     i_word_full,
    input logic     i_write_full,
    input logic     i_frame_full,
    input logic     i_store_full,
    input DROP_EV_T i_drop
);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // QUEUES
  c_full_ingress_stage: cover property (i_stage_full);
  c_full_ingress_vl: cover property (i_vl_full);
  c_full_ingress_words: cover property (i_word_full);
  c_full_ingress_write: cover property (i_write_full);
  c_full_ingress_frames: cover property (i_frame_full);
  c_full_ingress_store: cover property (i_store_full);

  // CORNER CASES
  c_tc_beyond_dmax: cover property (i_drop.valid && (i_drop.reason == DROP_PCF_TC));

endmodule

// The staging RAM counts as full only out of reset and after table initialization,
// because o_rx_tready is also low then.
bind fl_ingress fl_cov_ingress #(
    .DROP_EV_T(type(o_drop))
) u_cov_ingress (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_stage_full(u_stage.i_init_done && !u_stage.o_rx_tready),
    .i_vl_full   (u_parse.vl_full),
    .i_word_full (word_full),
    .i_write_full(u_write.queue_full),
    .i_frame_full(frame_full),
    .i_store_full(store_full),
    .i_drop      (o_drop)
);
