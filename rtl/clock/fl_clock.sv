// Local clock: free-running timer and synchronized clock with cycle and cluster counters.
module fl_clock
  import fl_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration bundle goes to every unit; the clock reads only a few fields.
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // COMMANDS
    input logic                i_step_valid,
    input fl_toff_t            i_step,
    input logic                i_rate_valid,
    input logic signed  [31:0] i_rate,
    input logic                i_load_valid,
    input fl_clk_load_t        i_load,
    input logic                i_sw_step_valid,
    input logic signed  [31:0] i_sw_step,
    input logic                i_synced,

    // TIME
    output fl_time_t                  o_free_time,
    output logic        [CYCLE_W-1:0] o_cycle,
    output fl_ctime_t                 o_ctime,
    output logic        [       63:0] o_cluster_time,
    output logic                      o_cycle_start,
    output logic                      o_cluster_start,
    output logic        [   NS_W-1:0] o_sync_time,
    output logic                      o_sync_valid,
    output logic signed [       31:0] o_rate_trim
);

  localparam int SUB_W = PERIOD_FRAC_W;  // fraction bits kept below the ns point
  localparam int PERIOD_HI_W = 32 - SUB_W;
  localparam int INC_W = 34;  // period + trim, signed
  localparam int INC4_W = INC_W + 2;
  localparam int SUM_W = 36;  // cycle-time sums with up to two wraps either way
  localparam int DELTA_W = 35;  // cluster-time change, up to two cycle lengths
  localparam int NUM_WRAPS = 5;  // advance by -2 .. +2 cycles
  localparam int OUT_SUB_W = CTIME_W - 32;  // 16 fraction bits at the outputs
  localparam int HI_ADJ_W = 4;
  localparam int LOAD_SPACING = 4;

  typedef logic [SUB_W-1:0] sub_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  function automatic cycle_t next_cycle(input cycle_t cycle, input logic [CLUSTER_LEN_W-1:0] len);
    return ({1'b0, cycle} >= len - 1'b1) ? '0 : cycle + 1'b1;
  endfunction

  function automatic cycle_t prev_cycle(input cycle_t cycle, input logic [CLUSTER_LEN_W-1:0] len);
    return (cycle == '0) ? cycle_t'(len - 1'b1) : cycle - 1'b1;
  endfunction

  // FREE-RUNNING TIMER
  // 64.28 in three pieces with registered carries: the middle piece lags the
  // fraction by one cycle and the high piece by two.
  logic [           31:0] period_r;
  logic [PERIOD_HI_W-1:0] period_hi_d_r;
  sub_t                   free_sub_r;
  logic                   free_carry0_r;
  logic [           31:0] free_mid_r;
  logic                   free_carry1_r;
  logic [           31:0] free_high_r;
  sub_t                   free_sub_d1_r;
  sub_t                   free_sub_d2_r;
  sub_t                   free_sub_d3_r;
  logic [           31:0] free_mid_d1_r;
  logic [           31:0] free_mid_d2_r;
  logic [           31:0] free_high_d1_r;
  logic [        SUB_W:0] free_sub_sum;
  logic [           32:0] free_mid_sum;
  logic [           31:0] free_high_sum;

  assign free_sub_sum  = {1'b0, free_sub_r} + {1'b0, period_r[SUB_W-1:0]};
  assign free_mid_sum  = {1'b0, free_mid_r} + 33'(period_hi_d_r) + 33'(free_carry0_r);
  assign free_high_sum = free_high_r + 32'(free_carry1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r       <= '0;
      period_hi_d_r  <= '0;
      free_sub_r     <= '0;
      free_carry0_r  <= 1'b0;
      free_mid_r     <= '0;
      free_carry1_r  <= 1'b0;
      free_high_r    <= '0;
      free_sub_d1_r  <= '0;
      free_sub_d2_r  <= '0;
      free_sub_d3_r  <= '0;
      free_mid_d1_r  <= '0;
      free_mid_d2_r  <= '0;
      free_high_d1_r <= '0;
    end else begin
      period_r       <= i_cfg.period;
      period_hi_d_r  <= period_r[31:SUB_W];
      free_sub_r     <= free_sub_sum[SUB_W-1:0];
      free_carry0_r  <= free_sub_sum[SUB_W];
      free_mid_r     <= free_mid_sum[31:0];
      free_carry1_r  <= free_mid_sum[32];
      free_high_r    <= free_high_sum;

      // align the pieces three cycles behind the fraction
      free_sub_d1_r  <= free_sub_r;
      free_sub_d2_r  <= free_sub_d1_r;
      free_sub_d3_r  <= free_sub_d2_r;
      free_mid_d1_r  <= free_mid_r;
      free_mid_d2_r  <= free_mid_d1_r;
      free_high_d1_r <= free_high_r;
    end
  end

  assign o_free_time = {free_high_d1_r, free_mid_d2_r, free_sub_d3_r[SUB_W-1-:FRAC_W]};

  // INCREMENT AND RATE TRIM
  logic signed [      31:0] trim_r;
  logic signed [      31:0] trim_nxt;
  logic signed [ INC_W-1:0] inc_r;
  logic signed [INC4_W-1:0] inc4;

  assign trim_nxt = i_rate_valid ? i_rate : trim_r;
  assign inc4     = INC4_W'(inc_r) <<< 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_r <= '0;
      inc_r  <= '0;
    end else begin
      trim_r <= trim_nxt;
      inc_r  <= $signed({2'b00, i_cfg.period}) + INC_W'(trim_nxt);
    end
  end

  assign o_rate_trim = trim_r;

  // WRAP OFFSETS
  // Candidate k advances the cycle number by k - 2: the sum adds -(k-2) L and
  // the cluster time grows by (k-2) L.
  sum_t   [NUM_WRAPS-1:0] wrap_offset_r;
  delta_t [NUM_WRAPS-1:0] wrap_delta_r;
  delta_t                 len_one;
  delta_t                 len_two;

  assign len_one = DELTA_W'(i_cfg.cycle_len);
  assign len_two = DELTA_W'(i_cfg.cycle_len) <<< 1;

  // Out of reset the forward offsets and addends hold the most negative value,
  // so no wrap is taken before the cycle length has been read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_delta_r <= '0;
      wrap_offset_r <= '0;
      wrap_offset_r[3] <= {1'b1, (SUM_W - 1)'(0)};
      wrap_offset_r[4] <= {1'b1, (SUM_W - 1)'(0)};
    end else begin
      wrap_delta_r[0]  <= -len_two;
      wrap_delta_r[1]  <= -len_one;
      wrap_delta_r[2]  <= '0;
      wrap_delta_r[3]  <= len_one;
      wrap_delta_r[4]  <= len_two;
      wrap_offset_r[0] <= SUM_W'(len_two);
      wrap_offset_r[1] <= SUM_W'(len_one);
      wrap_offset_r[2] <= '0;
      wrap_offset_r[3] <= -SUM_W'(len_one);
      wrap_offset_r[4] <= -SUM_W'(len_two);
    end
  end

  // COMMAND CAPTURE
  // A load at cycle k sets the value shown at cycle k. The outputs trail the
  // integer stage by three cycles, so the loaded state is X + 4 increments when
  // it enters the integer stage at k + 1.
  fl_clk_load_t load_hold_r;
  logic         load_int_r;  // load enters the integer stage
  logic         load_low_r;  // load enters the cluster low stage
  logic         load_high_r;  // load enters the cluster high stage

  always_ff @(posedge i_clk) begin
    if (i_load_valid) begin
      load_hold_r <= i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_int_r  <= 1'b0;
      load_low_r  <= 1'b0;
      load_high_r <= 1'b0;
    end else begin
      load_int_r  <= i_load_valid;
      load_low_r  <= load_int_r;
      load_high_r <= load_low_r;
    end
  end

  // A new trim reaches the outputs three cycles late, so the difference of those
  // three increments is added once, in the cycle after the rate command.
  sum_t rate_new;
  sum_t rate_old;
  logic rate_catchup_r;
  sum_t rate_catchup_value_r;

  assign rate_new = SUM_W'(i_rate);
  assign rate_old = SUM_W'(trim_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_catchup_r       <= 1'b0;
      rate_catchup_value_r <= '0;
    end else begin
      rate_catchup_r       <= i_rate_valid;
      rate_catchup_value_r <= (rate_new <<< 1) + rate_new - (rate_old <<< 1) - rate_old;
    end
  end

  // ADJUSTMENTS
  // Protocol steps and rate catch-ups never meet, because protocol commands are
  // at least four cycles apart. A software step only has whole nanoseconds.
  sub_t adjust_sub;
  sum_t adjust_whole;
  sum_t sw_whole;

  always_comb begin
    adjust_sub   = '0;
    adjust_whole = '0;
    if (i_step_valid) begin
      adjust_sub   = {i_step[FRAC_W-1:0], (SUB_W - FRAC_W)'(0)};
      adjust_whole = SUM_W'($signed(i_step[CTIME_W-1:FRAC_W]));
    end else if (rate_catchup_r) begin
      adjust_sub   = rate_catchup_value_r[SUB_W-1:0];
      adjust_whole = rate_catchup_value_r >>> SUB_W;
    end
  end

  assign sw_whole = i_sw_step_valid ? SUM_W'(i_sw_step) : '0;

  // FRACTION STAGE
  // Runs one cycle ahead of the integer stage and hands its carry over in a register.
  sub_t                 sub_r;
  logic [          1:0] sub_carry_r;
  logic [OUT_SUB_W-1:0] sub_now_r;  // fraction matching int_r
  sub_t                 sub_base;
  sub_t                 sub_addend;
  logic [    SUB_W+1:0] sub_sum;

  assign sub_base   = i_load_valid ? {i_load.ctime[FRAC_W-1:0], (SUB_W - FRAC_W)'(0)} : sub_r;
  assign sub_addend = i_load_valid ? inc4[SUB_W-1:0] : inc_r[SUB_W-1:0];
  assign sub_sum    = (SUB_W + 2)'(sub_base) + (SUB_W + 2)'(sub_addend) + (SUB_W + 2)'(adjust_sub);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_r       <= '0;
      sub_carry_r <= '0;
      sub_now_r   <= '0;
    end else begin
      sub_r       <= sub_sum[SUB_W-1:0];
      sub_carry_r <= sub_sum[SUB_W+1:SUB_W];
      sub_now_r   <= sub_r[SUB_W-1-:OUT_SUB_W];
    end
  end

  // INTEGER ADDENDS
  sum_t                 inc_whole;
  sum_t [NUM_WRAPS-1:0] addend_r;

  assign inc_whole = i_load_valid ? SUM_W'(inc4 >>> SUB_W) : SUM_W'(inc_r >>> SUB_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_r    <= '0;
      addend_r[3] <= {1'b1, (SUM_W - 1)'(0)};
      addend_r[4] <= {1'b1, (SUM_W - 1)'(0)};
    end else begin
      for (int k = 0; k < NUM_WRAPS; k++) begin
        addend_r[k] <= inc_whole + adjust_whole + sw_whole + wrap_offset_r[k];
      end
    end
  end

  // INTEGER STAGE
  logic   [         31:0] int_r;
  cycle_t                 cycle_r;
  logic   [         31:0] int_base;
  cycle_t                 cycle_base;
  sum_t   [NUM_WRAPS-1:0] int_sum;
  logic   [          2:0] wrap_sel;
  cycle_t                 cycle_fwd1;
  cycle_t                 cycle_fwd2;
  cycle_t                 cycle_back1;
  cycle_t                 cycle_back2;
  cycle_t                 cycle_nxt;
  logic                   cycle_start_nxt;
  logic                   cluster_start_nxt;
  logic                   cycle_start_r;
  logic                   cluster_start_r;
  delta_t                 delta_r;

  assign int_base   = load_int_r ? load_hold_r.ctime[CTIME_W-1:FRAC_W] : int_r;
  assign cycle_base = load_int_r ? load_hold_r.cycle : cycle_r;

  always_comb begin
    for (int k = 0; k < NUM_WRAPS; k++) begin
      int_sum[k] = $signed({4'b0, int_base}) + addend_r[k] + $signed({34'b0, sub_carry_r});
    end
  end

  // largest advance whose sum is not negative
  always_comb begin
    wrap_sel = 3'd0;
    for (int k = 1; k < NUM_WRAPS; k++) begin
      if (!int_sum[k][SUM_W-1]) begin
        wrap_sel = 3'(k);
      end
    end
  end

  assign cycle_fwd1  = next_cycle(cycle_base, i_cfg.cluster_len);
  assign cycle_fwd2  = next_cycle(cycle_fwd1, i_cfg.cluster_len);
  assign cycle_back1 = prev_cycle(cycle_base, i_cfg.cluster_len);
  assign cycle_back2 = prev_cycle(cycle_back1, i_cfg.cluster_len);

  always_comb begin
    cycle_nxt         = cycle_base;
    cycle_start_nxt   = 1'b0;
    cluster_start_nxt = 1'b0;
    unique case (wrap_sel)
      3'd0:    cycle_nxt = cycle_back2;
      3'd1:    cycle_nxt = cycle_back1;
      3'd3: begin
        cycle_nxt         = cycle_fwd1;
        cycle_start_nxt   = 1'b1;
        cluster_start_nxt = (cycle_fwd1 == '0);
      end
      3'd4: begin
        cycle_nxt         = cycle_fwd2;
        cycle_start_nxt   = 1'b1;
        cluster_start_nxt = (cycle_fwd1 == '0) || (cycle_fwd2 == '0);
      end
      default: cycle_nxt = cycle_base;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_r           <= '0;
      cycle_r         <= '0;
      cycle_start_r   <= 1'b0;
      cluster_start_r <= 1'b0;
      delta_r         <= '0;
    end else begin
      int_r           <= int_sum[wrap_sel][31:0];
      cycle_r         <= cycle_nxt;
      cycle_start_r   <= cycle_start_nxt;
      cluster_start_r <= cluster_start_nxt;
      delta_r         <= wrap_delta_r[wrap_sel];
    end
  end

  // CLUSTER TIME
  logic        [        31:0] cluster_low_r;
  logic        [        31:0] cluster_high_r;
  logic signed [HI_ADJ_W-1:0] high_adj_r;
  logic        [        31:0] cluster_low_base;
  logic        [        31:0] cluster_high_base;
  logic        [        32:0] cluster_low_sum;

  assign cluster_low_base  = load_low_r ? load_hold_r.cluster_time[31:0] : cluster_low_r;
  assign cluster_high_base = load_high_r ? load_hold_r.cluster_time[63:32] : cluster_high_r;
  assign cluster_low_sum   = {1'b0, cluster_low_base} + {1'b0, delta_r[31:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cluster_low_r  <= '0;
      cluster_high_r <= '0;
      high_adj_r     <= '0;
    end else begin
      cluster_low_r  <= cluster_low_sum[31:0];
      high_adj_r     <= HI_ADJ_W'($signed(delta_r[DELTA_W-1:32])) + HI_ADJ_W'(cluster_low_sum[32]);
      cluster_high_r <= cluster_high_base + 32'(high_adj_r);
    end
  end

  // OUTPUT ALIGNMENT
  logic   [         31:0] int_d1_r;
  logic   [         31:0] int_d2_r;
  logic   [OUT_SUB_W-1:0] sub_d1_r;
  logic   [OUT_SUB_W-1:0] sub_d2_r;
  cycle_t                 cycle_d1_r;
  cycle_t                 cycle_d2_r;
  logic                   cycle_start_d1_r;
  logic                   cycle_start_d2_r;
  logic                   cluster_start_d1_r;
  logic                   cluster_start_d2_r;
  logic   [         31:0] cluster_low_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_d1_r           <= '0;
      int_d2_r           <= '0;
      sub_d1_r           <= '0;
      sub_d2_r           <= '0;
      cycle_d1_r         <= '0;
      cycle_d2_r         <= '0;
      cycle_start_d1_r   <= 1'b0;
      cycle_start_d2_r   <= 1'b0;
      cluster_start_d1_r <= 1'b0;
      cluster_start_d2_r <= 1'b0;
      cluster_low_d1_r   <= '0;
    end else begin
      int_d1_r           <= int_r;
      int_d2_r           <= int_d1_r;
      sub_d1_r           <= sub_now_r;
      sub_d2_r           <= sub_d1_r;
      cycle_d1_r         <= cycle_r;
      cycle_d2_r         <= cycle_d1_r;
      cycle_start_d1_r   <= cycle_start_r;
      cycle_start_d2_r   <= cycle_start_d1_r;
      cluster_start_d1_r <= cluster_start_r;
      cluster_start_d2_r <= cluster_start_d1_r;
      cluster_low_d1_r   <= cluster_low_r;
    end
  end

  assign o_ctime         = {int_d2_r, sub_d2_r};
  assign o_cycle         = cycle_d2_r;
  assign o_cluster_time  = {cluster_high_r, cluster_low_d1_r};
  assign o_cycle_start   = cycle_start_d2_r;
  assign o_cluster_start = cluster_start_d2_r;

  // SYNCHRONIZED TIME OUTPUT
  logic [32:0] sync_low_sum;
  logic [31:0] sync_low_r;
  logic        sync_carry_r;
  logic [31:0] sync_high_r;
  logic [31:0] sync_time_low_r;
  logic [31:0] sync_time_high_r;
  logic        sync_valid_r;

  assign sync_low_sum = {1'b0, cluster_low_d1_r} + {1'b0, int_d2_r};

  // VALID AFTER LOAD
  // The protocol reports SYNC before its load has reached the outputs, so the
  // valid flag also waits for a load to pass the output registers. The delay
  // is two cycles longer than the load's path to o_sync_time.
  localparam int LOAD_SHOW_LAT = 8;

  logic [LOAD_SHOW_LAT-1:0] load_shown_r;
  logic                     loaded_r;
  logic                     synced_d_r;
  logic                     standalone;

  assign standalone = i_cfg.role == ROLE_STANDALONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_shown_r <= '0;
      loaded_r     <= 1'b0;
      synced_d_r   <= 1'b0;
    end else begin
      load_shown_r <= {load_shown_r[LOAD_SHOW_LAT-2:0], i_load_valid};
      synced_d_r   <= i_synced;
      if (load_shown_r[LOAD_SHOW_LAT-1]) begin
        loaded_r <= 1'b1;
      end else if (synced_d_r && !i_synced) begin
        loaded_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_low_r       <= '0;
      sync_carry_r     <= 1'b0;
      sync_high_r      <= '0;
      sync_time_low_r  <= '0;
      sync_time_high_r <= '0;
      sync_valid_r     <= 1'b0;
    end else begin
      sync_low_r       <= sync_low_sum[31:0];
      sync_carry_r     <= sync_low_sum[32];
      sync_high_r      <= cluster_high_r;
      sync_time_low_r  <= sync_low_r;
      sync_time_high_r <= sync_high_r + 32'(sync_carry_r);
      sync_valid_r     <= i_synced && (standalone ? i_cfg.engine_en : loaded_r);
    end
  end

  assign o_sync_time  = {sync_time_high_r, sync_time_low_r};
  assign o_sync_valid = sync_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TIME_W+SUB_W-FRAC_W-1:0] free_full;
  logic                           protocol_cmd;

  assign free_full    = {free_high_d1_r, free_mid_d2_r, free_sub_d3_r};
  assign protocol_cmd = i_step_valid || i_rate_valid || i_load_valid;

  // Cycles since reset, saturating. A check that looks back must not reach into the time
  // before a reset, which can be as short as two cycles.
  logic [2:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  a_cmd_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) protocol_cmd |->
    (since_reset_r < 3'd1 || !$past(
      protocol_cmd, 1
  )) && (since_reset_r < 3'd2 || !$past(
      protocol_cmd, 2
  )) && (since_reset_r < 3'(LOAD_SPACING - 1) || !$past(
      protocol_cmd, LOAD_SPACING - 1
  )))
  else $error("fl_clock: protocol commands closer than four cycles");

  a_catchup_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rate_catchup_r |-> !i_step_valid && !i_load_valid)
  else $error("fl_clock: rate catch-up met a step or load");

  // A load can lie past the end of its cycle when a node integrates on a point of the cycle
  // before. The integer stage carries it by up to two cycle lengths, counting the increments
  // and any software step that enter with it.
  sum_t load_reach;
  sum_t len_three;

  assign load_reach = $signed(
      {4'b0, i_load.ctime[CTIME_W-1:FRAC_W]}
  ) + inc_whole + adjust_whole + sw_whole + SUM_W'(sub_sum[SUB_W+1:SUB_W]);
  assign len_three = SUM_W'(len_one) + SUM_W'(len_two);

  a_command_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_load_valid || (load_reach < len_three && {1'b0, i_load.cycle} < i_cfg.cluster_len))
    && (!i_step_valid || (i_step[CTIME_W-1] ? -i_step : i_step) < {i_cfg.cycle_len, 16'h0})
    && (!i_sw_step_valid
        || 33'(i_sw_step[31] ? -34'(i_sw_step) : 34'(i_sw_step)) < 33'(i_cfg.cycle_len)))
  else $error("fl_clock: load past the carry range or cluster, or a step of a cycle or more");

  // Once inside the cycle, the cycle time stays there while the length holds
  // still, and the same goes for the cycle number and the cluster length.
  a_below_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!($stable(
      i_cfg.cycle_len
  ) && $past(
      $stable(i_cfg.cycle_len)
  ) && $past(
      $stable(i_cfg.cycle_len), 2
  ) && $past(
      $stable(i_cfg.cycle_len), 3
  ) && $past(
      o_ctime[CTIME_W-1:FRAC_W] < i_cfg.cycle_len
  )) || o_ctime[CTIME_W-1:FRAC_W] < i_cfg.cycle_len) && (!($stable(
      i_cfg.cluster_len
  ) && $past(
      $stable(i_cfg.cluster_len)
  ) && $past(
      $stable(i_cfg.cluster_len), 2
  ) && $past(
      $stable(i_cfg.cluster_len), 3
  ) && $past(
      {1'b0, o_cycle} < i_cfg.cluster_len
  )) || {1'b0, o_cycle} < i_cfg.cluster_len))
  else $error("fl_clock: cycle time or number reached its length");

  // The increment reaches free_full four cycles after period_r
  a_free_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) since_reset_r >= 3'd4 && $past(
      period_r != '0, 4
  ) |-> free_full > $past(
      free_full
  ))
  else $error("fl_clock: free-running time did not advance");
`endif

endmodule
