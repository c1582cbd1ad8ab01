// One egress port: class queues, strict-priority selection, two readers on one read lane.
module fl_tsn_egr_port
  import fl_tsn_pkg::*;
  import fl_tsn_egr_pkg::*;
#(
    parameter int READ_WAIT = 16,
    parameter int READ_STEP = 4,
    parameter int READ_LATENCY = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    // Only the egress fields of the port configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input fl_tsn_port_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // GATES
    input logic [NUM_TC-1:0]             i_gate_open,
    input logic [NUM_TC-1:0][LEFT_W-1:0] i_open_left,
    input logic [NUM_TC-1:0]             i_hold_cover,

    // ENQUEUE
    input logic         i_desc_valid,
    input fl_tsn_desc_t i_desc,

    // BUFFER READS
    output logic                        o_rd_valid,
    output fl_tsn_rd_req_t              o_rd_req,
    input  logic                        i_rd_ready,
    input  logic                        i_rd_data_valid,
    input  logic           [ ROW_W-1:0] i_rd_data,
    input  logic                        i_rd_reader,
    input  logic           [CELL_W-1:0] i_rd_next,

    // RELEASE
    output logic        o_rel_valid,
    output fl_tsn_rel_t o_rel,
    input  logic        i_rel_ready,

    // TRANSMIT MAC
    output logic            o_ex_valid,
    output fl_tsn_tx_word_t o_ex_word,
    input  logic            i_ex_ready,
    output logic            o_pre_valid,
    output fl_tsn_tx_word_t o_pre_word,
    input  logic            i_pre_ready,
    input  logic            i_mm_active,

    output fl_tsn_cnt_evt_t o_cnt
);

  localparam int NUM_READERS = 2;

  // QUEUES
  logic         [NUM_TC-1:0] head_valid;
  fl_tsn_desc_t [NUM_TC-1:0] head;
  logic                      pop;
  logic         [  TC_W-1:0] pop_tc;
  logic                      drop_valid;
  fl_tsn_rel_t               drop;
  logic                      drop_take;

  fl_tsn_egr_queues u_queues (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_max_sdu   (i_cfg.max_sdu),
      .i_desc_valid(i_desc_valid),
      .i_desc      (i_desc),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_pop       (pop),
      .i_pop_tc    (pop_tc),
      .o_drop_valid(drop_valid),
      .o_drop      (drop),
      .i_drop_take (drop_take),
      .o_cnt       (o_cnt)
  );

  logic [NUM_TC-1:0] preempt_mask;

  // GUARD BAND
  // Each class head gets the worst time from its selection to its last byte on the wire: the
  // reader's start threshold at the longest read waits, the frame left ahead in the reader, the
  // wait behind a preemptable fragment, and its own mPacket. At a close a hold covers, a
  // preemptable frame needs only its first fragment to fit.
  localparam int SELECT_CYCLES = 16;  // selection, commit, ring pipeline and the MAC's first take
  localparam int AHEAD_BYTES = 64;  // words left in the reader, gap and preamble
  localparam int EXPRESS_WAIT_BYTES = 150;  // rest of a fragment that cannot be cut
  localparam int OVERHEAD_BYTES = 12;  // preamble and FCS
  localparam int STALE_NS = 16;  // age of the open times

  function automatic logic [MAX_ROWS:0][LEFT_W-1:0] start_ns_table();
    for (int r = 0; r <= MAX_ROWS; r++) begin
      int cycles;
      cycles = start_cycles(r, READ_WAIT, READ_STEP, READ_LATENCY) + SELECT_CYCLES;
      start_ns_table[r] = LEFT_W'((cycles * 2353 + 999) / 1000 + STALE_NS);
    end
  endfunction

  localparam logic [MAX_ROWS:0][LEFT_W-1:0] START_NS = start_ns_table();

  // Bytes on the wire in ns at 0.8125 ns a byte, slightly above 0.8
  function automatic logic [LEFT_W-1:0] wire_ns(input logic [LEN_W-1:0] bytes);
    logic [LEN_W+3:0] scaled;
    scaled  = (LEN_W + 4)'(bytes) * (LEN_W + 4)'(13);
    wire_ns = LEFT_W'(scaled >> 4);
  endfunction

  logic [NUM_TC-1:0][LEFT_W-1:0] need_full_r;
  logic [NUM_TC-1:0][LEFT_W-1:0] need_frag_r;
  logic [NUM_TC-1:0][CELL_W-1:0] need_head_r;
  logic [NUM_TC-1:0]             need_known_r;
  logic [NUM_TC-1:0]             fits;
  logic [ LEN_W-1:0]             frag_bytes;

  assign frag_bytes = LEN_W'(64 * (32'(i_cfg.mm_add_frag) + 1) + AHEAD_BYTES + 8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_known_r <= '0;
    end else begin
      need_known_r <= head_valid & ~({NUM_TC{pop}} & (NUM_TC'(1) << pop_tc));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_TC; c++) begin
      logic [ LEN_W-1:0] bytes;
      logic [ROWS_W-1:0] rows;
      bytes = edit_len(head[c].len, head[c].rtag, head[c].act);
      bytes = (bytes < LEN_W'(MIN_FRAME) ? LEN_W'(MIN_FRAME) : bytes) + LEN_W'(OVERHEAD_BYTES) +
          LEN_W'(AHEAD_BYTES) + (preempt_mask[c] ? '0 : (i_mm_active ? LEN_W'(EXPRESS_WAIT_BYTES) :
          '0));
      rows = ROWS_W'((head[c].len + LEN_W'(ROW_BYTES - 1)) >> $clog2(ROW_BYTES));
      need_full_r[c] <= START_NS[rows] + wire_ns(bytes);
      need_frag_r[c] <= START_NS[rows] + wire_ns(frag_bytes);
      need_head_r[c] <= head[c].head;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      logic [LEFT_W-1:0] need;
      need = (preempt_mask[c] && i_hold_cover[c] && need_frag_r[c] < need_full_r[c]) ?
          need_frag_r[c] : need_full_r[c];
      fits[c] = (i_open_left[c] == LEFT_MAX) ||
          (need_known_r[c] && need_head_r[c] == head[c].head && need <= i_open_left[c]);
    end
  end

  // SELECTION
  // A free reader loads the head of its highest eligible class. The frame leaves its queue only
  // when the reader commits it. A pending frame gives way to a higher class of its reader, and
  // also as soon as its reader may no longer take its class.
  logic [NUM_READERS-1:0]             reader_free;
  logic [NUM_READERS-1:0]             reader_load;
  logic [NUM_READERS-1:0][NUM_TC-1:0] owned;  // classes of a reader, held frames applied
  logic [NUM_READERS-1:0]             yielding;  // pending frame of a class no longer owned
  logic [NUM_READERS-1:0][NUM_TC-1:0] yield_block;  // at or below a frame giving way
  logic [NUM_READERS-1:0][NUM_TC-1:0] allowed;  // classes a reader may take, gates aside
  logic [NUM_READERS-1:0][NUM_TC-1:0] candidates;
  logic [NUM_READERS-1:0][  TC_W-1:0] top_class;
  logic [NUM_READERS-1:0]             any;
  logic [NUM_READERS-1:0]             pending;
  logic [NUM_READERS-1:0][  TC_W-1:0] pend_tc_r;
  logic [     NUM_TC-1:0]             pend_mask;
  logic [NUM_READERS-1:0]             commit_want;
  logic [NUM_READERS-1:0]             commit;
  logic [NUM_READERS-1:0]             can_cancel;
  logic [NUM_READERS-1:0]             cancel;
  logic [NUM_READERS-1:0]             pend_allowed;
  logic [       TC_W-1:0]             load_tc;
  logic [NUM_READERS-1:0][NUM_TC-1:0] held_r;  // classes of held frames
  logic [     NUM_TC-1:0]             below_held_r;  // at or below a preemptable-reader held class
  logic [     NUM_TC-1:0]             below_express_r;  // the same for classes now express
  logic [     NUM_TC-1:0]             ex_block;
  logic [     NUM_TC-1:0]             tc_preempt_r;

  always_comb begin
    pend_mask = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (pending[r]) begin
        pend_mask[pend_tc_r[r]] = 1'b1;
      end
    end
  end

  // TC_PREEMPT is used a cycle late, as the held masks below are built from its next value. A
  // write then never meets a mask formed for the old split.
  always_ff @(posedge i_clk) begin
    tc_preempt_r <= i_cfg.tc_preempt;
  end

  // The MAC merge state is sampled here, once per frame.
  assign preempt_mask = i_mm_active ? tc_preempt_r : '0;

  // A held frame keeps its reader when its class changes sides, so the other reader leaves that
  // class alone. A preemptable-reader frame whose class is now express also keeps the express
  // reader to the classes above it, so it goes next as if still queued.
  assign ex_block = held_r[READER_PRE] | (i_mm_active ? below_express_r : below_held_r);
  assign owned[READER_EX] = ~preempt_mask & ~ex_block;
  assign owned[READER_PRE] = preempt_mask & ~held_r[READER_EX];

  // A pending frame that must give way keeps the other reader off its class and those below
  // until it is back in its queue, so that a lower class does not commit ahead of it.
  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      yielding[r] = pending[r] && !owned[r][pend_tc_r[r]];
      yield_block[r] = yielding[r] ? at_or_below(pend_tc_r[r]) : '0;
    end
  end

  assign allowed[READER_EX] = owned[READER_EX] & ~yield_block[READER_PRE];
  assign allowed[READER_PRE] = owned[READER_PRE] & ~yield_block[READER_EX];
  assign candidates[READER_EX] = head_valid & i_gate_open & fits & ~pend_mask & allowed[READER_EX];
  assign candidates[READER_PRE] = head_valid & i_gate_open & fits & ~pend_mask &
      allowed[READER_PRE];

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      any[r] = (candidates[r] != '0);
      top_class[r] = '0;
      for (int c = 0; c < NUM_TC; c++) begin
        if (candidates[r][c]) begin
          top_class[r] = TC_W'(c);
        end
      end
    end
  end

  // No load in the cycle after a pop, while the popped class shows no head, to avoid loading a
  // lower class that would give way at once.
  logic pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r <= 1'b0;
    end else begin
      pop_r <= pop;
    end
  end

  assign reader_load[READER_EX] = !pop_r && reader_free[READER_EX] && any[READER_EX];
  assign reader_load[READER_PRE] = !pop_r && !reader_load[READER_EX] && reader_free[READER_PRE] &&
      any[READER_PRE];
  assign load_tc = reader_load[READER_EX] ? top_class[READER_EX] : top_class[READER_PRE];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_READERS; r++) begin
      if (reader_load[r]) begin
        pend_tc_r[r] <= top_class[r];
      end
    end
  end

  // One commit a cycle pops its queue, express first. A pending frame its reader may no longer
  // take waits for a cycle in which it can give way.
  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      pend_allowed[r] = allowed[r][pend_tc_r[r]];
      cancel[r] = can_cancel[r] && (!pend_allowed[r] || (any[r] && top_class[r] > pend_tc_r[r]));
    end
  end

  assign commit[READER_EX] = commit_want[READER_EX] && pend_allowed[READER_EX] &&
      !cancel[READER_EX];
  assign commit[READER_PRE] = commit_want[READER_PRE] && pend_allowed[READER_PRE] &&
      !cancel[READER_PRE] && !commit[READER_EX];
  assign pop = commit != '0;
  assign pop_tc = commit[READER_EX] ? pend_tc_r[READER_EX] : pend_tc_r[READER_PRE];

  // READERS
  logic            [NUM_READERS-1:0] rd_want;
  logic            [NUM_READERS-1:0] rd_urgent;
  fl_tsn_rd_req_t  [NUM_READERS-1:0] rd_req;
  logic            [NUM_READERS-1:0] rd_issue;
  logic            [NUM_READERS-1:0] rd_data_valid;
  logic            [NUM_READERS-1:0] rel_valid;
  fl_tsn_rel_t     [NUM_READERS-1:0] rel;
  logic            [NUM_READERS-1:0] rel_take;
  logic            [NUM_READERS-1:0] tx_valid;
  fl_tsn_tx_word_t [NUM_READERS-1:0] tx_word;
  logic            [NUM_READERS-1:0] tx_ready;

  assign rd_data_valid[READER_EX] = i_rd_data_valid && !i_rd_reader;
  assign rd_data_valid[READER_PRE] = i_rd_data_valid && i_rd_reader;
  assign tx_ready[READER_EX] = i_ex_ready;
  assign tx_ready[READER_PRE] = i_pre_ready;

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    fl_tsn_egr_reader #(
        .READER      (r),
        .READ_WAIT   (READ_WAIT),
        .READ_STEP   (READ_STEP),
        .READ_LATENCY(READ_LATENCY)
    ) u_reader (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_single       (i_cfg.gate_enable),
        .o_free         (reader_free[r]),
        .i_load         (reader_load[r]),
        .i_load_desc    (head[load_tc]),
        .o_pending      (pending[r]),
        .o_commit_want  (commit_want[r]),
        .i_commit       (commit[r]),
        .o_can_cancel   (can_cancel[r]),
        .i_cancel       (cancel[r]),
        .o_rd_want      (rd_want[r]),
        .o_rd_urgent    (rd_urgent[r]),
        .o_rd_req       (rd_req[r]),
        .i_rd_issue     (rd_issue[r]),
        .i_rd_data_valid(rd_data_valid[r]),
        .i_rd_data      (i_rd_data),
        .i_rd_next      (i_rd_next),
        .o_rel_valid    (rel_valid[r]),
        .o_rel          (rel[r]),
        .i_rel_take     (rel_take[r]),
        .o_tx_valid     (tx_valid[r]),
        .o_tx_word      (tx_word[r]),
        .i_tx_ready     (tx_ready[r])
    );
  end

  // HELD FRAMES
  // A committed frame holds its class until the MAC starts it as an express frame or takes its
  // last word, drained words included. The MAC shows the format of a preemptable-reader frame on
  // i_mm_active one cycle after its first word, so that frame is let go or kept in that cycle.
  // A reader holds at most two frames: one started or with its last words in the output FIFO,
  // and one committed behind it.
  logic [NUM_READERS-1:0]                       tx_first;
  logic [NUM_READERS-1:0]                       tx_last;
  logic [NUM_READERS-1:0]                       held_pop;
  logic                                         pre_started_r;  // oldest held frame has begun
  logic [NUM_READERS-1:0][       1:0]           held_count_r;
  logic [NUM_READERS-1:0][       1:0]           held_count_nxt;
  logic [NUM_READERS-1:0][       1:0][TC_W-1:0] held_tc_r;  // oldest first
  logic [NUM_READERS-1:0][       1:0][TC_W-1:0] held_tc_nxt;
  logic [NUM_READERS-1:0][       2:0]           entry_keep;
  logic [NUM_READERS-1:0][       2:0][TC_W-1:0] entry_tc;
  logic [NUM_READERS-1:0][NUM_TC-1:0]           held_nxt;
  logic [     NUM_TC-1:0]                       below_held_nxt;
  logic [     NUM_TC-1:0]                       below_express_nxt;

  assign tx_first = tx_valid & tx_ready & {tx_word[READER_PRE].sop, tx_word[READER_EX].sop};
  assign tx_last = tx_valid & tx_ready & {tx_word[READER_PRE].eop, tx_word[READER_EX].eop};
  assign held_pop[READER_EX] = tx_first[READER_EX];
  assign held_pop[READER_PRE] = pre_started_r && (!i_mm_active || tx_last[READER_PRE]);

  function automatic logic [NUM_TC-1:0] class_bit(input logic [TC_W-1:0] tc);
    return NUM_TC'(1) << tc;
  endfunction

  function automatic logic [NUM_TC-1:0] at_or_below(input logic [TC_W-1:0] tc);
    for (int c = 0; c < NUM_TC; c++) begin
      at_or_below[c] = (TC_W'(c) <= tc);
    end
  endfunction

  // Commit comes late in the cycle, so it only picks between masks formed from registers.
  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      held_count_nxt[r] = held_count_r[r];
      held_tc_nxt[r] = held_tc_r[r];
      if (held_pop[r]) begin
        held_tc_nxt[r][0] = held_tc_r[r][1];
        held_count_nxt[r] = held_count_r[r] - 1'b1;
      end
      if (commit[r]) begin
        held_tc_nxt[r][held_count_nxt[r][0]] = pend_tc_r[r];
        held_count_nxt[r] = held_count_nxt[r] + 1'b1;
      end
    end

    for (int r = 0; r < NUM_READERS; r++) begin
      entry_keep[r] = {commit[r], held_count_r[r] == 2'd2, held_count_r[r] != '0 && !held_pop[r]};
      entry_tc[r]   = {pend_tc_r[r], held_tc_r[r][1], held_tc_r[r][0]};
    end

    held_nxt = '0;
    below_held_nxt = '0;
    below_express_nxt = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      for (int e = 0; e < 3; e++) begin
        if (entry_keep[r][e]) begin
          held_nxt[r] |= class_bit(entry_tc[r][e]);
        end
      end
    end
    for (int e = 0; e < 3; e++) begin
      if (entry_keep[READER_PRE][e]) begin
        below_held_nxt |= at_or_below(entry_tc[READER_PRE][e]);
        if (!i_cfg.tc_preempt[entry_tc[READER_PRE][e]]) begin
          below_express_nxt |= at_or_below(entry_tc[READER_PRE][e]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_started_r   <= 1'b0;
      held_count_r    <= '0;
      held_r          <= '0;
      below_held_r    <= '0;
      below_express_r <= '0;
    end else begin
      pre_started_r   <= tx_first[READER_PRE] || (pre_started_r && !held_pop[READER_PRE]);
      held_count_r    <= held_count_nxt;
      held_r          <= held_nxt;
      below_held_r    <= below_held_nxt;
      below_express_r <= below_express_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    held_tc_r <= held_tc_nxt;
  end

  assign o_ex_valid  = tx_valid[READER_EX];
  assign o_ex_word   = tx_word[READER_EX];
  assign o_pre_valid = tx_valid[READER_PRE];
  assign o_pre_word  = tx_word[READER_PRE];

  // READ LANE
  // A frame the MAC is sending goes ahead of prefetch, and express goes ahead of preemptable.
  logic           lane_valid_r;
  fl_tsn_rd_req_t lane_req_r;
  logic           lane_free;

  assign lane_free = !lane_valid_r || i_rd_ready;

  logic [NUM_READERS-1:0] lane_want;

  assign lane_want = rd_want & ~cancel;

  always_comb begin
    rd_issue = '0;
    if (lane_free) begin
      if (lane_want[READER_EX] && rd_urgent[READER_EX]) begin
        rd_issue[READER_EX] = 1'b1;
      end else if (lane_want[READER_PRE] && rd_urgent[READER_PRE]) begin
        rd_issue[READER_PRE] = 1'b1;
      end else if (lane_want[READER_EX]) begin
        rd_issue[READER_EX] = 1'b1;
      end else if (lane_want[READER_PRE]) begin
        rd_issue[READER_PRE] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= 1'b0;
    end else if (lane_free) begin
      lane_valid_r <= rd_issue != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_free) begin
      lane_req_r <= rd_issue[READER_PRE] ? rd_req[READER_PRE] : rd_req[READER_EX];
    end
  end

  assign o_rd_valid = lane_valid_r;
  assign o_rd_req   = lane_req_r;

  // RELEASE
  logic        rel_valid_r;
  fl_tsn_rel_t rel_r;
  logic        rel_load;

  always_comb begin
    rel_take  = '0;
    drop_take = 1'b0;
    if (!rel_valid_r) begin
      if (rel_valid[READER_EX]) begin
        rel_take[READER_EX] = 1'b1;
      end else if (rel_valid[READER_PRE]) begin
        rel_take[READER_PRE] = 1'b1;
      end else begin
        drop_take = drop_valid;
      end
    end
  end

  assign rel_load = (rel_take != '0) || drop_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
    end else if (rel_load) begin
      rel_valid_r <= 1'b1;
    end else if (i_rel_ready) begin
      rel_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_load) begin
      rel_r <= rel_take[READER_EX] ? rel[READER_EX] : (rel_take[READER_PRE] ? rel[READER_PRE] : drop);
    end
  end

  assign o_rel_valid = rel_valid_r;
  assign o_rel = rel_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_req
  ))
  else $error("fl_tsn_egr_port: read request changed before its ready");

  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("fl_tsn_egr_port: release changed before its ready");

  a_pop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid[pop_tc])
  else $error("fl_tsn_egr_port: committed frame no longer at its queue head");

  logic [4:0] rd_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= '0;
    end else begin
      rd_wait_r <= (o_rd_valid && !i_rd_ready) ? rd_wait_r + 1'b1 : '0;
    end
  end

  a_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_wait_r) < READ_WAIT)
  else $error("fl_tsn_egr_port: read waited past its bound");

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reader_load[READER_EX] |-> !held_r[READER_PRE][load_tc])
  else $error("fl_tsn_egr_port: express load of a class the preemptable reader holds");

  a_load_held_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reader_load[READER_PRE] |-> !held_r[READER_EX][load_tc])
  else $error("fl_tsn_egr_port: preemptable load of a class the express reader holds");

  // Held preemptable-reader classes outside the current split, rebuilt from the record
  logic [NUM_TC-1:0] express_held;

  always_comb begin
    express_held = '0;
    for (int e = 0; e < 2; e++) begin
      if (e < int'(held_count_r[READER_PRE]) && !preempt_mask[held_tc_r[READER_PRE][e]]) begin
        express_held[held_tc_r[READER_PRE][e]] = 1'b1;
      end
    end
  end

  a_load_below_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reader_load[READER_EX] |-> (express_held >> load_tc) == '0)
  else $error("fl_tsn_egr_port: express load at or below a held preemptable-reader class");

  logic [NUM_READERS-1:0][NUM_TC-1:0] claimed;

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      claimed[r] = held_r[r] | (pending[r] ? class_bit(pend_tc_r[r]) : '0);
    end
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_yield_check
    a_commit_below_yield :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit[r] && yielding[1-r] |-> pend_tc_r[r] > pend_tc_r[1-r])
    else $error("fl_tsn_egr_port: commit at or below a frame that is giving way");
  end

  a_class_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (claimed[READER_EX] & claimed[READER_PRE]) == '0)
  else $error("fl_tsn_egr_port: a class pending or held at both readers");

  a_first_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_first[READER_PRE] |-> !pre_started_r && held_count_r[READER_PRE] != '0)
  else $error("fl_tsn_egr_port: preemptable-reader frame started while not held");

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_held_check
    a_held_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_pop[r] |-> held_count_r[r] != '0)
    else $error("fl_tsn_egr_port: frame let go that the reader does not hold");

    a_held_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit[r] && !held_pop[r] |-> held_count_r[r] < 2'd2)
    else $error("fl_tsn_egr_port: third held frame");
  end

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(reader_load))
  else $error("fl_tsn_egr_port: two frames selected in one cycle");
`endif

endmodule
