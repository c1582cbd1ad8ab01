// START CHARACTER ENUMERATION
localparam int SHORT_BASE = 16;  // frame bytes with FCS, runts
localparam int LONG_BASE = 64;
localparam int SETTLE_CYCLES = 24;
int case_prints = 40;  // failing cases shown in full, +case_prints=N to change

// CASE UNDER TEST
int case_count;  // mPackets before the recovery frame
int case_lane[3];
bit case_short[3];
bit case_good[3];
int case_len[3];  // frame bytes with FCS
int case_gap[2];  // from the /T/ to the next /S/, counting the /T/
byte unsigned case_char;  // control character placed in the first mPacket, 0 for none
int case_at;  // its byte after the /S/
string case_group;
int case_total = 0;

// RECEIVED FRAMES
bit seen_on = 0;
bytes_t seen_part[2];
bytes_t seen_frames[$];
bit seen_pre[$];

always @(posedge clk) begin
  if (seen_on && rst_n && word_valid) begin
    int s;
    int n;
    s = word.pre ? 1 : 0;
    if (word.sop) seen_part[s] = {};
    n = word.eop ? int'(word.last) + 1 : 8;
    for (int b = 0; b < n; b++) seen_part[s].push_back(word.data[8*b+:8]);
    if (word.eop && word.err == DROP_NONE) begin
      seen_frames.push_back(seen_part[s]);
      seen_pre.push_back(word.pre);
    end
  end
end

// REFERENCE
bytes_t       ref_frames[$];
int           ref_starts[$];
fl_tsn_drop_e ref_drops [$];
string        ref_key;

function automatic void start_reference();
  bit                  in_packet = 0;
  int                  start_lane = 0;
  int                  start_pos = 0;
  int                  index = 0;
  int                  skip_word = -1;
  fl_tsn_drop_e        fault = DROP_NONE;
  bytes_t              body;
  bytes_t              data;
  logic         [31:0] fcs;
  byte unsigned        b;
  bit                  c;
  ref_frames = {};
  ref_starts = {};
  ref_drops  = {};
  ref_key    = "";

  for (int pos = 0; pos < wire_b.size(); pos++) begin
    b = wire_b[pos];
    c = wire_c[pos];
    if (in_packet) begin
      index++;
      if (c && b == XG_ERROR) begin
        if (fault == DROP_NONE) fault = DROP_XGMII_ERR;
      end else if (c) begin
        // closing character
        if (fault == DROP_NONE && b != XG_TERM) fault = DROP_XGMII_ERR;
        if (fault == DROP_NONE && (index <= 7 || body.size() < 4)) fault = DROP_RUNT;
        if (fault == DROP_NONE) begin
          data = slice(body, 0, body.size() - 4);
          for (int k = 0; k < 4; k++) fcs[8*k+:8] = body[body.size()-4+k];
          if (fcs != fcs_of(data)) fault = DROP_FCS;
          else if (body.size() < 64) fault = DROP_RUNT;
        end
        if (fault == DROP_NONE) begin
          ref_frames.push_back(data);
          ref_starts.push_back(start_pos);
          ref_key = {ref_key, $sformatf(" frame@%0d", start_pos)};
        end else begin
          ref_drops.push_back(fault);
          ref_key = {ref_key, $sformatf(" %s@%0d", fault.name(), start_pos)};
        end
        // the closing character places the end
        if (start_lane == 4 && pos % 8 >= 4) skip_word = pos / 8 + 1;
        in_packet = 0;
      end else if ((index <= 6 && b != XG_PREAMBLE) || (index == 7 && b != SMD_E)) begin
        if (fault == DROP_NONE) fault = DROP_SMD;
      end else if (index >= 8) begin
        body.push_back(b);
      end

    end else if (c && b == XG_START && pos % 8 == 0 && pos / 8 == skip_word) begin
      // a start right after a late lane-4 end opens nothing

    end else if (c && b == XG_START && pos % 4 == 0) begin
      in_packet  = 1;
      start_lane = pos % 8;
      start_pos  = pos;
      index      = 0;
      fault      = DROP_NONE;
      body       = {};
    end
  end
endfunction

// WIRE
function automatic int aligned_length(input int base, input int lane, input int gap,
                                      input int next_lane);
  return base + (((next_lane - lane - gap - base) % 8) + 8) % 8;
endfunction

function automatic void plan_lengths();
  for (int k = 0; k < case_count; k++) begin
    int base;
    base = case_short[k] ? SHORT_BASE : LONG_BASE;
    if (k < case_count - 1)
      case_len[k] = aligned_length(base, case_lane[k], case_gap[k], case_lane[k+1]);
    else case_len[k] = base + case_total % 8;
  end
endfunction

task automatic put_checked_express(input bytes_t data, input logic [31:0] fcs);
  put(XG_START, 1);
  repeat (6) put(XG_PREAMBLE, 0);
  put(SMD_E, 0);
  foreach (data[i]) put(data[i], 0);
  for (int k = 0; k < 4; k++) put(fcs[8*k+:8], 0);
endtask

task automatic build_case();
  bytes_t data;
  int     first;
  wire_b = {};
  wire_c = {};
  put_idles(8 + case_lane[0]);
  first = wire_b.size();

  for (int k = 0; k < case_count; k++) begin
    if (wire_b.size() % 8 != case_lane[k])
      fail($sformatf("bench: mPacket %0d placed in lane %0d", k, wire_b.size() % 8));
    data = random_frame(case_len[k] - 4);
    put_checked_express(data, fcs_of(data) ^ (case_good[k] ? 32'h0 : 32'h0000_0100));
    if (k == case_count - 1 || case_gap[k] > 0) put(XG_TERM, 1);
    if (k < case_count - 1 && case_gap[k] > 1) put_idles(case_gap[k] - 1);
  end

  if (case_char != 0) begin
    wire_b[first+case_at] = case_char;
    wire_c[first+case_at] = 1;
  end

  // recovery frame after a gap of 9 to 12
  put_idles(8);
  while (wire_b.size() % 4 != 0) put_idles(1);
  data = random_frame(60);
  put_checked_express(data, fcs_of(data));
  put(XG_TERM, 1);
  while (wire_b.size() % 8 != 0) put_idles(1);
  put_idles(8);
endtask

// Unlike send_wire, the wire is kept for the reference and for the report.
task automatic send_case();
  logic [XW-1:0] d;
  logic [XC-1:0] c;
  for (int w = 0; w < wire_b.size() / 8; w++) begin
    for (int l = 0; l < 8; l++) begin
      d[8*l+:8] = wire_b[8*w+l];
      c[l] = wire_c[8*w+l];
    end
    inj_data.push_back(d);
    inj_ctrl.push_back(c);
  end
  while (inj_data.size() > 0) @(posedge clk);
  wait_cycles(SETTLE_CYCLES);
endtask

// TEXT
function automatic string byte_text(input byte unsigned b, input bit c);
  if (!c) return $sformatf("%02x", b);
  case (b)
    XG_START: return "/S/";
    XG_TERM:  return "/T/";
    XG_ERROR: return "/E/";
    XG_IDLE:  return "/I/";
    default:  return $sformatf("C%02x", b);
  endcase
endfunction

// Words lane 0 first. Runs of data words are shortened to their first and last word.
function automatic string wire_text();
  string s;
  int    words;
  int    run;
  words = wire_b.size() / 8;
  s = "";
  run = 0;
  for (int w = 0; w < words; w++) begin
    bit data_word;
    bit data_next;
    data_word = 1;
    data_next = (w + 1 < words);
    for (int l = 0; l < 8; l++) begin
      if (wire_c[8*w+l]) data_word = 0;
      if (w + 1 < words && wire_c[8*w+8+l]) data_next = 0;
    end
    run = data_word ? run + 1 : 0;
    if (data_word && run > 1 && data_next) continue;
    if (data_word && run > 2) s = {s, $sformatf(" | (%0d data words)", run - 2)};
    s = {s, (w == 0) ? "" : " |"};
    for (int l = 0; l < 8; l++) s = {s, " ", byte_text(wire_b[8*w+l], wire_c[8*w+l])};
  end
  return s;
endfunction

function automatic string case_text();
  string s;
  string mark;
  mark = byte_text(case_char, 1);
  s = case_group;
  for (int k = 0; k < case_count; k++) begin
    s = {
      s,
      $sformatf(
          ": lane %0d, %0d bytes, FCS %s", case_lane[k], case_len[k], case_good[k] ? "good" : "bad"
      )
    };
    if (k < case_count - 1) s = {s, $sformatf(", gap %0d", case_gap[k])};
  end
  if (case_char != 0)
    s = {
      s,
      $sformatf(
          ", %s at byte %0d (lane %0d) of the first", mark, case_at, (case_lane[0] + case_at) % 8
      )
    };
  return s;
endfunction

// CHECK
int from_drops;
int from_events[16];
longint from_octets;
int from_verify;
int from_respond;
int from_local;
int from_remote;
int failed_count = 0;
int kind_count[string];
string kind_example[string];

function automatic int smd_drops();
  int n;
  n = 0;
  foreach (ref_drops[i]) if (ref_drops[i] == DROP_SMD) n++;
  return n;
endfunction

function automatic int delta(input fl_tsn_cnt_e id);
  return rx_events[id] - from_events[id];
endfunction

function automatic bit observed_matches();
  longint octets;
  octets = 0;
  foreach (ref_frames[i]) octets += ref_frames[i].size() + 4;
  if (seen_frames.size() != ref_frames.size()) return 0;
  foreach (ref_frames[i]) if (seen_pre[i] || !same(seen_frames[i], ref_frames[i])) return 0;
  if (drop_seq.size() - from_drops != ref_drops.size()) return 0;
  foreach (ref_drops[i]) if (drop_seq[from_drops+i] != ref_drops[i]) return 0;
  if (delta(CNT_RX_FRAME) != ref_frames.size() || rx_octets - from_octets != octets) return 0;
  if (delta(CNT_DROP) != ref_drops.size() || delta(CNT_MM_SMD_ERR) != smd_drops()) return 0;
  if (delta(CNT_MM_ASSY_OK) != 0 || delta(CNT_MM_ASSY_ERR) != 0 || delta(CNT_MM_FRAG_RX) != 0)
    return 0;
  if (verify_pulses != from_verify || respond_pulses != from_respond) return 0;
  if (link_local_seen != from_local || link_remote_seen != from_remote) return 0;
  return 1;
endfunction

// Counts only, so that cases of one kind share a line
function automatic string expected_text();
  string s;
  s = $sformatf("%0d frames, drops", ref_frames.size());
  foreach (ref_drops[i]) s = {s, " ", ref_drops[i].name()};
  if (ref_drops.size() == 0) s = {s, " none"};
  return {s, $sformatf(", MM_SMD_ERR +%0d", smd_drops())};
endfunction

function automatic string seen_text();
  string s;
  int good;
  good = 0;
  foreach (seen_frames[i]) begin
    bit known;
    known = 0;
    foreach (ref_frames[j]) if (same(seen_frames[i], ref_frames[j])) known = 1;
    if (known && !seen_pre[i]) good++;
  end
  s = $sformatf("%0d frames", seen_frames.size());
  if (good != seen_frames.size())
    s = {s, $sformatf(" (%0d not expected)", seen_frames.size() - good)};
  s = {s, ", drops"};
  for (int i = from_drops; i < drop_seq.size(); i++) s = {s, " ", drop_seq[i].name()};
  if (drop_seq.size() == from_drops) s = {s, " none"};
  s = {s, $sformatf(", MM_SMD_ERR +%0d", delta(CNT_MM_SMD_ERR))};
  if (delta(CNT_RX_FRAME) != seen_frames.size())
    s = {s, $sformatf(", RX_FRAMES +%0d", delta(CNT_RX_FRAME))};
  if (delta(CNT_MM_ASSY_OK) != 0 || delta(CNT_MM_ASSY_ERR) != 0 || delta(CNT_MM_FRAG_RX) != 0)
    s = {s, ", reassembly counters moved"};
  if (verify_pulses != from_verify || respond_pulses != from_respond)
    s = {s, ", verify or respond seen"};
  if (link_local_seen != from_local || link_remote_seen != from_remote)
    s = {s, ", link fault seen"};
  return s;
endfunction

task automatic run_case();
  string kind;
  case_total++;
  plan_lengths();
  build_case();

  // The bench checker takes the expected frames in wire order, and the received frames are
  // compared here.
  start_reference();
  exp_ex       = ref_frames;
  seen_frames  = {};
  seen_pre     = {};
  from_drops   = drop_seq.size();
  from_events  = rx_events;
  from_octets  = rx_octets;
  from_verify  = verify_pulses;
  from_respond = respond_pulses;
  from_local   = link_local_seen;
  from_remote  = link_remote_seen;

  send_case();
  exp_ex = {};

  if (!observed_matches()) begin
    failed_count++;
    kind = {case_group, " | expected ", expected_text(), " | seen ", seen_text()};
    if (!kind_count.exists(kind)) begin
      kind_count[kind]   = 0;
      kind_example[kind] = {case_text(), "\n    wire:", wire_text()};
    end
    kind_count[kind]++;
    if (failed_count <= case_prints)
      fail($sformatf("%s; expected %s; seen %s", case_text(), expected_text(), seen_text()));
    else errors++;
  end
endtask

task automatic clear_case();
  case_count = 2;
  case_char  = 8'h00;
  case_at    = 0;
  for (int k = 0; k < 3; k++) begin
    case_lane[k]  = 0;
    case_short[k] = 0;
    case_good[k]  = 1;
  end
  case_gap[0] = 12;
  case_gap[1] = 12;
endtask

// TEST
task automatic run_rx_start_enum();
  byte unsigned controls[3] = '{XG_START, XG_ERROR, XG_IDLE};
  int count_two;
  int count_three;
  int count_inside;
  inject            = 1;
  allow_loss        = 1;
  block_respond_out = 1;
  seen_on           = 1;
  watchdog_limit    = 64'd20_000_000;
  void'($value$plusargs("case_prints=%d", case_prints));

  // TWO MPACKETS
  for (int lanes = 0; lanes < 4; lanes++) begin
    for (int sizes = 0; sizes < 4; sizes++) begin
      for (int fcs = 0; fcs < 4; fcs++) begin
        for (int gap = 0; gap <= 12; gap++) begin
          clear_case();
          case_group = "two mPackets";
          for (int k = 0; k < 2; k++) begin
            case_lane[k]  = lanes[k] ? 4 : 0;
            case_short[k] = sizes[k];
            case_good[k]  = !fcs[k];
          end
          case_gap[0] = gap;
          run_case();
        end
      end
    end
  end
  count_two = case_total;

  // THREE MPACKETS
  // The middle mPacket takes each size and FCS in turn, and the last one each size.
  for (int lanes = 0; lanes < 8; lanes++) begin
    for (int gap0 = 0; gap0 <= 12; gap0++) begin
      for (int gap1 = 0; gap1 <= 12; gap1++) begin
        clear_case();
        case_group = "three mPackets";
        case_count = 3;
        for (int k = 0; k < 3; k++) case_lane[k] = lanes[k] ? 4 : 0;
        case_short[1] = case_total[0];
        case_good[1]  = !case_total[1];
        case_short[2] = case_total[2];
        case_gap[0]   = gap0;
        case_gap[1]   = gap1;
        run_case();
      end
    end
  end
  count_three = case_total - count_two;

  // CONTROL CHARACTER INSIDE THE FIRST MPACKET
  for (int lanes = 0; lanes < 4; lanes++) begin
    for (int size = 0; size < 2; size++) begin
      foreach (controls[n]) begin
        for (int gap = 0; gap <= 12; gap++) begin
          string mark;
          int last;
          clear_case();
          case_lane[0]  = lanes[0] ? 4 : 0;
          case_lane[1]  = lanes[1] ? 4 : 0;
          case_short[0] = size;
          case_gap[0]   = gap;
          plan_lengths();
          last = 8 + case_len[0] - 1;
          mark = byte_text(controls[n], 1);
          for (int at = 1; at <= last; at++) begin
            if (controls[n] == XG_START && (case_lane[0] + at) % 4 != 0) continue;
            case_char = controls[n];
            case_at = at;
            case_group = $sformatf(
                "%s in lane %0d of a lane-%0d mPacket, %s",
                mark,
                (case_lane[0] + at) % 8,
                case_lane[0],
                (at <= 7) ? "header" : (at > last - 4) ? "FCS" : "frame"
            );
            run_case();
          end
        end
      end
    end
  end
  count_inside = case_total - count_two - count_three;

  // REPORT
  $display(
      "start enumeration: %0d cases (%0d two mPackets, %0d three, %0d with a control character)",
      case_total, count_two, count_three, count_inside);
  $display("start enumeration: %0d failed", failed_count);
  foreach (kind_count[k]) begin
    $display("failure kind, %0d cases: %s", kind_count[k], k);
    $display("  example: %s", kind_example[k]);
  end
  if (rx_good == 0) fail("no frame received");
endtask
