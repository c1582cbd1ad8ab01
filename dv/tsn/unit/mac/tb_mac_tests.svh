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
          int starts;
          // A second /S/ can only stand at byte 4, which is lane 4 after a lane-0 start and
          // lane 0 of the next word after a lane-4 start, so it is sent after both.
          if (ctrl_chars[k] == XG_START && pos != 4) continue;
          starts = (ctrl_chars[k] == XG_START) ? 2 : 1;
          for (int s = 0; s < starts; s++) begin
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
            header_case(b, c, ctrl_chars[k] == XG_START ? 1'(s) : 1'(($urandom % 2)));
          end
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

  // START LANES
  string        lane_case;
  int           lane_cases = 0;
  int           lane_failures = 0;
  int           base_drops;
  int           base_events       [16];
  longint       base_octets;
  int           base_errors;
  fl_tsn_drop_e case_drops        [ $];  // expected receive drops of the case, in order
  int           case_frames;
  longint       case_octets;
  int           case_assy_ok;
  int           case_frag_rx;
  int           case_bad_verify;  // verify or respond ignored, counted in MM_SMD_ERR only
  int           case_responds;  // good verify mPackets the transmitter must answer
  int           base_verify;
  int           base_respond;

  task automatic begin_case(input string name);
    lane_case = name;
    base_drops = drop_seq.size();
    base_events = rx_events;
    base_octets = rx_octets;
    base_errors = errors;
    case_drops = {};
    case_frames = 0;
    case_octets = 0;
    case_assy_ok = 0;
    case_frag_rx = 0;
    case_bad_verify = 0;
    case_responds = 0;
    base_verify = verify_pulses;
    base_respond = w_respond;
  endtask

  task automatic expect_good(input bytes_t f, input bit pre, input int mpackets = 1);
    expect_frame(f, pre);
    case_frames++;
    case_octets += f.size() + 4;
    if (mpackets > 1) begin
      case_assy_ok++;
      case_frag_rx += mpackets - 1;
    end
  endtask

  // Idles up to the lane, then /S/
  task automatic put_start(input int lane);
    while (wire_b.size() % 8 != lane) put_idles(1);
    put(XG_START, 1);
  endtask

  task automatic put_data(input bytes_t f, input logic [31:0] crc);
    foreach (f[i]) put(f[i], 0);
    for (int k = 0; k < 4; k++) put(crc[8*k+:8], 0);
  endtask

  task automatic put_express(input int lane, input bytes_t f);
    put_start(lane);
    repeat (6) put(XG_PREAMBLE, 0);
    put(SMD_E, 0);
    put_data(f, fcs_of(f));
    put(XG_TERM, 1);
  endtask

  // The lane a byte will take, checked before a case relies on it
  task automatic check_lane(input int lane);
    if (wire_b.size() % 8 != lane)
      fail($sformatf(
           "%s: stimulus byte in lane %0d, meant for lane %0d", lane_case, wire_b.size() % 8, lane
           ));
  endtask

  // Recovery frame, then every expectation of the case against the counter events
  task automatic end_case();
    bytes_t g;
    int drops;
    int smd_errors;
    int assy_errors;
    g = random_frame(60 + $urandom % 80);
    put_mpacket(XG_PREAMBLE, SMD_E, g, fcs_of(g));
    expect_good(g, 0);
    send_wire();
    wait_cycles(100);

    smd_errors  = case_bad_verify;
    assy_errors = 0;
    foreach (case_drops[i]) begin
      if (case_drops[i] == DROP_SMD) smd_errors++;
      if (case_drops[i] inside {DROP_MCRC, DROP_FRAG_CNT, DROP_NO_START, DROP_NEW_START})
        assy_errors++;
    end
    drops = drop_seq.size() - base_drops;
    if (drops != case_drops.size())
      fail($sformatf("%s: %0d drops, expected %0d", lane_case, drops, case_drops.size()));
    for (int i = 0; i < drops && i < case_drops.size(); i++)
      if (drop_seq[base_drops+i] != case_drops[i])
        fail($sformatf(
             "%s: drop %0d is %s, expected %s",
             lane_case,
             i,
             drop_seq[base_drops+i].name(),
             case_drops[i].name()
             ));
    for (int i = 0; i < drops; i++)
      $display("%s: drop %s", lane_case, drop_seq[base_drops+i].name());
    if (direct_exp.size() != 0) begin
      fail($sformatf("%s: %0d expected frames not received", lane_case, direct_exp.size()));
      direct_exp = {};
      direct_pre = {};
    end
    check_delta("RX_FRAME", CNT_RX_FRAME, case_frames);
    check_delta("MM_ASSY_OK", CNT_MM_ASSY_OK, case_assy_ok);
    check_delta("MM_FRAG_RX", CNT_MM_FRAG_RX, case_frag_rx);
    check_delta("MM_SMD_ERR", CNT_MM_SMD_ERR, smd_errors);
    check_delta("MM_ASSY_ERR", CNT_MM_ASSY_ERR, assy_errors);
    if (rx_octets - base_octets != case_octets)
      fail($sformatf(
           "%s: RX_OCTETS +%0d, expected +%0d", lane_case, rx_octets - base_octets, case_octets));
    if (verify_pulses - base_verify != case_responds || w_respond - base_respond != case_responds)
      fail($sformatf("%s: %0d verify taken, %0d respond sent, expected %0d", lane_case,
                     verify_pulses - base_verify, w_respond - base_respond, case_responds));

    lane_cases++;
    if (errors != base_errors) begin
      lane_failures++;
      $display("CASE FAIL %s", lane_case);
    end
  endtask

  task automatic check_delta(input string name, input fl_tsn_cnt_e id, input int want);
    int seen;
    seen = rx_events[id] - base_events[id];
    if (seen != want) fail($sformatf("%s: %s +%0d, expected +%0d", lane_case, name, seen, want));
  endtask

  // The one start taken outside an mPacket that is still ignored: lane 0 of the word after
  // the end, when the mPacket before started in lane 4 and ended in lanes 4 to 7
  function automatic bit start_ignored(input int first_lane, input int end_at, input int start_at);
    return first_lane == 4 && end_at % 8 >= 4 && start_at == (end_at / 8 + 1) * 8;
  endfunction

  // Second /S/ at header byte 4, the one header byte in lane 0 or 4. Either the rest of the
  // header follows, or a whole header of the same kind that a restart on it would accept.
  task automatic header_start_case(input int kind, input int lane, input bit whole,
                                   input int len = 64);
    bytes_t f;
    bytes_t rest;
    int fc;
    fc = $urandom % 4;
    f  = random_frame(len);
    if (kind == 2) begin
      put_mpacket(XG_PREAMBLE, SMD_S[fc], slice(f, 0, 64), mcrc_of(slice(f, 0, 64)));
      rest = slice(f, 64, f.size() - 64);
    end

    put_idles(11);
    put_start(lane);
    repeat (3) put(XG_PREAMBLE, 0);
    check_lane((lane + 4) % 8);
    put(XG_START, 1);
    if (whole) repeat ((kind == 2) ? 5 : 6) put(XG_PREAMBLE, 0);
    else repeat ((kind == 2) ? 1 : 2) put(XG_PREAMBLE, 0);
    if (kind == 0) begin
      put(SMD_E, 0);
    end else if (kind == 1) begin
      put(SMD_S[fc], 0);
    end else begin
      put(SMD_C[fc], 0);
      put(FRAG_CNT[0], 0);
    end
    if (kind == 2) put_data(rest, fcs_of(f));
    else put_data(f, fcs_of(f));
    put(XG_TERM, 1);
    case_drops.push_back(DROP_XGMII_ERR);

    // the frame in reassembly survives a continuation cut before its SMD
    if (kind == 2) begin
      put_mpacket(SMD_C[fc], FRAG_CNT[0], rest, fcs_of(f));
      expect_good(f, 1, 2);
    end
  endtask

  // /S/ at data byte at of a frame of len bytes (len to len + 3 for the FCS, len + 4 for the
  // place of /T/), then a frame that would be good if the /S/ were taken
  task automatic body_start_case(input int lane, input int len, input int at);
    bytes_t f;
    bytes_t g;
    logic [31:0] crc;
    f   = random_frame(len);
    g   = random_frame(64 + $urandom % 64);
    crc = fcs_of(f);
    put_idles(11);
    put_start(lane);
    repeat (6) put(XG_PREAMBLE, 0);
    put(SMD_E, 0);
    for (int i = 0; i < at && i < len; i++) put(f[i], 0);
    for (int i = len; i < at; i++) put(crc[8*(i-len)+:8], 0);
    check_lane((lane + 4) % 8);
    put(XG_START, 1);
    repeat (6) put(XG_PREAMBLE, 0);
    put(SMD_E, 0);
    put_data(g, fcs_of(g));
    put(XG_TERM, 1);
    case_drops.push_back(DROP_XGMII_ERR);
  endtask

  // Two good express frames, the first ending in the given lane and the second /S/ at the
  // first place in its lane after that
  task automatic close_start_case(input int first_lane, input int end_lane, input int second_lane,
                                  input int base);
    bytes_t f;
    bytes_t g;
    int end_at;
    int start_at;
    f = random_frame(base + (end_lane - first_lane + 4) % 8);
    g = random_frame(64 + $urandom % 64);
    put_idles(11);
    put_start(first_lane);
    repeat (6) put(XG_PREAMBLE, 0);
    put(SMD_E, 0);
    put_data(f, fcs_of(f));
    check_lane(end_lane);
    end_at = wire_b.size();
    put(XG_TERM, 1);
    put_express(second_lane, g);
    start_at = wire_b.size() - g.size() - 13;
    if (start_at - end_at > 8) fail($sformatf("%s: second /S/ misplaced", lane_case));

    expect_good(f, 0);
    if (!start_ignored(first_lane, end_at, start_at)) expect_good(g, 0);
  endtask

  // An SMD value that is none of the table's, nor a preamble byte
  function automatic byte unsigned bad_smd();
    byte unsigned b;
    do b = 8'($urandom);
    while (b == XG_PREAMBLE || b == SMD_E || b == SMD_V || b == SMD_R
           || smd_index(b, SMD_S) >= 0 || smd_index(b, SMD_C) >= 0);
    return b;
  endfunction

  // A first mPacket that is dropped or ignored before its end runs on in data bytes up to an
  // /S/, which ends it and starts nothing, so the good frame behind that /S/ is not taken.
  task automatic drop_start_case(input int kind, input int first_lane, input int second_lane);
    bytes_t f;
    bytes_t g;
    int at;
    f = random_frame(64 + $urandom % 64);
    g = random_frame(64 + $urandom % 64);
    put_idles(11);
    put_start(first_lane);
    case (kind)
      0: begin  // bad SMD
        repeat (6) put(XG_PREAMBLE, 0);
        put(bad_smd(), 0);
        foreach (f[i]) put(f[i], 0);
        case_drops.push_back(DROP_SMD);
      end
      1: begin  // /E/ in the body
        repeat (6) put(XG_PREAMBLE, 0);
        put(SMD_E, 0);
        at = $urandom % 60;
        foreach (f[i]) begin
          if (i == at) put(XG_ERROR, 1);
          else put(f[i], 0);
        end
        case_drops.push_back(DROP_XGMII_ERR);
      end
      2: begin  // oversize
        f = random_frame(MAX_FRAME + 1 + $urandom % 8);
        repeat (6) put(XG_PREAMBLE, 0);
        put(SMD_E, 0);
        put_data(f, fcs_of(f));
        case_drops.push_back(DROP_OVERSIZE);
      end
      3: begin  // continuation with no start
        repeat (5) put(XG_PREAMBLE, 0);
        put(SMD_C[$urandom%4], 0);
        put(FRAG_CNT[0], 0);
        foreach (f[i]) put(f[i], 0);
        case_drops.push_back(DROP_NO_START);
      end
      4: begin  // verify cut short
        repeat (6) put(XG_PREAMBLE, 0);
        put(SMD_V, 0);
        repeat (20) put(8'h00, 0);
        while (wire_b.size() % 8 != second_lane) put(8'h00, 0);
        case_bad_verify++;
      end
      default: begin  // /E/ in the preamble
        at = 1 + $urandom % 6;
        for (int i = 1; i <= 6; i++) begin
          if (i == at) put(XG_ERROR, 1);
          else put(XG_PREAMBLE, 0);
        end
        put(SMD_E, 0);
        foreach (f[i]) put(f[i], 0);
        case_drops.push_back(DROP_XGMII_ERR);
      end
    endcase

    if (kind != 4) begin
      repeat (1 + $urandom % 8) put(8'($urandom), 0);
      while (wire_b.size() % 8 != second_lane) put(8'($urandom), 0);
    end
    check_lane(second_lane);
    put(XG_START, 1);
    repeat (6) put(XG_PREAMBLE, 0);
    put(SMD_E, 0);
    put_data(g, fcs_of(g));
    put(XG_TERM, 1);
  endtask

  task automatic run_rx_start_lanes();
    string drop_kinds[6] = '{
        "bad SMD", "/E/ in the body", "oversize", "continuation with no start",
        "verify cut at its data", "/E/ in the preamble"
    };
    string kinds[3] = '{"express", "start", "continuation"};
    string after;
    int len;
    direct = 1;
    inject = 1;
    block_respond_out = 1;

    // second /S/ in lane 0 of a lane-4 preamble
    for (int n = 0; n < 3; n++) begin
      len = (n == 0) ? 64 : (n == 1) ? 65 + $urandom % 135 : 200;
      begin_case($sformatf("lane-4 preamble /S/, %0d-byte frame", len));
      header_start_case(0, 4, 0, len);
      end_case();
    end

    // /S/ in the other start lane at every data byte it can reach, each FCS byte and the /T/
    for (int lane = 0; lane <= 4; lane += 4) begin
      for (int at = 4; at <= 100; at += 8) begin
        for (len = (at < 100) ? 100 : 96; len <= 100; len++) begin
          begin_case($sformatf("lane-%0d start, /S/ at byte %0d of %0d", lane, at, len));
          body_start_case(lane, len, at);
          end_case();
        end
      end
    end

    // next start within a word of the /T/
    for (int end_lane = 0; end_lane < 8; end_lane++) begin
      for (int n = 0; n < 2; n++) begin
        int first_lane;
        int second_lane;
        first_lane  = (end_lane < 4 && n == 1) ? 0 : 4;
        second_lane = (first_lane == 0) ? 4 : 0;
        begin_case($sformatf(
                   "lane-%0d start, /T/ in lane %0d, next /S/ in lane %0d",
                   first_lane,
                   end_lane,
                   second_lane
                   ));
        close_start_case(first_lane, end_lane, second_lane, 64 + 8 * ($urandom % 16));
        end_case();
      end
    end

    // second /S/ at byte 4 of each header kind
    for (int kind = 0; kind < 3; kind++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        for (int whole = 0; whole < 2; whole++) begin
          len   = (kind == 2) ? 128 + $urandom % 72 : 64 + $urandom % 100;
          after = whole ? "whole header" : "rest of header";
          begin_case($sformatf(
                     "%s, lane-%0d start, /S/ at byte 4, %s after it", kinds[kind], lane, after));
          header_start_case(kind, lane, 1'(whole), len);
          end_case();
        end
      end
    end

    // /S/ after an early drop, in the lane of the first /S/ and in the other
    cfg.mm_rx_enable = 1'b1;
    for (int kind = 0; kind < 6; kind++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        for (int same_lane = 1; same_lane >= 0; same_lane--) begin
          int second_lane;
          second_lane = same_lane ? lane : 4 - lane;
          begin_case($sformatf(
                     "%s, lane-%0d start, /S/ in lane %0d after the drop",
                     drop_kinds[kind],
                     lane,
                     second_lane
                     ));
          drop_start_case(kind, lane, second_lane);
          end_case();
        end
      end
    end

    $display("start lane cases: %0d, %0d failed", lane_cases, lane_failures);
  endtask

  // SHORT FRAMES
  task automatic put_head(input int lane, input byte unsigned smd_6, input byte unsigned smd_7);
    put_idles(11);
    put_start(lane);
    repeat (5) put(XG_PREAMBLE, 0);
    put(smd_6, 0);
    put(smd_7, 0);
  endtask

  function automatic logic [31:0] flip_bit(input logic [31:0] crc);
    return crc ^ (32'h1 << ($urandom % 32));
  endfunction

  // len counts the FCS, and the /T/ lands in the lane that len gives
  task automatic short_frame(input int lane, input byte unsigned smd, input int len, input bit good);
    bytes_t f;
    f = random_frame(len - 4);
    put_head(lane, XG_PREAMBLE, smd);
    put_data(f, good ? fcs_of(f) : flip_bit(fcs_of(f)));
    check_lane((lane + len) % 8);
    put(XG_TERM, 1);
    case_drops.push_back(good ? DROP_RUNT : DROP_FCS);
  endtask

  // A start fragment of first bytes with its mCRC and a final continuation, under 64 bytes with
  // the FCS. A bad final trailer is built so that it cannot match the continuation's own mCRC.
  task automatic short_reassembly(input int lane, input int first, input int rest, input bit good);
    bytes_t f;
    bytes_t tail;
    logic [31:0] trailer;
    int fc;
    fc = $urandom % 4;
    f  = random_frame(first + rest);
    tail = slice(f, first, rest);
    trailer = fcs_of(f);
    if (!good) begin
      do trailer = flip_bit(fcs_of(f));
      while (trailer == mcrc_of(tail));
    end

    put_head(lane, XG_PREAMBLE, SMD_S[fc]);
    put_data(slice(f, 0, first), mcrc_of(slice(f, 0, first)));
    put(XG_TERM, 1);
    put_head(4 - lane, SMD_C[fc], FRAG_CNT[0]);
    put_data(tail, trailer);
    put(XG_TERM, 1);

    if (good) begin
      case_drops.push_back(DROP_RUNT);
      case_frag_rx++;
    end else begin
      case_drops.push_back(DROP_MCRC);
    end
  endtask

  // 0 to 3 bytes after the SMD or the fragment count, too few for a CRC. A continuation follows
  // a start fragment so that its header matches, and the frame in reassembly is dropped with it
  // as one RUNT.
  task automatic too_short(input int lane, input int kind, input int count);
    bytes_t f;
    int fc;
    fc = $urandom % 4;
    if (kind == 2) begin
      f = random_frame(64);
      put_head(lane, XG_PREAMBLE, SMD_S[fc]);
      put_data(f, mcrc_of(f));
      put(XG_TERM, 1);
    end

    case (kind)
      0: put_head(lane, XG_PREAMBLE, SMD_E);
      1: put_head(lane, XG_PREAMBLE, SMD_S[fc]);
      default: put_head(lane, SMD_C[fc], FRAG_CNT[0]);
    endcase
    repeat (count) put(8'($urandom), 0);
    put(XG_TERM, 1);
    case_drops.push_back(DROP_RUNT);

    // nothing left in reassembly, so the next start is no NEW_START
    if (kind == 2) begin
      f = random_frame(60 + $urandom % 40);
      put_head(lane, XG_PREAMBLE, SMD_S[(fc+1)%4]);
      put_data(f, fcs_of(f));
      put(XG_TERM, 1);
      expect_good(f, 1);
    end
  endtask

  task automatic run_rx_short_fcs();
    string kinds[3] = '{"express", "start", "continuation"};
    direct = 1;
    inject = 1;
    block_respond_out = 1;

    // right FCS, then the same length with one FCS bit inverted
    for (int lane = 0; lane <= 4; lane += 4) begin
      for (int len = 4; len < 64; len++) begin
        begin_case($sformatf("lane-%0d express frame of %0d bytes", lane, len));
        short_frame(lane, SMD_E, len, 1);
        short_frame(lane, SMD_E, len, 0);
        end_case();
      end
    end

    // single start mPackets, FCS or neither trailer
    for (int lane = 0; lane <= 4; lane += 4) begin
      for (int len = 4; len < 64; len++) begin
        begin_case($sformatf("lane-%0d start mPacket of %0d bytes", lane, len));
        short_frame(lane, SMD_S[$urandom%4], len, 1);
        short_frame(lane, SMD_S[$urandom%4], len, 0);
        end_case();
      end
    end

    // reassembled frames of 12 to 63 bytes
    for (int first = 8; first <= 56; first += 8) begin
      int rests[4];
      rests = '{0, $urandom_range(1, 3), 59 - first, $urandom_range(0, 59 - first)};
      foreach (rests[k]) begin
        for (int good = 1; good >= 0; good--) begin
          int lane;
          string trailer;
          lane = 4 * ((first / 8 + k + good) % 2);
          trailer = good ? "FCS" : "neither";
          begin_case($sformatf("lane-%0d reassembly of %0d and %0d bytes, %s trailer", lane, first,
                               rests[k], trailer));
          short_reassembly(lane, first, rests[k], 1'(good));
          end_case();
        end
      end
    end

    for (int kind = 0; kind < 3; kind++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        for (int count = 0; count < 4; count++) begin
          begin_case($sformatf("lane-%0d %s mPacket with %0d bytes", lane, kinds[kind], count));
          too_short(lane, kind, count);
          end_case();
        end
      end
    end

    $display("short frame cases: %0d, %0d failed", lane_cases, lane_failures);
  endtask

  // VERIFY AND RESPOND FAULTS
  // Fault 0 is none, then a bad mCRC, 61 zero bytes before the mCRC of 60, /E/ in place of a
  // data byte, and 59 data bytes with their own mCRC.
  task automatic put_verify(input int lane, input byte unsigned smd, input int fault);
    bytes_t zeros;
    bytes_t none;
    int at;
    for (int i = 0; i < VERIFY_BYTES; i++) zeros.push_back(8'h00);
    put_head(lane, XG_PREAMBLE, smd);
    case (fault)
      0: put_data(zeros, mcrc_of(zeros));
      1: put_data(zeros, flip_bit(mcrc_of(zeros)));
      2: begin
        put(8'h00, 0);
        put_data(zeros, mcrc_of(zeros));
      end
      3: begin
        at = $urandom % VERIFY_BYTES;
        foreach (zeros[i]) put((i == at) ? XG_ERROR : zeros[i], i == at);
        put_data(none, mcrc_of(zeros));
      end
      default: begin
        void'(zeros.pop_back());
        put_data(zeros, mcrc_of(zeros));
      end
    endcase
    put(XG_TERM, 1);
  endtask

  task automatic run_verify_rx_off();
    string faults[5] = '{"good", "bad mCRC", "61 zero bytes", "/E/ in the data", "59 data bytes"};
    direct = 1;
    inject = 1;
    block_respond_out = 1;

    // pMAC off first, then on for contrast
    for (int rx_on = 0; rx_on < 2; rx_on++) begin
      cfg.mm_rx_enable = 1'(rx_on);
      for (int respond = 0; respond < 2; respond++) begin
        for (int fault = 0; fault < 5; fault++) begin
          for (int lane = 0; lane <= 4; lane += 4) begin
            string kind;
            kind = respond ? "respond" : "verify";
            begin_case($sformatf("MM_RX_EN %0d, lane-%0d %s, %s", rx_on, lane, kind, faults[fault]));
            put_verify(lane, respond ? SMD_R : SMD_V, fault);
            if (fault != 0) case_bad_verify++;
            else if (rx_on && !respond) case_responds++;
            end_case();
          end
        end
      end
    end

    $display("verify cases: %0d, %0d failed", lane_cases, lane_failures);
  endtask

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

    end else if (test == "rx_start_lanes") begin
      run_rx_start_lanes();

    end else if (test == "rx_start_enum") begin
      run_rx_start_enum();

    end else if (test == "rx_short_fcs") begin
      run_rx_short_fcs();

    end else if (test == "verify_rx_off") begin
      run_verify_rx_off();

    end else begin
      fail($sformatf("unknown test %s", test));
    end

    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL: %0d errors", errors);
    $finish;
  end
