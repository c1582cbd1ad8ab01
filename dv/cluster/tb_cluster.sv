module tb_cluster;
  import fl_pkg::*;

  localparam int NODES = 6;
  localparam int PERIOD_PS = 2352;
  localparam longint INT_CYCLE = 42500;  // clock cycles in one 100 us integration cycle
  localparam int SAMPLE_CYCLES = 400;
  localparam int POLL_CYCLES = 850;

  // NODE INDEX
  localparam int CM1 = 0;
  localparam int CM2 = 1;
  localparam int SM1 = 2;
  localparam int SM2 = 3;
  localparam int SM3 = 4;
  localparam int SM4 = 5;

  // SYNCHRONIZATION PARAMETERS
  localparam int P_NS = 1000;
  localparam int DMAX_NS = 30000;
  localparam int TCO_NS = 1000;
  localparam int PI_NS = 1000;
  localparam int CYCLE_NS = 100000;
  localparam int DISPATCH_NS = 2000;
  localparam int CA_OFFSET_NS = 1000;
  localparam int CS_PERIOD_NS = 100000;
  localparam int LISTEN_NS = 300000;
  localparam int CA_TIMEOUT_NS = 200000;
  localparam int THRESH = 32'h0403_0302;  // loss 4, stable cycles 3, stable 3, integrate 2
  localparam int TS_SM = DISPATCH_NS + 2 * DMAX_NS + 2 * P_NS + TCO_NS;
  localparam int TS_CM = DISPATCH_NS + DMAX_NS + 2 * P_NS + TCO_NS;
  localparam int MARKER = 32'hABCD_EF01;
  localparam int NODE_FIELDS = (5 << 16) | (3 << 8);  // priority 5, domain 3
  localparam int FAULT_STEP = -21 * 50;

  // LINK MODEL AND CHECKER
  import "DPI-C" function void flk_init(int seed, int min_delay_ns, int max_delay_ns, int verbosity);
  import "DPI-C" function int flk_link_delay_ns(int n, int p);
  import "DPI-C" function void flk_set_window(longint cycles);
  import "DPI-C" function void flk_rearm(longint cycles);
  import "DPI-C" function void flk_set_faulty(int n, int faulty);
  import "DPI-C" function void flk_rule(int action, int src, int dst_mask, int kind, longint from_cycle,
                                        longint to_cycle, longint delta);
  import "DPI-C" function void flk_reset(int n, longint cycle_now, int asserted);
  import "DPI-C" function void flk_apb_write(int n, int addr, int data, longint cycle_now);
  import "DPI-C" function void flk_tx(int n, int p, longint cycle_now, longint data, int keep,
                                      int last);
  import "DPI-C" function void flk_forge(int n, int p, int kind, int cycle_no, int memb,
                                         longint ctime, longint cycle_now);
  import "DPI-C" function longint flk_rx_step(longint cycle_now, longint accepted);
  import "DPI-C" function void flk_rx_beat(int index, output longint data, output int keep,
                                           output int last);
  import "DPI-C" function longint flk_rx_next_due();
  import "DPI-C" function void flk_poll(int n, longint cycle_now, int status, int last_corr,
                                        int counts);
  import "DPI-C" function void flk_sample(int n, longint time_ns, int valid);
  import "DPI-C" function int flk_sample_end(longint cycle_now);
  import "DPI-C" function void flk_final_node(int n, int clique_count, int loss_count, int port,
                                              int reason, int count);
  import "DPI-C" function int flk_model_drops(int n, int p, int reason);
  import "DPI-C" function int flk_state_seen(int n, int state, int dut);
  import "DPI-C" function longint flk_sync_cycle();
  import "DPI-C" function longint flk_max_cs_tc();
  import "DPI-C" function int flk_report(longint cycles);
  import "DPI-C" function string flk_first_failure();
  import "DPI-C" function void flk_fail(string text);
  import "DPI-C" function int fsy_state(int node);

  // CLOCK
  logic clk = 1'b0;
  always #(PERIOD_PS / 2) clk = ~clk;

  // CORE SIGNALS
  logic [NODES-1:0] rst_n;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tvalid;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tready;
  logic [NODES-1:0][NUM_PORTS-1:0][DATA_W-1:0] rx_tdata;
  logic [NODES-1:0][NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tlast;
  logic [NODES-1:0][NUM_PORTS-1:0] tx_tvalid;
  logic [NODES-1:0][NUM_PORTS-1:0][DATA_W-1:0] tx_tdata;
  logic [NODES-1:0][NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NODES-1:0][NUM_PORTS-1:0] tx_tlast;
  logic [NODES-1:0] psel;
  logic [NODES-1:0] penable;
  logic [NODES-1:0] pwrite;
  logic [NODES-1:0][APB_AW-1:0] paddr;
  logic [NODES-1:0][31:0] pwdata;
  logic [NODES-1:0][31:0] prdata;
  logic [NODES-1:0] pready;
  logic [NODES-1:0] pslverr;
  logic [NODES-1:0][NS_W-1:0] sync_time;
  logic [NODES-1:0] sync_valid;
  logic [NODES-1:0] irq;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    fl_tte u_core (
      .i_clk       (clk),
      .i_rst_n     (rst_n[n]),
      .i_rx_tvalid (rx_tvalid[n]),
      .o_rx_tready (rx_tready[n]),
      .i_rx_tdata  (rx_tdata[n]),
      .i_rx_tkeep  (rx_tkeep[n]),
      .i_rx_tlast  (rx_tlast[n]),
      .i_rx_tuser  ('0),
      .o_tx_tvalid (tx_tvalid[n]),
      .i_tx_tready ('1),
      .o_tx_tdata  (tx_tdata[n]),
      .o_tx_tkeep  (tx_tkeep[n]),
      .o_tx_tlast  (tx_tlast[n]),
      .i_psel      (psel[n]),
      .i_penable   (penable[n]),
      .i_pwrite    (pwrite[n]),
      .i_paddr     (paddr[n]),
      .i_pwdata    (pwdata[n]),
      .i_pstrb     (4'hF),
      .i_pprot     (3'b000),
      .o_prdata    (prdata[n]),
      .o_pready    (pready[n]),
      .o_pslverr   (pslverr[n]),
      .o_sync_time (sync_time[n]),
      .o_sync_valid(sync_valid[n]),
      .o_irq       (irq[n])
    );
  end

  // TEST STATE
  string test_name;
  int seed = 1;
  int verbosity = 0;
  bit high_integrity;
  longint cycle = 0;
  longint max_cycles = 2400000;
  longint next_due = 64'h3FFF_FFFF_FFFF_FFFF;
  longint presenting = 0;
  bit window_over;
  bit [NODES-1:0] polling;
  bit [NODES-1:0] configuring;
  bit [NODES-1:0] was_valid;
  longint valid_cycle[NODES];
  string names[NODES] = '{"CM1", "CM2", "SM1", "SM2", "SM3", "SM4"};

  // LINKS, PRECISION SAMPLES AND WATCHDOG
  always @(posedge clk) begin
    longint accepted;
    longint data;
    int keep;
    int last;
    bit sent;
    sent = 1'b0;
    for (int n = 0; n < NODES; n++)
      if (|tx_tvalid[n])
        for (int p = 0; p < NUM_PORTS; p++)
          if (tx_tvalid[n][p]) begin
            flk_tx(n, p, cycle, tx_tdata[n][p], int'(tx_tkeep[n][p]), int'(tx_tlast[n][p]));
            sent = 1'b1;
          end
    if (sent) next_due = flk_rx_next_due();

    if (presenting != 0 || cycle + 1 >= next_due) begin
      accepted = 0;
      for (int n = 0; n < NODES; n++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (rx_tvalid[n][p] && rx_tready[n][p]) accepted[8*n+p] = 1'b1;
      presenting = flk_rx_step(cycle, accepted);
      for (int n = 0; n < NODES; n++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (presenting[8*n+p]) begin
            flk_rx_beat(8 * n + p, data, keep, last);
            rx_tvalid[n][p] <= 1'b1;
            rx_tdata[n][p] <= data;
            rx_tkeep[n][p] <= KEEP_W'(keep);
            rx_tlast[n][p] <= last[0];
          end else begin
            rx_tvalid[n][p] <= 1'b0;
          end
      next_due = flk_rx_next_due();
    end

    if (cycle % SAMPLE_CYCLES == 0) begin
      for (int n = 0; n < NODES; n++) begin
        flk_sample(n, sync_time[n], int'(sync_valid[n] && rst_n[n]));
        if (sync_valid[n] != was_valid[n]) begin
          $display("%0d us %s o_sync_valid %0d", cycle * PERIOD_PS / 1000000, names[n],
                   sync_valid[n]);
          if (sync_valid[n] && valid_cycle[n] < 0) valid_cycle[n] = cycle;
        end
        was_valid[n] = sync_valid[n];
      end
      window_over <= flk_sample_end(cycle) != 0;
    end

    if (cycle >= max_cycles) begin
      void'(flk_report(cycle));
      $display("TEST FAIL watchdog");
      $finish;
    end
    cycle <= cycle + 1;
  end

  // APB REQUESTERS, ONE ACCESS IN FLIGHT PER CORE
  int req_seq[NODES];
  int done_seq[NODES];
  bit req_write[NODES];
  int req_addr[NODES];
  int req_data[NODES];
  int rsp_data[NODES];
  bit rsp_err[NODES];
  bit apb_lock[NODES];

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n]) begin
        psel[n] <= 1'b0;
        penable[n] <= 1'b0;
        if (done_seq[n] != req_seq[n]) begin
          rsp_err[n] <= 1'b1;
          done_seq[n] <= req_seq[n];
        end
      end else if (!psel[n]) begin
        if (done_seq[n] != req_seq[n]) begin
          psel[n] <= 1'b1;
          penable[n] <= 1'b0;
          pwrite[n] <= req_write[n];
          paddr[n] <= APB_AW'(req_addr[n]);
          pwdata[n] <= req_data[n];
          rsp_err[n] <= 1'b0;
        end
      end else if (!penable[n]) begin
        penable[n] <= 1'b1;
      end else if (pready[n]) begin
        rsp_data[n] <= prdata[n];
        rsp_err[n] <= pslverr[n];
        psel[n] <= 1'b0;
        penable[n] <= 1'b0;
        done_seq[n] <= req_seq[n];
        if (pwrite[n] && !pslverr[n]) flk_apb_write(n, int'(paddr[n]), pwdata[n], cycle);
      end
    end
  end

  task automatic apb(input int n, input bit write, input int addr, input int data,
                     output int rdata);
    while (apb_lock[n]) @(negedge clk);
    apb_lock[n] = 1'b1;
    req_write[n] = write;
    req_addr[n] = addr;
    req_data[n] = data;
    req_seq[n] = req_seq[n] + 1;
    do @(negedge clk); while (done_seq[n] != req_seq[n]);
    rdata = rsp_data[n];
    apb_lock[n] = 1'b0;
    if (rsp_err[n] && rst_n[n])
      flk_fail($sformatf("%s APB %s 0x%05x answered with an error", names[n],
                         write ? "write" : "read", addr));
  endtask

  task automatic reg_write(int n, int addr, int data);
    int unused;
    apb(n, 1'b1, addr, data, unused);
  endtask

  task automatic reg_read(int n, int addr, output int data);
    apb(n, 1'b0, addr, 0, data);
  endtask

  // TIME HELPERS
  task automatic wait_cycles(longint count);
    #(count * PERIOD_PS);
  endtask

  task automatic wait_until(longint target);
    if (target > cycle) wait_cycles(target - cycle);
  endtask

  function automatic longint us(real value);
    return longint'(value * 425.0);
  endfunction

  // Wait until the node's cycle time reaches target ns.
  task automatic wait_cycle_time(int n, int target);
    longint now_ct;
    now_ct = longint'(sync_time[n] % CYCLE_NS);
    wait_cycles(longint'(real'((target - now_ct + CYCLE_NS) % CYCLE_NS) * 0.425));
  endtask

  task automatic at_int_cycle(int k);
    wait_until(flk_sync_cycle() + k * INT_CYCLE);
  endtask

  // CONFIGURATION
  function automatic int pcf_vl(int n);
    return n < SM1 ? 32'h2200 + n : 32'h1100 + n - SM1;
  endfunction

  function automatic int period_of(int n);
    real rho[NODES] = '{-2.5e-4, -0.5e-4, -1.5e-4, 0.5e-4, 1.5e-4, 2.5e-4};
    return int'(longint'(268435456.0 * (1.0e9 / 425.0e6) * (1.0 + rho[n]) + 0.5));
  endfunction

  function automatic int ctrl_of(int n);
    return (n < SM1 ? 2 : 0) | (int'(high_integrity) << 2) | (1 << 4);
  endfunction

  function automatic longint unsigned vl_entry(int in_port, int kind, int sm_bit, int tag,
                                               int policer);
    longint unsigned entry = 0;
    entry[0] = 1'b1;
    entry[2:1] = 2'd1;
    entry[5:3] = 3'(in_port);
    entry[7:6] = 2'(kind);
    entry[12:8] = 5'(sm_bit);
    entry[19:16] = 4'(tag);
    entry[49:40] = 10'(policer);
    return entry;
  endfunction

  task automatic write64(int n, int addr, longint unsigned value);
    reg_write(n, addr, int'(value[31:0]));
    reg_write(n, addr + 4, int'(value[63:32]));
  endtask

  task automatic configure(int n);
    bit cm = n < SM1;
    int rdata;
    configuring[n] = 1'b1;
    reg_write(n, int'(REG_CTRL), ctrl_of(n));
    reg_write(n, int'(REG_NODE), NODE_FIELDS | (cm ? 0 : n - SM1));
    reg_write(n, int'(REG_MARKER), MARKER);
    reg_write(n, int'(REG_PCF_VL), pcf_vl(n));
    reg_write(n, int'(REG_SRC_MAC_LO), 32'h0A00_0000 + n);
    reg_write(n, int'(REG_SRC_MAC_HI), 32'h0002);
    reg_write(n, int'(REG_MASTER_MASK), 32'hF);
    reg_write(n, int'(REG_PERIOD), period_of(n));
    reg_write(n, int'(REG_PCF_PORTS), cm ? 32'h0F : 32'h03);
    reg_write(n, int'(REG_OBS_WINDOW), P_NS);
    reg_write(n, int'(REG_DMAX), DMAX_NS);
    reg_write(n, int'(REG_TCO), TCO_NS);
    reg_write(n, int'(REG_PI), PI_NS);
    reg_write(n, int'(REG_CYCLE_LEN), CYCLE_NS);
    reg_write(n, int'(REG_CLUSTER_LEN), 8);
    reg_write(n, int'(REG_DISPATCH), DISPATCH_NS);
    reg_write(n, int'(REG_CA_OFFSET), CA_OFFSET_NS);
    reg_write(n, int'(REG_CS_PERIOD), CS_PERIOD_NS);
    reg_write(n, int'(REG_LISTEN_TIMEOUT), LISTEN_NS);
    reg_write(n, int'(REG_CA_TIMEOUT), CA_TIMEOUT_NS);
    reg_write(n, int'(REG_THRESH), THRESH);
    reg_write(n, int'(REG_RATE), 4);
    reg_write(n, int'(REG_RATE_LIMIT), 0);
    reg_write(n, int'(REG_PQ_LIMIT), 8);
    for (int p = 0; p < (cm ? 4 : 2); p++)
      reg_write(n, int'(REG_PORT_BASE) + PORT_STRIDE * p + int'(PREG_STATIC_DELAY),
                flk_link_delay_ns(n, p));

    // PCF VLs, each source with a generous policer of its own
    for (int p = 0; p < (cm ? 4 : 2); p++) begin
      int source = cm ? SM1 + p : p;
      int vl = pcf_vl(source);
      write64(n, int'(WIN_VL) + 8 * (vl & 32'hFFF), vl_entry(p, cm ? 1 : 2, cm ? p : 0, vl >> 12, p));
      for (int bank = 0; bank < 2; bank++)
        write64(n, int'(WIN_POL) + 32'h2000 * bank + 8 * p, {32'd1000000, 32'd100});
    end
    reg_read(n, int'(REG_ID), rdata);
    if (rdata != 32'h464C5454) flk_fail($sformatf("%s ID reads 0x%08x", names[n], rdata));
    configuring[n] = 1'b0;
  endtask

  task automatic enable(int n);
    reg_write(n, int'(REG_CTRL), ctrl_of(n) | 32'h100);
    polling[n] = 1'b1;
  endtask

  task automatic power_up(int n);
    rst_n[n] = 1'b1;
    flk_reset(n, cycle, 0);
    configure(n);
  endtask

  task automatic hold_reset(int n);
    polling[n] = 1'b0;
    rst_n[n] = 1'b0;
    flk_reset(n, cycle, 1);
    $display("%0d us %s reset", cycle * PERIOD_PS / 1000000, names[n]);
  endtask

  task automatic restart(int n, longint held);
    hold_reset(n);
    wait_cycles(held);
    power_up(n);
    enable(n);
  endtask

  task automatic start_all();
    for (int n = 0; n < NODES; n++)
      fork
        automatic int k = n;
        power_up(k);
      join_none
    wait fork;
    for (int n = 0; n < NODES; n++)
      fork
        automatic int k = n;
        enable(k);
      join_none
    wait fork;
  endtask

  // STATUS POLLING
  task automatic poller(int n);
    int status;
    int corr;
    int counts;
    forever begin
      wait_cycles(POLL_CYCLES);
      if (rst_n[n] && polling[n] && !configuring[n]) begin
        reg_read(n, int'(REG_STATUS), status);
        reg_read(n, int'(REG_LAST_CORR), corr);
        reg_read(n, int'(REG_MEMB_COUNTS), counts);
        if (rst_n[n] && polling[n]) flk_poll(n, cycle, status, corr, counts);
      end
    end
  endtask

  task automatic wait_sync(longint limit);
    longint give_up = cycle + limit;
    while (flk_sync_cycle() < 0 && cycle < give_up) wait_cycles(SAMPLE_CYCLES);
    if (flk_sync_cycle() < 0) flk_fail("the cluster did not reach SYNC");
  endtask

  task automatic wait_valid(int n, longint limit);
    longint give_up = cycle + limit;
    while (!sync_valid[n] && cycle < give_up) wait_cycles(SAMPLE_CYCLES);
    if (!sync_valid[n]) flk_fail($sformatf("%s did not come back to SYNC", names[n]));
  endtask

  // FAULTS
  task automatic silent_restarts(int n, longint first);
    wait_until(first);
    flk_set_faulty(n, 1);
    for (int i = 0; i < 5; i++) begin
      wait_until(first + i * us(80));
      restart(n, us(50));
    end
    wait_valid(n, 6 * INT_CYCLE);
    flk_set_faulty(n, 0);
  endtask

  // Step the node's clock just after its correction point, three times two
  // cycles apart. In high integrity it must be back within the next cycle.
  task automatic correction_faults(int n, int from_cycle, bit recover);
    for (int i = 0; i < 3; i++) begin
      at_int_cycle(from_cycle + 2 * i);
      wait_cycle_time(n, TS_SM + PI_NS + 5000);
      flk_set_faulty(n, 1);
      $display("%0d us %s SW_STEP %0d ns", cycle * PERIOD_PS / 1000000, names[n], FAULT_STEP);
      reg_write(n, int'(REG_SW_STEP), FAULT_STEP);
      if (recover) begin
        wait_cycles(us(100));
        flk_set_faulty(n, 0);
      end
    end
  endtask

  function automatic void omission(int source, int receivers, int at_cycle);
    longint from = flk_sync_cycle() + at_cycle * INT_CYCLE;
    flk_rule(1, source, receivers, 0, from, from + INT_CYCLE, 0);
  endfunction

  task automatic babble(int n, longint stop_at);
    longint ctime;
    int now_cycle;
    while (cycle < stop_at) begin
      wait_cycle_time(n, DISPATCH_NS - 500);
      ctime = longint'(sync_time[n]) / CYCLE_NS * CYCLE_NS;
      now_cycle = int'((ctime / CYCLE_NS) % 8);
      for (int p = 0; p < 2; p++)
        flk_forge(n, p, 2, (now_cycle + 1) % 8, 1 << (n - SM1), ctime + CYCLE_NS, cycle);
      for (int k = 0; k < 2; k++) begin
        wait_cycles(us(20 + $urandom_range(0, 15)));
        for (int p = 0; p < 2; p++)
          flk_forge(n, p, 2, (now_cycle + 2 + $urandom_range(0, 5)) % 8, 1 << (n - SM1),
                    longint'($urandom_range(0, 1000)) * CYCLE_NS, cycle);
      end
    end
  endtask

  task automatic lying_cm(int n, int count);
    longint ctime;
    int now_cycle;
    for (int i = 0; i < count; i++) begin
      wait_cycle_time(n, TS_CM);
      ctime = longint'(sync_time[n]) / CYCLE_NS * CYCLE_NS;
      now_cycle = int'((ctime / CYCLE_NS) % 8);
      for (int p = 0; p < 4; p++) begin
        flk_forge(n, p, 2, now_cycle, -1, ctime, cycle);
        flk_forge(n, p, 2, now_cycle, 5, ctime + (longint'(1) << 40), cycle);
      end
      wait_cycles(us(10));
    end
  endtask

  // TESTS
  task automatic check_members(int expected);
    int counts;
    for (int n = 0; n < NODES; n++) begin
      reg_read(n, int'(REG_MEMB_COUNTS), counts);
      if ((counts & 63) != expected)
        flk_fail($sformatf("%s sync count %0d, expected %0d", names[n], counts & 63, expected));
    end
  endtask

  task automatic run_test();
    longint base;
    case (test_name)
      "exp1": begin
        start_all();
        wait_sync(us(800));
      end
      "exp2": begin
        start_all();
        wait_sync(us(800));
        silent_restarts(SM2, flk_sync_cycle() + us(40));
      end
      "exp3": begin
        start_all();
        wait_sync(us(800));
        omission(SM2, 1 << CM1, 22);
        omission(CM1, (1 << SM3) | (1 << SM4), 27);
      end
      "exp4": begin
        start_all();
        wait_sync(us(800));
        correction_faults(SM3, 12, 1'b0);
      end
      "exp5": begin
        start_all();
        wait_sync(us(800));
        omission(SM2, 1 << CM1, 22);
        omission(CM1, (1 << SM3) | (1 << SM4), 27);
        correction_faults(SM3, 12, 1'b1);
      end
      "exp6": begin
        start_all();
        wait_sync(us(800));
        omission(SM2, 1 << CM1, 22);
        omission(SM4, 1 << CM2, 27);
        fork
          silent_restarts(SM1, flk_sync_cycle() + us(40));
          correction_faults(SM3, 12, 1'b1);
        join
      end
      "staggered_power_up": begin
        for (int n = 0; n <= SM1; n++)
          fork
            automatic int k = n;
            begin
              power_up(k);
              enable(k);
            end
          join_none
        base = cycle;
        for (int n = SM2; n <= SM4; n++)
          fork
            automatic int k = n;
            begin
              wait_until(base + us(150 + 10 * (k - SM2)));
              power_up(k);
              enable(k);
            end
          join_none
        wait_sync(us(1200));
        at_int_cycle(2);
        check_members(4);
      end
      "relayed_cs_two_hops": begin
        start_all();
        wait_sync(us(800));
        if (flk_max_cs_tc() <= DMAX_NS)
          flk_fail($sformatf("largest relayed CS TC %0d ns, not above Dmax", flk_max_cs_tc()));
        at_int_cycle(2);
        check_members(4);
      end
      "babbling_sm": begin
        start_all();
        wait_sync(us(800));
        at_int_cycle(2);
        babble(SM3, flk_sync_cycle() + 11 * INT_CYCLE);
      end
      "lying_cluster_time": begin
        start_all();
        wait_sync(us(800));
        flk_rule(2, SM2, 1 << CM1, 2, flk_sync_cycle() + 2 * INT_CYCLE, 64'h3FFF_FFFF_FFFF_FFFF,
                 longint'(1) << 40);
        at_int_cycle(4);
        flk_set_faulty(CM1, 1);
        restart(CM1, us(20));
        wait_valid(CM1, 4 * INT_CYCLE);
        flk_set_faulty(CM1, 0);
      end
      "lying_cm": begin
        start_all();
        wait_sync(us(800));
        at_int_cycle(2);
        lying_cm(CM2, 6);
        for (int n = SM1; n <= SM4; n++)
          if (flk_model_drops(n, 1, 6) != 6)
            flk_fail($sformatf("%s model saw %0d PCF_SOURCE drops, 6 forged", names[n],
                               flk_model_drops(n, 1, 6)));
      end
      "remnant": begin
        start_all();
        wait_sync(us(800));
        at_int_cycle(3);
        for (int n = 0; n < NODES; n++) flk_set_faulty(n, 1);
        fork
          restart(SM2, us(20));
          restart(SM3, us(20));
          restart(SM4, us(20));
        join
        flk_rearm(8 * INT_CYCLE);
        for (int n = 0; n < NODES; n++) flk_set_faulty(n, 0);
        wait_sync(30 * INT_CYCLE);
      end
      "cm_rejoin": begin
        start_all();
        wait_sync(us(800));
        at_int_cycle(3);
        flk_set_faulty(CM2, 1);
        restart(CM2, us(20));
        wait_cycles(us(5));
        flk_forge(SM4, 1, 4, 0, 1 << 3, 0, cycle);
        wait_valid(CM2, 4 * INT_CYCLE);
        flk_set_faulty(CM2, 0);
        if (!flk_state_seen(CM2, 2, 0) || !flk_state_seen(CM2, 2, 1))
          flk_fail("CM2 did not relay the stray CS through COLD_START");
      end
      default: flk_fail({"unknown test ", test_name});
    endcase
  endtask

  task automatic final_checks();
    int clique;
    int loss;
    int count;
    int reasons[3] = '{6, 15, 16};  // PCF_SOURCE, PCF_INVALID, PCF_TC
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n]) continue;
      reg_read(n, int'(REG_CLIQUE_COUNT), clique);
      reg_read(n, int'(REG_LOSS_COUNT), loss);
      flk_final_node(n, clique, loss, 0, -1, 0);
      for (int p = 0; p < (n < SM1 ? 4 : 2); p++)
        foreach (reasons[i]) begin
          reg_read(n, int'(REG_DROP_BASE) + 128 * p + 4 * reasons[i], count);
          flk_final_node(n, 0, 0, p, reasons[i], count);
        end
      $display("%s ends in %s (model %s), first o_sync_valid at %0d us", names[n],
               state_name(n), state_label(fsy_state(n)),
               valid_cycle[n] < 0 ? -1 : valid_cycle[n] * PERIOD_PS / 1000000);
    end
  endtask

  function automatic string state_label(int state);
    case (state)
      0: return "DISABLED";
      1: return "INTEGRATE";
      2: return "COLD_START";
      3: return "CA_WAIT";
      4: return "SYNC";
      5: return "STABLE";
      default: return "?";
    endcase
  endfunction

  function automatic string state_name(int n);
    return sync_valid[n] ? "SYNC/STABLE" : "not synchronized";
  endfunction

  initial begin
    int min_delay = 500;
    int max_delay = 25000;
    longint window = 32 * INT_CYCLE;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exp1";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("verbose=%d", verbosity));
    void'($urandom(seed));
    high_integrity = test_name == "exp5" || test_name == "exp6";
    if (test_name == "relayed_cs_two_hops") min_delay = 15500;
    if (!(test_name inside {"exp1", "exp2", "exp3", "exp4", "exp5", "exp6"})) begin
      window = 12 * INT_CYCLE;
      max_cycles = 2000000;
    end
    flk_init(seed, min_delay, max_delay, verbosity);
    flk_set_window(window);
    foreach (valid_cycle[n]) valid_cycle[n] = -1;
    $display("test %s, seed %0d, %s integrity", test_name, seed, high_integrity ? "high" : "standard");
    for (int n = 0; n < NODES; n++)
      for (int p = 0; p < (n < SM1 ? 4 : 2); p++)
        $display("link %s port %0d delay %0d ns", names[n], p, flk_link_delay_ns(n, p));

    rst_n = '0;
    polling = '0;
    configuring = '0;
    rx_tvalid = '0;
    psel = '0;
    penable = '0;
    repeat (8) @(negedge clk);
    for (int n = 0; n < NODES; n++)
      fork
        automatic int k = n;
        poller(k);
      join_none

    run_test();
    while (!window_over) wait_cycles(SAMPLE_CYCLES);
    wait_cycles(us(60));
    final_checks();
    if (flk_report(cycle) == 0) $display("TEST PASS");
    else $display("TEST FAIL %s", flk_first_failure());
    $finish;
  end
endmodule
