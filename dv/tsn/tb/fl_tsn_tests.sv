// Top-level tests of the Foula-TSN bridge core.
package fl_tsn_tests_pkg;
  import fl_tsn_tb_pkg::*;

  import "DPI-C" function void tb_maybe_classes(
    input int port,
    input int mask
  );
  import "DPI-C" function longint tb_missed(input int port);
  import "DPI-C" function void tb_pcs_ppm(
    input int port,
    input int ppm
  );
  import "DPI-C" function void tb_gap_extra(
    input int port,
    input int bytes
  );
  import "DPI-C" function void tb_gate_list(
    input int port,
    input longint base,
    input longint cycle_ns,
    input int count,
    input int check
  );
  import "DPI-C" function void tb_maybe_ingress(
    input int port,
    input int on
  );
  import "DPI-C" function longint tb_no_cell(input int port);
  import "DPI-C" function void tb_mdl_rcvy(
    input int index,
    input int match,
    input int history,
    input int take_no_seq
  );
  import "DPI-C" function longint tb_mdl_rcvy_counter(
    input int index,
    input int counter
  );
  import "DPI-C" function void tb_gen_errors(
    input int port,
    input int percent
  );
  import "DPI-C" function void tb_gate_hold(
    input int port,
    input longint from_ns,
    input longint to_ns
  );
  import "DPI-C" function void tb_gate_entry(
    input int port,
    input int index,
    input int states,
    input longint interval
  );

  // Cycles of one byte time, 0.8 ns at 2.353 ns a cycle
  localparam real BYTE_CYCLES = 0.8 / 2.353;
  localparam int LATENCY_LIMIT = 128;

  class fl_tsn_tests extends fl_tsn_env;

    function new(virtual fl_tsn_tb_if vif, int seed);
      super.new(vif, seed);
    endfunction

    // HELPERS
    // Waits for room in a partner's queue, then queues an express frame
    task automatic send(int port, int handle);
      while (tb_queue_free(port) < 8) wait_cycles(8);
      tb_send_express(port, handle);
    endtask

    task automatic send_pre(int port, int handle, int cut_a = 0, int cut_b = 0);
      int len = tb_frame_len(handle);
      while (tb_queue_free(port) < 8) wait_cycles(8);
      if (cut_a <= 0 || cut_a >= len) begin
        tb_send_fragment(port, handle, 0, len);
      end else if (cut_b <= cut_a || cut_b >= len) begin
        tb_send_fragment(port, handle, 0, cut_a);
        tb_send_fragment(port, handle, cut_a, len);
      end else begin
        tb_send_fragment(port, handle, 0, cut_a);
        tb_send_fragment(port, handle, cut_a, cut_b);
        tb_send_fragment(port, handle, cut_b, len);
      end
    endtask

    function automatic int frame(int port, int len_fcs, longint da, int vlan = 0, int pcp = 0,
                                 int vid = 1, int rtag = 0, int seq = 0);
      return tb_frame(port, len_fcs, da, 64'h0200_0000_0010 | longint'(port << 8), vlan, pcp, vid,
                      rtag, seq);
    endfunction

    // Lengths with FCS, weighted to both ends
    function automatic int random_len();
      case ($urandom_range(
          0, 5
      ))
        0: return $urandom_range(64, 72);
        1: return $urandom_range(1500, 1528);
        default: return $urandom_range(64, 1528);
      endcase
    endfunction

    task automatic start();
      reset();
      wait_cycles(4);
    endtask

    // Preemption active on a port with verification off
    task automatic preempt_on(int port, int classes, int add_frag, bit verify_off = 1);
      tc_preempt(port, classes);
      port_set(port, 1, 1, verify_off, 1, add_frag);
      tb_expect_mm(port, 1, classes, add_frag);
    endtask

    task automatic wait_verify(int port, int state, int limit);
      int v, link;
      bit active;
      longint deadline = cycle() + limit;
      do begin
        wait_cycles(64);
        port_status(port, v, active, link);
      end while (v != state && cycle() < deadline);
      if (v != state) error($sformatf("port %0d verify state %0d, expected %0d", port, v, state));
    endtask

    `include "fl_tsn_tests_rx.svh"

    // TESTS
    task automatic run(string test);
      if (test == "throughput_mix" || test == "throughput_preempt" || test == "throughput_rtag")
        max_ticks = 900000;
      case (test)
        "selftest": t_selftest();
        "regs_reset": t_regs_reset();
        "regs_access": t_regs_access();
        "rx_fragment_offsets": t_rx_fragment_offsets();
        "express_unicast": t_express_unicast();
        "express_multicast": t_express_multicast();
        "vlan_flood": t_vlan_flood();
        "vlan_priority": t_vlan_priority();
        "fdb_full_bucket": t_fdb_full_bucket();
        "fdb_delete_traffic": t_fdb_delete_traffic();
        "rx_errors": t_rx_errors();
        "rx_errors_reassembly": t_rx_errors_reassembly();
        "preamble_control": t_preamble_control();
        "start_lanes": t_start_lanes();
        "rx_preempted": t_rx_preempted(64);
        "rx_preempted_short": t_rx_preempted(1);
        "rx_pmac_off": t_rx_pmac_off();
        "link_fault_rx": t_link_fault_rx();
        "link_fault_tx": t_link_fault_tx();
        "preempt_frag0": t_preempt(0);
        "preempt_frag1": t_preempt(1);
        "preempt_frag2": t_preempt(2);
        "preempt_frag3": t_preempt(3);
        "verify_ok": t_verify(1);
        "verify_fail": t_verify(0);
        "verify_off": t_verify_off();
        "respond": t_respond();
        "n1_disable": t_n1_disable();
        "n1_verify_restart": t_n1_verify_restart();
        "n1_link_fault": t_n1_link_fault();
        "quota_flood": t_quota_flood();
        "quota_ingress": t_quota_ingress();
        "rtag_edit": t_rtag_edit();
        "frer_vector": t_frer(0);
        "frer_match": t_frer(1);
        "max_sdu": t_max_sdu();
        "reset_mid_traffic": t_reset_mid_traffic();
        "throughput_64": t_throughput(64);
        "throughput_65": t_throughput(65);
        "throughput_66": t_throughput(66);
        "throughput_67": t_throughput(67);
        "throughput_128": t_throughput(128);
        "throughput_256": t_throughput(256);
        "throughput_512": t_throughput(512);
        "throughput_1024": t_throughput(1024);
        "throughput_1528": t_throughput(1528);
        "throughput_mix": t_throughput(0);
        "throughput_preempt": t_throughput_preempt();
        "throughput_rtag": t_throughput_rtag();
        "latency": t_latency();
        "gate_window": t_gate_window();
        "gate_closed": t_gate_closed();
        "gate_hold": t_gate_hold();
        "express_wait": t_express_wait(1);
        "express_wait_off": t_express_wait(0);
        "rx_short_fcs": t_rx_short_fcs();
        "verify_rx_off": t_verify_rx_off();
        "order_stop_disable": t_order_stop(ORDER_STOP_DISABLE);
        "order_stop_verify": t_order_stop(ORDER_STOP_VERIFY);
        "order_stop_link": t_order_stop(ORDER_STOP_LINK);
        "order_start": t_order_start();
        "order_tc_preempt": t_order_tc_preempt();
        default:
        if (test.substr(0, 10) == "random_mix_")
          t_random_mix(test.substr(11, test.len() - 1).atoi());
        else if (test.substr(0, 12) == "order_random_")
          t_order_random(test.substr(13, test.len() - 1).atoi());
        else error($sformatf("unknown test %s", test));
      endcase
    endtask

    // The link partner, CRC and receiver model looped onto themselves
    task automatic t_selftest();
      int n = tb_selftest();
      if (n) error($sformatf("link partner self-test: %0d errors", n));
      wait_cycles(8);
    endtask

    // Reset values, an access in the first cycle after reset, unmapped addresses
    task automatic t_regs_reset();
      int value;
      bit err;
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (8) @(negedge vif.clk);
      vif.rst_n = 1;
      apb(0, tb_addr("ID", 0, 0), 0, 0, value, err);
      if (value != 32'h464C5453 || err)
        error($sformatf("ID 0x%08h in the first cycle after reset", value));
      rd("VERSION", 0, 0, value);
      if (value != 32'h1) error($sformatf("VERSION 0x%08h", value));
      rd("TICK_DIV", 0, 0, value);
      if (value != 424) error($sformatf("TICK_DIV %0d", value));
      rd("FREE_CELLS", 0, 0, value);
      if (value != CELLS) error($sformatf("FREE_CELLS %0d after reset", value));
      for (int p = 0; p < PORTS; p++) begin
        rd("PORT_CTRL", p, 0, value);
        if (value != 32'h309) error($sformatf("port %0d PORT_CTRL 0x%08h", p, value));
        rd("PORT_VLAN", p, 0, value);
        if (value != 1) error($sformatf("port %0d PORT_VLAN 0x%08h", p, value));
        rd("PCP_TC", p, 0, value);
        if (value != 32'h76543210) error($sformatf("port %0d PCP_MAP 0x%08h", p, value));
        rd("MAX_SDU", p, 7, value);
        if (value != 1524) error($sformatf("port %0d MAX_SDU(7) %0d", p, value));
        rd("OUT_QUOTA", p, 3, value);
        if (value != 2048) error($sformatf("port %0d OUT_QUOTA(3) %0d", p, value));
        rd("RX_FRAMES", p, 0, value);
        if (value != 0) error($sformatf("port %0d RX_FRAMES %0d after reset", p, value));
      end
      apb(0, 16'h0F00, 0, 0, value, err);
      if (!err || value != 0) error("unmapped read not answered with an error and zero");
      apb(1, tb_addr("ID", 0, 0), 32'h1234, 4'hF, value, err);
      if (!err) error("write to ID not answered with an error");
      apb(0, tb_addr("ID", 0, 0) + 2, 0, 0, value, err);
      if (!err) error("unaligned read not answered with an error");

      // write and read back in the first cycle after a second reset
      wr("TC_PREEMPT", 3, 0, 8'h5A);
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (4) @(negedge vif.clk);
      vif.rst_n = 1;
      apb(1, tb_addr("TC_PREEMPT", 2, 0), 8'hC3, 4'hF, value, err);
      if (err) error("write in the first cycle after reset answered with an error");
      rd("TC_PREEMPT", 2, 0, value);
      if (value != 8'hC3)
        error($sformatf("TC_PREEMPT(2) 0x%02h after the first-cycle write", value));
      rd("TC_PREEMPT", 3, 0, value);
      if (value != 0) error($sformatf("TC_PREEMPT(3) 0x%02h not reset", value));
    endtask

    // Preempted input frames cut at frame offsets that are and are not multiples of 8
    task automatic t_rx_fragment_offsets();
      int cuts[6][3] = '{
          '{200, 400, 0},
          '{203, 0, 0},
          '{100, 300, 500},
          '{64, 128, 0},
          '{61, 500, 0},
          '{300, 303, 0}
      };
      start();
      basic_setup();
      for (int k = 0; k < 12; k++) begin
        int p = k % PORTS;
        int h = frame(p, 800, station((p + 1) % PORTS));
        int from = 0;
        for (int c = 0; c < 3 && cuts[k%6][c] != 0; c++) begin
          tb_send_fragment(p, h, from, cuts[k%6][c]);
          if (k >= 6) tb_send_express(p, frame(p, 64, station((p + 2) % PORTS)));
          from = cuts[k%6][c];
        end
        tb_send_fragment(p, h, from, 796);
        wait_cycles(400);
      end
      finish_traffic();
    endtask

    // Read-write fields, byte strobes, counter clears, window errors
    task automatic t_regs_access();
      int value;
      bit err;
      start();
      for (int p = 0; p < PORTS; p++) begin
        int v = $urandom();
        wr("PORT_VLAN", p, 0, v);
        rd("PORT_VLAN", p, 0, value);
        if (value != (v & 32'h0000_EFFF))
          error($sformatf("port %0d PORT_VLAN 0x%08h after writing 0x%08h", p, value, v));
        write(tb_addr("PCP_TC", p, 0), 32'hFFFF_FFFF, 4'b0100);
        rd("PCP_TC", p, 0, value);
        if (value != 32'h7677_3210)
          error($sformatf("port %0d PCP_MAP 0x%08h after a byte write", p, value));
        wr("MAX_SDU", p, p, 32'hFFFF_FFFF);
        rd("MAX_SDU", p, p, value);
        if (value != 32'h7FF) error($sformatf("port %0d MAX_SDU 0x%08h", p, value));
        wr("MAX_SDU", p, p, 1524);
        wr("PCP_TC", p, 0, 32'h7654_3210);
        port_vlan(p, 1, 0);
      end

      // counters count, a write clears one, CLEAR_COUNTERS clears all
      basic_setup();
      for (int k = 0; k < 16; k++) send(k % PORTS, frame(k % PORTS, 100, station((k + 1) % PORTS)));
      drain();
      rd("RX_FRAMES", 3, 0, value);
      if (value != 2) error($sformatf("port 3 RX_FRAMES %0d, expected 2", value));
      wr("RX_FRAMES", 3, 0, 0);
      rd("RX_FRAMES", 3, 0, value);
      if (value != 0) error("RX_FRAMES not cleared by a write");
      rd("TX_OCTETS", 3, 0, value);
      if (value != 200) error($sformatf("port 3 TX_OCTETS %0d, expected 200", value));
      wr("CTRL", 0, 0, 1);
      for (int p = 0; p < PORTS; p++) begin
        rd("TX_FRAMES", p, 0, value);
        if (value != 0) error($sformatf("port %0d TX_FRAMES %0d after CLEAR_COUNTERS", p, value));
      end
      rd("CTRL", 0, 0, value);
      if (value != 0) error("CTRL does not read zero");

      // window: an unknown table is refused with an error
      wr("TBL_SELECT", 0, 0, 7);
      apb(1, tb_addr("TBL_GO", 0, 0), 1, 4'hF, value, err);
      if (!err) error("TBL_GO with table 7 not answered with an error");
      wr("TBL_SELECT", 0, 0, 0);

      // interrupt cause write-one-to-clear and mask
      rd("IRQ_CAUSE0", 0, 0, value);
      if (value != 0) error($sformatf("IRQ_CAUSE0 0x%08h with nothing pending", value));
      rd("FREE_CELLS", 0, 0, value);
      if (value != CELLS) error($sformatf("FREE_CELLS %0d", value));
    endtask

    // Unicast between every pair of ports, random lengths
    task automatic t_express_unicast();
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        for (int d = 0; d < PORTS; d++) tb_gen_da(p, d, station(d));
        tb_gen(p, 40, 64, 1528, p % 2, 1, 8'hFF, 0, 0);
      end
      finish_traffic();
    endtask

    // Group entries with several ports, broadcast flooded
    task automatic t_express_multicast();
      start();
      basic_setup();
      fdb_insert(1, 64'h0100_5E00_0001, 8'b0101_0110);
      fdb_insert(1, 64'h0100_5E00_0002, 8'hFF);
      fdb_insert(1, 64'h0300_0000_0003, 8'b1000_0001);
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_da(p, 0, 64'h0100_5E00_0001);
        tb_gen_da(p, 1, 64'h0100_5E00_0002);
        tb_gen_da(p, 2, 64'h0300_0000_0003);
        tb_gen_da(p, 3, 64'hFFFF_FFFF_FFFF);
        tb_gen_da(p, 4, station((p + 3) % PORTS));
        tb_gen(p, 24, 64, 600, 0, 1, 8'hFF, 0, 0);
      end
      finish_traffic();
    endtask

    // VLAN membership, flooding and dropping unknowns, disabled ports, empty masks
    task automatic t_vlan_flood();
      int vids[4] = '{10, 20, 30, 40};
      start();
      vlan(10, 8'h0F, 1);
      vlan(20, 8'hF0, 0);
      vlan(30, 8'h33, 1);
      vlan(40, 8'hFF, 0);
      for (int p = 0; p < PORTS; p++) begin
        fdb_insert(10, station(p), 1 << p);
        fdb_insert(20, station(p), 1 << p);
        fdb_insert(40, station(p), 8'hFF);
        port_vlan(p, vids[p%4], p % 8);
      end
      fdb_insert(30, station(0), 8'h01);
      port_set(5, 0);
      for (int k = 0; k < 300; k++) begin
        int p = $urandom_range(0, PORTS - 1);
        int vid = vids[$urandom_range(0, 3)];
        longint da = $urandom_range(0, 3) == 0 ? 64'h0200_0000_BEEF : station($urandom_range(0, 7));
        int with_tag = $urandom_range(0, 2) != 0;
        send(p, frame(p, $urandom_range(64, 300), da, with_tag, $urandom_range(0, 7), vid));
      end
      finish_traffic();
    endtask

    // Priority tags and untagged frames take the port's VID, PCP selects the class
    task automatic t_vlan_priority();
      start();
      basic_setup(7);
      vlan(1, 8'hFF, 1);
      for (int p = 0; p < PORTS; p++) begin
        port_vlan(p, 7, p);
        pcp_map(p, 32'h0123_4567);
        fdb_insert(1, station(p), 1 << p);
      end
      for (int k = 0; k < 200; k++) begin
        int p = $urandom_range(0, PORTS - 1);
        int d = (p + $urandom_range(1, 7)) % PORTS;
        case (k % 3)
          0: send(p, frame(p, random_len(), station(d), 0));
          1: send(p, frame(p, random_len(), station(d), 1, $urandom_range(0, 7), 0));
          default: send(p, frame(p, random_len(), station(d), 1, $urandom_range(0, 7), 1));
        endcase
      end
      finish_traffic();
    endtask

    // Five keys of one bucket: the fifth is refused deadline one is deleted
    function automatic longint bucket_key(int k);
      return 64'h0A00_0055_0000 ^ longint'(k) ^ (longint'(k) << 10);
    endfunction

    task automatic t_fdb_full_bucket();
      bit [127:0] result;
      start();
      vlan(3, 8'hFF, 0);
      for (int k = 0; k < 5; k++)
        if (tb_mdl_bucket(3, bucket_key(k)) != tb_mdl_bucket(3, bucket_key(0)))
          error("bucket keys do not share a bucket");
      for (int k = 0; k < 5; k++) fdb_insert(3, bucket_key(k), 1 << (k + 1));
      fdb_insert(3, bucket_key(2), 8'h80);
      fdb_command(FDB_LOOKUP, 3, bucket_key(4), 0, 0, 0, result);
      if (result[79]) error("lookup found the key a full bucket refused");
      fdb_command(FDB_LOOKUP, 3, bucket_key(2), 0, 0, 0, result);
      if (!result[79] || result[67:60] != 8'h80) error("lookup of an updated key");
      fdb_delete(3, bucket_key(1));
      fdb_delete(3, bucket_key(1));
      fdb_insert(3, bucket_key(4), 1 << 5);
      fdb_command(FDB_LOOKUP, 3, bucket_key(4), 0, 0, 0, result);
      if (!result[79] || result[81:80] != 2'd1)
        error($sformatf("re-inserted key in way %0d, expected the freed way 1", result[81:80]));
      for (int w = 0; w < 4; w++) begin
        int key_of_way[4] = '{0, 4, 2, 3};
        bit [127:0] word = '0;
        bit refused;
        word[81:80] = 2'(FDB_READ_WAY);
        table_access(TBL_FDB, (tb_mdl_bucket(3, bucket_key(0)) << 2) | w, 1, word, result, refused);
        table_access(TBL_FDB, 0, 0, word, result, refused);
        if (!result[79] || result[47:0] != bucket_key(key_of_way[w]) || result[59:48] != 3)
          error($sformatf(
                "FDB way %0d holds %012h valid %0b, expected key %0d",
                w,
                result[47:0],
                result[79],
                key_of_way[w]
                ));
      end

      // frames to every key: known keys forwarded, the refused key dropped as unknown
      fdb_insert(3, bucket_key(5), 8'h01);
      for (int k = 0; k < 60; k++) begin
        int key = k % 6;
        send(0, frame(0, $urandom_range(64, 200), bucket_key(key), 1, 0, 3));
      end
      finish_traffic();
    endtask

    // Deletes and inserts in a bucket while frames to its other keys flow
    task automatic t_fdb_delete_traffic();
      start();
      basic_setup();
      vlan(3, 8'hFF, 0);
      for (int k = 0; k < 4; k++) fdb_insert(3, bucket_key(k), 1 << (k + 2));
      for (int p = 0; p < 2; p++) begin
        tb_gen_da(p, 0, bucket_key(0));
        tb_gen_da(p, 1, bucket_key(1));
        tb_gen(p, 150, 64, 400, 1, 3, 1, 0, 0);
      end
      for (int round = 0; round < 6; round++) begin
        fdb_delete(3, bucket_key(2 + round % 2));
        fdb_insert(3, bucket_key(10 + round), 8'h40);
        fdb_insert(3, bucket_key(2 + round % 2), 1 << (2 + round % 2));
        fdb_delete(3, bucket_key(10 + round));
        wait_cycles(300);
      end
      finish_traffic();
    endtask

    // Every receive error of an express or single-mPacket frame, between good frames
    task automatic t_rx_errors();
      int h;
      start();
      basic_setup();
      for (int round = 0; round < 2; round++) begin
        for (int kind = 0; kind < 9; kind++) begin
          int p = (kind + round) % PORTS;
          int d = (p + 1) % PORTS;
          send(p, frame(p, random_len(), station(d)));
          case (kind)
            0: begin  // bad FCS
              send(p, frame(p, random_len(), station(d)));
              tb_inject(p, INJ_FCS, 0);
            end
            1: begin  // runt with a good FCS
              send(p, frame(p, $urandom_range(24, 63), station(d)));
            end
            2: begin  // oversize
              send(p, frame(p, $urandom_range(1529, 1600), station(d)));
            end
            3: begin  // /E/ inside a frame, on a byte whose value is the error code
              h = frame(p, 300, station(d));
              tb_frame_byte(h, 100, 8'hFE);
              send(p, h);
              tb_inject(p, INJ_XGMII, 100);
            end
            4: begin  // bad SMD
              send(p, frame(p, 100, station(d)));
              tb_inject(p, INJ_SMD, 8'h33);
            end
            5: begin  // preemptable start frame with a bad FCS
              send_pre(p, frame(p, 200, station(d)));
              tb_inject(p, INJ_FCS, 0);
            end
            6: begin  // frame ended early by /E/ /T/
              send(p, frame(p, 400, station(d)));
              tb_inject(p, INJ_CUT, 150);
            end
            7: begin  // verify with a bad mCRC and a short respond
              tb_send_verify(p, 0);
              tb_inject(p, INJ_FCS, 0);
            end
            default: begin  // runt of a few bytes after the SMD
              send(p, frame(p, 24, station(d)));
              tb_inject(p, INJ_CUT, 6);
            end
          endcase
          send(p, frame(p, random_len(), station(d)));
        end
      end
      finish_traffic();
    endtask

    // DROP(XGMII_ERR), DROP(SMD), MM_SMD_ERR and RX_FRAMES of a port
    task automatic preamble_counts(int port, output int value[4]);
      rd("DROP", port, 5, value[0]);
      rd("DROP", port, 6, value[1]);
      rd("MM_SMD_ERR", port, 0, value[2]);
      rd("RX_FRAMES", port, 0, value[3]);
    endtask

    // A control character in place of one of the six 0x55 of an express mPacket, started in lane
    // 0 and in lane 4. The fault is at that byte, ahead of the SMD, so only XGMII_ERR may count.
    // A second /S/ is placed at preamble byte 4, which falls in lane 4 after a lane-0 start and in
    // lane 0 of the next word after a lane-4 start, the only lanes a start may take.
    task automatic t_preamble_control();
      int chars[3] = '{8'hFE, 8'h07, 8'hFB};
      string names[3] = '{"/E/", "/I/", "/S/"};
      string counters[4] = '{"DROP(XGMII_ERR)", "DROP(SMD)", "MM_SMD_ERR", "RX_FRAMES"};
      int step[4] = '{1, 0, 0, 1};
      int p = 2;
      int d = 5;
      int core[4];
      int spec[4];
      start();
      basic_setup();
      preamble_counts(p, core);
      spec = core;
      for (int round = 0; round < 36; round++) begin
        int lane = round < 18 ? 0 : 4;
        int kind = round % 3;
        int at = kind == 2 ? 4 : 1 + round % 18 / 3;
        int bad = frame(p, 64, station(d));
        int good = frame(p, random_len(), station(d));
        int value[4];
        bit model_ok = 1;
        string what = $sformatf(
            "lane-%0d start, %s in place of preamble byte %0d", lane, names[kind], at
        );

        while (!tb_sent_all()) wait_cycles(8);
        wait_cycles($urandom_range(8, 20));
        tb_send_express(p, bad);
        tb_inject(p, INJ_PREAMBLE, (chars[kind] << 8) | at);
        if (lane == 4) tb_inject(p, INJ_LANE4, 0);
        send(p, good);
        drain(20000, 100);

        // The core is judged on this case alone, so that one fault does not repeat in every
        // later case. The model must follow the specification throughout.
        preamble_counts(p, value);
        for (int i = 0; i < 4; i++) begin
          if (value[i] != core[i] + step[i])
            error($sformatf(
                  "%s: %s %0d, expected %0d", what, counters[i], value[i], core[i] + step[i]));
          core[i] = value[i];
          spec[i] += step[i];
        end
        if (tb_expect(p, EX_DROP + 5) != spec[0]) model_ok = 0;
        if (tb_expect(p, EX_DROP + 6) != spec[1]) model_ok = 0;
        if (tb_expect(p, EX_MM + 2) != spec[2]) model_ok = 0;
        if (tb_expect(p, EX_RX_FRAMES) != spec[3]) model_ok = 0;
        if (!model_ok)
          error($sformatf("%s: model counts XGMII_ERR %0d, SMD %0d, MM_SMD_ERR %0d, RX_FRAMES %0d",
                          what, tb_expect(p, EX_DROP + 5), tb_expect(p, EX_DROP + 6),
                          tb_expect(p, EX_MM + 2), tb_expect(p, EX_RX_FRAMES)));
        if (tb_frame_model(bad) >= 0) error($sformatf("%s: the model received the frame", what));
        if (!((tb_frame_delivered(good) >> d) & 1))
          error($sformatf("the frame after the %s never left", what));
      end
      finish_traffic();
    endtask

    // RAW LANES
    // /S/ in a lane, six 0x55 and SMD-E
    task automatic raw_start(int port, int lane);
      tb_raw_idle(port, lane);
      tb_raw(port, XG_START, 1);
      repeat (6) tb_raw(port, 8'h55, 0);
      tb_raw(port, SMD_E, 0);
    endtask

    // Length with FCS of an express frame, 64 to 199 bytes, that puts its /T/ in a lane
    function automatic int len_to_end(int start_lane, int end_lane);
      return 8 * $urandom_range(8, 24) + ((end_lane - start_lane) & 7);
    endfunction

    function automatic void raw_at(int port, int lane, string what);
      int placed = tb_raw_lane(port);
      if (placed != lane)
        error($sformatf("%s: bench placed lane %0d, meant %0d", what, placed, lane));
    endfunction

    // RECEIVE COUNTERS
    // RX_FRAMES, RX_OCTETS, DROP(1) to DROP(18), MM_ASSY_OK, MM_ASSY_ERR, MM_SMD_ERR, MM_FRAG_RX
    localparam int RX_COUNTS = 24;

    function automatic string rx_count_name(int i);
      string mm[4] = '{"MM_ASSY_OK", "MM_ASSY_ERR", "MM_SMD_ERR", "MM_FRAG_RX"};
      if (i == 0) return "RX_FRAMES";
      if (i == 1) return "RX_OCTETS";
      if (i < 20) return $sformatf("DROP(%0d)", i - 1);
      return mm[i-20];
    endfunction

    task automatic rx_counts(int port, output longint core[RX_COUNTS],
                             output longint model[RX_COUNTS]);
      int value;
      string mm[4] = '{"MM_ASSY_OK", "MM_ASSY_ERR", "MM_SMD_ERR", "MM_FRAG_RX"};
      rd("RX_FRAMES", port, 0, value);
      core[0] = longint'(unsigned'(value));
      rd("RX_OCTETS", port, 0, value);
      core[1] = longint'(unsigned'(value));
      for (int r = 1; r <= 18; r++) begin
        rd("DROP", port, r, value);
        core[1+r] = longint'(unsigned'(value));
      end
      for (int m = 0; m < 4; m++) begin
        rd(mm[m], port, 0, value);
        core[20+m] = longint'(unsigned'(value));
      end
      model[0] = tb_expect(port, EX_RX_FRAMES);
      model[1] = tb_expect(port, EX_RX_OCTETS);
      for (int r = 1; r <= 18; r++) model[1+r] = tb_expect(port, EX_DROP + r);
      for (int m = 0; m < 4; m++) model[20+m] = tb_expect(port, EX_MM + m);
    endtask

    // One case of start_lanes: the counters moved as the specification says, in the core and in
    // the model, the frames received left by their port and the others were never received
    task automatic start_case_check(int port, int dest, string what, int received[$], int lost[$],
                                    int xgmii, longint core_before[RX_COUNTS],
                                    longint model_before[RX_COUNTS]);
      longint core [RX_COUNTS];
      longint model[RX_COUNTS];
      longint want [RX_COUNTS];
      foreach (want[i]) want[i] = 0;
      foreach (received[k]) begin
        want[0]++;
        want[1] += tb_frame_len(received[k]) + 4;
      end
      want[1+5] = xgmii;

      rx_counts(port, core, model);
      for (int i = 0; i < RX_COUNTS; i++) begin
        string  name = rx_count_name(i);
        longint moved = core[i] - core_before[i];
        longint model_moved = model[i] - model_before[i];
        if (moved != want[i])
          error($sformatf("%s: %s moved by %0d, expected %0d", what, name, moved, want[i]));
        if (model_moved != want[i])
          error($sformatf(
                "%s: the model moves %s by %0d, expected %0d", what, name, model_moved, want[i]));
      end

      foreach (received[k]) begin
        int bytes = tb_frame_len(received[k]) + 4;
        if (!((tb_frame_delivered(received[k]) >> dest) & 1))
          error($sformatf(
                "%s: frame %0d of %0d bytes never left port %0d", what, received[k], bytes, dest));
      end
      foreach (lost[k])
        if (tb_frame_model(lost[k]) >= 0)
          error($sformatf("%s: the model received frame %0d", what, lost[k]));
    endtask

    // Starts in lane 4, and starts inside or right after an mPacket, laid out lane by lane. Every
    // case is followed by a good frame from the link partner.
    task automatic t_start_lanes();
      string names[6] = '{
          "second /S/ in lane 0 of a lane-4 preamble",
          "/S/ in lane 0 of a lane-4 mPacket",
          "/S/ in lane 4 of a lane-0 mPacket",
          "/S/ in lane 0 of the word after a lane-4 mPacket",
          "/S/ in lane 4 after a lane-0 mPacket",
          "/S/ in lane 0 of the word after a lane-4 mPacket"
      };
      start();
      basic_setup();
      for (int round = 0; round < 4; round++) begin
        for (int kind = 0; kind < 6; kind++) begin
          int p = (2 * round + kind) % PORTS;
          int d = (p + 3) % PORTS;
          int first;
          int second = frame(p, $urandom_range(64, 200), station(d));
          int good = frame(p, random_len(), station(d));
          int lane = kind == 2 || kind == 4 ? 0 : 4;
          int xgmii = 0;
          int received[$];
          int lost[$];
          longint core_before[RX_COUNTS];
          longint model_before[RX_COUNTS];
          int errors_before = errors + tb_errors();
          string what = $sformatf("round %0d, %s", round, names[kind]);

          while (!tb_sent_all()) wait_cycles(8);
          rx_counts(p, core_before, model_before);
          repeat (8 * $urandom_range(0, 2)) tb_raw(p, XG_IDLE, 1);

          case (kind)
            0: begin  // in place of preamble byte 4, SMD-E after it
              first = frame(p, $urandom_range(64, 200), station(d));
              tb_raw_idle(p, 4);
              tb_raw(p, XG_START, 1);
              repeat (3) tb_raw(p, 8'h55, 0);
              raw_at(p, 0, what);
              tb_raw(p, XG_START, 1);
              repeat (2) tb_raw(p, 8'h55, 0);
              tb_raw(p, SMD_E, 0);
              tb_raw_frame(p, first, 0, -1);
              tb_raw(p, XG_TERM, 1);
              lost.push_back(first);
              xgmii = 1;
            end
            1, 2: begin  // a whole good mPacket from the /S/ on
              first = frame(p, $urandom_range(96, 200), station(d));
              raw_start(p, lane);
              tb_raw_frame(p, first, 0, 8 * $urandom_range(2, 10) + 4);
              raw_at(p, 4 - lane, what);
              raw_start(p, 4 - lane);
              tb_raw_frame(p, second, 0, -1);
              tb_raw(p, XG_TERM, 1);
              lost.push_back(first);
              lost.push_back(second);
              xgmii = 1;
            end
            default: begin
              int late = kind == 3;
              int end_lane = (late ? 4 : 0) + round;
              what  = $sformatf("%s, /T/ in lane %0d", what, end_lane);
              first = frame(p, len_to_end(lane, end_lane), station(d));
              raw_start(p, lane);
              tb_raw_frame(p, first, 0, -1);
              raw_at(p, end_lane, what);
              tb_raw(p, XG_TERM, 1);
              raw_start(p, 4 - lane);
              tb_raw_frame(p, second, 0, -1);
              tb_raw(p, XG_TERM, 1);
              received.push_back(first);
              if (late) lost.push_back(second);
              else received.push_back(second);
            end
          endcase
          send(p, good);
          received.push_back(good);
          drain(8000, 100);
          start_case_check(p, d, what, received, lost, xgmii, core_before, model_before);

          // A copy that never left would hold every later drain to its limit, so once reported
          // it is no longer expected.
          if (errors + tb_errors() > errors_before) begin
            $display("start_lanes: case failed, %s", what);
            tb_forget_pending();
          end
        end
      end
      finish_traffic();
    endtask

    // Errors while a preemptable frame is in reassembly
    task automatic t_rx_errors_reassembly();
      start();
      basic_setup();
      for (int kind = 0; kind < 10; kind++) begin
        int p = kind % PORTS;
        int d = (p + 2) % PORTS;
        int h = frame(p, 600, station(d));
        int x = frame(p, 80, station(d));
        while (tb_queue_free(p) < 16) wait_cycles(8);
        tb_send_fragment(p, h, 0, 200);
        case (kind)
          0: begin  // bad mCRC on a continuation, then the rest finds no start
            tb_send_fragment(p, h, 200, 400);
            tb_inject(p, INJ_FCS, 0);
            tb_send_fragment(p, h, 400, 600);
          end
          1: begin  // bad FCS on the last fragment
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_FCS, 0);
          end
          2: begin  // wrong fragment count
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_FRAG_COUNT, 1);
          end
          3: begin  // wrong frame count
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_FRAME_COUNT, 2);
          end
          4: begin  // new start: the older frame is dropped, the new one received
            tb_send_fragment(p, frame(p, 300, station(d)), 0, 300);
          end
          5: begin  // /E/ in a continuation
            tb_frame_byte(h, 300, 8'hFE);
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_XGMII, 100);
          end
          6: begin  // unknown fragment count byte
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_FRAG_CODE, 8'h11);
          end
          7: begin  // express frames between, then a continuation ended early
            tb_send_express(p, x);
            tb_send_fragment(p, h, 200, 600);
            tb_inject(p, INJ_CUT, 100);
          end
          8: begin  // express frame with a bad FCS between two good fragments
            tb_send_express(p, x);
            tb_inject(p, INJ_FCS, 0);
            tb_send_fragment(p, h, 200, 600);
          end
          default: begin  // oversize reassembly
            int big = frame(p, 1600, station(d));
            tb_send_fragment(p, big, 0, 800);
            tb_send_fragment(p, big, 800, 1596);
          end
        endcase
        send(p, frame(p, random_len(), station(d)));
        // continuation with no frame in reassembly
        tb_send_fragment(p, h, 400, 600);
        send(p, frame(p, random_len(), station(d)));
      end
      finish_traffic();
    endtask

    // Preempted input frames with express frames between their fragments
    task automatic t_rx_preempted(int min_cut);
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        for (int d = 0; d < PORTS; d++) tb_gen_da(p, d, station(d));
        tb_gen(p, 40, 64, 1528, 0, 1, 8'hFF, 70, 80);
        tb_gen_options(p, p % 3, min_cut, 0, 0);
      end
      finish_traffic();
    endtask

    // Preemptable SMDs with the receive pMAC disabled
    task automatic t_rx_pmac_off();
      start();
      basic_setup();
      port_set(2, 1, 0, 0, 0);
      tb_gen_da(2, 0, station(4));
      tb_gen(2, 60, 64, 900, 0, 1, 8'hFF, 50, 50);
      tb_gen_options(2, 1, 64, 0, 0);
      finish_traffic();
    endtask

    // Local fault from the partner mid-reassembly: the core answers with remote fault
    task automatic t_link_fault_rx();
      int v, link;
      bit active;
      start();
      basic_setup();
      for (int round = 0; round < 3; round++) begin
        int h = frame(1, 900, station(2));
        send(1, frame(1, 200, station(2)));
        tb_send_fragment(1, h, 0, 400);
        while (!tb_sent_all()) wait_cycles(8);
        wait_cycles(40);
        tb_fault(1, 1);
        wait_cycles(300);
        port_status(1, v, active, link);
        if (link != 1) error($sformatf("port 1 link state %0d during local fault", link));
        if (tb_seen(1, 4) != 2)
          error("port 1 does not send remote fault while its receiver is in local fault");
        tb_fault(1, 0);
        wait_cycles(100);
        port_status(1, v, active, link);
        if (link != 0) error($sformatf("port 1 link state %0d after the fault", link));
        // the rest of the frame finds no start
        tb_send_fragment(1, h, 400, 900);
        send(1, frame(1, 300, station(2)));
      end
      finish_traffic();
    endtask

    // Remote fault from the partner: the core sends idle, frames stay queued
    task automatic t_link_fault_tx();
      start();
      basic_setup();
      tb_tolerate(3, 1, 0);
      tb_gen_da(0, 0, station(3));
      tb_gen(0, 40, 1000, 1528, 0, 1, 1, 0, 0);
      wait_cycles(3000);
      tb_fault(3, 2);
      wait_cycles(6000);
      if (tb_seen(3, 4) != 0) error("port 3 sent fault ordered sets in remote fault");
      tb_fault(3, 1);
      wait_cycles(3000);
      tb_fault(3, 0);
      finish_traffic(200000);
      tb_tolerate(3, 0, 0);
      if (tb_seen(3, 13) > 2) error($sformatf("port 3 cut %0d frames", tb_seen(3, 13)));
    endtask

    // The core's transmitter preempts at legal points, checked by its link partner
    task automatic t_preempt(int add_frag);
      start();
      basic_setup();
      preempt_on(0, 8'h0F, add_frag);
      pcp_map(1, 32'h7654_3210);
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 40, 300, 1528, 0, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 150, 64, 128, 1, 1, 8'h80, 0, 0);
      tb_gen_options(2, 0, 1, 0, 2000);
      tb_gen_da(3, 0, station(0));
      tb_gen(3, 20, 1400, 1528, 1, 1, 8'h02, 0, 0);
      finish_traffic(200000);
      if (tb_seen(0, 10) == 0) error("no frame was preempted");
      if (tb_seen(0, 18) < 3) error("no frame was preempted more than once");
      $display("port 0: %0d continuations sent, at most %0d mPackets a frame", tb_seen(0, 10),
               tb_seen(0, 18));
    endtask

    // Verification against a partner that responds, or that never does
    task automatic t_verify(bit respond);
      int value;
      start();
      basic_setup();
      wr("TICK_DIV", 0, 0, 9);
      wr("MM_VERIFY_TIME", 0, 0, 100);
      wr("IRQ_MASK0", 0, 0, 32'h0000_0101);
      tb_respond_enable(0, int'(respond));
      tc_preempt(0, 8'h01);
      port_set(0, 1, 1, 0, 1, 0, 3);
      tb_expect_mm(0, -1, 8'h01, 0);
      wait_verify(0, respond ? VERIFY_SUCCEEDED : VERIFY_FAILED, 20000);
      rd("IRQ_CAUSE0", 0, 0, value);
      if (respond && !value[0]) error("VERIFY_OK cause not set");
      if (!respond && !value[8]) error("VERIFY_FAIL cause not set");
      if (vif.s_irq !== 1'b1) error("o_irq low with a masked-in cause set");
      wr("IRQ_CAUSE0", 0, 0, value);
      wait_cycles(4);
      if (vif.s_irq !== 1'b0) error("o_irq high after the causes were cleared");
      if (!respond && tb_seen(0, 2) != 3)
        error($sformatf("%0d verify mPackets sent, the limit is 3", tb_seen(0, 2)));
      tb_expect_mm(0, respond ? 1 : 0, 8'h01, 0);
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 40, 200, 1528, 0, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 80, 64, 64, 1, 1, 8'h80, 0, 0);
      tb_gen_options(2, 0, 1, 0, int'(cycle()) + 1000);
      tb_gap_extra(2, 600);
      finish_traffic();
      if (respond && tb_seen(0, 10) == 0) error("no preemption after verification succeeded");
    endtask

    task automatic t_verify_off();
      int v, link;
      bit active;
      start();
      basic_setup();
      preempt_on(0, 8'h01, 0);
      wait_cycles(100);
      port_status(0, v, active, link);
      if (v != VERIFY_DISABLED || !active)
        error($sformatf("verify state %0d active %0b with verification off", v, active));
      if (tb_seen(0, 2) != 0) error("verify mPacket sent with verification off");
      port_set(0, 1, 0, 0, 1, 0);
      tb_expect_mm(0, 0, 8'h01, 0);
      wait_cycles(100);
      port_status(0, v, active, link);
      if (v != VERIFY_DISABLED || active) error("preemption active with MM_ENABLE clear");
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 30, 200, 1528, 0, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 60, 64, 64, 1, 1, 8'h80, 0, 0);
      finish_traffic();
    endtask

    // The core answers the partner's verify with one respond
    task automatic t_respond();
      start();
      basic_setup();
      for (int k = 0; k < 3; k++) begin
        tb_send_verify(4, 0);
        wait_cycles(400);
      end
      if (tb_seen(4, 3) != 3)
        error($sformatf("%0d responds to three verify mPackets", tb_seen(4, 3)));
      port_set(4, 1, 0, 0, 0);
      tb_send_verify(4, 0);
      wait_cycles(400);
      if (tb_seen(4, 3) != 3) error("respond sent with the receive pMAC disabled");
      finish_traffic();
    endtask

    // A long preemptable frame preempted, then preemption is switched off mid-frame
    task automatic preempted_frame_setup();
      start();
      basic_setup();
      preempt_on(0, 8'h01, 0);
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 8, 1528, 1528, 0, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 60, 64, 64, 1, 1, 8'h80, 0, 0);
      tb_gen_options(2, 0, 1, 0, 3000);
    endtask

    // Until the partner holds a preempted frame of the core in reassembly
    task automatic wait_half_sent(int port);
      longint deadline = cycle() + 60000;
      while (tb_seen(port, 17) == 0 && cycle() < deadline) wait_cycles(1);
      if (tb_seen(port, 17) == 0) error("no preempted frame half sent");
    endtask

    task automatic t_n1_disable();
      preempted_frame_setup();
      wait_half_sent(0);
      tb_expect_mm(0, -1, 8'h01, 0);
      port_set(0, 1, 0, 0, 1, 0);
      finish_traffic();
    endtask

    task automatic t_n1_verify_restart();
      preempted_frame_setup();
      wr("TICK_DIV", 0, 0, 9);
      wr("MM_VERIFY_TIME", 0, 0, 50);
      port_set(0, 1, 1, 0, 1, 0, 2);
      tb_expect_mm(0, -1, 8'h01, 0);
      wait_verify(0, VERIFY_SUCCEEDED, 20000);
      wait_half_sent(0);
      // restart verification against a partner that no longer answers
      tb_respond_enable(0, 0);
      port_set(0, 1, 1, 1, 1, 0, 2);
      port_set(0, 1, 1, 0, 1, 0, 2);
      wait_verify(0, VERIFY_FAILED, 40000);
      finish_traffic();
    endtask

    task automatic t_n1_link_fault();
      preempted_frame_setup();
      tb_tolerate(0, 1, 0);
      wait_half_sent(0);
      tb_fault(0, 1);
      wait_cycles(2000);
      tb_fault(0, 0);
      finish_traffic();
      tb_tolerate(0, 0, 0);
      if (tb_seen(0, 17) != 0) error("partner still reassembling after the traffic");
    endtask

    // Seven ports flood class 0 of one output, class 7 keeps its own quota
    task automatic t_quota_flood();
      start();
      basic_setup();
      out_quota(0, 0, 96);
      tb_maybe_classes(0, 8'h01);
      for (int p = 1; p < PORTS; p++) begin
        tb_gen_da(p, 0, station(0));
        tb_gen(p, 60, 64, 1528, 1, 1, p == 1 ? 8'h81 : 8'h01, 0, 0);
      end
      finish_traffic(300000);
      if (tb_missed(0) == 0) error("no class 0 copy was dropped by the quota");
      $display("port 0: %0d class 0 copies dropped by quota", tb_missed(0));
    endtask

    // One port floods one class past its ingress quota; another port's class loses nothing
    task automatic t_quota_ingress();
      start();
      basic_setup();
      in_quota(1, 48);
      tb_maybe_ingress(1, 1);
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 80, 1000, 1528, 1, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 80, 1000, 1528, 1, 1, 8'h08, 0, 0);
      tb_gen_da(3, 0, station(4));
      tb_gen(3, 80, 64, 1528, 1, 1, 8'h01, 0, 0);
      finish_traffic(300000);
      if (tb_no_cell(1) == 0) error("port 1 never ran out of its ingress quota");
      $display("port 1: %0d frames dropped for want of cells", tb_no_cell(1));
    endtask

    // R-TAG insertion, removal with padding, and sequence generation
    task automatic t_rtag_edit();
      start();
      basic_setup();
      // stream 5: remove on port 2, insert on port 3, keep on port 4
      fdb_insert(1, 64'h0100_0000_0505, 8'b0001_1100, 1, 5);
      stream(5, 0, 0, 0, 0, (2 << 4) | (1 << 6));
      // stream 6: generator 9, insert on port 5 and 6
      fdb_insert(1, 64'h0100_0000_0606, 8'b0110_0000, 1, 6);
      seqgen(9, 16'hFFF0);
      stream(6, 1, 9, 0, 0, (1 << 10) | (1 << 12));
      stream(7, 1, 1, 1, 1, 0, 1);
      for (int k = 0; k < 80; k++) begin
        int rt = k % 2;
        int len = k < 20 ? $urandom_range(64, 70) : random_len();
        if (k % 4 < 2) send(0, frame(0, len, 64'h0100_0000_0505, k % 3 == 0, 0, 1, rt, k));
        else send(1, frame(1, len, 64'h0100_0000_0606, k % 3 == 0, 0, 1, rt, k));
      end
      finish_traffic();
    endtask

    // One copy of a stream's frame from each of two paths, one at a time so that the commit
    // order is the sending order
    task automatic frer_send(int port, int seq, bit rtag = 1);
      send(port, frame(port, $urandom_range(64, 300), 64'h0100_0000_0F0F, 1, 0, 1, int'(rtag), seq
           ));
      while (!tb_sent_all() || tb_pending() != 0) wait_cycles(8);
      wait_cycles(60);
    endtask

    // Elimination of a stream replicated over two paths: both paths, one failed, one delayed,
    // duplicates, a rogue sender, out of order and tagless frames
    task automatic t_frer(bit match);
      bit [127:0] word = '0;
      bit refused;
      string names[8] = '{
          "PASSED",
          "DISCARDED",
          "OUT_OF_ORDER",
          "ROGUE",
          "LOST",
          "TAGLESS",
          "RESETS",
          "LATENT_RESETS"
      };
      start();
      basic_setup();
      word[0] = match;
      word[5:1] = 5'd15;
      word[31:8] = 24'hFF_FFFF;
      word[60] = 1'b1;
      table_write(TBL_RCVY, 4, word, refused);
      tb_mdl_rcvy(4, int'(match), 16, 0);
      begin
        bit [127:0] back;
        table_read(TBL_RCVY, 4, back);
        if (back[59:0] != word[59:0])
          error($sformatf(
                "recovery instance 4 reads back 0x%015h, written 0x%015h", back[59:0], word[59:0]));
      end
      fdb_insert(1, 64'h0100_0000_0F0F, 8'b0010_0000, 1, 30);
      stream(30, 0, 0, 1, 4, 2 << 10);
      for (int n = 100; n < 110; n++) begin
        frer_send(3, n);
        frer_send(4, n);
      end
      for (int n = 110; n < 120; n++) frer_send(3, n);
      for (int n = 120; n < 130; n++) frer_send(3, n);
      for (int n = 120; n < 130; n++) frer_send(4, n);
      frer_send(3, 130);
      frer_send(3, 130);
      frer_send(4, 5000);
      frer_send(3, 131);
      frer_send(3, 135);
      frer_send(4, 133);
      frer_send(4, 133);
      frer_send(3, 136, 0);
      frer_send(3, 140);
      finish_traffic();
      for (int n = 0; n < 8; n++) begin
        bit [127:0] counter;
        table_read(TBL_FRERCNT, 8 * 4 + n, counter);
        if (longint'(counter[31:0]) != tb_mdl_rcvy_counter(4, n))
          error($sformatf(
                "recovery instance 4 %s %0d, expected %0d",
                names[n],
                counter[31:0],
                tb_mdl_rcvy_counter(
                    4, n
                )
                ));
      end
    endtask

    // queueMaxSDU drops on one port and class
    task automatic t_max_sdu();
      start();
      basic_setup();
      max_sdu(3, 0, 500);
      fdb_insert(1, 64'h0100_0000_0303, 8'b0001_1000);
      tb_gen_da(0, 0, 64'h0100_0000_0303);
      tb_gen(0, 60, 64, 1528, 1, 1, 8'h03, 0, 0);
      finish_traffic();
    endtask

    // Reset in mid-traffic, then the core works again from its reset state
    task automatic t_reset_mid_traffic();
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_da(p, 0, station((p + 1) % PORTS));
        tb_gen(p, 30, 64, 1528, 0, 1, 8'hFF, 30, 50);
        tb_gen_options(p, 1, 64, 0, 0);
      end
      wait_cycles(5000);
      for (int p = 0; p < PORTS; p++) begin
        tb_tolerate(p, 1, 0);
        tb_gen(p, 0, 64, 64, 0, 1, 1, 0, 0);
      end
      reset(6);
      tb_mdl_reset();
      while (!tb_sent_all()) wait_cycles(8);
      wait_cycles(100);
      basic_setup();
      for (int p = 0; p < PORTS; p++) tb_tolerate(p, 0, 3000);
      for (int p = 0; p < PORTS; p++) tb_gen(p, 30, 64, 1528, 0, 1, 8'hFF, 0, 0);
      finish_traffic(200000);
    endtask

    // Line rate on every port into a permutation of outputs. A length of 0 draws from the
    // whole range. Enough frames that a deficit of one byte a frame adds 40 cycles of backlog.
    task automatic t_throughput(int len);
      int count = len ? 120 + 30000 / len : 600;
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_da(p, 0, station((p + 3) % PORTS));
        tb_gen(p, count, len ? len : 64, len ? len : 1528, 0, 1, 8'hFF, 0, 0);
        tb_gen_options(p, 0, 1, 0, int'(cycle()) + 100);
      end
      throughput_check(count, len ? len : 796);
    endtask

    // The backlog of every output stays flat over the run. The bench paces an ideal output
    // exactly like the input; the lag behind it must not grow between the first and the last
    // quarter of the frames, and the last frame must end within the latency target of the
    // ideal output's end.
    task automatic throughput_check(int count, int mean_len, int extra = 0, bit check_growth = 1);
      longint t0 = cycle();
      longint span = longint'(real'(count) * real'(mean_len + 20 + extra) * BYTE_CYCLES);
      tb_latency_windows(t0 + span / 4, t0 + span - span / 4);
      while (!tb_sent_all() && cycle() < t0 + 4 * span + 10000) wait_cycles(64);
      finish_traffic();
      for (int p = 0; p < PORTS; p++) begin
        $display(
            "port %0d: latency %0d to %0d cycles, lag %0d in the first quarter, %0d in the last, end %0d",
            p, tb_seen(p, 6), tb_seen(p, 5), tb_seen(p, 8), tb_seen(p, 9), tb_seen(p, 19));
        if (check_growth && tb_seen(p, 9) > tb_seen(p, 8) + 16)
          error($sformatf(
                "port %0d: lag grew from %0d to %0d cycles at line rate",
                p,
                tb_seen(
                    p, 8
                ),
                tb_seen(
                    p, 9
                )
                ));
        if (tb_seen(p, 19) > LATENCY_LIMIT)
          error($sformatf(
                "port %0d: last frame ended %0d cycles after the paced output", p, tb_seen(p, 19)));
      end
    endtask

    // Preemption active at the load the architecture allows: 24 bytes more gap per frame
    task automatic t_throughput_preempt();
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        preempt_on(p, 8'h0F, 0);
        pcp_map(p, 32'h7654_3210);
      end
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_da(p, 0, station((p + 5) % PORTS));
        tb_gen(p, 400, 64, 1528, 1, 1, 8'h81, 0, 0);
      end
      throughput_gap(24);
      throughput_check(400, 796, 24, 0);
      for (int p = 0; p < PORTS; p++)
        if (tb_seen(p, 10) == 0) error($sformatf("port %0d never preempted", p));
    endtask

    task automatic throughput_gap(int extra);
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_options(p, 0, 1, 0, int'(cycle()) + 100);
        tb_gap_extra(p, extra);
      end
    endtask

    // R-TAG removal at line rate
    task automatic t_throughput_rtag();
      start();
      basic_setup();
      for (int p = 0; p < PORTS; p++) begin
        fdb_insert(1, 64'h0100_0000_0700 | longint'(p), 1 << ((p + 1) % PORTS), 1, 100 + p);
        stream(100 + p, 0, 0, 0, 0, 32'hAAAA);
        tb_gen_da(p, 0, 64'h0100_0000_0700 | longint'(p));
        tb_gen(p, 400, 64, 1528, 0, 1, 8'hFF, 0, 0);
        tb_gen_options(p, 0, 1, 1, int'(cycle()) + 100);
      end
      throughput_check(400, 796);
    endtask

    // First transmit word within 128 cycles of the last receive word at an idle output
    task automatic t_latency();
      start();
      basic_setup();
      tb_latency_clear();
      for (int k = 0; k < 80; k++) begin
        int p = k % PORTS;
        int d = (p + 1 + k / PORTS) % PORTS;
        if (d == p) d = (d + 1) % PORTS;
        send(p, frame(p, random_len(), station(d), k % 2, k % 8));
        while (!tb_sent_all() || tb_pending() != 0) wait_cycles(8);
        wait_cycles(50);
      end
      finish_traffic();
      for (int p = 0; p < PORTS; p++)
        if (tb_seen(p, 5) > LATENCY_LIMIT)
          error($sformatf("port %0d: latency %0d cycles at an idle output", p, tb_seen(p, 5)));
    endtask

    // Installs an admin list with its base time ahead and waits for the change
    task automatic gate_install(int port, longint base, int cycle_ns, int count, int states[],
                                int intervals[], bit check = 1);
      bit [127:0] word;
      bit refused;
      int value;
      longint deadline;
      for (int k = 0; k < count; k++) begin
        word = '0;
        word[1:0] = 2'(states[k] >> 8);
        word[9:2] = 8'(states[k]);
        word[41:10] = 32'(intervals[k]);
        table_write(TBL_GCL, (port << 8) | k, word, refused);
      end
      wr("ADMIN_BASE_LO", port, 0, base[31:0]);
      wr("ADMIN_BASE_HI", port, 0, base[63:32]);
      wr("ADMIN_CYCLE", port, 0, cycle_ns);
      wr("ADMIN_EXT", port, 0, 0);
      wr("ADMIN_LEN", port, 0, count);
      port_ctrl[port] |= 32'h0001_0000;
      wr("PORT_CTRL", port, 0, port_ctrl[port]);
      wr("IRQ_CAUSE0", 0, 0, 32'h0100_0000 << port);
      wr("GATE_CHANGE", port, 0, 1);
      deadline = cycle() + 100000;
      do begin
        wait_cycles(32);
        rd("IRQ_CAUSE0", 0, 0, value);
      end while (!value[24+port] && cycle() < deadline);
      if (!value[24+port]) error($sformatf("port %0d gate list change never done", port));
      tb_gate_list(port, base, cycle_ns, count, int'(check));
      for (int k = 0; k < count; k++) tb_gate_entry(port, k, states[k] & 8'hFF, intervals[k]);
    endtask

    function automatic longint time_now();
      return longint'(vif.time_ns);
    endfunction

    // Class 7 alone in a 4 us window of a 20 us cycle; every frame inside its window
    task automatic t_gate_window();
      int states[2] = '{8'h80, 8'h7F};
      int intervals[2] = '{4000, 16000};
      start();
      basic_setup();
      gate_install(0, time_now() + 30000, 20000, 2, states, intervals);
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 60, 64, 1528, 1, 1, 8'h80, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 60, 64, 1528, 1, 1, 8'h7F, 0, 0);
      tb_gap_extra(1, 1500);
      tb_gap_extra(2, 300);
      finish_traffic(300000);
    endtask

    // Class 7 in a window behind a hold, preemptable classes flooding the port
    task automatic t_gate_hold();
      int states[2] = '{8'h80 | (1 << 8), 8'h7F | (2 << 8)};
      int intervals[2] = '{4000, 16000};
      longint base;
      int cycles_run;
      start();
      basic_setup();
      preempt_on(0, 8'h7F, 0);
      wr("HOLD_ADVANCE", 0, 0, 500);
      base = time_now() + 30000;
      gate_install(0, base, 20000, 2, states, intervals);
      tb_gate_hold(0, 0, 4000);
      for (int p = 1; p <= 2; p++) begin
        tb_gen_da(p, 0, station(0));
        tb_gen(p, 40, 200, 1528, 1, 1, 8'h7F, 0, 0);
      end
      tb_gen_da(3, 0, station(0));
      tb_gen(3, 60, 64, 1000, 1, 1, 8'h80, 0, 0);
      tb_gap_extra(3, 2000);
      drain(300000);
      // one hold rise each cycle from the change
      cycles_run = int'((time_now() - base) / 20000);
      hold_lo[0] = cycles_run - 1;
      hold_hi[0] = cycles_run + 2;
      void'(tb_final_check());
      check_counters();
      check_free_cells();
      if (tb_seen(0, 10) == 0) error("no preemption at the hold");
    endtask

    // A closed class keeps its frames until a new list opens it
    task automatic t_gate_closed();
      int closed[1] = '{8'hF7};
      int open[1] = '{8'hFF};
      int ivl[1] = '{10000};
      int held[$];
      start();
      basic_setup();
      gate_install(0, time_now() + 30000, 10000, 1, closed, ivl);
      for (int k = 0; k < 30; k++) begin
        int h = frame(1, random_len(), station(0), 1, k % 2 ? 3 : 5);
        if (k % 2) held.push_back(h);
        send(1, h);
      end
      while (!tb_sent_all()) wait_cycles(64);
      wait_cycles(20000);
      foreach (held[i])
        if (tb_frame_delivered(held[i]) != 0) error("a frame of a closed class left");
      gate_install(0, time_now() + 30000, 10000, 1, open, ivl);
      finish_traffic();
    endtask

    // Every kind of frame at once: groups, unknowns, VLANs, fragments, errors, PCS drift
    task automatic t_random_mix(int variant);
      start();
      for (int k = 0; k < variant; k++) void'($urandom());
      basic_setup();
      vlan(9, 8'b1011_0111, 0);
      for (int p = 0; p < PORTS; p++) fdb_insert(9, station(p), 1 << p);
      fdb_insert(1, 64'h0100_5E00_0009, 8'b0110_1001);
      for (int p = 0; p < PORTS; p++) begin
        tb_gen_da(p, 0, station((p + 1) % PORTS));
        tb_gen_da(p, 1, station((p + 4) % PORTS));
        tb_gen_da(p, 2, station($urandom_range(0, 7)));
        tb_gen_da(p, 3, 64'h0100_5E00_0009);
        tb_gen_da(p, 4, 64'h0200_0000_0BAD);
        tb_gen_da(p, 5, 64'hFFFF_FFFF_FFFF);
        tb_gen(p, 60, 64, 1528, $urandom_range(0, 1), p % 3 == 0 ? 9 : 1, 8'hFF, 40, 60);
        tb_gen_options(p, $urandom_range(0, 2), $urandom_range(0, 1) ? 64 : 1, 0, 0);
        tb_gen_errors(p, 6);
        tb_pcs_ppm(p, $urandom_range(0, 1) ? 100 : -100);
        tb_gap_extra(p, $urandom_range(2600, 3200));
      end
      finish_traffic(400000);
    endtask

    // Express wait behind preemptable traffic, preemption active or off. The wait is the
    // latency beyond that of an express frame at an idle output.
    task automatic t_express_wait(bit active);
      longint idle_latency, limit;
      start();
      basic_setup();
      if (active) preempt_on(0, 8'h7F, 0);
      else tc_preempt(0, 8'h7F);
      tb_latency_clear();
      for (int k = 0; k < 10; k++) begin
        send(2, frame(2, 64 + 8 * k, station(0), 1, 7));
        while (!tb_sent_all() || tb_pending() != 0) wait_cycles(8);
        wait_cycles(40);
      end
      idle_latency = tb_seen(0, 39);
      tb_latency_clear();
      tb_gen_da(1, 0, station(0));
      tb_gen(1, 40, 1528, 1528, 0, 1, 8'h01, 0, 0);
      tb_gen_da(2, 0, station(0));
      tb_gen(2, 40, 64, 64, 1, 1, 8'h80, 0, 0);
      tb_gen_options(2, 0, 1, 0, int'(cycle()) + 2000);
      tb_gap_extra(2, 700 + $urandom_range(0, 300));
      finish_traffic(200000);
      // 162 ns with preemption active; 8 + 1,528 + 15 bytes and 42 ns with it off
      limit = idle_latency + (active ? 69 : 546);
      $display("port 0: class 7 latency %0d cycles at an idle output, at most %0d behind class 0",
               idle_latency, tb_seen(0, 39));
      if (tb_seen(0, 39) > limit)
        error($sformatf("express frame waited %0d cycles, bound %0d", tb_seen(0, 39), limit));
      if (!active && tb_seen(0, 39) <= idle_latency + 69)
        error("express frames never waited for a whole frame with preemption off");
    endtask

    `include "fl_tsn_tests_order.svh"

  endclass

endpackage
