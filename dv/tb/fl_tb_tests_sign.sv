package fl_tb_tests_sign_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_cover_pkg::*;

  class fl_tests_sign extends fl_tests_cover;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "sync_valid_reset": sync_valid_reset();
        "sched_cleared": sched_cleared();
        "swap_late_hold": swap_late_hold();
        "rc_after_pol_write": rc_after_pol_write();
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

  endclass
endpackage
