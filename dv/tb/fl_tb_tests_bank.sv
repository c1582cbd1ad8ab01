package fl_tb_tests_bank_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_carry_pkg::*;
  import fl_tb_tests_sync_pkg::*;

  // A frame offered around a bank swap, and what the test expects of it
  class fl_swap_frame;
    fl_frame f;
    int      out_port;
    int      k;  // cycles from the swap to the last-beat handshake
    int      bank;  // bank active at the last beat
    bit      pass;
    string   what;
  endclass

  class fl_tests_bank extends fl_tests_sync;
    int     swap_lag = -1;  // cycles from the model's boundary to ACTIVE_BANK changing
    longint swap_lag_lo;
    longint swap_lag_hi;
    int     read_lag = -1;  // cycles from the edge a register read samples to its end
    longint sync_seen[64];  // o_sync_time by cycle
    bit     sync_watch;
    int     missed[2][$];  // k of the cases that went wrong, by old bank

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "tt_window_swap": tt_window_swap();
        "policer_swap": policer_swap();
        "egress_burst_ready": egress_burst_ready();
        default: super.run(test);
      endcase
    endtask

    // HELPERS
    // Offers the beats of f so that the first is taken at cycle first and the last at cycle
    // last, evenly in between. The port must have nothing else in flight.
    function void burst(fl_frame f, longint first, longint last);
      fl_mac m = mac[f.port];
      int beats = (f.data.size() + 7) / 8;
      f.seen_len = f.data.size();
      f.seen_user = 0;
      f.first_cycle = -1;
      f.last_cycle = -1;
      for (int b = 0; b < beats; b++) begin
        logic [63:0] d = '0;
        logic [7:0] k = '0;
        longint at = first;
        if (beats > 1) at = first + (b * (last - first) + (beats - 1) / 2) / (beats - 1);
        for (int j = 0; j < 8; j++)
          if (8 * b + j < f.seen_len) begin
            d[8*j+:8] = f.data[8*b+j];
            k[j] = 1'b1;
          end
        // a beat offered after the falling edge of cycle at - 1 is taken at the edge of cycle at
        m.xq_data.push_back(d);
        m.xq_keep.push_back(k);
        m.xq_flag.push_back({b == 0, b == beats - 1, 1'b0});
        m.xq_visible.push_back(at - 1);
        m.xq_frame.push_back(f);
      end
    endfunction

    // Beats for a frame whose first beat is taken span cycles before its last: no slower than
    // the line and no faster than the core, within the MAC's 32 beats of catch-up
    function int burst_beats(int span);
      int lo = (span * 100 + 271) / 272 + 1;
      int hi = span * 100 / 272 + 32;
      if (lo < 8) lo = 8;
      if (hi > 60) hi = 60;
      if (hi > span + 1) hi = span + 1;
      return $urandom_range(hi, lo);
    endfunction

    // Requests a swap 2,000 to 3,000 ns into cycle 0 of a cluster cycle, this one if that is
    // still ahead, and returns the cycle of the boundary at which the model takes it
    task automatic request_swap(longint cluster, output longint at);
      longint now = fsm_sync_ns(core.cycle);
      longint base = now / cluster * cluster;
      if (now - base > 1800) base += cluster;
      wait_until(cycle_at(base + 2000 + $urandom_range(1000)));
      reg_write(fl_pkg::REG_SWAP, 1);
      at = cycle_at(fsm_swap_due());
    endtask

    task automatic record_sync();
      while (sync_watch) begin
        sync_seen[core.cycle % 64] = longint'(core.s_sync_time);
        wait_cycles(1);
      end
    endtask

    // A TIME_LO read returns o_sync_time as one rising edge saw it, which is the edge at
    // which a register read samples the core
    task automatic find_read_lag();
      sync_watch = 1;
      fork
        record_sync();
      join_none
      wait_cycles(8);
      for (int i = 0; i < 4; i++) begin
        int lo;
        int lag = -1;
        read_raw(fl_pkg::REG_TIME_LO, lo);
        for (int d = 7; d >= 0; d--) if (sync_seen[(core.cycle - d) % 64][31:0] == lo) lag = d;
        if (lag < 0 || (read_lag >= 0 && lag != read_lag))
          error($sformatf("TIME_LO 0x%08h matches o_sync_time %0d cycles before the end of the read",
                          lo, lag));
        read_lag = lag;
        wait_cycles(i + 1);
      end
      sync_watch = 0;
    endtask

    // STATUS reads that sample the core on every other edge from at - 24 + parity to
    // at + 24 + parity, and the last edge with the old bank and the first with the new
    task automatic watch_bank(longint at, int parity, int old_bank, output longint last_old,
                              output longint first_new);
      int value;
      last_old = -1;
      first_new = -1;
      wait_until(at - 26 + parity + read_lag);
      repeat (25) begin
        read_raw(fl_pkg::REG_STATUS, value);
        if (value[7] == old_bank[0]) begin
          if (first_new >= 0)
            error($sformatf("ACTIVE_BANK back to %0d at cycle %0d after the swap", old_bank,
                            core.cycle - read_lag));
          last_old = core.cycle - read_lag;
        end else if (first_new < 0) first_new = core.cycle - read_lag;
      end
      fsm_advance(core.cycle);
      if (first_new < 0)
        error($sformatf("ACTIVE_BANK still %0d 24 cycles after the swap", old_bank));
    endtask

    // A swap without traffic, narrowing down the cycle at which ACTIVE_BANK changes
    task automatic swap_probe(longint cluster, int parity);
      longint at;
      longint last_old;
      longint first_new;
      int status;
      read_raw(fl_pkg::REG_STATUS, status);
      request_swap(cluster, at);
      watch_bank(at, parity, status[7], last_old, first_new);
      if (last_old >= 0 && last_old - at + 1 > swap_lag_lo) swap_lag_lo = last_old - at + 1;
      if (first_new >= 0 && first_new - at < swap_lag_hi) swap_lag_hi = first_new - at;
    endtask

    // The model takes a swap at the cluster-cycle boundary on cycles x PERIOD, which runs a
    // few cycles ahead of the core's own clock. Its clock is moved back so that it swaps at
    // the first edge at which STATUS shows the new bank, found by three swaps read on both
    // edge parities. The o_sync_time check then learns its offset again.
    task automatic align_swap(longint cluster);
      longint at;
      longint step;
      find_read_lag();
      if (read_lag < 0) return;
      swap_lag_lo = -100;
      swap_lag_hi = 100;
      for (int i = 0; i < 3; i++) swap_probe(cluster, i % 2);
      if (swap_lag_lo != swap_lag_hi || swap_lag_lo < 0 || swap_lag_lo > 16) begin
        error($sformatf("ACTIVE_BANK changes %0d to %0d cycles after the model's boundary",
                        swap_lag_lo, swap_lag_hi));
        return;
      end
      swap_lag = int'(swap_lag_lo);
      at = cycle_at((fsm_sync_ns(core.cycle) / cluster + 1) * cluster);
      step = fsm_sync_ns(at) - fsm_sync_ns(at + swap_lag);
      fsm_engine_step(core.cycle, step);
      time_offset_known = 0;
      $display("reads sample %0d before their end, ACTIVE_BANK changes %0d after the boundary, model moved %0d ns",
               read_lag, swap_lag, step);
    endtask

    // Bank at the edge of the last beat, from the swap edge that STATUS shows
    function int bank_at(longint at, int old_bank, longint last_cycle);
      return last_cycle >= at ? 1 - old_bank : old_bank;
    endfunction

    function string swap_name(int old_bank);
      return $sformatf("swap %0d to %0d", old_bank, 1 - old_bank);
    endfunction

    function string when(int k);
      string side = k < 0 ? "before" : "after";
      string unit = k == 1 || k == -1 ? "cycle" : "cycles";
      return $sformatf("%0d %s %s the swap", k < 0 ? -k : k, unit, side);
    endfunction

    function string fate(bit pass, int reason);
      string name = pass ? "forwarded" : {fsm_reason_name(reason), " drop"};
      return name;
    endfunction

    // STATUS must show the old bank before the edge at and the new one from it
    function void check_bank(int old_bank, longint at, longint last_old, longint first_new);
      if (last_old < at && first_new >= at && first_new - last_old == 2) return;
      error($sformatf("%s: STATUS shows the old bank at cycle %0d and the new at %0d, swap expected at %0d",
                      swap_name(old_bank), last_old, first_new, at));
    endfunction

    // Frames received on each egress port since a swap, against the frames expected to
    // leave. The last frame to a port is the one the case turns on.
    function void check_out(fl_swap_frame fs[$], int received[NUM_PORTS], int old_bank);
      int want[NUM_PORTS];
      int last[NUM_PORTS];
      foreach (fs[i]) begin
        want[fs[i].out_port] += fs[i].pass;
        last[fs[i].out_port] = i;
      end
      for (int q = 0; q < NUM_PORTS; q++) begin
        int seen = mac[q].frames_received - received[q];
        if (seen == want[q]) continue;
        error($sformatf("%s, seen: port %0d sent %0d frames, expected %0d", fs[last[q]].what, q,
                        seen, want[q]));
        missed[old_bank].push_back(fs[last[q]].k);
      end
    endfunction

    function void missed_report();
      foreach (missed[old_bank]) begin
        string list = "";
        missed[old_bank].sort();
        foreach (missed[old_bank][i]) list = {list, $sformatf(" %0d", missed[old_bank][i])};
        if (list != "") $display("%s: cases wrong at k =%s", swap_name(old_bank), list);
      end
    endfunction

    // TT_WINDOW_SWAP
    // Slot 77 has window 3,500..5,999 ns in bank 0 and 500..1,500 ns in bank 1, and both banks
    // serve it at cycle 0, 2,500 ns on every port. Each port p sends a TT frame to port p + 1
    // whose first beat arrives 100 to 420 ns before a swap, inside the bank 0 window only, and
    // whose last beat is taken k cycles before or after it. The bank at the last beat decides.
    task automatic tt_window_swap();
      localparam int SLOT = 77;
      localparam int ROUNDS = 6;
      localparam longint CLUSTER = 12000;
      int open[2] = '{3500, 500};
      int close[2] = '{5999, 1500};
      fl_swap_frame done[$];
      int received[NUM_PORTS];
      int ks[2][$];
      int window_drops[NUM_PORTS];
      int value;
      start(1, 6000, 2);
      reg_write(fl_pkg::REG_DMAX, 1000);
      for (int p = 0; p < NUM_PORTS; p++) vl_set('hB40 + p, TT, p, 1 << ((p + 1) % 8), 0, SLOT);
      slot_set(1, SLOT, open[1], close[1]);
      for (int q = 0; q < NUM_PORTS; q++) begin
        sched_set(q, 1, 0, 0, 2500, SLOT);
        port_write(q, 8, 1 << 16);
      end
      swap();
      slot_set(0, SLOT, open[0], close[0]);
      for (int q = 0; q < NUM_PORTS; q++) begin
        sched_set(q, 0, 0, 0, 2500, SLOT);
        port_write(q, 8, 32'h0001_0001);
      end
      align_swap(CLUSTER);
      if (swap_lag < 0) return;
      link_up();

      // k from -20 to 20 in each direction, dealt eight to a swap
      foreach (ks[dir]) begin
        for (int k = -20; k <= 20; k++) ks[dir].push_back(k);
        while (ks[dir].size() < ROUNDS * NUM_PORTS) ks[dir].push_back($urandom_range(24) - 16);
        ks[dir].shuffle();
      end

      for (int swaps = 0; swaps <= 2 * ROUNDS; swaps++) begin
        fl_swap_frame fs[$];
        int old_bank = swaps % 2;
        longint at;
        longint last_old;
        longint first_new;
        if (swaps < 2 * ROUNDS) begin
          request_swap(CLUSTER, at);
          for (int p = 0; p < NUM_PORTS; p++) begin
            fl_swap_frame s = new();
            int k = ks[old_bank].pop_front();
            int lead = $urandom_range(160 - k, 43);
            s.f = frame(p, 'hB40 + p, 8 * burst_beats(lead + k));
            s.out_port = (p + 1) % 8;
            s.k = k;
            burst(s.f, at - lead, at + k);
            fs.push_back(s);
          end
        end

        // frames of the last swap, after their instant at 2,500 ns
        if (swaps > 0) begin
          wait_until(cycle_at(fsm_sync_ns(core.cycle) / CLUSTER * CLUSTER + 4500));
          check_out(done, received, 1 - swaps % 2);
        end
        if (swaps == 2 * ROUNDS) break;
        foreach (received[q]) received[q] = mac[q].frames_received;

        watch_bank(at, swaps / 2 % 2, old_bank, last_old, first_new);
        check_bank(old_bank, at, last_old, first_new);
        wait_until(at + 40);
        foreach (fs[i]) begin
          fl_swap_frame s = fs[i];
          longint arrival = fsm_sync_ns(s.f.first_cycle) % 6000;
          int model = fsm_frame_reason(s.f.id);
          if (s.f.last_cycle != at + s.k) begin
            error($sformatf("port %0d last beat at cycle %0d, planned %0d", s.f.port,
                            s.f.last_cycle, at + s.k));
            continue;
          end
          s.bank = bank_at(at, old_bank, s.f.last_cycle);
          s.pass = arrival >= open[s.bank] && arrival <= close[s.bank];
          s.what = $sformatf("%s, TT frame of %0d bytes from port %0d arriving at %0d ns, last beat %s under bank %0d: expected %s",
                             swap_name(old_bank), s.f.data.size(), s.f.port, arrival, when(s.k),
                             s.bank, fate(s.pass, 7));
          if (arrival < open[0] || arrival > close[0] || (arrival >= open[1] && arrival <= close[1]))
            error($sformatf("%s, which does not make the case", s.what));
          if (model != (s.pass ? 0 : 7))
            error($sformatf("%s, model says %s", s.what, fsm_reason_name(model)));
          if (!s.pass) window_drops[s.f.port]++;
        end
        done = fs;
      end

      missed_report();
      drain(40000);
      final_checks();
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_raw(drop_addr(p, 7), value);
        if (value != window_drops[p])
          error($sformatf("port %0d TT_WINDOW count %0d, expected %0d", p, value, window_drops[p]));
      end
      tt_start_report();
    endtask

    // POLICER_SWAP
    // Every port sends frame A of an RC VL with its own policer, last beat k cycles before or
    // after a swap, and frame B of the same VL 605 ns after A's arrival. Bank 0 has INCR
    // 1,463 ns and LIMIT 1,000 ns, bank 1 INCR 17,491 ns and LIMIT 1,200 ns, so B conforms
    // exactly when A took bank 0's INCR. Alternate swaps use their own VLs and policers,
    // which leaves every policer 24 us to settle.
    task automatic policer_swap();
      localparam int ROUNDS = 4;
      localparam longint CLUSTER = 12000;
      localparam int GAP = 257;  // 605 ns
      int incr[2] = '{1463, 17491};
      int limit[2] = '{1000, 1200};
      longint tat[2][NUM_PORTS];
      fl_swap_frame done[$];
      int received[NUM_PORTS];
      int ks[2][$];
      int contract_drops[NUM_PORTS];
      int value;
      start(1, 6000, 2);
      reg_write(fl_pkg::REG_DMAX, 1000);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int set = 0; set < 2; set++)
          vl_set('hB80 + 16 * set + p, RC, p, 1 << ((p + 1) % 8), p % 4, 0, 'h180 + 16 * set + p);
      for (int b = 1; b >= 0; b--) begin
        for (int p = 0; p < NUM_PORTS; p++)
          for (int set = 0; set < 2; set++) pol_set(b, 'h180 + 16 * set + p, incr[b], limit[b]);
        if (b == 1) swap();
      end
      align_swap(CLUSTER);
      if (swap_lag < 0) return;
      link_up();

      foreach (ks[dir]) begin
        for (int k = -16; k <= 8; k++) ks[dir].push_back(k);
        while (ks[dir].size() < ROUNDS * NUM_PORTS) ks[dir].push_back($urandom_range(12) - 12);
        ks[dir].shuffle();
      end

      for (int swaps = 0; swaps <= 2 * ROUNDS; swaps++) begin
        fl_swap_frame fs[$];
        int old_bank = swaps % 2;
        longint at;
        longint last_old;
        longint first_new;
        if (swaps < 2 * ROUNDS) begin
          request_swap(CLUSTER, at);
          for (int p = 0; p < NUM_PORTS; p++) begin
            fl_swap_frame a = new();
            fl_swap_frame b = new();
            int vl = 'hB80 + 16 * old_bank + p;
            int k = ks[old_bank].pop_front();
            int lead = $urandom_range(160 - k, 43);
            int beats = $urandom_range(24, 8);
            a.f = frame(p, vl, 8 * burst_beats(lead + k));
            b.f = frame(p, vl, 8 * beats);
            a.k = k;
            b.k = k;
            a.out_port = (p + 1) % 8;
            b.out_port = a.out_port;
            burst(a.f, at - lead, at + k);
            burst(b.f, at - lead + GAP, at - lead + GAP + (beats - 1) * 272 / 100);
            fs.push_back(a);
            fs.push_back(b);
          end
        end

        if (swaps > 0) begin
          wait_until(cycle_at(fsm_sync_ns(core.cycle) / CLUSTER * CLUSTER + 4500));
          check_out(done, received, 1 - swaps % 2);
        end
        if (swaps == 2 * ROUNDS) break;
        foreach (received[q]) received[q] = mac[q].frames_received;

        watch_bank(at, swaps / 2 % 2, old_bank, last_old, first_new);
        check_bank(old_bank, at, last_old, first_new);
        wait_until(at + 400);

        // generic cell-rate algorithm on the arrivals, with the bank of each last beat
        foreach (fs[i]) begin
          fl_swap_frame s = fs[i];
          fl_swap_frame a = fs[i - i % 2];
          longint t = fsm_free_ns(s.f.first_cycle);
          int p = s.f.port;
          int model = fsm_frame_reason(s.f.id);
          if (s.f.last_cycle < 0) begin
            error($sformatf("port %0d frame %s never taken", p, i % 2 ? "B" : "A"));
            continue;
          end
          s.bank = bank_at(at, old_bank, s.f.last_cycle);
          s.pass = tat[old_bank][p] <= t + limit[s.bank];
          if (!s.pass) contract_drops[p]++;
          else if (tat[old_bank][p] > t) tat[old_bank][p] += incr[s.bank];
          else tat[old_bank][p] = t + incr[s.bank];
          if (i % 2 == 0)
            s.what = $sformatf("%s, RC frame A from port %0d, last beat %s under bank %0d: expected %s",
                               swap_name(old_bank), p, when(s.k), s.bank, fate(s.pass, 9));
          else
            s.what = $sformatf("%s, RC frame B from port %0d under bank %0d, %0d ns after A, whose last beat came %s under bank %0d: expected %s",
                               swap_name(old_bank), p, s.bank, t - fsm_free_ns(a.f.first_cycle),
                               when(s.k), a.bank, fate(s.pass, 9));
          if (model != (s.pass ? 0 : 9))
            error($sformatf("%s, model says %s", s.what, fsm_reason_name(model)));
          if (i % 2 == 1 && s.pass != (a.bank == 0))
            error($sformatf("%s, which does not make the case", s.what));
        end
        done = fs;
      end

      missed_report();
      drain(40000);
      final_checks();
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_raw(drop_addr(p, 9), value);
        if (value != contract_drops[p])
          error($sformatf("port %0d RC_CONTRACT count %0d, expected %0d", p, value,
                          contract_drops[p]));
      end
    endtask

    // EGRESS_BURST_READY
    // Every egress port is held while 56 frames, each to all eight ports, collect in the
    // buffer. Then all eight take a beat in every cycle from the same edge on.
    task automatic egress_burst_ready();
      localparam int ROUNDS = 6;
      localparam int FRAMES = 7;  // per ingress port and round
      start(1);
      for (int p = 0; p < NUM_PORTS; p++) vl_set('hBC0 + p, BE, p, 'hFF);
      link_up();
      for (int round = 0; round < ROUNDS; round++) begin
        int cells = 0;
        int one_cell = 0;  // frames a port may read whole while the MAC holds them
        int value;
        tx_mode(TX_STALL);
        for (int i = 0; i < FRAMES; i++)
          for (int p = 0; p < NUM_PORTS; p++) begin
            int len = $urandom_range(7) == 0 ? $urandom_range(1513, 60) : 1514;
            send(frame(p, 'hBC0 + p, len));
            cells += (len + 255) / 256;
            if (len <= 256) one_cell++;
          end
        wait_quiet_ingress();
        read_raw(fl_pkg::REG_FREE_CELLS, value);
        if (fsm_free_cells() != 512 - cells)
          error($sformatf("round %0d: model holds %0d free cells with %0d cells held", round,
                          fsm_free_cells(), cells));
        // A copy counts as sent once its last row is read, and a port reads at most the
        // first cell of a frame before the MAC takes a beat of it. So one-cell frames may
        // already be free.
        if (value < 512 - cells || value > 512 - cells + one_cell)
          error($sformatf("round %0d: FREE_CELLS %0d with %0d cells held, %0d of them in one-cell frames",
                          round, value, cells, one_cell));
        else if (value != 512 - cells)
          $display("round %0d: FREE_CELLS %0d, %0d one-cell frames read ahead of the MAC", round,
                   value, value - (512 - cells));
        wait_cycles($urandom_range(40));
        tx_mode(TX_CORE);
        wait_drained(200000);
      end
      finish_traffic();
      expect_count("copies", sb.copies_seen, ROUNDS * FRAMES * NUM_PORTS * NUM_PORTS);
    endtask
  endclass

endpackage
