package fl_tb_tests_cover_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_regs_pkg::*;

  // STALL REQUESTS
  // fl_tb_backdoor takes a request on the falling clock edge and holds the stall for the
  // given number of cycles.
  typedef enum int {
    STALL_WRITE,      // buffer writes of the ports in stall_ports
    STALL_COMMIT,     // commits of the ports in stall_ports
    STALL_LINK_OTHER  // per-link counter updates from ingress and engine
  } stall_target_e;

  bit            stall_present;
  bit            stall_pending;
  bit            stall_active;
  stall_target_e stall_target;
  logic    [7:0] stall_ports;
  int            stall_cycles;

  // Queues that fl_tb_backdoor saw full since the test last cleared full_seen
  localparam int FULL_WORDS = 0;
  localparam int FULL_FRAMES = 1;
  localparam int FULL_STORE = 2;
  localparam int FULL_VL = 3;
  localparam int FULL_LINK_OTHER = 4;
  localparam int FULL_CMP = 5;

  bit      [5:0] full_seen;

  // Engine PCF descriptors taken from the dispatcher while desc_watch is set
  bit            desc_watch;
  int            desc_type[$];
  int            desc_cycle[$];
  int unsigned   desc_memb[$];

  class fl_tests_cover extends fl_tests_regs;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "drop_reasons": drop_reasons();
        "engine_drops": engine_drops();
        "buffer_limits": buffer_limits();
        "window_edge": window_edge();
        "cycle_wrap": cycle_wrap();
        "tc_limit": tc_limit();
        "regs_access": regs_access();
        "copy_drops": copy_drops();
        "policer_skip": policer_skip();
        "cluster_one": cluster_one();
        "ingress_stall": ingress_stall();
        "link_drop_stall": link_drop_stall();
        "chain_jobs": chain_jobs();
        "pcf_queue_full": pcf_queue_full();
        "compressed_queue_full": compressed_queue_full();
        default: super.run(test);
      endcase
    endtask

    // HELPERS
    function int drop_addr(int port, int reason);
      return fl_pkg::REG_DROP_BASE + 128 * port + 4 * reason;
    endfunction

    function int link_addr(int vl_id);
      return 32'h38000 + 4 * (vl_id & 'hFFF);
    endfunction

    function fl_frame timed(fl_frame f, longint ns);
      f.send_at = cycle_at(ns);
      return f;
    endfunction

    task automatic wait_drained(int timeout = 100000);
      longint limit = core.cycle + timeout;
      do wait_cycles(64); while (!quiet() && core.cycle < limit);
      if (!quiet())
        error($sformatf("%0d copies still waiting after %0d cycles", sb.pending_copies(), timeout));
    endtask

    // Model drops since a snapshot, for one reason and for all
    function longint drops_since(longint earlier[32], int reason);
      longint total = 0;
      if (reason >= 0) return sb.reason_seen[reason] - earlier[reason];
      for (int r = 1; r < 32; r++) total += sb.reason_seen[r] - earlier[r];
      return total;
    endfunction

    // One drop for one reason. The model must predict exactly that drop, and the counters,
    // the DROP bit and o_irq must show it.
    task automatic drop_step(int reason, int port, int vl_id, fl_frame frames[$],
                             longint settle_ns = -1);
      longint earlier[32];
      string what = fsm_reason_name(reason);
      int count;
      int link;
      int value;
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      reg_write(fl_pkg::REG_IRQ_STATUS, 1);
      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (value[0]) error($sformatf("%s: DROP set before the step", what));
      read_raw(drop_addr(port, reason), count);
      if (vl_id >= 0) read_raw(link_addr(vl_id), link);

      foreach (frames[i]) send(frames[i]);
      wait_quiet_ingress();
      if (settle_ns >= 0) wait_until(cycle_at(settle_ns));
      fsm_advance(core.cycle);

      if (drops_since(earlier, reason) != 1 || drops_since(earlier, -1) != 1)
        error($sformatf("%s: the model predicted %0d drops, %0d of them %s, expected exactly one",
                        what, drops_since(earlier, -1), drops_since(earlier, reason), what));
      read_raw(drop_addr(port, reason), value);
      expect_count($sformatf("%s counter of port %0d", what, port), value, count + 1);
      reg_check(drop_addr(port, reason));
      if (vl_id >= 0) begin
        read_raw(link_addr(vl_id), value);
        expect_count($sformatf("%s: link counter of VL 0x%03h", what, vl_id), value, link + 1);
        reg_check(link_addr(vl_id));
      end

      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (!value[0]) error($sformatf("%s: DROP not set in IRQ_STATUS 0x%02h", what, value));
      reg_check(fl_pkg::REG_IRQ_STATUS);
      wait_cycles(3);
      if (core.s_irq !== 1'b1) error($sformatf("%s: o_irq low with DROP set and enabled", what));
      reg_write(fl_pkg::REG_IRQ_STATUS, 1);
      wait_cycles(3);
      if (core.s_irq !== 1'b0) error($sformatf("%s: o_irq high after DROP was cleared", what));
      $display("%s: port %0d counter %0d, DROP and o_irq seen", what, port, count + 1);
    endtask

    // Engine drops are outside the model, so each is checked here against the count the
    // test derives. The counters are then cleared, which the model follows, so the closing
    // checks still compare every counter.
    task automatic engine_count(string what, int port, int reason, int vl_id, int want);
      int value;
      read_raw(drop_addr(port, reason), value);
      expect_count($sformatf("%s: %s counter of port %0d", what, fsm_reason_name(reason), port),
                   value, want);
      read_raw(link_addr(vl_id), value);
      expect_count($sformatf("%s: link counter of VL 0x%03h", what, vl_id), value, want);
      reg_write(drop_addr(port, reason), 0);
      reg_write(link_addr(vl_id), 0);
    endtask

    task automatic engine_irq(string what);
      int value;
      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (!value[0]) error($sformatf("%s: DROP not set in IRQ_STATUS 0x%02h", what, value));
      reg_write(fl_pkg::REG_IRQ_STATUS, 1);
    endtask

    task automatic engine_state(string what, int want);
      int status;
      read_raw(fl_pkg::REG_STATUS, status);
      if (status[2:0] != want)
        error($sformatf("%s: protocol state %0d, expected %0d", what, status[2:0], want));
    endtask

    task automatic read_time(output longint value);
      int lo;
      int hi;
      read_raw(fl_pkg::REG_TIME_LO, lo);
      read_raw(fl_pkg::REG_TIME_HI, hi);
      value = {hi, lo};
    endtask

    // Compression master with five SMs, SM i on port i, and INT_THRESHOLD as given
    task automatic cm_setup(int threshold);
      start(0, 20000, 8);
      time_check = 0;
      reg_write(fl_pkg::REG_NODE, 32'h00115A00);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_OBS_WINDOW, 1000);
      reg_write(fl_pkg::REG_THRESH, 32'h04020200 | threshold);
      for (int i = 0; i < 5; i++) vl_set('hB20 + i, RC, i, 'h00, 0, 0, 'h50 + i, 0, 1, i);
      link_up();
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h3F);
      reg_write(fl_pkg::REG_CTRL, 32'h112);
      wait_cycles(50);
      engine_state("CM enabled", 1);
    endtask

    function fl_frame sm_in(int sm, int cyc, longint cluster_time, longint unsigned tc = 0);
      fl_frame f = pcf(sm, 'hB20 + sm, 'h20, cyc, 1 << sm, tc);
      f.put(40, cluster_time, 8);
      return f;
    endfunction

    // DROP_REASONS
    // Each reason the core can give at the top level, one drop at a time. The engine's own
    // reasons (PQ_FULL, NO_PROCESS) are in engine_drops.
    task automatic drop_reasons();
      longint cluster = 40000;
      longint k;
      fl_frame f;
      fl_frame frames[$];
      int slots[4] = '{1, 4, 5, 6};
      start(1);
      reg_write(fl_pkg::REG_NODE, 32'h00115A03);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_MASTER_MASK, 32'h0000000F);
      vl_set('hD01, RC, 0, 'h02, 1, 0, 'h21);
      vl_set('hD02, RC, 2, 'h08, 0, 0, 'h22);
      vl_set('hD03, BE, 2, 'h08, 0, 0, 0, 1);
      vl_set('hD04, BE, 4, 'h08);
      vl_set('hD05, RC, 6, 'h00, 0, 0, 'h25, 0, 1, 2);
      vl_set('hD11, TT, 2, 'h08, 0, 1);
      vl_set('hD14, TT, 2, 'h10, 0, 4);
      vl_set('hD15, TT, 1, 'h20, 0, 5);
      vl_set('hD16, TT, 6, 'h20, 0, 6);
      pol_set(1, 'h22, 1000000, 0);
      foreach (slots[i]) slot_set(1, slots[i], 1000, 4000);
      sched_set(3, 1, 0, 0, 9000, 1);
      sched_set(3, 1, 1, 1, 9000, 1);
      port_write(3, 8, 2 << 16);
      sched_set(5, 1, 0, 0, 9000, 5);
      sched_set(5, 1, 1, 0, 9100, 6);
      port_write(5, 8, 2 << 16);
      swap();
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h3F);
      reg_write(fl_pkg::REG_IRQ_ENABLE, 1);
      link_up();

      // frame checks
      f = frame(0, 'hD01, 200);
      f.bad_fcs = 1;
      drop_step(1, 0, -1, '{f});
      drop_step(2, 0, -1, '{frame(0, 'hD01, 59)});
      drop_step(3, 0, -1, '{frame(0, 'hD01, 1515)});
      drop_step(4, 0, -1, '{frame(0, 'h777, 100)});
      drop_step(5, 1, 'hD01, '{frame(1, 'hD01, 100)});
      drop_step(15, 6, 'hD05, '{pcf(6, 'hD05, 'h30, 0, 1 << 2, 0)});
      drop_step(6, 6, 'hD05, '{pcf(6, 'hD05, 'h20, 0, 1 << 3, 0)});
      drop_step(16, 6, 'hD05, '{pcf(6, 'hD05, 'h20, 0, 1 << 2, (64'd2000 << 16) + 1)});

      // buffer: a VL quota of one cell, then a TT reserve that leaves one cell for BE
      drop_step(10, 2, 'hD03, '{frame(2, 'hD03, 300)});
      wait_drained();
      reg_write(fl_pkg::REG_TT_RESERVE, 511);
      drop_step(11, 4, 'hD04, '{frame(4, 'hD04, 300)});
      reg_write(fl_pkg::REG_TT_RESERVE, 32);

      // class checks
      reg_write(fl_pkg::REG_CTRL, 32'h013);
      drop_step(8, 2, 'hD11, '{frame(2, 'hD11, 100)});
      reg_write(fl_pkg::REG_CTRL, 32'h113);
      drop_step(9, 2, 'hD02, '{frame(2, 'hD02, 100), frame(2, 'hD02, 100)});
      wait_drained();

      k = next_cluster(cluster);
      drop_step(7, 2, 'hD11, '{timed(frame(2, 'hD11, 100), k * cluster + 5000)});

      // egress: a second frame for a held slot, a slot no instant serves, a start window
      // taken by a long frame 100 ns earlier. The late frame ends after the long one at
      // ingress, as the model places TT copies in the order of their last beats.
      k = next_cluster(cluster);
      frames = '{timed(frame(2, 'hD11, 200), k * cluster + 1500),
                 timed(frame(2, 'hD11, 200), k * cluster + 2500)};
      drop_step(12, 2, 'hD11, frames, k * cluster + 12000);
      k = next_cluster(cluster);
      drop_step(13, 2, 'hD14, '{timed(frame(2, 'hD14, 200), k * cluster + 1500)},
                (k + 2) * cluster + 5000);
      k = next_cluster(cluster);
      frames = '{timed(frame(1, 'hD15, 1400), k * cluster + 1500),
                 timed(frame(6, 'hD16, 100), k * cluster + 3200)};
      drop_step(14, 6, 'hD16, frames, k * cluster + 12000);

      reg_write(fl_pkg::REG_IRQ_ENABLE, 0);
      finish_traffic();
      for (int r = 1; r <= 16; r++)
        if (sb.reason_seen[r] == 0) error($sformatf("no %s drop was provoked", fsm_reason_name(r)));
    endtask

    // ENGINE_DROPS
    // A client fills its permanence queue, first one port's share and then the whole
    // queue. A compression master then runs out of processes and meets an SM bit that has
    // a live process already. The engine counts these drops, and the model does not.
    task automatic engine_drops();
      int value;
      start(0);
      time_check = 0;
      reg_write(fl_pkg::REG_NODE, 32'h00115A00);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_DMAX, 6000);
      for (int p = 0; p < 5; p++) vl_set('hB10 + p, RC, p, 'h00, 0, 0, 'h40 + p, 0, 2);
      link_up();
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h3F);
      reg_write(fl_pkg::REG_CTRL, 32'h111);
      wait_cycles(50);
      engine_state("SC enabled", 1);

      // PQ_LIMIT 8: the ninth and tenth records of port 0 find its share full. Records wait
      // about 6.3 us, and the ten INs take about 0.7 us.
      for (int i = 0; i < 10; i++) send(pcf(0, 'hB10, 'h20, 0, 1, 0));
      wait_quiet_ingress();
      engine_irq("port share");
      engine_count("port share", 0, 17, 'hB10, 2);
      wait_cycles(6000);

      // 32 records from ports 0 to 3 fill the queue, then port 4 finds it full
      reg_write(fl_pkg::REG_CTRL, 32'h011);
      reg_write(fl_pkg::REG_CTRL, 32'h111);
      for (int p = 0; p < 4; p++)
        for (int i = 0; i < 8; i++) send(pcf(p, 'hB10 + p, 'h20, 0, 1 << p, 0));
      for (int i = 0; i < 3; i++)
        send(frame_at(pcf(4, 'hB14, 'h20, 0, 1 << 4, 0), core.cycle + 500));
      wait_quiet_ingress();
      engine_irq("whole queue");
      for (int p = 0; p < 4; p++) engine_count("whole queue", p, 17, 'hB10 + p, 0);
      engine_count("whole queue", 4, 17, 'hB14, 3);
      wait_cycles(6000);

      // PCFs dropped at ingress never reach the queue, so eight good ones still fit
      reg_write(fl_pkg::REG_CTRL, 32'h011);
      reg_write(fl_pkg::REG_CTRL, 32'h111);
      for (int i = 0; i < 8; i++) send(pcf(0, 'hB10, 'h20, 0, 1, (64'd6000 << 16) + 1));
      for (int i = 0; i < 8; i++) send(pcf(0, 'hB10, 'h20, 0, 1, 0));
      wait_quiet_ingress();
      expect_count("PCF_TC drops predicted", sb.reason_seen[16], 8);
      reg_check(drop_addr(0, 16));
      read_raw(drop_addr(0, 17), value);
      expect_count("PQ_FULL counter of port 0 after eight refused PCFs", value, 0);
      reg_check(link_addr('hB10));
      wait_cycles(6000);
      reg_write(fl_pkg::REG_CTRL, 32'h011);
      for (int i = 0; i < 4096; i++) reg_check(32'h38000 + 4 * i);
      final_checks();

      // four processes open, then a fifth key finds none free
      cm_setup(2);
      for (int i = 0; i < 4; i++) send(frame_at(sm_in(i, i, i * 20000), core.cycle + 20));
      send(frame_at(sm_in(4, 4, 80000), core.cycle + 120));
      wait_quiet_ingress();
      wait_cycles(1500);
      engine_irq("four processes busy");
      engine_count("four processes busy", 4, 18, 'hB24, 1);
      for (int i = 0; i < 4; i++) engine_count("four processes busy", i, 18, 'hB20 + i, 0);
      wait_cycles(3000);

      // SM 0 opens a process for cycle 5 and must not open another for cycle 6 while it lives
      send(sm_in(0, 5, 100000));
      send(sm_in(0, 6, 120000));
      wait_quiet_ingress();
      wait_cycles(1500);
      engine_irq("bit with a live process");
      engine_count("bit with a live process", 0, 18, 'hB20, 1);
      wait_cycles(3000);

      // a repeated point of one SM is ignored, not dropped
      send(sm_in(1, 2, 40000));
      send(sm_in(1, 2, 40000));
      wait_quiet_ingress();
      wait_cycles(1500);
      engine_count("repeated point", 1, 18, 'hB21, 0);
      engine_state("after single-bit compressed INs", 1);
      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (value[0]) error("DROP set by a repeated point");
      if (value[2]) error("SYNC_GAINED set by a compressed IN below INT_THRESHOLD");
      reg_write(fl_pkg::REG_CTRL, 32'h012);
      for (int i = 0; i < 4096; i++) reg_check(32'h38000 + 4 * i);
      final_checks();
    endtask

    function fl_frame frame_at(fl_frame f, longint at);
      f.send_at = at;
      return f;
    endfunction

    // BUFFER_LIMITS
    // Port 7 is held, so its queues keep their cells. The class quotas of TT and RC, the
    // BE quota of one port, one BE queue filled to the TT reserve, RC refused at the
    // reserve and TT frames that use the reserve up, each against the model's counts.
    task automatic buffer_limits();
      longint cluster = 40000;
      longint k;
      longint earlier[32];
      int free_now;
      int fill;
      start(1);
      mac[7].tx_mode = TX_STALL;
      vl_set('hD40, TT, 0, 'h08, 0, 40);
      vl_set('hD41, TT, 0, 'h08, 0, 41);
      vl_set('hD42, RC, 1, 'h80, 0);
      vl_set('hD43, RC, 2, 'h80, 1);
      vl_set('hD44, BE, 3, 'h80);
      vl_set('hD45, BE, 4, 'h80);
      vl_set('hD46, BE, 0, 'h80);
      vl_set('hD47, RC, 5, 'h80, 2);
      for (int s = 0; s < 11; s++) vl_set('hD50 + s, TT, 6, 'h20, 0, 50 + s);
      slot_set(1, 40, 1000, 9000);
      slot_set(1, 41, 1000, 9000);
      sched_set(3, 1, 0, 0, 12000, 40);
      sched_set(3, 1, 1, 0, 13000, 41);
      port_write(3, 8, 2 << 16);
      for (int s = 0; s < 11; s++) slot_set(1, 50 + s, 500, 9500);
      for (int s = 0; s < 10; s++) sched_set(5, 1, s, 0, 10000 + 700 * s, 50 + s);
      port_write(5, 8, 10 << 16);
      swap();
      link_up();

      // TT class quota of two cells: the second two-cell frame is refused
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      reg_write(fl_pkg::REG_QUOTA_TT, 2);
      k = next_cluster(cluster);
      send(timed(frame(0, 'hD40, 300), k * cluster + 1500));
      send(timed(frame(0, 'hD41, 300), k * cluster + 2500));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      wait_until(cycle_at(k * cluster + 14000));
      reg_write(fl_pkg::REG_QUOTA_TT, 512);
      expect_count("QUOTA drops for the TT class quota (model)", drops_since(earlier, 10), 1);

      // RC class quota of four cells, met by port 1 and then felt by port 2
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      reg_write(fl_pkg::REG_QUOTA_RC, 4);
      for (int i = 0; i < 3; i++) send(frame(1, 'hD42, 300));
      wait_quiet_ingress();
      send(frame(2, 'hD43, 100));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      reg_write(fl_pkg::REG_QUOTA_RC, 512);
      expect_count("QUOTA drops for the RC class quota (model)", drops_since(earlier, 10), 2);

      // BE quota of three cells on port 3 only
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      port_write(3, 4, 32'h0003_0200);
      for (int i = 0; i < 3; i++) send(frame(3, 'hD44, 300));
      send(frame(4, 'hD45, 100));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      port_write(3, 4, 32'h0200_0200);
      expect_count("QUOTA drops for the BE quota of port 3 (model)", drops_since(earlier, 10), 2);

      // one BE queue of port 7 takes every cell down to the TT reserve
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      read_raw(fl_pkg::REG_FREE_CELLS, free_now);
      expect_count("FREE_CELLS before the fill", free_now, 512 - 4 - 3);
      fill = free_now - 32;
      for (int i = 0; i < fill + 3; i++) send(frame(0, 'hD46, 60));
      wait_quiet_ingress();
      reg_check(fl_pkg::REG_FREE_CELLS);
      expect_count("BUFFER_FULL drops at the TT reserve (model)", drops_since(earlier, 11), 3);
      expect_count("copies waiting on port 7", sb.ports[7].pend.size(), 4 + fill);

      // RC is refused at the reserve as well
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      send(frame(5, 'hD47, 100));
      wait_quiet_ingress();
      expect_count("BUFFER_FULL drops of RC at the reserve (model)", drops_since(earlier, 11), 1);

      // ten three-cell TT frames take 30 of the 32 reserved cells, the eleventh finds none
      foreach (earlier[r]) earlier[r] = sb.reason_seen[r];
      k = next_cluster(cluster);
      for (int s = 0; s < 11; s++) send(timed(frame(6, 'hD50 + s, 600), k * cluster + 1000));
      wait_quiet_ingress();
      read_raw(fl_pkg::REG_FREE_CELLS, free_now);
      expect_count("FREE_CELLS with the reserve used", free_now, 2);
      reg_check(fl_pkg::REG_FREE_CELLS);
      expect_count("BUFFER_FULL drops with no cell free (model)", drops_since(earlier, 11), 1);
      expect_count("TT copies waiting on port 5", sb.ports[5].pend.size(), 10);

      wait_until(cycle_at(k * cluster + 18000));
      mac[7].tx_mode = TX_LINE;
      finish_traffic();
      expect_count("TT copies", sb.tt_seen, 11);
    endtask

    // WINDOW_EDGE
    // INs of one key reach a compression master in the same cycle, SM i on port i, so
    // their permanence points differ by exactly the differences of their TCs. A point P
    // after the first opens window 2, so window 1 closes with one point and no compressed
    // IN reaches INT_THRESHOLD 2. A point 1 ns earlier joins window 1 and the CM
    // integrates. With f = 2 a point 2P after the first lies in window 3, after window 2
    // closed the process empty, and 1 ns earlier it lies in window 2.
    task automatic edge_group(int cyc, longint unsigned tcs[$]);
      fl_frame group[$];
      foreach (tcs[i]) group.push_back(sm_in(i, cyc, cyc * 20000, tcs[i]));
      @(negedge core.clk);
      #1;
      foreach (group[i]) preload(group[i]);
      wait_quiet_ingress();
      foreach (group[i])
        if (group[i].first_cycle != group[0].first_cycle)
          error($sformatf("the INs of cycle %0d entered at cycles %0d and %0d", cyc,
                          group[0].first_cycle, group[i].first_cycle));
    endtask

    task automatic expect_integration(string what, int cyc, bit want);
      longint now;
      int value;
      bit seen;
      wait_irq(2, 6000, seen);
      if (seen != want) begin
        error($sformatf("%s: SYNC_GAINED %0b, expected %0b", what, seen, want));
        return;
      end
      if (!want) begin
        engine_state(what, 1);
        for (int i = 0; i < 3; i++) engine_count(what, i, 18, 'hB20 + i, 0);
        return;
      end
      engine_state(what, 4);
      read_raw(fl_pkg::REG_CYCLE, value);
      read_time(now);
      expect_count($sformatf("%s: CYCLE after integration", what), value[7:0], cyc);
      if (now < cyc * 20000 || now >= (cyc + 1) * 20000)
        error($sformatf("%s: TIME %0d ns after integration on cycle %0d", what, now, cyc));
      $display("window_edge: %s, integrated at TIME %0d ns", what, now);
    endtask

    task automatic window_edge();
      longint unsigned p = 64'd1000 << 16;
      longint unsigned ns = 64'd1 << 16;
      cm_setup(2);
      edge_group(0, '{p, 0});
      expect_integration("second point P after the first", 0, 0);
      edge_group(1, '{p - ns, 0});
      expect_integration("second point P - 1 ns after the first", 1, 1);
      reg_write(fl_pkg::REG_CTRL, 32'h012);
      final_checks();

      cm_setup(3);
      reg_write(fl_pkg::REG_CTRL, 32'h022);
      reg_write(fl_pkg::REG_CTRL, 32'h122);
      edge_group(2, '{2 * p, p + p / 2, 0});
      expect_integration("third point 2P after the first, f = 2", 2, 0);
      edge_group(3, '{2 * p - ns, p + p / 2, 0});
      expect_integration("third point 2P - 1 ns after the first, f = 2", 3, 1);
      reg_write(fl_pkg::REG_CTRL, 32'h022);
      final_checks();
    endtask

    // CYCLE_WRAP
    // A compression master gets INs for cycle 0 of the next cluster cycle from SMs 0 and 1
    // and for cycle 7 from SMs 2 to 4, interleaved, with SM 0 first. The two keys must
    // compress apart, so only the cycle-7 process reaches INT_THRESHOLD 3. The CM then
    // integrates in cycle 7 and its own counter wraps to 0 about 14 us later.
    task automatic cycle_wrap();
      longint at;
      longint now;
      longint last;
      longint limit;
      int value;
      int sms[5] = '{0, 2, 1, 3, 4};
      bit seen;
      bit jumped;
      cm_setup(3);

      at = core.cycle + 20;
      foreach (sms[i]) begin
        int sm = sms[i];
        send(frame_at(sm < 2 ? sm_in(sm, 0, 160000) : sm_in(sm, 7, 140000), at + 40 * i));
      end
      wait_irq(2, 6000, seen);
      if (!seen) begin
        error("no integration on the cycle-7 INs of SMs 2 to 4");
        return;
      end
      engine_state("after integration", 4);
      read_raw(fl_pkg::REG_CYCLE, value);
      read_time(now);
      expect_count("CYCLE after integration", value[7:0], 7);
      if (now < 146000 || now >= 160000)
        error($sformatf("TIME %0d ns after integration, expected 146000..159999", now));
      $display("cycle_wrap: integrated at TIME %0d ns", now);

      // the clock runs through the wrap without a step
      last = longint'(core.s_sync_time);
      limit = core.cycle + 10000;
      while (last < 163000 && core.cycle < limit) begin
        wait_cycles(1);
        now = longint'(core.s_sync_time);
        if ((now < last || now > last + 3) && !jumped) begin
          error($sformatf("o_sync_time went from %0d to %0d ns at cycle %0d", last, now,
                          core.cycle));
          jumped = 1;
        end
        last = now;
      end
      read_raw(fl_pkg::REG_CYCLE, value);
      read_time(now);
      expect_count("CYCLE after the wrap", value[7:0], 0);
      if (now < 163000 || now >= 166500)
        error($sformatf("TIME %0d ns after the wrap, expected 163000..166499", now));
      for (int i = 0; i < 5; i++) engine_count("keys across the wrap", i, 18, 'hB20 + i, 0);
      reg_write(fl_pkg::REG_CTRL, 32'h012);
      final_checks();
    endtask

    // TC_LIMIT
    // PCFs at Dmax, one LSB above it and at twice Dmax, in the roles of client, master
    // and compression master. A CS is allowed 2 x Dmax at an SM or SC only. The model
    // predicts each fate, and the passing PCFs are switched with their TC advanced.
    task automatic tc_limit();
      longint unsigned dmax = 64'd2000 << 16;
      longint earlier[32];
      int roles[3] = '{1, 0, 2};
      int want;
      int value;
      start(0);
      time_check = 0;
      reg_write(fl_pkg::REG_NODE, 32'h00115A00);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      vl_set('hB30, RC, 0, 'h02, 0, 0, 'h60, 0, 2);
      vl_set('hB31, RC, 2, 'h08, 1, 0, 'h61, 0, 1, 0);
      port_write(1, 0, 40);
      link_up();

      foreach (roles[r]) begin
        int role = roles[r];
        int port = role == 2 ? 2 : 0;
        int vl = role == 2 ? 'hB31 : 'hB30;
        longint at;
        fl_frame f[$];
        reg_write(fl_pkg::REG_CTRL, 32'h010 | role);
        reg_write(fl_pkg::REG_CTRL, 32'h110 | role);
        foreach (earlier[i]) earlier[i] = sb.reason_seen[i];
        f.push_back(pcf(port, vl, 'h40, 0, 1, dmax));
        f.push_back(pcf(port, vl, 'h40, 0, 1, dmax + 1));
        f.push_back(pcf(port, vl, 'h40, 0, 1, 2 * dmax));
        f.push_back(pcf(port, vl, 'h40, 0, 1, 2 * dmax + 1));
        f.push_back(pcf(port, vl, 'h20, 1, 1, dmax));
        f.push_back(pcf(port, vl, 'h20, 1, 1, dmax + 1));
        f.push_back(pcf(port, vl, 'h80, 0, 1, dmax));
        f.push_back(pcf(port, vl, 'h80, 0, 1, dmax + 1));
        f.push_back(pcf(port, vl, 'h20, 0, 1, 64'h8000_0000_0000_0000));
        at = core.cycle + 50;
        foreach (f[i]) send(frame_at(f[i], at + 300 * i));
        wait_quiet_ingress();
        read_raw(drop_addr(port, 16), value);

        // CS above Dmax, IN and CA above Dmax, and the huge TC; at a CM also the CS at 2 x Dmax
        want = role == 2 ? 6 : 4;
        expect_count($sformatf("PCF_TC drops predicted in role %0d", role),
                     drops_since(earlier, 16), want);
        expect_count($sformatf("drops predicted in role %0d", role), drops_since(earlier, -1),
                     want);
        reg_check(drop_addr(port, 16));
        reg_check(link_addr(vl));
        $display("tc_limit: role %0d, %0d PCF_TC drops, counter of port %0d reads %0d", role, want,
                 port, value);
        wait_drained();
        reg_write(fl_pkg::REG_CTRL, 32'h010 | role);
      end
      reg_write(fl_pkg::REG_CTRL, 32'h013);
      finish_traffic();
    endtask

    // REGS_ACCESS
    task automatic regs_access();
      int plain[9] = '{fl_pkg::REG_ID, fl_pkg::REG_CTRL, fl_pkg::REG_MARKER,
                       fl_pkg::REG_IRQ_STATUS, fl_pkg::REG_IRQ_ENABLE, fl_pkg::REG_SWAP,
                       fl_pkg::REG_SW_STEP, fl_pkg::REG_PORT_BASE + 32 * 2 + 4,
                       fl_pkg::REG_DROP_BASE + 128 * 1 + 4 * 5};
      int windows[5] = '{32'h10000 + 8 * 'h0D21, 32'h20000 + 'h2000 * 3 + 8 * 7,
                         32'h30000 + 'h800 + 8 * 9, 32'h34000 + 8 * 11, 32'h38000 + 4 * 'h0D21};
      int entries[4] = '{32'h10000 + 8 * 'h0D24, 32'h20000 + 'h2000 * 5 + 'h1000 + 8 * 44,
                         32'h30000 + 8 * 200, 32'h34000 + 'h2000 + 8 * 600};
      int vl_addr = 32'h10000 + 8 * 'h0D22;
      int value;
      longint due;
      start(1);
      reg_write(fl_pkg::REG_MARKER, marker);
      vl_set('hD21, RC, 0, 'h02);
      link_up();

      // a WRONG_PORT drop leaves a counter and a link counter to protect
      send(frame(1, 'hD21, 100));
      wait_quiet_ingress();
      reg_check(drop_addr(1, 5));
      reg_check(link_addr('hD21));

      // misaligned addresses answer PSLVERR and change nothing
      foreach (plain[i])
        for (int offset = 1; offset < 4; offset++) begin
          reg_check(plain[i] + offset);
          reg_write(plain[i] + offset, 32'hFFFF_FFFF);
          if (plain[i] != fl_pkg::REG_SW_STEP) reg_check(plain[i]);
        end
      foreach (windows[i])
        for (int offset = 1; offset < 4; offset++) begin
          reg_check(windows[i] + offset);
          reg_write(windows[i] + offset, 32'h0000_0000);
          reg_check(windows[i] & ~3);
        end
      reg_check(fl_pkg::REG_STATUS);
      check_time();

      // refused writes between the two words leave the holding register alone
      reg_write(vl_addr, 32'h0123_4567);
      reg_write(vl_addr + 1, 32'h0BAD_0001);
      reg_write(32'h30000 + 8 * 3, 32'h0BAD_0002, 4'h7);
      reg_write(32'h34000 + 8 * 3, 32'h0BAD_0003, 4'h0);
      reg_write(fl_pkg::REG_VERSION, 32'h0BAD_0004);
      reg_write(32'h3C000, 32'h0BAD_0005);
      reg_write(32'h10000 + 8 * 'h0D23 + 4, 32'h0BAD_0006, 4'hE);
      reg_write(vl_addr + 4, 32'h0000_0089);
      read_raw(vl_addr, value);
      expect_count("VL entry low word after refused writes", value, 32'h0123_4567);
      reg_check(vl_addr);
      reg_check(vl_addr + 4);
      reg_check(32'h10000 + 8 * 'h0D23 + 4);

      // a link counter write with missing strobes is refused and keeps the count
      reg_write(link_addr('hD21), 0, 4'h7);
      reg_write(link_addr('hD21), 0, 4'h0);
      read_raw(link_addr('hD21), value);
      expect_count("link counter after refused clears", value, 1);
      reg_write(link_addr('hD21), 0);
      reg_check(link_addr('hD21));

      // read-only registers refuse writes whatever the strobes
      reg_write(fl_pkg::REG_VERSION, 0, 4'h0);
      reg_write(fl_pkg::REG_FREE_CELLS, 0, 4'h1);
      reg_write(fl_pkg::REG_STATUS, 0, 4'h8);
      reg_check(fl_pkg::REG_VERSION);
      reg_check(fl_pkg::REG_FREE_CELLS);

      // SW_STEP ignores the strobes
      reg_write(fl_pkg::REG_SW_STEP, -2500, 4'h1);
      wait_cycles(16);
      check_time();
      reg_write(fl_pkg::REG_SW_STEP, 3000, 4'h0);
      wait_cycles(16);
      check_time();

      // SWAP needs bit 0 with its strobe, and a second request while pending changes nothing
      reg_write(fl_pkg::REG_SWAP, 1, 4'hE);
      reg_write(fl_pkg::REG_SWAP, 2);
      reg_write(fl_pkg::REG_SWAP, 0);
      reg_check(fl_pkg::REG_SWAP);
      reg_check(fl_pkg::REG_STATUS);
      reg_write(fl_pkg::REG_IRQ_STATUS, 32'h3F);
      reg_write(fl_pkg::REG_SWAP, 1);
      due = fsm_swap_due();
      wait_cycles(20);
      reg_write(fl_pkg::REG_SWAP, 1);
      expect_count("swap due after a second request (model)", fsm_swap_due(), due);
      reg_check(fl_pkg::REG_SWAP);
      reg_check(fl_pkg::REG_STATUS);
      wait_until(cycle_at(due + 1000));
      fsm_advance(core.cycle);
      reg_check(fl_pkg::REG_SWAP);
      reg_check(fl_pkg::REG_STATUS);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      wait_until(cycle_at(due + 45000));
      reg_check(fl_pkg::REG_STATUS);

      // a second reset returns written registers, tables and counters to reset values
      send(frame(1, 'hD21, 100));
      wait_quiet_ingress();
      reg_check(link_addr('hD21));
      for (int i = 0; i < fsm_reg_count(); i++) begin
        int addr;
        int reset;
        int mask;
        int kind;
        int test;
        void'(fsm_reg_info(i, addr, reset, mask, kind, test));
        if (kind == 1 && addr != fl_pkg::REG_SWAP) reg_write(addr, test);
      end
      foreach (entries[i]) write64(entries[i], 64'h0000_0155_0000_2A2B);
      reg_write(fl_pkg::REG_IRQ_ENABLE, 32'h3F);
      read_raw(drop_addr(1, 5), value);
      expect_count("WRONG_PORT counter of port 1 before the reset", value, 2);
      reset_core();
      wait_init();
      for (int i = 0; i < fsm_reg_count(); i++) begin
        int addr;
        int reset;
        int mask;
        int kind;
        int test;
        void'(fsm_reg_info(i, addr, reset, mask, kind, test));
        if (addr != fl_pkg::REG_TIME_LO && addr != fl_pkg::REG_TIME_HI) reg_check(addr);
      end
      foreach (entries[i]) begin
        reg_check(entries[i]);
        reg_check(entries[i] + 4);
      end
      reg_check(drop_addr(1, 5));
      reg_check(link_addr('hD21));
      finish_traffic();
    endtask

    // COPY_DROPS
    // TT reasons 12 to 14 on one copy of a multicast frame while its other copy leaves:
    // slot 7 is held on port 3 but free on port 4, slot 8 has an instant on port 5 but none
    // on port 6, and slot 10 starts 100 ns after a long slot-9 frame on port 7 but alone on
    // port 1.
    task automatic copy_drops();
      longint cluster = 40000;
      longint k;
      int value;
      int slots[4] = '{7, 8, 9, 10};
      start(1);
      vl_set('hD60, TT, 0, 'h08, 0, 7);
      vl_set('hD61, TT, 1, 'h18, 0, 7);
      vl_set('hD62, TT, 2, 'h60, 0, 8);
      vl_set('hD63, TT, 2, 'h82, 0, 10);
      vl_set('hD64, TT, 1, 'h80, 0, 9);
      foreach (slots[i]) slot_set(1, slots[i], 1000, 5000);
      sched_set(3, 1, 0, 0, 9000, 7);
      sched_set(4, 1, 0, 0, 9000, 7);
      sched_set(5, 1, 0, 0, 9000, 8);
      sched_set(7, 1, 0, 0, 9000, 9);
      sched_set(7, 1, 1, 0, 9100, 10);
      sched_set(1, 1, 0, 0, 9100, 10);
      port_write(1, 8, 1 << 16);
      port_write(3, 8, 1 << 16);
      port_write(4, 8, 1 << 16);
      port_write(5, 8, 1 << 16);
      port_write(7, 8, 2 << 16);
      swap();
      link_up();

      // the late frame ends at ingress after the long one, so the model places it second
      k = next_cluster(cluster);
      send(timed(frame(0, 'hD60, 100), k * cluster + 1500));
      send(timed(frame(1, 'hD64, 1400), k * cluster + 1500));
      send(timed(frame(1, 'hD61, 100), k * cluster + 2700));
      send(timed(frame(2, 'hD62, 100), k * cluster + 1500));
      send(timed(frame(2, 'hD63, 100), k * cluster + 3200));
      wait_until(cycle_at((k + 2) * cluster + 5000));
      finish_traffic();
      expect_count("TT_OVERRUN copies predicted", sb.reason_seen[12], 1);
      expect_count("TT_AGED copies predicted", sb.reason_seen[13], 1);
      expect_count("TT_LATE copies predicted", sb.reason_seen[14], 1);
      expect_count("TT copies", sb.tt_seen, 5);
      read_raw(drop_addr(1, 12), value);
      expect_count("TT_OVERRUN counter of port 1", value, 1);
      read_raw(drop_addr(2, 13), value);
      expect_count("TT_AGED counter of port 2", value, 1);
      read_raw(drop_addr(2, 14), value);
      expect_count("TT_LATE counter of port 2", value, 1);
    endtask

    // POLICER_SKIP
    // Frames dropped for QUOTA, BUFFER_FULL and PCF_TC come before RC_CONTRACT in the
    // fate table and must leave their policer alone. Each policer allows one frame per
    // millisecond, so after the refused frame one passes and the next is over contract.
    task automatic policer_skip();
      int value;
      start(1);
      reg_write(fl_pkg::REG_NODE, 32'h00115A03);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      vl_set('hD70, RC, 0, 'h02, 0, 0, 'h30, 2);
      vl_set('hD71, RC, 2, 'h08, 1, 0, 'h31);
      vl_set('hD72, RC, 4, 'h20, 2, 0, 'h32, 0, 1, 0);
      for (int j = 'h30; j < 'h33; j++) pol_set(1, j, 1000000, 0);
      swap();
      link_up();

      send(frame(0, 'hD70, 600));
      wait_quiet_ingress();
      send(frame(0, 'hD70, 100));
      send(frame(0, 'hD70, 100));
      wait_quiet_ingress();

      wait_drained();
      reg_write(fl_pkg::REG_TT_RESERVE, 511);
      send(frame(2, 'hD71, 300));
      wait_quiet_ingress();
      reg_write(fl_pkg::REG_TT_RESERVE, 32);
      send(frame(2, 'hD71, 100));
      send(frame(2, 'hD71, 100));
      wait_quiet_ingress();

      send(pcf(4, 'hD72, 'h20, 0, 1, (64'd2000 << 16) + 1));
      send(pcf(4, 'hD72, 'h20, 0, 1, 0));
      send(pcf(4, 'hD72, 'h20, 0, 1, 0));
      finish_traffic();
      expect_count("QUOTA drops predicted", sb.reason_seen[10], 1);
      expect_count("BUFFER_FULL drops predicted", sb.reason_seen[11], 1);
      expect_count("PCF_TC drops predicted", sb.reason_seen[16], 1);
      expect_count("RC_CONTRACT drops predicted", sb.reason_seen[9], 3);
      expect_count("copies", sb.copies_seen, 3);
      for (int p = 0; p < 6; p += 2) begin
        read_raw(drop_addr(p, 9), value);
        expect_count($sformatf("RC_CONTRACT counter of port %0d", p), value, 1);
      end
    endtask

    // CLUSTER_ONE
    // With CLUSTER_LEN 1 every cycle wrap is a cluster-cycle boundary and every cycle is
    // the last of its cluster, so a swap waits for the second boundary, a frame with no
    // instant ages after two cycles and a PCF for cycle 1 is invalid.
    task automatic cluster_one();
      longint cycle_ns = 20000;
      longint k;
      start(1, 20000, 1);
      reg_write(fl_pkg::REG_NODE, 32'h00115A03);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      vl_set('hD80, TT, 0, 'h04, 0, 12);
      vl_set('hD81, TT, 1, 'h08, 0, 13);
      vl_set('hD82, RC, 4, 'h00, 0, 0, 'h34, 0, 2);
      slot_set(1, 12, 1000, 5000);
      slot_set(1, 13, 1000, 5000);
      sched_set(2, 1, 0, 0, 9000, 12);
      port_write(2, 8, 1 << 16);
      swap();
      link_up();

      k = fsm_sync_ns(core.cycle) / cycle_ns + 1;
      for (longint n = k; n < k + 3; n++) begin
        send(timed(frame(0, 'hD80, $urandom_range(600, 60)), n * cycle_ns + 1500));
        send(timed(frame(0, 'hD80, 100), n * cycle_ns + 6000));
      end
      send(timed(frame(1, 'hD81, 100), k * cycle_ns + 2000));
      send(pcf(4, 'hD82, 'h20, 1, 1, 0));
      send(pcf(4, 'hD82, 'h20, 0, 1, 0));
      for (longint n = k; n < k + 4; n++) begin
        wait_until(cycle_at(n * cycle_ns + 10000));
        reg_check(fl_pkg::REG_CYCLE);
      end
      finish_traffic();
      expect_count("TT copies", sb.tt_seen, 3);
      expect_count("TT_WINDOW drops predicted", sb.reason_seen[7], 3);
      expect_count("TT_AGED copies predicted", sb.reason_seen[13], 1);
      expect_count("PCF_INVALID drops predicted", sb.reason_seen[15], 1);
    endtask

    // STALLS
    task automatic stall(stall_target_e target, logic [7:0] ports, int cycles);
      if (!stall_present) begin
        error("fl_tb_backdoor is not bound into tb_top, so no stall can be injected");
        return;
      end
      stall_target  = target;
      stall_ports   = ports;
      stall_cycles  = cycles;
      stall_pending = 1;
      wait_cycles(2);
      if (stall_pending || !stall_active) error("stall request not taken");
    endtask

    task automatic wait_stall_over();
      while (stall_active) wait_cycles(16);
    endtask

    function void expect_full(string what, int kind);
      if (!full_seen[kind]) error($sformatf("%s: the stall never filled the queue", what));
    endfunction

    // INGRESS_STALL
    // Injects stalls from the testbench backdoor, because no port traffic can hold back the
    // buffer manager. A commit stall on port 2 fills the frame, store and word queues, and a
    // write stall on port 4 fills the word queue and the VL result queue. Each burst holds
    // a runt and a frame with a bad FCS among good ones, so drops are decided while the
    // queues are full. The eight frames fit the staging FIFO, so o_rx_tready must stay high
    // throughout.
    task automatic ingress_stall();
      int ports[2] = '{2, 4};
      stall_target_e kinds[2] = '{STALL_COMMIT, STALL_WRITE};
      start(1);
      vl_set('hE02, RC, 2, 'h20, 1);
      vl_set('hE04, BE, 4, 'h41);
      link_up();

      foreach (ports[i]) begin
        int port = ports[i];
        int vl = 'hE00 + port;
        fl_frame f;
        full_seen = '0;
        stall(kinds[i], 8'(1 << port), 1500);
        for (int n = 0; n < 8; n++) begin
          f = frame(port, vl, n == 3 ? 40 : 60);
          f.bad_fcs = n == 5;
          send(f);
        end
        wait_stall_over();
        wait_quiet_ingress();
        $display("ingress_stall: port %0d, full queues 0x%02h", port, full_seen);
        if (kinds[i] == STALL_COMMIT) begin
          expect_full("commit stall, frame queue", FULL_FRAMES);
          expect_full("commit stall, store queue", FULL_STORE);
          expect_full("commit stall, word queue", FULL_WORDS);
        end else begin
          expect_full("write stall, word queue", FULL_WORDS);
          expect_full("write stall, VL result queue", FULL_VL);
        end
      end
      finish_traffic();
      expect_count("RUNT drops predicted", sb.reason_seen[2], 2);
      expect_count("MAC_ERROR drops predicted", sb.reason_seen[1], 2);
      expect_count("copies", sb.copies_seen, 6 + 2 * 6);
    endtask

    // LINK_DROP_STALL
    // Every port drops minimum frames as WRONG_PORT at line rate while the counter updates
    // of ingress and engine are held by a stall from the testbench backdoor. The ports make
    // at most eight drops in 27 cycles against one update a cycle, so only a stall fills the
    // queue. Exactly 70 drops, its depth, are made, and the counters must show all of them
    // once the updates resume.
    task automatic link_drop_stall();
      int counts[8] = '{9, 9, 9, 9, 9, 9, 8, 8};
      int total = 0;
      start(1);
      vl_set('hE10, BE, 0, 'h02);
      vl_set('hE11, BE, 1, 'h01);
      link_up();

      full_seen = '0;
      stall(STALL_LINK_OTHER, '0, 1200);
      foreach (counts[p])
        for (int n = 0; n < counts[p]; n++) begin
          send(frame(p, p == 0 ? 'hE11 : 'hE10, 60));
          total++;
        end
      wait_stall_over();
      expect_full("link-drop stall", FULL_LINK_OTHER);
      wait_quiet_ingress();
      finish_traffic();
      expect_count("WRONG_PORT drops predicted", sb.reason_seen[5], total);
      for (int p = 0; p < 8; p++) reg_check(drop_addr(p, 5));
      reg_check(link_addr('hE10));
      reg_check(link_addr('hE11));
      $display("link_drop_stall: %0d drops on 8 ports under the stall", total);
    endtask

    // CHAIN_JOBS
    // Every port drops a 1,514-byte frame with a bad FCS in the same cycles, so six-cell drop
    // jobs arrive faster than the chain walk. Then 16 TT frames of six cells wait in slots
    // of port 7 (port 6 for those from port 7) that have no instant, and they age together at
    // a cluster-cycle boundary while every port again drops a long frame, so release and drop
    // jobs meet.
    task automatic chain_jobs();
      longint cluster = 40000;
      longint k;
      longint at;
      start(1);
      for (int p = 0; p < 8; p++) begin
        vl_set('hE20 + p, BE, p, 1 << ((p + 1) % 8));
        vl_set('hE30 + p, TT, p, p == 7 ? 'h40 : 'h80, 0, 60 + 2 * p);
        vl_set('hE38 + p, TT, p, p == 7 ? 'h40 : 'h80, 0, 61 + 2 * p);
      end
      for (int s = 60; s < 76; s++) slot_set(1, s, 1000, 15000);
      swap();
      link_up();

      // drops together
      at = core.cycle + 200;
      for (int p = 0; p < 8; p++) begin
        fl_frame f = frame(p, 'hE20 + p, 1514, at);
        f.bad_fcs = 1;
        send(f);
      end
      wait_quiet_ingress();
      expect_count("MAC_ERROR drops predicted", sb.reason_seen[1], 8);

      // aging burst with drops
      k = next_cluster(cluster);
      for (int p = 0; p < 8; p++) begin
        send(timed(frame(p, 'hE30 + p, 1514), k * cluster + 1500));
        send(timed(frame(p, 'hE38 + p, 1514), k * cluster + 3000));
      end
      for (int p = 0; p < 8; p++) begin
        fl_frame f = timed(frame(p, 'hE20 + p, 1514), (k + 2) * cluster - 1250);
        f.bad_fcs = 1;
        send(f);
      end
      wait_until(cycle_at((k + 2) * cluster + 5000));
      finish_traffic();
      expect_count("TT_AGED copies predicted", sb.reason_seen[13], 16);
      expect_count("MAC_ERROR drops predicted", sb.reason_seen[1], 16);
      expect_count("TT copies", sb.tt_seen, 0);
    endtask

    // ENGINE PCF SINK
    // Takes the frames of one egress port in place of its MAC, which is left stalled and is
    // told after every tick that no beat waits for it. It runs just after the falling edge,
    // once tick() has driven tready, so its own tready is the one the core samples.
    fl_frame sunk[$];
    longint  sunk_start[$];
    bit      sink_stop;

    task automatic pcf_sink(int port);
      bit ready;
      bit in_frame;
      longint first;
      byte unsigned bytes[$];
      sunk.delete();
      sunk_start.delete();
      sink_stop = 0;
      mac[port].tx_mode = TX_STALL;
      while (!sink_stop || in_frame) begin
        @(negedge core.clk);
        #1;
        if (ready && core.s_tx_tvalid[port]) begin
          if (!in_frame) begin
            in_frame = 1;
            first = core.cycle;
            bytes.delete();
          end
          for (int j = 0; j < 8; j++)
            if (core.s_tx_tkeep[port][j]) bytes.push_back(core.s_tx_tdata[port][8*j+:8]);
          if (core.s_tx_tlast[port]) begin
            fl_frame f = new(port, 0, 0, bytes.size());
            foreach (bytes[i]) f.data[i] = bytes[i];
            sunk.push_back(f);
            sunk_start.push_back(first);
            in_frame = 0;
          end
        end
        mac[port].tx_waiting = 0;
        mac[port].tx_rise_seen = 0;
        ready = !sink_stop || in_frame;
        core.tx_tready[port] = ready;
      end
    endtask

    function longint field(fl_frame f, int at, int bytes);
      longint unsigned value = 0;
      for (int i = 0; i < bytes; i++) value = (value << 8) | f.data[at+i];
      return value;
    endfunction

    // PCF_QUEUE_FULL
    // A lone SM in COLD_START sends a CS every CS_PERIOD to port 5, whose tready is held
    // low, so the PCF queue fills and later CS frames are dropped. Once tready rises the
    // oldest frames must leave first, each with a TC that carries its wait. The dispatch
    // points read back from the TCs must lie on the grid of the CS frames sent after the
    // stall, with no gap and no repeat in the queued ones and the dropped ones missing.
    task automatic pcf_queue_full();
      localparam int PORT = 5;
      localparam int CS_PERIOD = 3000;
      longint release_cycle;
      longint first_dispatch;
      longint period;
      longint grid[$];
      longint waits[$];
      int batch;
      int next;
      start(0);
      time_check = 0;
      reg_write(fl_pkg::REG_NODE, 32'h00115A03);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_PCF_VL, 32'h00000E40);
      reg_write(fl_pkg::REG_SRC_MAC_LO, 32'h00C0FFEE);
      reg_write(fl_pkg::REG_SRC_MAC_HI, 32'h00000002);
      reg_write(fl_pkg::REG_CS_PERIOD, CS_PERIOD);
      reg_write(fl_pkg::REG_LISTEN_TIMEOUT, 5000);
      reg_write(fl_pkg::REG_PCF_PORTS, 1 << PORT);
      mac[PORT].tx_mode = TX_STALL;
      link_up();
      reg_write(fl_pkg::REG_CTRL, 32'h110);

      // ten CS periods against the stalled port
      wait_cycles(int'((5000 + 10 * CS_PERIOD) / PERIOD_NS));
      engine_state("SM sending CS", 2);
      release_cycle = core.cycle;
      fork
        pcf_sink(PORT);
      join_none
      wait_cycles(int'(4 * CS_PERIOD / PERIOD_NS));
      reg_write(fl_pkg::REG_CTRL, 32'h010);
      wait_cycles(500);
      sink_stop = 1;
      wait_cycles(200);

      // frames as the engine builds them
      foreach (sunk[i]) begin
        fl_frame f = sunk[i];
        longint tc;
        if (f.data.size() != 60) begin
          error($sformatf("engine PCF %0d is %0d bytes long", i, f.data.size()));
          continue;
        end
        if (int'(field(f, 0, 4)) != marker || field(f, 4, 2) != 'hE40)
          error($sformatf("engine PCF %0d: DA 0x%012h", i, field(f, 0, 6)));
        if (field(f, 6, 6) != 'h0002_00C0_FFEE || field(f, 12, 2) != 'h88F7)
          error($sformatf("engine PCF %0d: SA 0x%012h, EtherType 0x%04h", i, field(f, 6, 6),
                          field(f, 12, 2)));
        if (field(f, 18, 4) != 1 << 3 || f.data[22] != 'h11 || f.data[23] != 'h5A ||
            f.data[24] != 'h40)
          error($sformatf("engine PCF %0d: membership 0x%08h, priority 0x%02h, domain 0x%02h, type 0x%02h",
                          i, field(f, 18, 4), f.data[22], f.data[23], f.data[24]));
        tc = field(f, 32, 8) >>> 16;
        grid.push_back(fsm_free_ns(sunk_start[i]) - tc);
        waits.push_back(tc);
      end

      // dispatch points on the grid of the CS frames sent after the stall, the queued ones
      // known by a wait of over half a period
      batch = 0;
      while (batch < grid.size() && waits[batch] > CS_PERIOD / 2) batch++;
      if (grid.size() < batch + 3) begin
        error($sformatf("%0d CS frames after the queue drained, expected at least 3",
                        grid.size() - batch));
        return;
      end
      period = grid[grid.size()-1] - grid[grid.size()-2];
      first_dispatch = grid[0];
      for (int i = 0; i < grid.size(); i++) begin
        longint step = grid[i] - first_dispatch;
        longint n = (step + period / 2) / period;
        if (step - n * period > 3 || step - n * period < -3)
          error($sformatf("engine PCF %0d dispatched %0d ns after the first, off the %0d ns grid",
                          i, step, period));
        grid[i] = n;
      end
      for (int i = 1; i < grid.size(); i++)
        if (i != batch && grid[i] != grid[i-1] + 1)
          error($sformatf("CS %0d is period %0d, after period %0d", i, grid[i], grid[i-1]));
      if (batch < fl_pkg::PCF_QUEUE_DEPTH || batch > fl_pkg::PCF_QUEUE_DEPTH + 1)
        error($sformatf("%0d CS frames left when tready rose, expected the %0d queued and at most one started",
                        batch, fl_pkg::PCF_QUEUE_DEPTH));
      next = (fsm_free_ns(release_cycle) - first_dispatch + period - 1) / period;
      if (grid[batch] < next || grid[batch] > next + 1)
        error($sformatf("first CS after the stall is period %0d, expected %0d or %0d", grid[batch],
                        next, next + 1));
      $display("pcf_queue_full: %0d CS frames %0d ns apart, %0d queued through the stall, %0d dropped",
               grid.size(), period, batch, grid[batch] - batch);
      mac[PORT].tx_mode = TX_LINE;
      finish_traffic();
    endtask

    // COMPRESSED_QUEUE_FULL
    // A CM in COLD_START compresses four single-bit INs, one per cycle number, that arrive
    // together, so their compressed INs are released in four consecutive cycles about 2,138
    // cycles later. CS frames from all eight SMs are relayed in eight consecutive cycles
    // about 36 cycles after they are sent, and the relays go first at the dispatcher. The
    // offsets put the relays over the compressed releases, a few cycles apart to allow for
    // the line clock. The engine sends to no port, so every descriptor is taken where the
    // dispatcher hands it to egress, and each round must give the eight relayed CS frames and
    // the four compressed INs exactly once.
    task automatic compressed_queue_full();
      int offsets[4] = '{2098, 2100, 2096, 2102};
      int value;
      cm_setup(2);
      for (int p = 5; p < 8; p++) vl_set('hB20 + p, RC, p, 'h00, 0, 0, 'h50 + p, 0, 1, p);

      send(pcf(4, 'hB24, 'h40, 0, 1 << 4, 0));
      wait_quiet_ingress();
      wait_cycles(2000);
      engine_state("CM after a CS", 2);
      full_seen = '0;

      foreach (offsets[r]) begin
        longint at = core.cycle + 50;
        desc_type.delete();
        desc_cycle.delete();
        desc_memb.delete();
        desc_watch = 1;
        for (int i = 0; i < 4; i++) send(frame_at(sm_in(i, i, i * 20000), at));
        for (int p = 0; p < 8; p++)
          send(frame_at(pcf(p, 'hB20 + p, 'h40, 0, 1 << p, 0), at + offsets[r]));
        $display("compressed_queue_full: round %0d, INs at cycle %0d, CS %0d cycles later", r, at,
                 offsets[r]);
        wait_quiet_ingress();
        wait_cycles(6000);
        desc_watch = 0;

        for (int p = 0; p < 8; p++) begin
          int n = 0;
          foreach (desc_type[i]) if (desc_type[i] == 4 && desc_memb[i] == 1 << p) n++;
          expect_count($sformatf("round %0d: relayed CS of SM %0d", r, p), n, 1);
        end
        for (int c = 0; c < 4; c++) begin
          int n = 0;
          foreach (desc_type[i])
            if (desc_type[i] == 2 && desc_cycle[i] == c && desc_memb[i] == 1 << c) n++;
          expect_count($sformatf("round %0d: compressed IN of cycle %0d", r, c), n, 1);
        end
        expect_count($sformatf("round %0d: engine PCFs", r), desc_type.size(), 12);
        engine_state($sformatf("CM after round %0d", r), 2);
      end
      expect_full("compressed PCF queue", FULL_CMP);
      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (value[0]) error("DROP set by the rounds");
      reg_write(fl_pkg::REG_CTRL, 32'h012);
      finish_traffic();
    endtask

  endclass
endpackage
