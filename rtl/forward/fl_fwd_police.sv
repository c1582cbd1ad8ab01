// GCRA policers with the TAT in a 1R1W RAM, updated through a bypassed pipeline.
module fl_fwd_police
  import fl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SWEEP
    input logic                 i_init_we,
    input logic [POL_IDX_W-1:0] i_init_addr,

    // OPERATION, STAGE 2
    input logic                 i_valid,
    input logic [POL_IDX_W-1:0] i_policer,
    input logic [     NS_W-1:0] i_time,
    input logic [         31:0] i_limit,
    input logic [         31:0] i_incr,

    // RESULT, STAGE 4
    output logic o_conform
);

  localparam int HALF_W = NS_W / 2;

  typedef logic [HALF_W-1:0] half_t;

  // STAGE 2 LOW HALVES
  half_t bound_lo;
  half_t next_lo;
  logic  bound_carry;
  logic  next_carry;

  assign {bound_carry, bound_lo} = {1'b0, i_time[HALF_W-1:0]} + {1'b0, i_limit};
  assign {next_carry, next_lo}   = {1'b0, i_time[HALF_W-1:0]} + {1'b0, i_incr};

  logic [     NS_W-1:0] tat_rdata;
  logic                 tat_we;
  logic [POL_IDX_W-1:0] tat_waddr;
  logic [     NS_W-1:0] tat_wdata;

  fl_ram_1r1w #(
      .DEPTH(NUM_POLICERS),
      .WIDTH(NS_W)
  ) u_tat_ram (
      .i_clk    (i_clk),
      .i_wr_en  (tat_we),
      .i_wr_addr(tat_waddr),
      .i_wr_data(tat_wdata),
      .i_rd_en  (i_valid),
      .i_rd_addr(i_policer),
      .o_rd_data(tat_rdata)
  );

  // STAGE 3 HIGH HALVES AND BYPASS SELECT
  logic                  s3_valid_r;
  logic  [POL_IDX_W-1:0] s3_policer_r;
  logic  [     NS_W-1:0] s3_time_r;
  half_t                 s3_incr_r;
  half_t                 s3_bound_lo_r;
  half_t                 s3_next_lo_r;
  logic                  s3_bound_carry_r;
  logic                  s3_next_carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_policer_r     <= i_policer;
    s3_time_r        <= i_time;
    s3_incr_r        <= i_incr;
    s3_bound_lo_r    <= bound_lo;
    s3_next_lo_r     <= next_lo;
    s3_bound_carry_r <= bound_carry;
    s3_next_carry_r  <= next_carry;
  end

  half_t bound_hi;
  half_t next_hi;

  assign bound_hi = s3_time_r[NS_W-1:HALF_W] + half_t'(s3_bound_carry_r);
  assign next_hi  = s3_time_r[NS_W-1:HALF_W] + half_t'(s3_next_carry_r);

  // STAGE 4 GCRA UPDATE
  logic                  s4_valid_r;
  logic  [POL_IDX_W-1:0] s4_policer_r;
  logic  [     NS_W-1:0] s4_time_r;
  logic  [     NS_W-1:0] s4_bound_r;  // t + LIMIT
  logic  [     NS_W-1:0] s4_next_r;  // t + INCR
  half_t                 s4_incr_r;
  logic  [     NS_W-1:0] s4_tat_ram_r;
  logic                  s4_hit5_r;
  logic                  s4_hit6_r;
  logic                  s4_hit7_r;

  // Stage 5 writes the RAM, stages 6 and 7 are kept for the bypass
  logic                  s5_valid_r;
  logic  [POL_IDX_W-1:0] s5_policer_r;
  logic  [     NS_W-1:0] s5_tat_r;
  logic                  s6_valid_r;
  logic  [POL_IDX_W-1:0] s6_policer_r;
  logic  [     NS_W-1:0] s6_tat_r;
  logic  [     NS_W-1:0] s7_tat_r;

  // An operation reads the RAM in stage 2 but sees only writes made before that cycle, so the
  // three operations ahead of it, whose writes it cannot see, are bypassed from stages 5 to 7.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_hit5_r  <= 1'b0;
      s4_hit6_r  <= 1'b0;
      s4_hit7_r  <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_hit5_r  <= s4_valid_r && (s4_policer_r == s3_policer_r);
      s4_hit6_r  <= s5_valid_r && (s5_policer_r == s3_policer_r);
      s4_hit7_r  <= s6_valid_r && (s6_policer_r == s3_policer_r);
    end
  end

  always_ff @(posedge i_clk) begin
    s4_policer_r <= s3_policer_r;
    s4_time_r    <= s3_time_r;
    s4_bound_r   <= {bound_hi, s3_bound_lo_r};
    s4_next_r    <= {next_hi, s3_next_lo_r};
    s4_incr_r    <= s3_incr_r;
    s4_tat_ram_r <= tat_rdata;
  end

  logic  [NS_W-1:0] tat;
  half_t            tat_hi;
  half_t            tat_lo;
  half_t            tat_hi_inc;
  half_t            tat_sum_lo;
  logic             tat_carry;
  logic             within_bound;
  logic             not_before;
  logic  [NS_W-1:0] tat_advanced;
  logic  [NS_W-1:0] tat_nxt;

  always_comb begin
    if (s4_hit5_r) begin
      tat = s5_tat_r;
    end else if (s4_hit6_r) begin
      tat = s6_tat_r;
    end else if (s4_hit7_r) begin
      tat = s7_tat_r;
    end else begin
      tat = s4_tat_ram_r;
    end
  end

  assign {tat_hi, tat_lo} = tat;

  // Each compare is two 32-bit halves side by side. The add and the increment run in parallel
  // with them and are picked afterwards, so the loop back from stage 5 is one 32-bit carry chain.
  assign within_bound = (tat_hi < s4_bound_r[NS_W-1:HALF_W]) ||
      ((tat_hi == s4_bound_r[NS_W-1:HALF_W]) && (tat_lo <= s4_bound_r[HALF_W-1:0]));
  assign not_before = (tat_hi > s4_time_r[NS_W-1:HALF_W]) ||
      ((tat_hi == s4_time_r[NS_W-1:HALF_W]) && (tat_lo >= s4_time_r[HALF_W-1:0]));

  assign {tat_carry, tat_sum_lo} = {1'b0, tat_lo} + {1'b0, s4_incr_r};
  assign tat_hi_inc = tat_hi + 1'b1;

  assign tat_advanced = not_before ? {(tat_carry ? tat_hi_inc : tat_hi), tat_sum_lo} : s4_next_r;
  assign tat_nxt = within_bound ? tat_advanced : tat;
  assign o_conform = within_bound;

  // STAGES 5 TO 7
  // Stage 7 keeps only the value, because its match is taken from stage 6 a cycle earlier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_policer_r <= s4_policer_r;
    s5_tat_r     <= tat_nxt;
    s6_policer_r <= s5_policer_r;
    s6_tat_r     <= s5_tat_r;
    s7_tat_r     <= s6_tat_r;
  end

  // TAT WRITE
  assign tat_we    = i_init_we || s5_valid_r;
  assign tat_waddr = i_init_we ? i_init_addr : s5_policer_r;
  assign tat_wdata = i_init_we ? '0 : s5_tat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A conforming frame leaves TAT above its own arrival time. Stage 4 is kept for that
  // rule, so that it is checked in stage 5 by the single assertion of the module.
  logic            advance_due_r;
  logic [NS_W-1:0] advance_time_r;
  logic            advance_free_r;  // zero increment

  always_ff @(posedge i_clk) begin
    advance_due_r  <= i_rst_n && s4_valid_r && within_bound;
    advance_time_r <= s4_time_r;
    advance_free_r <= (s4_incr_r == '0);
  end

  logic write_twice;
  logic sweep_op;
  logic tat_stuck;

  assign write_twice = i_init_we && s5_valid_r;
  assign sweep_op = i_init_we && i_valid;
  assign tat_stuck = advance_due_r && !(s5_tat_r > advance_time_r) && !advance_free_r;

  a_police :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_twice || sweep_op || tat_stuck))
  else begin
    if ($sampled(write_twice)) $error("fl_fwd_police: TAT write port used twice in a cycle");
    if ($sampled(sweep_op)) $error("fl_fwd_police: policer operation during the sweep");
    if ($sampled(tat_stuck)) $error("fl_fwd_police: conforming update did not advance TAT");
  end
`endif

endmodule
