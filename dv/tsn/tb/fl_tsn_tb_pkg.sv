// Bench environment of the Foula-TSN top level: APB requester, tables, counters, checks.
package fl_tsn_tb_pkg;

  // PCS, LINK PARTNERS, SCOREBOARD AND MODEL (C)
  import "DPI-C" function void tb_init(input int seed);
  import "DPI-C" function void tb_cycle(
    input longint cycle,
    input int rst_n,
    input int tx_taken,
    input bit [511:0] tx_data,
    input longint tx_ctrl,
    output int rx_valid,
    output bit [511:0] rx_data,
    output longint rx_ctrl,
    output int tx_ready
  );
  import "DPI-C" function int tb_selftest();
  import "DPI-C" function int tb_errors();
  import "DPI-C" function void tb_error_count(input int n);
  import "DPI-C" function void tb_pcs(
    input int burst,
    input int rx_limit,
    input int tx_limit
  );
  import "DPI-C" function int tb_frame(
    input int port,
    input int len_fcs,
    input longint da,
    input longint sa,
    input int vlan,
    input int pcp,
    input int vid,
    input int rtag,
    input int seq
  );
  import "DPI-C" function void tb_frame_byte(
    input int handle,
    input int at,
    input int value
  );
  import "DPI-C" function int tb_frame_len(input int handle);
  import "DPI-C" function int tb_frame_model(input int handle);
  import "DPI-C" function int tb_frame_reason(input int handle);
  import "DPI-C" function int tb_frame_mask(input int handle);
  import "DPI-C" function int tb_frame_delivered(input int handle);
  import "DPI-C" function int tb_queue_free(input int port);
  import "DPI-C" function void tb_send_express(
    input int port,
    input int handle
  );
  import "DPI-C" function void tb_send_fragment(
    input int port,
    input int handle,
    input int from,
    input int to
  );
  import "DPI-C" function void tb_send_verify(
    input int port,
    input int respond
  );
  import "DPI-C" function void tb_inject(
    input int port,
    input int kind,
    input int param
  );
  import "DPI-C" function void tb_raw(
    input int port,
    input int value,
    input int ctrl
  );
  import "DPI-C" function void tb_raw_idle(
    input int port,
    input int lane
  );
  import "DPI-C" function int tb_raw_lane(input int port);
  import "DPI-C" function void tb_raw_frame(
    input int port,
    input int handle,
    input int from,
    input int to
  );
  import "DPI-C" function void tb_fault(
    input int port,
    input int mode
  );
  import "DPI-C" function void tb_respond_enable(
    input int port,
    input int on
  );
  import "DPI-C" function void tb_expect_mm(
    input int port,
    input int expect_pre,
    input int tc_preempt,
    input int add_frag
  );
  import "DPI-C" function void tb_tolerate(
    input int port,
    input int on,
    input int cycles
  );
  import "DPI-C" function void tb_pmac(
    input int port,
    input int on
  );
  import "DPI-C" function void tb_gen(
    input int port,
    input int count,
    input int min_len,
    input int max_len,
    input int vlan,
    input int vid,
    input int pcp_mask,
    input int pre_percent,
    input int cut_percent
  );
  import "DPI-C" function void tb_gen_da(
    input int port,
    input int index,
    input longint da
  );
  import "DPI-C" function void tb_gen_lens(
    input int port,
    input int index,
    input int len_fcs
  );
  import "DPI-C" function void tb_gen_options(
    input int port,
    input int express_between,
    input int min_cut,
    input int rtag,
    input int start_cycle
  );
  import "DPI-C" function int tb_gen_left(input int port);
  import "DPI-C" function int tb_sent_all();
  import "DPI-C" function int tb_pending();
  import "DPI-C" function int tb_final_check();
  import "DPI-C" function void tb_forget_pending();
  import "DPI-C" function longint tb_expect(
    input int port,
    input int id
  );
  import "DPI-C" function longint tb_seen(
    input int port,
    input int id
  );
  import "DPI-C" function void tb_latency_windows(
    input longint first_end,
    input longint last_start
  );
  import "DPI-C" function void tb_latency_clear();
  import "DPI-C" function longint tb_cpu_ns();
  import "DPI-C" function void tb_mdl_port(
    input int port,
    input int field,
    input int index,
    input int value
  );
  import "DPI-C" function void tb_mdl_vlan(
    input int vid,
    input int members,
    input int flood
  );
  import "DPI-C" function int tb_mdl_fdb_insert(
    input int vid,
    input longint da,
    input int mask,
    input int stream_valid,
    input int stream
  );
  import "DPI-C" function int tb_mdl_fdb_delete(
    input int vid,
    input longint da
  );
  import "DPI-C" function int tb_mdl_bucket(
    input int vid,
    input longint da
  );
  import "DPI-C" function void tb_mdl_stream(
    input int handle,
    input int seqgen_valid,
    input int seqgen,
    input int rcvy_valid,
    input int rcvy,
    input int actions
  );
  import "DPI-C" function void tb_mdl_seqgen(
    input int index,
    input int next
  );
  import "DPI-C" function void tb_mdl_reset();
  import "DPI-C" function int tb_held_cells();
  import "DPI-C" function int tb_frames();
  import "DPI-C" function longint tb_copy(
    input int id,
    input int port,
    input int field
  );
  import "DPI-C" function int tb_addr(
    input string name,
    input int port,
    input int index
  );

  // CONSTANTS
  localparam int PORTS = 8;
  localparam int CELLS = 2048;

  // error injection kinds of the link partner
  localparam int INJ_FCS = 1;
  localparam int INJ_XGMII = 2;
  localparam int INJ_SMD = 3;
  localparam int INJ_FRAG_CODE = 4;
  localparam int INJ_CUT = 5;
  localparam int INJ_CUT_FAULT = 6;
  localparam int INJ_FRAME_COUNT = 7;
  localparam int INJ_FRAG_COUNT = 8;
  localparam int INJ_PREAMBLE = 9;
  localparam int INJ_LANE4 = 10;

  // XGMII characters and SMD-E
  localparam int XG_IDLE = 8'h07;
  localparam int XG_START = 8'hFB;
  localparam int XG_TERM = 8'hFD;
  localparam int XG_ERROR = 8'hFE;
  localparam int SMD_E = 8'hD5;

  // model port fields
  localparam int PF_ENABLE = 0;
  localparam int PF_DEFAULT_VID = 1;
  localparam int PF_DEFAULT_PCP = 2;
  localparam int PF_PCP_TC = 3;
  localparam int PF_TC_PREEMPT = 4;
  localparam int PF_MAX_SDU = 5;
  localparam int PF_IN_QUOTA = 6;
  localparam int PF_OUT_QUOTA = 7;

  // tables
  localparam int TBL_VLAN = 0;
  localparam int TBL_FDB = 1;
  localparam int TBL_STREAM = 2;
  localparam int TBL_SEQGEN = 3;
  localparam int TBL_RCVY = 4;
  localparam int TBL_FRERCNT = 5;
  localparam int TBL_GCL = 6;
  localparam int FDB_LOOKUP = 0;
  localparam int FDB_INSERT = 1;
  localparam int FDB_DELETE = 2;
  localparam int FDB_READ_WAY = 3;

  // model FDB results
  localparam int FDB_OK = 0;
  localparam int FDB_UPDATED = 1;
  localparam int FDB_FULL = 2;
  localparam int FDB_NOT_FOUND = 3;

  // counters of tb_expect
  localparam int EX_RX_FRAMES = 0;
  localparam int EX_RX_OCTETS = 1;
  localparam int EX_TX_FRAMES = 2;
  localparam int EX_TX_OCTETS = 3;
  localparam int EX_DROP = 16;
  localparam int EX_MM = 40;
  localparam int EX_MM_HI = 48;
  localparam int EX_DROP_HI = 64;

  // fields of tb_copy
  localparam int CR_RX_END = 0;
  localparam int CR_TC = 1;
  localparam int CR_INGRESS = 2;
  localparam int CR_ORDER = 3;
  localparam int CR_OWED = 4;
  localparam int CR_SENT = 5;
  localparam int CR_TX_FIRST = 6;
  localparam int CR_TX_LAST = 7;
  localparam int CR_TX_RANK = 8;
  localparam int CR_TX_PRE = 9;
  localparam int CR_MPACKETS = 10;
  localparam int CR_LEN = 11;
  localparam int CR_CUT = 12;

  localparam int VERIFY_DISABLED = 0;
  localparam int VERIFY_INITIAL = 1;
  localparam int VERIFY_VERIFYING = 2;
  localparam int VERIFY_SUCCEEDED = 3;
  localparam int VERIFY_FAILED = 4;

  // Address of a bridge port's station
  function automatic longint station(int port, int index = 0);
    return 64'h0A00_0000_0000 | longint'(port << 8) | longint'(index);
  endfunction

  class fl_tsn_env;
    virtual fl_tsn_tb_if vif;
    string               name;
    int                  seed;
    longint              ticks;
    longint              max_ticks                    = 400000;
    int                  errors;
    int                  apb_errors_expected;
    longint              cpu_start;
    bit                  check_pslverr                = 1;

    // holds each port may count, set by the tests with gate lists that hold
    longint              hold_lo             [PORTS];
    longint              hold_hi             [PORTS];

    // mirror of PORT_CTRL and the port registers, written through the helpers
    int                  port_ctrl           [PORTS];

    function new(virtual fl_tsn_tb_if vif, int seed);
      this.vif  = vif;
      this.seed = seed;
      void'($urandom(seed));
      tb_init(seed);
      vif.rst_n = 0;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
      vif.time_ns = 0;
      vif.time_valid = 1;
      foreach (port_ctrl[p]) port_ctrl[p] = 32'h309;
      cpu_start = tb_cpu_ns();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", vif.cycle, msg);
    endfunction

    function longint cycle();
      return vif.cycle;
    endfunction

    // Per-cycle work at the falling edge
    virtual function void tick();
      ticks++;
      vif.time_ns = (64'(vif.cycle) + 64'd1) * 64'd2353 / 64'd1000;
      if (ticks > max_ticks) begin
        $display("TEST FAIL watchdog after %0d cycles", ticks);
        $finish;
      end
    endfunction

    // WAITS
    task automatic wait_cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task automatic reset(int cycles = 16);
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
    endtask

    // Every partner has sent its frames and every expected copy has left
    task automatic drain(int limit = 100000, int settle = 400);
      longint deadline = cycle() + limit;
      while (cycle() < deadline && !(tb_sent_all() && tb_pending() == 0)) wait_cycles(16);
      if (!(tb_sent_all() && tb_pending() == 0))
        error($sformatf("drain: %0d copies still expected after %0d cycles", tb_pending(), limit));
      wait_cycles(settle);
    endtask

    // APB REQUESTER, starts and ends at a falling edge
    task automatic apb(bit write, int addr, int wdata, bit [3:0] strb, output int rdata,
                       output bit err);
      int waits = 0;
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = 16'(addr);
      vif.pwdata = write ? wdata : 32'($urandom);
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'($urandom);
      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        @(negedge vif.clk);
        if (vif.s_pready === 1'b1) break;
        waits++;
        if (waits > 200) break;
      end
      rdata = vif.s_prdata;
      err   = vif.s_pslverr;
      if (waits > 200) error($sformatf("APB access to 0x%04h never completed", addr));
      vif.psel = 0;
      vif.penable = 0;
    endtask

    task automatic write(int addr, int data, bit [3:0] strb = 4'hF);
      int rdata;
      bit err;
      apb(1, addr, data, strb, rdata, err);
      if (err && check_pslverr) error($sformatf("APB write 0x%04h answered with an error", addr));
    endtask

    task automatic read(int addr, output int data);
      bit err;
      apb(0, addr, 0, 4'h0, data, err);
      if (err && check_pslverr) error($sformatf("APB read 0x%04h answered with an error", addr));
    endtask

    task automatic wr(string reg_name, int port, int index, int data);
      write(tb_addr(reg_name, port, index), data);
    endtask

    task automatic rd(string reg_name, int port, int index, output int data);
      read(tb_addr(reg_name, port, index), data);
    endtask

    // TABLE WINDOW
    task automatic table_access(int table_id, int addr, bit wr_en, input bit [127:0] wdata,
                                output bit [127:0] rdata, output bit refused);
      int status;
      int word;
      int polls = 0;
      wr("TBL_SELECT", 0, 0, table_id);
      wr("TBL_ADDR", 0, 0, addr);
      for (int i = 0; i < 4; i++) wr("TBL_DATA", 0, i, wdata[32*i+:32]);
      wr("TBL_GO", 0, 0, int'(wr_en));
      do begin
        rd("TBL_STATUS", 0, 0, status);
        polls++;
      end while ((status & 1) && polls < 100);
      if (status & 1) error($sformatf("table %0d access at %0d never completed", table_id, addr));
      refused = status[1];
      for (int i = 0; i < 4; i++) begin
        rd("TBL_DATA", 0, i, word);
        rdata[32*i+:32] = word;
      end
    endtask

    task automatic table_write(int table_id, int addr, bit [127:0] wdata, output bit refused);
      bit [127:0] rdata;
      table_access(table_id, addr, 1, wdata, rdata, refused);
    endtask

    task automatic table_read(int table_id, int addr, output bit [127:0] rdata);
      bit refused;
      table_access(table_id, addr, 0, '0, rdata, refused);
    endtask

    // CONFIGURATION, in the core and in the model
    task automatic vlan(int vid, int members, bit flood);
      bit refused;
      table_write(TBL_VLAN, vid, 128'(members & 8'hFF) | (128'(flood) << 8), refused);
      tb_mdl_vlan(vid, members, int'(flood));
    endtask

    // FDB command; returns the result word and checks it against the model
    task automatic fdb_command(int command, int vid, longint da, int mask, bit stream_valid,
                               int stream, output bit [127:0] result);
      bit [127:0] word = '0;
      bit refused;
      word[47:0] = da[47:0];
      word[59:48] = 12'(vid);
      word[67:60] = 8'(mask);
      word[68] = stream_valid;
      word[78:69] = 10'(stream);
      word[81:80] = 2'(command);
      table_access(TBL_FDB, 0, 1, word, result, refused);
      if (refused) error("FDB command refused");
      // a read of the FDB window returns the result of the last command
      table_access(TBL_FDB, 0, 0, word, result, refused);
    endtask

    task automatic fdb_insert(int vid, longint da, int mask, bit stream_valid = 0, int stream = 0);
      bit [127:0] result;
      int expect_status = tb_mdl_fdb_insert(vid, da, mask, int'(stream_valid), stream);
      fdb_command(FDB_INSERT, vid, da, mask, stream_valid, stream, result);
      fdb_result_check("insert", vid, da, expect_status, result);
    endtask

    task automatic fdb_delete(int vid, longint da);
      bit [127:0] result;
      int expect_status = tb_mdl_fdb_delete(vid, da);
      fdb_command(FDB_DELETE, vid, da, 0, 0, 0, result);
      fdb_result_check("delete", vid, da, expect_status, result);
    endtask

    // The read data after a command is the command's result
    function void fdb_result_check(string what, int vid, longint da, int expect_status,
                                   bit [127:0] result);
      bit full = result[82];
      bit found = result[79];
      case (expect_status)
        FDB_OK:
        if (full || (what == "insert" && found) || (what == "delete" && !found))
          error($sformatf(
                "FDB %s of VID %0d DA %012h: full %0b found %0b, model says done",
                what,
                vid,
                da,
                full,
                found
                ));
        FDB_UPDATED:
        if (full || !found)
          error($sformatf(
                "FDB %s of VID %0d DA %012h: full %0b found %0b, model says update",
                what,
                vid,
                da,
                full,
                found
                ));
        FDB_FULL:
        if (!full)
          error($sformatf(
                "FDB insert of VID %0d DA %012h into a full bucket not reported full", vid, da));
        FDB_NOT_FOUND:
        if (found)
          error($sformatf("FDB delete of an absent VID %0d DA %012h reported found", vid, da));
        default: ;
      endcase
    endfunction

    task automatic stream(int handle, bit seqgen_valid, int seqgen, bit rcvy_valid, int rcvy,
                          int actions, bit expect_refused = 0);
      bit [127:0] word = '0;
      bit refused;
      word[0] = seqgen_valid;
      word[8:1] = 8'(seqgen);
      word[9] = rcvy_valid;
      word[17:10] = 8'(rcvy);
      word[33:18] = 16'(actions);
      table_write(TBL_STREAM, handle, word, refused);
      if (refused != expect_refused)
        error($sformatf(
              "stream %0d write refused %0b, expected %0b", handle, refused, expect_refused));
      if (!expect_refused)
        tb_mdl_stream(handle, int'(seqgen_valid), seqgen, int'(rcvy_valid), rcvy, actions);
    endtask

    task automatic seqgen(int index, int next);
      bit refused;
      table_write(TBL_SEQGEN, index, 128'(next & 16'hFFFF), refused);
      tb_mdl_seqgen(index, next);
    endtask

    // Port control: the field bits of PORT_CTRL
    task automatic port_set(int port, bit enable, bit mm_enable = 0, bit verify_off = 0,
                            bit mm_rx = 1, int add_frag = 0, int verify_limit = 3);
      int value = int'(enable) | (int'(mm_enable) << 1) | (int'(verify_off) << 2) |
          (int'(mm_rx) << 3) | ((add_frag & 3) << 4) | ((verify_limit & 15) << 8) |
          (port_ctrl[port] & 32'h0001_0000);
      port_ctrl[port] = value;
      wr("PORT_CTRL", port, 0, value);
      tb_mdl_port(port, PF_ENABLE, 0, int'(enable));
      tb_pmac(port, int'(mm_rx));
    endtask

    task automatic port_vlan(int port, int vid, int pcp);
      wr("PORT_VLAN", port, 0, (vid & 12'hFFF) | ((pcp & 7) << 13));
      tb_mdl_port(port, PF_DEFAULT_VID, 0, vid);
      tb_mdl_port(port, PF_DEFAULT_PCP, 0, pcp);
    endtask

    task automatic pcp_map(int port, int map);
      wr("PCP_TC", port, 0, map);
      for (int n = 0; n < 8; n++) tb_mdl_port(port, PF_PCP_TC, n, (map >> (4 * n)) & 7);
    endtask

    task automatic tc_preempt(int port, int mask);
      wr("TC_PREEMPT", port, 0, mask);
      tb_mdl_port(port, PF_TC_PREEMPT, 0, mask);
    endtask

    task automatic max_sdu(int port, int tc, int bytes);
      wr("MAX_SDU", port, tc, bytes);
      tb_mdl_port(port, PF_MAX_SDU, tc, bytes);
    endtask

    task automatic out_quota(int port, int tc, int cells);
      wr("OUT_QUOTA", port, tc, cells);
      tb_mdl_port(port, PF_OUT_QUOTA, tc, cells);
    endtask

    task automatic in_quota(int port, int cells);
      wr("IN_QUOTA", port, 0, cells);
      tb_mdl_port(port, PF_IN_QUOTA, 0, cells);
    endtask

    task automatic port_status(int port, output int verify_state, output bit active,
                               output int link);
      int value;
      rd("PORT_STATUS", port, 0, value);
      verify_state = value & 7;
      active = value[4];
      link = (value >> 8) & 3;
    endtask

    // One VLAN with every port, and an FDB entry for each port's station
    task automatic basic_setup(int vid = 1, bit flood = 1);
      vlan(vid, 8'hFF, flood);
      for (int p = 0; p < PORTS; p++) fdb_insert(vid, station(p), 1 << p);
    endtask

    // CHECKS
    task automatic check_counters(bit clear = 0);
      int value;
      for (int p = 0; p < PORTS; p++) begin
        check_counter(p, "RX_FRAMES", 0, tb_expect(p, EX_RX_FRAMES), tb_expect(p, EX_RX_FRAMES));
        check_counter(p, "RX_OCTETS", 0, tb_expect(p, EX_RX_OCTETS), tb_expect(p, EX_RX_OCTETS));
        check_counter(p, "TX_FRAMES", 0, tb_expect(p, EX_TX_FRAMES), tb_expect(p, EX_TX_FRAMES));
        check_counter(p, "TX_OCTETS", 0, tb_expect(p, EX_TX_OCTETS), tb_expect(p, EX_TX_OCTETS));
        if (tb_seen(p, 0) != tb_expect(p, EX_TX_FRAMES))
          error($sformatf(
                "port %0d: %0d frames seen on the wire, model expects %0d",
                p,
                tb_seen(
                    p, 0
                ),
                tb_expect(
                    p, EX_TX_FRAMES
                )
                ));
        for (int r = 1; r <= 18; r++)
        check_counter(p, "DROP", r, tb_expect(p, EX_DROP + r), tb_expect(p, EX_DROP_HI + r));
        check_counter(p, "MM_ASSY_OK", 0, tb_expect(p, EX_MM + 0), tb_expect(p, EX_MM_HI + 0));
        check_counter(p, "MM_ASSY_ERR", 0, tb_expect(p, EX_MM + 1), tb_expect(p, EX_MM_HI + 1));
        check_counter(p, "MM_SMD_ERR", 0, tb_expect(p, EX_MM + 2), tb_expect(p, EX_MM_HI + 2));
        check_counter(p, "MM_FRAG_RX", 0, tb_expect(p, EX_MM + 3), tb_expect(p, EX_MM_HI + 3));
        check_counter(p, "MM_FRAG_TX", 0, tb_expect(p, EX_MM + 4), tb_expect(p, EX_MM_HI + 4));
        check_counter(p, "MM_HOLD", 0, hold_lo[p], hold_hi[p]);
      end
    endtask

    task automatic check_counter(int port, string reg_name, int index, longint lo, longint hi);
      int value;
      longint got;
      rd(reg_name, port, index, value);
      got = longint'(unsigned'(value));
      if (got < lo || got > hi) begin
        if (lo == hi)
          error($sformatf(
                "port %0d %s%s: %0d, expected %0d",
                port,
                reg_name,
                index ? $sformatf(
                    "(%0d)", index
                ) : "",
                got,
                lo
                ));
        else
          error($sformatf(
                "port %0d %s%s: %0d, expected %0d to %0d",
                port,
                reg_name,
                index ? $sformatf(
                    "(%0d)", index
                ) : "",
                got,
                lo,
                hi
                ));
      end
    endtask

    // Every cell is free but those of frames left in reassembly
    task automatic check_free_cells();
      int value;
      int expect_cells = CELLS - tb_held_cells();
      rd("FREE_CELLS", 0, 0, value);
      if (value != expect_cells)
        error($sformatf("FREE_CELLS %0d after the traffic drained, expected %0d", value,
                        expect_cells));
    endtask

    // The usual end of a test: drain, every copy seen, counters, free cells
    task automatic finish_traffic(int limit = 100000);
      drain(limit);
      void'(tb_final_check());
      check_counters();
      check_free_cells();
    endtask

    function void verdict();
      int  bench = tb_errors();
      real cpu = real'(tb_cpu_ns() - cpu_start) / 1.0e9;
      $display("test %s: %0d cycles, %0.1f CPU-s, %0d check errors, %0d scoreboard errors", name,
               ticks, cpu, errors, bench);
      if (errors == 0 && bench == 0) $display("TEST PASS");
      else $display("TEST FAIL");
    endfunction
  endclass

endpackage
