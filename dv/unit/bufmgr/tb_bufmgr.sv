// Unit testbench of the buffer manager with ingress and egress agents on every port.
module tb_bufmgr;
  import fl_pkg::*;

  localparam int SETTLE_CYCLES = 8;
  localparam int DRAIN_LIMIT = 4000;
  localparam int VLS_PER_PORT = 16;
  localparam int NUM_SLOTS_CLASS = 3;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  longint watchdog_limit = 200000;

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // DUT
  fl_cfg_t                         cfg;
  logic          [  NUM_PORTS-1:0] alloc_valid;
  logic          [  NUM_PORTS-1:0] alloc_ready;
  fl_alloc_req_t [  NUM_PORTS-1:0] alloc;
  logic          [  NUM_PORTS-1:0] alloc_rsp_valid;
  fl_alloc_rsp_t [  NUM_PORTS-1:0] alloc_rsp;
  logic          [  NUM_PORTS-1:0] wr_valid;
  logic          [  NUM_PORTS-1:0] wr_ready;
  fl_wr_req_t    [  NUM_PORTS-1:0] wr;
  logic          [  NUM_PORTS-1:0] cmt_valid;
  logic          [  NUM_PORTS-1:0] cmt_ready;
  fl_commit_t    [  NUM_PORTS-1:0] cmt;
  logic          [  NUM_PORTS-1:0] rd_valid;
  logic          [  NUM_PORTS-1:0] rd_ready;
  fl_rd_req_t    [  NUM_PORTS-1:0] rd;
  logic          [  NUM_PORTS-1:0] rd_rsp_valid;
  fl_rd_rsp_t    [  NUM_PORTS-1:0] rd_rsp;
  logic          [  NUM_PORTS-1:0] rel_valid;
  logic          [  NUM_PORTS-1:0] rel_ready;
  fl_cell_t      [  NUM_PORTS-1:0] rel_head;
  logic                            enq_valid;
  fl_pmask_t                       enq_mask;
  fl_desc_t                        enq_desc;
  logic          [CNT_CELLS_W-1:0] free_cells;
  logic                            init_done;

  // Agents drive unpacked copies; NBAs from several processes into slices of
  // one packed vector lose updates in Verilator.
  logic                            alloc_valid_d   [NUM_PORTS];
  fl_alloc_req_t                   alloc_d         [NUM_PORTS];
  logic                            wr_valid_d      [NUM_PORTS];
  fl_wr_req_t                      wr_d            [NUM_PORTS];
  logic                            cmt_valid_d     [NUM_PORTS];
  fl_commit_t                      cmt_d           [NUM_PORTS];
  logic                            rd_valid_d      [NUM_PORTS];
  fl_rd_req_t                      rd_d            [NUM_PORTS];
  logic                            rel_valid_d     [NUM_PORTS];
  fl_cell_t                        rel_head_d      [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drive
    assign alloc_valid[p] = alloc_valid_d[p];
    assign alloc[p]       = alloc_d[p];
    assign wr_valid[p]    = wr_valid_d[p];
    assign wr[p]          = wr_d[p];
    assign cmt_valid[p]   = cmt_valid_d[p];
    assign cmt[p]         = cmt_d[p];
    assign rd_valid[p]    = rd_valid_d[p];
    assign rd[p]          = rd_d[p];
    assign rel_valid[p]   = rel_valid_d[p];
    assign rel_head[p]    = rel_head_d[p];
  end

  fl_bufmgr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_alloc_valid    (alloc_valid),
      .o_alloc_ready    (alloc_ready),
      .i_alloc          (alloc),
      .o_alloc_rsp_valid(alloc_rsp_valid),
      .o_alloc_rsp      (alloc_rsp),
      .i_wr_valid       (wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr             (wr),
      .i_cmt_valid      (cmt_valid),
      .o_cmt_ready      (cmt_ready),
      .i_cmt            (cmt),
      .i_rd_valid       (rd_valid),
      .o_rd_ready       (rd_ready),
      .i_rd             (rd),
      .o_rd_rsp_valid   (rd_rsp_valid),
      .o_rd_rsp         (rd_rsp),
      .i_rel_valid      (rel_valid),
      .o_rel_ready      (rel_ready),
      .i_rel_head       (rel_head),
      .o_enq_valid      (enq_valid),
      .o_enq_mask       (enq_mask),
      .o_enq_desc       (enq_desc),
      .o_free_cells     (free_cells),
      .o_init_done      (init_done)
  );

  // RESULT
  bit failed = 1'b0;

  function automatic void fail(input string why);
    if (!failed) $display("TEST FAIL %s", why);
    failed = 1'b1;
    $finish;
  endfunction

  always @(posedge clk) begin
    if (cyc >= watchdog_limit) fail("watchdog");
  end

  // RANDOM NUMBERS
  // Own generator, so a seed gives the same traffic on every simulator.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    if (range == 0) begin
      return 0;
    end
    return int'(rng_state[63:32] % range);
  endfunction

  function automatic logic [WORD_W-1:0] word_data(input int id, input int k, input int w);
    logic [31:0] x;
    logic [WORD_W-1:0] data;
    x = (id * 32'h9E37_79B1) ^ (k << 24) ^ (w << 16) ^ 32'h5A5A_0F0F;
    for (int i = 0; i < WORD_W / 32; i++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      data[i*32+:32] = x + i;
    end
    return data;
  endfunction

  // TEST SETTINGS
  string test_name;
  bit    trace = 1'b0;
  int    frames              [             NUM_PORTS];
  int    len_min = MIN_FRAME;
  int    len_max = MAX_FRAME;
  int    drop_pct = 0;
  int    empty_pct = 0;
  int    mcast_pct = 0;
  int    tt_read_pct = 20;
  int    ingress_gap = 4;
  int    egress_gap          [             NUM_PORTS];
  int    reread = 1;
  bit    exact_mode = 1'b0;
  bit    hold_egress = 1'b0;
  bit    spread_dest = 1'b0;
  int    shared_vl_pct = 0;
  int    frame_seq           [             NUM_PORTS];
  int    vl_cls              [NUM_PORTS*VLS_PER_PORT];
  int    vl_quota            [NUM_PORTS*VLS_PER_PORT];

  // MODEL
  class frame_c;
    int        id;
    int        port;
    int        cls;
    int        vl;
    int        quota;
    int        length;
    int        ncells;
    fl_pmask_t mask;
    fl_desc_t  desc;
    int        cells  [$];
    int        refs;
  endclass

  class read_c;
    frame_c f;
    int     k;
    int     w;
    longint grant_cyc;
  endclass

  class pend_c;
    int     slot;
    int     port;
    int     vl;
    int     n;
    longint settle_at;
  endclass

  // Cells held by frames whose return has not been triggered, and cells whose
  // return was triggered but may not yet show in the counters.
  int held_cls[NUM_SLOTS_CLASS];
  int pend_cls[NUM_SLOTS_CLASS];
  int held_rc[NUM_PORTS];
  int pend_rc[NUM_PORTS];
  int held_be[NUM_PORTS];
  int pend_be[NUM_PORTS];
  int held_vl[NUM_PORTS*VLS_PER_PORT];
  int pend_vl[NUM_PORTS*VLS_PER_PORT];
  int held_total;
  int pend_total;
  bit cell_busy[NUM_CELLS];
  bit cell_returning[NUM_CELLS];  // return triggered, not yet on the free list
  pend_c pending[$];
  frame_c enq_expect[int];
  frame_c egress_q[NUM_PORTS][$];
  read_c rd_expect[NUM_PORTS][$];
  int live_frames;
  int next_id;
  int ingress_done;
  longint alloc_acc[NUM_PORTS];
  longint alloc_rsp_seen[NUM_PORTS];
  longint rd_rsp_count[NUM_PORTS];

  // Coverage of the checks
  int n_frames;
  int n_enqueued;
  int n_mcast;
  int n_mid_drop;
  int n_empty_mask;
  int n_refused;
  int n_exact;
  int n_exact_grant;
  int n_exact_class;
  int n_exact_port_rc;
  int n_exact_port_be;
  int n_exact_vl;
  int n_exact_empty;
  int n_exact_reserve;
  int n_exact_tt_reserve;
  int n_words_read;
  longint worst_rd_wait;
  longint worst_tt_wait;
  longint init_cycles;
  longint reset_cyc;

  function automatic int slot_of(input int cls);
    return (cls == CLASS_TT) ? 0 : (cls == CLASS_RC) ? 1 : 2;
  endfunction

  function automatic int class_quota(input int slot);
    return (slot == 0) ? int'(cfg.quota_tt) : (slot == 1) ? int'(cfg.quota_rc) : int'(cfg.quota_be);
  endfunction

  function automatic void clear_model();
    foreach (held_cls[i]) begin
      held_cls[i] = 0;
      pend_cls[i] = 0;
    end
    foreach (held_rc[i]) begin
      held_rc[i] = 0;
      pend_rc[i] = 0;
      held_be[i] = 0;
      pend_be[i] = 0;
      egress_q[i].delete();
      rd_expect[i].delete();
      alloc_acc[i] = 0;
      alloc_rsp_seen[i] = 0;
      rd_rsp_count[i] = 0;
    end
    foreach (held_vl[i]) begin
      held_vl[i] = 0;
      pend_vl[i] = 0;
    end
    foreach (cell_busy[i]) begin
      cell_busy[i] = 1'b0;
      cell_returning[i] = 1'b0;
    end
    held_total = 0;
    pend_total = 0;
    pending.delete();
    enq_expect.delete();
    live_frames = 0;
  endfunction

  function automatic void charge(input frame_c f, input int index);
    int slot = slot_of(f.cls);
    cell_busy[index] = 1'b1;
    held_cls[slot]++;
    if (slot == 1) held_rc[f.port]++;
    if (slot == 2) held_be[f.port]++;
    held_vl[f.vl]++;
    held_total++;
  endfunction

  // The frame's cells go back to the free list; until they show there they
  // count as pending.
  function automatic void trigger_return(input frame_c f);
    int    slot = slot_of(f.cls);
    int    n = f.cells.size();
    pend_c entry;
    live_frames--;
    if (n == 0) return;
    held_cls[slot] -= n;
    pend_cls[slot] += n;
    if (slot == 1) begin
      held_rc[f.port] -= n;
      pend_rc[f.port] += n;
    end
    if (slot == 2) begin
      held_be[f.port] -= n;
      pend_be[f.port] += n;
    end
    held_vl[f.vl] -= n;
    pend_vl[f.vl] += n;
    held_total -= n;
    pend_total += n;
    foreach (f.cells[i]) begin
      if (cell_returning[f.cells[i]])
        fail($sformatf("cell %0d returned by two frames", f.cells[i]));
      cell_busy[f.cells[i]] = 1'b0;
      cell_returning[f.cells[i]] = 1'b1;
    end
    entry = new;
    entry.slot = slot;
    entry.port = f.port;
    entry.vl = f.vl;
    entry.n = n;
    entry.settle_at = -1;
    pending.push_back(entry);
  endfunction

  function automatic void settle(input pend_c entry);
    pend_cls[entry.slot] -= entry.n;
    if (entry.slot == 1) pend_rc[entry.port] -= entry.n;
    if (entry.slot == 2) pend_be[entry.port] -= entry.n;
    pend_vl[entry.vl] -= entry.n;
    pend_total -= entry.n;
  endfunction

  // Quota condition with the pending returns counted as held or as returned
  function automatic bit quota_hit(input int p, input frame_c f, input bit with_pending);
    int slot = slot_of(f.cls);
    int hc = held_cls[slot] + (with_pending ? pend_cls[slot] : 0);
    int hrc = held_rc[p] + (with_pending ? pend_rc[p] : 0);
    int hbe = held_be[p] + (with_pending ? pend_be[p] : 0);
    int hvl = held_vl[f.vl] + (with_pending ? pend_vl[f.vl] : 0);
    if (hc >= class_quota(slot)) return 1'b1;
    if (slot == 1 && hrc >= int'(cfg.port_quota_rc[p])) return 1'b1;
    if (slot == 2 && hbe >= int'(cfg.port_quota_be[p])) return 1'b1;
    if (f.quota != 0 && hvl >= f.quota) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit buffer_short(input int cls, input int free);
    return (free == 0) || (slot_of(cls) != 0 && free <= int'(cfg.tt_reserve));
  endfunction

  function automatic void check_alloc(input int p, input frame_c f, input fl_alloc_rsp_t rsp);
    bit quota_low = quota_hit(p, f, 1'b0);
    bit quota_high = quota_hit(p, f, 1'b1);
    int free_high = NUM_CELLS - held_total;
    int free_low = free_high - pend_total;
    int slot = slot_of(f.cls);
    if (rsp.ok) begin
      if (quota_low) fail($sformatf("port %0d granted a cell over quota", p));
      if (buffer_short(f.cls, free_high))
        fail($sformatf("port %0d granted a cell with at most %0d free", p, free_high));
      if (cell_busy[rsp.cell_idx])
        fail($sformatf("cell %0d allocated to port %0d while held", rsp.cell_idx, p));
      if (cell_returning[rsp.cell_idx])
        fail($sformatf("cell %0d allocated to port %0d before it was returned", rsp.cell_idx, p));
    end else if (rsp.reason == DROP_QUOTA) begin
      if (!quota_high) fail($sformatf("port %0d refused for quota within its quotas", p));
      n_refused++;
    end else if (rsp.reason == DROP_BUFFER_FULL) begin
      if (quota_low) fail($sformatf("port %0d refused for buffer full, quota expected", p));
      if (!buffer_short(f.cls, free_low))
        fail($sformatf("port %0d refused for buffer full with %0d free", p, free_low));
      n_refused++;
    end else begin
      fail($sformatf("port %0d refused with reason %0d", p, rsp.reason));
    end
    if (pend_total == 0) begin
      n_exact++;
      if (rsp.ok) begin
        n_exact_grant++;
        if (slot == 0 && free_high <= int'(cfg.tt_reserve)) n_exact_tt_reserve++;
      end else if (rsp.reason == DROP_QUOTA) begin
        if (held_cls[slot] >= class_quota(slot)) n_exact_class++;
        if (slot == 1 && held_rc[p] >= int'(cfg.port_quota_rc[p])) n_exact_port_rc++;
        if (slot == 2 && held_be[p] >= int'(cfg.port_quota_be[p])) n_exact_port_be++;
        if (f.quota != 0 && held_vl[f.vl] >= f.quota) n_exact_vl++;
      end else if (free_high == 0) begin
        n_exact_empty++;
      end else begin
        n_exact_reserve++;
      end
    end
  endfunction

  // INGRESS AGENT
  function automatic frame_c new_frame(input int p);
    frame_c f = new;
    f.id   = next_id++;
    f.port = p;
    // A few links shared by all ports put back-to-back counter updates on one link.
    if (int'(rnd(100)) < shared_vl_pct) f.vl = int'(rnd(4));
    else f.vl = p * VLS_PER_PORT + int'(rnd(VLS_PER_PORT));
    f.cls = vl_cls[f.vl];
    f.quota = vl_quota[f.vl];
    f.length = len_min + int'(rnd(len_max - len_min + 1));
    f.ncells = (f.length + CELL_BYTES - 1) / CELL_BYTES;
    if (int'(rnd(100)) < empty_pct) begin
      f.mask = '0;
    end else if (int'(rnd(100)) < mcast_pct) begin
      do f.mask = fl_pmask_t'(rnd(256)); while ($countones(f.mask) < 2);
    end else if (spread_dest) begin
      f.mask = fl_pmask_t'(1) << ((p + frame_seq[p]) % NUM_PORTS);
    end else begin
      f.mask = fl_pmask_t'(1) << rnd(NUM_PORTS);
    end
    frame_seq[p]++;
    f.desc = '0;
    f.desc.length = LEN_W'(f.length);
    f.desc.cls = 2'(f.cls);
    f.desc.in_port = PORT_W'(p);
    f.desc.vl_idx = VL_IDX_W'(f.vl);
    f.desc.pcf = 1'(rnd(2));
    f.desc.prio = 2'(rnd(4));
    f.desc.slot = SLOT_W'(rnd(NUM_SLOTS));
    return f;
  endfunction

  task automatic fill_frame(input int p, input frame_c f, input int drop_after, output bit refused);
    fl_alloc_req_t req;
    fl_alloc_rsp_t rsp;
    fl_wr_req_t    word;
    int            words;

    refused = 1'b0;
    for (int k = 0; k < f.ncells; k++) begin
      if (k == drop_after) break;
      if (exact_mode) begin
        while (pend_total != 0) @(posedge clk);
      end

      // Allocation
      req.cls = 2'(f.cls);
      req.vl_idx = VL_IDX_W'(f.vl);
      req.cell_quota = 10'(f.quota);
      req.first = (k == 0);
      req.prev = (k == 0) ? CELL_W'(rnd(NUM_CELLS)) : CELL_W'(f.cells[k-1]);
      alloc_d[p] <= req;
      alloc_valid_d[p] <= 1'b1;
      do @(posedge clk); while (!alloc_ready[p]);
      alloc_valid_d[p] <= 1'b0;
      alloc_acc[p]++;
      do @(posedge clk); while (!alloc_rsp_valid[p]);
      rsp = alloc_rsp[p];
      check_alloc(p, f, rsp);
      if (!rsp.ok) begin
        refused = 1'b1;
        break;
      end
      f.cells.push_back(int'(rsp.cell_idx));
      charge(f, int'(rsp.cell_idx));

      // Words of this cell
      words = (f.length - k * CELL_BYTES + WORD_W / 8 - 1) / (WORD_W / 8);
      if (words > WORDS_PER_CELL) words = WORDS_PER_CELL;
      for (int w = 0; w < words; w++) begin
        word.cell_idx = rsp.cell_idx;
        word.word = WORD_IDX_W'(w);
        word.data = word_data(f.id, k, w);
        wr_d[p] <= word;
        wr_valid_d[p] <= 1'b1;
        do @(posedge clk); while (!wr_ready[p]);
        if (trace)
          $display(
              "%0d: port %0d wrote cell %0d word %0d of frame %0d", cyc, p, word.cell_idx, w, f.id
          );
      end
      wr_valid_d[p] <= 1'b0;
    end
  endtask

  task automatic commit_frame(input int p, input frame_c f, input bit drop);
    fl_commit_t commit;

    commit.drop = drop;
    commit.ncells = NCELLS_W'(f.cells.size());
    commit.dest_mask = f.mask;
    commit.desc = f.desc;
    commit.desc.head = (f.cells.size() != 0) ? CELL_W'(f.cells[0]) : '0;
    f.desc = commit.desc;
    if (!commit.drop && f.mask == '0) n_empty_mask++;
    cmt_d[p] <= commit;
    cmt_valid_d[p] <= 1'b1;
    do @(posedge clk); while (!cmt_ready[p]);
    cmt_valid_d[p] <= 1'b0;
    n_frames++;
    if (commit.drop || f.mask == '0) begin
      trigger_return(f);
    end else begin
      if (enq_expect.exists(f.cells[0])) fail($sformatf("head %0d committed twice", f.cells[0]));
      f.refs = $countones(f.mask);
      enq_expect[f.cells[0]] = f;
    end
  endtask

  task automatic send_frame(input int p, input frame_c f);
    int drop_after = -1;
    bit refused;

    if (int'(rnd(100)) < drop_pct) drop_after = int'(rnd(f.ncells + 1));
    fill_frame(p, f, drop_after, refused);
    if (drop_after >= 0 && !refused) n_mid_drop++;
    commit_frame(p, f, refused || (drop_after >= 0));
  endtask

  task automatic ingress_agent(input int p);
    for (int i = 0; i < frames[p]; i++) begin
      frame_c f = new_frame(p);
      live_frames++;
      send_frame(p, f);
      repeat (rnd(ingress_gap + 1)) @(posedge clk);
    end
    ingress_done++;
  endtask

  // EGRESS AGENT
  task automatic read_word(input int q, input frame_c f, input int k, input int w);
    fl_rd_req_t req;
    read_c      entry;
    longint     start;
    longint     waited;
    req.cell_idx = CELL_W'(f.cells[k]);
    req.word = WORD_IDX_W'(w);
    req.tt = (int'(rnd(100)) < tt_read_pct);
    rd_d[q] <= req;
    rd_valid_d[q] <= 1'b1;
    start = cyc;
    do @(posedge clk); while (!rd_ready[q]);
    waited = cyc - start - 1;
    if (req.tt && waited > worst_tt_wait) worst_tt_wait = waited;
    if (!req.tt && waited > worst_rd_wait) worst_rd_wait = waited;
    entry = new;
    entry.f = f;
    entry.k = k;
    entry.w = w;
    entry.grant_cyc = cyc;
    rd_expect[q].push_back(entry);
    if (trace)
      $display("%0d: port %0d read cell %0d word %0d of frame %0d", cyc, q, req.cell_idx, w, f.id);
  endtask

  task automatic release_copy(input int q, input frame_c f);
    rel_head_d[q]  <= CELL_W'(f.cells[0]);
    rel_valid_d[q] <= 1'b1;
    do @(posedge clk); while (!rel_ready[q]);
    rel_valid_d[q] <= 1'b0;
    f.refs--;
    if (f.refs == 0) trigger_return(f);
  endtask

  task automatic egress_agent(input int q);
    forever begin
      frame_c f;
      longint target;
      while (egress_q[q].size() == 0 || hold_egress) @(posedge clk);
      f = egress_q[q].pop_front();
      repeat (rnd(egress_gap[q] + 1)) @(posedge clk);
      target = rd_rsp_count[q];
      for (int r = 0; r < reread; r++) begin
        for (int k = 0; k < f.cells.size(); k++) begin
          int words = (f.length - k * CELL_BYTES + WORD_W / 8 - 1) / (WORD_W / 8);
          if (words > WORDS_PER_CELL) words = WORDS_PER_CELL;
          for (int w = 0; w < words; w++) begin
            read_word(q, f, k, w);
            target++;
          end
        end
      end
      rd_valid_d[q] <= 1'b0;
      while (rd_rsp_count[q] < target) @(posedge clk);
      repeat (rnd(egress_gap[q] + 1)) @(posedge clk);
      release_copy(q, f);
    end
  endtask

  // MONITORS
  // Enqueue: every queued frame exactly once, as committed
  always @(posedge clk) begin
    if (rst_n && enq_valid) begin
      frame_c f;
      int     head;
      head = int'(enq_desc.head);
      if (!enq_expect.exists(head)) fail($sformatf("enqueue of head %0d not committed", head));
      f = enq_expect[head];
      enq_expect.delete(head);
      if (enq_mask != f.mask || enq_desc != f.desc)
        fail($sformatf("enqueue of head %0d differs from its commit", head));
      n_enqueued++;
      if ($countones(f.mask) > 1) n_mcast++;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (f.mask[q]) egress_q[q].push_back(f);
      end
    end
  end

  // Read data and links
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (rd_rsp_valid[q]) begin
          read_c e;
          if (rd_expect[q].size() == 0) fail($sformatf("read response on port %0d unasked", q));
          e = rd_expect[q].pop_front();
          if (cyc != e.grant_cyc + BUF_RD_LAT)
            fail($sformatf("read response on port %0d after %0d cycles", q, cyc - e.grant_cyc));
          if (rd_rsp[q].data != word_data(e.f.id, e.k, e.w)) begin
            fail($sformatf("port %0d read frame %0d cell %0d word %0d wrong", q, e.f.id, e.k, e.w));
          end
          if (e.k + 1 < e.f.cells.size() && int'(rd_rsp[q].next) != e.f.cells[e.k+1])
            fail($sformatf(
                 "port %0d read frame %0d cell %0d with link %0d, expected %0d",
                 q,
                 e.f.id,
                 e.k,
                 rd_rsp[q].next,
                 e.f.cells[e.k+1]
                 ));
          rd_rsp_count[q]++;
          n_words_read++;
        end
      end
    end
  end

  // Allocation responses only when asked
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (alloc_rsp_valid[p]) alloc_rsp_seen[p]++;
      end
    end
  end

  // Initialization
  bit init_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else begin
      if (!init_done && alloc_ready != '0) fail("allocation granted before initialization");
      if (init_done && !init_seen) begin
        init_seen <= 1'b1;
        init_cycles = cyc - reset_cyc;
        if (free_cells != CNT_CELLS_W'(NUM_CELLS))
          fail($sformatf("%0d free cells after initialization", free_cells));
        if (init_cycles < NUM_VLS) fail($sformatf("initialization took %0d cycles", init_cycles));
      end
      if (init_seen && !init_done) fail("initialization done fell");
    end
  end

  // Returns to the free list: every cell once, and only after its frame gave it up
  longint n_returns;

  always @(posedge clk) begin
    if (rst_n && init_seen && u_dut.free_push) begin
      int returned;
      returned = int'(u_dut.free_cell);
      if (cell_busy[returned])
        fail($sformatf("cell %0d returned while a frame holds it", returned));
      if (!cell_returning[returned]) fail($sformatf("cell %0d returned twice", returned));
      cell_returning[returned] = 1'b0;
      n_returns++;
    end
  end

  // Cells and pending returns, checked between edges when the model is up to date
  always @(negedge clk) begin
    if (rst_n && init_seen) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (alloc_rsp_seen[p] > alloc_acc[p])
          fail($sformatf("allocation response on port %0d unasked", p));
      end
      if (int'(free_cells) + held_total > NUM_CELLS)
        fail($sformatf("%0d cells free while frames hold %0d", free_cells, held_total));
      if (pend_total != 0 && int'(free_cells) == NUM_CELLS - held_total) begin
        foreach (pending[i]) begin
          if (pending[i].settle_at < 0) pending[i].settle_at = cyc + SETTLE_CYCLES;
        end
      end
      while (pending.size() != 0 && pending[0].settle_at >= 0 && pending[0].settle_at <= cyc) begin
        settle(pending.pop_front());
      end
    end
  end

  // Bank traffic
  longint n_cycles_busy;
  longint n_rd_valid           [NUM_PORTS];
  longint n_wr_valid           [NUM_PORTS];
  longint n_rd_grant;
  longint n_wr_grant;
  bit     measure = 1'b0;
  bit     measure_alloc = 1'b0;
  longint n_alloc_grant;
  longint n_alloc_stall;

  always @(posedge clk) begin
    if (measure) begin
      n_cycles_busy++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        n_rd_valid[p] += longint'(rd_valid[p]);
        n_wr_valid[p] += longint'(wr_valid[p]);
      end
      n_rd_grant += $countones(rd_valid & rd_ready);
      n_wr_grant += $countones(wr_valid & wr_ready);
    end
    if (measure_alloc && alloc_valid != '0) begin
      if (alloc_ready == '0) n_alloc_stall++;
      else n_alloc_grant++;
    end
  end

  // Same-cycle drop and last release, at the ports and at the walk queues
  longint n_same_handshake;
  longint n_same_jobs;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((cmt_valid & cmt_ready) != '0 && (rel_valid & rel_ready) != '0) n_same_handshake++;
      if (u_dut.u_release.drop_push && u_dut.u_release.rel_push) n_same_jobs++;
    end
  end

  // SEQUENCES
  task automatic idle_inputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      alloc_valid_d[p] <= 1'b0;
      wr_valid_d[p] <= 1'b0;
      cmt_valid_d[p] <= 1'b0;
      rd_valid_d[p] <= 1'b0;
      rel_valid_d[p] <= 1'b0;
      alloc_d[p] <= '0;
      wr_d[p] <= '0;
      cmt_d[p] <= '0;
      rd_d[p] <= '0;
      rel_head_d[p] <= '0;
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    idle_inputs();
    repeat (4) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    reset_cyc = cyc + 1;
  endtask

  task automatic start_egress();
    for (int q = 0; q < NUM_PORTS; q++) begin
      automatic int port = q;
      fork
        egress_agent(port);
      join_none
    end
  endtask

  task automatic run_ingress();
    ingress_done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        ingress_agent(port);
      join_none
    end
    wait (ingress_done == NUM_PORTS);
  endtask

  // Every frame leaves, every cell comes back and the counters settle
  task automatic drain();
    longint start;
    hold_egress = 1'b0;
    while (live_frames != 0) @(posedge clk);
    start = cyc;
    while (free_cells != CNT_CELLS_W'(NUM_CELLS)) begin
      @(posedge clk);
      if (cyc - start > DRAIN_LIMIT)
        fail($sformatf("%0d cells free after every frame left", free_cells));
    end
    while (pend_total != 0) @(posedge clk);
    if (held_total != 0) fail($sformatf("model still holds %0d cells", held_total));
    if (enq_expect.size() != 0) fail($sformatf("%0d frames never enqueued", enq_expect.size()));
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (rd_expect[q].size() != 0) fail($sformatf("reads of port %0d never answered", q));
      if (alloc_rsp_seen[q] != alloc_acc[q])
        fail($sformatf(
             "port %0d: %0d allocations, %0d responses", q, alloc_acc[q], alloc_rsp_seen[q]));
    end
  endtask

  // Holds the egress for a while now and then so that the buffer fills
  bit bursts_on = 1'b0;

  task automatic hold_bursts(input int gap, input int length);
    bursts_on = 1'b1;
    while (bursts_on) begin
      repeat (gap + rnd(gap)) @(posedge clk);
      if (!bursts_on) break;
      hold_egress = 1'b1;
      repeat (length + rnd(length)) @(posedge clk);
      hold_egress = 1'b0;
    end
  endtask

  // Every quota counter must be back at zero: with a limit of one, the first
  // cell of a two-cell frame is granted and the second refused.
  task automatic probe_one(input int p, input int vl, input int cls, input int quota);
    frame_c f = new_frame(p);
    f.vl = vl;
    f.cls = cls;
    f.quota = quota;
    f.length = 2 * CELL_BYTES;
    f.ncells = 2;
    f.desc.cls = 2'(cls);
    f.desc.vl_idx = VL_IDX_W'(vl);
    f.desc.length = LEN_W'(f.length);
    live_frames++;
    send_frame(p, f);
    if (f.cells.size() != 1)
      fail($sformatf(
           "counter probe on port %0d link %0d class %0d granted %0d cells",
           p,
           vl,
           cls,
           f.cells.size()
           ));
  endtask

  task automatic probe_port(input int p, input int step);
    case (step)
      0: begin
        for (int k = 0; k < VLS_PER_PORT; k++)
        probe_one(p, p * VLS_PER_PORT + k, vl_cls[p*VLS_PER_PORT+k], 1);
      end
      1: begin
        probe_one(p, p * VLS_PER_PORT, CLASS_RC, 0);
        probe_one(p, p * VLS_PER_PORT, CLASS_BE, 0);
      end
      default: begin
        if (p == 0) begin
          probe_one(p, p * VLS_PER_PORT, CLASS_TT, 0);
          probe_one(p, p * VLS_PER_PORT, CLASS_RC, 0);
          probe_one(p, p * VLS_PER_PORT, CLASS_BE, 0);
        end
      end
    endcase
    ingress_done++;
  endtask

  task automatic probe_counters();
    fl_cfg_t saved = cfg;
    drop_pct = 0;
    exact_mode = 1'b1;
    cfg.tt_reserve = '0;
    cfg.quota_tt = 10'd512;
    cfg.quota_rc = 10'd512;
    cfg.quota_be = 10'd512;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_quota_rc[p] = 10'd512;
      cfg.port_quota_be[p] = 10'd512;
    end
    for (int step = 0; step < 3; step++) begin
      if (step == 1) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          cfg.port_quota_rc[p] = 10'd1;
          cfg.port_quota_be[p] = 10'd1;
        end
      end
      if (step == 2) begin
        cfg.quota_tt = 10'd1;
        cfg.quota_rc = 10'd1;
        cfg.quota_be = 10'd1;
      end
      ingress_done = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int port = p;
        fork
          probe_port(port, step);
        join_none
      end
      wait (ingress_done == NUM_PORTS);
      drain();
    end
    cfg = saved;
  endtask

  // CONFIGURATIONS
  function automatic void default_cfg();
    cfg = '0;
    cfg.tt_reserve = 10'd32;
    cfg.quota_tt = 10'd512;
    cfg.quota_rc = 10'd512;
    cfg.quota_be = 10'd512;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_quota_rc[p] = 10'd512;
      cfg.port_quota_be[p] = 10'd512;
      frames[p] = 0;
      egress_gap[p] = 3;
    end
  endfunction

  function automatic void set_vls(input int quota_pct, input int quota_max);
    foreach (vl_cls[v]) begin
      vl_cls[v]   = int'(rnd(3));
      vl_quota[v] = (int'(rnd(100)) < quota_pct) ? 1 + int'(rnd(quota_max)) : 0;
    end
  endfunction

  function automatic void set_frames(input int n);
    foreach (frames[p]) frames[p] = n;
  endfunction

  // TESTS
  task automatic test_basic();
    set_vls(0, 0);
    set_frames(24);
    run_ingress();
    drain();
    if (n_enqueued != n_frames) fail($sformatf("%0d of %0d frames enqueued", n_enqueued, n_frames));
  endtask

  task automatic test_multicast();
    set_vls(0, 0);
    set_frames(24);
    mcast_pct = 100;
    foreach (egress_gap[q]) egress_gap[q] = 6 * q;
    run_ingress();
    drain();
    if (n_mcast != n_frames) fail($sformatf("%0d of %0d frames multicast", n_mcast, n_frames));
  endtask

  task automatic test_quota();
    exact_mode = 1'b1;
    len_max = 4 * CELL_BYTES;

    // Class and link quotas
    cfg.tt_reserve = '0;
    cfg.quota_tt = 10'd24;
    cfg.quota_rc = 10'd40;
    cfg.quota_be = 10'd40;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_quota_rc[p] = 10'd12;
      cfg.port_quota_be[p] = 10'd12;
    end
    set_vls(50, 4);
    set_frames(14);
    shared_vl_pct = 20;
    hold_egress   = 1'b1;
    run_ingress();
    drain();

    // Port quotas
    cfg.quota_tt = 10'd512;
    cfg.quota_rc = 10'd512;
    cfg.quota_be = 10'd512;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_quota_rc[p] = 10'(3 + p);
      cfg.port_quota_be[p] = 10'(10 - p);
    end
    set_vls(30, 6);
    hold_egress = 1'b1;
    run_ingress();
    drain();

    if (n_exact_class == 0 || n_exact_port_rc == 0 || n_exact_port_be == 0 || n_exact_vl == 0)
      fail($sformatf(
           "quota kinds not all seen: class %0d port rc %0d port be %0d link %0d",
           n_exact_class,
           n_exact_port_rc,
           n_exact_port_be,
           n_exact_vl
           ));
    if (n_exact_grant < 100) fail($sformatf("only %0d exact grants", n_exact_grant));
  endtask

  task automatic test_reserve();
    exact_mode = 1'b1;
    cfg.tt_reserve = 10'd24;
    foreach (vl_cls[v]) begin
      vl_cls[v]   = (v / VLS_PER_PORT >= 6) ? CLASS_TT : 1 + int'(rnd(2));
      vl_quota[v] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) frames[p] = (p >= 6) ? 60 : 30;
    hold_egress = 1'b1;
    run_ingress();
    drain();
    if (n_exact_reserve == 0 || n_exact_empty == 0 || n_exact_tt_reserve == 0)
      fail($sformatf(
           "reserve cases not all seen: reserve %0d empty %0d tt in reserve %0d",
           n_exact_reserve,
           n_exact_empty,
           n_exact_tt_reserve
           ));
  endtask

  task automatic test_random();
    cfg.tt_reserve = 10'(8 + rnd(40));
    cfg.quota_tt   = 10'(150 + rnd(300));
    cfg.quota_rc   = 10'(150 + rnd(300));
    cfg.quota_be   = 10'(150 + rnd(300));
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_quota_rc[p] = 10'(20 + rnd(80));
      cfg.port_quota_be[p] = 10'(20 + rnd(80));
      egress_gap[p] = int'(rnd(24));
    end
    set_vls(40, 12);
    set_frames(120);
    shared_vl_pct = 25;
    drop_pct = 12;
    empty_pct = 5;
    mcast_pct = 30;
    tt_read_pct = 30;
    ingress_gap = 12;
    fork
      hold_bursts(600, 300);
    join_none
    run_ingress();
    bursts_on = 1'b0;
    drain();
    if (n_mid_drop == 0 || n_mcast == 0 || n_refused == 0 || n_empty_mask == 0)
      fail($sformatf(
           "cases not all seen: drops %0d multicast %0d refusals %0d empty %0d",
           n_mid_drop,
           n_mcast,
           n_refused,
           n_empty_mask
           ));
  endtask

  task automatic test_reset_mid_traffic();
    set_vls(30, 8);
    set_frames(1000);
    drop_pct = 10;
    mcast_pct = 30;
    ingress_gap = 2;
    fork
      run_ingress();
      hold_bursts(300, 200);
    join_none
    wait (init_seen);
    repeat (1500 + rnd(500)) @(posedge clk);
    if (n_frames < 50) fail($sformatf("only %0d frames before the reset", n_frames));
    disable fork;
    hold_egress = 1'b0;
    apply_reset();
    start_egress();
    wait (init_seen);
    set_frames(20);
    n_frames   = 0;
    n_enqueued = 0;
    run_ingress();
    drain();
  endtask

  // The egress is held until every port has a backlog, and traffic is then
  // measured while all sixteen requesters contend.
  task automatic test_full_rate();
    set_vls(0, 0);
    set_frames(30);
    len_min = 1400;
    mcast_pct = 20;
    tt_read_pct = 10;
    ingress_gap = 0;
    reread = 4;
    spread_dest = 1'b1;
    foreach (egress_gap[q]) egress_gap[q] = 0;
    hold_egress = 1'b1;
    wait (init_seen);
    measure_alloc = 1'b1;
    fork
      run_ingress();
    join_none
    wait (n_enqueued >= 7 * NUM_PORTS);
    measure_alloc = 1'b0;
    hold_egress = 1'b0;
    measure = 1'b1;
    for (int i = 0; i < 2000 && ingress_done == 0; i++) @(posedge clk);
    measure = 1'b0;
    wait (ingress_done == NUM_PORTS);
    drain();
    begin
      longint rd_min = n_cycles_busy;
      longint wr_min = n_cycles_busy;
      foreach (n_rd_valid[p]) begin
        if (n_rd_valid[p] < rd_min) rd_min = n_rd_valid[p];
        if (n_wr_valid[p] < wr_min) wr_min = n_wr_valid[p];
      end
      $display("full rate: %0d cycles, %0.2f reads and %0.2f writes granted per cycle",
               n_cycles_busy, real'(n_rd_grant) / real'(n_cycles_busy),
               real'(n_wr_grant) / real'(n_cycles_busy));
      $display("full rate: least busy reader %0.1f%%, least busy writer %0.1f%%",
               100.0 * real'(rd_min) / real'(n_cycles_busy),
               100.0 * real'(wr_min) / real'(n_cycles_busy));
      $display("full rate: worst read grant wait %0d cycles, TT %0d cycles", worst_rd_wait,
               worst_tt_wait);
      if (100 * rd_min < 80 * n_cycles_busy || 100 * wr_min < 80 * n_cycles_busy)
        fail("readers or writers not kept busy");
      if (10 * (n_rd_grant + n_wr_grant) < 35 * n_cycles_busy)
        fail("banks served fewer than 3.5 accesses per cycle");
      if (worst_rd_wait > 24 || worst_tt_wait > 8) fail("reads waited too long for a grant");
      // Nothing is returned while the egress is held, so every cycle with a request grants one.
      $display("full rate: %0d allocations granted, %0d cycles with requests and no grant",
               n_alloc_grant, n_alloc_stall);
      if (n_alloc_stall != 0 || n_alloc_grant < 7 * 6 * NUM_PORTS)
        fail("allocation did not grant one request per cycle");
    end
  endtask

  // A frame is dropped mid-way while another frame's last copy is released, at
  // offsets around the cycle in which both chains reach the walk queues.
  task automatic test_drop_release();
    int checked = 0;

    set_vls(0, 0);
    hold_egress = 1'b1;
    wait (init_seen);
    for (int copies = 1; copies <= 2; copies++) begin
      for (int a_cells = 1; a_cells <= 3; a_cells++) begin
        for (int b_cells = 0; b_cells <= 3; b_cells++) begin
          for (int offset = -3; offset <= 4; offset++) begin
            frame_c a;
            frame_c b;
            bit     refused;
            longint start;

            // Frame A queued on ports 1 and, for two copies, 2
            a = new_frame(0);
            a.length = a_cells * CELL_BYTES;
            a.ncells = a_cells;
            a.mask = (copies == 2) ? fl_pmask_t'(8'b0000_0110) : fl_pmask_t'(8'b0000_0010);
            a.desc.length = LEN_W'(a.length);
            live_frames++;
            send_frame(0, a);
            while (egress_q[1].size() == 0) @(posedge clk);
            void'(egress_q[1].pop_front());
            if (copies == 2) begin
              void'(egress_q[2].pop_front());
              release_copy(2, a);
            end

            // Frame B holds b_cells cells of a longer frame
            b = new_frame(3);
            b.length = (b_cells + 1) * CELL_BYTES;
            b.ncells = b_cells + 1;
            b.desc.length = LEN_W'(b.length);
            live_frames++;
            fill_frame(3, b, b_cells, refused);
            if (refused) fail("directed frame refused a cell");

            // Last release of A and the drop of B
            @(posedge clk);
            fork
              begin
                repeat ((offset < 0) ? -offset : 0) @(posedge clk);
                release_copy(1, a);
              end
              begin
                repeat ((offset > 0) ? offset : 0) @(posedge clk);
                commit_frame(3, b, 1'b1);
              end
            join

            // Every cell back, none twice
            start = cyc;
            while (pend_total != 0) begin
              @(posedge clk);
              if (cyc - start > DRAIN_LIMIT)
                fail($sformatf(
                     "%0d cells free, %0d held after the drop and release", free_cells, held_total
                     ));
            end
            if (int'(free_cells) + held_total != NUM_CELLS)
              fail($sformatf(
                   "%0d free and %0d allocated after the drop and release", free_cells, held_total
                   ));
            foreach (cell_returning[c]) begin
              if (cell_returning[c]) fail($sformatf("cell %0d never returned", c));
            end
            checked++;
          end
        end
      end
    end
    drain();
    $display(
        "drop and release: %0d cases, %0d cells returned, %0d same-cycle handshakes, %0d same-cycle chain jobs",
        checked, n_returns, n_same_handshake, n_same_jobs);
    if (n_same_handshake < 12 || n_same_jobs < 12)
      fail("drop and last release did not meet in the same cycle");
  endtask

  // MAIN
  initial begin
    int seed;
    seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($value$plusargs("fixed_seed=%d", seed));
    rng_state = rng_state ^ (64'(seed) * 64'hD6E8_FEB8_6659_FD93);
    void'(rnd(1));

    default_cfg();
    clear_model();
    idle_inputs();
    apply_reset();
    start_egress();

    case (test_name)
      "basic": test_basic();
      "multicast": test_multicast();
      "quota": test_quota();
      "reserve": test_reserve();
      "random_1", "random_2", "random_3": begin
        watchdog_limit = 400000;
        test_random();
      end
      "reset_mid_traffic": test_reset_mid_traffic();
      "full_rate": test_full_rate();
      "drop_release_same_cycle": test_drop_release();
      default: fail({"unknown test ", test_name});
    endcase
    probe_counters();

    $display("%0d frames, %0d enqueued, %0d words read, %0d refusals (%0d checked exactly)",
             n_frames, n_enqueued, n_words_read, n_refused, n_exact - n_exact_grant);
    $display("initialization took %0d cycles, run ended at cycle %0d", init_cycles, cyc);
    if (!failed) $display("TEST PASS");
    $finish;
  end

endmodule
