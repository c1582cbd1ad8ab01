package fl_tb_tests_sign_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_cover_pkg::*;

  import "DPI-C" function int fsm_frame_open(input int id);
  import "DPI-C" function int fsm_frame_settle(input int id, input int reason);
  import "DPI-C" function int fsm_cells_returning();
  import "DPI-C" function longint fsm_return_due();

  class fl_tests_sign extends fl_tests_cover;
    localparam int QUOTA = 10;
    localparam int BUFFER_FULL = 11;
    localparam longint RETURN_CYCLES = 3 + 2048;  // first slot visited, then one take a cycle
    localparam longint RETURN_SLACK = 16;  // the model's allowance for the take pipeline

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "sync_valid_reset": sync_valid_reset();
        "sched_cleared": sched_cleared();
        "swap_late_hold": swap_late_hold();
        "rc_after_pol_write": rc_after_pol_write();
        "return_vl_quota": return_vl_quota();
        "return_class_quota": return_class_quota();
        "return_pool": return_pool();
        "return_after_bound": return_after_bound();
        default: super.run(test);
      endcase
    endtask

    // SYNC_VALID_RESET
    // Reset puts the protocol in DISABLED and clears ENGINE_EN, so o_sync_valid
    // must be low from the second edge in reset until ENGINE_EN is set again.
    // The periodic check in tick() samples one cycle in 64 and skips reset.
    task automatic sync_valid_reset();
      int reset_edges;
      int after_edges;
      start(1);
      wait_cycles(3000);
      if (core.s_sync_valid !== 1'b1 || !fsm_sync_valid())
        error($sformatf("o_sync_valid %0b before the reset, standalone with ENGINE_EN set",
                        core.s_sync_valid));

      fork
        reset_core(12);
        begin
          while (after_edges < 64) begin
            @(negedge core.clk);
            if (!core.s_rst_n) begin
              reset_edges++;
              if (reset_edges >= 2 && core.s_sync_valid !== 1'b0)
                error($sformatf("o_sync_valid %0b at edge %0d of reset", core.s_sync_valid,
                                reset_edges));
            end else if (reset_edges > 0) begin
              after_edges++;
              if (core.s_sync_valid !== 1'(fsm_sync_valid()))
                error($sformatf("o_sync_valid %0b at cycle %0d after reset, expected %0d",
                                core.s_sync_valid, core.cycle, fsm_sync_valid()));
            end
          end
        end
      join

      early_config();
      reg_write(fl_pkg::REG_CTRL, 32'h113);
      wait_init();
      wait_cycles(2000);
      if (core.s_sync_valid !== 1'b1)
        error("o_sync_valid low after ENGINE_EN was set again");
    endtask

    // SCHED_CLEARED
    // Entries written before a reset must read zero once the sweep is done. The
    // first and last RAM addresses are left out of the set on purpose.
    task automatic sched_cleared();
      int ports[4] = '{0, 2, 5, 7};
      int entries[4] = '{1, 37, 200, 300};
      int data;
      start(1);
      foreach (ports[i]) sched_set(ports[i], 1, entries[i], 1, 1000 + 100 * i, 3 + i);

      reset_core(12);
      early_config();
      reg_write(fl_pkg::REG_CTRL, 32'h113);
      wait_init();

      foreach (ports[i])
        for (int half = 0; half < 2; half++) begin
          int addr = 32'h20000 + 'h2000 * ports[i] + 'h1000 + 8 * entries[i] + 4 * half;
          reg_read(addr, data);
          if (data != 0)
            error($sformatf("schedule word 0x%05h reads 0x%08h after the reset sweep", addr, data));
        end
    endtask

    // SWAP_LATE_HOLD
    // A swap requested in the last cycle of cluster k waits for the boundary after
    // k + 1, so the first instant of k + 1 comes from the old bank (bank 1, slot 6
    // at 0 ns). A frame taken into slot 6 in cluster k must leave at that instant.
    // Bank 0 has a different first entry, and a walk that started k + 1 on it
    // would restart on bank 1 only after the instant had passed.
    task automatic swap_late_hold();
      longint cluster = 40000;
      longint k;
      start(1);
      vl_set('hE46, TT, 7, 'h08, 0, 6);
      for (int b = 0; b < 2; b++) slot_set(b, 6, 10000, 12000);
      sched_set(3, 1, 0, 0, 0, 6);
      port_write(3, 8, 1 << 16);
      swap();
      link_up();
      sched_set(3, 0, 0, 0, 3000, 6);
      port_write(3, 8, (1 << 16) | 1);

      k = fsm_sync_ns(core.cycle) / cluster + 1;
      plan_frame(frame(7, 'hE46, 300, cycle_at(k * cluster + 20000 + 10500)));
      send_plan();

      wait_until(cycle_at(k * cluster + 20000 + 19880));
      reg_write(fl_pkg::REG_SWAP, 1);
      if (fsm_swap_due() != (k + 2) * cluster)
        error($sformatf("model puts the swap at %0d ns, expected %0d", fsm_swap_due(),
                        (k + 2) * cluster));

      wait_until(cycle_at((k + 3) * cluster));
      finish_traffic();
      if (sb.tt_seen != 1) error($sformatf("%0d TT copies left the core, expected 1", sb.tt_seen));
    endtask

    // RC_AFTER_POL_WRITE
    // The table request register keeps the table of the last APB access. Here
    // that access is a policer entry of the inactive bank, and RC frames that
    // follow must still be checked and forwarded.
    task automatic rc_after_pol_write();
      start(1);
      traffic_vls();
      link_up();
      pol_set(1, 100, 1, 1);
      for (int p = 0; p < 8; p++) begin
        fl_traffic t = traffic(p, 40, 30);
        t.vls = '{'hC00 + p};
      end
      wait_cycles(20000);
      stop_traffic();
      finish_traffic();
      if (sb.copies_seen == 0) error("no copy left the core");
    endtask

    // CELL RETURN AFTER AN AGING SWEEP
    // One TT frame per slot, 0 to count - 1, on VL 0x800 + slot from port slot % 8 to every
    // port. Port 7 has one instant, at 12000 ns in slot last, for the probes, and the frame
    // of that slot leaves port 7 out, so every copy ages at the boundary.
    task automatic aging_setup(int count, int len, int last, output longint boundary);
      longint cluster = 20000;
      longint k;
      start(1, 20000, 1);
      for (int i = 0; i < count; i++) begin
        vl_set('h800 + i, TT, i % 8, i == last ? 'h7F : 'hFF, 0, i);
        slot_set(1, i, 500, 9900);
      end
      sched_set(7, 1, 0, 0, 12000, last);
      port_write(7, 8, 1 << 16);
      swap();
      link_up();

      k = next_cluster(cluster);
      boundary = (k + 2) * cluster;
      for (int i = 0; i < count; i++)
        plan_frame(frame(i % 8, 'h800 + i, len, cycle_at(k * cluster + 1000)));
    endtask

    // The design's fate of a probe, from its drop counters, against the fates the model
    // allows. A dropped probe leaves the scoreboard with the reason seen.
    task automatic settle_probe(fl_frame f, int want_open, output int seen);
      longint limit = core.cycle + 200000;
      int reasons[$] = '{QUOTA, BUFFER_FULL};
      int codes[8];
      int model;
      int open;
      int value;
      int base;
      seen = -1;
      while (f.id < 0 && core.cycle < limit) wait_cycles(16);
      if (f.id < 0) begin
        error($sformatf("probe tag %0d never reached the core", f.tag));
        return;
      end
      wait_cycles(20);
      fsm_advance(core.cycle);
      model = fsm_frame_reason(f.id);
      open = fsm_frame_open(f.id);
      if (open != want_open)
        error($sformatf("probe tag %0d: the model allows fates 0x%05h, expected 0x%05h", f.tag,
                        open, want_open));
      if (model != 0 && model != QUOTA && model != BUFFER_FULL) reasons.push_back(model);

      seen = 0;
      foreach (reasons[i]) begin
        read_raw(drop_addr(f.port, reasons[i]), value);
        base = fsm_drop_count(f.port, reasons[i]) - (model == reasons[i] ? 1 : 0);
        if (value == base + 1 && seen == 0) seen = reasons[i];
        else if (value != base)
          error($sformatf("probe tag %0d: %s counter of port %0d reads %0d, %0d before it",
                          f.tag, fsm_reason_name(reasons[i]), f.port, value, base));
      end

      for (int q = 0; q < 8; q++) codes[q] = fsm_copy_reason(f.id, q);
      if (fsm_frame_settle(f.id, seen) != 0) begin
        error($sformatf("probe tag %0d: the design took %s, the model allows 0x%05h and chose %s",
                        f.tag, fsm_reason_name(seen), open, fsm_reason_name(model)));
        return;
      end
      if (seen == model) return;

      sb.reason_seen[model]--;
      sb.reason_seen[seen]++;
      sb.drop_tag[f.tag] = seen;
      for (int q = 0; q < 8; q++) begin
        fl_port_sb ps = sb.ports[q];
        if (codes[q] != 0) sb.reason_seen[codes[q]]--;
        if (!ps.by_tag.exists(f.tag)) continue;
        foreach (ps.pend[j])
          if (ps.pend[j].tag == f.tag) begin
            ps.pend.delete(j);
            break;
          end
        ps.by_tag.delete(f.tag);
        sb.copies_expected--;
      end
    endtask

    // Once the model's bound has passed, the cells are back and no egress drop is left
    // to count, so FREE_CELLS and DROP read as the model has them. A release offered
    // meanwhile moves the bound, so it is read again until nothing is pending.
    task automatic returns_done(longint boundary);
      longint due = fsm_return_due();
      longint limit = core.cycle + 20000;
      int value;
      if (due < 0) begin
        error("the model had no cell return pending after the sweep");
        return;
      end
      while (fsm_return_due() >= 0 && core.cycle < limit) begin
        due = fsm_return_due();
        wait_until(cycle_at(due) + 1);
        fsm_advance(core.cycle);
      end
      if (fsm_cells_returning() != 0)
        error($sformatf("the model still holds %0d cells for release takes after %0d ns",
                        fsm_cells_returning(), due));
      if (due > boundary + longint'((RETURN_CYCLES + RETURN_SLACK) * PERIOD_NS))
        error($sformatf("the model returns the sweep's cells %0d ns after the boundary",
                        due - boundary));
      reg_check(fl_pkg::REG_FREE_CELLS);
      read_raw(fl_pkg::REG_FREE_CELLS, value);
      reg_write(fl_pkg::REG_IRQ_STATUS, 1);
      wait_cycles(16);
      reg_check(fl_pkg::REG_IRQ_STATUS);
      $display("sweep returns done at %0d ns (%0d cycles after the boundary), FREE_CELLS %0d",
               due, longint'((due - boundary) / PERIOD_NS), value);
    endtask

    // RETURN_VL_QUOTA
    // VL 0x8BF has a cell quota of one, held by its frame that aged at the boundary among
    // 1,535 copies. The probe comes 1,800 ns later, and the design may still hold that
    // cell (QUOTA) or have taken its releases (accepted). The VL goes to port 7 for it.
    task automatic return_vl_quota();
      longint boundary;
      fl_frame probe;
      int seen;
      aging_setup(192, 100, 191, boundary);
      vl_set('h8BF, TT, 191 % 8, 'h7F, 0, 191, -1, 1);
      probe = frame(191 % 8, 'h8BF, 100, cycle_at(boundary + 1800));
      plan_frame(probe);
      send_plan();

      wait_until(cycle_at(boundary + 300));
      vl_set('h8BF, TT, 191 % 8, 'h80, 0, 191, -1, 1);
      settle_probe(probe, 1 | (1 << QUOTA), seen);
      if (fsm_cells_returning() == 0) error("the model saw no cell return pending at the probe");
      returns_done(boundary);
      reg_check(drop_addr(191 % 8, QUOTA));
      reg_check(link_addr('h8BF));
      finish_traffic();
      $display("return_vl_quota: probe %s at %0d ns after the boundary",
               seen == 0 ? "accepted" : fsm_reason_name(seen), 1800);
    endtask

    // RETURN_CLASS_QUOTA
    // QUOTA_TT is 192 and the aged frames hold all of it. A TT probe on another VL may
    // meet the class quota while their releases wait. RC from port 3 and BE from port 4
    // meet port quotas of zero, which no TT return credits, so QUOTA is their only fate.
    task automatic return_class_quota();
      longint boundary;
      fl_frame probe;
      fl_frame rc;
      fl_frame be;
      int seen;
      int strict;
      aging_setup(192, 100, 191, boundary);
      reg_write(fl_pkg::REG_QUOTA_TT, 192);
      vl_set('h9C0, TT, 2, 'h80, 0, 191);
      vl_set('h9C3, RC, 3, 'h01, 0);
      vl_set('h9C4, BE, 4, 'h02);
      port_write(3, 4, 32'h0200_0000);
      port_write(4, 4, 32'h0000_0200);
      probe = frame(2, 'h9C0, 100, cycle_at(boundary + 1800));
      rc = frame(3, 'h9C3, 100, cycle_at(boundary + 1800));
      be = frame(4, 'h9C4, 100, cycle_at(boundary + 1800));
      plan_frame(probe);
      plan_frame(rc);
      plan_frame(be);
      send_plan();

      settle_probe(probe, 1 | (1 << QUOTA), seen);
      settle_probe(rc, 0, strict);
      if (strict != QUOTA) error($sformatf("RC at its port quota: %s", fsm_reason_name(strict)));
      settle_probe(be, 0, strict);
      if (strict != QUOTA) error($sformatf("BE at its port quota: %s", fsm_reason_name(strict)));
      returns_done(boundary);
      for (int p = 2; p < 5; p++) reg_check(drop_addr(p, QUOTA));
      finish_traffic();
      $display("return_class_quota: TT probe %s, RC and BE at their port quotas dropped",
               seen == 0 ? "accepted" : fsm_reason_name(seen));
    endtask

    // RETURN_POOL
    // 256 two-cell TT frames take every cell and age together, 2,047 copies. A TT probe
    // and a BE probe 1,800 ns later find no free cell unless releases have been taken.
    task automatic return_pool();
      longint boundary;
      fl_frame probe;
      fl_frame be;
      int seen;
      int seen_be;
      aging_setup(256, 300, 255, boundary);
      reg_write(fl_pkg::REG_QUOTA_TT, 1023);
      vl_set('h9F0, TT, 7, 'h80, 0, 255);
      vl_set('h9F1, BE, 6, 'h80);
      probe = frame(7, 'h9F0, 100, cycle_at(boundary + 1800));
      be = frame(6, 'h9F1, 100, cycle_at(boundary + 1900));
      plan_frame(probe);
      plan_frame(be);
      send_plan();

      wait_until(cycle_at(boundary - 2000));
      if (fsm_free_cells() != 0)
        error($sformatf("the sweep frames left %0d cells free", fsm_free_cells()));
      reg_check(fl_pkg::REG_FREE_CELLS);
      settle_probe(probe, 1 | (1 << BUFFER_FULL), seen);
      settle_probe(be, 1 | (1 << BUFFER_FULL), seen_be);
      returns_done(boundary);
      finish_traffic();
      $display("return_pool: TT probe %s, BE probe %s",
               seen == 0 ? "accepted" : fsm_reason_name(seen),
               seen_be == 0 ? "accepted" : fsm_reason_name(seen_be));
    endtask

    // RETURN_AFTER_BOUND
    // As return_vl_quota, with the probe 6,000 ns after the boundary. Every release has
    // been taken by then, so the cell is back and the probe must be accepted.
    task automatic return_after_bound();
      longint boundary;
      fl_frame probe;
      int seen;
      int value;
      aging_setup(192, 100, 191, boundary);
      vl_set('h8BF, TT, 191 % 8, 'h7F, 0, 191, -1, 1);
      probe = frame(191 % 8, 'h8BF, 100, cycle_at(boundary + 6000));
      plan_frame(probe);
      send_plan();

      wait_until(cycle_at(boundary + 300));
      vl_set('h8BF, TT, 191 % 8, 'h80, 0, 191, -1, 1);
      returns_done(boundary);
      if (fsm_return_due() >= 0)
        error("the model still has cell returns pending before the probe");
      settle_probe(probe, 0, seen);
      if (seen != 0) error($sformatf("probe after the bound dropped (%s)", fsm_reason_name(seen)));
      read_raw(fl_pkg::REG_IRQ_STATUS, value);
      if (value[0]) error("DROP set by the probe after the bound");
      reg_check(fl_pkg::REG_IRQ_STATUS);
      reg_check(drop_addr(191 % 8, QUOTA));
      finish_traffic();
    endtask

  endclass
endpackage
