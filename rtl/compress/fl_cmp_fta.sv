// Fault-tolerant average of the sorted offsets and the compression point.
module fl_cmp_fta
  import fl_pkg::*;
#(
    parameter int NUM_PTS = 32,
    parameter int OFS_W   = 40,  // offsets in 2^-16 ns
    parameter int SPAN_W  = 35
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic        [        1:0]            i_f,
    input  logic        [ SPAN_W-1:0]            i_span,       // (f+1)P + Tco in ns
    input  logic                                 i_valid,
    input  logic        [NUM_PTS-1:0][OFS_W-1:0] i_sorted,
    input  fl_cmp_pcf_t                          i_pcf,        // tcp holds tp1 on the way in
    output logic                                 o_cmp_valid,
    output fl_cmp_pcf_t                          o_cmp
);

  localparam int IDX_W = $clog2(NUM_PTS);
  localparam int MID_LSB = OFS_W;  // first bit above the tcc sum
  localparam int TOP_LSB = MID_LSB + 32;

  logic [           4:0] valid_r;

  // SELECT s[d] AND s[k-1-d]
  logic [MEMB_CNT_W-1:0] last;
  logic [     IDX_W-1:0] half;
  logic [     IDX_W-1:0] low_idx;
  logic [     IDX_W-1:0] high_idx;

  assign last     = i_pcf.count - 1'b1;
  assign half     = IDX_W'(last >> 1);
  assign low_idx  = (half < IDX_W'(i_f)) ? half : IDX_W'(i_f);
  assign high_idx = IDX_W'(last) - low_idx;

  logic        [  OFS_W-1:0] low_r;
  logic        [  OFS_W-1:0] high_r;
  logic        [       31:0] base_mid_r;  // tp1 + span, bits 47:16
  logic                      base_carry_r;
  logic        [SPAN_W-33:0] span_top_r;
  fl_cmp_pcf_t               pcf1_r;

  always_ff @(posedge i_clk) begin
    low_r                      <= i_sorted[low_idx];
    high_r                     <= i_sorted[high_idx];
    {base_carry_r, base_mid_r} <= {1'b0, i_pcf.tcp[FRAC_W+:32]} + {1'b0, i_span[31:0]};
    span_top_r                 <= i_span[SPAN_W-1:32];
    pcf1_r                     <= i_pcf;
  end

  // TCC AND UPPER BASE
  logic        [OFS_W-1:0] tcc_r;
  fl_time_t                base_r;
  fl_cmp_pcf_t             pcf2_r;

  always_ff @(posedge i_clk) begin
    tcc_r <= OFS_W'(({1'b0, low_r} + {1'b0, high_r}) >> 1);
    base_r <= {
      pcf1_r.tcp[TIME_W-1:FRAC_W+32] + 32'(span_top_r) + 32'(base_carry_r),
      base_mid_r,
      pcf1_r.tcp[FRAC_W-1:0]
    };
    pcf2_r <= pcf1_r;
  end

  // ADD TCC, LOW PART
  logic        [       OFS_W-1:0] sum_lo_r;
  logic                           sum_lo_carry_r;
  logic        [TIME_W-1:MID_LSB] base_hi3_r;
  fl_cmp_pcf_t                    pcf3_r;

  always_ff @(posedge i_clk) begin
    {sum_lo_carry_r, sum_lo_r} <= {1'b0, base_r[MID_LSB-1:0]} + {1'b0, tcc_r};
    base_hi3_r                 <= base_r[TIME_W-1:MID_LSB];
    pcf3_r                     <= pcf2_r;
  end

  // CARRY INTO BITS 71:40
  logic        [            31:0] sum_mid_r;
  logic                           sum_mid_carry_r;
  logic        [TIME_W-1:TOP_LSB] base_top4_r;
  logic        [     MID_LSB-1:0] sum_lo4_r;
  fl_cmp_pcf_t                    pcf4_r;

  always_ff @(posedge i_clk) begin
    {sum_mid_carry_r, sum_mid_r} <= {1'b0, base_hi3_r[TOP_LSB-1:MID_LSB]} + 33'(sum_lo_carry_r);
    base_top4_r                  <= base_hi3_r[TIME_W-1:TOP_LSB];
    sum_lo4_r                    <= sum_lo_r;
    pcf4_r                       <= pcf3_r;
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    o_cmp     <= pcf4_r;
    o_cmp.tcp <= {base_top4_r + (TIME_W - TOP_LSB)'(sum_mid_carry_r), sum_mid_r, sum_lo4_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  assign o_cmp_valid = valid_r[4];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic no_point;
  logic pair_swapped;

  assign no_point = i_valid && (i_pcf.count == '0);
  assign pair_swapped = valid_r[0] && (low_r > high_r);

  a_fta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !no_point && !pair_swapped)
  else begin
    if ($sampled(no_point)) $error("fl_cmp_fta: process with no point");
    if ($sampled(pair_swapped)) $error("fl_cmp_fta: s[d] above s[k-1-d]");
  end
`endif

endmodule
