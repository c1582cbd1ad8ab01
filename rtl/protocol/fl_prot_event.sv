// Event pipeline: places a released point on both time bases and classifies it.
module fl_prot_event
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_flush,
    /* verilator lint_off UNUSEDSIGNAL */  // shared configuration bundle, only the thresholds are read here
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // RELEASED ENTRY
    input logic                      i_src_valid,
    input logic          [KEY_W-1:0] i_src_key,
    input fl_prot_item_t             i_src_item,

    // TIME
    input fl_time_t                i_free_time,
    input fl_ctime_t               i_ctime,
    input logic      [CYCLE_W-1:0] i_cycle,
    input logic      [       63:0] i_cluster_time,

    // SCHEDULED POINTS
    input fl_ctime_t             i_ts,
    input fl_toff_t              i_win_lo,
    input fl_toff_t              i_cp,
    input logic      [KEY_W-1:0] i_pi,
    input logic      [     63:0] i_ca_offset,
    input logic      [KEY_W-1:0] i_ca_expect,  // expected compressed CA, free-running

    output logic           o_ev_valid,
    output fl_prot_event_t o_ev
);

  localparam int HI_W = TIME_W - KEY_W;
  localparam int DEPTH = 5;

  // STAGE 1: TIME SNAPSHOT
  // The cycle time and the free-running time are read in the same cycle, so
  // ctime - (now - tp) is the cycle time at tp.
  logic          [  DEPTH-1:0] valid_r;
  fl_prot_item_t               item_r    [DEPTH];
  logic          [  KEY_W-1:0] key_r     [    3];
  logic          [   HI_W-1:0] now_hi_r  [    2];
  logic          [  KEY_W-1:0] now_lo_r;
  fl_ctime_t                   ctime_r;
  logic          [CYCLE_W-1:0] cycle_r;
  logic          [       63:0] cluster_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_src_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r[0]   <= i_src_item;
    key_r[0]    <= i_src_key;
    now_hi_r[0] <= i_free_time[TIME_W-1:KEY_W];
    now_lo_r    <= i_free_time[KEY_W-1:0];
    ctime_r     <= i_ctime;
    cycle_r     <= i_cycle;
    cluster_r   <= i_cluster_time;
    for (int s = 1; s < DEPTH; s++) begin
      item_r[s] <= item_r[s-1];
    end
    key_r[1]    <= key_r[0];
    key_r[2]    <= key_r[1];
    now_hi_r[1] <= now_hi_r[0];
  end

  // STAGES 2-3: DIFFERENCES
  logic [KEY_W-1:0] ctime_at;
  logic [KEY_W-1:0] load_base;
  logic [KEY_W-1:0] ca_diff;

  fl_prot_sum3 #(
      .W   (KEY_W),
      .SEGS(2)
  ) u_ctime_at (
      .i_clk(i_clk),
      .i_a  (ctime_r),
      .i_b  (key_r[0]),
      .i_c  (now_lo_r),
      .o_sum(ctime_at)
  );

  fl_prot_sum3 #(
      .W   (KEY_W),
      .SEGS(2)
  ) u_load_base (
      .i_clk(i_clk),
      .i_a  (i_ts),
      .i_b  ('0),
      .i_c  (key_r[0]),
      .o_sum(load_base)
  );

  fl_prot_sum3 #(
      .W   (KEY_W),
      .SEGS(2)
  ) u_ca_diff (
      .i_clk(i_clk),
      .i_a  (key_r[0]),
      .i_b  ('0),
      .i_c  (i_ca_expect),
      .o_sum(ca_diff)
  );

  // Membership count in two steps, cycle and cluster-time match, high part of tp
  logic     [           3:0][3:0] part_count_r;
  logic     [MEMB_CNT_W-1:0]      count_r      [3];
  logic                           match_r      [2];
  logic                           borrow_r;
  fl_time_t                       tp_r         [3];
  logic     [          31:0]      counted;

  assign counted = item_r[0].membership & i_cfg.master_mask;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 4; b++) begin
      part_count_r[b] <= 4'($countones(counted[8*b+:8]));
    end
    match_r[0] <= (item_r[0].cycle == cycle_r) && (item_r[0].cluster_time == cluster_r);
    borrow_r <= (key_r[0] > now_lo_r);
    count_r[0] <= MEMB_CNT_W'(part_count_r[0]) + MEMB_CNT_W'(part_count_r[1])
        + MEMB_CNT_W'(part_count_r[2]) + MEMB_CNT_W'(part_count_r[3]);
    match_r[1] <= match_r[0];
    tp_r[0] <= {now_hi_r[1] - HI_W'(borrow_r), key_r[1]};
    count_r[1] <= count_r[0];
    count_r[2] <= count_r[1];
    tp_r[1] <= tp_r[0];
    tp_r[2] <= tp_r[1];
  end

  // STAGES 4-5: WINDOWS AND CA REFERENCE
  logic     [     63:0] ca_ref;
  fl_toff_t             ctime_at_r  [2];
  logic     [KEY_W-1:0] load_base_r [2];
  logic                 in_window_r;
  logic                 enough_r;
  logic                 ca_match_r;
  fl_toff_t             ca_diff_s;
  fl_toff_t             pi_s;

  assign ca_diff_s = fl_toff_t'(ca_diff);
  assign pi_s      = fl_toff_t'(i_pi);

  fl_prot_sum3 #(
      .W   (64),
      .SEGS(2)
  ) u_ca_ref (
      .i_clk(i_clk),
      .i_a  (tp_r[0][63:0]),
      .i_b  (i_ca_offset),
      .i_c  ('0),
      .o_sum(ca_ref)
  );

  always_ff @(posedge i_clk) begin
    ctime_at_r[0] <= fl_toff_t'(ctime_at);
    ctime_at_r[1] <= ctime_at_r[0];
    load_base_r[0] <= load_base;
    load_base_r[1] <= load_base_r[0];
    in_window_r    <= match_r[1] && (fl_toff_t'(ctime_at) >= i_win_lo)
        && (fl_toff_t'(ctime_at) <= i_cp);
    enough_r <= (count_r[0] >= i_cfg.int_threshold);
    ca_match_r <= (ca_diff_s >= -pi_s) && (ca_diff_s <= pi_s);
  end

  // OUTPUT
  logic in_window_d_r;
  logic enough_d_r;
  logic ca_match_d_r;

  always_ff @(posedge i_clk) begin
    in_window_d_r <= in_window_r;
    enough_d_r    <= enough_r;
    ca_match_d_r  <= ca_match_r;
  end

  assign o_ev_valid = valid_r[DEPTH-1];

  always_comb begin
    o_ev           = '0;
    o_ev.item      = item_r[DEPTH-1];
    o_ev.tp        = tp_r[2];
    o_ev.ctime_at  = ctime_at_r[1];
    o_ev.load_base = load_base_r[1];
    o_ev.ca_ref    = ca_ref;
    o_ev.count     = count_r[2];
    o_ev.enough    = enough_d_r;
    o_ev.in_window = in_window_d_r;
    o_ev.ca_match  = ca_match_d_r;
  end

endmodule
