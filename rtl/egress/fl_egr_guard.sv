// Guard band of one egress port: which PCF, RC or BE candidate ends before the next instant.
module fl_egr_guard
  import fl_pkg::*;
#(
    parameter int WT_W           = 24,
    parameter int NUM_CANDIDATES = 6,
    parameter int CANDIDATE_W    = 3,
    parameter int CT_W           = 34
) (
    input logic i_clk,
    input logic i_rst_n,

    // TIME AND CONFIGURATION
    input logic [             31:0] i_ctime_ns,
    input logic [      CYCLE_W-1:0] i_cycle,
    input logic [CLUSTER_LEN_W-1:0] i_cluster_len,
    input logic [             31:0] i_cycle_len,
    input logic [              7:0] i_margin_ns,
    input logic [             31:0] i_pi,
    input logic                     i_corr_en,
    input logic [         CT_W-1:0] i_corr,
    input logic [         CT_W-1:0] i_corr_hi,
    input logic [         CT_W-1:0] i_corr_next,

    // NEXT INSTANT
    input logic               i_next_known,
    input logic               i_next_none,
    input logic               i_next_wrap,
    input logic [CYCLE_W-1:0] i_next_cycle,
    input logic [       31:0] i_next_offset,

    // CANDIDATES
    input logic [NUM_CANDIDATES-1:0]           i_candidate_valid,
    input logic [NUM_CANDIDATES-1:0][WT_W-1:0] i_candidate_wt16,

    // CHOICE
    output logic                   o_choice_valid,
    output logic [CANDIDATE_W-1:0] o_choice,
    output logic                   o_pref_valid,
    output logic [CANDIDATE_W-1:0] o_pref
);

  localparam int WTNS_W = WT_W - 4;

  // STAGE A: NOW AND DEADLINE IN THIS CYCLE'S COORDINATES
  // Both come from one sample of the cycle number and cycle time, so a cycle wrap between
  // stages can never pair a late time with an early deadline.
  logic                                  last_cycle;
  logic                                  same_cycle;
  logic                                  behind;
  logic                                  following;
  logic [          CT_W-1:0]             now_a_r;
  logic [          CT_W-1:0]             deadline_a_r;
  logic                                  inf_a_r;
  logic                                  known_a_r;
  logic [NUM_CANDIDATES-1:0]             valid_a_r;
  logic [NUM_CANDIDATES-1:0][WTNS_W-1:0] wt_a_r;

  assign last_cycle = ({1'b0, i_cycle} == (i_cluster_len - 1'b1));
  assign same_cycle = !i_next_wrap && (i_next_cycle == i_cycle);
  assign behind = !i_next_wrap && (i_next_cycle < i_cycle);
  assign following = i_next_wrap ? (last_cycle && (i_next_cycle == '0))
                                 : ({1'b0, i_next_cycle} == ({1'b0, i_cycle} + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_a_r <= 1'b0;
      inf_a_r   <= 1'b0;
      valid_a_r <= '0;
    end else begin
      known_a_r <= i_next_known;
      inf_a_r   <= i_next_none || (!same_cycle && !behind && !following);
      valid_a_r <= i_candidate_valid;
    end
  end

  // The time and end registers of a stage load only while it carries a valid candidate, and
  // they are never read without one.
  always_ff @(posedge i_clk) begin
    if (i_candidate_valid != '0) begin
      now_a_r <= CT_W'(i_ctime_ns) + CT_W'(i_margin_ns);
      if (same_cycle) begin
        deadline_a_r <= CT_W'(i_next_offset);
      end else if (following) begin
        deadline_a_r <= CT_W'(i_cycle_len) + CT_W'(i_next_offset);
      end else begin
        deadline_a_r <= '0;
      end
    end
    for (int k = 0; k < NUM_CANDIDATES; k++) begin
      if (i_candidate_valid[k]) begin
        wt_a_r[k] <= i_candidate_wt16[k][WT_W-1:4];
      end
    end
  end

  // STAGE B: END OF EACH CANDIDATE
  logic [NUM_CANDIDATES-1:0][CT_W-1:0] end_b_r;
  logic [          CT_W-1:0]           deadline_b_r;
  logic [            CT_W:0]           deadline_pi_b_r;
  logic                                near_b_r;
  logic                                inf_b_r;
  logic                                known_b_r;
  logic [NUM_CANDIDATES-1:0]           valid_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_b_r <= 1'b0;
      inf_b_r   <= 1'b0;
      valid_b_r <= '0;
    end else begin
      known_b_r <= known_a_r;
      inf_b_r   <= inf_a_r;
      valid_b_r <= valid_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CANDIDATES; k++) begin
      if (valid_a_r[k]) begin
        end_b_r[k] <= now_a_r + CT_W'(wt_a_r[k]);
      end
    end
    if (valid_a_r != '0) begin
      deadline_b_r    <= deadline_a_r;
      deadline_pi_b_r <= {1'b0, deadline_a_r} - (CT_W + 1)'(i_pi);
      near_b_r        <= (now_a_r <= i_corr_hi);
    end
  end

  // STAGE C: FIT
  logic [NUM_CANDIDATES-1:0] fit;
  logic [NUM_CANDIDATES-1:0] fit_c_r;
  logic [NUM_CANDIDATES-1:0] valid_c_r;

  // A step can land from the correction point to 320 ns after it. A frame pays Pi when the span
  // from the sample to its end meets that window, because a step after the sample still moves the
  // next instant closer.
  always_comb begin
    logic spans;

    spans = 1'b0;
    fit   = '0;
    for (int k = 0; k < NUM_CANDIDATES; k++) begin
      if (valid_b_r[k] && known_b_r) begin
        spans = i_corr_en && ((near_b_r && (end_b_r[k] >= i_corr)) || (end_b_r[k] >= i_corr_next));
        if (inf_b_r) begin
          fit[k] = 1'b1;
        end else if (spans) begin
          fit[k] = !deadline_pi_b_r[CT_W] && (end_b_r[k] <= deadline_pi_b_r[CT_W-1:0]);
        end else begin
          fit[k] = (end_b_r[k] <= deadline_b_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_c_r   <= '0;
      valid_c_r <= '0;
    end else begin
      fit_c_r   <= fit;
      valid_c_r <= valid_b_r;
    end
  end

  // STAGE D: FIRST FIT IN ORDER OF PREFERENCE
  logic                   choice_valid;
  logic [CANDIDATE_W-1:0] choice;
  logic                   pref_valid;
  logic [CANDIDATE_W-1:0] pref;

  always_comb begin
    choice_valid = 1'b0;
    choice       = '0;
    pref_valid   = 1'b0;
    pref         = '0;
    for (int k = NUM_CANDIDATES - 1; k >= 0; k--) begin
      if (fit_c_r[k]) begin
        choice_valid = 1'b1;
        choice       = CANDIDATE_W'(k);
      end
      if (valid_c_r[k]) begin
        pref_valid = 1'b1;
        pref       = CANDIDATE_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_choice_valid <= 1'b0;
      o_choice       <= '0;
      o_pref_valid   <= 1'b0;
      o_pref         <= '0;
    end else begin
      o_choice_valid <= choice_valid;
      o_choice       <= choice;
      o_pref_valid   <= pref_valid;
      o_pref         <= pref;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_choice_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_choice_valid |-> o_pref_valid && (o_pref <= o_choice))
  else $error("fl_egr_guard: choice is not a candidate");
`endif

endmodule
