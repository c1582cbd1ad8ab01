// Acceptance window: best PCF, asynchronous membership and the correction-point evaluation.
module fl_prot_window
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared configuration bundle, only the master mask is read here
    input  fl_cfg_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_clear,       // integrating or leaving sync: forget the cycle
    input  logic           i_synced,
    input  logic           i_win_open,    // the current cycle's window has not been evaluated
    input  fl_ctime_t      i_ts,
    input  logic           i_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the event also carries the fields the state machine reads
    input  fl_prot_event_t i_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           o_eval_valid,
    output fl_prot_eval_t  o_eval
);

  // CLASSIFICATION
  // Events come in time order, so a later point of equal count never replaces
  // the best: ties go to the earliest.
  logic point;
  logic sync_point;
  logic marker;
  logic evaluate;

  assign point = i_ev_valid && i_synced && !i_ev.item.marker && (i_ev.item.pcf_type == PCF_TYPE_IN);
  assign sync_point = point && i_ev.in_window && i_win_open;
  assign marker = i_ev_valid && i_synced && i_ev.item.marker;
  assign evaluate = marker && !i_ev.item.skip && !i_clear;

  // ACCUMULATORS
  logic                      best_valid_r;
  logic     [MEMB_CNT_W-1:0] best_count_r;
  logic     [          31:0] best_memb_r;
  fl_toff_t                  best_ctime_r;
  logic     [          63:0] best_tp_r;
  logic     [   CYCLE_W-1:0] best_cycle_r;
  logic     [          63:0] best_cluster_r;
  logic     [          31:0] async_memb_r;
  logic                      far_valid_r;  // asynchronous point with the most bits
  logic     [MEMB_CNT_W-1:0] far_count_r;
  logic                      far_enough_r;
  logic     [   CYCLE_W-1:0] far_cycle_r;
  logic     [          63:0] far_cluster_r;
  logic     [   CTIME_W-1:0] far_base_r;
  logic                      take_best;
  logic                      take_far;

  assign take_best = sync_point && (!best_valid_r || (i_ev.count > best_count_r));
  assign take_far  = point && !sync_point && (!far_valid_r || (i_ev.count > far_count_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || marker) begin
      best_valid_r <= 1'b0;
      best_count_r <= '0;
      best_memb_r  <= '0;
      async_memb_r <= '0;
      far_valid_r  <= 1'b0;
      far_count_r  <= '0;
    end else begin
      if (take_best) begin
        best_valid_r <= 1'b1;
        best_count_r <= i_ev.count;
        best_memb_r  <= i_ev.item.membership;
      end
      if (point && !sync_point) begin
        async_memb_r <= async_memb_r | i_ev.item.membership;
      end
      if (take_far) begin
        far_valid_r <= 1'b1;
        far_count_r <= i_ev.count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_best) begin
      best_ctime_r   <= i_ev.ctime_at;
      best_tp_r      <= i_ev.tp[63:0];
      best_cycle_r   <= i_ev.item.cycle;
      best_cluster_r <= i_ev.item.cluster_time;
    end
    if (take_far) begin
      far_enough_r  <= i_ev.enough;
      far_cycle_r   <= i_ev.item.cycle;
      far_cluster_r <= i_ev.item.cluster_time;
      far_base_r    <= i_ev.load_base;
    end
  end

  // EVALUATION PIPELINE
  logic          [      2:0]      eval_valid_r;
  fl_prot_eval_t                  eval_r         [3];
  logic          [     31:0]      other_r;
  logic          [      3:0][3:0] part_count_r;
  logic          [KEY_W-1:0]      step;
  fl_toff_t                       best_ctime_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      eval_valid_r <= '0;
    end else begin
      eval_valid_r <= {eval_valid_r[1:0], evaluate};
    end
  end

  always_ff @(posedge i_clk) begin
    eval_r[0].best_valid         <= best_valid_r;
    eval_r[0].sync_count         <= best_count_r;
    eval_r[0].async_count        <= '0;
    eval_r[0].step               <= '0;
    eval_r[0].best_cycle         <= best_cycle_r;
    eval_r[0].best_membership    <= best_memb_r;
    eval_r[0].best_cluster_time  <= best_cluster_r;
    eval_r[0].best_tp            <= best_tp_r;
    eval_r[0].async_valid        <= far_valid_r;
    eval_r[0].async_enough       <= far_enough_r;
    eval_r[0].async_cycle        <= far_cycle_r;
    eval_r[0].async_cluster_time <= far_cluster_r;
    eval_r[0].async_load_base    <= far_base_r;
    other_r                      <= async_memb_r & i_cfg.master_mask & ~best_memb_r;
    best_ctime_d_r               <= best_ctime_r;
    for (int b = 0; b < 4; b++) begin
      part_count_r[b] <= 4'($countones(other_r[8*b+:8]));
    end
    eval_r[1] <= eval_r[0];
    eval_r[2] <= eval_r[1];
    eval_r[2].async_count <= MEMB_CNT_W'(part_count_r[0]) + MEMB_CNT_W'(part_count_r[1])
        + MEMB_CNT_W'(part_count_r[2]) + MEMB_CNT_W'(part_count_r[3]);
  end

  // The step is TS minus the cycle time of the best point.
  fl_prot_sum3 #(
      .W   (KEY_W),
      .SEGS(2)
  ) u_step (
      .i_clk(i_clk),
      .i_a  (i_ts),
      .i_b  ('0),
      .i_c  (best_ctime_d_r),
      .o_sum(step)
  );

  always_comb begin
    o_eval      = eval_r[2];
    o_eval.step = fl_toff_t'(step);
  end

  assign o_eval_valid = eval_valid_r[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_best_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    best_valid_r |-> best_count_r == MEMB_CNT_W'($countones(
      best_memb_r & i_cfg.master_mask
  )))
  else $error("fl_prot_window: best count differs from its membership");
`endif

endmodule
