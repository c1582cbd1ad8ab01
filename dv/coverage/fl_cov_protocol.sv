module fl_cov_protocol
  import fl_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic        [         1:0] i_role,
    input logic                       i_high_integrity,
    input logic        [         2:0] i_state,
    input logic        [PQ_CNT_W-1:0] i_pq_count,
    input logic                       i_pq_insert,
    input logic                       i_pq_full,
    input logic                       i_cmp_queue_full
);

  logic       sm;
  logic       sc;
  logic       cm;
  logic       synced;
  logic [2:0] last_state_r;
  logic [1:0] last_role_r;
  logic       disabled;

  assign sm = (i_role == ROLE_SM) && (last_role_r == ROLE_SM);
  assign sc = (i_role == ROLE_SC) && (last_role_r == ROLE_SC);
  assign cm = (i_role == ROLE_CM) && (last_role_r == ROLE_CM);
  assign synced = (i_state == PST_SYNC) || (i_state == PST_STABLE);
  assign disabled = (last_state_r != PST_DISABLED) && (i_state == PST_DISABLED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_state_r <= PST_DISABLED;
      last_role_r  <= ROLE_STANDALONE;
    end else begin
      last_state_r <= i_state;
      last_role_r  <= i_role;
    end
  end

  function automatic logic moved(logic [2:0] from, logic [2:0] to);
    return (last_state_r == from) && (i_state == to);
  endfunction

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // SYNCHRONIZATION MASTER
  c_sm_disabled: cover property (sm && (i_state == PST_DISABLED));
  c_sm_integrate: cover property (sm && (i_state == PST_INTEGRATE));
  c_sm_cold_start: cover property (sm && (i_state == PST_COLD_START));
  c_sm_ca_wait: cover property (sm && (i_state == PST_CA_WAIT));
  c_sm_sync: cover property (sm && (i_state == PST_SYNC));
  c_sm_stable: cover property (sm && (i_state == PST_STABLE));

  c_sm_disabled_to_integrate: cover property (sm && moved(PST_DISABLED, PST_INTEGRATE));
  c_sm_integrate_to_sync: cover property (sm && moved(PST_INTEGRATE, PST_SYNC));
  c_sm_integrate_to_ca_wait: cover property (sm && moved(PST_INTEGRATE, PST_CA_WAIT));
  c_sm_integrate_to_cold_start: cover property (sm && moved(PST_INTEGRATE, PST_COLD_START));
  c_sm_cold_start_to_ca_wait: cover property (sm && moved(PST_COLD_START, PST_CA_WAIT));
  c_sm_cold_start_to_sync: cover property (sm && moved(PST_COLD_START, PST_SYNC));
  c_sm_ca_wait_to_sync: cover property (sm && moved(PST_CA_WAIT, PST_SYNC));
  c_sm_ca_wait_to_integrate: cover property (sm && moved(PST_CA_WAIT, PST_INTEGRATE));
  c_sm_ca_wait_to_cold_start: cover property (sm && moved(PST_CA_WAIT, PST_COLD_START));
  c_sm_sync_to_stable: cover property (sm && moved(PST_SYNC, PST_STABLE));
  c_sm_stable_to_sync: cover property (sm && moved(PST_STABLE, PST_SYNC));
  c_sm_sync_to_integrate: cover property (sm && moved(PST_SYNC, PST_INTEGRATE));
  c_sm_stable_to_integrate: cover property (sm && moved(PST_STABLE, PST_INTEGRATE));
  c_sm_sync_to_cold_start: cover property (sm && moved(PST_SYNC, PST_COLD_START));
  c_sm_stable_to_cold_start: cover property (sm && moved(PST_STABLE, PST_COLD_START));
  c_sm_to_disabled: cover property (sm && disabled);

  // SYNCHRONIZATION CLIENT
  c_sc_disabled: cover property (sc && (i_state == PST_DISABLED));
  c_sc_integrate: cover property (sc && (i_state == PST_INTEGRATE));
  c_sc_sync: cover property (sc && (i_state == PST_SYNC));
  c_sc_stable: cover property (sc && (i_state == PST_STABLE));

  c_sc_disabled_to_integrate: cover property (sc && moved(PST_DISABLED, PST_INTEGRATE));
  c_sc_integrate_to_sync: cover property (sc && moved(PST_INTEGRATE, PST_SYNC));
  c_sc_sync_to_stable: cover property (sc && moved(PST_SYNC, PST_STABLE));
  c_sc_stable_to_sync: cover property (sc && moved(PST_STABLE, PST_SYNC));
  c_sc_sync_to_integrate: cover property (sc && moved(PST_SYNC, PST_INTEGRATE));
  c_sc_stable_to_integrate: cover property (sc && moved(PST_STABLE, PST_INTEGRATE));
  c_sc_to_disabled: cover property (sc && disabled);

  // COMPRESSION MASTER
  c_cm_disabled: cover property (cm && (i_state == PST_DISABLED));
  c_cm_integrate: cover property (cm && (i_state == PST_INTEGRATE));
  c_cm_cold_start: cover property (cm && (i_state == PST_COLD_START));
  c_cm_sync: cover property (cm && (i_state == PST_SYNC));
  c_cm_stable: cover property (cm && (i_state == PST_STABLE));

  c_cm_disabled_to_integrate: cover property (cm && moved(PST_DISABLED, PST_INTEGRATE));
  c_cm_integrate_to_sync: cover property (cm && moved(PST_INTEGRATE, PST_SYNC));
  c_cm_integrate_to_cold_start: cover property (cm && moved(PST_INTEGRATE, PST_COLD_START));
  c_cm_cold_start_to_sync: cover property (cm && moved(PST_COLD_START, PST_SYNC));
  c_cm_sync_to_stable: cover property (cm && moved(PST_SYNC, PST_STABLE));
  c_cm_stable_to_sync: cover property (cm && moved(PST_STABLE, PST_SYNC));
  c_cm_sync_to_integrate: cover property (cm && moved(PST_SYNC, PST_INTEGRATE));
  c_cm_stable_to_integrate: cover property (cm && moved(PST_STABLE, PST_INTEGRATE));
  c_cm_to_disabled: cover property (cm && disabled);
  // INTEGRITY MODES
  c_sm_standard_synced: cover property (sm && !i_high_integrity && synced);
  c_sm_high_synced: cover property (sm && i_high_integrity && synced);
  c_sc_standard_synced: cover property (sc && !i_high_integrity && synced);
  c_sc_high_synced: cover property (sc && i_high_integrity && synced);
  c_cm_standard_synced: cover property (cm && !i_high_integrity && synced);
  c_cm_high_synced: cover property (cm && i_high_integrity && synced);

  // QUEUES
  c_full_permq: cover property (i_pq_count == PQ_CNT_W'(PQ_DEPTH));
  c_full_permq_port:
      cover property (i_pq_insert && i_pq_full && (i_pq_count < PQ_CNT_W'(PQ_DEPTH)));
  c_full_compressed_queue: cover property (i_cmp_queue_full);

endmodule

bind fl_protocol fl_cov_protocol u_cov_protocol (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_role          (i_cfg.role),
    .i_high_integrity(i_cfg.high_integrity),
    .i_state         (o_state),
    .i_pq_count      (u_permq.rec_count_r),
    .i_pq_insert     (u_permq.p2_valid_r),
    .i_pq_full       (u_permq.full),
    .i_cmp_queue_full(u_dispatch.cmp_full)
);
