// FTA bound proof of fl_cmp_fta, bound into every instance.
module fl_cmp_fta_props
  import fl_pkg::*;
#(
  parameter int NUM_PTS = 32,
  parameter int OFS_W   = 40,
  parameter int SPAN_W  = 35,
  localparam int IDX_W = $clog2(NUM_PTS)
) (
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input logic        [        1:0]            i_f,
  input logic        [ SPAN_W-1:0]            i_span,
  input logic                                 i_valid,
  input logic        [NUM_PTS-1:0][OFS_W-1:0] i_sorted,
  input fl_cmp_pcf_t                          i_pcf,
  input logic                                 o_cmp_valid,
  input fl_cmp_pcf_t                          o_cmp
);

  localparam int STAGES = 5;

  // EXPECTED PAIR
  // d = min(f, (k-1)/2), taken from the sorted points independently of the unit.
  logic [MEMB_CNT_W-1:0] last;
  logic [MEMB_CNT_W-1:0] half;
  logic [MEMB_CNT_W-1:0] depth;
  logic [OFS_W-1:0]      low;
  logic [OFS_W-1:0]      high;
  logic                  sorted;

  assign last  = i_pcf.count - 1'b1;
  assign half  = last >> 1;
  assign depth = (half < MEMB_CNT_W'(i_f)) ? half : MEMB_CNT_W'(i_f);
  assign low   = i_sorted[depth[IDX_W-1:0]];
  assign high  = i_sorted[IDX_W'(last - depth)];

  always_comb begin
    sorted = 1'b1;
    for (int i = 1; i < NUM_PTS; i++) begin
      if (i_sorted[i] < i_sorted[i-1]) begin
        sorted = 1'b0;
      end
    end
  end

  // SHADOW PIPELINE
  typedef struct packed {
    logic [OFS_W-1:0]  low;
    logic [OFS_W-1:0]  high;
    fl_time_t          base;  // tp1 + span
    fl_cmp_pcf_t       pcf;
  } shadow_t;

  shadow_t [STAGES-1:0] shadow_r;
  shadow_t              out;

  assign out = shadow_r[STAGES-1];

  always_ff @(posedge i_clk) begin
    shadow_r[0] <= '{
      low: low,
      high: high,
      base: i_pcf.tcp + (fl_time_t'(i_span) << FRAC_W),
      pcf: i_pcf
    };
    for (int s = 1; s < STAGES; s++) begin
      shadow_r[s] <= shadow_r[s-1];
    end
  end

  // RESULT AGAINST THE PAIR
  fl_time_t         rel;
  logic [OFS_W-1:0] tcc;
  logic             bound_ok;
  logic             fields_ok;

  assign rel = o_cmp.tcp - out.base;
  assign tcc = rel[OFS_W-1:0];
  assign bound_ok = ((rel >> OFS_W) == '0) && (out.low <= tcc) && (tcc <= out.high);
  assign fields_ok = (o_cmp.pcf_type == out.pcf.pcf_type)
      && (o_cmp.cycle == out.pcf.cycle)
      && (o_cmp.membership == out.pcf.membership)
      && (o_cmp.cluster_time == out.pcf.cluster_time)
      && (o_cmp.count == out.pcf.count);

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // The sorter hands over k points in ascending order, empty ones last.
  m_sorted : assume property (@(posedge i_clk) !i_valid || sorted);
  m_count : assume property (@(posedge i_clk)
    !i_valid || (i_pcf.count != '0 && i_pcf.count <= MEMB_CNT_W'(NUM_PTS)));

  f_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cmp_valid || bound_ok);
  f_fields : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cmp_valid || fields_ok);
  c_spread : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmp_valid && out.low != out.high
    && out.pcf.count == MEMB_CNT_W'(NUM_PTS));

  // CONCURRENT FORM FOR SIMULATION
`else
  m_sorted : assume property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> sorted)
  else $error("fl_cmp_fta: points not in ascending order");
  m_count : assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_pcf.count != '0 && i_pcf.count <= MEMB_CNT_W'(NUM_PTS))
  else $error("fl_cmp_fta: point count out of range");
  a_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmp_valid |-> bound_ok)
  else $error("fl_cmp_fta: tcc outside s[d] and s[k-1-d]");
  a_fields : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmp_valid |-> fields_ok)
  else $error("fl_cmp_fta: PCF fields changed on the way through");
`endif

endmodule

bind fl_cmp_fta fl_cmp_fta_props #(
  .NUM_PTS(NUM_PTS),
  .OFS_W (OFS_W),
  .SPAN_W(SPAN_W)
) u_cmp_fta_props (.*);
