// Release order and tracked-entry proof of fl_prot_order, bound into every instance.
module fl_prot_order_props
  import fl_prot_base_pkg::*;
#(
  parameter int N = ORDER_DEPTH,
  parameter int DW = 8,
  localparam int CW = $clog2(N + 1),
  localparam int IW = $clog2(N)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_flush,
  input logic [KEY_W-1:0] i_threshold,
  input logic             i_ins_valid,
  input logic [KEY_W-1:0] i_ins_key,
  input logic             i_mk_valid,
  input logic [KEY_W-1:0] i_mk_key,
  input logic             o_rel_valid,
  input logic [KEY_W-1:0] o_rel_key,
  input logic [DW-1:0]    o_rel_data,
  input logic [N-1:0]     valid_r,
  input logic [N-1:0]     due_r,
  input logic [N-1:0]     late_r,
  input logic [N-1:0][KEY_W-1:0] key_r,
  input logic [N-1:0][DW-1:0]    data_r,
  input logic [N-1:0][N-1:0]     before_r,
  input logic [KEY_W-1:0] threshold_r,
  input logic [CW-1:0]    count_r,
  input logic             stage_valid_r,
  input logic [IW-1:0]    stage_slot_r,
  input logic [KEY_W-1:0] stage_key_r,
  input logic             stage_late_r,
  input logic [N-1:0]     used,
  input logic [N-1:0]     pick,
  input logic             take,
  input logic [KEY_W-1:0] pick_key,
  input logic             insert,
  input logic [IW-1:0]    slot,
  input logic [KEY_W-1:0] ins_key,
  input logic             ins_late,
  input logic [DW-1:0]    ins_data
);

  // Keys are compared modulo 2^KEY_W. The environment keeps every live key
  // within 2^44 of the threshold, far inside the half range where the
  // comparison is exact.
  localparam logic [KEY_W-1:0] STEP = KEY_W'(1) << 40;
  localparam logic [KEY_W-1:0] WINDOW = KEY_W'(1) << 44;
  localparam logic [KEY_W-1:0] STALE = KEY_W'(1) << 45;

  function automatic logic key_le(logic [KEY_W-1:0] low, logic [KEY_W-1:0] high);
    logic [KEY_W-1:0] diff;
    diff = high - low;
    return !diff[KEY_W-1];
  endfunction

  function automatic logic place_le(logic [KEY_W:0] low, logic [KEY_W:0] high);
    logic [KEY_W:0] diff;
    diff = high - low;
    return !diff[KEY_W];
  endfunction

  function automatic logic near(logic [KEY_W-1:0] key, logic [KEY_W-1:0] level);
    return (key - level < WINDOW) || (level - key < WINDOW);
  endfunction

  function automatic int unsigned ones(logic [N-1:0] bits);
    int unsigned count;
    count = 0;
    for (int i = 0; i < N; i++) begin
      count += int'(bits[i]);
    end
    return count;
  endfunction

  // FLOOR AND LAST RELEASE
  // floor_r is the key of the last entry taken. It is forgotten once the
  // threshold is 2^45 past it, where modular order has no meaning.
  logic             floor_valid_r;
  logic [KEY_W-1:0] floor_r;
  logic             last_valid_r;
  logic [KEY_W-1:0] last_key_r;
  logic [KEY_W-1:0] threshold_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      floor_valid_r <= 1'b0;
      last_valid_r  <= 1'b0;
    end else begin
      if (take) begin
        floor_valid_r <= 1'b1;
      end else if (threshold_r - floor_r >= STALE) begin
        floor_valid_r <= 1'b0;
      end
      if (o_rel_valid) begin
        last_valid_r <= floor_valid_r;
      end else if (threshold_r - last_key_r >= STALE) begin
        last_valid_r <= 1'b0;
      end
    end
    if (take) begin
      floor_r <= pick_key;
    end
    if (o_rel_valid) begin
      last_key_r <= o_rel_key;
    end
    threshold_prev_r <= threshold_r;
  end

  // TRACKED ENTRY
`ifdef FORMAL
  (* anyseq *) wire choose;
`else
  logic choose;
  always_ff @(negedge i_clk) choose <= ($urandom_range(0, 3) == 0);
`endif

  logic             tracked_r;
  logic             out_r;
  logic [IW-1:0]    track_slot_r;
  logic [KEY_W-1:0] track_key_r;
  logic             track_late_r;
  logic [DW-1:0]    track_data_r;
  logic             track_take;

  assign track_take = tracked_r && take && pick[track_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tracked_r <= 1'b0;
      out_r     <= 1'b0;
    end else begin
      out_r <= track_take;
      if (track_take) begin
        tracked_r <= 1'b0;
      end else if (!tracked_r && insert && choose) begin
        tracked_r <= 1'b1;
      end
    end
    if (!tracked_r && insert && choose) begin
      track_slot_r <= slot;
      track_key_r  <= ins_key;
      track_late_r <= ins_late;
      track_data_r <= ins_data;
    end
  end

  // INVARIANTS
  // Entries in the placement stage are held but not yet ordered.
  logic [N-1:0] pair_ok;
  logic [N-1:0] entry_near;
  logic [N-1:0] entry_ok;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      pair_ok[i]    = 1'b1;
      entry_near[i] = 1'b1;
      entry_ok[i]   = 1'b1;
      if (valid_r[i]) begin
        for (int j = 0; j < N; j++) begin
          if (j != i && valid_r[j]) begin
            if (before_r[i][j] == before_r[j][i]) begin
              pair_ok[i] = 1'b0;
            end
            if (before_r[i][j] && !place_le({key_r[j], late_r[j]}, {key_r[i], late_r[i]})) begin
              pair_ok[i] = 1'b0;
            end
          end
        end
      end
      if (used[i]) begin
        if (!near(key_r[i], threshold_r)) begin
          entry_near[i] = 1'b0;
        end
        if (floor_valid_r && !key_le(floor_r, key_r[i])) begin
          entry_ok[i] = 1'b0;
        end
        if (due_r[i] && !key_le(key_r[i], threshold_prev_r)) begin
          entry_ok[i] = 1'b0;
        end
      end
    end
  end

  // The threshold history is complete two cycles after time zero
  logic [1:0] age_r = '0;

  always_ff @(posedge i_clk) begin
    if (age_r != 2'd2) begin
      age_r <= age_r + 1'b1;
    end
  end

  logic state_ok;

  assign state_ok = (age_r != 2'd2 || threshold_r - threshold_prev_r < STEP)
      && (!floor_valid_r || key_le(floor_r, threshold_prev_r))
      && (!o_rel_valid || (floor_valid_r && o_rel_key == floor_r))
      && (!last_valid_r || (floor_valid_r && key_le(last_key_r, floor_r)));

  // The staged entry sits in a slot of its own, written already, and is not
  // below anything that can still be released ahead of it.
  logic stage_ok;

  assign stage_ok = !stage_valid_r || ((IW + 1)'(stage_slot_r) < (IW + 1)'(N)
      && !valid_r[stage_slot_r] && key_r[stage_slot_r] == stage_key_r
      && late_r[stage_slot_r] == stage_late_r
      && (age_r != 2'd2 || key_le(threshold_prev_r, stage_key_r)));

  logic track_ok;

  assign track_ok = !tracked_r || ((IW + 1)'(track_slot_r) < (IW + 1)'(N)
      && used[track_slot_r] && key_r[track_slot_r] == track_key_r
      && late_r[track_slot_r] == track_late_r && data_r[track_slot_r] == track_data_r);

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ENVIRONMENT
  // The threshold never moves back. A record arrives before it is due, and no
  // entry is left 2^44 behind the threshold.
  m_step : assume property (@(posedge i_clk) init_r || i_threshold - threshold_r < STEP);
  m_record : assume property (@(posedge i_clk)
    !i_ins_valid || (i_ins_key - i_threshold - 1'b1 < STEP));
  m_marker_near : assume property (@(posedge i_clk) !i_mk_valid || near(i_mk_key, i_threshold));
  m_entries_near : assume property (@(posedge i_clk) entry_near == '1 || !i_rst_n);

  f_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_rel_valid && last_valid_r) || key_le(last_key_r, o_rel_key));
  f_one_pick : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick & (pick - 1'b1)) == '0);
  f_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == CW'(ones(used)) && count_r <= CW'(N));
  f_tracked_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok);
  f_tracked_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !out_r || (o_rel_valid && o_rel_key == track_key_r && o_rel_data == track_data_r));
  f_pairs : assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok == '1);
  f_state : assert property (@(posedge i_clk) disable iff (!i_rst_n) state_ok);
  f_entries : assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok == '1);
  f_stage : assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok);

  c_full_release : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    out_r && count_r == CW'(N - 1) && track_late_r);
  c_marker_floor : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    insert && !i_ins_valid && ins_key != i_mk_key && count_r != '0);

  // CONCURRENT FORM FOR SIMULATION
  // a_in_order and a_entries of the unit are the twins of the first three.
`else
  a_tracked_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok)
  else $error("fl_prot_order: tracked entry lost or changed");
  a_tracked_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_r |-> o_rel_valid && o_rel_key == track_key_r && o_rel_data == track_data_r)
  else $error("fl_prot_order: tracked entry released with other contents");
  a_pairs : assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok == '1)
  else $error("fl_prot_order: placement relation broken");
  a_state : assert property (@(posedge i_clk) disable iff (!i_rst_n) state_ok)
  else $error("fl_prot_order: floor or threshold history broken");
  a_entries : assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok == '1)
  else $error("fl_prot_order: entry below the last release or due too early");
  a_stage : assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok)
  else $error("fl_prot_order: staged entry lost or placed below a due entry");
`endif

endmodule

bind fl_prot_order fl_prot_order_props #(
  .N (N),
  .DW(DW)
) u_prot_order_props (.*);
