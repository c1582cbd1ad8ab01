// Clock commands: load, step and rate trim, at most one in any four cycles.
module fl_prot_clkcmd
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared bundle, only rate fields and PERIOD read
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CTIME_W-1:0] i_free_low,  // free-running time, low bits
    input logic i_cancel,
    input logic i_load_req,
    input fl_prot_load_t i_load,
    input logic i_step_req,
    input fl_toff_t i_step,
    output logic o_busy,  // a step or load is pending or not yet visible on the clock
    output logic o_step_valid,
    output fl_toff_t o_step,
    output logic o_rate_valid,
    output logic signed [31:0] o_rate,
    output logic o_load_valid,
    output fl_clk_load_t o_load
);

  localparam int GAP = 3;
  localparam int GAP_W = 3;
  localparam int PERIOD_SHIFT = PERIOD_FRAC_W - FRAC_W;
  localparam int CLAMP_W = 34;
  localparam int SUM_W = CLAMP_W + 1;
  localparam int HALF = CTIME_W / 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // RATE PIPELINE
  // trim + (step >>> shift), saturating at +-RATE_LIMIT. The shifted step is
  // clamped to 34 bits first, which cannot change the saturated result.
  logic        [        2:0] rate_calc_r;
  logic signed [CLAMP_W-1:0] shifted_r;
  sum_t                      sum_r;
  logic signed [       31:0] rate_next_r;
  logic signed [       31:0] trim_r;
  fl_toff_t                  shifted;
  logic                      fits;
  sum_t                      limit;

  assign shifted = i_step >>> i_cfg.rate_shift;
  assign fits    = (shifted[CTIME_W-1:CLAMP_W-1] == '0) || (shifted[CTIME_W-1:CLAMP_W-1] == '1);
  assign limit   = (i_cfg.rate_limit[31]) ? sum_t'(32'h7FFF_FFFF) : sum_t'(i_cfg.rate_limit);

  always_ff @(posedge i_clk) begin
    if (i_step_req) begin
      if (!fits) begin
        shifted_r <= shifted[CTIME_W-1] ? {1'b1, (CLAMP_W - 1)'(0)} : {1'b0, {(CLAMP_W - 1) {1'b1}}};
      end else begin
        shifted_r <= shifted[CLAMP_W-1:0];
      end
    end
    if (rate_calc_r[0]) begin
      sum_r <= sum_t'(trim_r) + sum_t'(shifted_r);
    end
    if (rate_calc_r[1]) begin
      if (sum_r > limit) begin
        rate_next_r <= 32'(limit);
      end else if (sum_r < -limit) begin
        rate_next_r <= 32'(-limit);
      end else begin
        rate_next_r <= 32'(sum_r);
      end
    end
  end

  // PENDING COMMANDS
  logic                        load_pend_r;
  fl_prot_load_t               load_r;
  logic                        step_pend_r;
  fl_toff_t                    step_r;
  logic                        rate_pend_r;
  logic          [  GAP_W-1:0] gap_r;
  logic          [        2:0] settle_r;
  logic          [CTIME_W-1:0] load_base_r;
  logic                        load_add_r;  // load sum is being registered
  logic                        issue_load;
  logic                        issue_step;
  logic                        issue_rate;

  assign issue_load = (gap_r == '0) && load_pend_r;
  assign issue_step = (gap_r == '0) && !load_pend_r && step_pend_r;
  assign issue_rate = (gap_r == '0) && !load_pend_r && !step_pend_r && rate_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      load_pend_r  <= 1'b0;
      step_pend_r  <= 1'b0;
      rate_pend_r  <= 1'b0;
      rate_calc_r  <= '0;
      gap_r        <= '0;
      settle_r     <= '0;
      load_add_r   <= 1'b0;
      o_load_valid <= 1'b0;
      o_step_valid <= 1'b0;
      o_rate_valid <= 1'b0;
    end else begin
      rate_calc_r <= {rate_calc_r[1:0], i_step_req && !i_load_req};

      // a load starts a new time base and drops older corrections
      if (i_load_req) begin
        load_pend_r <= 1'b1;
        step_pend_r <= 1'b0;
        rate_pend_r <= 1'b0;
        rate_calc_r <= '0;
      end else begin
        if (issue_load) begin
          load_pend_r <= 1'b0;
        end
        if (i_step_req) begin
          step_pend_r <= 1'b1;
        end else if (issue_step) begin
          step_pend_r <= 1'b0;
        end
        if (rate_calc_r[2]) begin
          rate_pend_r <= 1'b1;
        end else if (issue_rate) begin
          rate_pend_r <= 1'b0;
        end
      end

      load_add_r   <= issue_load && !i_load_req;
      o_load_valid <= load_add_r;
      o_step_valid <= issue_step && !i_load_req;
      o_rate_valid <= issue_rate && !i_load_req;

      // A load leaves one cycle later than it is issued, so it waits one more.
      if (issue_load && !i_load_req) begin
        gap_r <= GAP_W'(GAP + 1);
      end else if ((issue_step || issue_rate) && !i_load_req) begin
        gap_r <= GAP_W'(GAP);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end

      if (issue_load && !i_load_req) begin
        settle_r <= 3'(SETTLE_CYCLES + 2);
      end else if (issue_step && !i_load_req) begin
        settle_r <= 3'(SETTLE_CYCLES + 1);
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_r <= '0;
    end else if (o_rate_valid) begin
      trim_r <= o_rate;
    end
  end

  // LOAD VALUE
  // The cycle time is TS + (free-running time - tp) in the cycle the load reaches
  // the clock. The sum is registered a cycle ahead, so PERIOD is folded into the
  // base. Both are truncated to 2^-16 ns apart, so a load may read one unit low.
  logic [31-PERIOD_SHIFT:0] period_r;  // PERIOD in 2^-16 ns
  logic [           HALF:0] low_sum;
  logic [         HALF-1:0] high_sum0;
  logic [         HALF-1:0] high_sum1;

  always_ff @(posedge i_clk) begin
    period_r <= i_cfg.period[31:PERIOD_SHIFT];
  end

  assign low_sum   = {1'b0, load_base_r[HALF-1:0]} + {1'b0, i_free_low[HALF-1:0]};
  assign high_sum0 = load_base_r[CTIME_W-1:HALF] + i_free_low[CTIME_W-1:HALF];
  assign high_sum1 = load_base_r[CTIME_W-1:HALF] + i_free_low[CTIME_W-1:HALF] + 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_load_req) begin
      load_r <= i_load;
    end
    if (i_step_req) begin
      step_r <= i_step;
    end
    if (issue_step) begin
      o_step <= step_r;
    end
    if (issue_rate) begin
      o_rate <= rate_next_r;
    end
    if (issue_load) begin
      o_load.cycle        <= load_r.cycle;
      o_load.cluster_time <= load_r.cluster_time;
      load_base_r         <= load_r.load_base + CTIME_W'(period_r);
    end
    if (load_add_r) begin
      o_load.ctime <= {low_sum[HALF] ? high_sum1 : high_sum0, low_sum[HALF-1:0]};
    end
  end

  assign o_busy = load_pend_r || step_pend_r || o_load_valid || o_step_valid || (settle_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [2:0] command_count;

  assign command_count = 3'(o_load_valid) + 3'(o_step_valid) + 3'(o_rate_valid);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command_count <= 3'd1)
  else $error("fl_prot_clkcmd: two commands in one cycle");
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (command_count != '0) |=> (command_count == '0) [* 3])
  else $error("fl_prot_clkcmd: clock commands closer than four cycles");
`endif

endmodule
