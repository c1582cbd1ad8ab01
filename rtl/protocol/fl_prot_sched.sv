// Scheduled points of the integration cycle, derived from the configuration.
module fl_prot_sched
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared configuration bundle, only the timing fields are read here
    input  fl_cfg_t               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output fl_ctime_t             o_dispatch,     // dispatch point
    output fl_ctime_t             o_late,         // last point at which an IN may still go
    output fl_ctime_t             o_ts,           // scheduled point TS
    output fl_toff_t              o_win_lo,       // TS - PI
    output fl_toff_t              o_cp,           // TS + PI, the correction point
    output fl_ctime_t             o_arm,          // the correction marker is placed from here
    output logic      [KEY_W-1:0] o_ca_span,      // own CA dispatch to the expected compressed CA
    output logic      [KEY_W-1:0] o_pi,
    output logic      [     63:0] o_ca_offset,
    output logic      [     63:0] o_dispatch_neg  // minus the dispatch point, 48.16 mod 2^64
);

  localparam int NS_SUM_W = 37;

  typedef logic signed [NS_SUM_W-1:0] ns_t;

  function automatic fl_ctime_t to_ctime(input ns_t value);
    if (value < 0) begin
      return '0;
    end
    return {value[31:0], FRAC_W'(0)};
  endfunction

  // SUMS IN NANOSECONDS
  ns_t  obs_two_r;
  ns_t  dmax_two_r;
  ns_t  obs_all_r;
  ns_t  span_r;
  ns_t  off_cm_r;
  ns_t  off_sm_r;
  ns_t  ts_r;
  ns_t  win_lo_r;
  ns_t  cp_r;
  ns_t  late_r;
  ns_t  arm_r;
  ns_t  dispatch_neg_r;
  logic cm;

  assign cm = (i_cfg.role == ROLE_CM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_two_r      <= '0;
      dmax_two_r     <= '0;
      obs_all_r      <= '0;
      span_r         <= '0;
      off_cm_r       <= '0;
      off_sm_r       <= '0;
      ts_r           <= '0;
      win_lo_r       <= '0;
      cp_r           <= '0;
      late_r         <= '0;
      arm_r          <= '0;
      dispatch_neg_r <= '0;
    end else begin
      obs_two_r <= ns_t'(i_cfg.obs_window) + ((i_cfg.f != 2'd0) ? ns_t'(i_cfg.obs_window) : '0);
      dmax_two_r <= ns_t'(i_cfg.dmax) <<< 1;
      obs_all_r <= obs_two_r + (i_cfg.f[1] ? ns_t'(i_cfg.obs_window) : '0);
      span_r <= obs_all_r + ns_t'(i_cfg.tco);
      off_cm_r <= span_r + ns_t'(i_cfg.dmax);
      off_sm_r <= span_r + dmax_two_r;
      ts_r <= ns_t'(i_cfg.dispatch) + (cm ? off_cm_r : off_sm_r);
      win_lo_r <= ts_r - ns_t'(i_cfg.pi);
      cp_r <= ts_r + ns_t'(i_cfg.pi);
      late_r <= ns_t'(i_cfg.dispatch) + ns_t'(LATE_NS);
      arm_r <= cp_r - ns_t'(ARM_LEAD_NS);
      dispatch_neg_r <= -ns_t'(i_cfg.dispatch);
    end
  end

  // 32.16 FORMS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dispatch     <= '0;
      o_late         <= '0;
      o_ts           <= '0;
      o_win_lo       <= '0;
      o_cp           <= '0;
      o_arm          <= '0;
      o_ca_span      <= '0;
      o_pi           <= '0;
      o_ca_offset    <= '0;
      o_dispatch_neg <= '0;
    end else begin
      o_dispatch     <= to_ctime(ns_t'(i_cfg.dispatch));
      o_late         <= to_ctime(late_r);
      o_ts           <= to_ctime(ts_r);
      o_win_lo       <= to_ctime(win_lo_r);
      o_cp           <= to_ctime(cp_r);
      o_arm          <= to_ctime(arm_r);
      o_ca_span      <= to_ctime(off_sm_r);
      o_pi           <= KEY_W'(i_cfg.pi) << FRAC_W;
      o_ca_offset    <= 64'(i_cfg.ca_offset) << FRAC_W;
      o_dispatch_neg <= 64'(dispatch_neg_r) << FRAC_W;
    end
  end

endmodule
