    // SHORT FRAMES AND VERIFY FAULTS
    typedef byte unsigned byte_list_t[$];

    localparam int RX_DROP_FCS = 1;
    localparam int RX_DROP_MCRC = 2;
    localparam int RX_DROP_RUNT = 3;
    localparam int RX_MM_ASSY_ERR = 21;  // places in the rx_counts list
    localparam int RX_MM_SMD_ERR = 22;
    localparam int RX_MM_FRAG_RX = 23;

    int     short_port;
    string  short_what;
    longint short_core_before [RX_COUNTS];
    longint short_model_before[RX_COUNTS];
    longint short_want        [RX_COUNTS];
    longint short_out_before  [PORTS];
    longint short_respond_before;
    int     short_cases;
    int     short_failed;
    int     short_errors_before;

    function automatic int start_smd(int count);
      int codes[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
      return codes[count&3];
    endfunction

    function automatic int continuation_smd(int count);
      int codes[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
      return codes[count&3];
    endfunction

    // Fragment count codes share the values of SMD-S
    function automatic int fragment_code(int count);
      return start_smd(count);
    endfunction

    // CRC-32 of IEEE 802.3 in its reflected form, wire octet k in bits 8k+7:8k
    function automatic bit [31:0] wire_fcs(byte_list_t data);
      bit [31:0] crc = 32'hFFFF_FFFF;
      foreach (data[i]) begin
        crc ^= 32'(data[i]);
        repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
      return ~crc;
    endfunction

    function automatic bit [31:0] wire_mcrc(byte_list_t data);
      return wire_fcs(data) ^ 32'hFFFF_0000;
    endfunction

    function automatic bit [31:0] flip_bit(bit [31:0] crc);
      return crc ^ (32'h1 << $urandom_range(0, 31));
    endfunction

    // String operands keep the shorter name from being padded
    function automatic string choose(bit which, string yes, string no);
      return which ? yes : no;
    endfunction

    function automatic byte_list_t random_bytes(int count);
      byte_list_t data;
      repeat (count) data.push_back(8'($urandom));
      return data;
    endfunction

    function automatic byte_list_t bytes_of(byte_list_t data, int from, int count);
      byte_list_t part;
      for (int i = from; i < from + count; i++) part.push_back(data[i]);
      return part;
    endfunction

    // RAW MPACKETS
    // Twelve idles keep the gap to the mPacket before it in the same raw run
    task automatic raw_head(int port, int lane, int smd_6, int smd_7);
      repeat (12) tb_raw(port, XG_IDLE, 1);
      tb_raw_idle(port, lane);
      tb_raw(port, XG_START, 1);
      repeat (5) tb_raw(port, 8'h55, 0);
      tb_raw(port, smd_6, 0);
      tb_raw(port, smd_7, 0);
    endtask

    task automatic raw_body(int port, byte_list_t data, bit [31:0] crc);
      foreach (data[i]) tb_raw(port, data[i], 0);
      for (int k = 0; k < 4; k++) tb_raw(port, crc[8*k+:8], 0);
    endtask

    // CASES
    task automatic short_begin(int port, string what);
      while (!tb_sent_all()) wait_cycles(8);
      short_port = port;
      short_what = what;
      short_errors_before = errors + tb_errors();
      rx_counts(port, short_core_before, short_model_before);
      foreach (short_want[i]) short_want[i] = 0;
      for (int q = 0; q < PORTS; q++) short_out_before[q] = tb_seen(q, 0);
      short_respond_before = tb_seen(port, 3);
    endtask

    // Every receive counter moved as expected in the core and in the model, nothing left by any
    // port, and a respond only where one is owed
    task automatic short_end(int responds = 0);
      longint core [RX_COUNTS];
      longint model[RX_COUNTS];
      string  wrong = "";
      drain(8000, 400);
      rx_counts(short_port, core, model);
      for (int i = 0; i < RX_COUNTS; i++) begin
        if (core[i] - short_core_before[i] != short_want[i])
          wrong = {wrong, $sformatf(", %s +%0d (expected +%0d)", rx_count_name(i),
                                    core[i] - short_core_before[i], short_want[i])};
        if (model[i] - short_model_before[i] != short_want[i])
          wrong = {wrong, $sformatf(", model %s +%0d (expected +%0d)", rx_count_name(i),
                                    model[i] - short_model_before[i], short_want[i])};
      end
      for (int q = 0; q < PORTS; q++)
        if (tb_seen(q, 0) != short_out_before[q])
          wrong = {wrong, $sformatf(", %0d frames left port %0d", tb_seen(q, 0) -
                                    short_out_before[q], q)};
      if (tb_seen(short_port, 3) - short_respond_before != responds)
        wrong = {wrong, $sformatf(", %0d responds sent (expected %0d)",
                                  tb_seen(short_port, 3) - short_respond_before, responds)};
      if (wrong != "") error({short_what, wrong});

      // the error log stops after 20 lines, so every failed case is also listed here
      short_cases++;
      if (errors + tb_errors() > short_errors_before) begin
        short_failed++;
        $display("case failed: %s%s", short_what, wrong);
      end
    endtask

    function automatic void crc_self_check();
      byte_list_t check;
      for (int i = 0; i < 9; i++) check.push_back(8'h31 + 8'(i));
      if (wire_fcs(check) != 32'hCBF4_3926) error("bench CRC check value");
    endfunction

    // EXPRESS AND START MPACKETS UNDER 64 BYTES
    task automatic t_rx_short_fcs();
      int lengths[8] = '{4, 5, 7, 8, 12, 59, 60, 63};
      int n = 0;
      start();
      basic_setup();
      crc_self_check();

      // express, each length from both lanes with the right FCS and one bit inverted
      foreach (lengths[k]) begin
        for (int lane = 0; lane <= 4; lane += 4) begin
          for (int good = 1; good >= 0; good--) begin
            int p = n++ % PORTS;
            byte_list_t data = random_bytes(lengths[k] - 4);
            string what = $sformatf("lane-%0d express frame of %0d bytes, %s FCS", lane,
                                    lengths[k], choose(good, "right", "wrong"));
            short_begin(p, what);
            raw_head(p, lane, 8'h55, SMD_E);
            raw_body(p, data, good ? wire_fcs(data) : flip_bit(wire_fcs(data)));
            raw_at(p, (lane + lengths[k]) % 8, what);
            tb_raw(p, XG_TERM, 1);
            short_want[1+(good ? RX_DROP_RUNT : RX_DROP_FCS)] = 1;
            short_end();
          end
        end
      end

      // single start mPackets: the frame's FCS, or a trailer that is neither FCS nor mCRC
      foreach (lengths[k]) begin
        for (int good = 1; good >= 0; good--) begin
          int p = n++ % PORTS;
          int lane = 4 * ((k + good) % 2);
          byte_list_t data = random_bytes(lengths[k] - 4);
          string what = $sformatf("lane-%0d start mPacket of %0d bytes, %s", lane, lengths[k],
                                  choose(good, "FCS", "neither trailer"));
          short_begin(p, what);
          raw_head(p, lane, 8'h55, start_smd($urandom));
          raw_body(p, data, good ? wire_fcs(data) : flip_bit(wire_fcs(data)));
          raw_at(p, (lane + lengths[k]) % 8, what);
          tb_raw(p, XG_TERM, 1);
          short_want[1+(good ? RX_DROP_RUNT : RX_DROP_FCS)] = 1;
          short_end();
        end
      end

      // a start fragment and a final continuation, under 64 bytes together
      for (int first = 8; first <= 56; first += 24) begin
        int rests[2] = '{$urandom_range(0, 3), 59 - first};
        foreach (rests[k]) begin
          for (int good = 1; good >= 0; good--) begin
            int p = n++ % PORTS;
            int lane = 4 * ((k + good) % 2);
            int count = $urandom_range(0, 3);
            byte_list_t frame_bytes = random_bytes(first + rests[k]);
            byte_list_t head = bytes_of(frame_bytes, 0, first);
            byte_list_t tail = bytes_of(frame_bytes, first, rests[k]);
            bit [31:0] trailer = wire_fcs(frame_bytes);
            string what = $sformatf("reassembly of %0d and %0d bytes, %s", first, rests[k],
                                    choose(good, "FCS", "neither trailer"));
            if (!good) begin
              do trailer = flip_bit(wire_fcs(frame_bytes));
              while (trailer == wire_mcrc(tail));
            end
            short_begin(p, what);
            raw_head(p, lane, 8'h55, start_smd(count));
            raw_body(p, head, wire_mcrc(head));
            tb_raw(p, XG_TERM, 1);
            raw_head(p, 4 - lane, continuation_smd(count), fragment_code(0));
            raw_body(p, tail, trailer);
            tb_raw(p, XG_TERM, 1);
            if (good) begin
              short_want[1+RX_DROP_RUNT] = 1;
              short_want[RX_MM_FRAG_RX]  = 1;
            end else begin
              short_want[1+RX_DROP_MCRC] = 1;
              short_want[RX_MM_ASSY_ERR] = 1;
            end
            short_end();
          end
        end
      end

      // 0 to 3 bytes after the SMD or the fragment count, too few for a CRC. The continuation
      // matches a frame in reassembly, which is dropped with it as one RUNT.
      for (int kind = 0; kind < 3; kind++) begin
        for (int bytes = 0; bytes < 4; bytes++) begin
          int p = n++ % PORTS;
          int lane = 4 * ((kind + bytes) % 2);
          int count = $urandom_range(0, 3);
          string names[3] = '{"express", "start", "continuation"};
          string what = $sformatf("lane-%0d %s mPacket with %0d bytes", lane, names[kind], bytes);
          short_begin(p, what);
          case (kind)
            0: raw_head(p, lane, 8'h55, SMD_E);
            1: raw_head(p, lane, 8'h55, start_smd(count));
            default: begin
              byte_list_t head = random_bytes(64);
              raw_head(p, 4 - lane, 8'h55, start_smd(count));
              raw_body(p, head, wire_mcrc(head));
              tb_raw(p, XG_TERM, 1);
              raw_head(p, lane, continuation_smd(count), fragment_code(0));
            end
          endcase
          repeat (bytes) tb_raw(p, $urandom_range(0, 255), 0);
          tb_raw(p, XG_TERM, 1);
          short_want[1+RX_DROP_RUNT] = 1;
          short_end();
        end
      end

      $display("short frame cases: %0d, %0d failed", short_cases, short_failed);
      finish_traffic();
    endtask

    // VERIFY AND RESPOND FAULTS
    // Fault 0 is none, then a bad mCRC, 61 zero bytes before the mCRC of 60, /E/ in place of a
    // zero byte, and 59 zero bytes with their own mCRC
    task automatic raw_verify(int port, int lane, int smd, int fault);
      byte_list_t zeros;
      byte_list_t none;
      int at = $urandom_range(0, 59);
      repeat (60) zeros.push_back(8'h00);
      raw_head(port, lane, 8'h55, smd);
      case (fault)
        0: raw_body(port, zeros, wire_mcrc(zeros));
        1: raw_body(port, zeros, flip_bit(wire_mcrc(zeros)));
        2: begin
          tb_raw(port, 8'h00, 0);
          raw_body(port, zeros, wire_mcrc(zeros));
        end
        3: begin
          for (int i = 0; i < 60; i++) tb_raw(port, i == at ? XG_ERROR : 8'h00, i == at);
          raw_body(port, none, wire_mcrc(zeros));
        end
        default: begin
          void'(zeros.pop_back());
          raw_body(port, zeros, wire_mcrc(zeros));
        end
      endcase
      tb_raw(port, XG_TERM, 1);
    endtask

    task automatic t_verify_rx_off();
      string faults[5] = '{"good", "bad mCRC", "61 zero bytes", "/E/ in the data", "59 zero bytes"};
      int p = 3;
      start();
      basic_setup();
      crc_self_check();

      // MM_RX_EN 0, then 1 for contrast
      for (int rx_on = 0; rx_on < 2; rx_on++) begin
        port_set(p, 1, 0, 0, rx_on, 0, 3);
        for (int respond = 0; respond < 2; respond++) begin
          for (int fault = 0; fault < 5; fault++) begin
            int lane = 4 * ((fault + respond) % 2);
            string what = $sformatf("MM_RX_EN %0d, lane-%0d %s, %s", rx_on, lane,
                                    choose(respond, "respond", "verify"), faults[fault]);
            short_begin(p, what);
            raw_verify(p, lane, respond ? 8'h19 : 8'h07, fault);
            if (fault != 0) short_want[RX_MM_SMD_ERR] = 1;
            short_end((fault == 0 && rx_on && !respond) ? 1 : 0);
          end
        end
      end

      $display("verify cases: %0d, %0d failed", short_cases, short_failed);
      finish_traffic();
    endtask
