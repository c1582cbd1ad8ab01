package fl_tb_tests_regs_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_stress_pkg::*;

  // BACKDOOR REQUESTS
  // fl_tb_backdoor polls these on the falling clock edge and writes the counter storage.
  typedef enum int {
    BD_PORT,         // per-port counter of port and reason
    BD_EGRESS_HALF,  // per-link counter half kept by the egress bank
    BD_OTHER_HALF    // per-link counter half kept by the ingress and engine bank
  } backdoor_target_e;

  bit               backdoor_present;
  bit               backdoor_pending;
  backdoor_target_e backdoor_target;
  int               backdoor_port;
  int               backdoor_reason;
  int               backdoor_vl;
  int unsigned      backdoor_value;

  class fl_tests_regs extends fl_tests_stress;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        "counter_saturation": counter_saturation();
        "link_drop_read": link_drop_read();
        default: super.run(test);
      endcase
    endtask

    // HELPERS
    task automatic backdoor_write(backdoor_target_e target, int port, int reason, int vl,
                                  int unsigned value);
      if (!backdoor_present) begin
        error("fl_tb_backdoor is not bound into tb_top, so counters cannot be preset");
        return;
      end
      backdoor_target  = target;
      backdoor_port    = port;
      backdoor_reason  = reason;
      backdoor_vl      = vl;
      backdoor_value   = value;
      backdoor_pending = 1;
      wait_cycles(2);
      if (backdoor_pending) error("backdoor write not taken");
    endtask

    function int unsigned saturate(longint unsigned value);
      return value > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : value[31:0];
    endfunction

    // Each half saturates on its own, and a read saturates their sum.
    function int unsigned link_value(int unsigned egress_half, int egress_drops,
                                     int unsigned other_half, int other_drops);
      longint unsigned egress = saturate(longint'(egress_half) + egress_drops);
      longint unsigned other = saturate(longint'(other_half) + other_drops);
      return saturate(egress + other);
    endfunction

    // Expected reading, worked out from the preset and the drops this test caused
    task automatic check_counter(string what, int addr, int unsigned want);
      int data;
      reg_read(addr, data, 0);
      if (data != want) error($sformatf("%s reads 0x%08h, expected 0x%08h", what, data, want));
      else $display("%s reads 0x%08h", what, data);
    endtask

    task automatic check_caused(string what, int model, int caused);
      if (model != caused)
        error($sformatf("%s: the model counts %0d drops, the test caused %0d", what, model, caused
              ));
    endtask

    // COUNTER_SATURATION
    // Counters are preset near all ones through the backdoor, then a few drops of their reason
    // and link push them to saturation. Port 0 drops on two VLs as WRONG_PORT and sends two
    // runts, and three TT frames from port 2 share one slot, so two are TT_OVERRUN at egress
    // port 3 and the first ages (TT_AGED) two boundaries later.
    task automatic counter_saturation();
      localparam int WRONG_PORT = 5;
      localparam int RUNT = 2;
      localparam int TT_OVERRUN = 12;
      localparam int TT_AGED = 13;
      localparam int LINK_FULL = 'hC10;  // other half near all ones
      localparam int LINK_SUM = 'hC11;  // halves that overflow only when added
      localparam int LINK_TT = 'hC20;  // egress half near all ones
      longint cluster = 40000;
      longint k;

      start(1);
      vl_set(LINK_FULL, BE, 1, 'h04);
      vl_set(LINK_SUM, BE, 1, 'h04);
      vl_set(LINK_TT, TT, 2, 'h08, 0, 40);
      slot_set(1, 40, 500, 19500);
      swap();
      link_up();

      // presets
      backdoor_write(BD_PORT, 0, WRONG_PORT, 0, 32'hFFFF_FFFD);
      backdoor_write(BD_PORT, 0, RUNT, 0, 32'h0000_1000);
      backdoor_write(BD_PORT, 2, TT_OVERRUN, 0, 32'hFFFF_FFFE);
      backdoor_write(BD_PORT, 2, TT_AGED, 0, 32'h7FFF_FFFF);
      backdoor_write(BD_OTHER_HALF, 0, 0, LINK_FULL, 32'hFFFF_FFFD);
      backdoor_write(BD_EGRESS_HALF, 0, 0, LINK_SUM, 32'h8000_0000);
      backdoor_write(BD_OTHER_HALF, 0, 0, LINK_SUM, 32'h7FFF_FFFE);
      backdoor_write(BD_EGRESS_HALF, 0, 0, LINK_TT, 32'hFFFF_FFFE);

      // drops
      k = next_cluster(cluster);
      for (int i = 0; i < 3; i++)
        plan_frame(frame(2, LINK_TT, 200, cycle_at(k * cluster + 2000 + 1000 * i)));
      for (int i = 0; i < 4; i++)
        plan_frame(frame(0, LINK_FULL, 100, cycle_at(k * cluster + 6000 + 500 * i)));
      for (int i = 0; i < 3; i++)
        plan_frame(frame(0, LINK_SUM, 100, cycle_at(k * cluster + 9000 + 500 * i)));
      for (int i = 0; i < 2; i++)
        plan_frame(frame(0, LINK_FULL, 40, cycle_at(k * cluster + 12000 + 500 * i)));
      send_plan();
      wait_until(cycle_at((k + 2) * cluster + 5000));
      drain();

      check_caused("port 0 WRONG_PORT", fsm_drop_count(0, WRONG_PORT), 7);
      check_caused("port 0 RUNT", fsm_drop_count(0, RUNT), 2);
      check_caused("port 2 TT_OVERRUN", fsm_drop_count(2, TT_OVERRUN), 2);
      check_caused("port 2 TT_AGED", fsm_drop_count(2, TT_AGED), 1);
      check_caused("link 0xC10", fsm_link_drop_count(LINK_FULL), 4);
      check_caused("link 0xC11", fsm_link_drop_count(LINK_SUM), 3);
      check_caused("link 0xC20", fsm_link_drop_count(LINK_TT), 3);

      // saturated and carried values
      check_counter("port 0 WRONG_PORT", fl_pkg::REG_DROP_BASE + 4 * WRONG_PORT,
                    saturate(64'hFFFF_FFFD + 7));
      check_counter("port 0 RUNT", fl_pkg::REG_DROP_BASE + 4 * RUNT, saturate(64'h0000_1000 + 2));
      check_counter("port 2 TT_OVERRUN", fl_pkg::REG_DROP_BASE + 128 * 2 + 4 * TT_OVERRUN,
                    saturate(64'hFFFF_FFFE + 2));
      check_counter("port 2 TT_AGED", fl_pkg::REG_DROP_BASE + 128 * 2 + 4 * TT_AGED,
                    saturate(64'h7FFF_FFFF + 1));
      check_counter("link 0xC10", 32'h38000 + 4 * LINK_FULL, link_value(0, 0, 32'hFFFF_FFFD, 4));
      check_counter("link 0xC11", 32'h38000 + 4 * LINK_SUM,
                    link_value(32'h8000_0000, 0, 32'h7FFF_FFFE, 3));
      check_counter("link 0xC20", 32'h38000 + 4 * LINK_TT, link_value(32'hFFFF_FFFE, 3, 0, 0));

      // a write clears
      foreach (vl_ids[i]) begin
        reg_write(32'h38000 + 4 * vl_ids[i], 0);
        reg_check(32'h38000 + 4 * vl_ids[i]);
      end
      reg_write(fl_pkg::REG_DROP_BASE + 4 * WRONG_PORT, 0);
      reg_write(fl_pkg::REG_DROP_BASE + 4 * RUNT, 0);
      reg_write(fl_pkg::REG_DROP_BASE + 128 * 2 + 4 * TT_OVERRUN, 0);
      reg_write(fl_pkg::REG_DROP_BASE + 128 * 2 + 4 * TT_AGED, 0);
      final_checks();
    endtask

    // LINK_DROP_READ
    // Per-link counters are read back to back while the aging sweep releases 1,536 TT drops
    // at a boundary. Each access may wait at most 13 cycles longer than one made while idle.
    task automatic link_drop_read();
      longint cluster = 40000;
      longint k;
      longint boundary;
      int     frames = 192;
      int     idle_waits;
      int     worst = 0;
      int     reads = 0;
      int     held = 0;
      int     data;
      start(1);
      for (int i = 0; i < frames; i++) begin
        vl_set('h800 + i, TT, i % 8, 'hFF, 0, i);
        slot_set(1, i, 500, 19500);
      end
      swap();
      link_up();
      reg_read(32'h38000 + 4 * 'h800, data);
      idle_waits = apb.last_waits;

      k = next_cluster(cluster);
      boundary = (k + 2) * cluster;
      for (int i = 0; i < frames; i++)
        plan_frame(frame(i % 8, 'h800 + i, $urandom_range(200, 60), cycle_at(k * cluster + 2000)));
      send_plan();

      wait_until(cycle_at(boundary));
      while (core.cycle < cycle_at(boundary) + 3000) begin
        reg_read(32'h38000 + 4 * ('h800 + reads % frames), data, 0);
        if (apb.last_waits > worst) worst = apb.last_waits;
        if (apb.last_waits > idle_waits) held++;
        reads++;
      end
      finish_traffic();
      expect_count("TT_AGED copies predicted", sb.reason_seen[13], 8 * frames);
      if (worst > idle_waits + 13)
        error($sformatf("a link counter access waited %0d cycles, %0d with the core idle", worst,
                        idle_waits));
      if (held == 0) error("no access met a queued egress update, so the hold was never used");
      $display("link_drop_read: %0d reads in the sweep, %0d held, %0d wait cycles idle, %0d worst",
               reads, held, idle_waits, worst);
    endtask
  endclass
endpackage
