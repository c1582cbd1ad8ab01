// Occupancy proof of fl_prot_permq, bound into the permanence queue.
module fl_prot_permq_props
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
#(
  localparam int N = ORDER_DEPTH,
  localparam int ITEM_W = $bits(fl_prot_item_t)
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [PQ_CNT_W-1:0]                port_limit,
  input logic                               marker_valid,
  input logic                               marker_bit,
  input logic [PQ_CNT_W-1:0]                rec_count_r,
  input logic [NUM_PORTS-1:0][PQ_CNT_W-1:0] port_count_r,
  input logic                               rec_ins,
  input logic                               order_ready,
  input logic [2:0]                         stage_marker,
  input logic                               o_rel_valid,
  input fl_prot_item_t                      o_rel_item,
  input logic [N-1:0]                       order_valid,
  input logic [N-1:0]                       order_used,
  input logic [N-1:0]                       order_late,
  input logic [N-1:0][N-1:0]                order_before,
  input logic [N-1:0][ITEM_W-1:0]           order_data
);

  // RECORDS HELD
  // Every record in the ordered set or on the release output is counted once,
  // in the total and in the count of its ingress port.
  logic [N:0]                  is_record;
  logic [NUM_PORTS-1:0][N:0]   on_port;
  logic [N-1:0]                is_marker;
  logic [7:0]                  held;
  logic [NUM_PORTS-1:0][7:0]   held_port;
  logic [7:0]                  markers;
  logic                        pairs_ok;
  logic                        kinds_ok;

  function automatic logic [7:0] ones(logic [N:0] bits);
    logic [7:0] count;
    count = '0;
    for (int i = 0; i <= N; i++) begin
      count = count + 8'(bits[i]);
    end
    return count;
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) begin
      fl_prot_item_t item;
      item         = fl_prot_item_t'(order_data[i]);
      is_record[i] = order_used[i] && !item.marker;
      is_marker[i] = order_used[i] && item.marker;
      for (int p = 0; p < NUM_PORTS; p++) begin
        on_port[p][i] = is_record[i] && item.port == PORT_W'(p);
      end
    end
    is_record[N] = o_rel_valid && !o_rel_item.marker;
    for (int p = 0; p < NUM_PORTS; p++) begin
      on_port[p][N] = is_record[N] && o_rel_item.port == PORT_W'(p);
      held_port[p]  = ones(on_port[p]);
    end
    held    = ones(is_record);
    markers = ones({1'b0, is_marker});
  end

  // The set knows its marker by the late flag it was placed with
  assign kinds_ok = (is_marker == (order_used & order_late));

  // At most one valid entry has no valid entry ahead of it
  always_comb begin
    pairs_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (order_valid[i] && order_valid[j] && order_before[i][j] == order_before[j][i]) begin
          pairs_ok = 1'b0;
        end
      end
    end
  end

  logic [PQ_CNT_W-1:0] limit_r;

  always_ff @(posedge i_clk) begin
    limit_r <= port_limit;
  end

  logic ports_ok;

  always_comb begin
    ports_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_count_r[p] > port_limit || 8'(port_count_r[p]) != held_port[p]) begin
        ports_ok = 1'b0;
      end
    end
  end

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ENVIRONMENT
  // The marker item carries its marker flag and the port limit is set before
  // the engine runs. Markers are offered at any time, the set itself holds
  // back a second one.
  m_marker : assume property (@(posedge i_clk) !marker_valid || marker_bit);
  m_limit : assume property (@(posedge i_clk) init_r || port_limit == limit_r);

  f_depth : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_count_r <= PQ_CNT_W'(PQ_DEPTH) && 8'(rec_count_r) == held);
  f_port_limit : assert property (@(posedge i_clk) disable iff (!i_rst_n) ports_ok);
  f_pairs : assert property (@(posedge i_clk) disable iff (!i_rst_n) pairs_ok);
  f_kinds : assert property (@(posedge i_clk) disable iff (!i_rst_n) kinds_ok);
  f_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    markers <= 8'd1 && stage_marker == '0 && (!rec_ins || order_ready));

  c_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_count_r == PQ_CNT_W'(PQ_DEPTH) && o_rel_valid && markers != '0);
  c_port_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_ins && port_count_r[0] == port_limit - 1'b1 && port_limit < PQ_CNT_W'(PQ_DEPTH)
    && port_limit != '0);

  // CONCURRENT FORM FOR SIMULATION
  // a_insert of the unit covers the last term of f_slot.
`else
  a_depth : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_count_r <= PQ_CNT_W'(PQ_DEPTH) && 8'(rec_count_r) == held)
  else $error("fl_prot_permq: record count %0d against %0d held", rec_count_r, held);
  a_port_limit : assert property (@(posedge i_clk) disable iff (!i_rst_n) ports_ok)
  else $error("fl_prot_permq: port count above its limit or out of step");
  a_pairs : assert property (@(posedge i_clk) disable iff (!i_rst_n) pairs_ok)
  else $error("fl_prot_permq: two entries of the ordered set without an order");
  a_kinds : assert property (@(posedge i_clk) disable iff (!i_rst_n) kinds_ok)
  else $error("fl_prot_permq: marker flag and late flag of an entry differ");
  a_markers : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    markers <= 8'd1 && stage_marker == '0)
  else $error("fl_prot_permq: %0d markers in the ordered set", markers);
`endif

endmodule

bind fl_prot_permq fl_prot_permq_props u_permq_props (
  .port_limit  (i_cfg.pq_port_limit),
  .marker_valid(i_marker_valid),
  .marker_bit  (i_marker_item.marker),
  .stage_marker({p2_valid_r && p2_item_r.marker, p1_valid_r && p1_item_r.marker,
                 p0_valid_r && p0_item_r.marker}),
  .order_valid (u_order.valid_r),
  .order_used  (u_order.used),
  .order_late  (u_order.late_r),
  .order_before(u_order.before_r),
  .order_data  (u_order.data_r),
  .*
);
