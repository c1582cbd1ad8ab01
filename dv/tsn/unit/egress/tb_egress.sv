// Unit testbench of the Foula-TSN egress with buffer, release and transmit MAC models.
module tb_egress;
  import fl_tsn_pkg::*;

  localparam int RD_LATENCY = 3;
  localparam int READ_WAIT = 16;
  localparam int READ_STEP = 4;
  localparam int READ_SLOTS = 16;  // bank slots, read lane of port p is lane 8 + p
  localparam int MAC_WORD_COST = 272;  // hundredths of a cycle per XGMII word
  localparam int MAC_BURST = 3;
  localparam int MAC_GAP_COST = 680;  // inter-frame gap and preamble, 2.5 words
  localparam int MAX_CELLS_HELD = 1800;
  localparam int LATENCY_LIMIT = 40;  // cycles from descriptor to sop with prompt reads

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  longint watchdog_limit = 400000;

  always #5 clk = ~clk;

  // DUT
  fl_tsn_port_cfg_t [NUM_PORTS-1:0]             port_cfg;
  fl_tsn_glb_cfg_t                              glb_cfg;
  logic             [     NS_W-1:0]             time_ns;
  logic                                         time_valid;
  logic             [NUM_PORTS-1:0]             desc_valid;
  fl_tsn_desc_t     [NUM_PORTS-1:0]             desc;
  logic             [NUM_PORTS-1:0]             rd_valid;
  fl_tsn_rd_req_t   [NUM_PORTS-1:0]             rd_req;
  logic             [NUM_PORTS-1:0]             rd_ready;
  logic             [NUM_PORTS-1:0]             rd_data_valid;
  logic             [NUM_PORTS-1:0][ ROW_W-1:0] rd_data;
  logic             [NUM_PORTS-1:0]             rd_reader;
  logic             [NUM_PORTS-1:0][CELL_W-1:0] rd_next;
  logic             [NUM_PORTS-1:0]             rel_valid;
  fl_tsn_rel_t      [NUM_PORTS-1:0]             rel;
  logic             [NUM_PORTS-1:0]             rel_ready;
  logic             [NUM_PORTS-1:0]             ex_valid;
  fl_tsn_tx_word_t  [NUM_PORTS-1:0]             ex_word;
  logic             [NUM_PORTS-1:0]             ex_ready;
  logic             [NUM_PORTS-1:0]             pre_valid;
  fl_tsn_tx_word_t  [NUM_PORTS-1:0]             pre_word;
  logic             [NUM_PORTS-1:0]             pre_ready;
  logic             [NUM_PORTS-1:0]             hold;
  logic             [NUM_PORTS-1:0]             mm_active;
  fl_tsn_tbl_req_t                              tbl_req;
  fl_tsn_tbl_rsp_t                              tbl_rsp;
  logic             [NUM_PORTS-1:0]             gcl_change;
  logic             [NUM_PORTS-1:0]             gcl_done;
  logic             [NUM_PORTS-1:0]             gcl_error;
  fl_tsn_cnt_evt_t  [NUM_PORTS-1:0]             cnt;

  fl_tsn_egress #(
      .READ_WAIT   (READ_WAIT),
      .READ_STEP   (READ_STEP),
      .READ_LATENCY(RD_LATENCY)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_port_cfg     (port_cfg),
      .i_glb_cfg      (glb_cfg),
      .i_time_ns      (time_ns),
      .i_time_valid   (time_valid),
      .i_desc_valid   (desc_valid),
      .i_desc         (desc),
      .o_rd_valid     (rd_valid),
      .o_rd_req       (rd_req),
      .i_rd_ready     (rd_ready),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .i_rd_reader    (rd_reader),
      .i_rd_next      (rd_next),
      .o_rel_valid    (rel_valid),
      .o_rel          (rel),
      .i_rel_ready    (rel_ready),
      .o_ex_valid     (ex_valid),
      .o_ex_word      (ex_word),
      .i_ex_ready     (ex_ready),
      .o_pre_valid    (pre_valid),
      .o_pre_word     (pre_word),
      .i_pre_ready    (pre_ready),
      .o_hold         (hold),
      .i_mm_active    (mm_active),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp),
      .i_gcl_change   (gcl_change),
      .o_gcl_done     (gcl_done),
      .o_gcl_error    (gcl_error),
      .o_cnt          (cnt)
  );

  // TEST CONTROL
  string test_name;
  int seed;
  int errors = 0;
  int active_ports;  // traffic goes to ports below this
  int load_pct;  // chance of a new descriptor per port and cycle
  int wait_max;  // largest extra read wait
  int rel_ready_pct;
  int mac_preempt;  // the MAC model preempts preemptable frames
  int min_len;
  int max_len;
  int multicast_pct;
  bit sdu_random;
  bit stop_traffic = 1'b0;
  int burst_left = 0;
  bit lat_mode = 1'b0;
  bit n5_mode = 1'b0;
  longint lat_next = 0;
  bit wait_fixed = 1'b0;  // every read waits for its lane's own bank slot
  int frames_to_send;

  task automatic fail(input string msg);
    $display("ERROR %0d: %s", cyc, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // FRAME STORE
  // Frames live in the bench's own cid memory, keyed by their head cid.
  logic [7:0] cell_mem[NUM_CELLS][CELL_BYTES];
  int link_mem[NUM_CELLS];
  bit cell_used[NUM_CELLS];
  int free_q[$];
  // A copy is released when its last row is read, before the MAC has taken its last word, so
  // freed cells wait before reuse to keep the frame's expected bytes intact until it is checked.
  int quarantine_q[$];
  longint quarantine_at[$];
  int quarantine_head[$];
  int head_unsent[NUM_CELLS];  // copies of a frame still to be checked on a transmit source
  localparam int QUARANTINE_CYCLES = 5000;
  int head_len[NUM_CELLS];
  bit head_vlan[NUM_CELLS];
  bit head_rtag[NUM_CELLS];
  int head_ncells[NUM_CELLS];
  int head_copies[NUM_CELLS];
  int head_id[NUM_CELLS];
  int cell_head[NUM_CELLS];
  int next_id = 1;

  // Copies per port and head
  bit copy_live[NUM_PORTS][NUM_CELLS];
  bit copy_drop[NUM_PORTS][NUM_CELLS];
  bit copy_sent[NUM_PORTS][NUM_CELLS];
  int copy_act[NUM_PORTS][NUM_CELLS];
  int copy_seq[NUM_PORTS][NUM_CELLS];
  int copy_tc[NUM_PORTS][NUM_CELLS];
  int copy_rows_read[NUM_PORTS][NUM_CELLS];
  longint copy_t0[NUM_PORTS][NUM_CELLS];
  longint lat_start[NUM_PORTS];  // descriptor cycle of the frame each port is sending alone
  int lat_max = 0;
  int lat_min = 1 << 30;
  int lat_count = 0;
  int exp_q[NUM_PORTS][NUM_TC][$];  // heads of each class in enqueue order

  int sent_frames = 0;
  int dropped_expected[NUM_PORTS];
  int dropped_counted[NUM_PORTS];
  int copies_issued = 0;
  int copies_released = 0;
  int cells_held = 0;
  int order_log[NUM_PORTS][2][$];  // classes in the order their frames were sent
  int id_head[int];
  int last_head = -1;
  bit [1:0] copy_src_ok[NUM_PORTS][NUM_CELLS];  // sources its class had while it was queued
  int copy_offer[NUM_PORTS][NUM_CELLS];  // source that first offered it, -1 before
  longint copy_offer_cyc[NUM_PORTS][NUM_CELLS];
  bit copy_express[NUM_PORTS][NUM_CELLS];  // begun as an express frame
  longint copy_sop_cyc[NUM_PORTS][NUM_CELLS];
  longint copy_eop_cyc[NUM_PORTS][NUM_CELLS];
  int offered_id[NUM_PORTS][2];

  // Scripted frames for port 0, each issued a gap after the one before
  typedef struct {
    int tc;
    int len;
    int gap;
  } script_t;

  script_t script_q[$];
  int script_heads[$];
  longint script_next = 0;

  function automatic int edit_len_of(input int len, input bit rtag, input int act);
    if (act == RTAG_INSERT && !rtag) return len + RTAG_BYTES;
    if (act == RTAG_REMOVE && rtag) return len - RTAG_BYTES;
    return len;
  endfunction

  function automatic int total_dropped();
    int n;
    n = 0;
    for (int p = 0; p < NUM_PORTS; p++) n += dropped_expected[p];
    return n;
  endfunction

  function automatic int rows_of(input int len);
    return (len + ROW_BYTES - 1) / ROW_BYTES;
  endfunction

  // Builds a frame in fresh cid_list; returns the head or -1 when cid_list run short.
  function automatic int make_frame(input int len, input bit vlan, input bit rtag);
    int ncells;
    int cid_list[MAX_FRAME_CELLS];
    int etype_at;
    logic [7:0] bytes[MAX_FRAME];
    ncells = (len + CELL_BYTES - 1) / CELL_BYTES;
    if (free_q.size() < ncells || cells_held + ncells > MAX_CELLS_HELD) return -1;
    for (int k = 0; k < ncells; k++) begin
      cid_list[k] = free_q.pop_front();
      cell_used[cid_list[k]] = 1'b1;
      cell_head[cid_list[k]] = cid_list[0];
    end
    cells_held += ncells;
    for (int b = 0; b < len; b++) bytes[b] = 8'($urandom);
    // DA and SA carrying the frame id, optional VLAN tag and R-TAG
    {bytes[2], bytes[3], bytes[4], bytes[5]} = 32'(next_id);
    bytes[6] = 8'hA0;
    bytes[7] = 8'h5A;
    {bytes[8], bytes[9], bytes[10], bytes[11]} = 32'(next_id);
    etype_at = 12;
    if (vlan) begin
      bytes[12] = 8'h81;
      bytes[13] = 8'h00;
      etype_at  = 16;
    end
    if (rtag) begin
      bytes[etype_at]   = 8'hF1;
      bytes[etype_at+1] = 8'hC1;
      bytes[etype_at+2] = 8'h00;
      bytes[etype_at+3] = 8'h00;
      etype_at += 6;
    end
    bytes[etype_at]   = 8'h08;
    bytes[etype_at+1] = 8'h00;
    for (int b = 0; b < ncells * CELL_BYTES; b++) begin
      cell_mem[cid_list[b/CELL_BYTES]][b%CELL_BYTES] = (b < len) ? bytes[b] : 8'hEE;
    end
    for (int k = 0; k < ncells; k++) begin
      link_mem[cid_list[k]] = (k + 1 < ncells) ? cid_list[k+1] : 32'($urandom_range(NUM_CELLS - 1));
    end
    head_len[cid_list[0]] = len;
    head_vlan[cid_list[0]] = vlan;
    head_rtag[cid_list[0]] = rtag;
    head_ncells[cid_list[0]] = ncells;
    head_copies[cid_list[0]] = 0;
    head_unsent[cid_list[0]] = 0;
    head_id[cid_list[0]] = next_id;
    id_head[next_id] = cid_list[0];
    next_id++;
    return cid_list[0];
  endfunction

  function automatic void free_frame(input int head);
    int cid;
    cid = head;
    for (int k = 0; k < head_ncells[head]; k++) begin
      int nxt;
      nxt = link_mem[cid];
      cell_used[cid] = 1'b0;
      quarantine_q.push_back(cid);
      quarantine_at.push_back(cyc);
      quarantine_head.push_back(head);
      cid = nxt;
    end
    cells_held -= head_ncells[head];
  endfunction

  function automatic logic [7:0] stored_byte(input int head, input int b);
    int cid;
    cid = head;
    for (int k = 0; k < b / CELL_BYTES; k++) cid = link_mem[cid];
    return cell_mem[cid][b%CELL_BYTES];
  endfunction

  // Expected bytes of a copy after its R-TAG edit
  function automatic int expected_bytes(input int port, input int head, output logic [7:0] dst[]);
    logic [7:0] src[$];
    int at;
    int act;
    int len;
    len = head_len[head];
    act = copy_act[port][head];
    for (int b = 0; b < len; b++) src.push_back(stored_byte(head, b));
    at = head_vlan[head] ? 16 : 12;
    if (act == RTAG_INSERT && !head_rtag[head]) begin
      src.insert(at, copy_seq[port][head][7:0]);
      src.insert(at, copy_seq[port][head][15:8]);
      src.insert(at, 8'h00);
      src.insert(at, 8'h00);
      src.insert(at, 8'hC1);
      src.insert(at, 8'hF1);
    end else if (act == RTAG_INSERT && head_rtag[head]) begin
      src[at+4] = copy_seq[port][head][15:8];
      src[at+5] = copy_seq[port][head][7:0];
    end else if (act == RTAG_REMOVE && head_rtag[head]) begin
      for (int k = 0; k < RTAG_BYTES; k++) src.delete(at);
    end
    dst = new[src.size()];
    foreach (src[k]) dst[k] = src[k];
    return src.size();
  endfunction

  // CONFIGURATION
  task automatic set_config();
    glb_cfg = '0;
    glb_cfg.step_threshold = 32'd1000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = 1'b1;
      for (int c = 0; c < NUM_TC; c++) begin
        port_cfg[p].max_sdu[c] = sdu_random ? LEN_W'($urandom_range(MAX_FRAME + 6, 200)) :
            LEN_W'(MAX_FRAME + RTAG_BYTES);
      end
      port_cfg[p].tc_preempt = mac_preempt != 0 ? NUM_TC'($urandom) : '0;
      port_cfg[p].gate_fallback = '1;
    end
  endtask

  // DESCRIPTOR SOURCE
  task automatic issue_frame(input int ports_mask, input int tc, input int len, input bit vlan,
                             input bit rtag);
    int head;
    head = make_frame(len, vlan, rtag);
    last_head = head;
    if (head < 0) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports_mask[p]) begin
        int act;
        int elen;
        act = $urandom_range(3);
        copy_live[p][head] = 1'b1;
        copy_sent[p][head] = 1'b0;
        copy_act[p][head] = act;
        copy_seq[p][head] = $urandom_range(16'hFFFF);
        copy_tc[p][head] = tc;
        copy_rows_read[p][head] = 0;
        copy_t0[p][head] = cyc;
        copy_src_ok[p][head] = 2'b01 << int'(mm_active[p] && port_cfg[p].tc_preempt[tc]);
        copy_offer[p][head] = -1;
        copy_offer_cyc[p][head] = -1;
        copy_express[p][head] = 1'b0;
        copy_sop_cyc[p][head] = -1;
        copy_eop_cyc[p][head] = -1;
        elen = edit_len_of(len, rtag, act);
        copy_drop[p][head] = elen > int'(port_cfg[p].max_sdu[tc]);
        if (copy_drop[p][head]) begin
          dropped_expected[p]++;
        end else begin
          exp_q[p][tc].push_back(head);
          head_unsent[head]++;
        end
        head_copies[head]++;
        copies_issued++;
        desc_valid[p] <= 1'b1;
        desc[p] <= '{
            head: CELL_W'(head),
            ncells: NCELLS_W'(head_ncells[head]),
            len: LEN_W'(len),
            tc: TC_W'(tc),
            vlan: vlan,
            rtag: rtag,
            seq: SEQ_W'(copy_seq[p][head]),
            act: fl_tsn_rtag_e'(act)
        };
      end
    end
  endtask

  function automatic int random_len();
    int pick;
    pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(min_len + 20 > max_len ? max_len : min_len + 20, min_len);
    if (pick < 60) return max_len;
    return $urandom_range(max_len, min_len);
  endfunction

  // BUFFER READ MODEL
  typedef struct {
    longint due;
    int     port;
    int     cid;
    int     bank;
    bit     reader;
  } rd_ret_t;

  rd_ret_t ret_q[NUM_PORTS][$];
  int rd_wait[NUM_PORTS];
  bit rd_seen[NUM_PORTS];
  longint rd_since[NUM_PORTS];

  // A read is always taken in its lane's own slot for the bank, and sometimes earlier.
  function automatic bit own_slot(input int p, input int bank);
    return int'(cyc % READ_SLOTS) == (NUM_PORTS + p + READ_STEP * bank) % READ_SLOTS;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_ready[p] = rd_valid[p] &&
          (wait_max == 0 || own_slot(p, int'(rd_req[p].bank)) || (rd_seen[p] && rd_wait[p] == 0));
    end
  end

  // TRANSMIT MAC MODEL
  int mac_credit[NUM_PORTS];
  longint rx_sop_ns[NUM_PORTS][2];  // network time of each source's last sop
  int mac_src[NUM_PORTS];  // 0 express, 1 preemptable, -1 between frames
  bit pre_open[NUM_PORTS];  // preemptable frame started and not finished
  int pre_words_sent[NUM_PORTS];
  int pre_words_total[NUM_PORTS];
  logic [7:0] rx_bytes[NUM_PORTS][2][$];
  int rx_len[NUM_PORTS][2];
  bit rx_in_frame[NUM_PORTS][2];
  bit mac_pause[NUM_PORTS];  // no new frame is begun, as while the link is busy elsewhere
  bit pre_mm[NUM_PORTS];  // the preemptable frame in progress began with preemption active

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit can;
      can = rst_n && (mac_credit[p] >= MAC_WORD_COST);
      ex_ready[p] = 1'b0;
      pre_ready[p] = 1'b0;
      if (can) begin
        if (mac_src[p] == 0) begin
          ex_ready[p] = 1'b1;
        end else if (mac_src[p] == 1) begin
          pre_ready[p] = 1'b1;
        end
      end
    end
  end

  // Chooses the next source between frames: express first, then a preempted or new frame.
  function automatic int mac_choose(input int p);
    if (mac_pause[p]) return -1;
    if (ex_valid[p]) return 0;
    if ((pre_valid[p] || pre_open[p]) && !(hold[p] && mm_active[p])) return 1;
    return -1;
  endfunction

  function automatic int word_id(input fl_tsn_tx_word_t w);
    return {w.data[16+:8], w.data[24+:8], w.data[32+:8], w.data[40+:8]};
  endfunction

  task automatic take_word(input int p, input int s, input fl_tsn_tx_word_t w);
    if (w.sop && lat_mode && p == 0) begin
      int lat;
      lat = int'(cyc - lat_start[0]);
      lat_count++;
      if (lat > lat_max) lat_max = lat;
      if (lat < lat_min) lat_min = lat;
    end
    if (w.sop) rx_sop_ns[p][s] = now_ns();
    if (w.sop && id_head.exists(word_id(w))) begin
      copy_sop_cyc[p][id_head[word_id(w)]] = cyc;
      copy_express[p][id_head[word_id(w)]] = (s == 0) || !mm_active[p];
    end
    if (w.sop) begin
      if (rx_in_frame[p][s]) fail($sformatf("port %0d source %0d: sop inside a frame", p, s));
      rx_in_frame[p][s] = 1'b1;
      rx_bytes[p][s].delete();
      rx_len[p][s] = int'(w.len);
    end else if (!rx_in_frame[p][s]) begin
      fail($sformatf("port %0d source %0d: word outside a frame", p, s));
    end
    for (int i = 0; i < 8; i++) begin
      if (!w.eop || i <= int'(w.last)) rx_bytes[p][s].push_back(w.data[8*i+:8]);
    end
    if (w.eop) begin
      rx_in_frame[p][s] = 1'b0;
      check_frame(p, s);
    end
  endtask

  // FRAME CHECK
  task automatic check_frame(input int p, input int s);
    int id;
    int head;
    int tc;
    int n;
    logic [7:0] exp[];
    if (rx_bytes[p][s].size() < 12) begin
      fail($sformatf("port %0d: frame of %0d bytes", p, rx_bytes[p][s].size()));
      return;
    end
    id   = {rx_bytes[p][s][8], rx_bytes[p][s][9], rx_bytes[p][s][10], rx_bytes[p][s][11]};
    head = -1;
    for (int c = 0; c < NUM_TC; c++) begin
      if (exp_q[p][c].size() != 0 && head_id[exp_q[p][c][0]] == id) begin
        head = exp_q[p][c][0];
        tc   = c;
      end
    end
    if (head < 0) begin
      fail($sformatf("port %0d: frame id %0d is not the oldest of any class", p, id));
      return;
    end
    void'(exp_q[p][tc].pop_front());
    order_log[p][s].push_back(tc);
    if (!copy_src_ok[p][head][s]) begin
      fail($sformatf("port %0d: class %0d frame on source %0d", p, tc, s));
    end
    copy_eop_cyc[p][head] = cyc;
    n = expected_bytes(p, head, exp);
    if (rx_len[p][s] != n)
      fail($sformatf("port %0d id %0d: len %0d, expected %0d", p, id, rx_len[p][s], n));
    if (rx_bytes[p][s].size() != n) begin
      fail($sformatf("port %0d id %0d: %0d bytes, expected %0d", p, id, rx_bytes[p][s].size(), n));
    end else begin
      for (int b = 0; b < n; b++) begin
        if (rx_bytes[p][s][b] != exp[b]) begin
          fail($sformatf(
               "port %0d id %0d act %0d: byte %0d is %h, expected %h",
               p,
               id,
               copy_act[p][head],
               b,
               rx_bytes[p][s][b],
               exp[b]
               ));
          break;
        end
      end
    end
    check_window(p, s, tc);
    copy_sent[p][head] = 1'b1;
    head_unsent[head]--;
    sent_frames++;
  endtask

  // OFFER CHECK
  // A frame that has left its queue stays with its reader until it begins as an express frame or
  // its last word is taken. A frame offered on a source therefore finds every older frame of its
  // class sent, offered on that same source, or begun as an express frame.
  task automatic check_offer(input int p, input int s, input fl_tsn_tx_word_t w);
    int id;
    int head;
    int tc;
    int queued;
    id = word_id(w);
    if (id == offered_id[p][s]) return;
    offered_id[p][s] = id;
    head = id_head.exists(id) ? id_head[id] : -1;
    tc = (head >= 0) ? copy_tc[p][head] : 0;
    queued = -1;
    if (head >= 0) foreach (exp_q[p][tc][k]) if (exp_q[p][tc][k] == head && queued < 0) queued = k;
    if (queued < 0) begin
      fail($sformatf("port %0d source %0d: offer of frame id %0d, which is not queued", p, s, id));
      return;
    end
    if (copy_offer[p][head] >= 0 && copy_offer[p][head] != s) begin
      fail($sformatf("port %0d id %0d: offered on both sources", p, id));
    end
    copy_offer[p][head] = s;
    if (copy_offer_cyc[p][head] < 0) copy_offer_cyc[p][head] = cyc;
    for (int k = 0; k < queued; k++) begin
      int older;
      older = exp_q[p][tc][k];
      if (copy_offer[p][older] != s && !copy_express[p][older]) begin
        fail($sformatf(
             "port %0d source %0d: class %0d id %0d offered while older id %0d is not sent",
             p,
             s,
             tc,
             id,
             head_id[older]
             ));
      end
    end
  endtask

  // A change of the preemption state or TC_PREEMPT lets every frame still queued go on the new
  // source of its class too.
  task automatic note_sources(input int p);
    for (int c = 0; c < NUM_TC; c++) begin
      foreach (exp_q[p][c][k]) begin
        copy_src_ok[p][exp_q[p][c][k]] |= 2'b01 << int'(mm_active[p] && port_cfg[p].tc_preempt[c]);
      end
    end
  endtask

  // RELEASE CHECK
  task automatic check_release(input int p, input fl_tsn_rel_t r);
    int head;
    head = int'(r.head);
    if (!copy_live[p][head]) begin
      fail($sformatf("port %0d: release of cid %0d with no copy", p, head));
      return;
    end
    if (int'(r.ncells) != head_ncells[head] || int'(r.tc) != copy_tc[p][head]) begin
      fail($sformatf("port %0d: release of %0d with ncells %0d tc %0d", p, head, r.ncells, r.tc));
    end
    if (copy_drop[p][head]) begin
      if (copy_rows_read[p][head] != 0) fail($sformatf("port %0d: dropped copy was read", p));
    end else if (copy_rows_read[p][head] != rows_of(head_len[head])) begin
      fail($sformatf(
           "port %0d: release of %0d after %0d of %0d rows",
           p,
           head,
           copy_rows_read[p][head],
           rows_of(
               head_len[head]
           )
           ));
    end
    copy_live[p][head] = 1'b0;
    copies_released++;
    head_copies[head]--;
    if (head_copies[head] == 0) free_frame(head);
  endtask

  // NETWORK TIME
  // 425 MHz: 2.353 ns a cycle, kept in picoseconds; a step moves the offset.
  longint time_ps = 64'd1_000_000_000;

  always @(posedge clk) begin
    time_ps = time_ps + 2353;
    time_ns <= NS_W'(time_ps / 1000);
  end

  function automatic longint now_ns();
    return time_ps / 1000;
  endfunction

  // MODELS
  always @(posedge clk) begin
    cyc <= cyc + 1;
    desc_valid <= '0;
    // A released frame can still wait in its reader, so its cells are reused only once every
    // copy has been checked.
    while (quarantine_q.size() != 0 && cyc - quarantine_at[0] > QUARANTINE_CYCLES &&
           head_unsent[quarantine_head[0]] == 0) begin
      free_q.push_back(quarantine_q.pop_front());
      void'(quarantine_at.pop_front());
      void'(quarantine_head.pop_front());
    end
    if (rst_n) begin
      // descriptors, at most one a cycle per port
      if (script_q.size() != 0) begin
        if (cyc >= script_next) begin
          script_t next;
          next = script_q.pop_front();
          issue_frame(1, next.tc, next.len, 1'($urandom), 1'($urandom));
          script_heads.push_back(last_head);
          script_next = cyc + next.gap;
        end
      end else if (lat_mode) begin
        if (exp_q[0][0].size() + exp_q[0][7].size() == 0 && !rx_in_frame[0][0] &&
            cyc > lat_next && copies_issued < frames_to_send) begin
          lat_start[0] = cyc;
          issue_frame(1, 7 * $urandom_range(1), random_len(), 1'($urandom), 1'($urandom));
          lat_next = cyc + 200;
        end
      end else if (burst_left > 0) begin
        issue_frame(3, $urandom_range(NUM_TC - 1), $urandom_range(200, 60), 1'($urandom),
                    1'($urandom));
        burst_left--;
      end else if (!stop_traffic) begin
        int used;
        used = 0;
        for (int p = 0; p < active_ports; p++) begin
          if (!used[p] && int'($urandom_range(
                  99
              )) < load_pct && copies_issued < frames_to_send) begin
            int mask;
            mask = 1 << p;
            if (int'($urandom_range(99)) < multicast_pct) begin
              mask |= int'($urandom_range(255)) & ((1 << active_ports) - 1) & ~used;
            end
            used |= mask;
            if (n5_mode) begin
              int tc;
              tc = $urandom_range(1);
              issue_frame(mask, tc, tc == 0 ? MAX_FRAME - 6 : $urandom_range(150, 60), 1'($urandom),
                          1'($urandom));
            end else begin
              issue_frame(mask, $urandom_range(NUM_TC - 1), random_len(), 1'($urandom),
                          1'($urandom));
            end
          end
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        // read lane
        if (rd_valid[p] && !rd_ready[p]) begin
          if (!rd_seen[p]) begin
            rd_seen[p]  = 1'b1;
            rd_since[p] = cyc;
            rd_wait[p]  = wait_fixed ? READ_WAIT : $urandom_range(wait_max > 2 ? wait_max - 2 : 0);
          end else if (rd_wait[p] > 0) begin
            rd_wait[p]--;
          end
        end
        if (rd_ready[p]) begin
          rd_ret_t r;
          int cid;
          cid = int'(rd_req[p].cell_id);
          if (rd_seen[p] && cyc - rd_since[p] >= READ_WAIT) fail("read wait model out of bounds");
          rd_seen[p] = 1'b0;
          if (!cell_used[cid]) fail($sformatf("port %0d: read of free cid %0d", p, cid));
          r.due = cyc + RD_LATENCY;
          r.port = p;
          r.cid = cid;
          r.bank = int'(rd_req[p].bank);
          r.reader = rd_req[p].reader;
          ret_q[p].push_back(r);
        end
        rd_data_valid[p] <= 1'b0;
        if (ret_q[p].size() != 0 && ret_q[p][0].due == cyc + 1) begin
          rd_ret_t r;
          logic [ROW_W-1:0] row;
          int head;
          r = ret_q[p].pop_front();
          for (int b = 0; b < ROW_BYTES; b++) row[8*b+:8] = cell_mem[r.cid][ROW_BYTES*r.bank+b];
          rd_data_valid[p] <= 1'b1;
          rd_data[p] <= row;
          rd_reader[p] <= r.reader;
          rd_next[p] <= (r.bank == 0) ? CELL_W'(link_mem[r.cid]) : CELL_W'($urandom);
          head = cell_head[r.cid];
          if (!copy_live[p][head]) head = -1;
          // A read of the head row starts a new pass, because a frame that gave way to a
          // higher class is read again when it is selected again.
          if (head >= 0 && r.cid == head && r.bank == 0) copy_rows_read[p][head] = 1;
          else if (head >= 0) copy_rows_read[p][head]++;
          else fail($sformatf("port %0d: row of cid %0d belongs to no live copy", p, r.cid));
        end

        // release lane
        if (rel_valid[p] && rel_ready[p]) check_release(p, rel[p]);
        rel_ready[p] <= int'($urandom_range(99)) < rel_ready_pct;

        // counters
        if (cnt[p].valid) begin
          if (cnt[p].id == CNT_DROP && cnt[p].reason == DROP_MAX_SDU) dropped_counted[p]++;
          else fail($sformatf("port %0d: unexpected counter event", p));
        end

        // transmit MAC
        if (ex_valid[p] && ex_word[p].sop) check_offer(p, 0, ex_word[p]);
        if (pre_valid[p] && pre_word[p].sop) check_offer(p, 1, pre_word[p]);
        if (ex_ready[p] && !ex_valid[p]) fail($sformatf("port %0d: express underrun", p));
        if (pre_ready[p] && !pre_valid[p]) fail($sformatf("port %0d: preemptable underrun", p));
        mac_credit[p] += 100;
        if (mac_credit[p] > MAC_BURST * MAC_WORD_COST) mac_credit[p] = MAC_BURST * MAC_WORD_COST;
        if (ex_ready[p] && ex_valid[p]) begin
          take_word(p, 0, ex_word[p]);
          mac_credit[p] -= MAC_WORD_COST;
          if (ex_word[p].eop) begin
            mac_src[p] = -1;
            mac_credit[p] -= MAC_GAP_COST;
          end
        end else if (pre_ready[p] && pre_valid[p]) begin
          take_word(p, 1, pre_word[p]);
          mac_credit[p] -= MAC_WORD_COST;
          if (pre_word[p].sop) begin
            pre_open[p] = 1'b1;
            pre_mm[p] = mm_active[p];
            pre_words_sent[p] = 0;
            pre_words_total[p] = (int'(pre_word[p].len) + 7) / 8;
          end
          pre_words_sent[p]++;
          if (pre_word[p].eop) begin
            pre_open[p] = 1'b0;
            mac_src[p]  = -1;
            mac_credit[p] -= MAC_GAP_COST;
          end else if (mac_preempt != 0 && pre_mm[p] && (ex_valid[p] || hold[p]) &&
                       pre_words_sent[p] >= 8 &&
                       pre_words_total[p] - pre_words_sent[p] >= 8) begin
            // preempt at a legal point: an mCRC, a gap and a continuation header
            mac_src[p] = -1;
            mac_credit[p] -= MAC_GAP_COST;
          end
        end
        if (mac_src[p] < 0 && mac_credit[p] >= 0) mac_src[p] = mac_choose(p);
      end
    end else begin
      rd_data_valid <= '0;
    end
  end

  // STRICT PRIORITY CHECK
  // With the transmit side stalled while a burst is queued, every frame after the first two that
  // the readers took early leaves in class order.
  task automatic check_order(input int p, input int s);
    for (int k = 3; k < order_log[p][s].size(); k++) begin
      if (order_log[p][s][k] > order_log[p][s][k-1]) begin
        fail($sformatf(
             "port %0d source %0d: class %0d sent after class %0d",
             p,
             s,
             order_log[p][s][k],
             order_log[p][s][k-1]
             ));
      end
    end
  endtask


  // GATE MODEL
  // Lists as installed, each in force from its change time until the next one's.
  typedef struct {
    longint start;
    int     n;
    longint cycle;
    longint ext;
  } sched_t;

  sched_t sched_q[$];
  int sched_ivl[$][256];
  int sched_gates[$][256];
  int sched_op[$][256];
  bit gate_model_on = 1'b0;
  int gate_fallback = 8'hFF;
  int hold_advance = 0;
  longint no_check_until = 0;  // the time is not valid, or the engine re-derives its place
  int gate_errors_seen = 0;
  int gate_done_seen = 0;
  int gate_checked = 0;
  int hold_checked = 0;
  int frames_window_checked = 0;
  int invalid_cycles = 0;

  // Entry of list i in force at time t, with the start of that entry
  function automatic int model_entry(input int i, input longint t, output longint entry_start);
    longint cstart;
    longint offset;
    longint sum;
    int k;
    cstart = sched_q[i].start + ((t - sched_q[i].start) / sched_q[i].cycle) * sched_q[i].cycle;
    // the cycle before the next change is extended up to it
    if (i + 1 < sched_q.size() && cstart > sched_q[i].start &&
        sched_q[i+1].start < cstart + sched_q[i].ext) begin
      cstart = cstart - sched_q[i].cycle;
    end
    offset = t - cstart;
    sum = 0;
    k = 0;
    while (k < sched_q[i].n - 1 && sum + sched_ivl[i][k] <= offset && sum + sched_ivl[i][k] <
           sched_q[i].cycle) begin
      sum += sched_ivl[i][k];
      k++;
    end
    entry_start = cstart + sum;
    return k;
  endfunction

  function automatic int model_list(input longint t);
    model_list = -1;
    foreach (sched_q[i]) if (t >= sched_q[i].start) model_list = i;
  endfunction

  function automatic int model_gates(input longint t);
    int i;
    longint es;
    i = model_list(t);
    if (i < 0) return gate_fallback;
    return sched_gates[i][model_entry(i, t, es)];
  endfunction

  // The hold rises hold_advance before a set-and-hold entry and falls at a set-and-release entry.
  function automatic int model_hold(input longint t);
    int i;
    int k;
    longint es;
    i = model_list(t);
    if (i < 0) return 0;
    k = model_entry(i, t, es);
    if (model_list(t + hold_advance) == i) begin
      longint es2;
      int k2;
      k2 = model_entry(i, t + hold_advance, es2);
      if (k2 != k && sched_op[i][k2] == GATE_HOLD) return 1;
    end
    for (int back = 0; back < sched_q[i].n; back++) begin
      int kk;
      kk = (k - back + sched_q[i].n) % sched_q[i].n;
      if (sched_op[i][kk] == GATE_HOLD) return 1;
      if (sched_op[i][kk] == GATE_RELEASE) return 0;
    end
    return 0;
  endfunction

  // The engine shows every gate closed for the few cycles it takes to load a new list.
  function automatic bit near_change(input longint t);
    foreach (sched_q[i]) if (t >= sched_q[i].start && t < sched_q[i].start + 40) return 1;
    return 0;
  endfunction

  function automatic bit model_stable_gates(input longint t, input int margin);
    int g;
    g = model_gates(t);
    for (longint d = -margin; d <= margin; d += 4) if (model_gates(t + d) != g) return 0;
    return 1;
  endfunction

  function automatic bit model_stable_hold(input longint t, input int margin);
    int h;
    h = model_hold(t);
    for (longint d = -margin; d <= margin; d += 4) if (model_hold(t + d) != h) return 0;
    return 1;
  endfunction

  // Every class gate and the hold of port 0 against the model, away from edges
  always @(posedge clk) begin
    if (rst_n && gate_model_on && port_cfg[0].gate_enable) begin
      longint t;
      t = now_ns() - 8;
      if (t > no_check_until && model_stable_gates(t, 24) && !near_change(t)) begin
        gate_checked++;
        if (int'(u_dut.gate_open[0]) != model_gates(t)) begin
          fail($sformatf("gates %h at %0d, expected %h", u_dut.gate_open[0], t, model_gates(t)));
        end
      end
      if (t > no_check_until && model_list(t) >= 0 && model_stable_hold(t, 24)) begin
        hold_checked++;
        if (int'(hold[0]) != model_hold(t)) begin
          fail($sformatf("hold %0d at %0d, expected %0d", hold[0], t, model_hold(t)));
        end
      end
    end
    if (rst_n && gate_model_on && port_cfg[0].gate_enable && invalid_cycles > 8) begin
      if (int'(u_dut.gate_open[0]) != gate_fallback) fail("gates not in fallback without time");
      if (hold[0]) fail("hold without time");
    end
    invalid_cycles = time_valid ? 0 : invalid_cycles + 1;
    if (rst_n && gcl_done[0]) gate_done_seen++;
    if (rst_n && gcl_error[0]) gate_errors_seen++;
  end

  // A frame's /S/ comes a word before its first data word and its /T/ a word after its last.
  task automatic check_window(input int p, input int s, input int tc);
    longint first;
    longint last;
    if (!gate_model_on || p != 0 || !port_cfg[0].gate_enable) return;
    first = rx_sop_ns[p][s] - 7;
    last  = now_ns() + 7;
    if (first <= no_check_until) return;
    frames_window_checked++;
    if (s == 1 && mac_preempt != 0) return;
    for (longint t = first; t <= last; t += 4) begin
      int g;
      g = model_gates(t);
      if (!g[tc]) begin
        fail($sformatf("class %0d frame from %0d to %0d, gate closed at %0d", tc, first, last, t));
        break;
      end
    end
  endtask

  // Writes a list to the admin table of port 0 and asks for the change.
  task automatic install_list(input longint base, input longint cycle, input longint ext,
                              input int n, input int ivl[256], input int gates[256],
                              input int ops[256], input bit expect_ok);
    logic [TBL_DW-1:0] rdata;
    int done_before;
    int errors_before;
    longint change_at;
    for (int k = 0; k < n; k++) begin
      logic [TBL_DW-1:0] w;
      w = '0;
      w[1:0] = 2'(ops[k]);
      w[9:2] = 8'(gates[k]);
      w[41:10] = 32'(ivl[k]);
      tbl_access(1'b1, k, w, rdata);
    end
    port_cfg[0].admin_base = NS_W'(base);
    port_cfg[0].admin_cycle = GATE_IVL_W'(cycle);
    port_cfg[0].admin_ext = GATE_IVL_W'(ext);
    port_cfg[0].admin_len = GCL_CNT_W'(n);
    done_before = gate_done_seen;
    errors_before = gate_errors_seen;
    @(posedge clk);
    gcl_change[0] <= 1'b1;
    @(posedge clk);
    gcl_change[0] <= 1'b0;
    if (!expect_ok) begin
      repeat (1500) @(posedge clk);
      if (gate_errors_seen != errors_before + 1) fail("configuration error not reported");
      if (gate_done_seen != done_before) fail("change done after an error");
      return;
    end
    // The engine takes the change time once the list is read in; a base in the past gives the
    // first cycle start after that.
    repeat (900) @(posedge clk);
    if (base > now_ns()) change_at = base;
    else change_at = base + ((now_ns() - base) / cycle + 1) * cycle;
    sched_q.push_back('{start: change_at, n: n, cycle: cycle, ext: ext});
    sched_ivl.push_back(ivl);
    sched_gates.push_back(gates);
    sched_op.push_back(ops);
    while (now_ns() < change_at + 20) @(posedge clk);
    // the operational list now reads back as written, and entries past its length as zero
    for (int k = 0; k < n + 1 && k < 256; k++) begin
      logic [TBL_DW-1:0] expect_entry;
      expect_entry = '0;
      if (k < n) expect_entry[41:0] = {32'(ivl[k]), 8'(gates[k]), 2'(ops[k])};
      tbl_access(1'b0, 12'h800 | k, '0, rdata);
      if (rdata != expect_entry) fail($sformatf("operational entry %0d reads %h", k, rdata[41:0]));
    end
    if (gate_errors_seen != errors_before) fail("configuration error on a good list");
    if (gate_done_seen != done_before + 1)
      fail($sformatf("change done %0d times", gate_done_seen - done_before));
  endtask

  // BENCH STATE AFTER A RESET
  // A reset of the core empties every queue and the buffer, so the bench forgets every copy.
  task automatic reset_bench();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_CELLS; h++) copy_live[p][h] = 1'b0;
      for (int h = 0; h < NUM_CELLS; h++) head_unsent[h] = 0;
      for (int c = 0; c < NUM_TC; c++) exp_q[p][c].delete();
      ret_q[p].delete();
      rx_in_frame[p][0] = 1'b0;
      rx_in_frame[p][1] = 1'b0;
      mac_src[p] = -1;
      mac_credit[p] = 0;
      pre_open[p] = 1'b0;
      mac_pause[p] = 1'b0;
      offered_id[p][0] = 0;
      offered_id[p][1] = 0;
      rd_seen[p] = 1'b0;
      dropped_expected[p] = 0;
      dropped_counted[p] = 0;
    end
    free_q.delete();
    quarantine_q.delete();
    quarantine_at.delete();
    quarantine_head.delete();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_used[c] = 1'b0;
      free_q.push_back(c);
    end
    free_q.shuffle();
    cells_held = 0;
    copies_issued = 0;
    copies_released = 0;
    sent_frames = 0;
  endtask

  // TABLE WINDOW
  task automatic tbl_access(input bit write, input int addr, input logic [TBL_DW-1:0] wdata,
                            output logic [TBL_DW-1:0] rdata);
    int waited;
    @(posedge clk);
    tbl_req <= '{
        valid: 1'b1,
        table_id: TBL_GCL,
        write: write,
        addr: TBL_AW'(addr),
        wdata: wdata
    };
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!tbl_rsp.ack);
    rdata = tbl_rsp.rdata;
    tbl_req <= '0;
    if (waited > 64) fail($sformatf("table access took %0d cycles", waited));
  endtask

  task automatic test_gcl();
    logic [TBL_DW-1:0] rdata;
    logic [TBL_DW-1:0] model[int];
    int addrs[$];
    // reads of untouched entries, then writes and read-back in a random order
    tbl_access(1'b0, 12'h123, '0, rdata);
    if (rdata != '0) fail("untouched entry not zero");
    for (int k = 0; k < 60; k++) begin
      int addr;
      logic [TBL_DW-1:0] w;
      addr = $urandom_range(12'h7FF);
      w = '0;
      w[41:0] = {32'($urandom), 8'($urandom), 2'($urandom_range(2))};
      w[127:42] = {86{1'b1}};  // unused bits, never stored
      tbl_access(1'b1, addr, w, rdata);
      model[addr] = {86'b0, w[41:0]};
      addrs.push_back(addr);
    end
    foreach (addrs[k]) begin
      int addr;
      addr = addrs[k] ^ (k % 3 == 0 ? 1 : 0);
      tbl_access(1'b0, addr, '0, rdata);
      if (model.exists(addr) ? rdata != model[addr] : rdata != '0) begin
        fail($sformatf("entry %h read %h", addr, rdata[41:0]));
      end
    end
    // the operational list is read only
    tbl_access(1'b1, 12'h800 | addrs[0], '1, rdata);
    tbl_access(1'b0, 12'h800 | addrs[0], '0, rdata);
    if (rdata != '0) fail("operational entry written through the window");
    // other tables are ignored
    @(posedge clk);
    tbl_req <= '{valid: 1'b1, table_id: TBL_VLAN, write: 1'b0, addr: '0, wdata: '0};
    repeat (80) begin
      @(posedge clk);
      if (tbl_rsp.ack) fail("ack for another unit's table");
    end
    tbl_req <= '0;
  endtask

  // READER CHANGE TESTS
  // Port 0 only. A state change is made between clock edges and between preemptable frames, as
  // the transmit MAC makes it.
  task automatic set_state(input bit active, input logic [NUM_TC-1:0] preempt);
    @(negedge clk);
    mm_active[0] = active;
    port_cfg[0].tc_preempt = preempt;
    note_sources(0);
  endtask

  task automatic script(input int tc, input int len, input int gap);
    script_q.push_back('{tc: tc, len: len, gap: gap});
  endtask

  task automatic wait_offer(input int s, input string what);
    int waited;
    waited = 0;
    while (!(s == 0 ? ex_valid[0] && ex_word[0].sop : pre_valid[0] && pre_word[0].sop)) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) begin
        fail($sformatf("%s never offered on source %0d", what, s));
        return;
      end
    end
  endtask

  task automatic wait_drained();
    wait (script_q.size() == 0 && copies_released == copies_issued &&
          sent_frames == copies_issued - total_dropped());
    repeat (50) @(posedge clk);
  endtask

  // Script entry k went out on source s, which shows the scenario was reached.
  task automatic check_source(input int k, input int s, input string what);
    int head;
    head = script_heads[k];
    if (head < 0) fail($sformatf("%s was not issued", what));
    else if (copy_offer[0][head] != s) fail($sformatf("%s went out on source %0d", what, 1 - s));
  endtask

  // A frame the preemptable reader held when preemption stopped goes next in strict priority, so
  // no later frame of its class or below starts before it has ended. Higher classes may pass it.
  task automatic check_held_first(input int k_held);
    int held;
    held = script_heads[k_held];
    if (held < 0) return;
    for (int k = k_held + 1; k < script_heads.size(); k++) begin
      int later;
      later = script_heads[k];
      if (later >= 0 && copy_tc[0][later] <= copy_tc[0][held] &&
          copy_sop_cyc[0][later] < copy_eop_cyc[0][held]) begin
        fail($sformatf(
             "class %0d id %0d started at %0d, before class %0d id %0d ended at %0d",
             copy_tc[0][later],
             head_id[later],
             copy_sop_cyc[0][later],
             copy_tc[0][held],
             head_id[held],
             copy_eop_cyc[0][held]
             ));
      end
    end
  endtask

  task automatic test_mm_fall();
    int first;
    int long_head;
    int held;

    // Held frame offered while the MAC is busy, later frames of every class queued behind it
    set_state(1'b1, 8'h7F);
    mac_pause[0] = 1'b1;
    script(3, 600, 1);
    wait_offer(1, "class 3 frame");
    script(3, 300, 2);
    script(1, 200, 2);
    script(0, 200, 2);
    script(4, 300, 2);
    script(6, 200, 2);
    script(7, 150, 2);
    script(3, 120, 2);
    script(0, 64, 2);
    repeat (300) @(posedge clk);
    set_state(1'b0, 8'h7F);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 1, "held class 3 frame");
    check_held_first(0);

    // Held frame committed behind a long preemptable frame that express frames preempt, and
    // preemption stops as that frame ends
    first = script_heads.size();
    set_state(1'b1, 8'h7F);
    script(0, 1500, 1);
    wait_offer(1, "long class 0 frame");
    wait (rx_in_frame[0][1]);
    script(3, 600, 3);
    script(3, 300, 3);
    script(1, 200, 3);
    script(0, 200, 3);
    for (int k = 0; k < 24; k++) begin
      script(7, 150, 90);
      if (k == 12) script(4, 300, 90);
      if (k == 16) script(6, 200, 90);
    end
    while (script_heads.size() <= first) @(posedge clk);
    long_head = script_heads[first];
    if (long_head < 0) begin
      fail("long class 0 frame was not issued");
      return;
    end
    do @(negedge clk); while (copy_eop_cyc[0][long_head] < 0);
    set_state(1'b0, 8'h7F);
    wait_drained();
    // Which frame the preemptable reader committed behind the long one depends on the classes
    // that arrived first. Once preemption stops that reader takes no new class, so its next frame
    // is the held one.
    held = -1;
    for (int k = first + 1; k < script_heads.size(); k++) begin
      int head;
      head = script_heads[k];
      if (head >= 0 && copy_offer[0][head] == 1 &&
          (held < 0 || copy_sop_cyc[0][head] < copy_sop_cyc[0][script_heads[held]])) begin
        held = k;
      end
    end
    if (held < 0) fail("no frame held behind the long frame");
    else check_held_first(held);
  endtask

  task automatic test_mm_rise();
    // The express reader holds a class 2 frame when class 2 becomes preemptable.
    set_state(1'b0, 8'h7F);
    mac_pause[0] = 1'b1;
    script(2, 400, 1);
    wait_offer(0, "class 2 frame");
    script(7, 100, 2);
    script(2, 100, 2);
    script(1, 100, 2);
    repeat (200) @(posedge clk);
    set_state(1'b1, 8'h7F);
    repeat (300) @(posedge clk);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 0, "held class 2 frame");
  endtask

  task automatic test_tc_move();
    // Class 2 moves to the express reader and class 5 to the preemptable reader while each
    // reader holds a frame of the class that leaves it.
    set_state(1'b1, 8'h0F);
    mac_pause[0] = 1'b1;
    script(2, 400, 1);
    script(5, 400, 1);
    wait_offer(1, "class 2 frame");
    wait_offer(0, "class 5 frame");
    script(2, 100, 2);
    script(5, 100, 2);
    script(1, 100, 2);
    script(6, 100, 2);
    repeat (200) @(posedge clk);
    set_state(1'b1, 8'h2B);
    repeat (300) @(posedge clk);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 1, "held class 2 frame");
    check_source(1, 0, "held class 5 frame");
  endtask

  // Script entry k was read but not offered, so its reader still has it pending.
  task automatic check_selected(input int k, input string what);
    int head;
    head = script_heads[k];
    if (head < 0) fail($sformatf("%s was not issued", what));
    else if (copy_rows_read[0][head] == 0 || copy_offer[0][head] >= 0)
      fail($sformatf("%s is not pending in a reader", what));
  endtask

  // A held frame that starts as an express frame frees its class, so the express reader can
  // select the next frame of that class while the held frame is on the wire.
  task automatic check_offered_during(input int k_later, input int k_held, input string what);
    int later;
    int held;
    later = script_heads[k_later];
    held  = script_heads[k_held];
    if (later < 0 || held < 0) return;
    if (copy_offer_cyc[0][later] < copy_sop_cyc[0][held] ||
        copy_offer_cyc[0][later] >= copy_eop_cyc[0][held]) begin
      fail($sformatf(
           "%s offered at %0d, outside the held frame from %0d to %0d",
           what,
           copy_offer_cyc[0][later],
           copy_sop_cyc[0][held],
           copy_eop_cyc[0][held]
           ));
    end
  endtask

  task automatic test_mm_free();
    // The preemptable reader holds a long class 3 frame when preemption stops, so the frame goes
    // out as an express frame.
    set_state(1'b1, 8'h7F);
    mac_pause[0] = 1'b1;
    script(3, 1500, 1);
    wait_offer(1, "class 3 frame");
    script(3, 300, 2);
    script(1, 200, 2);
    repeat (300) @(posedge clk);
    set_state(1'b0, 8'h7F);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 1, "held class 3 frame");
    check_held_first(0);
    check_offered_during(1, 0, "next class 3 frame");
  endtask

  task automatic test_tc_flood();
    int first;
    int express_head;

    // Class 3 becomes express while the preemptable reader holds a class 3 frame not yet begun,
    // with a second one selected behind it, and class 0 floods the port.
    set_state(1'b1, 8'h08);
    mac_pause[0] = 1'b1;
    script(3, 600, 1);
    wait_offer(1, "class 3 frame");
    script(3, 300, 1);
    repeat (100) @(posedge clk);
    set_state(1'b1, 8'h00);
    for (int k = 0; k < 20; k++) script(0, 200, 2);
    repeat (300) @(posedge clk);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 1, "held class 3 frame");
    check_held_first(0);
    check_held_first(1);

    // The same with the class 3 frame preempted part way
    first = script_heads.size();
    set_state(1'b1, 8'h08);
    script(3, 1500, 1);
    wait_offer(1, "long class 3 frame");
    wait (rx_in_frame[0][1]);
    script(7, 150, 1);
    while (script_heads.size() <= first + 1) @(posedge clk);
    express_head = script_heads[first+1];
    if (express_head < 0) begin
      fail("class 7 frame was not issued");
      return;
    end
    do @(negedge clk); while (copy_eop_cyc[0][express_head] < 0);
    if (!rx_in_frame[0][1]) fail("long class 3 frame was not preempted");
    set_state(1'b1, 8'h00);
    for (int k = 0; k < 20; k++) begin
      script(0, 200, 2);
      if (k % 5 == 0) script(7, 100, 2);
    end
    wait_drained();
    check_source(first, 1, "long class 3 frame");
    check_held_first(first);
  endtask

  task automatic test_mm_pending();
    int first;

    // Preemption stops while the express reader has a class 1 frame pending behind a class 5
    // frame and the preemptable reader holds a class 3 frame.
    set_state(1'b1, 8'h08);
    mac_pause[0] = 1'b1;
    script(3, 600, 1);
    wait_offer(1, "class 3 frame");
    script(5, 600, 1);
    wait_offer(0, "class 5 frame");
    script(1, 200, 1);
    repeat (100) @(posedge clk);
    check_selected(2, "class 1 frame");
    set_state(1'b0, 8'h08);
    repeat (100) @(posedge clk);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(0, 1, "held class 3 frame");
    check_held_first(0);

    // Preemption stops while the preemptable reader has a class 1 frame pending behind a class 2
    // frame it holds. The class 1 frame must leave that reader.
    first = script_heads.size();
    set_state(1'b1, 8'h0F);
    mac_pause[0] = 1'b1;
    script(2, 600, 1);
    wait_offer(1, "class 2 frame");
    script(1, 200, 1);
    script(0, 200, 1);
    repeat (100) @(posedge clk);
    check_selected(first + 1, "class 1 frame");
    set_state(1'b0, 8'h0F);
    repeat (100) @(posedge clk);
    mac_pause[0] = 1'b0;
    wait_drained();
    check_source(first, 1, "held class 2 frame");
    check_source(first + 1, 0, "class 1 frame");
    check_held_first(first);
    check_held_first(first + 1);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    active_ports = 2;
    load_pct = 3;
    wait_max = 0;
    rel_ready_pct = 100;
    mac_preempt = 0;
    min_len = MIN_FRAME;
    max_len = MAX_FRAME;
    multicast_pct = 0;
    sdu_random = 1'b0;
    frames_to_send = 200;
    case (test_name)
      "basic": ;
      "rtag": begin
        frames_to_send = 300;
        min_len = 60;
        max_len = 140;
        load_pct = 10;
      end
      "slow_reads": begin
        active_ports = 4;
        wait_max = READ_WAIT;
        rel_ready_pct = 40;
        frames_to_send = 300;
      end
      "sdu": begin
        sdu_random = 1'b1;
        active_ports = 3;
        frames_to_send = 400;
        load_pct = 6;
      end
      "multicast": begin
        active_ports = 8;
        multicast_pct = 60;
        frames_to_send = 400;
        wait_max = 6;
      end
      "preempt": begin
        mac_preempt = 1;
        active_ports = 4;
        wait_max = READ_WAIT;
        frames_to_send = 400;
        load_pct = 5;
      end
      "full_load": begin
        active_ports = 8;
        load_pct = 40;
        wait_max = 4;
        rel_ready_pct = 70;
        frames_to_send = 1200;
        min_len = 60;
        max_len = 300;
      end
      "prio": ;
      "latency": begin
        lat_mode = 1'b1;
        frames_to_send = 60;
      end
      "latency_slow": begin
        lat_mode = 1'b1;
        frames_to_send = 60;
        wait_max = READ_WAIT;
        wait_fixed = 1'b1;
      end
      "worst_reads": begin
        mac_preempt = 1;
        active_ports = 3;
        wait_max = READ_WAIT;
        wait_fixed = 1'b1;
        frames_to_send = 300;
        load_pct = 5;
      end
      "gcl": ;
      "reset_mid": begin
        active_ports = 8;
        load_pct = 10;
        wait_max = 8;
        rel_ready_pct = 60;
        mac_preempt = 1;
        frames_to_send = 1 << 30;
        multicast_pct = 30;
      end
      "gate_preempt": begin
        mac_preempt = 1;
        active_ports = 1;
        load_pct = 2;
        wait_max = READ_WAIT;
        frames_to_send = 1 << 30;
      end
      "gate_sched", "gate_step": begin
        active_ports = 1;
        load_pct = 2;
        frames_to_send = 1 << 30;
      end
      "gate_n5": begin
        n5_mode = 1'b1;
        active_ports = 1;
        load_pct = 2;
        frames_to_send = 1 << 30;
      end
      "gate_error": ;
      "mm_fall", "mm_rise", "tc_move", "mm_free", "tc_flood", "mm_pending": begin
        mac_preempt  = 1;
        active_ports = 1;
      end
      default: begin
        $display("TEST FAIL unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    set_config();
    time_ns = '0;
    time_valid = 1'b1;
    gcl_change = '0;
    tbl_req = '0;
    desc_valid = '0;
    desc = '0;
    rel_ready = '0;
    rd_data_valid = '0;
    rd_data = '0;
    rd_reader = '0;
    rd_next = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mm_active[p] = mac_preempt != 0;
      mac_credit[p] = 0;
      mac_src[p] = -1;
      mac_pause[p] = 1'b0;
      pre_mm[p] = 1'b0;
      offered_id[p][0] = 0;
      offered_id[p][1] = 0;
      dropped_expected[p] = 0;
      dropped_counted[p] = 0;
      rd_seen[p] = 1'b0;
      rd_wait[p] = 0;
    end
    for (int c = 0; c < NUM_CELLS; c++) free_q.push_back(c);
    free_q.shuffle();
    stop_traffic = (test_name == "prio" || test_name == "gcl" || test_name == "gate_error" ||
                    test_name == "mm_fall" || test_name == "mm_rise" || test_name == "tc_move" ||
                    test_name == "mm_free" || test_name == "tc_flood" || test_name == "mm_pending");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);


    if (test_name.substr(0, 3) == "gate") begin
      int ivl  [256];
      int gates[256];
      int ops  [256];
      gate_model_on = 1'b1;
      hold_advance = 300;
      port_cfg[0].gate_enable = 1'b1;
      port_cfg[0].gate_fallback = 8'hFF;
      port_cfg[0].hold_advance = 16'(hold_advance);
      port_cfg[0].tc_preempt[7] = 1'b0;  // class 7 has the held window
      if (test_name == "gate_error") begin
        ivl[0]   = 1000;
        gates[0] = 8'hFF;
        ops[0]   = GATE_SET;
        install_list(now_ns() + 10000, 1000, 0, 0, ivl, gates, ops, 1'b0);
        install_list(now_ns() + 10000, 0, 0, 1, ivl, gates, ops, 1'b0);
        ivl[1]   = 40;
        gates[1] = 8'h01;
        ops[1]   = GATE_SET;
        install_list(now_ns() + 10000, 2000, 0, 2, ivl, gates, ops, 1'b0);
        ivl[1] = 1000;
        install_list(now_ns() + 10000, 2000, 0, 2, ivl, gates, ops, 1'b1);
        repeat (3000) @(posedge clk);
      end else if (test_name == "gate_n5") begin
        // four 300 ns entries keep class 0 open; class 1 closes in the fourth
        for (int k = 0; k < 4; k++) begin
          ivl[k]   = 300;
          gates[k] = (k == 3) ? 8'h01 : 8'h03;
          ops[k]   = GATE_SET;
        end
        n5_mode = 1'b1;
        install_list(now_ns() + 4000, 1200, 0, 4, ivl, gates, ops, 1'b1);
        repeat (60000) @(posedge clk);
      end else begin
        // list A: a base ahead, hold and release around a class 7 window
        ivl[0:4]   = '{6000, 5000, 3000, 4000, 2000};
        gates[0:4] = '{8'h0F, 8'hF0, 8'h80, 8'hFF, 8'h03};
        ops[0:4]   = '{GATE_SET, GATE_SET, GATE_HOLD, GATE_RELEASE, GATE_SET};
        install_list(now_ns() + 6000, 20000, 0, 5, ivl, gates, ops, 1'b1);
        repeat (20000) @(posedge clk);
        if (test_name == "gate_step") begin
          // forward and backward steps, then the time invalid
          time_ps += 64'd1_000_000_000;
          no_check_until = now_ns() + 3000;
          repeat (20000) @(posedge clk);
          time_ps -= 64'd500_000_000;
          no_check_until = now_ns() + 3000;
          repeat (20000) @(posedge clk);
          time_valid = 1'b0;
          no_check_until = 1 << 62;
          repeat (3000) @(posedge clk);
          time_ps += 64'd7_000_000;
          time_valid = 1'b1;
          no_check_until = now_ns() + 3000;
          repeat (20000) @(posedge clk);
        end else begin
          // list B: a base in the past, its last entry held to the cycle end, an extension
          ivl[0:3]   = '{5000, 5000, 2000, 1000};
          gates[0:3] = '{8'h55, 8'hAA, 8'h80, 8'hFF};
          ops[0:3]   = '{GATE_SET, GATE_SET, GATE_HOLD, GATE_RELEASE};
          install_list(64'd2234, 15000, 6000, 4, ivl, gates, ops, 1'b1);
          repeat (25000) @(posedge clk);
          // list C: entries past the cycle end are cut
          ivl[0:3]   = '{3000, 3000, 3000, 3000};
          gates[0:3] = '{8'h0F, 8'hF0, 8'hFF, 8'h00};
          ops[0:3]   = '{GATE_SET, GATE_SET, GATE_SET, GATE_SET};
          // its base lies 3 us after a cycle start of list B, so B's cycle before is extended
          begin
            longint b_start;
            longint boundary;
            b_start  = sched_q[sched_q.size()-1].start;
            boundary = b_start + ((now_ns() + 9000 - b_start) / 15000 + 1) * 15000;
            install_list(boundary + 3000, 8000, 0, 4, ivl, gates, ops, 1'b1);
          end
          repeat (20000) @(posedge clk);
        end
      end
      stop_traffic = 1'b1;
      wait (copies_released == copies_issued && sent_frames == copies_issued - total_dropped());
      repeat (50) @(posedge clk);
      $display("gates checked %0d cycles, hold %0d cycles, %0d frame windows", gate_checked,
               hold_checked, frames_window_checked);
      if (test_name != "gate_error" && (gate_checked < 10000 || hold_checked < 10000)) begin
        fail("too few gate checks");
      end
    end else if (test_name == "reset_mid") begin
      logic [TBL_DW-1:0] rdata;
      logic [TBL_DW-1:0] w;
      repeat (4000) @(posedge clk);
      stop_traffic = 1'b1;
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      reset_bench();
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;
      // a table access in the first cycle after reset, then traffic again
      w = '0;
      w[41:0] = 42'h2_0000_0C01;
      tbl_access(1'b1, 12'h305, w, rdata);
      tbl_access(1'b0, 12'h305, '0, rdata);
      if (rdata != w) fail("gate list entry after reset");
      frames_to_send = 300;
      stop_traffic   = 1'b0;
      wait (copies_issued >= frames_to_send);
      stop_traffic = 1'b1;
      wait (copies_released == copies_issued && sent_frames == copies_issued - total_dropped());
      repeat (50) @(posedge clk);
    end else if (test_name == "mm_fall") begin
      test_mm_fall();
    end else if (test_name == "mm_rise") begin
      test_mm_rise();
    end else if (test_name == "tc_move") begin
      test_tc_move();
    end else if (test_name == "mm_free") begin
      test_mm_free();
    end else if (test_name == "tc_flood") begin
      test_tc_flood();
    end else if (test_name == "mm_pending") begin
      test_mm_pending();
    end else if (test_name == "gcl") begin
      test_gcl();
    end else if (test_name == "prio") begin
      // bursts of every class with the transmit side stalled, on both sources
      for (int round = 0; round < 4; round++) begin
        for (int p = 0; p < 2; p++) mm_active[p] = (round >= 2);
        for (int p = 0; p < 2; p++) port_cfg[p].tc_preempt = (round >= 2) ? 8'h0F : 8'h00;
        for (int p = 0; p < 2; p++) begin
          mac_credit[p] = -100000;
          order_log[p][0].delete();
          order_log[p][1].delete();
        end
        burst_left = 24;
        repeat (240) @(posedge clk);
        for (int p = 0; p < 2; p++) mac_credit[p] = 0;
        wait (copies_released == copies_issued && sent_frames == copies_issued - total_dropped());
        repeat (20) @(posedge clk);
        for (int p = 0; p < 2; p++) begin
          check_order(p, 0);
          check_order(p, 1);
        end
      end
    end else begin
      wait (copies_issued >= frames_to_send);
      stop_traffic = 1'b1;
      wait (copies_released == copies_issued && sent_frames == copies_issued - total_dropped());
      repeat (50) @(posedge clk);
    end

    // final checks
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        if (exp_q[p][c].size() != 0)
          fail($sformatf("port %0d class %0d: %0d frames not sent", p, c, exp_q[p][c].size()));
      end
      if (dropped_counted[p] != dropped_expected[p]) begin
        fail($sformatf(
             "port %0d: %0d queueMaxSDU drops counted, %0d expected",
             p,
             dropped_counted[p],
             dropped_expected[p]
             ));
      end
      if (rx_in_frame[p][0] || rx_in_frame[p][1]) fail($sformatf("port %0d: frame left open", p));
    end
    if (lat_mode) begin
      $display("latency from descriptor to sop taken: %0d to %0d cycles over %0d frames", lat_min,
               lat_max, lat_count);
      if (lat_count != frames_to_send) fail("latency frames missing");
      if (wait_max == 0 && lat_max > LATENCY_LIMIT) fail("latency over its limit");
    end
    if (cells_held != 0) fail($sformatf("%0d cid_list still held", cells_held));
    $display("%0d copies, %0d sent, %0d released, cycle %0d", copies_issued, sent_frames,
             copies_released, cyc);
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cyc > watchdog_limit) begin
      $display("TEST FAIL watchdog at cycle %0d", cyc);
      $fatal(1, "watchdog");
    end
  end

endmodule
