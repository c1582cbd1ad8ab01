// Compression engine of the compression master.
module fl_compress
  import fl_pkg::*;
#(
    // Points a process can hold, a power of two from 2 to NUM_SM because of the
    // sorting network. A process must never collect more points than this, so
    // values below NUM_SM are only for layout trials of the unit alone.
    parameter int NUM_PTS = NUM_SM
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the unit reads only its own fields of the shared configuration
    input  fl_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fl_time_t                   i_free_time,
    input  logic                       i_synced,
    input  logic         [CYCLE_W-1:0] i_cycle,
    input  logic                       i_rec_valid,
    input  fl_perm_rec_t               i_rec,
    output logic                       o_cmp_valid,
    output fl_cmp_pcf_t                o_cmp,
    output fl_drop_ev_t                o_drop
);

  // Latency: o_cmp_valid is high 14 cycles after the cycle of a close decision.
  // The sorter takes one closed slot a cycle, so of four processes that close
  // together the last pulse comes 17 cycles after the close. A timer close is
  // decided 3 cycles after i_free_time first reaches the window end +
  // PERM_LAG_NS + CLOSE_MARGIN_NS, so the pulse follows that cycle by at most
  // 20 cycles, against the 67 that TCO_MIN_NS leaves before tcp.

  localparam int PT_IDX_W = $clog2(NUM_PTS);
  localparam int OFS_W = 40;  // point offset from tp1, 2^-16 ns
  localparam int DIFF_W = 48;  // time differences, 32.16 ns
  localparam int HALF_W = 24;
  localparam int EDGE_W = 34;  // window edges, ns
  localparam int SPAN_W = 35;  // (f+1)P + Tco, ns
  localparam int KEY_W = 4 + CYCLE_W + 64;
  localparam int NUM_WIN = MAX_F + 1;
  localparam int WIN_W = 2;
  localparam int NUM_BASES = NUM_PROC + 2;
  localparam int AHEAD1 = NUM_PROC;  // element one stage ahead
  localparam int AHEAD2 = NUM_PROC + 1;  // element two stages ahead
  localparam logic [EDGE_W-1:0] CLOSE_LAG = EDGE_W'(PERM_LAG_NS + CLOSE_MARGIN_NS);

  // Pipeline element: a record, or a timer probe carrying the free-running time
  typedef struct packed {
    fl_time_t            tp;
    logic [KEY_W-1:0]    key;
    logic [NUM_SM-1:0]   memb;
    logic [SM_IDX_W-1:0] bit_index;
    logic [PORT_W-1:0]   port;
    logic [VL_IDX_W-1:0] vl_idx;
  } elem_t;

  function automatic logic [NUM_PROC-1:0] lowest(logic [NUM_PROC-1:0] req);
    return req & (~req + 1'b1);
  endfunction

  // CONFIGURATION COPIES
  logic [        1:0]             f_r;
  logic [NUM_WIN-1:0][EDGE_W-1:0] edge_rec_r;
  logic [NUM_WIN-1:0][EDGE_W-1:0] edge_probe_r;
  logic [ SPAN_W-1:0]             span_r;

  always_ff @(posedge i_clk) begin
    f_r           <= (i_cfg.f > 2'(MAX_F)) ? 2'(MAX_F) : i_cfg.f;
    edge_rec_r[0] <= EDGE_W'(i_cfg.obs_window);
    edge_rec_r[1] <= EDGE_W'({i_cfg.obs_window, 1'b0});
    edge_rec_r[2] <= EDGE_W'(i_cfg.obs_window) + EDGE_W'({i_cfg.obs_window, 1'b0});
    for (int w = 0; w < NUM_WIN; w++) begin
      edge_probe_r[w] <= edge_rec_r[w] + CLOSE_LAG;
    end
    span_r <= SPAN_W'(edge_rec_r[f_r]) + SPAN_W'(i_cfg.tco);
  end

  // SLOT STATE
  logic [NUM_PROC-1:0] live_r;  // collecting
  logic [NUM_PROC-1:0] pend_r;  // closed, waiting for the sorter
  logic [NUM_PROC-1:0][NUM_PROC-1:0] ahead_r;  // [j][k]: pending k closed before j
  logic [NUM_PROC-1:0][WIN_W-1:0] win_r;  // current window, from 0
  logic [NUM_PROC-1:0][MEMB_CNT_W-1:0] cnt_r;
  logic [NUM_PROC-1:0] got_r;  // current window holds a point
  logic [NUM_PROC-1:0] open_last_r;  // opened in the previous cycle
  fl_time_t [NUM_PROC-1:0] tp1_r;
  logic [NUM_PROC-1:0][KEY_W-1:0] key_r;
  logic [NUM_PROC-1:0][NUM_SM-1:0] memb_r;
  logic [NUM_PROC-1:0][SM_IDX_W-1:0] opener_r;
  logic [NUM_PROC-1:0][NUM_PTS-1:0][OFS_W-1:0] pts_r;
  logic [NUM_PROC-1:0][NUM_PTS-1:0] pt_valid_r;

  // INPUT FILTER
  logic role_ok;
  logic type_ok;
  logic single_bit;
  logic [CLUSTER_LEN_W-1:0] cycle_inc;
  logic [CYCLE_W-1:0] next_cycle;
  logic cycle_ok;
  logic accept;
  logic [SM_IDX_W-1:0] bit_index;

  assign role_ok = (i_cfg.role == ROLE_CM) && i_cfg.engine_en;
  assign type_ok = (i_rec.pcf_type == PCF_TYPE_IN) || (i_rec.pcf_type == PCF_TYPE_CA);
  assign single_bit = (i_rec.membership != '0)
      && ((i_rec.membership & (i_rec.membership - 1'b1)) == '0);
  assign cycle_inc = CLUSTER_LEN_W'(i_cycle) + 1'b1;
  assign next_cycle = (cycle_inc == i_cfg.cluster_len) ? '0 : cycle_inc[CYCLE_W-1:0];
  assign cycle_ok = (i_rec.cycle == i_cycle) || (i_rec.cycle == next_cycle);
  assign accept = i_rec_valid && role_ok && type_ok && single_bit
      && !(i_synced && (i_rec.pcf_type == PCF_TYPE_IN) && !cycle_ok);

  always_comb begin
    bit_index = '0;
    for (int i = 0; i < NUM_SM; i++) begin
      if (i_rec.membership[i]) begin
        bit_index = SM_IDX_W'(i);
      end
    end
  end

  // STAGE 0: RECORD OR PROBE
  // A cycle without an accepted record carries a probe at the current time,
  // which closes windows on the timer in order with the records.
  logic  e0_rec_r;
  elem_t e0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_rec_r <= 1'b0;
    end else begin
      e0_rec_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    e0_r.tp        <= accept ? i_rec.tp : i_free_time;
    e0_r.key       <= {i_rec.pcf_type, i_rec.cycle, i_rec.cluster_time};
    e0_r.memb      <= i_rec.membership;
    e0_r.bit_index <= bit_index;
    e0_r.port      <= i_rec.port;
    e0_r.vl_idx    <= i_rec.vl_idx;
  end

  // STAGE 1: SPLIT DIFFERENCES
  // The element is compared with every slot's tp1 and with the two elements
  // ahead, since either may open a slot before this one reaches the decision.
  logic                              e1_rec_r;
  elem_t                             e1_r;
  logic  [NUM_BASES-1:0][DIFF_W-1:0] base;
  logic  [NUM_BASES-1:0][HALF_W-1:0] e1_lo_r;
  logic  [NUM_BASES-1:0]             e1_borrow_r;
  logic  [NUM_BASES-1:0][HALF_W-1:0] e1_hi_r;
  logic  [NUM_BASES-1:0][HALF_W-1:0] e1_hi_dec_r;
  logic                              e2_rec_r;
  elem_t                             e2_r;

  always_comb begin
    for (int j = 0; j < NUM_PROC; j++) begin
      base[j] = tp1_r[j][DIFF_W-1:0];
    end
    base[AHEAD1] = e1_r.tp[DIFF_W-1:0];
    base[AHEAD2] = e2_r.tp[DIFF_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_rec_r <= 1'b0;
    end else begin
      e1_rec_r <= e0_rec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_r <= e0_r;
    for (int b = 0; b < NUM_BASES; b++) begin
      {e1_borrow_r[b], e1_lo_r[b]} <= {1'b0, e0_r.tp[HALF_W-1:0]} - {1'b0, base[b][HALF_W-1:0]};
      e1_hi_r[b]                   <= e0_r.tp[DIFF_W-1:HALF_W] - base[b][DIFF_W-1:HALF_W];
      e1_hi_dec_r[b]               <= e0_r.tp[DIFF_W-1:HALF_W] + ~base[b][DIFF_W-1:HALF_W];
    end
  end

  // STAGE 2: WINDOW EDGE COMPARES
  // Index AHEAD1 holds the compares against the element one stage ahead.
  logic [ NUM_PROC:0][ DIFF_W-1:0] diff;
  logic [NUM_WIN-1:0][ EDGE_W-1:0] edges;
  logic [ NUM_PROC:0][NUM_WIN-1:0] e2_ge_r;
  logic [ NUM_PROC:0][  OFS_W-1:0] e2_ofs_r;

  assign edges = e1_rec_r ? edge_rec_r : edge_probe_r;

  always_comb begin
    for (int j = 0; j <= NUM_PROC; j++) begin
      int src;
      src = j;
      if (j < NUM_PROC && open_last_r[j]) begin
        src = AHEAD2;
      end
      diff[j] = {e1_borrow_r[src] ? e1_hi_dec_r[src] : e1_hi_r[src], e1_lo_r[src]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_rec_r <= 1'b0;
    end else begin
      e2_rec_r <= e1_rec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e2_r <= e1_r;
    for (int j = 0; j <= NUM_PROC; j++) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        e2_ge_r[j][w] <= !diff[j][DIFF_W-1] && (EDGE_W'(diff[j][DIFF_W-2:FRAC_W]) >= edges[w]);
      end
      e2_ofs_r[j] <= diff[j][OFS_W-1:0];
    end
  end

  // STAGE 3: DECISION
  // Window ends are decided before the element is placed. A closed slot that
  // does not enter the sorter at once stays pending for up to three cycles.
  // The sorter takes a slot in each of them and at most one slot opens a
  // cycle, so a record finds a slot whenever one is idle or closing.
  logic [NUM_PROC-1:0][NUM_WIN-1:0] ge;
  logic [NUM_PROC-1:0][  OFS_W-1:0] ofs;
  logic [NUM_PROC-1:0]              advance;
  logic [NUM_PROC-1:0]              close;
  logic [NUM_PROC-1:0]              stay;
  logic [NUM_PROC-1:0]              match;
  logic [NUM_PROC-1:0]              join_pt;
  logic [NUM_PROC-1:0]              bit_busy;
  logic [NUM_PROC-1:0]              drain_sel;
  logic [NUM_PROC-1:0]              oldest;
  logic [NUM_PROC-1:0]              enter;
  logic [NUM_PROC-1:0]              avail;
  logic [NUM_PROC-1:0]              open_sel;
  logic                             need_open;
  logic                             drop;

  always_comb begin
    for (int j = 0; j < NUM_PROC; j++) begin
      logic [NUM_WIN:0] ge_ext;
      logic             past_cur;
      logic             past_next;
      logic             can_advance;
      ge[j]       = open_last_r[j] ? e2_ge_r[AHEAD1] : e2_ge_r[j];
      ofs[j]      = open_last_r[j] ? e2_ofs_r[AHEAD1] : e2_ofs_r[j];
      ge_ext      = {1'b1, ge[j]};
      past_cur    = ge_ext[win_r[j]];
      past_next   = ge_ext[win_r[j]+1'b1];
      can_advance = (win_r[j] < f_r) && ((win_r[j] == '0) ? (cnt_r[j] >= 2) : got_r[j]);
      advance[j]  = live_r[j] && past_cur && can_advance && !past_next;
      close[j]    = live_r[j] && past_cur && !(can_advance && !past_next);
      stay[j]     = live_r[j] && !close[j];
      match[j]    = e2_rec_r && stay[j] && (key_r[j] == e2_r.key);
      join_pt[j]  = match[j] && ((memb_r[j] & e2_r.memb) == '0);
      bit_busy[j] = stay[j] && (opener_r[j] == e2_r.bit_index);
    end
    for (int j = 0; j < NUM_PROC; j++) begin
      oldest[j] = pend_r[j] && ((ahead_r[j] & pend_r) == '0);
    end
    drain_sel = (pend_r != '0) ? lowest(oldest) : lowest(close);
    enter     = close & ~drain_sel;
    avail     = (~live_r & ~pend_r) | drain_sel;
    need_open = e2_rec_r && (match == '0);
    open_sel  = (need_open && (bit_busy == '0)) ? lowest(avail) : '0;
    drop      = need_open && (open_sel == '0);
  end

  // SLOT UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      pend_r      <= '0;
      win_r       <= '0;
      cnt_r       <= '0;
      got_r       <= '0;
      open_last_r <= '0;
    end else begin
      open_last_r <= open_sel;
      for (int j = 0; j < NUM_PROC; j++) begin
        if (open_sel[j]) begin
          live_r[j] <= 1'b1;
          pend_r[j] <= 1'b0;
          win_r[j]  <= '0;
          cnt_r[j]  <= MEMB_CNT_W'(1);
          got_r[j]  <= 1'b1;
        end else if (close[j]) begin
          live_r[j] <= 1'b0;
          pend_r[j] <= !drain_sel[j];
        end else begin
          if (drain_sel[j]) begin
            pend_r[j] <= 1'b0;
          end
          if (advance[j]) begin
            win_r[j] <= win_r[j] + 1'b1;
            got_r[j] <= 1'b0;
          end
          if (join_pt[j]) begin
            cnt_r[j] <= cnt_r[j] + 1'b1;
            got_r[j] <= 1'b1;
          end
        end
      end
    end
  end

  // CLOSE ORDER
  // Pending slots drain oldest first, and slots that close together in slot
  // order, so a process never waits behind one that closed after it. The
  // latency figure above depends on this.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_PROC; j++) begin
      if (enter[j]) begin
        ahead_r[j] <= (pend_r & ~drain_sel) | (enter & NUM_PROC'((1 << j) - 1));
      end else begin
        ahead_r[j] <= ahead_r[j] & ~enter;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_PROC; j++) begin
      if (open_sel[j]) begin
        tp1_r[j]      <= e2_r.tp;
        key_r[j]      <= e2_r.key;
        memb_r[j]     <= e2_r.memb;
        opener_r[j]   <= e2_r.bit_index;
        pts_r[j][0]   <= '0;
        pt_valid_r[j] <= NUM_PTS'(1);
      end else if (join_pt[j]) begin
        memb_r[j]                             <= memb_r[j] | e2_r.memb;
        pts_r[j][cnt_r[j][PT_IDX_W-1:0]]      <= ofs[j];
        pt_valid_r[j][cnt_r[j][PT_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // DROP EVENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop <= '0;
    end else begin
      o_drop.valid    <= drop;
      o_drop.port     <= e2_r.port;
      o_drop.reason   <= DROP_NO_PROCESS;
      o_drop.vl_known <= 1'b1;
      o_drop.vl_idx   <= e2_r.vl_idx;
    end
  end

  // SORTER FEED
  // Empty inputs are all ones so that they sort last. The tag carries tp1 in
  // its tcp field until the FTA stage adds the span and tcc.
  logic                                 sort_valid;
  logic        [NUM_PTS-1:0][OFS_W-1:0] sort_data;
  fl_cmp_pcf_t                          sort_tag;
  logic                                 sorted_valid;
  logic        [NUM_PTS-1:0][OFS_W-1:0] sorted_data;
  fl_cmp_pcf_t                          sorted_tag;

  assign sort_valid = (drain_sel != '0);

  always_comb begin
    sort_data = '1;
    sort_tag  = '0;
    for (int j = 0; j < NUM_PROC; j++) begin
      if (drain_sel[j]) begin
        for (int i = 0; i < NUM_PTS; i++) begin
          sort_data[i] = pt_valid_r[j][i] ? pts_r[j][i] : '1;
        end
        sort_tag.pcf_type     = key_r[j][KEY_W-1-:4];
        sort_tag.cycle        = key_r[j][64+:CYCLE_W];
        sort_tag.cluster_time = key_r[j][63:0];
        sort_tag.membership   = memb_r[j];
        sort_tag.count        = cnt_r[j];
        sort_tag.tcp          = tp1_r[j];
      end
    end
  end

  fl_cmp_sorter #(
      .NUM  (NUM_PTS),
      .WIDTH(OFS_W),
      .TAG_W($bits(fl_cmp_pcf_t))
  ) u_sorter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sort_valid),
      .i_data (sort_data),
      .i_tag  (sort_tag),
      .o_valid(sorted_valid),
      .o_data (sorted_data),
      .o_tag  (sorted_tag)
  );

  // FTA AND COMPRESSION POINT
  fl_cmp_fta #(
      .NUM_PTS(NUM_PTS),
      .OFS_W  (OFS_W),
      .SPAN_W (SPAN_W)
  ) u_fta (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_f        (f_r),
      .i_span     (span_r),
      .i_valid    (sorted_valid),
      .i_sorted   (sorted_data),
      .i_pcf      (sorted_tag),
      .o_cmp_valid(o_cmp_valid),
      .o_cmp      (o_cmp)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every rule is a fault signal, and all of them share the single assertion at the end to
  // keep the simulation cost down.
  function automatic int lowest_index(logic [NUM_PROC-1:0] bits);
    for (int j = 0; j < NUM_PROC; j++) begin
      if (bits[j]) begin
        return j;
      end
    end
    return -1;
  endfunction

  // Slot j of the first pair (j, k) that is set
  function automatic int pair_low(logic [NUM_PROC-1:0][NUM_PROC-1:0] pairs);
    for (int j = 0; j < NUM_PROC; j++) begin
      if (pairs[j] != '0) begin
        return j;
      end
    end
    return -1;
  endfunction

  function automatic int pair_high(logic [NUM_PROC-1:0][NUM_PROC-1:0] pairs);
    for (int j = 0; j < NUM_PROC; j++) begin
      if (pairs[j] != '0) begin
        return lowest_index(pairs[j]);
      end
    end
    return -1;
  endfunction

  logic                              both_states;
  logic                              too_many;
  logic                              two_drains;
  logic                              refused;
  logic                              count_out;
  logic [NUM_PROC-1:0]               open_busy;
  logic [NUM_PROC-1:0]               join_full;
  logic [NUM_PROC-1:0]               count_wrong;
  logic [NUM_PROC-1:0][NUM_PROC-1:0] opener_same;  // [j][k], k above j
  logic [NUM_PROC-1:0][NUM_PROC-1:0] key_same;

  assign both_states = (live_r & pend_r) != '0;
  assign too_many = $countones(live_r) + $countones(pend_r) > NUM_PROC;
  assign two_drains = !$onehot0(drain_sel);
  assign refused = need_open && (bit_busy == '0) && ((~live_r | close) != '0) && (open_sel == '0);
  assign count_out = o_cmp_valid && (o_cmp.count != MEMB_CNT_W'($countones(o_cmp.membership)));

  always_comb begin
    opener_same = '0;
    key_same    = '0;
    for (int j = 0; j < NUM_PROC; j++) begin
      open_busy[j]   = open_sel[j] && (live_r[j] || pend_r[j]) && !drain_sel[j];
      join_full[j]   = join_pt[j] && (cnt_r[j] >= MEMB_CNT_W'(NUM_PTS));
      count_wrong[j] = live_r[j] && (cnt_r[j] != MEMB_CNT_W'($countones(memb_r[j])));
      for (int k = j + 1; k < NUM_PROC; k++) begin
        opener_same[j][k] = live_r[j] && live_r[k] && (opener_r[j] == opener_r[k]);
        key_same[j][k]    = live_r[j] && live_r[k] && (key_r[j] == key_r[k]);
      end
    end
  end

  // Records come in permanence order
  fl_time_t last_tp;
  logic     last_tp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_tp_valid <= 1'b0;
    end else if (e0_rec_r) begin
      last_tp_valid <= 1'b1;
      last_tp       <= e0_r.tp;
    end
  end

  logic tp_back;

  assign tp_back = e0_rec_r && last_tp_valid && (e0_r.tp < last_tp);

  // No record comes after a probe that may have closed a window ending above its tp
  fl_time_t last_probe;
  logic     probe_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_seen <= 1'b0;
    end else if (!e0_rec_r) begin
      probe_seen <= 1'b1;
      last_probe <= e0_r.tp;
    end
  end

  logic rec_late;

  assign rec_late = e0_rec_r && probe_seen
      && (e0_r.tp + (fl_time_t'(CLOSE_LAG) << FRAC_W) < last_probe);

  // FTA bound, checked against the unsorted points of each process
  typedef struct packed {
    logic [NUM_PTS-1:0][OFS_W-1:0] pts;
    logic [MEMB_CNT_W-1:0]         count;
    logic [1:0]                    f;
    fl_time_t                      tp1;
    logic [SPAN_W-1:0]             span;
  } shadow_t;

  function automatic logic bound_ok(shadow_t proc, fl_time_t tcp);
    fl_time_t             rel;
    logic     [OFS_W-1:0] tcc;
    int                   below;
    int                   above;
    int                   d;
    rel = tcp - proc.tp1 - (fl_time_t'(proc.span) << FRAC_W);
    if ((rel >> OFS_W) != '0) begin
      return 1'b0;
    end
    tcc   = rel[OFS_W-1:0];
    d     = (int'(proc.count) - 1) >> 1;
    d     = (d > int'(proc.f)) ? int'(proc.f) : d;
    below = 0;
    above = 0;
    for (int i = 0; i < NUM_PTS; i++) begin
      if (i < int'(proc.count)) begin
        below += int'(proc.pts[i] <= tcc);
        above += int'(proc.pts[i] >= tcc);
      end
    end
    return (below >= d + 1) && (above >= d + 1);
  endfunction

  shadow_t shadow_q[$];
  logic    bound_check_r;
  logic    bound_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_q.delete();
      bound_check_r <= 1'b0;
      bound_ok_r    <= 1'b1;
    end else begin
      bound_check_r <= o_cmp_valid;
      if (o_cmp_valid) begin
        bound_ok_r <= (shadow_q.size() != 0) && bound_ok(shadow_q[0], o_cmp.tcp);
        if (shadow_q.size() != 0) begin
          void'(shadow_q.pop_front());
        end
      end
      if (sort_valid) begin
        shadow_q.push_back('{pts: sort_data, count: sort_tag.count, f: f_r, tp1: sort_tag.tcp,
                           span: span_r});
      end
    end
  end

  logic bound_missed;

  assign bound_missed = bound_check_r && !bound_ok_r;

  a_compress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(both_states || too_many || two_drains || refused || count_out || (open_busy != '0) ||
      (join_full != '0) || (count_wrong != '0) || (opener_same != '0) || (key_same != '0) ||
      tp_back || rec_late || bound_missed))
  else begin
    if ($sampled(both_states)) $error("fl_compress: slot both live and pending");
    if ($sampled(too_many)) $error("fl_compress: more than %0d processes", NUM_PROC);
    if ($sampled(two_drains)) $error("fl_compress: two slots enter the sorter");
    if ($sampled(refused)) $error("fl_compress: record refused while a slot is free");
    if ($sampled(count_out)) $error("fl_compress: count differs from membership");
    if ($sampled(open_busy) != '0) begin
      $error("fl_compress: slot %0d opened while busy", lowest_index($sampled(open_busy)));
    end
    if ($sampled(join_full) != '0) begin
      $error("fl_compress: slot %0d full", lowest_index($sampled(join_full)));
    end
    if ($sampled(count_wrong) != '0) begin
      $error("fl_compress: slot %0d count differs from membership", lowest_index(
             $sampled(count_wrong)));
    end
    if ($sampled(opener_same) != '0) begin
      $error("fl_compress: slots %0d and %0d opened by one bit", pair_low($sampled(opener_same)),
             pair_high($sampled(opener_same)));
    end
    if ($sampled(key_same) != '0) begin
      $error("fl_compress: slots %0d and %0d collect one key", pair_low($sampled(key_same)),
             pair_high($sampled(key_same)));
    end
    if ($sampled(tp_back)) $error("fl_compress: record out of permanence order");
    if ($sampled(rec_late)) $error("fl_compress: record later than the close margin");
    if ($sampled(bound_missed)) begin
      $error("fl_compress: compressed correction outside the (f+1)-th points");
    end
  end
`endif

endmodule
