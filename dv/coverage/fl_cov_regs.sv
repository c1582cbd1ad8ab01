module fl_cov_regs
  import fl_pkg::*;
#(
    parameter int  NUM_SOURCES = 2 * NUM_PORTS + 2,
    parameter type DROP_EV_T   = logic
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input DROP_EV_T    [  NUM_SOURCES-1:0] i_drop,
    input logic                            i_synced,
    input logic        [      CYCLE_W-1:0] i_cycle,
    input logic        [CLUSTER_LEN_W-1:0] i_cluster_len,
    input logic                            i_egress_queue_full,
    input logic                            i_other_queue_full
);

  // DROP REASONS SEEN AT THE COUNTERS
  logic [31:0] reason_seen;

  always_comb begin
    reason_seen = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (i_drop[s].valid) begin
        reason_seen[i_drop[s].reason] = 1'b1;
      end
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  c_drop_mac_error: cover property (reason_seen[DROP_MAC_ERROR]);
  c_drop_runt: cover property (reason_seen[DROP_RUNT]);
  c_drop_oversize: cover property (reason_seen[DROP_OVERSIZE]);
  c_drop_unknown_vl: cover property (reason_seen[DROP_UNKNOWN_VL]);
  c_drop_wrong_port: cover property (reason_seen[DROP_WRONG_PORT]);
  c_drop_pcf_source: cover property (reason_seen[DROP_PCF_SOURCE]);
  c_drop_tt_window: cover property (reason_seen[DROP_TT_WINDOW]);
  c_drop_tt_unsync: cover property (reason_seen[DROP_TT_UNSYNC]);
  c_drop_rc_contract: cover property (reason_seen[DROP_RC_CONTRACT]);
  c_drop_quota: cover property (reason_seen[DROP_QUOTA]);
  c_drop_buffer_full: cover property (reason_seen[DROP_BUFFER_FULL]);
  c_drop_tt_overrun: cover property (reason_seen[DROP_TT_OVERRUN]);
  c_drop_tt_aged: cover property (reason_seen[DROP_TT_AGED]);
  c_drop_tt_late: cover property (reason_seen[DROP_TT_LATE]);
  c_drop_pcf_invalid: cover property (reason_seen[DROP_PCF_INVALID]);
  c_drop_pcf_tc: cover property (reason_seen[DROP_PCF_TC]);
  c_drop_pq_full: cover property (reason_seen[DROP_PQ_FULL]);
  c_drop_no_process: cover property (reason_seen[DROP_NO_PROCESS]);

  // CYCLE NUMBER WRAP
  // The wrap is taken from the counter itself, so a cluster of one cycle is not counted.
  c_cycle_wrap: cover property (
      i_synced && (CLUSTER_LEN_W'(i_cycle) + 1'b1 == i_cluster_len) && (i_cluster_len > 1)
      ##1 i_synced && (i_cycle == '0));

  // DROP COUNTER QUEUES
  c_full_link_drops_egress: cover property (i_egress_queue_full);
  c_full_link_drops_other: cover property (i_other_queue_full);

endmodule

bind fl_regs fl_cov_regs #(
    .NUM_SOURCES(NUM_DROP_SRC),
    .DROP_EV_T  (type(i_drop[0]))
) u_cov_regs (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_drop             (i_drop),
    .i_synced           (i_synced),
    .i_cycle            (i_cycle),
    .i_cluster_len      (o_cfg.cluster_len),
    .i_egress_queue_full(u_link_drops.u_egress_queue.count_r == u_link_drops.u_egress_queue.DEPTH),
    .i_other_queue_full (u_link_drops.u_other_queue.count_r == u_link_drops.u_other_queue.DEPTH)
);
