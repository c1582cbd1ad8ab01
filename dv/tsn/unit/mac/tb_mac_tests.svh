  // TEST SEQUENCES
  longint latency_max = 0;

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void base_cfg();
    cfg                 = '0;
    cfg.enable          = 1'b1;
    cfg.mm_enable       = 1'b1;
    cfg.mm_verify_off   = 1'b1;
    cfg.mm_add_frag     = 2'd0;
    cfg.mm_verify_time  = TIMER_W'(40);
    cfg.mm_verify_limit = 4'd3;
    cfg.mm_rx_enable    = 1'b1;
  endfunction

  function automatic int frame_len(input int lo, input int hi);
    int r;
    r = $urandom % 4;
    if (r == 0) return lo + ($urandom % 8);
    if (r == 1) return hi - ($urandom % 8);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Sources drained and every taken frame accounted for
  task automatic wait_done(input int limit);
    int waited;
    waited = 0;
    while (waited < limit && (ex_idx < ex_frames.size() || pre_idx < pre_frames.size() ||
             exp_ex.size() > 0 || exp_pre.size() > 0 || mon_in || w_pre_busy)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(200);
    if (!allow_loss && (exp_ex.size() > 0 || exp_pre.size() > 0))
      fail($sformatf(
           "%0d express and %0d preemptable frames never received", exp_ex.size(), exp_pre.size()));
    if (ex_idx < ex_frames.size() || pre_idx < pre_frames.size()) fail("sources not drained");
  endtask

  // Express frames become valid at random points of the preemptable frame on the wire
  task automatic express_against_pre(input int count, input int spread, input int first = 0);
    for (int k = 0; k < count; k++) begin
      int start_count;
      start_count = pre_starts;
      while (pre_starts == start_count && pre_idx < pre_frames.size()) @(posedge clk);
      wait_cycles(first + (7 * k + $urandom % 3) % spread);
      ex_frames.push_back(random_frame(frame_len(60, 300)));
      ex_release.push_back(cyc);
      while (ex_idx < ex_frames.size()) @(posedge clk);
    end
  endtask

  task automatic check_counters();
    if (tx_events[CNT_TX_FRAME] != w_frames)
      fail($sformatf("CNT_TX_FRAME %0d, wire frames %0d", tx_events[CNT_TX_FRAME], w_frames));
    if (tx_events[CNT_MM_FRAG_TX] != w_frag_tx)
      fail($sformatf(
           "CNT_MM_FRAG_TX %0d, wire continuations %0d", tx_events[CNT_MM_FRAG_TX], w_frag_tx));
    if (!allow_loss) begin
      if (rx_events[CNT_RX_FRAME] != rx_good)
        fail($sformatf("CNT_RX_FRAME %0d, good frames %0d", rx_events[CNT_RX_FRAME], rx_good));
      if (rx_events[CNT_MM_FRAG_RX] != w_frag_tx)
        fail($sformatf(
             "CNT_MM_FRAG_RX %0d, wire continuations %0d", rx_events[CNT_MM_FRAG_RX], w_frag_tx));
      if (rx_events[CNT_MM_ASSY_OK] != w_assy)
        fail($sformatf("CNT_MM_ASSY_OK %0d, wire reassemblies %0d", rx_events[CNT_MM_ASSY_OK], w_assy
             ));
      if (rx_events[CNT_DROP] != 0) fail($sformatf("%0d receive drops", rx_events[CNT_DROP]));
      if (tx_octets != rx_octets)
        fail($sformatf("octets sent %0d, received %0d", tx_octets, rx_octets));
    end
  endtask

  task automatic fragment_coverage(input int max_len);
    int first;
    int missed;
    first  = 64 * (1 + add_frag);
    missed = 0;
    for (int off = first; off <= max_len; off += 8) begin
      if (!legal_seen.exists(off)) begin
        missed++;
        $display("preemption point %0d never used", off);
      end
    end
    $display("preemption points from %0d to %0d: %0d missed", first, max_len, missed);
    if (missed != 0) fail("not every legal preemption point was exercised");
  endtask

  // DIRECTED RECEIVE CASES
  byte unsigned wire_b[$];
  bit wire_c[$];

  task automatic put(input byte unsigned b, input bit c);
    wire_b.push_back(b);
    wire_c.push_back(c);
  endtask

  task automatic put_idles(input int n);
    repeat (n) put(XG_IDLE, 1);
  endtask

  // 12-byte gap, then lane 0 or lane 4 at random
  task automatic put_mpacket(input byte unsigned b6, input byte unsigned b7, input bytes_t data,
                             input logic [31:0] crc, input int error_at = -1);
    put_idles(11);
    while (wire_b.size() % 4 != 0) put_idles(1);
    if (($urandom % 2) == 1 && wire_b.size() % 8 == 0) put_idles(4);
    put(XG_START, 1);
    repeat (5) put(XG_PREAMBLE, 0);
    put(b6, 0);
    put(b7, 0);
    foreach (data[i]) begin
      if (i == error_at) put(XG_ERROR, 1);
      else put(data[i], 0);
    end
    for (int k = 0; k < 4; k++) put(crc[8*k+:8], 0);
    put(XG_TERM, 1);
  endtask

  task automatic put_sequences(input int words, input byte unsigned code);
    while (wire_b.size() % 8 != 0) put_idles(1);
    repeat (2 * words) begin
      put(XG_SEQ, 1);
      put(8'h00, 0);
      put(8'h00, 0);
      put(code, 0);
    end
  endtask

  task automatic send_wire();
    logic [XW-1:0] d;
    logic [XC-1:0] c;
    put_idles(16);
    while (wire_b.size() % 8 != 0) put_idles(1);
    while (wire_b.size() > 0) begin
      for (int l = 0; l < 8; l++) begin
        d[8*l+:8] = wire_b.pop_front();
        c[l] = wire_c.pop_front();
      end
      inj_data.push_back(d);
      inj_ctrl.push_back(c);
    end
    while (inj_data.size() > 0) @(posedge clk);
    wait_cycles(60);
  endtask

  function automatic bytes_t cat(input bytes_t a, input bytes_t b);
    bytes_t r;
    r = a;
    foreach (b[i]) r.push_back(b[i]);
    return r;
  endfunction

  function automatic bytes_t slice(input bytes_t a, input int from, input int count);
    bytes_t r;
    for (int i = from; i < from + count; i++) r.push_back(a[i]);
    return r;
  endfunction

  task automatic expect_frame(input bytes_t f, input bit pre);
    direct_exp.push_back(f);
    direct_pre.push_back(pre);
  endtask

  fl_tsn_drop_e want_drops[$];

  // A frame in three fragments: 64 + 64 + rest, the last carrying the FCS of the whole
  task automatic put_fragmented(input int fc, input bytes_t f, input int first_frag = 0);
    put_mpacket(XG_PREAMBLE, SMD_S[fc], slice(f, 0, 64), mcrc_of(slice(f, 0, 64)));
    put_mpacket(SMD_C[fc], FRAG_CNT[first_frag], slice(f, 64, 64), mcrc_of(slice(f, 64, 64)));
    put_mpacket(SMD_C[fc], FRAG_CNT[(first_frag+1)%4], slice(f, 128, f.size() - 128), fcs_of(f));
  endtask

  task automatic run_rx_errors();
    bytes_t f;
    bytes_t g;
    bytes_t zeros;
    bytes_t none;
    direct = 1;
    inject = 1;
    block_respond_out = 1;
    for (int i = 0; i < VERIFY_BYTES; i++) zeros.push_back(8'h00);

    // good express, and the same frame with every receive error
    f = random_frame(100);
    put_mpacket(XG_PREAMBLE, SMD_E, f, fcs_of(f));
    expect_frame(f, 0);
    put_mpacket(XG_PREAMBLE, SMD_E, f, fcs_of(f) ^ 32'h1);
    want_drops.push_back(DROP_FCS);
    put_mpacket(XG_PREAMBLE, SMD_E, f, fcs_of(f), 40);
    want_drops.push_back(DROP_XGMII_ERR);
    g = random_frame(50);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    want_drops.push_back(DROP_RUNT);
    g = random_frame(MAX_FRAME + 8);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    want_drops.push_back(DROP_OVERSIZE);
    g = random_frame(MAX_FRAME);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    expect_frame(g, 0);
    g = random_frame(MAX_FRAME + 1);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    want_drops.push_back(DROP_OVERSIZE);
    // too short for its CRC
    put_mpacket(XG_PREAMBLE, SMD_E, none, 32'h0);
    wire_b = wire_b[0:wire_b.size()-2];
    wire_c = wire_c[0:wire_c.size()-2];
    put(XG_TERM, 1);
    want_drops.push_back(DROP_RUNT);
    // ended early by /E/ /T/
    put_mpacket(XG_PREAMBLE, SMD_E, slice(f, 0, 40), 32'h0);
    wire_b = wire_b[0:wire_b.size()-6];
    wire_c = wire_c[0:wire_c.size()-6];
    put(XG_ERROR, 1);
    put(XG_TERM, 1);
    want_drops.push_back(DROP_XGMII_ERR);
    put_mpacket(XG_PREAMBLE, 8'hAA, f, fcs_of(f));
    want_drops.push_back(DROP_SMD);

    // reassembly, and an express frame between two fragments
    g = random_frame(200);
    put_fragmented(0, g);
    expect_frame(g, 1);
    g = random_frame(136);
    put_mpacket(XG_PREAMBLE, SMD_S[1], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(XG_PREAMBLE, SMD_E, f, fcs_of(f));
    expect_frame(f, 0);
    put_mpacket(SMD_C[1], FRAG_CNT[0], slice(g, 64, 72), fcs_of(g));
    expect_frame(g, 1);

    // a lost continuation shows as a wrong fragment count
    g = random_frame(200);
    put_mpacket(XG_PREAMBLE, SMD_S[2], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(SMD_C[2], FRAG_CNT[1], slice(g, 128, 72), fcs_of(g));
    want_drops.push_back(DROP_FRAG_CNT);

    // a continuation with no start, a wrong frame count
    put_mpacket(SMD_C[3], FRAG_CNT[0], slice(g, 64, 64), mcrc_of(slice(g, 64, 64)));
    want_drops.push_back(DROP_NO_START);
    put_mpacket(XG_PREAMBLE, SMD_S[2], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(SMD_C[3], FRAG_CNT[0], slice(g, 64, 64), mcrc_of(slice(g, 64, 64)));
    want_drops.push_back(DROP_FRAG_CNT);

    // a lost final fragment leaves the frame in reassembly until the next start
    put_mpacket(XG_PREAMBLE, SMD_S[3], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(SMD_C[3], FRAG_CNT[0], slice(g, 64, 64), mcrc_of(slice(g, 64, 64)));
    f = random_frame(80);
    put_mpacket(XG_PREAMBLE, SMD_S[0], f, fcs_of(f));
    want_drops.push_back(DROP_NEW_START);
    expect_frame(f, 1);

    // a start with neither trailer has a bad FCS, then its continuation has no start
    put_mpacket(XG_PREAMBLE, SMD_S[1], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)) ^ 32'h100);
    want_drops.push_back(DROP_FCS);
    put_mpacket(SMD_C[1], FRAG_CNT[0], slice(g, 64, 136), fcs_of(g));
    want_drops.push_back(DROP_NO_START);

    // a continuation with neither trailer has a bad mCRC
    put_mpacket(XG_PREAMBLE, SMD_S[2], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(SMD_C[2], FRAG_CNT[0], slice(g, 64, 64), mcrc_of(slice(g, 64, 64)) ^ 32'h1);
    want_drops.push_back(DROP_MCRC);

    // a bad fragment count byte drops the frame in reassembly once
    put_mpacket(XG_PREAMBLE, SMD_S[3], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_mpacket(SMD_C[3], 8'h00, slice(g, 64, 64), mcrc_of(slice(g, 64, 64)));
    want_drops.push_back(DROP_SMD);

    // a fragment that does not end on an 8-byte boundary
    put_mpacket(XG_PREAMBLE, SMD_S[2], slice(g, 0, 68), mcrc_of(slice(g, 0, 68)));
    want_drops.push_back(DROP_FRAG_CNT);

    // a preemptable frame too short after reassembly
    g = random_frame(50);
    put_mpacket(XG_PREAMBLE, SMD_S[3], g, fcs_of(g));
    want_drops.push_back(DROP_RUNT);

    // verify and respond
    put_mpacket(XG_PREAMBLE, SMD_V, zeros, mcrc_of(zeros));
    put_mpacket(XG_PREAMBLE, SMD_R, zeros, mcrc_of(zeros));
    put_mpacket(XG_PREAMBLE, SMD_V, zeros, fcs_of(zeros));
    send_wire();

    // link fault in reassembly; the first continuation after it finds no start
    g = random_frame(200);
    put_mpacket(XG_PREAMBLE, SMD_S[0], slice(g, 0, 64), mcrc_of(slice(g, 0, 64)));
    put_sequences(8, XG_LF_CODE);
    want_drops.push_back(DROP_LINK_FAULT);
    put_idles(8 * 80);
    put_mpacket(SMD_C[0], FRAG_CNT[0], slice(g, 64, 136), fcs_of(g));
    want_drops.push_back(DROP_NO_START);
    // a fault ordered set inside an express frame is a control character at its byte
    f = random_frame(300);
    put_mpacket(XG_PREAMBLE, SMD_E, slice(f, 0, 100), 32'h0);
    wire_b = wire_b[0:wire_b.size()-6];
    wire_c = wire_c[0:wire_c.size()-6];
    put_sequences(8, XG_RF_CODE);
    want_drops.push_back(DROP_XGMII_ERR);
    put_idles(8 * 80);
    send_wire();
    if (link_local_seen == 0) fail("local fault never reported");
    if (link_remote_seen == 0) fail("remote fault never reported");
    if (link != LINK_OK) fail("link fault not cleared");

    // receive preemptable MAC off: no respond, and preemptable SMDs are errors
    cfg.mm_rx_enable = 1'b0;
    put_mpacket(XG_PREAMBLE, SMD_V, zeros, mcrc_of(zeros));
    put_mpacket(XG_PREAMBLE, SMD_S[1], f, fcs_of(f));
    want_drops.push_back(DROP_SMD);
    put_mpacket(SMD_C[1], FRAG_CNT[0], f, fcs_of(f));
    want_drops.push_back(DROP_SMD);
    put_mpacket(XG_PREAMBLE, SMD_E, f, fcs_of(f));
    expect_frame(f, 0);
    send_wire();

    if (direct_exp.size() != 0)
      fail($sformatf("%0d directed frames not received", direct_exp.size()));
    if (drop_seq.size() != want_drops.size())
      fail($sformatf("%0d drops, expected %0d", drop_seq.size(), want_drops.size()));
    for (int i = 0; i < want_drops.size() && i < drop_seq.size(); i++)
      if (drop_seq[i] != want_drops[i])
        fail($sformatf("drop %0d is %s, expected %s", i, drop_seq[i].name(), want_drops[i].name()));
    if (verify_pulses != 1 || respond_pulses != 1)
      fail($sformatf("verify %0d respond %0d pulses", verify_pulses, respond_pulses));
    if (rx_events[CNT_MM_ASSY_OK] != 2)
      fail($sformatf("CNT_MM_ASSY_OK %0d", rx_events[CNT_MM_ASSY_OK]));
    if (rx_events[CNT_MM_SMD_ERR] != 5)
      fail($sformatf("CNT_MM_SMD_ERR %0d", rx_events[CNT_MM_SMD_ERR]));
    if (rx_events[CNT_MM_ASSY_ERR] != 8)
      fail($sformatf("CNT_MM_ASSY_ERR %0d", rx_events[CNT_MM_ASSY_ERR]));
    if (rx_events[CNT_MM_FRAG_RX] != 4)
      fail($sformatf("CNT_MM_FRAG_RX %0d", rx_events[CNT_MM_FRAG_RX]));
  endtask

  // HEADER FAULTS
  // Reassembly state as the specification leaves it, for the expected outcome
  bit h_asm = 0;
  int h_fc = 0;
  int h_frag = 0;
  int h_fault_at = 0;  // byte of the fault found by header_fault

  // The first fault in byte order among bytes 1 to 7, and at one byte the first row of the
  // drop table. A /T/ ends the mPacket before its SMD and trailer, so it is a runt.
  function automatic fl_tsn_drop_e header_fault(input byte unsigned b[8], input bit c[8]);
    bit cont;
    cont = 0;
    for (int i = 1; i <= 7; i++) begin
      h_fault_at = i;
      if (c[i]) return (b[i] == XG_TERM) ? DROP_RUNT : DROP_XGMII_ERR;
      if (i <= 5 && b[i] != XG_PREAMBLE) return DROP_SMD;
      if (i == 6 && b[i] != XG_PREAMBLE) begin
        if (smd_index(b[6], SMD_C) < 0 || !cfg.mm_rx_enable) return DROP_SMD;
        if (!h_asm) return DROP_NO_START;
        if (smd_index(b[6], SMD_C) != h_fc) return DROP_FRAG_CNT;
        cont = 1;
      end
      if (i == 7 && cont) begin
        if (smd_index(b[7], FRAG_CNT) < 0) return DROP_SMD;
        if (smd_index(b[7], FRAG_CNT) != h_frag) return DROP_FRAG_CNT;
      end
      if (i == 7 && !cont && b[7] != SMD_E && b[7] != SMD_V && b[7] != SMD_R
          && !(smd_index(b[7], SMD_S) >= 0 && cfg.mm_rx_enable))
        return DROP_SMD;
    end
    h_fault_at = 8;
    return DROP_NONE;
  endfunction

  task automatic put_header(input bit lane4, input byte unsigned b[8], input bit c[8],
                            input bytes_t data, input logic [31:0] crc);
    put_idles(11);
    while (wire_b.size() % 8 != (lane4 ? 4 : 0)) put_idles(1);
    put(XG_START, 1);
    for (int i = 1; i <= 7; i++) put(b[i], c[i]);
    foreach (data[i]) put(data[i], 0);
    for (int k = 0; k < 4; k++) put(crc[8*k+:8], 0);
    put(XG_TERM, 1);
  endtask

  int h_smd_errors = 0;
  int h_assy_errors = 0;

  // One mPacket with the header given, followed by a good express frame
  task automatic header_case(input byte unsigned b[8], input bit c[8], input bit lane4);
    fl_tsn_drop_e why;
    bytes_t f;
    bytes_t g;
    f = random_frame(64);
    why = header_fault(b, c);
    put_header(lane4, b, c, f, (b[6] == XG_PREAMBLE && b[7] == SMD_E) ? fcs_of(f) : mcrc_of(f));
    if (why == DROP_NONE) fail("header case without a fault");
    want_drops.push_back(why);
    if (why == DROP_SMD) h_smd_errors++;
    if (why == DROP_FRAG_CNT || why == DROP_NO_START) h_assy_errors++;
    // a continuation that reached its frame count takes the frame in reassembly with it
    if (h_asm && why != DROP_NO_START && (h_fault_at == 7 || why == DROP_FRAG_CNT)) h_asm = 0;
    g = random_frame(64);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    expect_frame(g, 0);
  endtask

  task automatic open_reassembly(input int fc);
    bytes_t f;
    f = random_frame(64);
    put_mpacket(XG_PREAMBLE, SMD_S[fc], f, mcrc_of(f));
    if (h_asm) begin
      want_drops.push_back(DROP_NEW_START);
      h_assy_errors++;
    end
    h_asm  = 1;
    h_fc   = fc;
    h_frag = 0;
  endtask

  task automatic run_rx_header_control();
    byte unsigned ctrl_chars[4] = '{XG_ERROR, XG_IDLE, XG_START, XG_TERM};
    byte unsigned b[8];
    bit c[8];
    byte unsigned smd;
    int fc;
    direct = 1;
    inject = 1;
    block_respond_out = 1;

    // a control character in place of each header byte of each kind of mPacket
    for (int kind = 0; kind < 3; kind++) begin
      for (int pos = 1; pos <= 7; pos++) begin
        foreach (ctrl_chars[k]) begin
          // a second /S/ can only stand in lane 4
          if (ctrl_chars[k] == XG_START && pos != 4) continue;
          fc = $urandom % 4;
          for (int i = 0; i < 8; i++) begin
            b[i] = XG_PREAMBLE;
            c[i] = 0;
          end
          if (kind == 0) begin
            b[7] = SMD_E;
          end else if (kind == 1) begin
            b[7] = SMD_S[fc];
          end else begin
            open_reassembly(fc);
            b[6] = SMD_C[fc];
            b[7] = FRAG_CNT[0];
          end
          b[pos] = ctrl_chars[k];
          c[pos] = 1;
          header_case(b, c, ctrl_chars[k] == XG_START ? 1'b0 : 1'(($urandom % 2)));
        end
      end
    end

    // a data fault and a control character, in either order
    for (int n = 0; n < 60; n++) begin
      int bad_at;
      int ctrl_at;
      bad_at  = 1 + $urandom % 7;
      ctrl_at = 1 + $urandom % 7;
      if (bad_at == ctrl_at) continue;
      smd = (n % 3 == 2) ? SMD_C[$urandom%4] : SMD_E;
      if (smd != SMD_E && ($urandom % 2) == 1) open_reassembly($urandom % 4);
      for (int i = 0; i < 8; i++) begin
        b[i] = XG_PREAMBLE;
        c[i] = 0;
      end
      if (smd == SMD_E) begin
        b[7] = SMD_E;
      end else begin
        b[6] = smd;
        b[7] = FRAG_CNT[$urandom%4];
      end
      b[bad_at] = 8'h00;
      b[ctrl_at] = ctrl_chars[$urandom%2];
      c[ctrl_at] = 1;
      header_case(b, c, 1'(($urandom % 2)));
    end
    send_wire();

    if (direct_exp.size() != 0)
      fail($sformatf("%0d directed frames not received", direct_exp.size()));
    if (drop_seq.size() != want_drops.size())
      fail($sformatf("%0d drops, expected %0d", drop_seq.size(), want_drops.size()));
    for (int i = 0; i < want_drops.size() && i < drop_seq.size(); i++)
      if (drop_seq[i] != want_drops[i])
        fail($sformatf("drop %0d is %s, expected %s", i, drop_seq[i].name(), want_drops[i].name()));
    if (rx_events[CNT_MM_SMD_ERR] != h_smd_errors)
      fail($sformatf("CNT_MM_SMD_ERR %0d, expected %0d", rx_events[CNT_MM_SMD_ERR], h_smd_errors));
    if (rx_events[CNT_MM_ASSY_ERR] != h_assy_errors)
      fail($sformatf(
           "CNT_MM_ASSY_ERR %0d, expected %0d", rx_events[CNT_MM_ASSY_ERR], h_assy_errors));
    $display("header cases: %0d drops, %0d SMD errors", want_drops.size(), h_smd_errors);
  endtask
  `include "tb_mac_enum.svh"

  // Frames and checks of the traffic before a reset
  task automatic forget_traffic();
    ex_frames   = {};
    ex_release  = {};
    ex_since    = {};
    ex_start    = {};
    ex_idx      = 0;
    ex_pos      = 0;
    pre_frames  = {};
    pre_release = {};
    pre_idx     = 0;
    pre_pos     = 0;
    exp_ex      = {};
    exp_pre     = {};
    mon_in      = 0;
    gap         = 100;
    w_pre_busy  = 0;
    w_fc        = 0;
    w_frames    = 0;
    w_frag_tx   = 0;
    w_assy      = 0;
    rx_open[0]  = 0;
    rx_open[1]  = 0;
    rx_good     = 0;
    tx_octets   = 0;
    rx_octets   = 0;
    for (int i = 0; i < 16; i++) begin
      tx_events[i] = 0;
      rx_events[i] = 0;
    end
  endtask

  // Worst-case express wait of the specification, ns, for addFragSize 0 to 3
  localparam real LATENCY_BOUND[4] = '{162.0, 213.2, 264.4, 315.6};
  localparam real LATENCY_BOUND_OFF = 1282.8;

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "express_only";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    base_cfg();
    hold = 1'b0;

    // the bench CRC against the published check value of CRC-32
    begin
      bytes_t check;
      for (int i = 0; i < 9; i++) check.push_back(8'h31 + 8'(i));
      if (fcs_of(check) != 32'hCBF4_3926) fail("bench CRC check value");
    end

    if (test == "express_only" || test == "latency_off") begin
      cfg.mm_enable = 1'b0;
    end else if (test.substr(0, 7) == "preempt_" || test.substr(0, 7) == "latency_" && test != "latency_off") begin
      add_frag = test.substr(test.len() - 1, test.len() - 1).atoi();
      cfg.mm_add_frag = 2'(add_frag);
      hold_bound_ns = LATENCY_BOUND[add_frag];
    end else if (test == "verify_success" || test == "verify_restart_fail" || test == "random_mix") begin
      cfg.mm_verify_off = 1'b0;
    end else if (test == "verify_fail") begin
      cfg.mm_verify_off = 1'b0;
      cfg.mm_rx_enable  = 1'b0;
    end else if (test == "verify_disabled") begin
      cfg.mm_enable     = 1'b0;
      cfg.mm_verify_off = 1'b0;
    end

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(20);

    if (test == "express_only") begin
      // saturated: every frame valid at once, so the gap is the deficit idle count's
      for (int i = 0; i < 300; i++) begin
        ex_frames.push_back(random_frame(frame_len(1, MAX_FRAME)));
        ex_release.push_back(0);
      end
      for (int i = 0; i < 40; i++) begin
        pre_frames.push_back(random_frame(frame_len(60, 300)));
        pre_release.push_back(0);
      end
      wait_done(300000);
      if (w_pre_frames != 0 || w_frag_tx != 0) fail("preemptable format while preemption is off");
      if (mm_active) fail("preemption active while disabled");
      $display("gap: minimum %0d, mean %.3f bytes", gap_min, real'(gap_sum) / real'(gap_count));
      if (real'(gap_sum) / real'(gap_count) > 12.2 || real'(gap_sum) / real'(gap_count) < 11.8)
        fail("mean gap is not 12 bytes");
      check_counters();

    end else if (test.substr(0, 7) == "preempt_") begin
      for (int i = 0; i < 480; i++) begin
        pre_frames.push_back(random_frame(
                             (i % 4 == 0) ? frame_len(
                                 1, MAX_FRAME
                             ) : frame_len(
                                 320 + 64 * add_frag, 480 + 64 * add_frag)
                             ));
        pre_release.push_back(0);
      end
      wait_cycles(10);
      if (!mm_active) fail("preemption not active with verification off");
      // release times that reach every legal point up to 256 + 64 addFragSize bytes
      express_against_pre(450, 90, 16 + 22 * add_frag);
      wait_done(300000);
      check_counters();
      fragment_coverage(256 + 64 * add_frag);
      // the preemptable backlog keeps the wire busy, so every gap is the deficit idle count's
      $display("gap: minimum %0d, maximum %0d, mean %.3f bytes", gap_min, gap_max,
               real'(gap_sum) / real'(gap_count));
      if (real'(gap_sum) / real'(gap_count) > 12.2 || real'(gap_sum) / real'(gap_count) < 11.8
          || gap_max > 15)
        fail("gaps not those of the deficit idle count");
      if (w_frag_tx == 0) fail("no frame was preempted");

    end else if (test.substr(0, 7) == "latency_" && test != "latency_off") begin
      // longest preemptable frame that has no legal point, express valid just after its start
      int longest;
      longest = 64 * (1 + add_frag) + 59;
      for (int i = 0; i < 40; i++) begin
        pre_frames.push_back(random_frame((i % 2 == 0) ? longest : frame_len(longest, 600)));
        pre_release.push_back(0);
      end
      express_against_pre(30, 6);
      wait_done(200000);
      for (int k = 0; k < ex_start.size() && k < ex_since.size(); k++) begin
        longint wait_c;
        wait_c = ex_start[k] - ex_since[k];
        if (wait_c > latency_max) latency_max = wait_c;
      end
      $display("addFragSize %0d: longest express wait %0d cycles, %.1f ns", add_frag, latency_max,
               real'(latency_max) * NS_PER_CYCLE);
      if (real'(latency_max) * NS_PER_CYCLE > LATENCY_BOUND[add_frag])
        fail("express wait above its bound");
      check_counters();

    end else if (test == "verify_success") begin
      wait_cycles(2000);
      if (verify_state != VERIFY_SUCCEEDED) fail($sformatf("verify state %s", verify_state.name()));
      if (!mm_active) fail("preemption not active after verification");
      if (w_verify == 0 || w_respond == 0) fail("no verify or respond on the wire");
      for (int i = 0; i < 60; i++) begin
        pre_frames.push_back(random_frame(frame_len(124, 1000)));
        pre_release.push_back(0);
      end
      express_against_pre(40, 200);
      wait_done(200000);
      if (w_frag_tx == 0) fail("no frame was preempted");
      check_counters();

    end else if (test == "verify_fail") begin
      wait_cycles(20 * TICK_CYCLES * 45);
      if (verify_state != VERIFY_FAILED) fail($sformatf("verify state %s", verify_state.name()));
      if (w_verify != 3) fail($sformatf("%0d verify mPackets, expected the limit of 3", w_verify));
      if (rx_drops[DROP_SMD] != 0 || verify_pulses != 0) fail("verify taken with the receive pMAC off");
      // verify mPackets MM_VERIFY_TIME ticks apart, each sent at the first boundary
      for (int k = 1; k < verify_starts.size(); k++) begin
        longint apart;
        apart = verify_starts[k] - verify_starts[k-1];
        if (apart < 40 * TICK_CYCLES - TICK_CYCLES || apart > 40 * TICK_CYCLES + 40)
          fail($sformatf("verify mPackets %0d cycles apart", apart));
      end
      for (int i = 0; i < 30; i++) begin
        pre_frames.push_back(random_frame(frame_len(124, 1000)));
        pre_release.push_back(0);
        ex_frames.push_back(random_frame(frame_len(60, 200)));
        ex_release.push_back(cyc + 300 * i);
      end
      wait_done(200000);
      if (w_pre_frames != 0 || mm_active) fail("preemption used after failed verification");
      check_counters();

    end else if (test == "latency_off") begin
      // preemption off: the express frame waits for a whole frame at most
      for (int i = 0; i < 30; i++) begin
        pre_frames.push_back(random_frame(MAX_FRAME));
        pre_release.push_back(0);
      end
      express_against_pre(20, 6);
      wait_done(200000);
      for (int k = 0; k < ex_since.size(); k++) begin
        longint wait_c;
        wait_c = ex_start[k] - ex_since[k];
        if (wait_c > latency_max) latency_max = wait_c;
      end
      $display("preemption off: longest express wait %0d cycles, %.1f ns", latency_max,
               real'(latency_max) * NS_PER_CYCLE);
      if (real'(latency_max) * NS_PER_CYCLE > LATENCY_BOUND_OFF) fail("express wait above its bound");
      check_counters();

    end else if (test == "verify_disabled") begin
      // a hold has no effect while preemption is not active
      hold <= 1'b1;
      wait_cycles(3000);
      if (verify_state != VERIFY_DISABLED || w_verify != 0) fail("verification ran while disabled");
      for (int i = 0; i < 20; i++) begin
        pre_frames.push_back(random_frame(frame_len(124, 1000)));
        pre_release.push_back(0);
      end
      wait_done(100000);
      if (w_pre_frames != 0) fail("preemptable format while disabled");
      check_counters();

    end else if (test == "hold") begin
      int rises;
      rises = 0;
      for (int i = 0; i < 120; i++) begin
        pre_frames.push_back(random_frame(frame_len(60, 1524)));
        pre_release.push_back(0);
      end
      fork
        begin
          while (pre_idx < pre_frames.size()) begin
            wait_cycles(100 + $urandom % 600);
            hold <= 1'b1;
            hold_level = 1;
            hold_rise  = cyc;
            rises++;
            wait_cycles(50 + $urandom % 300);
            hold <= 1'b0;
            hold_level = 0;
          end
        end
        express_against_pre(60, 300);
      join
      wait_done(300000);
      if (tx_events[CNT_MM_HOLD] != rises)
        fail($sformatf("CNT_MM_HOLD %0d, rises %0d", tx_events[CNT_MM_HOLD], rises));
      check_counters();

    end else if (test == "reset_mid_traffic") begin
      // reset with a preempted frame waiting, then traffic from the first cycle after it
      for (int i = 0; i < 40; i++) begin
        pre_frames.push_back(random_frame(frame_len(200, 1524)));
        pre_release.push_back(0);
      end
      fork
        express_against_pre(40, 200);
        begin
          while (!w_pre_busy) @(posedge clk);
          wait_cycles($urandom % 8);
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      @(posedge clk);
      repeat (10) begin
        @(posedge clk);
        if (tx_data != {8{XG_IDLE}} || tx_ctrl != '1) fail("transmit word not idle in reset");
      end
      forget_traffic();
      for (int i = 0; i < 30; i++) begin
        pre_frames.push_back(random_frame(frame_len(60, 1524)));
        pre_release.push_back(cyc + 1);
        ex_frames.push_back(random_frame(frame_len(60, 300)));
        ex_release.push_back(cyc + 1 + 200 * i);
      end
      rst_n = 1'b1;
      wait_done(200000);
      check_counters();

    end else if (test == "random_mix") begin
      // verification, holds, enable changes and both sources at random
      int rises;
      rises = 0;
      for (int i = 0; i < 150; i++) begin
        pre_frames.push_back(random_frame(frame_len(1, 1524)));
        pre_release.push_back(200 * i);
        ex_frames.push_back(random_frame(frame_len(1, 600)));
        ex_release.push_back(200 * i + $urandom % 2000);
      end
      fork
        begin
          repeat (12) begin
            wait_cycles(500 + $urandom % 2000);
            hold <= 1'b1;
            hold_level = 1;
            hold_rise  = cyc;
            rises++;
            wait_cycles(20 + $urandom % 200);
            hold <= 1'b0;
            hold_level = 0;
          end
        end
        begin
          repeat (3) begin
            wait_cycles(3000 + $urandom % 3000);
            cfg.mm_enable = 1'b0;
            wait_cycles($urandom % 400);
            cfg.mm_enable = 1'b1;
          end
        end
      join
      wait_done(300000);
      if (tx_events[CNT_MM_HOLD] != rises)
        fail($sformatf("CNT_MM_HOLD %0d, rises %0d", tx_events[CNT_MM_HOLD], rises));
      if (w_verify < 4) fail("verification did not restart");
      check_counters();

    end else if (test == "disable_mid_frame") begin
      // a frame preempted, then preemption disabled before its remainder goes
      for (int i = 0; i < 6; i++) begin
        pre_frames.push_back(random_frame(1500));
        pre_release.push_back(0);
      end
      wait_cycles(40);
      ex_frames.push_back(random_frame(100));
      ex_release.push_back(cyc);
      while (!w_pre_busy) @(posedge clk);
      cfg.mm_enable = 1'b0;
      ex_frames.push_back(random_frame(100));
      ex_release.push_back(cyc);
      wait_cycles(4);
      if (!mm_active) fail("preemption state changed inside a frame");
      wait_done(100000);
      if (mm_active) fail("preemption still active");
      if (w_assy != 1 || w_pre_frames != 1)
        fail($sformatf("%0d reassembled, %0d preemptable frames", w_assy, w_pre_frames));
      check_counters();

    end else if (test == "verify_restart_fail") begin
      wait_cycles(2000);
      if (verify_state != VERIFY_SUCCEEDED) fail("verification did not succeed");
      for (int i = 0; i < 6; i++) begin
        pre_frames.push_back(random_frame(1500));
        pre_release.push_back(0);
      end
      wait_cycles(40);
      ex_frames.push_back(random_frame(100));
      ex_release.push_back(cyc);
      while (!w_pre_busy) @(posedge clk);
      // restart verification, which now fails because no respond comes back
      block_respond = 1;
      cfg.mm_enable = 1'b0;
      wait_cycles(2);
      cfg.mm_enable = 1'b1;
      wait_done(200000);
      wait_cycles(20 * TICK_CYCLES * 45);
      if (verify_state != VERIFY_FAILED) fail($sformatf("verify state %s", verify_state.name()));
      if (mm_active) fail("preemption active after failed verification");
      if (w_assy != 1) fail("the preempted frame did not finish as preemptable");
      check_counters();

    end else if (test == "link_local" || test == "link_remote") begin
      int faults;
      allow_cut = 1;
      allow_loss = 1;
      faults = 0;
      for (int i = 0; i < 80; i++) begin
        pre_frames.push_back(random_frame(frame_len(124, 1524)));
        pre_release.push_back(0);
      end
      fork
        express_against_pre(40, 300);
        begin
          repeat (3) begin
            // fault the link while a preempted frame waits for its remainder
            while (!w_pre_busy) @(posedge clk);
            inject = 1;
            for (int w = 0; w < 12; w++) begin
              inj_data.push_back(
                  {2{(test == "link_local") ? XG_LF_CODE : XG_RF_CODE, 16'h0000, XG_SEQ}});
              inj_ctrl.push_back(8'h11);
            end
            while (inj_data.size() > 0) @(posedge clk);
            faults++;
            inject = 0;
            wait_cycles(1500);
          end
        end
      join
      wait_done(300000);
      if (test == "link_local" && link_local_seen == 0) fail("local fault not reported");
      if (test == "link_remote" && link_remote_seen == 0) fail("remote fault not reported");
      if (tx_drops[DROP_LINK_FAULT] == 0) fail("transmitter dropped nothing on the fault");
      if (w_cut_error == 0 || w_cut_error != w_cut) fail("a cut mPacket did not end with /E/ /T/");
      if (rx_missing > tx_drops[DROP_LINK_FAULT] + rx_drops[DROP_LINK_FAULT] + faults)
        fail($sformatf(
             "%0d frames missing, %0d and %0d counted",
             rx_missing,
             tx_drops[DROP_LINK_FAULT],
             rx_drops[DROP_LINK_FAULT]
             ));
      if (exp_ex.size() + exp_pre.size() > 2) fail("frames lost after the fault");
      $display("faults %0d: missing %0d, transmit drops %0d, receive drops %0d", faults, rx_missing,
               tx_drops[DROP_LINK_FAULT], rx_drops[DROP_LINK_FAULT]);
      check_counters();

    end else if (test == "rx_errors") begin
      run_rx_errors();

    end else if (test == "rx_header_control") begin
      run_rx_header_control();

    end else if (test == "rx_start_enum") begin
      run_rx_start_enum();

    end else begin
      fail($sformatf("unknown test %s", test));
    end

    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL: %0d errors", errors);
    $finish;
  end
