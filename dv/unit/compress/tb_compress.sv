// Unit testbench of the compression engine against the C reference model.
module tb_compress;
  import fl_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void cm_config(
    input int          f,
    input int unsigned p_ns,
    input int unsigned tco_ns,
    input int          cluster_len,
    input int          enabled
  );
  import "DPI-C" function void cm_reset();
  import "DPI-C" function void cm_probe(
    input longint          cyc,
    input longint unsigned free_lo,
    input int unsigned     free_hi
  );
  import "DPI-C" function int cm_record(
    input longint          cyc,
    input int              port,
    input int              pcf_type,
    input int              cycle,
    input int unsigned     memb,
    input longint unsigned ctime,
    input longint unsigned tp_lo,
    input int unsigned     tp_hi,
    input longint unsigned free_lo,
    input int unsigned     free_hi,
    input int              synced,
    input int              cur_cycle
  );
  import "DPI-C" function longint cm_match(
    input int              pcf_type,
    input int              cycle,
    input int unsigned     memb,
    input longint unsigned ctime,
    input int              count,
    input longint unsigned tcp_lo,
    input int unsigned     tcp_hi
  );
  import "DPI-C" function int cm_overdue(
    input longint cyc,
    input int     limit
  );
  import "DPI-C" function void cm_print_open();
  import "DPI-C" function int cm_live();
  import "DPI-C" function int cm_unmatched();
  import "DPI-C" function int cm_closed_total();

  localparam longint unsigned STEP = 64'd154206;  // 2.353 ns in 2^-16 ns
  localparam fl_time_t LAG = fl_time_t'(PERM_LAG_NS) << FRAC_W;
  // A record reaches the engine seven cycles after the permanence queue finds it due
  localparam fl_time_t FEED_LAG = LAG + fl_time_t'(7) * fl_time_t'(STEP);
  localparam fl_time_t LSB = fl_time_t'(1);
  // Cycles from a close to the pulse: the close can come CLOSE_MARGIN_NS +
  // PERM_LAG_NS after a window end, and tcp can be TCO_MIN_NS after it.
  localparam int LAT_LIMIT = ((TCO_MIN_NS - CLOSE_MARGIN_NS - PERM_LAG_NS) * 1000) / 2353;
  localparam int DROP_LIMIT = 12;
  localparam int VL_BASE = 'hA00;  // records carry a VL index of their cycle and SM
  localparam int R_IGNORED = 0;
  localparam int R_JOINED = 1;
  localparam int R_OPENED = 2;
  localparam int R_DUPLICATE = 3;
  localparam int R_DROPPED = 4;

  // DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  fl_cfg_t                    cfg = '0;
  fl_time_t                   free_time;
  logic                       synced = 1'b0;
  logic         [CYCLE_W-1:0] cur_cycle = '0;
  logic                       rec_valid = 1'b0;
  fl_perm_rec_t               rec = '0;
  logic                       cmp_valid;
  fl_cmp_pcf_t                cmp;
  fl_drop_ev_t                drop;

  always #5 clk = ~clk;

  fl_compress u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_free_time(free_time),
      .i_synced   (synced),
      .i_cycle    (cur_cycle),
      .i_rec_valid(rec_valid),
      .i_rec      (rec),
      .o_cmp_valid(cmp_valid),
      .o_cmp      (cmp),
      .o_drop     (drop)
  );

  // TEST STATE
  // The test body writes the *_next values at the falling edge; the driver
  // applies them at the rising edge and tells the model in the same step.
  typedef struct {
    int     port;
    int     vl;
    longint cyc;
  } drop_exp_t;

  fl_cfg_t                    cfg_next;
  fl_cfg_t                    cfg_cur;
  logic                       synced_next = 1'b0;
  logic         [CYCLE_W-1:0] cycle_next = '0;
  logic                       rst_req = 1'b1;
  fl_perm_rec_t               sched                [$];
  drop_exp_t                  drop_q               [$];
  fl_cmp_pcf_t                outs                 [$];
  longint                     out_close            [$];
  longint                     cyc = 0;
  longint                     watchdog = 1000;
  logic                       out_ok = 1'b0;
  int                         n_rec = 0;
  int                         n_result             [5] = '{0, 0, 0, 0, 0};
  int                         n_out = 0;
  int                         n_drop_seen = 0;
  longint                     max_lat = 0;
  real                        min_slack_ns = 1.0e9;
  int unsigned                rs = 32'h1234_5678;

  task automatic fail_test(string why);
    $display("TEST FAIL %s", why);
    $finish;
  endtask

  // OUTPUT CHECKS
  task automatic check_cmp();
    longint close_cyc;
    real    slack;
    close_cyc = cm_match(
        int'(cmp.pcf_type),
        int'(cmp.cycle),
        cmp.membership,
        cmp.cluster_time,
        int'(cmp.count),
        cmp.tcp[63:0],
        32'(cmp.tcp[79:64])
    );
    if (close_cyc < 0) begin
      $display("dut: type %x cycle %0d memb %08x ctime %0d count %0d tcp %0h", cmp.pcf_type,
               cmp.cycle, cmp.membership, cmp.cluster_time, cmp.count, cmp.tcp);
      cm_print_open();
      fail_test("unexpected compressed PCF");
    end
    if (cyc - close_cyc > max_lat) begin
      max_lat = cyc - close_cyc;
    end
    if (cmp.tcp <= free_time) begin
      fail_test($sformatf("compressed PCF of cycle %0d after its compression point", cmp.cycle));
    end
    slack = real'(cmp.tcp - free_time) / 65536.0;
    if (slack < min_slack_ns) begin
      min_slack_ns = slack;
    end
    outs.push_back(cmp);
    out_close.push_back(close_cyc);
    n_out++;
  endtask

  task automatic check_drop();
    if (drop_q.size() == 0) begin
      fail_test($sformatf("unexpected drop event, port %0d", drop.port));
    end
    if (int'(drop.port) != drop_q[0].port || drop.reason != DROP_NO_PROCESS || !drop.vl_known
        || int'(drop.vl_idx) != drop_q[0].vl) begin
      fail_test($sformatf(
                "drop event port %0d reason %0d VL %0h (known %0d), expected port %0d NO_PROCESS VL %0h",
                drop.port,
                drop.reason,
                drop.vl_idx,
                drop.vl_known,
                drop_q[0].port,
                drop_q[0].vl
                ));
    end
    void'(drop_q.pop_front());
    n_drop_seen++;
  endtask

  // DRIVER
  always @(posedge clk) begin
    fl_time_t free_next;
    int       result;
    cyc++;
    if (cyc > watchdog) begin
      fail_test("watchdog");
    end

    if (out_ok && cmp_valid) begin
      check_cmp();
    end
    if (out_ok && drop.valid) begin
      check_drop();
    end
    out_ok = rst_n;
    if (!rst_n) begin
      cm_reset();
      drop_q.delete();
    end
    if (cm_overdue(cyc, LAT_LIMIT) != 0) begin
      fail_test("compressed PCF missing or late");
    end
    if (drop_q.size() != 0 && cyc - drop_q[0].cyc > DROP_LIMIT) begin
      fail_test("drop event missing");
    end

    free_next = free_time + fl_time_t'(STEP);
    free_time <= free_next;
    rst_n     <= !rst_req;
    synced    <= synced_next;
    cur_cycle <= cycle_next;
    if (cfg_next != cfg_cur) begin
      cfg_cur = cfg_next;
      cfg <= cfg_next;
      cm_config(int'(cfg_next.f), cfg_next.obs_window, cfg_next.tco, int'(cfg_next.cluster_len),
                int'(cfg_next.role == ROLE_CM && cfg_next.engine_en));
    end
    if (rst_req) begin
      sched.delete();
    end

    if (!rst_req && sched.size() != 0 && sched[0].tp + FEED_LAG < free_next) begin
      rec       <= sched[0];
      rec_valid <= 1'b1;
      result = cm_record(
        cyc,
        int'(sched[0].port),
        int'(sched[0].pcf_type),
        int'(sched[0].cycle),
        sched[0].membership,
        sched[0].cluster_time,
        sched[0].tp[63:0],
        32'(sched[0].tp[79:64]),
        free_next[63:0],
        32'(free_next[79:64]),
        int'(synced_next),
        int'(cycle_next)
      );
      n_rec++;
      n_result[result]++;
      if (result == R_DROPPED) begin
        drop_q.push_back('{port: int'(sched[0].port), vl: int'(sched[0].vl_idx), cyc: cyc});
      end
      void'(sched.pop_front());
    end else begin
      rec_valid <= 1'b0;
      if (!rst_req) begin
        cm_probe(cyc, free_next[63:0], 32'(free_next[79:64]));
      end
    end
  end

  // HELPERS
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic fl_time_t ns(longint unsigned value);
    return fl_time_t'(value) << FRAC_W;
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    rs = rs ^ (rs << 13);
    rs = rs ^ (rs >> 17);
    rs = rs ^ (rs << 5);
    return (range == 0) ? 0 : rs % range;
  endfunction

  function automatic fl_perm_rec_t mkrec(int sm, logic [3:0] pcf_type, int cycle_no,
                                         logic [63:0] ctime, fl_time_t tp);
    fl_perm_rec_t r;
    r              = '0;
    r.port         = PORT_W'(sm);
    r.vl_idx       = VL_IDX_W'(VL_BASE + 32 * cycle_no + sm);
    r.pcf_type     = pcf_type;
    r.cycle        = CYCLE_W'(cycle_no);
    r.membership   = 32'b1 << sm;
    r.cluster_time = ctime;
    r.tp           = tp;
    return r;
  endfunction

  // Records wait in permanence order, equal points in arrival order
  task automatic add(fl_perm_rec_t r);
    int i;
    i = sched.size();
    while (i > 0 && sched[i-1].tp > r.tp) begin
      i--;
    end
    sched.insert(i, r);
  endtask

  task automatic add_rec(int sm, logic [3:0] pcf_type, int cycle_no, logic [63:0] ctime,
                         fl_time_t tp);
    add(mkrec(sm, pcf_type, cycle_no, ctime, tp));
  endtask

  task automatic set_sync(int f, int p_ns, int tco_ns, int cluster_len);
    cfg_next.f           = 2'(f);
    cfg_next.obs_window  = p_ns;
    cfg_next.tco         = tco_ns;
    cfg_next.cluster_len = CLUSTER_LEN_W'(cluster_len);
    tick(4);
  endtask

  // Wait reset_at every record is out, the model holds no process and the DUT
  // has matched every expectation, then watch for strays
  task automatic settle(longint limit = 200000);
    longint start;
    start = cyc;
    while (!(sched.size() == 0 && cm_live() == 0 && cm_unmatched() == 0 && drop_q.size() == 0)) begin
      if (cyc - start > limit) begin
        cm_print_open();
        fail_test("traffic did not settle");
      end
      tick();
    end
    tick(LAT_LIMIT + 10);
  endtask

  function automatic int popcount(logic [31:0] value);
    return $countones(value);
  endfunction

  // Directed expectation on the outputs gathered since the last clear
  task automatic expect_out(string what, logic [3:0] pcf_type, int cycle_no, logic [31:0] memb,
                            int count);
    int found;
    found = 0;
    foreach (outs[i]) begin
      if (outs[i].pcf_type == pcf_type && int'(outs[i].cycle) == cycle_no
          && outs[i].membership == memb && int'(outs[i].count) == count) begin
        found++;
      end
    end
    if (found != 1) begin
      fail_test($sformatf(
                "%s: %0d outputs of cycle %0d membership %08x count %0d",
                what,
                found,
                cycle_no,
                memb,
                count
                ));
    end
  endtask

  task automatic expect_total(string what, int count);
    if (outs.size() != count) begin
      fail_test($sformatf("%s: %0d outputs, expected %0d", what, outs.size(), count));
    end
  endtask

  task automatic do_reset(int cycles);
    rst_req = 1'b1;
    tick(cycles);
    rst_req = 1'b0;
  endtask

  // EDGE
  task automatic test_edge();
    fl_time_t t;
    set_sync(1, 1000, 1000, 16);

    // Point on the end of window 1 opens window 2, point on the last end opens a new process
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 1, 64'd100, t);
    add_rec(1, PCF_TYPE_IN, 1, 64'd100, t + ns(500));
    add_rec(2, PCF_TYPE_IN, 1, 64'd100, t + ns(1000));
    add_rec(3, PCF_TYPE_IN, 1, 64'd100, t + ns(2000));
    settle();
    expect_total("edge a", 2);
    expect_out("edge a", PCF_TYPE_IN, 1, 32'h7, 3);
    expect_out("edge a", PCF_TYPE_IN, 1, 32'h8, 1);

    // Lone point closes at the end of window 1; one LSB before an edge stays inside
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 2, 64'd200, t);
    add_rec(1, PCF_TYPE_IN, 2, 64'd200, t + ns(1000));
    add_rec(2, PCF_TYPE_IN, 2, 64'd200, t + ns(2000) - LSB);
    add_rec(3, PCF_TYPE_IN, 2, 64'd200, t + ns(3000) - LSB);
    settle();
    expect_total("edge b", 2);
    expect_out("edge b", PCF_TYPE_IN, 2, 32'h1, 1);
    expect_out("edge b", PCF_TYPE_IN, 2, 32'he, 3);

    // Empty window 2 closes the process at its end
    set_sync(2, 1000, 1000, 16);
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 3, 64'd300, t);
    add_rec(1, PCF_TYPE_IN, 3, 64'd300, t + ns(100));
    add_rec(2, PCF_TYPE_IN, 3, 64'd300, t + ns(2000));
    settle();
    expect_total("edge c", 2);
    expect_out("edge c", PCF_TYPE_IN, 3, 32'h3, 2);
    expect_out("edge c", PCF_TYPE_IN, 3, 32'h4, 1);

    // Three windows with points on each edge
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 4, 64'd400, t);
    add_rec(1, PCF_TYPE_IN, 4, 64'd400, t + ns(10));
    add_rec(2, PCF_TYPE_IN, 4, 64'd400, t + ns(1000));
    add_rec(3, PCF_TYPE_IN, 4, 64'd400, t + ns(2000));
    add_rec(4, PCF_TYPE_IN, 4, 64'd400, t + ns(3000) - LSB);
    add_rec(5, PCF_TYPE_IN, 4, 64'd400, t + ns(3000));
    settle();
    expect_total("edge d", 2);
    expect_out("edge d", PCF_TYPE_IN, 4, 32'h1f, 5);
    expect_out("edge d", PCF_TYPE_IN, 4, 32'h20, 1);

    // Window 1 with one point after window ends on the timer only
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_CA, 5, 64'd500, t);
    add_rec(1, PCF_TYPE_CA, 5, 64'd500, t + ns(1000) - LSB);
    add_rec(2, PCF_TYPE_CA, 6, 64'd500, t + ns(10));
    settle();
    expect_total("edge e", 2);
    expect_out("edge e", PCF_TYPE_CA, 5, 32'h3, 2);
    expect_out("edge e", PCF_TYPE_CA, 6, 32'h4, 1);
  endtask

  // ADJACENT
  task automatic test_adjacent();
    fl_time_t t;
    set_sync(1, 2000, 2000, 16);
    synced_next = 1'b1;
    cycle_next  = 8'd7;

    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 4; i++) begin
      add_rec(i, PCF_TYPE_IN, 7, 64'd7000, t + ns(300 * i));
      add_rec(4 + i, PCF_TYPE_IN, 8, 64'd8000, t + ns(150 + 300 * i));
    end
    add_rec(8, PCF_TYPE_IN, 9, 64'd9000, t + ns(200));
    add_rec(9, PCF_TYPE_CA, 9, 64'd9000, t + ns(250));
    add_rec(10, PCF_TYPE_CA, 9, 64'd9000, t + ns(260));
    settle();
    expect_total("adjacent", 3);
    expect_out("adjacent", PCF_TYPE_IN, 7, 32'h0f, 4);
    expect_out("adjacent", PCF_TYPE_IN, 8, 32'hf0, 4);
    expect_out("adjacent", PCF_TYPE_CA, 9, 32'h600, 2);

    // Four keys at once fill the engine and a fifth finds no process
    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 3; i++) begin
      add_rec(i, PCF_TYPE_IN, 7, 64'd7000, t + ns(40 * i));
      add_rec(4 + i, PCF_TYPE_IN, 8, 64'd8000, t + ns(10 + 40 * i));
      add_rec(8 + i, PCF_TYPE_CA, 3, 64'd3000, t + ns(20 + 40 * i));
      add_rec(12 + i, PCF_TYPE_CA, 3, 64'd3001, t + ns(30 + 40 * i));
    end
    add_rec(16, PCF_TYPE_CA, 3, 64'd3002, t + ns(200));
    settle();
    if (n_result[R_DROPPED] != 1 || n_drop_seen != 1) begin
      fail_test("adjacent: fifth key not dropped");
    end
    expect_total("adjacent full", 4);
    expect_out("adjacent full", PCF_TYPE_IN, 7, 32'h7, 3);
    expect_out("adjacent full", PCF_TYPE_IN, 8, 32'h70, 3);
    expect_out("adjacent full", PCF_TYPE_CA, 3, 32'h700, 3);
    expect_out("adjacent full", PCF_TYPE_CA, 3, 32'h7000, 3);

    // A record on the end of two full processes closes them and takes a slot at once
    set_sync(0, 1000, 2000, 16);
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 7, 64'd7000, t);
    add_rec(1, PCF_TYPE_IN, 8, 64'd8000, t);
    add_rec(2, PCF_TYPE_CA, 3, 64'd3000, t + ns(30));
    add_rec(3, PCF_TYPE_CA, 3, 64'd3001, t + ns(40));
    add_rec(4, PCF_TYPE_CA, 3, 64'd3002, t + ns(1000));
    add_rec(5, PCF_TYPE_CA, 3, 64'd3003, t + ns(1000) + LSB);
    add_rec(6, PCF_TYPE_CA, 3, 64'd3004, t + ns(1040));
    settle();
    if (n_result[R_DROPPED] != 1) begin
      fail_test("adjacent reuse: a freed slot was not taken");
    end
    expect_total("adjacent reuse", 7);
  endtask

  // WRAP
  task automatic wrap_case(int cluster_len);
    fl_time_t t;
    int       last;
    last = cluster_len - 1;
    set_sync(1, 1500, 2000, cluster_len);
    synced_next = 1'b1;
    cycle_next  = CYCLE_W'(last);

    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 3; i++) begin
      add_rec(i, PCF_TYPE_IN, last, 64'd1000, t + ns(200 * i));
      add_rec(3 + i, PCF_TYPE_IN, 0, 64'd2000, t + ns(100 + 200 * i));
    end
    add_rec(6, PCF_TYPE_IN, 1, 64'd3000, t + ns(50));
    add_rec(7, PCF_TYPE_IN, last - 1, 64'd1000, t + ns(60));
    settle();
    expect_total($sformatf("wrap %0d", cluster_len), 2);
    expect_out("wrap", PCF_TYPE_IN, last, 32'h07, 3);
    expect_out("wrap", PCF_TYPE_IN, 0, 32'h38, 3);

    // After the wrap, cycles 0 and 1 are the window
    cycle_next = 8'd0;
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 0, 64'd2000, t);
    add_rec(1, PCF_TYPE_IN, 1, 64'd3000, t + ns(5));
    add_rec(2, PCF_TYPE_IN, last, 64'd1000, t + ns(10));
    settle();
    expect_total("wrap after", 2);
    expect_out("wrap after", PCF_TYPE_IN, 0, 32'h1, 1);
    expect_out("wrap after", PCF_TYPE_IN, 1, 32'h2, 1);
  endtask

  task automatic test_wrap();
    wrap_case(4);
    wrap_case(256);
  endtask

  // KCOUNT
  task automatic test_kcount();
    fl_time_t        t;
    int              perm [32];
    logic     [31:0] memb;
    for (int f = 0; f <= MAX_F; f++) begin
      set_sync(f, 1000, 600, 64);
      for (int k = 1; k <= NUM_SM; k++) begin
        for (int i = 0; i < NUM_SM; i++) begin
          perm[i] = i;
        end
        for (int i = NUM_SM - 1; i > 0; i--) begin
          int j;
          int x;
          j       = int'(rnd(i + 1));
          x       = perm[i];
          perm[i] = perm[j];
          perm[j] = x;
        end
        outs.delete();
        memb = '0;
        t    = free_time + ns(1000);
        add_rec(perm[0], PCF_TYPE_IN, k, 64'(f), t);
        memb[perm[0]] = 1'b1;
        for (int i = 1; i < k; i++) begin
          add_rec(perm[i], PCF_TYPE_IN, k, 64'(f), t + (fl_time_t'(rnd(32'd999 << 16)) + 1));
          memb[perm[i]] = 1'b1;
        end
        settle();
        expect_total($sformatf("kcount f %0d k %0d", f, k), 1);
        expect_out("kcount", PCF_TYPE_IN, k, memb, k);
      end
    end
  endtask

  // BABBLER
  task automatic babbler_round(int first_drop_count);
    fl_time_t t;
    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 4; i++) begin
      add_rec(3, PCF_TYPE_IN, 21 + i, 64'd5000, t + ns(10 * i));
    end
    add_rec(0, PCF_TYPE_IN, 20, 64'd5000, t + ns(100));
    add_rec(1, PCF_TYPE_IN, 20, 64'd5000, t + ns(200));
    add_rec(2, PCF_TYPE_IN, 20, 64'd5000, t + ns(300));
    add_rec(4, PCF_TYPE_IN, 20, 64'd5000, t + ns(400));
    settle();
    expect_total("babbler", 2);
    expect_out("babbler", PCF_TYPE_IN, 21, 32'h08, 1);
    expect_out("babbler", PCF_TYPE_IN, 20, 32'h17, 4);
    if (n_drop_seen != first_drop_count) begin
      fail_test($sformatf("babbler: %0d drops, expected %0d", n_drop_seen, first_drop_count));
    end
  endtask

  task automatic test_babbler();
    fl_time_t t;
    set_sync(1, 2000, 2000, 64);

    // Unsynchronized, only the opener rule holds the babbler
    babbler_round(3);

    // Synchronized, the cycle filter removes the made-up cycles first
    synced_next = 1'b1;
    cycle_next  = 8'd20;
    babbler_round(3);

    // Four babblers hold the four processes, the good points find none
    synced_next = 1'b0;
    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 4; i++) begin
      add_rec(8 + i, PCF_TYPE_IN, 30 + i, 64'd6000, t + ns(10 * i));
      add_rec(i, PCF_TYPE_IN, 29, 64'd6000, t + ns(100 + 10 * i));
    end
    add_rec(8, PCF_TYPE_IN, 34, 64'd6000, t + ns(200));
    settle();
    expect_total("babbler full", 4);
    for (int i = 0; i < 4; i++) begin
      expect_out("babbler full", PCF_TYPE_IN, 30 + i, 32'h100 << i, 1);
    end
    if (n_drop_seen != 3 + 5) begin
      fail_test($sformatf("babbler full: %0d drops, expected 8", n_drop_seen));
    end

    // A process that ends on the bit's next record no longer holds the bit
    set_sync(0, 1000, 2000, 64);
    outs.delete();
    t = free_time + ns(1000);
    add_rec(3, PCF_TYPE_IN, 21, 64'd7000, t);
    add_rec(3, PCF_TYPE_IN, 22, 64'd7000, t + ns(1000));
    add_rec(3, PCF_TYPE_IN, 23, 64'd7000, t + ns(1500));
    settle();
    expect_total("babbler release", 2);
    expect_out("babbler release", PCF_TYPE_IN, 21, 32'h8, 1);
    expect_out("babbler release", PCF_TYPE_IN, 22, 32'h8, 1);
    if (n_drop_seen != 9) begin
      fail_test($sformatf("babbler release: %0d drops, expected 9", n_drop_seen));
    end
  endtask

  // SYNCFILTER
  task automatic test_syncfilter();
    fl_time_t t;
    set_sync(1, 1000, 2000, 64);
    synced_next = 1'b1;
    cycle_next  = 8'd10;

    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 10, 64'd1, t);
    add_rec(1, PCF_TYPE_IN, 10, 64'd1, t + ns(20));
    add_rec(2, PCF_TYPE_IN, 11, 64'd1, t + ns(30));
    add_rec(3, PCF_TYPE_IN, 11, 64'd1, t + ns(40));
    add_rec(4, PCF_TYPE_IN, 12, 64'd1, t + ns(50));
    add_rec(5, PCF_TYPE_IN, 9, 64'd1, t + ns(60));
    add_rec(6, PCF_TYPE_IN, 40, 64'd1, t + ns(70));
    add_rec(7, PCF_TYPE_CA, 40, 64'd1, t + ns(80));
    add_rec(8, PCF_TYPE_CA, 40, 64'd1, t + ns(90));
    settle();
    expect_total("syncfilter", 3);
    expect_out("syncfilter", PCF_TYPE_IN, 10, 32'h3, 2);
    expect_out("syncfilter", PCF_TYPE_IN, 11, 32'hc, 2);
    expect_out("syncfilter", PCF_TYPE_CA, 40, 32'h180, 2);
    if (n_result[R_IGNORED] != 3 || n_drop_seen != 0) begin
      fail_test("syncfilter: wrong number of ignored records or drops");
    end

    // The window moves with the cycle
    cycle_next = 8'd11;
    outs.delete();
    t = free_time + ns(1000);
    add_rec(4, PCF_TYPE_IN, 12, 64'd1, t);
    add_rec(0, PCF_TYPE_IN, 10, 64'd1, t + ns(10));
    settle();
    expect_total("syncfilter moved", 1);
    expect_out("syncfilter moved", PCF_TYPE_IN, 12, 32'h10, 1);

    // Unsynchronized, any cycle is compressed
    synced_next = 1'b0;
    outs.delete();
    t = free_time + ns(1000);
    add_rec(6, PCF_TYPE_IN, 40, 64'd1, t);
    settle();
    expect_total("syncfilter unsynced", 1);
    expect_out("syncfilter unsynced", PCF_TYPE_IN, 40, 32'h40, 1);
  endtask

  // DUPLICATES
  task automatic test_duplicates();
    fl_time_t t;
    set_sync(1, 2000, 2000, 64);

    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 5, 64'd50, t);
    add_rec(1, PCF_TYPE_IN, 5, 64'd50, t + ns(100));
    add_rec(0, PCF_TYPE_IN, 5, 64'd50, t + ns(200));
    add_rec(1, PCF_TYPE_IN, 5, 64'd50, t + ns(1500));
    add_rec(2, PCF_TYPE_IN, 5, 64'd50, t + ns(1800));
    add_rec(0, PCF_TYPE_IN, 5, 64'd50, t + ns(2500));
    settle();
    expect_total("duplicates", 1);
    expect_out("duplicates", PCF_TYPE_IN, 5, 32'h7, 3);

    // Back-to-back duplicates of the opener, then the same key after close
    outs.delete();
    t = free_time + ns(1000);
    add_rec(5, PCF_TYPE_IN, 6, 64'd60, t);
    add_rec(5, PCF_TYPE_IN, 6, 64'd60, t);
    add_rec(6, PCF_TYPE_IN, 6, 64'd60, t);
    add_rec(5, PCF_TYPE_IN, 6, 64'd60, t);
    add_rec(5, PCF_TYPE_IN, 6, 64'd60, t + ns(8000));
    settle();
    expect_total("duplicates burst", 2);
    expect_out("duplicates burst", PCF_TYPE_IN, 6, 32'h60, 2);
    expect_out("duplicates burst", PCF_TYPE_IN, 6, 32'h20, 1);
    if (n_result[R_DUPLICATE] != 5 || n_drop_seen != 0) begin
      fail_test($sformatf(
                "duplicates: %0d duplicates, %0d drops", n_result[R_DUPLICATE], n_drop_seen));
    end
  endtask

  // TCO_MIN
  task automatic test_tco_min();
    fl_time_t t;

    // Four lone points close together on the timer, tcc = 0
    set_sync(0, 500, TCO_MIN_NS, 64);
    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 4; i++) begin
      add_rec(i, PCF_TYPE_IN, 40 + i, 64'd0, t);
    end
    settle();
    expect_total("tco_min timer", 4);

    // Closed by a record on the edge
    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 44, 64'd0, t);
    add_rec(1, PCF_TYPE_IN, 44, 64'd0, t);
    add_rec(2, PCF_TYPE_IN, 45, 64'd0, t + ns(500));
    settle();
    expect_total("tco_min record", 2);

    // Three windows each, four processes closing at once
    set_sync(2, 700, TCO_MIN_NS, 64);
    outs.delete();
    t = free_time + ns(1000);
    for (int i = 0; i < 4; i++) begin
      add_rec(4 * i, PCF_TYPE_CA, 46, 64'(i), t);
      add_rec(4 * i + 1, PCF_TYPE_CA, 46, 64'(i), t);
      add_rec(4 * i + 2, PCF_TYPE_CA, 46, 64'(i), t + ns(700));
      add_rec(4 * i + 3, PCF_TYPE_CA, 46, 64'(i), t + ns(1400));
    end
    settle();
    expect_total("tco_min windows", 4);
    if (max_lat >= LAT_LIMIT) begin
      fail_test($sformatf("tco_min: latency %0d cycles", max_lat));
    end
  endtask

  // SORT_QUEUE
  // Four full processes close on the timer in one cycle and enter the sorter
  // one a cycle. Tco is at its minimum and f = 0 with every point within 1 ns of
  // tp1, so tcp lies as close to the close as the configuration allows.
  task automatic sort_queue_round(string what, int counts[4]);
    fl_time_t t;
    longint   close_cyc;
    outs.delete();
    out_close.delete();
    t = free_time + ns(1000);
    for (int p = 0; p < 4; p++) begin
      add_rec(p, PCF_TYPE_IN, 60 + p, 64'(p), t);
    end
    for (int p = 0; p < 4; p++) begin
      for (int i = 1; i < counts[p]; i++) begin
        add_rec((p + i) % NUM_SM, PCF_TYPE_IN, 60 + p, 64'(p), t + fl_time_t'(rnd(32'hffff)));
      end
    end
    settle();
    expect_total(what, 4);
    for (int p = 0; p < 4; p++) begin
      logic [31:0] memb;
      memb = '0;
      for (int i = 0; i < counts[p]; i++) begin
        memb[(p+i)%NUM_SM] = 1'b1;
      end
      expect_out(what, PCF_TYPE_IN, 60 + p, memb, counts[p]);
    end
    close_cyc = out_close[0];
    foreach (out_close[i]) begin
      if (out_close[i] != close_cyc) begin
        fail_test($sformatf(
                  "%s: processes closed in cycles %0d and %0d", what, close_cyc, out_close[i]));
      end
    end
  endtask

  task automatic test_sort_queue();
    int counts[4];
    set_sync(0, 500, TCO_MIN_NS, 64);

    counts = '{32, 32, 32, 32};
    sort_queue_round("sort_queue full", counts);
    counts = '{5, 32, 9, 17};
    sort_queue_round("sort_queue mixed", counts);
    counts = '{1, 2, 3, 32};
    sort_queue_round("sort_queue small", counts);
    // The model closes on the edge before the first cycle at the window end
    // plus 352 ns, so the 20 cycles of the specification read as 21 here.
    if (max_lat > 21 || min_slack_ns <= 0.0) begin
      fail_test($sformatf("sort_queue: latency %0d cycles, slack %0.1f ns", max_lat, min_slack_ns));
    end
  endtask

  // CLOSE_BURST
  // Four processes of 32 points close in consecutive cycles, and records for
  // new keys follow at once. Every closed slot must be free at its close, so
  // the last new key finds the slot of the last process to close.
  task automatic close_burst_fill(fl_time_t t, int cycle_base);
    for (int p = 0; p < 4; p++) begin
      add_rec(p, PCF_TYPE_IN, cycle_base + p, 64'(p), t + fl_time_t'(p) * fl_time_t'(STEP));
    end
    for (int p = 0; p < 4; p++) begin
      for (int i = 1; i < NUM_SM; i++) begin
        add_rec((p + i) % NUM_SM, PCF_TYPE_IN, cycle_base + p, 64'(p), t + ns(100) + fl_time_t'(rnd(
                32'd300 << 16)));
      end
    end
  endtask

  task automatic close_burst_check(string what, int cycle_base, int new_base);
    if (n_result[R_DROPPED] != 0 || n_drop_seen != 0) begin
      fail_test($sformatf("%s: %0d records dropped", what, n_drop_seen));
    end
    expect_total(what, 8);
    for (int p = 0; p < 4; p++) begin
      expect_out(what, PCF_TYPE_IN, cycle_base + p, 32'hffff_ffff, 32);
      expect_out(what, PCF_TYPE_IN, new_base + p, 32'h100 << p, 1);
    end
  endtask

  task automatic test_close_burst();
    fl_time_t t;
    fl_time_t w;
    set_sync(0, 1000, 2000, 128);

    // The new records close the four processes themselves, one a cycle
    outs.delete();
    t = free_time + ns(1000);
    w = t + ns(1000);
    close_burst_fill(t, 70);
    for (int q = 0; q < 4; q++) begin
      add_rec(8 + q, PCF_TYPE_IN, 80 + q, 64'(q), w + fl_time_t'(q) * fl_time_t'(STEP) + LSB);
    end
    settle();
    close_burst_check("close_burst records", 70, 80);

    // The four close on the timer in consecutive cycles, and the new records
    // come in the cycle right after the last close
    outs.delete();
    t = free_time + ns(1000);
    w = t + ns(1000) + fl_time_t'(3) * fl_time_t'(STEP);
    close_burst_fill(t, 90);
    for (int q = 0; q < 4; q++) begin
      add_rec(8 + q, PCF_TYPE_IN, 100 + q, 64'(q), w + ns(1));
    end
    settle();
    close_burst_check("close_burst timer", 90, 100);
  endtask

  // PERM_BURST
  // f = 1, P = 200 ns. Two points open the process and 30 more come 398 ns
  // later, inside window 2, with two INs of a made-up cycle among them. The
  // 32 records fill the permanence queue, which releases them one a cycle
  // from 654 ns on, and the two that compression ignores leave cycles without
  // a point near the end. Every point with a permanence point in the windows
  // joins the one process.
  task automatic test_perm_burst();
    fl_time_t t;
    set_sync(1, 200, 1000, 64);
    synced_next = 1'b1;
    cycle_next  = 8'd30;

    outs.delete();
    t = free_time + ns(1000);
    add_rec(0, PCF_TYPE_IN, 30, 64'd300, t);
    add_rec(1, PCF_TYPE_IN, 30, 64'd300, t + ns(3));
    for (int i = 2; i < 26; i++) begin
      add_rec(i, PCF_TYPE_IN, 30, 64'd300, t + ns(398));
    end
    for (int i = 0; i < 2; i++) begin
      add_rec(i, PCF_TYPE_IN, 40, 64'd300, t + ns(398));
    end
    for (int i = 26; i < 32; i++) begin
      add_rec(i, PCF_TYPE_IN, 30, 64'd300, t + ns(398));
    end
    settle();
    if (n_result[R_IGNORED] != 2 || n_drop_seen != 0) begin
      fail_test($sformatf("perm_burst: %0d ignored, %0d drops", n_result[R_IGNORED], n_drop_seen));
    end
    expect_total("perm_burst", 1);
    expect_out("perm_burst", PCF_TYPE_IN, 30, 32'hffff_ffff, 32);
  endtask

  // FINE_OFFSETS
  // Every offset has bits below 2^-8 ns, and tcp is checked against the sorted
  // offsets at 2^-16 ns as well as against the model.
  task automatic fine_round(string what, int f, int p_ns, int tco, int cycle_no,
                            longint unsigned offsets[$]);
    fl_time_t               t;
    fl_time_t               expected;
    longint unsigned        sorted   [$];
    int                     k;
    int                     depth;
    logic            [31:0] memb;
    k      = offsets.size();
    sorted = offsets;
    sorted.sort();
    depth = (k - 1) / 2;
    if (depth > f) begin
      depth = f;
    end

    outs.delete();
    memb = '0;
    t    = free_time + ns(1000);
    for (int i = 0; i < k; i++) begin
      add_rec(i, PCF_TYPE_IN, cycle_no, 64'(cycle_no), t + fl_time_t'(offsets[i]));
      memb[i] = 1'b1;
    end
    settle();
    expect_total(what, 1);
    expect_out(what, PCF_TYPE_IN, cycle_no, memb, k);

    expected = t + ns(longint'(f + 1) * p_ns + tco) +
        fl_time_t'((sorted[depth] + sorted[k-1-depth]) >> 1);
    if (outs[0].tcp != expected) begin
      fail_test($sformatf(
                "%s: k %0d f %0d tcp %0h, expected %0h (%0d units of 2^-16 ns off)",
                what,
                k,
                f,
                outs[0].tcp,
                expected,
                longint'(outs[0].tcp - expected)
                ));
    end
  endtask

  function automatic longint unsigned fine_offset(int window, int p_ns);
    longint unsigned offset;
    offset = longint'(rnd(32'(p_ns) << 8)) << 8;
    offset |= longint'(1 + rnd(255));
    return offset + (longint'(window * p_ns) << FRAC_W);
  endfunction

  task automatic test_fine_offsets();
    longint unsigned offsets[$];

    // Three points in window 1 with f = 1 give tcc = s[1]
    set_sync(1, 1000, 1000, 64);
    for (int n = 0; n < 20; n++) begin
      longint unsigned a;
      longint unsigned b;
      a = fine_offset(0, 1000);
      b = fine_offset(0, 1000);
      while (b == a) begin
        b = fine_offset(0, 1000);
      end
      offsets = '{0, (a < b) ? a : b, (a < b) ? b : a};
      fine_round("fine_offsets three", 1, 1000, 1000, n, offsets);
    end

    // Random k, f, P and Tco. The points fill the windows in turn, so every one is kept.
    for (int n = 0; n < 150; n++) begin
      int f;
      int p_ns;
      int tco;
      int k;
      f    = int'(rnd(MAX_F + 1));
      p_ns = 200 + int'(rnd(2800));
      tco  = TCO_MIN_NS + int'(rnd(1500));
      k    = 1 + int'(rnd(NUM_SM));
      set_sync(f, p_ns, tco, 64);
      offsets = '{0};
      for (int i = 1; i < k; i++) begin
        offsets.push_back(fine_offset((i - 1) % (f + 1), p_ns));
      end
      fine_round("fine_offsets random", f, p_ns, tco, 20 + n % 40, offsets);
    end
  endtask

  // RANDOM
  // Mode 0: f = 1, twelve SMs, moderate faults. Mode 1: f = 2, 32 SMs,
  // cycle wrap at 256. Mode 2: tiny windows and dense bursts that press the
  // decision pipeline.
  task automatic test_random(int rmode, int resets);
    int       f;
    int       p_ns;
    int       tco;
    int       len;
    int       num_sm;
    int       cycle_ns;
    int       num_cycles;
    int       jitter;
    int       start_cycle;
    int       num_faulty;
    fl_time_t t0;

    case (rmode)
      0: begin
        f = 1;
        p_ns = 2000;
        tco = 3000;
        len = 16;
        num_sm = 12;
        cycle_ns = 9000;
        num_cycles = 300;
        jitter = 4000;
        start_cycle = 3;
        num_faulty = 2;
      end
      1: begin
        f = 2;
        p_ns = 1500;
        tco = 1000;
        len = 256;
        num_sm = 32;
        cycle_ns = 12000;
        num_cycles = 150;
        jitter = 2200;
        start_cycle = 200;
        num_faulty = 3;
      end
      default: begin
        f = int'(rnd(3));
        p_ns = 20 + int'(rnd(40));
        tco = 600;
        len = 8;
        num_sm = 16;
        cycle_ns = 1500;
        num_cycles = 500;
        jitter = 4 * p_ns;
        start_cycle = 5;
        num_faulty = 4;
      end
    endcase
    if (resets != 0) begin
      num_cycles = 60;
    end
    set_sync(f, p_ns, tco, len);
    $display("random mode %0d: f %0d P %0d ns, %0d SMs, %0d cycles", rmode, f, p_ns, num_sm,
             num_cycles);
    t0 = free_time + ns(2000);

    for (int n = 0; n < num_cycles; n++) begin
      int              cycle_no;
      fl_time_t        base;
      logic     [63:0] ctime;
      int              same;
      int              common;
      cycle_no = (start_cycle + n) % len;
      base     = t0 + ns(longint'(n) * cycle_ns);
      ctime    = 64'(n) * 64'(cycle_ns);
      while (free_time + ns(
          cycle_ns / 2
      ) < base) begin
        tick();
      end

      cycle_next  = CYCLE_W'(cycle_no);
      synced_next = (rmode == 0) ? (n >= 10) : ((n / 25) % 2 == 1);
      if (rmode == 0) begin
        cfg_next.role = (n >= 100 && n < 104) ? ROLE_SM : ROLE_CM;
      end else begin
        cfg_next.engine_en = !(n >= 60 && n < 63);
      end

      same   = (rnd(10) == 0);
      common = int'(rnd(jitter));
      for (int sm = 0; sm < num_sm; sm++) begin
        int       roll;
        fl_time_t tp;
        roll = int'(rnd(100));
        tp   = base + (same ? ns(common) : fl_time_t'(rnd(jitter << 16)));
        if (roll < 88) begin
          add_rec(sm, PCF_TYPE_IN, cycle_no, ctime, tp);
          if (rnd(100) < 4) begin
            add_rec(sm, PCF_TYPE_IN, cycle_no, ctime, tp + fl_time_t'(rnd(p_ns << 16)));
          end
        end
        if (sm < num_faulty && rnd(100) < 30) begin
          case (rnd(
              3
          ))
            0:
            add_rec(sm, PCF_TYPE_IN, (cycle_no + 1 + int'(rnd(4))) % len, ctime,
                    base + fl_time_t'(rnd((cycle_ns / 2) << 16)));
            1:
            add_rec(sm, PCF_TYPE_IN, cycle_no, ctime + 64'd1, base + fl_time_t'(rnd(jitter << 16)));
            default: begin
              for (int b = 0; b < 4; b++) begin
                add_rec(sm, PCF_TYPE_IN, (cycle_no + b) % len, ctime + 64'(b), base + ns(b
                        ) + fl_time_t'(rnd(jitter << 16)));
              end
            end
          endcase
        end
      end
      if (rnd(100) < 10) begin
        int       count;
        fl_time_t tp;
        count = 1 + int'(rnd(6));
        tp    = base + ns(cycle_ns / 3);
        for (int i = 0; i < count; i++) begin
          add_rec(int'(rnd(num_sm)), PCF_TYPE_CA, 0, ctime + 64'd7, tp + fl_time_t'(rnd(p_ns << 16
                  )));
        end
      end
      if (rnd(100) < 5) begin
        fl_perm_rec_t r;
        r = mkrec(int'(rnd(num_sm)), PCF_TYPE_IN, cycle_no, ctime, base + ns(rnd(jitter)));
        r.membership = (rnd(2) == 0) ? 32'h0 : 32'h0000_0300;
        add(r);
        add_rec(int'(rnd(num_sm)), PCF_TYPE_CS, cycle_no, ctime, base + ns(rnd(jitter)));
      end

      if (resets != 0 && n % 8 == 5) begin
        fl_time_t reset_at;
        reset_at = base + fl_time_t'(rnd(cycle_ns << 16));
        while (free_time < reset_at) begin
          tick();
        end
        do_reset(1 + int'(rnd(6)));
        add_rec(int'(rnd(num_sm)), PCF_TYPE_IN, cycle_no, ctime + 64'd99, free_time - ns(300));
      end
    end
    settle();
    cfg_next.role      = ROLE_CM;
    cfg_next.engine_en = 1'b1;
    if (n_out < num_cycles / 2) begin
      fail_test($sformatf("random: only %0d compressed PCFs", n_out));
    end
  endtask

  // RESET_MID
  task automatic test_reset_mid();
    fl_time_t t;
    set_sync(1, 3000, 2000, 16);

    // Processes open at reset vanish, a record in the first cycle after reset is compressed
    outs.delete();
    t = free_time + ns(500);
    for (int i = 0; i < 3; i++) begin
      add_rec(2 * i, PCF_TYPE_IN, 1 + i, 64'd10, t + ns(10 * i));
      add_rec(2 * i + 1, PCF_TYPE_IN, 1 + i, 64'd10, t + ns(100 + 10 * i));
    end
    while (sched.size() != 0) begin
      tick();
    end
    tick(50);
    if (cm_live() != 3) begin
      fail_test("reset_mid: processes not open before reset");
    end
    do_reset(5);
    add_rec(7, PCF_TYPE_IN, 9, 64'd10, free_time - ns(300));
    settle();
    expect_total("reset_mid", 1);
    expect_out("reset_mid", PCF_TYPE_IN, 9, 32'h80, 1);

    // Resets at random points of random traffic
    test_random(0, 1);
  endtask

  // MAIN
  initial begin
    string test;
    int    rseed;
    int    rmode;

    if (!$value$plusargs("test=%s", test)) begin
      test = "";
    end
    if (!$value$plusargs("rseed=%d", rseed)) begin
      rseed = 1;
    end
    if (!$value$plusargs("rmode=%d", rmode)) begin
      rmode = 0;
    end
    rs = 32'h9e37_79b9 ^ (32'(rseed) * 32'h0100_0193);
    if (rs == 0) begin
      rs = 1;
    end

    // Start 20 us below 2^32 ns so that tp1 and later points straddle bit 48
    free_time = ns((64'd1 << 32) - 64'd20000);
    if (test.substr(0, 5) == "random") begin
      free_time = ns({24'd0, 8'(rseed), 32'(rs)});
    end
    cfg_next             = '0;
    cfg_next.role        = ROLE_CM;
    cfg_next.engine_en   = 1'b1;
    cfg_next.f           = 2'd1;
    cfg_next.obs_window  = 32'd1000;
    cfg_next.tco         = 32'd1000;
    cfg_next.cluster_len = CLUSTER_LEN_W'(16);
    cfg_cur              = '1;
    watchdog             = 4_000_000;

    rst_req              = 1'b1;
    tick(8);
    rst_req = 1'b0;
    tick(8);

    case (test)
      "edge": test_edge();
      "adjacent": test_adjacent();
      "wrap": test_wrap();
      "kcount": test_kcount();
      "babbler": test_babbler();
      "syncfilter": test_syncfilter();
      "duplicates": test_duplicates();
      "tco_min": test_tco_min();
      "sort_queue": test_sort_queue();
      "close_burst": test_close_burst();
      "perm_burst": test_perm_burst();
      "fine_offsets": test_fine_offsets();
      "reset_mid": test_reset_mid();
      default: begin
        if (test.substr(0, 5) == "random") begin
          test_random(rmode, 0);
        end else begin
          fail_test($sformatf("unknown test '%s'", test));
        end
      end
    endcase

    if (n_out == 0) begin
      fail_test("no compressed PCF seen");
    end
    $display("records %0d: opened %0d joined %0d duplicate %0d dropped %0d ignored %0d", n_rec,
             n_result[R_OPENED], n_result[R_JOINED], n_result[R_DUPLICATE], n_result[R_DROPPED],
             n_result[R_IGNORED]);
    $display("compressed PCFs %0d, drop events %0d, worst latency %0d cycles, least slack %0.1f ns",
             n_out, n_drop_seen, max_lat, min_slack_ns);
    $display("TEST PASS");
    $finish;
  end

endmodule
