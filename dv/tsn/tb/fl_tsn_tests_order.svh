    // ORDER ACROSS CHANGES OF THE PREEMPTION STATE
    localparam int ORDER_APART = 200;  // receive ends apart, commit order certain
    localparam int ORDER_DECIDED = 300;  // queued before the reader's choice
    localparam int ORDER_SETTLE = 600;  // one whole frame offered under the old state
    localparam int ORDER_STOP_DISABLE = 0;
    localparam int ORDER_STOP_VERIFY = 1;
    localparam int ORDER_STOP_LINK = 2;

    int     order_first;  // first model frame of the test
    int     order_window_port [$];
    longint order_window_from [$];
    longint order_window_until[$];
    longint order_fault_cycles[PORTS];

    task automatic order_begin();
      start();
      basic_setup();
      order_first = tb_frames();
      order_window_port.delete();
      order_window_from.delete();
      order_window_until.delete();
      foreach (order_fault_cycles[p]) order_fault_cycles[p] = 0;
      wr("TICK_DIV", 0, 0, 9);
    endtask

    // Preemption is not active on the port from this cycle until order_started. After a link
    // fault the window opens when the fault ends, since an offer made before it may go first.
    function automatic void order_stopped(int port, longint at);
      order_window_port.push_back(port);
      order_window_from.push_back(at);
      order_window_until.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    function automatic void order_started(int port, longint at);
      foreach (order_window_port[w])
        if (order_window_port[w] == port && order_window_until[w] > at) order_window_until[w] = at;
    endfunction

    function automatic bit order_queued_before(int port, int early, int late);
      if (tb_copy(early, port, CR_INGRESS) == tb_copy(late, port, CR_INGRESS))
        return tb_copy(early, port, CR_ORDER) < tb_copy(late, port, CR_ORDER);
      return tb_copy(late, port, CR_RX_END) - tb_copy(early, port, CR_RX_END) > ORDER_APART;
    endfunction

    function automatic string order_name(int id, int port);
      return $sformatf("frame %0d (class %0d, from port %0d, received at %0d)", id,
                       tb_copy(id, port, CR_TC), tb_copy(id, port, CR_INGRESS),
                       tb_copy(id, port, CR_RX_END));
    endfunction

    // Order within each class, strict priority while preemption is stopped, and an end bound
    function automatic void order_check(int port);
      int     sent   [$];
      int     owed   [$];
      int     by_rank[int];
      longint airtime   [$];
      longint arrival[$];
      longint bound;
      longint suffix;
      int     faults = 0;

      // COPIES OF THE PORT
      for (int id = order_first; id < tb_frames(); id++) begin
        if (tb_copy(id, port, CR_OWED) == 0) continue;
        owed.push_back(id);
        if (tb_copy(id, port, CR_SENT) != 0) begin
          sent.push_back(id);
          by_rank[int'(tb_copy(id, port, CR_TX_RANK))] = id;
        end
      end

      if ($test$plusargs("order_trace"))
        for (int rank = 0; rank < sent.size(); rank++)
        if (by_rank.exists(rank))
          $display("trace: port %0d rank %0d %s, sent %0d to %0d%s", port, rank,
                   order_name(by_rank[rank], port), tb_copy(by_rank[rank], port, CR_TX_FIRST),
                   tb_copy(by_rank[rank], port, CR_TX_LAST),
                   tb_copy(by_rank[rank], port, CR_TX_PRE) != 0 ? $sformatf(
                       " in %0d mPackets", tb_copy(by_rank[rank], port, CR_MPACKETS)) : "");

      // ORDER WITHIN A CLASS
      foreach (sent[i])
      foreach (sent[j]) begin
        int early = sent[i];
        int late = sent[j];
        if (early == late || tb_copy(early, port, CR_TC) != tb_copy(late, port, CR_TC)) continue;
        if (!order_queued_before(port, early, late)) continue;
        if (tb_copy(early, port, CR_TX_RANK) > tb_copy(late, port, CR_TX_RANK) && faults++ < 8)
          error($sformatf(
                "port %0d: %s left after the later %s", port, order_name(early, port),
                order_name(late, port)));
      end

      // PRIORITY WHILE STOPPED
      foreach (order_window_port[w]) begin
        longint settled;
        if (order_window_port[w] != port) continue;

        // a preemptable frame begun before the stop finishes as one
        settled = order_window_from[w];
        foreach (sent[i])
        if (tb_copy(sent[i], port, CR_TX_PRE) != 0 &&
            tb_copy(sent[i], port, CR_TX_FIRST) < order_window_until[w] &&
            tb_copy(sent[i], port, CR_TX_LAST) > settled)
          settled = tb_copy(sent[i], port, CR_TX_LAST);
        settled += ORDER_SETTLE;

        foreach (sent[j]) begin
          int     late = sent[j];
          int     rank = int'(tb_copy(late, port, CR_TX_RANK));
          longint began = tb_copy(late, port, CR_TX_FIRST);
          longint chosen;
          if (began < settled || began >= order_window_until[w] || !by_rank.exists(rank - 1))
            continue;
          chosen = tb_copy(by_rank[rank-1], port, CR_TX_FIRST);
          foreach (owed[i]) begin
            int early = owed[i];
            if (early == late || tb_copy(early, port, CR_TC) < tb_copy(late, port, CR_TC)) continue;
            if (tb_copy(early, port, CR_TC) == tb_copy(late, port, CR_TC) &&
                !order_queued_before(port, early, late))
              continue;
            if (tb_copy(early, port, CR_RX_END) + ORDER_DECIDED >= chosen) continue;
            if (tb_copy(early, port, CR_SENT) != 0 && tb_copy(early, port, CR_TX_FIRST) < began)
              continue;
            if (tb_copy(early, port, CR_CUT) != 0) continue;
            if (faults++ < 8)
              error($sformatf(
                    "port %0d: %s waited behind %s with preemption stopped", port,
                    order_name(early, port), order_name(late, port)));
          end
        end
      end

      // END BOUND, a busy period of every copy owed to the port
      foreach (owed[i]) begin
        int  id = owed[i];
        int  bytes = int'(tb_copy(id, port, CR_LEN));
        int  mpackets = tb_copy(id, port, CR_SENT) != 0 ? int'(tb_copy(id, port, CR_MPACKETS)) : 1;
        real cycles = real'((bytes < 64 ? 64 : bytes) + 8 + 15 + 24 * (mpackets - 1)) * BYTE_CYCLES;
        arrival.push_back(tb_copy(id, port, CR_RX_END));
        airtime.push_back(longint'(cycles * 1.001) + 1);
      end
      for (int i = 0; i < arrival.size(); i++)
      for (int j = i + 1; j < arrival.size(); j++)
      if (arrival[j] < arrival[i]) begin
        longint a = arrival[i];
        longint b = airtime[i];
        arrival[i] = arrival[j];
        airtime[i] = airtime[j];
        arrival[j] = a;
        airtime[j] = b;
      end
      bound = 0;
      suffix = 0;
      for (int i = arrival.size() - 1; i >= 0; i--) begin
        suffix += airtime[i];
        if (arrival[i] + suffix > bound) bound = arrival[i] + suffix;
      end
      bound += LATENCY_LIMIT + order_fault_cycles[port] +
          longint'(real'(tb_seen(port, 2) * (64 + 8 + 15)) * BYTE_CYCLES) + 64;
      foreach (sent[i])
      if (tb_copy(sent[i], port, CR_TX_LAST) > bound && faults++ < 8)
        error($sformatf(
              "port %0d: %s ended at %0d, after the end bound %0d of the offered load", port,
              order_name(sent[i], port), tb_copy(sent[i], port, CR_TX_LAST), bound));

      $display("port %0d: %0d copies checked for order, %0d stop windows, end bound %0d cycles",
               port, sent.size(), order_window_port.size(), bound);
    endfunction

    // Frames in the order the port sent them, by name
    function automatic void order_show(int port, int handles[10], string names);
      string line = "";
      int    ids[int];
      foreach (handles[k]) if (tb_frame_model(handles[k]) >= 0) ids[tb_frame_model(handles[k])] = k;
      for (int rank = 0; rank < 100000; rank++) begin
        int found = 0;
        foreach (ids[id])
        if (tb_copy(id, port, CR_SENT) != 0 && tb_copy(id, port, CR_TX_RANK) == rank) begin
          line = {line, names.substr(ids[id], ids[id])};
          found = 1;
        end
        if (line.len() == ids.size() || (!found && rank > 4000)) break;
      end
      $display("port %0d sent %s", port, line);
    endfunction

    // Waits for the end of one more frame on a port
    task automatic order_next_frame(int port, int frames = 1);
      longint seen = tb_seen(port, 0) + frames;
      longint deadline = cycle() + 40000;
      while (tb_seen(port, 0) < seen && cycle() < deadline) wait_cycles(1);
    endtask

    // DIRECTED STOPS
    // Ten long frames A to J of classes 0 to 6 from port 5 to port 4 behind class 7 traffic
    // from port 6, then preemption stops while the preemptable reader holds C.
    task automatic t_order_stop(int way);
      int     classes   [10] = '{0, 1, 3, 4, 0, 0, 3, 6, 4, 4};
      int     frames    [10];
      int     express = 0;
      int     fragments = 0;
      bit     later = 0;
      longint c_ready;
      longint stop_at = 0;
      longint fault_end = 0;
      longint a_end;
      longint c_end;

      max_ticks = 300000;
      order_begin();
      tc_preempt(4, 8'h7F);
      wr("MM_VERIFY_TIME", 4, 0, 50);
      if (way == ORDER_STOP_LINK) begin
        port_set(4, 1, 1, 0, 1, 0, 3);
        tb_expect_mm(4, -1, 8'h7F, 0);
        wait_verify(4, VERIFY_SUCCEEDED, 20000);
        tb_respond_enable(4, 0);
        tb_tolerate(4, 1, 0);
      end else begin
        tb_respond_enable(4, 0);
        port_set(4, 1, 1, 1, 1, 0, 3);
        tb_expect_mm(4, -1, 8'h7F, 0);
      end

      // D to J follow once A has ended or been cut, so that C is the best frame of the
      // preemptable reader when A ends
      foreach (frames[k]) frames[k] = frame(5, $urandom_range(1200, 1528), station(4), 1, classes[k]);
      for (int k = 0; k < 3; k++) send(5, frames[k]);

      // Class 7 from port 6 with a gap after each frame, so that A moves one short
      // continuation at a time and ends with a class 7 frame waiting behind it
      tb_gap_extra(6, 100);
      while (express < 40 || (fault_end != 0 && cycle() < fault_end)) begin
        c_ready = tb_frame_model(frames[2]) < 0 ? 0 :
            tb_copy(tb_frame_model(frames[2]), 4, CR_RX_END) + ORDER_DECIDED;
        if (express < 40 && tb_queue_free(6) == 256) begin
          tb_send_express(6, frame(6, $urandom_range(150, 300), station(4), 1, 7));
          express++;
        end
        if (!later && (stop_at != 0 && (way == ORDER_STOP_LINK ||
                                        (tb_frame_delivered(frames[0]) & 8'h10) != 0))) begin
          for (int k = 3; k < 10; k++) send(5, frames[k]);
          later = 1;
        end

        if (stop_at == 0 && way != ORDER_STOP_LINK && tb_seen(4, 17) != 0) begin
          wait_cycles(3);
          stop_at = cycle();
          order_stopped(4, stop_at);
          if (way == ORDER_STOP_DISABLE) port_set(4, 1, 0, 1, 1, 0, 3);
          else port_set(4, 1, 1, 0, 1, 0, 3);
        end

        // the fault follows the end of an A continuation once C is in
        if (stop_at == 0 && way == ORDER_STOP_LINK) begin
          if (c_ready == 0 || cycle() < c_ready || tb_seen(4, 17) == 0)
            fragments = int'(tb_seen(4, 10));
          else if (tb_seen(4, 10) > fragments) begin
            wait_cycles(3);
            stop_at = cycle();
            tb_fault(4, 1);
            fault_end = stop_at + 1500;
            order_stopped(4, fault_end);
            order_fault_cycles[4] = 1500;
          end
        end
        if (fault_end != 0 && cycle() >= fault_end - 1) tb_fault(4, 0);

        if (cycle() > 60000) break;
        wait_cycles(1);
      end
      if (stop_at == 0) error("no moment to stop preemption was found on port 4");

      finish_traffic(200000);
      tb_tolerate(4, 0, 0);

      // the stop must find C committed while A is in progress
      c_end = tb_frame_model(frames[2]) < 0 ? 0 : tb_copy(tb_frame_model(frames[2]), 4, CR_RX_END);
      if (way == ORDER_STOP_LINK) a_end = stop_at;
      else if (tb_frame_model(frames[0]) < 0) a_end = 0;
      else a_end = tb_copy(tb_frame_model(frames[0]), 4, CR_TX_LAST);
      if (c_end == 0 || c_end + ORDER_DECIDED > a_end)
        error($sformatf("C received at %0d, not committed before A ended at %0d", c_end, a_end));
      if (tb_frame_model(frames[3]) >= 0 && tb_copy(tb_frame_model(frames[3]), 4, CR_RX_END) < a_end)
        error("D was received before A ended");
      if (way != ORDER_STOP_LINK && tb_frame_model(frames[0]) >= 0 &&
          tb_copy(tb_frame_model(frames[0]), 4, CR_MPACKETS) < 2)
        error("A was never preempted");
      $display("stop at cycle %0d, C received at %0d, A ended or cut at %0d", stop_at, c_end, a_end);
      order_show(4, frames, "ABCDEFGHIJ");
      order_check(4);
    endtask

    // STARTS AND CLASS MOVES
    // Preemption starts while frames of classes 0 to 6 go out express and more are queued
    task automatic t_order_start();
      longint at;
      int     express_low = 0;
      int     preemptable = 0;

      max_ticks = 300000;
      order_begin();
      tc_preempt(4, 8'h7F);
      port_set(4, 1, 0, 1, 1, 0, 3);
      tb_expect_mm(4, -1, 8'h7F, 0);
      order_stopped(4, cycle());
      for (int p = 5; p <= 6; p++) begin
        tb_gen_da(p, 0, station(4));
        tb_gen(p, 60, 64, 1528, 1, 1, 8'h7F, 0, 0);
      end
      tb_gen_da(7, 0, station(4));
      tb_gen(7, 30, 64, 300, 1, 1, 8'h80, 0, 0);
      tb_gap_extra(7, 1500);

      for (int round = 0; round < 4; round++) begin
        order_next_frame(4, $urandom_range(2, 5));
        wait_cycles($urandom_range(0, 300));
        at = cycle();
        port_set(4, 1, 1, 1, 1, 0, 3);
        order_started(4, at);
        order_next_frame(4, $urandom_range(3, 6));
        wait_cycles($urandom_range(0, 300));
        at = cycle();
        port_set(4, 1, 0, 1, 1, 0, 3);
        order_stopped(4, at);
      end

      finish_traffic(200000);
      for (int id = order_first; id < tb_frames(); id++) begin
        if (tb_copy(id, 4, CR_SENT) == 0) continue;
        if (tb_copy(id, 4, CR_TX_PRE) != 0) preemptable++;
        else if (tb_copy(id, 4, CR_TC) < 7) express_low++;
      end
      if (preemptable == 0 || express_low == 0)
        error($sformatf("classes 0 to 6: %0d frames sent express, %0d preemptable", express_low,
                        preemptable));
      order_check(4);
    endtask

    // TC_PREEMPT moves classes between the readers while every class flows
    task automatic t_order_tc_preempt();
      int masks[8] = '{8'h0F, 8'hF0, 8'h3C, 8'h55, 8'hAA, 8'h7F, 8'h01, 8'hFE};

      max_ticks = 300000;
      order_begin();
      preempt_on(4, 8'h7F, 0);
      tb_expect_mm(4, -1, 8'h7F, 0);
      for (int p = 5; p <= 6; p++) begin
        tb_gen_da(p, 0, station(4));
        tb_gen(p, 60, 64, 1528, 1, 1, 8'hFF, 0, 0);
      end

      foreach (masks[k]) begin
        order_next_frame(4, $urandom_range(1, 4));
        wait_cycles($urandom_range(0, 300));
        tc_preempt(4, masks[k]);
        tb_expect_mm(4, -1, masks[k], 0);
      end

      finish_traffic(200000);
      if (tb_seen(4, 10) == 0) error("port 4 never preempted");
      order_check(4);
    endtask

    // RANDOM STOPS AND STARTS
    task automatic t_order_random(int variant);
      int     egress;
      int     inputs   [$];
      int     mask;
      int     add_frag;
      bit     by_verify;
      bit     verify_off;
      bit     active;
      int     events;
      longint at;
      string  story = "";

      max_ticks = 400000;
      void'($urandom(seed * 31 + variant));
      order_begin();
      egress = $urandom_range(0, 7);
      for (int p = 0; p < PORTS; p++)
        if (p != egress && inputs.size() < 3 && $urandom_range(0, 2) == 0) inputs.push_back(p);
      if (inputs.size() < 2) inputs = '{(egress + 1) % PORTS, (egress + 5) % PORTS};
      mask = $urandom_range(1, 254);
      add_frag = $urandom_range(0, 3);
      by_verify = $urandom_range(0, 1);
      wr("MM_VERIFY_TIME", egress, 0, 50);
      tc_preempt(egress, mask);
      tb_expect_mm(egress, -1, mask, add_frag);

      // starting state
      if (by_verify) begin
        tb_respond_enable(egress, 1);
        port_set(egress, 1, 1, 0, 1, add_frag, 3);
        wait_verify(egress, VERIFY_SUCCEEDED, 20000);
        verify_off = 0;
        active = 1;
      end else begin
        active = $urandom_range(0, 1);
        verify_off = 1;
        port_set(egress, 1, active, 1, 1, add_frag, 3);
        if (!active) order_stopped(egress, cycle());
      end

      foreach (inputs[i]) begin
        int p = inputs[i];
        tb_gen_da(p, 0, station(egress));
        for (int k = 0; k < 16; k++) tb_gen_lens(p, k, random_len());
        tb_gen(p, 50, 64, 1528, 1, 1, $urandom_range(1, 255), $urandom_range(0, 50), 50);
        tb_gen_options(p, 0, 64, 0, 0);
        tb_gap_extra(p, $urandom_range(0, 600));
      end
      $display("egress %0d, inputs %p, TC_PREEMPT 0x%02h, addFragSize %0d, %s", egress, inputs,
               mask, add_frag, by_verify ? "verified" : "verification off");

      events = $urandom_range(3, 6);
      for (int e = 0; e < events; e++) begin
        // moment, from the airtime
        if ($urandom_range(0, 1)) begin
          longint deadline = cycle() + 3000;
          while (tb_seen(egress, 17) == 0 && cycle() < deadline) wait_cycles(1);
        end else begin
          order_next_frame(egress, $urandom_range(1, 4));
        end
        wait_cycles($urandom_range(0, 400));
        at = cycle();

        if ($urandom_range(0, 9) < 3) begin
          mask = $urandom_range(1, 254);
          tc_preempt(egress, mask);
          tb_expect_mm(egress, -1, mask, add_frag);
          story = {story, $sformatf(" tc 0x%02h @%0d,", mask, at)};
        end else if (active) begin
          case ($urandom_range(0, by_verify && !verify_off ? 2 : 1))
            0: begin
              port_set(egress, 1, 0, verify_off, 1, add_frag, 3);
              story = {story, $sformatf(" disable @%0d,", at)};
            end
            1: begin
              tb_respond_enable(egress, 0);
              if (!verify_off) port_set(egress, 1, 1, 1, 1, add_frag, 3);
              port_set(egress, 1, 1, 0, 1, add_frag, 3);
              verify_off = 0;
              story = {story, $sformatf(" verify restart @%0d,", at)};
            end
            default: begin
              int cycles = $urandom_range(300, 2000);
              tb_respond_enable(egress, 0);
              tb_tolerate(egress, 1, 0);
              tb_fault(egress, 1);
              wait_cycles(cycles);
              tb_fault(egress, 0);
              tb_tolerate(egress, 0, 500);
              order_fault_cycles[egress] += cycles;
              at = cycle();
              story = {story, $sformatf(" link fault @%0d for %0d,", at, cycles)};
            end
          endcase
          order_stopped(egress, at);
          active = 0;
        end else begin
          if ($urandom_range(0, 1)) begin
            port_set(egress, 1, 1, 1, 1, add_frag, 3);
            verify_off = 1;
            story = {story, $sformatf(" start @%0d,", at)};
          end else begin
            tb_respond_enable(egress, 1);
            if (!verify_off) port_set(egress, 1, 1, 1, 1, add_frag, 3);
            port_set(egress, 1, 1, 0, 1, add_frag, 3);
            verify_off = 0;
            story = {story, $sformatf(" verified start @%0d,", at)};
          end
          order_started(egress, at);
          active = 1;
        end
      end
      $display("events:%s", story);

      finish_traffic(300000);
      tb_tolerate(egress, 0, 0);
      order_check(egress);
    endtask
