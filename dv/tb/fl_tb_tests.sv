package fl_tb_tests_pkg;
  import fl_tb_pkg::*;

  localparam int TT = 0;
  localparam int RC = 1;
  localparam int BE = 2;

  class fl_tests extends fl_env;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    // A name may carry a seed suffix (multicast_s5), which selects the same test
    function string base_name(string test);
      int cut = -1;
      for (int i = test.len() - 1; i > 1; i--) begin
        if (test[i] >= "0" && test[i] <= "9") continue;
        if (test[i] == "s" && test[i-1] == "_" && i < test.len() - 1) cut = i - 1;
        break;
      end
      return cut > 0 ? test.substr(0, cut - 1) : test;
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "tt_basic": tt_basic();
        "rc_be_unicast": rc_be_unicast();
        "multicast": multicast();
        "errors": errors();
        "pcf_forward": pcf_forward();
        "policer": policer();
        "quota": quota();
        "line_rate_min": line_rate_min();
        "throughput_mix": throughput_mix();
        "regs_reset": regs_reset();
        "reset_mid_traffic": reset_mid_traffic();
        "apb_first_cycle": apb_first_cycle();
        "tt_swap": tt_swap();
        "be_drr": be_drr();
        "tt_late": tt_late();
        "tt_flood": tt_flood();
        default:
          if (test.substr(0, 8) == "random_bp") random_bp();
          else error($sformatf("unknown test %s", test));
      endcase
    endtask

    // HELPERS
    // Frames sorted by send time before they reach the MACs
    fl_frame plan[$];

    function void plan_frame(fl_frame f);
      int i = plan.size();
      while (i > 0 && plan[i-1].send_at > f.send_at) i--;
      plan.insert(i, f);
    endfunction

    function void send_plan();
      foreach (plan[i]) send(plan[i]);
      plan.delete();
    endfunction

    function fl_traffic traffic(int port, int count, int load, int min_len = 60,
                                int max_len = 1514);
      fl_traffic t = new(port, marker, count);
      t.load_percent = load;
      t.min_len = min_len;
      t.max_len = max_len;
      mac[port].gen = t;
      return t;
    endfunction

    function void stop_traffic();
      foreach (mac[p]) if (mac[p].gen != null) mac[p].gen.remaining = 0;
    endfunction

    function void tx_mode(int mode, int bp = 50);
      foreach (mac[p]) begin
        mac[p].tx_mode = mode;
        mac[p].bp_percent = bp;
      end
    endfunction

    // PCF with our layout after the header
    function fl_frame pcf(int port, int vl_id, int kind_type, int cyc, int memb,
                          longint unsigned tc, int domain = 'h5A, int sync_prio = 'h11,
                          int etype = 'h88F7, int len = 60);
      fl_frame f = new(port, marker, vl_id, len, etype);
      for (int i = 14; i < len; i++) f.data[i] = 8'h00;
      f.put(14, cyc, 4);
      f.put(18, memb, 4);
      f.put(22, sync_prio, 1);
      f.put(23, domain, 1);
      f.put(24, kind_type, 1);
      f.put(32, tc, 8);
      f.put(40, kind_type == 'h20 ? longint'(cyc) * 20000 : 0, 8);
      return f;
    endfunction

    task automatic finish_traffic(int timeout = 300000);
      drain(timeout);
      final_checks();
    endtask

    // TT_BASIC
    task automatic tt_basic();
      longint cluster = 40000;
      start(1);
      vl_set('h0011, TT, 0, 'h0C, 0, 1);
      vl_set('h0012, TT, 1, 'h18, 0, 2);
      vl_set('h0013, TT, 6, 'h03, 0, 3);
      vl_set('h0015, TT, 7, 'h20, 0, 5);
      vl_set('h0020, BE, 5, 'h04);
      vl_set('h0021, BE, 3, 'h01);
      vl_set('h0022, RC, 4, 'h08, 0);
      vl_set('h0023, BE, 2, 'h12);

      slot_set(1, 1, 1000, 3000);
      slot_set(1, 2, 10000, 12000);
      slot_set(1, 3, 18500, 500);
      slot_set(1, 5, 2000, 4000);
      sched_set(2, 1, 0, 0, 9000, 1);
      sched_set(2, 1, 1, 0, 16000, 9);
      sched_set(2, 1, 2, 1, 9000, 1);
      sched_set(3, 1, 0, 0, 9000, 1);
      sched_set(3, 1, 1, 0, 14000, 2);
      sched_set(3, 1, 2, 1, 9200, 1);
      sched_set(3, 1, 3, 1, 14000, 2);
      sched_set(4, 1, 0, 0, 14000, 2);
      sched_set(4, 1, 1, 1, 14000, 2);
      sched_set(0, 1, 0, 0, 2500, 3);
      sched_set(0, 1, 1, 1, 2500, 3);
      sched_set(1, 1, 0, 1, 2600, 3);
      port_write(2, 8, 3 << 16);
      port_write(3, 8, 4 << 16);
      port_write(4, 8, 2 << 16);
      port_write(0, 8, 2 << 16);
      port_write(1, 8, 1 << 16);
      swap();
      link_up();

      // TT frames in clusters 2 to 4
      for (int k = 2; k <= 4; k++)
        for (int c = 0; c < 2; c++) begin
          longint base = k * cluster + c * 20000;
          plan_frame(frame(0, 'h0011, $urandom_range(1400, 60), cycle_at(base + 1500)));
          plan_frame(frame(1, 'h0012, $urandom_range(1400, 60), cycle_at(base + 10500)));
          plan_frame(frame(6, 'h0013, $urandom_range(1000, 60), cycle_at(base + 18800)));
        end
      plan_frame(frame(0, 'h0011, 60, cycle_at(2 * cluster + 2500)));  // overrun
      plan_frame(frame(1, 'h0012, 200, cycle_at(3 * cluster + 20000 + 13000)));  // window
      plan_frame(frame(6, 'h0013, 200, cycle_at(3 * cluster + 1000)));  // wrapped window
      plan_frame(frame(7, 'h0015, 300, cycle_at(2 * cluster + 2500)));  // ages
      send_plan();

      // background towards the TT ports
      wait_until(cycle_at(2 * cluster));
      void'(traffic(5, 100000, 30));
      void'(traffic(3, 100000, 30));
      void'(traffic(4, 100000, 30));
      void'(traffic(2, 100000, 30));
      mac[5].gen.vls = '{'h0020};
      mac[3].gen.vls = '{'h0021};
      mac[4].gen.vls = '{'h0022};
      mac[2].gen.vls = '{'h0023};
      wait_until(cycle_at(5 * cluster));
      stop_traffic();
      finish_traffic();
      if (sb.tt_seen < 30) error($sformatf("only %0d TT frames left the core", sb.tt_seen));

    endtask

    // TT_SWAP
    // Bank 1 serves slot 1 on port 2 only in cycle 0, so a frame taken in cycle 1 waits in
    // its slot across the swap and leaves at the first instant of the new bank.
    task automatic tt_swap();
      longint cluster = 40000;
      longint k;
      start(1);
      reg_write(fl_pkg::REG_TT_START_WIN, 6);
      vl_set('h0011, TT, 0, 'h0C, 0, 1);
      vl_set('h0012, TT, 1, 'h18, 0, 2);
      vl_set('h0020, BE, 5, 'h0C);
      for (int b = 0; b < 2; b++) begin
        slot_set(b, 1, 1000, 3000);
        slot_set(b, 2, 10000, 12000);
      end
      sched_set(2, 1, 0, 0, 9000, 1);
      sched_set(3, 1, 0, 0, 9000, 1);
      sched_set(3, 1, 1, 1, 14000, 2);
      sched_set(4, 1, 0, 1, 14000, 2);
      port_write(2, 8, 1 << 16);
      port_write(3, 8, 2 << 16);
      port_write(4, 8, 1 << 16);
      swap();
      link_up();

      sched_set(2, 0, 0, 0, 11000, 1);
      sched_set(3, 0, 0, 0, 12500, 1);
      sched_set(3, 0, 1, 0, 14500, 2);
      sched_set(4, 0, 0, 1, 16000, 2);
      port_write(2, 8, (1 << 16) | 1);
      port_write(3, 8, (2 << 16) | 2);
      port_write(4, 8, (1 << 16) | 1);

      // frames of the cluster before the swap and of the two after it
      k = fsm_sync_ns(core.cycle) / cluster + 1;
      for (longint j = k; j < k + 3; j++)
        for (int c = 0; c < 2; c++) begin
          plan_frame(frame(0, 'h0011, $urandom_range(1200, 60), cycle_at(j * cluster + c * 20000 + 1500)));
          plan_frame(frame(1, 'h0012, $urandom_range(1200, 60), cycle_at(j * cluster + c * 20000 + 10500)));
        end
      send_plan();
      begin
        fl_traffic t = traffic(5, 100000, 35);
        t.vls = '{'h0020};
      end
      wait_until(cycle_at(k * cluster + 500));
      swap();
      wait_until(cycle_at((k + 3) * cluster));
      stop_traffic();
      finish_traffic();
      if (sb.tt_seen < 12) error($sformatf("only %0d TT frames left the core", sb.tt_seen));
    endtask

    // TT_LATE
    // On port 4 the instant of slot 6 follows that of slot 2 by 100 ns, less than the wire
    // time of the slot-2 frame, so the slot-6 frame cannot start in its window.
    task automatic tt_late();
      longint cluster = 40000;
      start(1);
      vl_set('h0012, TT, 1, 'h10, 0, 2);
      vl_set('h0016, TT, 7, 'h10, 0, 6);
      slot_set(1, 2, 10000, 12000);
      slot_set(1, 6, 10000, 12000);
      sched_set(4, 1, 0, 0, 14000, 2);
      sched_set(4, 1, 1, 0, 14100, 6);
      sched_set(4, 1, 2, 1, 14000, 2);
      sched_set(4, 1, 3, 1, 16000, 6);
      port_write(4, 8, 4 << 16);
      swap();
      link_up();
      for (int k = 2; k <= 3; k++)
        for (int c = 0; c < 2; c++) begin
          longint base = k * cluster + c * 20000;
          plan_frame(frame(1, 'h0012, $urandom_range(1400, 400), cycle_at(base + 10500)));
          plan_frame(frame(7, 'h0016, 100, cycle_at(base + 11900)));
        end
      send_plan();
      wait_until(cycle_at(4 * cluster + 20000));
      finish_traffic();
      if (sb.reason_seen[14] != 2)
        error($sformatf("the model predicted %0d TT_LATE drops, expected 2", sb.reason_seen[14]));
    endtask

    // TT_FLOOD
    // Seven ports flood with BE and over-contract RC while port 7 sends TT to every port and
    // an RC flow within its contract. Every TT frame must start in its window and nothing
    // conforming may be lost.
    task automatic tt_flood();
      longint cluster = 40000;
      start(1);
      for (int p = 0; p < 4; p++) vl_set('hE00 + p, BE, p, 1 << (p + 1));
      for (int p = 4; p < 7; p++) vl_set('hE00 + p, RC, p, 1 << (p + 1), p - 4, 0, 'h40 + p);
      vl_set('hE10, TT, 7, 'hFF, 0, 1);
      vl_set('hE11, TT, 7, 'hFF, 0, 2);
      vl_set('hE12, RC, 7, 'hFE, 0, 0, 'h50);
      slot_set(1, 1, 1000, 3000);
      slot_set(1, 2, 11000, 13000);
      for (int p = 4; p < 7; p++) pol_set(1, 'h40 + p, 1500, 0);
      pol_set(1, 'h50, 5000, 0);
      for (int q = 0; q < 8; q++) begin
        sched_set(q, 1, 0, 0, 9000, 1);
        sched_set(q, 1, 1, 0, 17000, 2);
        sched_set(q, 1, 2, 1, 9000, 1);
        sched_set(q, 1, 3, 1, 17000, 2);
        port_write(q, 8, 4 << 16);
      end
      swap();
      link_up();

      for (int k = 2; k <= 3; k++)
        for (int c = 0; c < 2; c++) begin
          longint base = k * cluster + c * 20000;
          plan_frame(frame(7, 'hE10, $urandom_range(600, 60), cycle_at(base + 1500)));
          plan_frame(frame(7, 'hE12, $urandom_range(600, 60), cycle_at(base + 5000)));
          plan_frame(frame(7, 'hE11, $urandom_range(600, 60), cycle_at(base + 11500)));
          plan_frame(frame(7, 'hE12, $urandom_range(600, 60), cycle_at(base + 15000)));
        end
      send_plan();
      wait_until(cycle_at(2 * cluster - 5000));
      for (int p = 0; p < 7; p++) begin
        fl_traffic t;
        if (p < 4) t = traffic(p, 100000, 85);
        else t = traffic(p, 100000, 100, 1000, 1000);
        t.vls = '{'hE00 + p};
        mac[p].dic = 1;
      end
      wait_until(cycle_at(4 * cluster));
      stop_traffic();
      finish_traffic();
      if (sb.tt_seen != 64) error($sformatf("%0d of 64 TT copies left the core", sb.tt_seen));
      if (sb.reason_seen[9] < 50)
        error($sformatf("the model dropped only %0d RC frames over contract", sb.reason_seen[9]));
    endtask

    // BE_DRR
    // Port 3 is held while three ports fill their BE queues one after another, then
    // released: DRR must share it, where arrival order would serve port 0 first.
    task automatic be_drr();
      start(1);
      vl_set('hD00, BE, 0, 'h08);
      vl_set('hD01, BE, 1, 'h08);
      vl_set('hD02, BE, 2, 'h08);
      vl_set('hD10, RC, 5, 'h10, 3);
      vl_set('hD11, RC, 6, 'h10, 0);
      vl_set('hD12, BE, 7, 'h10);
      link_up();
      sb.drr_port = 3;
      sb.drr_bound = 2 * (1536 + 1514);
      mac[3].tx_mode = TX_STALL;
      for (int i = 0; i < 40; i++) send(frame(0, 'hD00, 256));
      wait_quiet_ingress();
      for (int i = 0; i < 14; i++) send(frame(1, 'hD01, 700));
      wait_quiet_ingress();
      for (int i = 0; i < 7; i++) send(frame(2, 'hD02, 1514));
      wait_quiet_ingress();
      mac[3].tx_mode = TX_LINE;
      drain();

      // the same with the quantum doubled
      reg_write(fl_pkg::REG_DRR_QUANTUM, 3072);
      sb.drr_bound = 2 * (3072 + 1514);
      mac[3].tx_mode = TX_STALL;
      for (int i = 0; i < 40; i++) send(frame(0, 'hD00, $urandom_range(400, 60)));
      wait_quiet_ingress();
      for (int i = 0; i < 20; i++) send(frame(1, 'hD01, $urandom_range(1514, 60)));
      wait_quiet_ingress();
      for (int i = 0; i < 10; i++) send(frame(2, 'hD02, 1514));
      wait_quiet_ingress();
      mac[3].tx_mode = TX_LINE;
      drain();

      // strict priority among RC queues and over BE on a held port
      sb.check_priority = 1;
      mac[4].tx_mode = TX_STALL;
      for (int i = 0; i < 10; i++) begin
        send(frame(7, 'hD12, $urandom_range(600, 60)));
        send(frame(5, 'hD10, $urandom_range(600, 60)));
        send(frame(6, 'hD11, $urandom_range(600, 60)));
      end
      wait_quiet_ingress();
      mac[4].tx_mode = TX_LINE;
      finish_traffic();
      if (sb.drr_checks < 50) error($sformatf("only %0d DRR checks ran", sb.drr_checks));
    endtask

    // RC_BE_UNICAST
    task automatic rc_be_unicast();
      start(1);
      for (int p = 0; p < 8; p++) begin
        vl_set('h100 + p, RC, p, 1 << ((p + 1) % 8), p % 4);
        vl_set('h200 + p, BE, p, 1 << ((p + 2) % 8));
        vl_set('h300 + p, RC, p, 1 << ((p + 1) % 8), (p + 1) % 4);
      end
      sb.check_priority = 1;
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, 90, 45);
        t.vls = '{'h100 + p, 'h200 + p, 'h300 + p};
      end
      link_up();
      do wait_cycles(500); while (!quiet());

      // ports 0 and 1 both into port 2 at the line rate, so queues form
      for (int p = 0; p < 2; p++) begin
        fl_traffic t = traffic(p, 40, 100, 60, 700);
        if (p == 0) t.vls = '{'h200};
        else t.vls = '{'h101, 'h301};
      end
      finish_traffic();
    endtask

    // MULTICAST
    task automatic multicast();
      int data;
      start(1);
      vl_set('h400, RC, 0, 'h0E, 1);
      vl_set('h401, BE, 1, 'hE3);
      vl_set('h402, BE, 2, 'h00);
      vl_set('h403, RC, 3, 'hFF, 2);
      vl_set('h404, BE, 4, 'h80);
      vl_set('h405, RC, 5, 'h60, 0);
      begin
        fl_traffic t;
        t = traffic(0, 60, 15);
        t.vls = '{'h400};
        t = traffic(1, 60, 15);
        t.vls = '{'h401};
        t = traffic(2, 60, 30);
        t.vls = '{'h402};
        t = traffic(3, 60, 12);
        t.vls = '{'h403};
        t = traffic(4, 60, 15);
        t.vls = '{'h404};
        t = traffic(5, 60, 15);
        t.vls = '{'h405};
      end
      link_up();
      do wait_cycles(500); while (!quiet());
      reg_check(fl_pkg::REG_FREE_CELLS);

      // port 7 holds its copies, so the cells stay until it drains
      mac[7].tx_mode = TX_STALL;
      for (int i = 0; i < 12; i++) send(frame(1, 'h401, $urandom_range(1514, 60)));
      for (int i = 0; i < 6; i++) send(frame(4, 'h404, $urandom_range(1514, 60)));
      for (int i = 0; i < 4; i++) send(frame(3, 'h403, $urandom_range(600, 60)));
      begin
        longint limit = core.cycle + 100000;
        while (core.cycle < limit) begin
          int others = 0;
          wait_cycles(100);
          for (int q = 0; q < 7; q++) others += sb.ports[q].pend.size();
          if (others == 0 && mac[1].idle() && mac[3].idle() && mac[4].idle()) break;
        end
      end
      wait_cycles(200);
      reg_read(fl_pkg::REG_FREE_CELLS, data);
      if (data == 512) error("FREE_CELLS reads 512 while port 7 holds copies");
      $display("FREE_CELLS %0d while port 7 holds %0d copies", data, sb.ports[7].pend.size());
      mac[7].tx_mode = TX_LINE;
      finish_traffic();
    endtask

    // ERRORS
    task automatic errors();
      fl_frame f;
      int data;
      start(0);
      vl_set('h0101, RC, 0, 'h02, 1);
      vl_set('h0202, BE, 2, 'h08);
      vl_set('h0303, TT, 4, 'h20, 0, 7);
      vl_set('h0404, 3, 0, 'h02);
      vl_set('h0505, BE, 6, 'h80);
      reg_write(fl_pkg::REG_IRQ_ENABLE, 1);
      link_up();

      for (int round = 0; round < 3; round++) begin
        send(frame(0, 'h0101, 100));
        f = frame(0, 'h0101, 300);
        f.bad_fcs = 1;
        send(f);
        send(frame(0, 'h0101, 40));
        send(frame(0, 'h0101, 59));
        send(frame(0, 'h0101, 60));
        send(frame(0, 'h0101, 1515));
        send(frame(0, 'h0101, 1600));
        send(frame(0, 'h0101, 1514));
        send(frame(0, 'h0777, 100));  // entry not valid
        f = new(0, marker ^ 32'h0100_0000, 'h0101, 100);
        send(f);  // marker
        send(frame(0, 'h0404, 100));  // class 3
        f = frame(0, 'h0101, 500);
        f.abort_beats = 3;
        send(f);  // MAC reset inside the frame
        f = frame(0, 'h0101, 30);
        f.bad_fcs = 1;
        send(f);  // runt with a bad FCS
        send(frame(0, 'h0777, 1600));  // oversize, unknown VL
        send(frame(0, 'h0101, 61));

        send(frame(2, 'h0202, 200));
        send(frame(2, 'h1202, 200));  // tag
        f = new(2, marker, 'h0202, 70, 'h0800);
        send(f);
        send(frame(5, 'h0101, 100));  // wrong port
        send(frame(5, 'h0777, 100));  // unknown before wrong port
        f = frame(5, 'h0202, 80);
        f.bad_fcs = 1;
        send(f);
        send(frame(4, 'h0303, 100));  // TT while not synchronized
        send(frame(6, 'h1505, 100));
        send(frame(6, 'h0505, 100));
      end
      drain();
      reg_check(fl_pkg::REG_IRQ_STATUS);
      if (core.s_irq !== 1'b1) error("o_irq low with DROP pending and enabled");
      reg_write(fl_pkg::REG_IRQ_STATUS, 1);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      wait_cycles(4);
      if (core.s_irq !== 1'b0) error("o_irq high after DROP was cleared");
      final_checks();

      // a write clears a counter
      reg_write(fl_pkg::REG_DROP_BASE + 4 * 2, 0);
      reg_check(fl_pkg::REG_DROP_BASE + 4 * 2);
      reg_write(32'h38000 + 4 * 'h101, 0);
      reg_check(32'h38000 + 4 * 'h101);
      reg_read(fl_pkg::REG_DROP_BASE + 4 * 1, data);
      if (data == 0) error("no MAC_ERROR counted on port 0");
    endtask

    // PCF_FORWARD
    task automatic pcf_forward();
      start(1);
      reg_write(fl_pkg::REG_NODE, 32'h00115A03);
      reg_write(fl_pkg::REG_MASTER_MASK, 32'h0000000F);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      vl_set('h0600, RC, 0, 'h06, 0, 0, 20, 0, 1, 2);
      vl_set('h0601, RC, 3, 'h10, 1, 0, 21, 0, 2);
      vl_set('h0602, RC, 6, 'h00, 0, 0, 22, 0, 1, 5);
      vl_set('h0610, BE, 5, 'h16);
      port_write(1, 0, 100);
      port_write(2, 0, 250);
      port_write(4, 0, 37);
      link_up();

      for (int i = 0; i < 40; i++) begin
        longint at = core.cycle + 200 + i * 900;
        int types[3] = '{'h20, 'h40, 'h80};
        int type_sm = types[$urandom_range(2)];
        int type_cm = types[$urandom_range(2)];
        int cyc = type_sm == 'h20 ? $urandom_range(1) : 0;
        fl_frame f;
        f = pcf(0, 'h0600, type_sm, cyc, 1 << 2, $urandom_range(2000 << 16));
        f.send_at = at;
        plan_frame(f);
        f = pcf(3, 'h0601, type_cm, 0, type_cm == 'h40 ? 1 << $urandom_range(3) :
                $urandom_range(15, 1), $urandom_range(2000 << 16), 'h5A, 'h11, 'h88F7,
                $urandom_range(120, 60));
        f.send_at = at + 300;
        plan_frame(f);
        f = pcf(6, 'h0602, 'h20, 1, 1 << 5, 1000);
        f.send_at = at;
        plan_frame(f);
      end

      // one of each PCF fault, some on the edge
      begin
        longint at = core.cycle + 40000;
        fl_frame f[$];
        f.push_back(pcf(0, 'h0600, 'h20, 0, 4, 0, 'h5A, 'h11, 'h891D));
        f.push_back(pcf(0, 'h0600, 'h30, 0, 4, 0));
        f.push_back(pcf(0, 'h0600, 'h21, 0, 4, 0));
        f.push_back(pcf(0, 'h0600, 'h20, 0, 4, 0, 'h5B));
        f.push_back(pcf(0, 'h0600, 'h20, 0, 4, 0, 'h5A, 'h12));
        f.push_back(pcf(0, 'h0600, 'h20, 2, 4, 0));
        f.push_back(pcf(0, 'h0600, 'h20, 'h100, 4, 0));
        f.push_back(pcf(0, 'h0600, 'h20, 0, 8, 0));
        f.push_back(pcf(0, 'h0600, 'h20, 0, 6, 0));
        f.push_back(pcf(0, 'h0600, 'h20, 1, 4, 64'd2000 << 16));
        f.push_back(pcf(0, 'h0600, 'h20, 1, 4, (64'd2000 << 16) + 1));
        f.push_back(pcf(0, 'h0600, 'h20, 1, 4, 64'hFFFF_0000_0000_0000));
        f.push_back(pcf(0, 'h0600, 'h20, 9, 4, 64'hFFFF_0000_0000_0000, 'h5A, 'h11, 'h891E));
        f.push_back(pcf(3, 'h0601, 'h20, 0, 0, 0));
        f.push_back(pcf(3, 'h0601, 'h40, 0, 3, 0));
        f.push_back(pcf(3, 'h0601, 'h20, 0, 'h10, 0));
        f.push_back(pcf(3, 'h0601, 'h40, 0, 1, 64'd3000 << 16));
        f.push_back(pcf(3, 'h0601, 'h80, 0, 'h8000_0001, 0));
        f.push_back(pcf(3, 'h0601, 'h20, 1, 9, 64'd2000 << 16));
        foreach (f[i]) begin
          f[i].send_at = at + i * 200;
          plan_frame(f[i]);
        end
      end
      send_plan();
      begin
        fl_traffic t = traffic(5, 100000, 40);
        t.vls = '{'h0610};
      end
      wait_until(core.cycle + 50000);
      stop_traffic();
      finish_traffic();
    endtask

    // POLICER
    task automatic policer();
      longint t0;
      start(1);
      vl_set('h0701, RC, 0, 'h02, 0, 0, 5);
      vl_set('h0702, RC, 2, 'h08, 1, 0, 6);
      vl_set('h0703, RC, 4, 'h20, 2, 0, 7);
      vl_set('h0704, RC, 6, 'h80, 3, 0, 7);
      vl_set('h0705, RC, 1, 'h04, 0, 0, 8);
      pol_set(1, 5, 2000, 0);
      pol_set(1, 6, 3000, 3000);
      pol_set(1, 7, 2000, 0);
      pol_set(1, 8, 0, 0);
      swap();
      link_up();

      t0 = fsm_sync_ns(core.cycle) + 3000;
      for (int k = 0; k < 10; k++) plan_frame(frame(0, 'h0701, 100, cycle_at(t0 + k * 2500)));
      for (int k = 0; k < 20; k++)
        plan_frame(frame(0, 'h0701, 100, cycle_at(t0 + 25000 + k * 1200)));
      plan_frame(frame(0, 'h0701, 100, cycle_at(t0 + 60000)));
      plan_frame(frame(2, 'h0701, 100, cycle_at(t0 + 61000)));  // wrong port, no advance
      plan_frame(frame(0, 'h0701, 100, cycle_at(t0 + 62500)));
      for (int b = 0; b < 8; b++)
        for (int i = 0; i < 3; i++) plan_frame(frame(2, 'h0702, 100, cycle_at(t0 + b * 9000)));
      for (int k = 0; k < 10; k++) begin
        plan_frame(frame(4, 'h0703, 100, cycle_at(t0 + k * 3000)));
        plan_frame(frame(6, 'h0704, 100, cycle_at(t0 + 1500 + k * 3000)));
      end
      for (int k = 0; k < 30; k++)
        plan_frame(frame(1, 'h0705, $urandom_range(300, 60), cycle_at(t0)));
      send_plan();
      finish_traffic();
      if (sb.reason_seen[9] < 20)
        error($sformatf("the model dropped only %0d frames over contract", sb.reason_seen[9]));
    endtask

    // QUOTA
    task automatic quota();
      int held;
      start(1);
      mac[7].tx_mode = TX_STALL;
      port_write(0, 4, 32'h0200_0008);
      vl_set('h0801, RC, 0, 'h80, 1);
      vl_set('h0802, RC, 1, 'h80, 1);
      vl_set('h0803, BE, 2, 'h80, 0, 0, 0, 5);
      vl_set('h0804, BE, 2, 'h80);
      vl_set('h0805, BE, 3, 'h80);
      vl_set('h0806, BE, 4, 'h80);
      vl_set('h0807, TT, 5, 'h40, 0, 9);
      slot_set(1, 9, 1000, 4000);
      sched_set(6, 1, 0, 0, 12000, 9);
      sched_set(6, 1, 1, 1, 12000, 9);
      port_write(6, 8, 2 << 16);
      swap();
      link_up();

      // port quota: port 0 loses its own frames, port 1 none
      for (int i = 0; i < 12; i++) begin
        send(frame(0, 'h0801, 200));
        if (i < 6) send(frame(1, 'h0802, 200));
      end
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);

      // per-VL quota of 5 cells, three-cell frames
      for (int i = 0; i < 3; i++) send(frame(2, 'h0803, 600));
      for (int i = 0; i < 3; i++) send(frame(2, 'h0804, 600));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);

      // class quota for BE just above what BE holds
      held = 512 - fsm_free_cells() - 8 - 6;
      reg_write(fl_pkg::REG_QUOTA_BE, held + 4);
      for (int i = 0; i < 3; i++) send(frame(3, 'h0805, 500));
      for (int i = 0; i < 2; i++) send(frame(1, 'h0802, 200));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      reg_write(fl_pkg::REG_QUOTA_BE, 512);

      // buffer full: BE stops at the TT reserve, TT still gets cells
      for (int i = 0; i < 90; i++) send(frame(4, 'h0806, 1514));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      if (fsm_free_cells() >= 32 + 6) error("the fill did not reach the TT reserve");
      for (int i = 0; i < 3; i++) begin
        longint base = (fsm_sync_ns(core.cycle) / 20000 + 1 + i) * 20000;
        plan_frame(frame(5, 'h0807, 200, cycle_at(base + 2000)));
      end
      send_plan();
      wait_quiet_ingress();
      for (int i = 0; i < 2; i++) send(frame(1, 'h0802, 1514));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      mac[7].tx_mode = TX_LINE;
      finish_traffic();
      if (sb.reason_seen[10] < 7 || sb.reason_seen[11] < 2)
        error($sformatf("the model predicted %0d QUOTA and %0d BUFFER_FULL drops",
                        sb.reason_seen[10], sb.reason_seen[11]));
    endtask

    task automatic wait_quiet_ingress();
      bit busy;
      do begin
        wait_cycles(100);
        busy = 0;
        foreach (mac[p]) if (!mac[p].idle()) busy = 1;
      end while (busy);
      wait_cycles(200);
    endtask

    // LINE_RATE_MIN
    task automatic line_rate_min();
      start(1);
      for (int p = 0; p < 8; p++) begin
        fl_traffic t;
        if (p % 2 == 0) vl_set('hA00 + p, RC, p, 1 << ((p + 1) % 8), p % 4);
        else vl_set('hA00 + p, BE, p, 1 << ((p + 1) % 8));
        t = traffic(p, 400, 100, 60, 60);
        t.vls = '{'hA00 + p};
      end
      link_up();
      finish_traffic();
      if (sb.copies_seen != 3200)
        error($sformatf("%0d of 3200 frames forwarded", sb.copies_seen));
    endtask

    // THROUGHPUT_MIX
    task automatic throughput_mix();
      int sizes[8] = '{60, 64, 128, 256, 511, 1024, 1500, 1514};
      longint wall0;
      longint cpu0;
      longint cycle0;
      longint expected;
      start(1);
      for (int p = 0; p < 8; p++) begin
        vl_set('h900 + p, p % 2 ? BE : RC, p, 1 << ((p + 3) % 8), p % 4);
        vl_set('h910 + p, p % 2 ? RC : BE, p, 1 << ((p + 5) % 8), (p + 2) % 4);
      end
      wall0 = ftb_wall_ns();
      cpu0 = ftb_cpu_ns();
      cycle0 = core.cycle;

      // fixed sizes, about 80 us per port
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, int'(80000 / ((sizes[p] + 24) * 0.8)), 100, sizes[p], sizes[p]);
        t.vls = '{'h900 + p};
        mac[p].dic = 1;
        expected += t.remaining;
      end
      link_up();
      do wait_cycles(500); while (!quiet());

      // random sizes, 100 frames per port, drained at the core rate
      tx_mode(TX_CORE);
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, 100, 100);
        t.vls = '{'h910 + p};
        expected += 100;
      end
      finish_traffic();
      if (sb.copies_seen != expected)
        error($sformatf("%0d of %0d frames forwarded", sb.copies_seen, expected));
      begin
        real secs = (ftb_wall_ns() - wall0) / 1.0e9;
        real cpu = (ftb_cpu_ns() - cpu0) / 1.0e9;
        $display("SIM SPEED %0d cycles/s", longint'((core.cycle - cycle0) / secs));
        $display("speed on process CPU time: %0d cycles/s over %0d cycles",
                 longint'((core.cycle - cycle0) / cpu), core.cycle - cycle0);
      end
    endtask

    // RANDOM_BP
    task automatic random_bp();
      int vl_port[24];
      int vl_dest[24];
      real out_load[8];
      real scale = 1.0;
      real worst = 0.0;
      start(1);
      for (int i = 0; i < 24; i++) begin
        int cls = $urandom_range(1) ? RC : BE;
        vl_port[i] = i < 8 ? i : $urandom_range(7);
        vl_dest[i] = 0;
        while (vl_dest[i] == 0) vl_dest[i] = $urandom_range(255) & $urandom_range(255);
        vl_set('hB00 + i, cls, vl_port[i], vl_dest[i], $urandom_range(3));
      end
      vl_set('hB40, BE, 0, 'h00);

      // per-port load kept so that no output passes 60 percent
      for (int p = 0; p < 8; p++) begin
        int n = 0;
        for (int i = 0; i < 24; i++) if (vl_port[i] == p) n++;
        for (int i = 0; i < 24; i++)
          if (vl_port[i] == p)
            for (int q = 0; q < 8; q++) if (vl_dest[i][q]) out_load[q] += 30.0 / n;
      end
      foreach (out_load[q]) if (out_load[q] > worst) worst = out_load[q];
      if (worst > 60.0) scale = 60.0 / worst;
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, 80, int'(30 * scale) < 3 ? 3 : int'(30 * scale));
        t.vls.delete();
        for (int i = 0; i < 24; i++) if (vl_port[i] == p) t.vls.push_back('hB00 + i);
        if (p == 0) t.vls.push_back('hB40);
        mac[p].tx_mode = TX_RANDOM;
        mac[p].bp_percent = $urandom_range(60, 20);
      end
      $display("random_bp: load scale %0.2f, busiest output %0.1f percent", scale, worst * scale);
      link_up();
      wait_cycles(5000);
      for (int i = 0; i < 20; i++) begin
        fl_frame f = frame($urandom_range(7), 'hB00 + $urandom_range(23),
                           $urandom_range(1514, 20));
        f.bad_fcs = $urandom_range(1);
        send(f);
      end
      finish_traffic();
    endtask

    // REGS_RESET
    task automatic regs_reset();
      int addr;
      int reset;
      int mask;
      int kind;
      int test;
      int data;
      int errors_before;
      int unmapped[$] = '{'h030, 'h034, 'h038, 'h03C, 'h07C, 'h09C, 'h0A0, 'h0BC, 'h0F8,
                           'h0FC, 'h10C, 'h11C, 'h1FC, 'h200, 'h3FC, 'h800, 'hFFC, 'h8000,
                           'h18000, 'h1FFF8, 'h31000, 'h33FFC, 'h3C000, 'h3FFFC};
      reset_core();
      wait_init();

      // reset values
      for (int i = 0; i < fsm_reg_count(); i++) begin
        void'(fsm_reg_info(i, addr, reset, mask, kind, test));
        if (addr == fl_pkg::REG_TIME_LO || addr == fl_pkg::REG_TIME_HI) continue;
        errors_before = sb.errors;
        reg_check(addr);
        if (sb.errors != errors_before) $display("  (reset value of %s)", fsm_reg_name(i));
      end
      check_time();
      for (int p = 0; p < 8; p++)
        for (int r = 0; r < 32; r++) reg_check(fl_pkg::REG_DROP_BASE + 128 * p + 4 * r);
      for (int i = 0; i < 16; i++) begin
        reg_check(32'h10000 + 8 * $urandom_range(4095) + 4 * $urandom_range(1));
        reg_check(32'h20000 + 8 * $urandom_range(8191) + 4 * $urandom_range(1));
        reg_check(32'h30000 + 8 * $urandom_range(511) + 4 * $urandom_range(1));
        reg_check(32'h34000 + 8 * $urandom_range(2047) + 4 * $urandom_range(1));
        reg_check(32'h38000 + 4 * $urandom_range(4095));
      end
      early_config();

      // read-write fields, bits outside them read zero, then back to the old value
      for (int i = 0; i < fsm_reg_count(); i++) begin
        int old;
        void'(fsm_reg_info(i, addr, reset, mask, kind, test));
        if (kind != 1 || addr == fl_pkg::REG_SWAP) continue;
        void'(fsm_reg_read(addr, core.cycle, old, data));
        reg_write(addr, test | ~mask);
        reg_check(addr);
        reg_write(addr, old);
        reg_check(addr);
      end

      // byte strobes
      reg_write(fl_pkg::REG_MARKER, 32'hFFFF_FFFF);
      reg_write(fl_pkg::REG_MARKER, 32'h0, 4'b0101);
      reg_check(fl_pkg::REG_MARKER);
      reg_write(fl_pkg::REG_MASTER_MASK, 32'h1234_5678, 4'b1000);
      reg_check(fl_pkg::REG_MASTER_MASK);
      reg_write(fl_pkg::REG_PORT_BASE + 32 * 3, 32'hA5A5_A5A5, 4'b0110);
      reg_check(fl_pkg::REG_PORT_BASE + 32 * 3);
      reg_write(fl_pkg::REG_PORT_BASE + 32 * 3, 32'h0);

      // read-only registers refuse writes and keep their value
      for (int i = 0; i < fsm_reg_count(); i++) begin
        void'(fsm_reg_info(i, addr, reset, mask, kind, test));
        if (kind != 0 && kind != 5) continue;
        reg_write(addr, 32'hFFFF_FFFF);
        if (addr != fl_pkg::REG_TIME_LO && addr != fl_pkg::REG_TIME_HI) reg_check(addr);
      end

      // write-one-to-clear, clear-on-write and the interrupt line
      reg_write(fl_pkg::REG_IRQ_ENABLE, 32'h20);
      wait_cycles(3);
      if (core.s_irq !== 1'b1) error("o_irq low with INIT_DONE pending and enabled");
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h1F);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h20);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      wait_cycles(3);
      if (core.s_irq !== 1'b0) error("o_irq high with IRQ_STATUS clear");
      reg_write(fl_pkg::REG_CLIQUE_COUNT, 5);
      reg_check(fl_pkg::REG_CLIQUE_COUNT);
      reg_write(fl_pkg::REG_LOSS_COUNT, 5);
      reg_check(fl_pkg::REG_LOSS_COUNT);
      reg_write(fl_pkg::REG_DROP_BASE + 128 * 5 + 4 * 9, 7);
      reg_check(fl_pkg::REG_DROP_BASE + 128 * 5 + 4 * 9);
      reg_write(fl_pkg::REG_DROP_BASE + 128 * 7 + 4 * 31, 7);

      // write-only step of the synchronized clock, seen on o_sync_time after its output lag
      reg_write(fl_pkg::REG_SW_STEP, 5000);
      reg_check(fl_pkg::REG_SW_STEP);
      wait_cycles(16);
      check_time();
      reg_write(fl_pkg::REG_SW_STEP, -3000);
      wait_cycles(16);
      check_time();

      // unmapped addresses
      foreach (unmapped[i]) begin
        reg_check(unmapped[i]);
        reg_write(unmapped[i], 32'hFFFF_FFFF);
      end

      // table windows: commit on the high word, shared holding register, strobes
      write64(32'h10000 + 8 * 'h123, 64'h0123_4567_089A_BCDF & 64'h0FFF_FFFF_0FFF_7FFF);
      reg_check(32'h10000 + 8 * 'h123);
      reg_check(32'h10000 + 8 * 'h123 + 4);
      reg_write(32'h10000 + 8 * 'h124, 32'h1111_1111);
      reg_write(32'h30000 + 'h800 + 8 * 255, 32'h2222_2222);
      reg_write(32'h10000 + 8 * 'h124 + 4, 32'h0333_3333);
      reg_check(32'h10000 + 8 * 'h124);
      reg_check(32'h10000 + 8 * 'h124 + 4);
      reg_check(32'h30000 + 'h800 + 8 * 255);
      reg_write(32'h10000 + 8 * 'h124, 32'h4444_4444, 4'b0111);
      reg_write(32'h10000 + 8 * 'h124 + 4, 32'h0555_5555, 4'b1110);
      reg_check(32'h10000 + 8 * 'h124);
      reg_check(32'h10000 + 8 * 'h124 + 4);
      write64(32'h20000 + 'h2000 * 7 + 'h1000 + 8 * 511, 64'h0000_7F01_0000_4E20);
      reg_check(32'h20000 + 'h2000 * 7 + 'h1000 + 8 * 511);
      reg_check(32'h20000 + 'h2000 * 7 + 'h1000 + 8 * 511 + 4);
      write64(32'h30000 + 'h800 + 8 * 255, 64'h0000_0FA0_0000_03E8);
      reg_check(32'h30000 + 'h800 + 8 * 255 + 4);
      write64(32'h34000 + 'h2000 + 8 * 1023, 64'h0000_0200_0000_0100);
      reg_check(32'h34000 + 'h2000 + 8 * 1023);
      reg_check(32'h34000 + 'h2000 + 8 * 1023 + 4);
      reg_write(32'h38000 + 4 * 4095, 0);
      reg_write(32'h38000 + 4 * 4095, 0, 4'b0011);
      reg_check(32'h38000 + 4 * 4095);

      // bank swap
      reg_check(fl_pkg::REG_STATUS);
      swap();
      reg_check(fl_pkg::REG_IRQ_STATUS);
      reg_check(fl_pkg::REG_SWAP);
      reg_check(fl_pkg::REG_CYCLE);
      check_time();
    endtask

    // TIME_LO captures o_sync_time and TIME_HI returns the rest of that capture
    task automatic check_time();
      int lo;
      int hi;
      longint seen;
      longint now;
      reg_read(fl_pkg::REG_TIME_LO, lo);
      now = longint'(core.s_sync_time);
      reg_read(fl_pkg::REG_TIME_HI, hi);
      seen = {hi, lo};
      if (seen > now || seen < now - 20)
        error($sformatf("TIME_HI:TIME_LO reads %0d, o_sync_time was %0d", seen, now));
      if (seen < fsm_sync_ns(core.cycle) - 40 || seen > fsm_sync_ns(core.cycle) + 2)
        error($sformatf("TIME_HI:TIME_LO reads %0d, expected about %0d", seen,
                        fsm_sync_ns(core.cycle)));
    endtask

    // RESET_MID_TRAFFIC
    task automatic traffic_vls();
      for (int p = 0; p < 8; p++) begin
        vl_set('hC00 + p, RC, p, 1 << ((p + 1) % 8), p % 4);
        vl_set('hC10 + p, BE, p, (1 << ((p + 3) % 8)) | (1 << ((p + 6) % 8)));
      end
    endtask

    task automatic reset_mid_traffic();
      int data;
      bit err;
      bit mid_frame;
      start(1);
      traffic_vls();
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, 100000, 30);
        t.vls = '{'hC00 + p, 'hC10 + p};
      end
      link_up();
      wait_cycles(20000 + $urandom_range(2000));
      while (!mid_frame) begin
        wait_cycles(1);
        foreach (mac[p]) if (mac[p].rx_valid && !mac[p].rx_flag[2]) mid_frame = 1;
        foreach (mac[p]) if (mac[p].tx_in_frame) mid_frame = 1;
      end
      $display("core reset at cycle %0d with %0d copies in flight", core.cycle,
               sb.pending_copies());

      // reset, and an access in the first cycle after it
      @(negedge core.clk);
      core.rst_n = 0;
      foreach (mac[p]) begin
        mac[p].link_up = 0;
        mac[p].core_reset();
      end
      repeat (10) @(negedge core.clk);
      fsm_reset();
      sb.reset();
      core.rst_n = 1;
      apb.access(0, fl_pkg::REG_ID, 0, 0, data, err);
      if (apb.last_waits != 0 || err || data != 32'h464C5454)
        error($sformatf("ID in the first cycle after reset: %0d wait states, pslverr %0b, 0x%08h",
                        apb.last_waits, err, data));
      early_config();
      reg_write(fl_pkg::REG_CTRL, 32'h113);
      wait_init();
      reg_check(fl_pkg::REG_FREE_CELLS);
      traffic_vls();
      link_up();
      begin
        fl_frame f = frame(3, 'hC03, 400);
        f.abort_beats = 4;
        send(f);
      end
      wait_cycles(20000);
      stop_traffic();
      finish_traffic();
    endtask

    // APB_FIRST_CYCLE
    task automatic apb_first_cycle();
      int data;
      bit err;
      longint done_at;
      for (int round = 0; round < 2; round++) begin
        @(negedge core.clk);
        core.rst_n = 0;
        repeat (12) @(negedge core.clk);
        fsm_reset();
        sb.reset();
        core.rst_n = 1;

        // plain registers answer at once
        apb.access(0, round ? fl_pkg::REG_DROP_BASE + 4 : fl_pkg::REG_ID, 0, 0, data, err);
        if (apb.last_waits != 0 || err || data != (round ? 0 : 32'h464C5454))
          error($sformatf("round %0d first-cycle read: %0d wait states, pslverr %0b, 0x%08h",
                          round, apb.last_waits, err, data));
        apb.access(1, fl_pkg::REG_NODE, 32'h0012_3400, 4'hF, data, err);
        void'(fsm_reg_write(fl_pkg::REG_NODE, 32'h0012_3400, 15, core.cycle));
        if (apb.last_waits != 0 || err) error("NODE write during initialization waited");
        apb.access(0, fl_pkg::REG_CTRL, 0, 0, data, err);
        if (apb.last_waits != 0 || data != 32'h13) error("CTRL read during initialization");

        // table windows wait for the sweep
        if (round == 0) begin
          apb.access(0, 32'h10000 + 8 * 'h321, 0, 0, data, err);
        end else begin
          apb.access(1, 32'h30000 + 8 * 17, 32'h0000_1111, 4'hF, data, err);
          void'(fsm_reg_write(32'h30000 + 8 * 17, 32'h0000_1111, 15, core.cycle));
          apb.access(1, 32'h30000 + 8 * 17 + 4, 32'h0000_2222, 4'hF, data, err);
          void'(fsm_reg_write(32'h30000 + 8 * 17 + 4, 32'h0000_2222, 15, core.cycle));
        end
        done_at = core.cycle;
        if (err || (round == 0 && data != 0))
          error($sformatf("table access during initialization: pslverr %0b, 0x%08h", err, data));
        if (done_at < 4096)
          error($sformatf("table window answered at cycle %0d, inside the 4,096-cycle sweep",
                          done_at));
        $display("round %0d: table access done at cycle %0d", round, done_at);
        reg_check(fl_pkg::REG_STATUS);
        reg_check(fl_pkg::REG_NODE);
        if (round == 1) begin
          reg_check(32'h30000 + 8 * 17);
          reg_check(32'h30000 + 8 * 17 + 4);
        end
        reg_check(fl_pkg::REG_IRQ_STATUS);
        wait_cycles(100);
      end
    endtask

  endclass

endpackage
