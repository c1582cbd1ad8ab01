package fl_tb_tests_sync_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_cover_pkg::*;
  import fl_tb_tests_carry_pkg::*;

  // SYNCHRONIZER MODEL
  import "DPI-C" function void fsy_reset(input int node);
  import "DPI-C" function void fsy_write(input int node, input int addr, input int data,
                                         input real t);
  import "DPI-C" function void fsy_advance(input int node, input real t);
  import "DPI-C" function void fsy_rx(input int node, input int port, input real tr,
                                      input int vl_kind, input int sm_bit,
                                      input byte unsigned frame[2048], input int len);
  import "DPI-C" function int fsy_state(input int node);
  import "DPI-C" function real fsy_last_step_time(input int node);
  import "DPI-C" function real fsy_last_step(input int node);
  import "DPI-C" function void ftb_sync_listen();
  import "DPI-C" function int ftb_sync_lost();
  import "DPI-C" function int ftb_sync_next(output int kind, output real t, output real t_late,
                                            output int pcf_type, output int cycle,
                                            output int memb, output longint ctime,
                                            output real ref_t, output int port,
                                            output int reason, output int from_state,
                                            output int to_state, output real step,
                                            output int evaluated, output int sync_count,
                                            output int async_count);
  import "DPI-C" function longint ftb_sync_time_before(input int node, input real lag);
  import "DPI-C" function real ftb_sync_step_late(input int node);

  localparam longint UNIT = 65536;  // 2^-16 ns
  localparam longint PERIOD_UNITS = 64'h25A5A5A6;  // PERIOD reset value, 2^-28 ns

  localparam int EV_STATE = 1;
  localparam int EV_CORR = 2;
  localparam int EV_TX = 3;
  localparam int EV_DROP = 5;

  localparam int PCF_IN = 2;
  localparam int NO_PROCESS = 18;
  localparam int PQ_FULL = 17;

  // A PCF the model expects the engine to send
  class fl_sync_tx;
    int     pcf_type;
    int     cycle;
    int     memb;
    longint ctime;
    real    ref_t;  // dispatch point, ns
    real    late;   // send deadline, ns
  endclass

  // An engine PCF taken at the sink
  class fl_sent;
    int     pcf_type;
    int     cycle;
    int     memb;
    longint ctime;
    longint start;     // start stamp, 2^-16 ns
    longint dispatch;  // start less TC plus STATIC_DELAY, 2^-16 ns
  endclass

  // A PCF whose TC is written once its first beat is in, so that it becomes permanent at tp
  class fl_placed;
    fl_frame f;
    longint  tp;  // 2^-16 ns
    int      kind;
    int      sm_bit;
    longint  limit;
    longint  tc_lo;
    longint  tc_hi;
    longint  arrival;
  endclass

  // One IN of a compression round
  class fl_point;
    longint tp;
    longint tr;
    int     sm_bit;
    int     cycle;
    longint ctime;
    int     port;
  endclass

  class fl_tests_sync extends fl_tests_carry;
    fl_placed     placing[$];
    fl_sync_tx    model_tx[$];
    fl_sent       sent[$];
    int           sent_taken;
    int           model_drops[NUM_PORTS][32];
    bit           watch_stop;
    byte unsigned rx_bytes[2048];
    int           static_delay;
    longint       worst_dispatch;  // 2^-16 ns

    // client against a cluster clock that runs at free-running time plus cluster_offset
    int           cl_len;
    int           cl_cycles;
    int           cl_dmax;
    int           cl_pi;
    longint       cl_ts;
    longint       cluster_offset;  // 2^-16 ns
    bit           feed_stop;
    int           feed_round;
    bit           follow_on;
    real          step_from[$];  // model steps, ns on the model's timer
    real          step_to[$];
    real          step_size[$];
    real          step_seen;
    longint       sample_cycle[$];
    real          sample_dut[$];  // o_sync_time less the cluster clock, ns
    real          sample_model[$];  // the model's clock less the cluster clock, ns
    int           model_misses;
    real          model_worst;
    int           valid_drops;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "cm_slot_close": cm_slot_close();
        "cm_fine_offsets": cm_fine_offsets();
        "short_reset": short_reset();
        "hi_forward_step": hi_forward_step();
        "hi_forward_recovery": hi_forward_recovery();
        default: super.run(test);
      endcase
    endtask

    // TIME
    // Stamps follow the switch model, which counts the timer from the release of reset. The
    // core's timer starts a few cycles later, so a difference of two stamps can differ from
    // the core's by one unit of 2^-16 ns.
    function longint stamp(longint c);
      return (c * PERIOD_UNITS) >> 12;
    endfunction

    function real model_ns(longint c);
      return real'(stamp(c)) / 65536.0;
    endfunction

    function longint cycle_of(longint units);
      longint c = (units << 12) / PERIOD_UNITS;
      while (stamp(c) < units) c++;
      while (c > 0 && stamp(c - 1) >= units) c--;
      return c;
    endfunction

    function longint cluster_cycle(longint ns);
      return cycle_of(ns * UNIT - cluster_offset);
    endfunction

    function real cluster_ns(longint c);
      return real'(stamp(c) + cluster_offset) / 65536.0;
    endfunction

    // MODEL
    task automatic model_start();
      int regs[$] = '{fl_pkg::REG_CTRL, fl_pkg::REG_NODE, fl_pkg::REG_PCF_ETYPE,
                      fl_pkg::REG_MASTER_MASK, fl_pkg::REG_PCF_PORTS, fl_pkg::REG_OBS_WINDOW,
                      fl_pkg::REG_DMAX, fl_pkg::REG_TCO, fl_pkg::REG_PI, fl_pkg::REG_CYCLE_LEN,
                      fl_pkg::REG_CLUSTER_LEN, fl_pkg::REG_DISPATCH, fl_pkg::REG_THRESH,
                      fl_pkg::REG_RATE, fl_pkg::REG_RATE_LIMIT, fl_pkg::REG_PQ_LIMIT};
      fsy_reset(0);
      ftb_sync_listen();
      model_tx.delete();
      sent.delete();
      sent_taken = 0;
      placing.delete();
      foreach (model_drops[p, r]) model_drops[p][r] = 0;
      step_from.delete();
      step_to.delete();
      step_size.delete();
      step_seen = fsy_last_step_time(0);
      for (int p = 0; p < NUM_PORTS; p++) regs.push_back(fl_pkg::REG_PORT_BASE + 32 * p);
      foreach (regs[i]) begin
        int value;
        int exact;
        void'(fsm_reg_read(regs[i], core.cycle, value, exact));
        fsy_write(0, regs[i], value, model_ns(core.cycle));
      end
    endtask

    task automatic sync_write(int addr, int data);
      reg_write(addr, data);
      fsy_write(0, addr, data, model_ns(core.cycle));
    endtask

    function void take_events();
      int     kind;
      int     pcf_type;
      int     cyc;
      int     memb;
      int     port;
      int     reason;
      int     from_state;
      int     to_state;
      int     evaluated;
      int     sync_count;
      int     async_count;
      real    t;
      real    t_late;
      real    ref_t;
      real    step;
      longint ctime;
      while (ftb_sync_next(kind, t, t_late, pcf_type, cyc, memb, ctime, ref_t, port, reason,
                           from_state, to_state, step, evaluated, sync_count, async_count)) begin
        case (kind)
          EV_TX: begin
            fl_sync_tx e = new();
            e.pcf_type = pcf_type;
            e.cycle = cyc;
            e.memb = memb;
            e.ctime = ctime;
            e.ref_t = ref_t;
            e.late = t_late;
            model_tx.push_back(e);
          end
          EV_DROP: if (port >= 0 && port < NUM_PORTS && reason < 32) model_drops[port][reason]++;
          EV_STATE:
            if (from_state != to_state)
              $display("model: %0.1f ns, state %0d to %0d", t, from_state, to_state);
          default: ;
        endcase
      end
      if (fsy_last_step_time(0) != step_seen) begin
        step_seen = fsy_last_step_time(0);
        step_from.push_back(step_seen);
        step_to.push_back(ftb_sync_step_late(0));
        step_size.push_back(fsy_last_step(0));
      end
    endfunction

    // PLACEMENT
    function fl_placed place(fl_frame f, longint tp, int kind, int sm_bit, longint limit,
                             longint tc_lo, longint tc_hi);
      fl_placed p = new();
      p.f = f;
      p.tp = tp;
      p.kind = kind;
      p.sm_bit = sm_bit;
      p.limit = limit;
      p.tc_lo = tc_lo;
      p.tc_hi = tc_hi;
      f.first_cycle = -1;
      placing.push_back(p);
      return p;
    endfunction

    function void place_arrived();
      for (int i = 0; i < placing.size(); i++) begin
        fl_placed p = placing[i];
        fl_frame f = p.f;
        longint tc;
        if (f.first_cycle < 0) continue;
        p.arrival = stamp(f.first_cycle);
        tc = p.arrival + p.limit - p.tp;
        if (tc < p.tc_lo || tc > p.tc_hi)
          error($sformatf("PCF of SM bit %0d on port %0d arrived %0.3f ns before its permanence point, outside its TC range",
                          p.sm_bit, f.port, real'(p.tp - p.arrival) / 65536.0));
        f.put(32, tc, 8);
        if (mac[f.port].lf != f || mac[f.port].lf_beat > 4)
          error($sformatf("TC of the PCF of SM bit %0d on port %0d written after its beat left",
                          p.sm_bit, f.port));
        foreach (f.data[j]) rx_bytes[j] = f.data[j];
        fsy_rx(0, f.port, real'(p.arrival) / 65536.0, p.kind, p.sm_bit, rx_bytes, f.data.size());
        placing.delete(i);
        i--;
      end
    endfunction

    // Runs once a cycle after the testbench tick, so a first beat is seen in its own cycle
    task automatic watch();
      watch_stop = 0;
      while (!watch_stop) begin
        @(negedge core.clk);
        #1;
        place_arrived();
        fsy_advance(0, model_ns(core.cycle));
        take_events();
        if (follow_on) follow_sample();
      end
    endtask

    task automatic stop_watch();
      watch_stop = 1;
      wait_cycles(2);
      follow_on = 0;
      if (ftb_sync_lost() != 0) error($sformatf("%0d model events lost", ftb_sync_lost()));
    endtask

    // ENGINE PCFS
    function void take_sent();
      while (sent_taken < sunk.size()) begin
        fl_frame f = sunk[sent_taken];
        fl_sent s = new();
        longint tc;
        s.start = stamp(sunk_start[sent_taken]);
        sent_taken++;
        if (f.data.size() != 60) begin
          error($sformatf("engine PCF of %0d bytes", f.data.size()));
          continue;
        end
        s.pcf_type = f.data[24] >> 4;
        s.cycle = int'(field(f, 14, 4));
        s.memb = int'(field(f, 18, 4));
        s.ctime = field(f, 40, 8);
        tc = field(f, 32, 8);
        s.dispatch = s.start - tc + longint'(static_delay) * UNIT;
        sent.push_back(s);
      end
    endfunction

    // Every PCF that the model has sent by the given time must have left at its dispatch
    // point, and no other may have left.
    function int match_sent(real until_ns, longint tolerance);
      int matched = 0;
      take_sent();
      for (int i = 0; i < model_tx.size(); i++) begin
        fl_sync_tx e = model_tx[i];
        longint want = longint'(e.ref_t * 65536.0);
        int at = -1;
        if (e.ref_t > until_ns) continue;
        foreach (sent[j])
          if (sent[j].pcf_type == e.pcf_type && sent[j].cycle == e.cycle &&
              sent[j].memb == e.memb && sent[j].ctime == e.ctime) begin
            at = j;
            break;
          end
        if (at < 0) begin
          error($sformatf("compressed PCF type %0d, cycle %0d, cluster time %0d, membership 0x%08h: model sends it at %0.4f ns, never seen",
                          e.pcf_type, e.cycle, e.ctime, e.memb, e.ref_t));
        end else begin
          fl_sent s = sent[at];
          longint diff = s.dispatch - want;
          if (diff < 0 ? -diff > worst_dispatch : diff > worst_dispatch)
            worst_dispatch = diff < 0 ? -diff : diff;
          if (diff > tolerance || diff < -tolerance)
            error($sformatf("compressed PCF cycle %0d, cluster time %0d, membership 0x%08h: dispatch point %0.5f ns, model %0.5f ns (%0d units of 2^-16 ns)",
                            e.cycle, e.ctime, e.memb, real'(s.dispatch) / 65536.0, e.ref_t,
                            diff));
          if (s.start < s.dispatch - tolerance || real'(s.start) / 65536.0 > e.late)
            error($sformatf("compressed PCF cycle %0d, cluster time %0d started at %0.3f ns, dispatch point %0.3f ns",
                            e.cycle, e.ctime, real'(s.start) / 65536.0,
                            real'(s.dispatch) / 65536.0));
          sent.delete(at);
          matched++;
        end
        model_tx.delete(i);
        i--;
      end
      foreach (sent[j])
        error($sformatf("engine sent a PCF the model does not: type %0d, cycle %0d, cluster time %0d, membership 0x%08h, dispatch point %0.4f ns",
                        sent[j].pcf_type, sent[j].cycle, sent[j].ctime, sent[j].memb,
                        real'(sent[j].dispatch) / 65536.0));
      sent.delete();
      return matched;
    endfunction

    // Engine drop counters against the model, then cleared on both sides
    task automatic engine_drops_check(string what, int vls[$]);
      int total = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        for (int r = PQ_FULL; r <= NO_PROCESS; r++) begin
          int value;
          read_raw(drop_addr(p, r), value);
          total += value;
          if (value != model_drops[p][r])
            error($sformatf("%s: %s counter of port %0d reads %0d, model %0d", what,
                            fsm_reason_name(r), p, value, model_drops[p][r]));
          if (value != 0) reg_write(drop_addr(p, r), 0);
          model_drops[p][r] = 0;
        end
      if (total != 0)
        foreach (vls[i]) begin
          int value;
          read_raw(link_addr(vls[i]), value);
          if (value != 0) reg_write(link_addr(vls[i]), 0);
        end
    endtask

    // COMPRESSION MASTER
    function int sm_vl(int port, int sm_bit);
      return 'h400 + 32 * port + sm_bit;
    endfunction

    task automatic cm_start(int f, int obs, int dmax, int tco, int pq_limit);
      start(0, 20000, 8);
      time_check = 0;
      max_ticks = 2000000;
      static_delay = $urandom_range(300);
      reg_write(fl_pkg::REG_NODE, 32'h00115A00);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_PCF_VL, 32'h00000E41);
      reg_write(fl_pkg::REG_SRC_MAC_LO, 32'h00C0FFEE);
      reg_write(fl_pkg::REG_SRC_MAC_HI, 32'h00000002);
      reg_write(fl_pkg::REG_OBS_WINDOW, obs);
      reg_write(fl_pkg::REG_DMAX, dmax);
      reg_write(fl_pkg::REG_TCO, tco);
      reg_write(fl_pkg::REG_THRESH, 32'h0402023F);
      reg_write(fl_pkg::REG_PQ_LIMIT, pq_limit);
      reg_write(fl_pkg::REG_PCF_PORTS, 32'h01);
      port_write(0, 0, static_delay);
      reg_write(fl_pkg::REG_CTRL, 32'h002 | (f << 4));
      for (int p = 0; p < NUM_PORTS; p++)
        for (int b = 0; b < 32; b++) vl_set(sm_vl(p, b), RC, p, 'h00, 0, 0, -1, 0, 1, b);
      link_up();
      model_start();
      worst_dispatch = 0;
      fork
        watch();
        pcf_sink(0);
      join_none
      sync_write(fl_pkg::REG_CTRL, 32'h102 | (f << 4));
      wait_cycles(20);
      engine_state("CM enabled", 1);
    endtask

    task automatic cm_stop();
      reg_write(fl_pkg::REG_CTRL, 32'h022);
      sink_stop = 1;
      wait_cycles(200);
      stop_watch();
      mac[0].tx_mode = TX_LINE;
      finish_traffic();
    endtask

    function fl_frame sm_frame(fl_point pt);
      fl_frame f = pcf(pt.port, sm_vl(pt.port, pt.sm_bit), 'h20, pt.cycle, 1 << pt.sm_bit, 0);
      f.put(40, pt.ctime, 8);
      return f;
    endfunction

    function fl_point point(longint tp, int sm_bit, int cycle, longint ctime);
      fl_point pt = new();
      pt.tp = tp;
      pt.sm_bit = sm_bit;
      pt.cycle = cycle;
      pt.ctime = ctime;
      return pt;
    endfunction

    // Ports and arrivals for points that arrive 15 to 37 ns before their permanence point,
    // at least 72 ns apart on a port (60-byte frames take 64 ns at the MAC contract). A record
    // is held from arrival to its release at tp + 256 ns, and the plan fails when more than
    // held are held at once.
    function bit assign_ports(fl_point pts[$], int held);
      longint busy_until[NUM_PORTS];
      longint ends[$];
      foreach (busy_until[p]) busy_until[p] = -(longint'(1) << 40);
      pts.sort() with (item.tp);
      foreach (pts[i]) begin
        int free[$];
        int live = 0;
        for (int p = 0; p < NUM_PORTS; p++)
          if (busy_until[p] + 72 * UNIT <= pts[i].tp - 15 * UNIT) free.push_back(p);
        if (free.size() == 0) return 0;
        free.shuffle();
        pts[i].port = free[0];
        pts[i].tr = busy_until[free[0]] + 72 * UNIT;
        if (pts[i].tr < pts[i].tp - 37 * UNIT) pts[i].tr = pts[i].tp - 37 * UNIT;
        busy_until[free[0]] = pts[i].tr;
        ends.push_back(pts[i].tp + 290 * UNIT);
        foreach (ends[j]) if (ends[j] > pts[i].tr - 10 * UNIT) live++;
        if (live > held) return 0;
      end
      return 1;
    endfunction

    // Queues the frames of a plan, each at its MAC so that it arrives near its tr
    function void send_points(fl_point pts[$], longint limit, longint tc_lo, longint tc_hi);
      foreach (pts[i]) begin
        fl_frame f = sm_frame(pts[i]);
        void'(place(f, pts[i].tp, 1, pts[i].sm_bit, limit, tc_lo, tc_hi));
        f.send_at = cycle_of(pts[i].tr - 8 * UNIT);
        plan_frame(f);
      end
      send_plan();
    endfunction

    // CM_SLOT_CLOSE
    // Four processes of keys {IN, k, c_k}, opened by SM bits 0 to 3 within 1 ns, each with
    // a point in every window (two of them 0.0002 ns past a window edge), so that all four
    // close at tp1 + 3P. INs of four new keys then become permanent 1 ns apart from 0 to
    // 100 ns after the last close, and each must find the slot of a closed process.
    function bit slot_plan(longint t0, int obs, longint lag, int round, output fl_point pts[$],
                           output longint last_tp);
      longint p = obs * UNIT;
      longint newest = t0;
      int     bits[$];
      pts = {};
      for (int k = 0; k < 4; k++) begin
        int     n = $urandom_range(20, 17);
        longint tp1 = t0 + longint'($urandom_range(UNIT - 1));
        longint ctime = (longint'(round) * 8 + k) * 20000;
        bits = {};
        for (int b = 4; b < 32; b++) bits.push_back(b);
        bits.shuffle();
        if (tp1 > newest) newest = tp1;
        pts.push_back(point(tp1, k, k, ctime));
        pts.push_back(point(tp1 + p + 13, bits.pop_front(), k, ctime));
        pts.push_back(point(tp1 + 2 * p + 13, bits.pop_front(), k, ctime));
        for (int i = 3; i < n; i++) begin
          longint at;
          if (i == 3) at = tp1 + 8 * UNIT + longint'($urandom_range(p - 16 * UNIT));
          else
            do at = tp1 + 8 * UNIT + longint'($urandom_range(3 * p - 16 * UNIT));
            while ((at > tp1 + p - 8 * UNIT && at < tp1 + p + 8 * UNIT) ||
                   (at > tp1 + 2 * p - 8 * UNIT && at < tp1 + 2 * p + 8 * UNIT));
          pts.push_back(point(at, bits.pop_front(), k, ctime));
        end
      end
      bits = {};
      for (int b = 4; b < 32; b++) bits.push_back(b);
      bits.shuffle();
      for (int j = 0; j < 4; j++)
        pts.push_back(point(newest + 3 * p + lag + j * UNIT, bits[j], 0,
                            (longint'(round) * 4 + j + 100) * 160000));
      last_tp = newest + 3 * p + lag + 3 * UNIT;
      return assign_ports(pts, 28);
    endfunction

    task automatic cm_slot_close();
      localparam int DMAX = 1000;
      int obs = $urandom_range(500, 400);
      int tco = $urandom_range(1000, 512);
      int rounds = 8;
      int expected = 0;
      int seen = 0;
      int missed = 0;
      cm_start(2, obs, DMAX, tco, 32);
      $display("cm_slot_close: P %0d ns, Tco %0d ns, STATIC_DELAY %0d ns", obs, tco, static_delay);

      for (int r = 0; r < rounds; r++) begin
        fl_point pts[$];
        longint  lag;
        longint  last_tp;
        longint  t0;
        int      vls[$];
        int      tries = 0;
        int      got;
        lag = r == 0 ? 0 : r == rounds - 1 ? 100 * UNIT : longint'($urandom_range(100 * UNIT));
        t0 = stamp(core.cycle) + 600 * UNIT + longint'($urandom_range(UNIT - 1));
        while (!slot_plan(t0, obs, lag, r, pts, last_tp) && tries < 2000) tries++;
        if (tries == 2000) begin
          error("no plan of four processes fits the ports and the permanence queue");
          break;
        end
        foreach (pts[i]) vls.push_back(sm_vl(pts[i].port, pts[i].sm_bit));
        $display("round %0d: %0d INs, new keys from %0.4f ns after the last close at %0.4f ns",
                 r, pts.size(), real'(lag) / 65536.0, real'(last_tp - lag - 3 * UNIT) / 65536.0);
        send_points(pts, DMAX * UNIT, 960 * UNIT, 995 * UNIT);

        wait_until(cycle_of(last_tp + (3 * obs + tco + 2000) * UNIT));
        expected += 8;
        if (model_drops[0][PQ_FULL] + model_drops[1][PQ_FULL] + model_drops[2][PQ_FULL] +
            model_drops[3][PQ_FULL] + model_drops[4][PQ_FULL] + model_drops[5][PQ_FULL] +
            model_drops[6][PQ_FULL] + model_drops[7][PQ_FULL] != 0)
          error($sformatf("round %0d overfills the permanence queue in the model", r));
        got = model_tx.size();
        expect_count($sformatf("round %0d: compressed INs in the model", r), got, 8);
        // cm_fine_offsets checks the correction to 2^-16 ns, here 2^-7 ns is allowed
        begin
          int n = match_sent(model_ns(core.cycle), 512);
          seen += n;
          missed += got - n;
        end
        engine_drops_check($sformatf("round %0d", r), vls);
        engine_state($sformatf("CM after round %0d", r), 1);
      end
      $display("RESULT cm_slot_close: %0d rounds, compressed INs %0d of %0d, %0d missing, worst dispatch error %0d units of 2^-16 ns",
               rounds, seen, expected, missed, worst_dispatch);
      cm_stop();
    endtask

    // CM_FINE_OFFSETS
    // Three INs of one key become permanent at tp1, tp1 + a and tp1 + b with 0 < a < b < P,
    // a off the 2^-8 ns grid. With k = 3 and f = 1 the correction is s[1] = a, so the
    // compressed IN is dispatched at exactly tp1 + 2P + Tco + a.
    task automatic cm_fine_offsets();
      localparam int DMAX = 2000;
      int     rounds = 32;
      longint worst = 0;
      int     checked = 0;
      cm_start(1, 1000, DMAX, 1000, 8);
      $display("cm_fine_offsets: STATIC_DELAY %0d ns", static_delay);

      for (int r = 0; r < rounds; r++) begin
        int      obs = $urandom_range(1000, 400);
        int      tco = $urandom_range(1000, 512);
        longint  p = obs * UNIT;
        longint  a;
        longint  b;
        longint  t0;
        longint  want;
        int      ports[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
        int      bits[$];
        fl_point pts[$];
        sync_write(fl_pkg::REG_OBS_WINDOW, obs);
        sync_write(fl_pkg::REG_TCO, tco);
        for (int i = 0; i < 32; i++) bits.push_back(i);
        bits.shuffle();
        ports.shuffle();
        do a = 8 * UNIT + longint'($urandom_range(p - 40 * UNIT));
        while (a[7:0] < 2 || a[7:0] > 253);
        b = a + 8 * UNIT + longint'($urandom_range(p - a - 16 * UNIT));
        t0 = stamp(core.cycle) + 2400 * UNIT + longint'($urandom_range(UNIT - 1));
        pts.push_back(point(t0, bits[0], r % 8, longint'(r) * 20000));
        pts.push_back(point(t0 + a, bits[1], r % 8, longint'(r) * 20000));
        pts.push_back(point(t0 + b, bits[2], r % 8, longint'(r) * 20000));
        foreach (pts[i]) begin
          pts[i].port = ports[i];
          pts[i].tr = pts[i].tp - longint'($urandom_range(1800, 200)) * UNIT;
        end
        send_points(pts, DMAX * UNIT, 0, DMAX * UNIT);

        want = t0 + 2 * p + tco * UNIT + a;
        wait_until(cycle_of(want + 1500 * UNIT));
        take_sent();
        if (sent.size() != 1) begin
          error($sformatf("round %0d: %0d compressed INs, expected one", r, sent.size()));
        end else begin
          longint diff = sent[0].dispatch - want;
          if (diff < 0 ? -diff > worst : diff > worst) worst = diff < 0 ? -diff : diff;
          // stamp origin, see stamp()
          if (diff > 1 || diff < -1)
            error($sformatf("round %0d: a = %0.5f ns, dispatch point %0.5f ns, expected tp1 + 2P + Tco + a = %0.5f ns (%0d units of 2^-16 ns)",
                            r, real'(a) / 65536.0, real'(sent[0].dispatch) / 65536.0,
                            real'(want) / 65536.0, diff));
          checked++;
        end
        expect_count($sformatf("round %0d: compressed INs in the model", r), model_tx.size(), 1);
        if (model_tx.size() == 1 && longint'(model_tx[0].ref_t * 65536.0) != want)
          error($sformatf("round %0d: model dispatches at %0.5f ns, expected %0.5f ns", r,
                          model_tx[0].ref_t, real'(want) / 65536.0));
        void'(match_sent(model_ns(core.cycle), 1 << 30));
      end
      engine_drops_check("after the rounds", '{});
      $display("RESULT cm_fine_offsets: %0d rounds, worst dispatch error %0d units of 2^-16 ns",
               checked, worst);
      cm_stop();
    endtask

    // SHORT_RESET
    // Reset held for 2, 3 and 4 rising edges after traffic and a software step. The clocks
    // must restart from zero, so o_sync_time reads floor((c - 7) x PERIOD) at cycle c (zero in
    // the first six cycles, three cycles of lag, the timer running from the fourth cycle).
    longint reset_seen[$];

    task automatic sample_after_reset();
      reset_seen.delete();
      repeat (24) begin
        @(negedge core.clk);
        #1;
        reset_seen.push_back(longint'(core.s_sync_time));
      end
    endtask

    task automatic restart(int edges, string what);
      int data;
      bit err;
      reset_core(edges);
      fork
        sample_after_reset();
      join_none
      apb.access(0, fl_pkg::REG_ID, 0, 0, data, err);
      if (apb.last_waits != 0 || err || data != 32'h464C5454)
        error($sformatf("%s: ID in the first cycle after reset, %0d wait states, pslverr %0b, 0x%08h",
                        what, apb.last_waits, err, data));
      early_config();
      reg_write(fl_pkg::REG_CTRL, 32'h113);
      wait_cycles(30);
      foreach (reset_seen[i]) begin
        longint c = i + 1;
        longint want = c > 7 ? ((c - 7) * PERIOD_UNITS) >> 28 : 0;
        if (reset_seen[i] != want) begin
          error($sformatf("%s: o_sync_time %0d at cycle %0d after reset, expected %0d", what,
                          reset_seen[i], c, want));
          break;
        end
      end
      if (reset_seen.size() != 24) error($sformatf("%s: o_sync_time not sampled", what));
      wait_init();
      reg_check(fl_pkg::REG_STATUS);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      reg_check(fl_pkg::REG_FREE_CELLS);
    endtask

    task automatic short_reset();
      int     lengths[$] = '{2, 3, 4, 2, 3, 4};
      longint copies_before;
      int     received[NUM_PORTS];
      max_ticks = 2000000;
      restart(20, "reset of 20 edges");
      foreach (lengths[i]) begin
        string what = $sformatf("reset of %0d edges", lengths[i]);
        traffic_vls();
        link_up();
        for (int p = 0; p < NUM_PORTS; p++) begin
          fl_traffic t = traffic(p, 100000, 30);
          t.vls = '{'hC00 + p, 'hC10 + p};
        end
        wait_cycles(2000 + $urandom_range(1000));
        reg_write(fl_pkg::REG_SW_STEP, $urandom_range(6000, 1000));
        wait_cycles(2000 + $urandom_range(1000));
        stop_traffic();
        drain(40000);
        final_checks();

        // frames in flight at the reset
        begin
          fl_traffic t = traffic(3, 100000, 60);
          t.vls = '{'hC03, 'hC13};
        end
        wait_cycles(200 + $urandom_range(100));
        $display("%s at cycle %0d, o_sync_time %0d ns", what, core.cycle, core.s_sync_time);
        restart(lengths[i], what);
      end

      // frames after the last reset, on every port
      copies_before = sb.copies_seen;
      foreach (received[p]) received[p] = mac[p].frames_received;
      traffic_vls();
      link_up();
      for (int p = 0; p < NUM_PORTS; p++) begin
        fl_traffic t = traffic(p, 100000, 30);
        t.vls = '{'hC00 + p, 'hC10 + p};
      end
      wait_cycles(4000);
      stop_traffic();
      finish_traffic();
      foreach (received[p])
        if (mac[p].frames_received == received[p])
          error($sformatf("port %0d sent nothing after the last reset", p));
      $display("RESULT short_reset: %0d resets of 2 to 4 edges, %0d frames in, %0d copies after the last",
               lengths.size(), sb.frames_in, sb.copies_seen - copies_before);
    endtask

    // HIGH-INTEGRITY CLIENT
    // The testbench plays the CM: its compressed IN of three bits becomes permanent at TS of
    // every cycle of the cluster clock, which runs at free-running time plus cluster_offset.
    task automatic client_start(int cycles, int cycle_len, int pi, int dispatch);
      cl_len = cycle_len;
      cl_cycles = cycles;
      cl_dmax = 1000;
      cl_pi = pi;
      cl_ts = dispatch + 2 * cl_dmax + 2 * 500 + 1000;
      start(0, cycle_len, cycles);
      time_check = 0;
      max_ticks = 2000000;
      reg_write(fl_pkg::REG_NODE, 32'h00115A00);
      reg_write(fl_pkg::REG_PCF_ETYPE, 32'h000088F7);
      reg_write(fl_pkg::REG_DMAX, cl_dmax);
      reg_write(fl_pkg::REG_OBS_WINDOW, 500);
      reg_write(fl_pkg::REG_TCO, 1000);
      reg_write(fl_pkg::REG_PI, pi);
      reg_write(fl_pkg::REG_DISPATCH, dispatch);
      reg_write(fl_pkg::REG_THRESH, 32'h04020302);
      vl_set('hB00, RC, 7, 'h00, 0, 0, 'h7F, 0, 2);
      link_up();
      model_start();
      model_misses = 0;
      valid_drops = 0;
      fork
        watch();
      join_none
      sync_write(fl_pkg::REG_CTRL, 32'h115);
      $display("client: CLUSTER_LEN %0d, CYCLE_LEN %0d ns, PI %0d ns, DISPATCH %0d ns, TS %0d ns",
               cycles, cycle_len, pi, dispatch, cl_ts);
    endtask

    task automatic feed_cluster(longint from_cycle);
      int round = ++feed_round;
      for (longint k = from_cycle; feed_round == round && !feed_stop; k++) begin
        longint  tp = (k * cl_len + cl_ts) * UNIT - cluster_offset;
        fl_frame f = pcf(7, 'hB00, 'h20, int'(k % cl_cycles), 32'h7, 0);
        f.put(40, k * cl_len, 8);
        wait_until(cycle_of(tp - (cl_dmax - 150) * UNIT));
        if (feed_stop || feed_round != round) break;
        void'(place(f, tp, 2, 0, cl_dmax * UNIT, 0, cl_dmax * UNIT));
        mac[7].sendq.push_back(f);
      end
    endtask

    // Integration on the cluster's INs, from the cycle after next on
    task automatic client_join(output bit ok);
      longint now = stamp(core.cycle);
      longint first_in;
      longint limit;
      ok = 0;
      cluster_offset = longint'($urandom_range(cl_len - 1)) * UNIT + longint'($urandom_range(UNIT - 1));
      first_in = ((now + cluster_offset) / UNIT + 2 * cl_dmax + 1000 - cl_ts) / cl_len + 1;
      feed_stop = 0;
      sample_cycle.delete();
      sample_dut.delete();
      sample_model.delete();
      follow_on = 1;
      fork
        feed_cluster(first_in);
      join_none
      limit = cluster_cycle((first_in + 2) * cl_len);
      while (core.s_sync_valid !== 1'b1 && core.cycle < limit) wait_cycles(1);
      if (core.s_sync_valid !== 1'b1 || !(fsy_state(0) inside {4, 5})) begin
        error($sformatf("no integration on the IN of cycle %0d (o_sync_valid %0b, model state %0d)",
                        first_in, core.s_sync_valid, fsy_state(0)));
        return;
      end
      wait_until(cluster_cycle((first_in + 2) * cl_len));
      ok = 1;
    endtask

    task automatic client_stop();
      feed_stop = 1;
      wait_cycles(400);
      stop_watch();
      sync_write(fl_pkg::REG_CTRL, 32'h011);
      finish_traffic();
      if (model_misses)
        error($sformatf("o_sync_time more than 4 ns off the model in %0d cycles", model_misses));
      if (valid_drops)
        error($sformatf("o_sync_valid low in %0d cycles outside a load", valid_drops));
    endtask

    // o_sync_time at an edge shows the clock of three cycles earlier. Samples within a
    // model step's landing window (320 ns at a client) are not compared with the model.
    function void follow_sample();
      longint c = core.cycle;
      real    at = model_ns(c - 3);
      real    cluster = cluster_ns(c - 3);
      longint shown = longint'(core.s_sync_time);
      longint model = ftb_sync_time_before(0, model_ns(c) - at);
      bit     synced = fsy_state(0) inside {4, 5};
      bit     clear = 1;
      bit     loading = 0;
      foreach (step_from[i]) begin
        if (at >= step_from[i] - 12.0 && at <= step_to[i] + 12.0) clear = 0;
        if ((step_size[i] > 100.0 || step_size[i] < -100.0) && at >= step_from[i] - 12.0 &&
            at <= step_to[i] + 12.0)
          loading = 1;
      end
      sample_cycle.push_back(c);
      sample_dut.push_back(real'(shown) - cluster);
      sample_model.push_back(real'(model) - cluster);
      if (!synced || !clear) return;
      if (shown - model > 4 || model - shown > 4) begin
        if (model_misses++ < 5)
          error($sformatf("o_sync_time %0d ns at cycle %0d, model %0d ns", shown, c, model));
      end else if (real'(shown - model) > model_worst || real'(model - shown) > model_worst) begin
        model_worst = shown > model ? real'(shown - model) : real'(model - shown);
      end
      if (core.s_sync_valid !== 1'b1 && !loading && valid_drops++ < 3)
        error($sformatf("o_sync_valid low at cycle %0d with the model synchronized", c));
    endfunction

    // Samples whose shown clock lies in [from, to) of the cluster clock
    function void samples_in(longint from_ns, longint to_ns, output int lo, output int hi);
      lo = -1;
      hi = -1;
      foreach (sample_cycle[i]) begin
        real t = cluster_ns(sample_cycle[i] - 3);
        if (t < from_ns || t >= to_ns) continue;
        if (lo < 0) lo = i;
        hi = i;
      end
    endfunction

    // Protocol state against the model, read away from every correction point
    task automatic client_state(string what);
      int status;
      read_raw(fl_pkg::REG_STATUS, status);
      if (status[2:0] != fsy_state(0) || !status[4])
        error($sformatf("%s: STATUS 0x%02h, model state %0d", what, status, fsy_state(0)));
    endtask

    // Mean offset to the cluster clock over a cycle in which the node was synchronized. After
    // an integration the core's clock may run a period off the model's, which the
    // specification leaves open, so a node is compared with where it ran before a fault.
    function real baseline(longint cyc, bit model);
      int  lo;
      int  hi;
      real sum = 0;
      samples_in(cyc * cl_len, (cyc + 1) * cl_len, lo, hi);
      if (lo < 0) begin
        error($sformatf("no samples of cycle %0d", cyc));
        return 0;
      end
      for (int i = lo; i <= hi; i++) sum += model ? sample_model[i] : sample_dut[i];
      return sum / (hi - lo + 1);
    endfunction

    // Cycle (relative to n) and cluster cycle time from which the offset to the cluster clock
    // stays within 2 ns of base; the model's likewise
    function void recovery(longint n, longint step_at, bit model, real base, output int rel,
                           output longint at_ns);
      int lo;
      int hi;
      int from = -1;
      rel = -1;
      at_ns = -1;
      samples_in(step_at, (n + 8) * cl_len, lo, hi);
      if (lo < 0) return;
      for (int i = lo; i <= hi; i++) begin
        real off = (model ? sample_model[i] : sample_dut[i]) - base;
        if (off >= -2.0 && off <= 2.0) begin
          if (from < 0) from = i;
        end else begin
          from = -1;
        end
      end
      if (from < 0 || from == lo) return;
      begin
        longint t = longint'(cluster_ns(sample_cycle[from] - 3));
        rel = int'(t / cl_len - n);
        at_ns = t % cl_len;
      end
    endfunction

    // HI_FORWARD_STEP
    // A software step of F > PI, 200 to 1,000 ns into cycle n, moves the node's IN of cycle n
    // past its correction point. At the correction point of cycle n + 1 that IN is the
    // asynchronous IN with the most bits, so the high-integrity node integrates on it and is
    // back on the cluster clock before the end of cycle n + 1, without leaving SYNC.
    task automatic hi_forward_step();
      int     configs[3] = '{1, 1, 4};
      int     rounds = 0;
      real    worst_end = 0;
      longint worst_f = 0;
      foreach (configs[k]) begin
        int  pi = $urandom_range(600, 200);
        int  dispatch = pi + $urandom_range(500, 100);
        int  len = $urandom_range(12000, 9000);
        bit  ok;
        longint n;
        client_start(configs[k], len, pi, dispatch);
        client_join(ok);
        if (!ok) begin
          client_stop();
          continue;
        end
        n = (longint'(cluster_ns(core.cycle)) / cl_len) + 1;
        for (int r = 0; r < 2; r++) begin
          int     w = $urandom_range(1000, 200);
          int     f = $urandom_range(3000, pi + 20);
          real    base;
          real    model_base;
          int     lo;
          int     hi;
          int     rel;
          int     model_rel;
          longint at_ns;
          longint model_at;
          real    end_worst = 0;
          int     end_bad = 0;
          wait_until(cluster_cycle(n * cl_len + w));
          base = baseline(n - 1, 0);
          model_base = baseline(n - 1, 1);
          client_state($sformatf("cycle n before the step of %0d ns", f));
          sync_write(fl_pkg::REG_SW_STEP, f);
          for (longint m = n + 1; m <= n + 3; m++) begin
            wait_until(cluster_cycle(m * cl_len + 300));
            client_state($sformatf("cycle n + %0d after the step of %0d ns", m - n, f));
          end
          wait_until(cluster_cycle((n + 3) * cl_len + cl_len / 2));

          // at the end of cycle n + 1
          samples_in((n + 2) * cl_len - 300, (n + 2) * cl_len, lo, hi);
          for (int i = lo; lo >= 0 && i <= hi; i++) begin
            real off = sample_dut[i] - base;
            real model_off = sample_model[i] - model_base;
            if (off < 0 ? -off > end_worst : off > end_worst) end_worst = off < 0 ? -off : off;
            if (off < -2.0 || off > 2.0) end_bad++;
            if (model_off < -2.0 || model_off > 2.0)
              error($sformatf("model %0.1f ns off its clock before the step at the end of cycle n + 1 after a step of %0d ns",
                              model_off, f));
          end
          if (lo < 0) error("no samples at the end of cycle n + 1");
          recovery(n, n * cl_len + w, 0, base, rel, at_ns);
          recovery(n, n * cl_len + w, 1, model_base, model_rel, model_at);
          $display("round %0d: step of %0d ns at %0d ns into cycle n, offset before it %0.2f ns (model %0.2f ns), back at cycle n + %0d, %0d ns into it (model n + %0d, %0d ns), %0.2f ns off at the end of cycle n + 1",
                   rounds, f, w, base, model_base, rel, at_ns, model_rel, model_at, end_worst);
          if (end_bad != 0)
            error($sformatf("step of %0d ns in cycle n: o_sync_time %0.1f ns off its phase before the step at the end of cycle n + 1",
                            f, end_worst));
          if (rel != model_rel)
            error($sformatf("step of %0d ns: back in cycle n + %0d, model n + %0d", f, rel,
                            model_rel));
          if (end_worst > worst_end) worst_end = end_worst;
          if (f > worst_f) worst_f = f;
          rounds++;
          n += 5;
        end
        client_stop();
      end
      $display("RESULT hi_forward_step: %0d rounds, steps up to %0d ns, worst offset at the end of cycle n + 1 %0.1f ns, worst model difference %0.1f ns",
               rounds, worst_f, worst_end, model_worst);
      if (rounds != 6) error($sformatf("%0d of 6 rounds run", rounds));
    endtask

    // HI_FORWARD_RECOVERY
    // A forward fault of 1,100 to 3,000 ns, written 400 to 700 ns after the correction point
    // of cycle n. The requirement asks for the node to be within PI of the cluster clock by
    // the end of cycle n + 1. The protocol recovers only at the correction point of cycle
    // n + 2, because the node's own IN of cycle n + 1 lies past its correction point.
    task automatic hi_forward_recovery();
      int     pi = $urandom_range(600, 200);
      int     dispatch = pi + $urandom_range(500, 100);
      int     len = $urandom_range(12000, 10000);
      int     rounds = 3;
      real    worst = 0;
      int     late_rel = -1;
      int     model_late = -1;
      int     met = 0;
      longint n;
      bit     ok;
      client_start(1, len, pi, dispatch);
      client_join(ok);
      if (!ok) begin
        client_stop();
        return;
      end
      n = (longint'(cluster_ns(core.cycle)) / cl_len) + 1;
      for (int r = 0; r < rounds; r++) begin
        int     d = $urandom_range(700, 400);
        int     f = $urandom_range(3000, 1100);
        longint cp = cl_ts + cl_pi;
        int     lo;
        int     hi;
        int     rel;
        int     model_rel;
        longint at_ns;
        longint model_at;
        real    round_worst = 0;
        real    base;
        real    model_base;
        wait_until(cluster_cycle(n * cl_len + cp + d));
        base = baseline(n - 1, 0);
        model_base = baseline(n - 1, 1);
        sync_write(fl_pkg::REG_SW_STEP, f);
        for (longint m = n + 1; m <= n + 3; m++) begin
          wait_until(cluster_cycle(m * cl_len + 300));
          client_state($sformatf("cycle n + %0d after the fault of %0d ns", m - n, f));
        end
        wait_until(cluster_cycle((n + 3) * cl_len + cl_len / 2));

        // after the correction point of cycle n + 1 to its end
        samples_in((n + 1) * cl_len + cp + 320, (n + 2) * cl_len, lo, hi);
        for (int i = lo; lo >= 0 && i <= hi; i++) begin
          real off = sample_dut[i] - base;
          if (off < 0 ? -off > round_worst : off > round_worst)
            round_worst = off < 0 ? -off : off;
        end
        if (lo < 0) error("no samples in cycle n + 1");
        recovery(n, n * cl_len + cp + d, 0, base, rel, at_ns);
        recovery(n, n * cl_len + cp + d, 1, model_base, model_rel, model_at);
        $display("round %0d: fault of %0d ns at %0d ns after the correction point of cycle n, worst offset in cycle n + 1 %0.1f ns, back at cycle n + %0d, %0d ns into it (model n + %0d, %0d ns), node correction point at %0d ns of the cluster cycle",
                 r, f, d, round_worst, rel, at_ns, model_rel, model_at, cp - f);
        if (rel < 0) error($sformatf("fault of %0d ns: the node never came back", f));
        if (rel != model_rel)
          error($sformatf("fault of %0d ns: back in cycle n + %0d, model n + %0d", f, rel,
                          model_rel));
        if (round_worst <= pi) met++;
        if (round_worst > worst) worst = round_worst;
        if (rel > late_rel) late_rel = rel;
        if (model_rel > model_late) model_late = model_rel;
        n += 5;
      end
      client_stop();
      $display("RESULT hi_forward_recovery: %0d rounds, worst offset in cycle n + 1 %0.1f ns (PI %0d ns), recovered at the correction point of cycle n + %0d (model n + %0d)",
               rounds, worst, pi, late_rel, model_late);
      if (met != rounds)
        error($sformatf("a node with a forward fault must regain precision within the next cycle: %0d of %0d rounds off by up to %0.1f ns after the correction point of cycle n + 1, PI %0d ns",
                        rounds - met, rounds, worst, pi));
    endtask

  endclass

endpackage
