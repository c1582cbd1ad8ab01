// Transmit MAC and MAC merge: framing, FCS and mCRC, gap, preemption, verify and XGMII encode.
module fl_tsn_tx
  import fl_tsn_pkg::*;
  import fl_tsn_crc_pkg::*;
#(
    // The top numbers every port, and this unit behaves the same on each
    /* verilator lint_off UNUSEDPARAM */
    parameter int PORT_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  fl_tsn_port_cfg_t          i_cfg,
    input  logic                      i_tick,
    input  logic                      i_tx_ready,
    output logic             [XW-1:0] o_tx_data,
    output logic             [XC-1:0] o_tx_ctrl,
    input  logic                      i_ex_valid,
    input  fl_tsn_tx_word_t           i_ex_word,
    output logic                      o_ex_ready,
    input  logic                      i_pre_valid,
    input  fl_tsn_tx_word_t           i_pre_word,
    output logic                      o_pre_ready,
    input  logic                      i_hold,
    input  logic                      i_verify_rcvd,
    input  logic                      i_respond_rcvd,
    input  fl_tsn_link_e              i_link,
    output logic                      o_mm_active,
    output fl_tsn_verify_e            o_verify_state,
    output fl_tsn_cnt_evt_t  [   1:0] o_cnt
);

  localparam int HALF = XW / 2;
  localparam int HALF_C = XC / 2;
  localparam logic [3:0] WORD_BYTES = 4'd8;
  localparam logic [LEN_W-1:0] FINAL_MIN = LEN_W'(MIN_FRAME);  // data of a final fragment
  localparam logic [5:0] GAP_IDLES = 6'd11;  // idles after /T/ for a 12-byte gap
  localparam logic [5:0] GAP_SHRINK = 6'd8;  // fewest idles, with the deficit at 0
  localparam logic [4:0] IDLE_MAX = 5'd31;
  localparam logic [XW-1:0] IDLE_DATA = {8{XG_IDLE}};
  localparam logic [XW-1:0] RF_DATA = {2{XG_RF_CODE, 16'h0000, XG_SEQ}};
  localparam logic [XC-1:0] RF_CTRL = 8'h11;

  typedef enum logic [1:0] {
    G_IDLE,  // gap, or waiting for something to send
    G_DATA,  // one data word a step, with the CRC after the last
    G_TAIL   // the CRC bytes that did not fit, and /T/
  } gen_e;

  typedef enum logic [1:0] {
    T_FRAME,  // SMD-E, never preempted
    T_PRE,  // fragment of a preemptable frame
    T_VERIFY,
    T_RESPOND
  } mp_type_e;

  // STATE
  gen_e                         gen_r;
  mp_type_e                     mp_type_r;
  logic                         mp_from_pre_r;  // bytes come from the preemptable source
  logic                         mp_final_r;  // ends with the FCS, else with an mCRC
  logic            [    XW-1:0] dw_r;  // next data word of the mPacket
  logic            [       3:0] dw_n_r;
  logic                         dw_last_r;
  logic            [       2:0] tail_m_r;  // CRC bytes left for the tail word
  logic            [      31:0] crc_frag_r;
  logic            [      31:0] crc_pre_r;
  logic            [ LEN_W-1:0] ex_src_left_r;  // source bytes not yet taken
  logic            [ LEN_W-1:0] ex_pad_left_r;  // bytes not yet sent, padding included
  logic            [ LEN_W-1:0] ex_total_r;
  logic                         pre_busy_r;  // a frame begun with SMD-S is not finished
  logic            [ LEN_W-1:0] pre_src_left_r;
  logic            [ LEN_W-1:0] pre_pad_left_r;
  logic            [ LEN_W-1:0] pre_total_r;
  logic            [ LEN_W-1:0] pre_frag_len_r;
  logic            [       1:0] pre_fc_r;
  logic            [       1:0] pre_frag_r;  // count of the next continuation
  logic            [ LEN_W-1:0] pre_min_r;  // least data of a non-final fragment
  logic            [       1:0] tx_fc_r;
  logic                         shift_r;  // mPackets start on lane 4
  logic            [  HALF-1:0] carry_data_r;
  logic            [HALF_C-1:0] carry_ctrl_r;
  logic            [       4:0] idles_r;  // idle bytes since /T/
  logic            [       1:0] dic_r;
  logic            [    XW-1:0] out_data_r;
  logic            [    XC-1:0] out_ctrl_r;
  logic                         active_r;
  logic                         respond_due_r;
  logic                         hold_r;
  logic                         hold_evt_r;
  logic                         drain_ex_r;
  logic                         drain_pre_r;
  fl_tsn_cnt_evt_t [       1:0] cnt_r;
  logic                         link_ok_r;
  logic                         entry_r;  // the next word is the first of a link fault
  logic                         cut_r;  // and it ends the mPacket on the wire with /E/ /T/

  gen_e                         gen_nxt;
  mp_type_e                     mp_type_nxt;
  logic                         mp_from_pre_nxt;
  logic                         mp_final_nxt;
  logic            [    XW-1:0] dw_nxt;
  logic            [       3:0] dw_n_nxt;
  logic                         dw_last_nxt;
  logic            [       2:0] tail_m_nxt;
  logic            [      31:0] crc_frag_nxt;
  logic            [      31:0] crc_pre_nxt;
  logic            [ LEN_W-1:0] ex_src_left_nxt;
  logic            [ LEN_W-1:0] ex_pad_left_nxt;
  logic            [ LEN_W-1:0] ex_total_nxt;
  logic                         pre_busy_nxt;
  logic            [ LEN_W-1:0] pre_src_left_nxt;
  logic            [ LEN_W-1:0] pre_pad_left_nxt;
  logic            [ LEN_W-1:0] pre_total_nxt;
  logic            [ LEN_W-1:0] pre_frag_len_nxt;
  logic            [       1:0] pre_fc_nxt;
  logic            [       1:0] pre_frag_nxt;
  logic            [ LEN_W-1:0] pre_min_nxt;
  logic            [       1:0] tx_fc_nxt;
  logic                         shift_nxt;
  logic            [  HALF-1:0] carry_data_nxt;
  logic            [HALF_C-1:0] carry_ctrl_nxt;
  logic            [       4:0] idles_nxt;
  logic            [       1:0] dic_nxt;
  logic            [    XW-1:0] out_data_nxt;
  logic            [    XC-1:0] out_ctrl_nxt;
  logic                         respond_due_nxt;
  logic                         hold_evt_nxt;
  logic                         drain_ex_nxt;
  logic                         drain_pre_nxt;
  fl_tsn_cnt_evt_t [       1:0] cnt_nxt;

  // VERIFY
  logic                         link_ok;
  logic                         verify_due;
  logic                         verify_sent;
  fl_tsn_verify_e               verify_state;

  assign link_ok = (i_link == LINK_OK);

  fl_tsn_tx_verify u_verify (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_cfg.mm_enable),
      .i_verify_off  (i_cfg.mm_verify_off),
      .i_verify_time (i_cfg.mm_verify_time),
      .i_verify_limit(i_cfg.mm_verify_limit),
      .i_tick        (i_tick),
      .i_link_ok     (link_ok),
      .i_verify_sent (verify_sent),
      .i_respond_rcvd(i_respond_rcvd),
      .o_verify_due  (verify_due),
      .o_state       (verify_state)
  );

  // SOURCE WORDS
  logic ex_waiting;
  logic pre_waiting;

  assign ex_waiting  = i_ex_valid && i_ex_word.sop && !drain_ex_r;
  assign pre_waiting = i_pre_valid && i_pre_word.sop && !drain_pre_r;

  function automatic logic [XW-1:0] keep_bytes(input logic [XW-1:0] data,
                                               input logic [LEN_W-1:0] left);
    logic [XW-1:0] value;
    for (int b = 0; b < 8; b++) begin
      value[8*b+:8] = (LEN_W'(b) < left) ? data[8*b+:8] : 8'h00;
    end
    return value;
  endfunction

  function automatic logic [3:0] step_bytes(input logic [LEN_W-1:0] left);
    return (left >= LEN_W'(WORD_BYTES)) ? WORD_BYTES : left[3:0];
  endfunction

  function automatic logic [LEN_W-1:0] padded(input logic [LEN_W-1:0] len);
    return (len < LEN_W'(MIN_FRAME)) ? LEN_W'(MIN_FRAME) : len;
  endfunction

  function automatic fl_tsn_cnt_evt_t event_of(input fl_tsn_cnt_e id, input fl_tsn_drop_e reason,
                                               input logic [LEN_W-1:0] octets);
    fl_tsn_cnt_evt_t value;
    value.valid  = 1'b1;
    value.id     = id;
    value.reason = reason;
    value.octets = octets;
    return value;
  endfunction

  // Header of an mPacket: /S/, preamble, SMD, and for a continuation its fragment count
  function automatic logic [XW-1:0] header(input mp_type_e kind, input logic cont,
                                           input logic [1:0] fc, input logic [1:0] frag);
    logic [7:0] smd;
    unique case (kind)
      T_PRE:    smd = SMD_S[fc];
      T_VERIFY: smd = SMD_V;
      T_RESPOND: smd = SMD_R;
      default:  smd = SMD_E;
    endcase
    if (cont) return {FRAG_CNT[frag], SMD_C[fc], {5{XG_PREAMBLE}}, XG_START};
    return {smd, {6{XG_PREAMBLE}}, XG_START};
  endfunction

  // Last data bytes, the CRC bytes that fit, and /T/ if it fits
  function automatic logic [XW+XC-1:0] last_word(input logic [XW-1:0] data, input logic [3:0] n,
                                                 input logic [31:0] fcs);
    logic [XW-1:0] value;
    logic [XC-1:0] ctrl;
    for (int b = 0; b < 8; b++) begin
      if (b < int'(n)) begin
        value[8*b+:8] = data[8*b+:8];
        ctrl[b] = 1'b0;
      end else if (b < int'(n) + 4) begin
        value[8*b+:8] = fcs[8*(b-int'(n))+:8];
        ctrl[b] = 1'b0;
      end else if (b == int'(n) + 4) begin
        value[8*b+:8] = XG_TERM;
        ctrl[b] = 1'b1;
      end else begin
        value[8*b+:8] = XG_IDLE;
        ctrl[b] = 1'b1;
      end
    end
    return {ctrl, value};
  endfunction

  // CRC bytes left over (the last m of four), then /T/ and idles
  function automatic logic [XW+XC-1:0] tail_word(input logic [2:0] m, input logic [31:0] fcs);
    logic [XW-1:0] value;
    logic [XC-1:0] ctrl;
    for (int b = 0; b < 8; b++) begin
      if (b < int'(m)) begin
        value[8*b+:8] = fcs[8*(b+4-int'(m))+:8];
        ctrl[b] = 1'b0;
      end else if (b == int'(m)) begin
        value[8*b+:8] = XG_TERM;
        ctrl[b] = 1'b1;
      end else begin
        value[8*b+:8] = XG_IDLE;
        ctrl[b] = 1'b1;
      end
    end
    return {ctrl, value};
  endfunction

  // CRC BYTES OF THIS MPACKET
  logic [31:0] fcs_value;

  always_comb begin
    if (!mp_final_r) fcs_value = ~crc_frag_r ^ MCRC_XOR;
    else if (mp_type_r == T_PRE) fcs_value = ~crc_pre_r;
    else fcs_value = ~crc_frag_r;
  end

  // START POSITION
  // The next mPacket may start on lane 0 or lane 4 of the next word. The deficit idle count
  // lets the gap shrink by up to three bytes and makes it up later, for a 12-byte average.
  logic [5:0] need;
  logic [5:0] idles_lane0;
  logic [5:0] idles_lane4;
  logic       start_lane0;
  logic       start_lane4;
  logic [5:0] idles_used;
  logic [1:0] dic_after;

  assign need = GAP_SHRINK + 6'(dic_r);
  assign idles_lane0 = shift_r ? 6'(idles_r) - 6'd4 : 6'(idles_r);
  assign idles_lane4 = shift_r ? 6'(idles_r) : 6'(idles_r) + 6'd4;
  assign start_lane0 = (6'(idles_r) >= need + (shift_r ? 6'd4 : 6'd0));
  assign start_lane4 = (idles_lane4 >= need);
  assign idles_used = start_lane0 ? idles_lane0 : idles_lane4;

  always_comb begin
    if (idles_used < GAP_IDLES) begin
      dic_after = dic_r + 2'(GAP_IDLES - idles_used);
    end else if (idles_used - GAP_IDLES >= 6'(dic_r)) begin
      dic_after = 2'd0;
    end else begin
      dic_after = dic_r - 2'(idles_used - GAP_IDLES);
    end
  end

  // PREEMPTION STATE
  // A new preemptable frame takes the state as it is now, and o_mm_active takes it in the same
  // cycle and keeps it to the frame's end, because egress reads the frame's format from it.
  logic active_now;
  logic active_nxt;

  assign active_now = i_cfg.mm_enable && (i_cfg.mm_verify_off || verify_state == VERIFY_SUCCEEDED);

  always_comb begin
    active_nxt = active_r;
    if (!pre_busy_r && !(gen_r != G_IDLE && mp_from_pre_r)) begin
      active_nxt = active_now;
    end
  end

  // LEGAL PREEMPTION POINT
  // The fragment so far holds its minimum and a final fragment of at least 60 bytes remains.
  // Every word before the point is full, so the point is on an 8-byte boundary of the frame.
  logic preempt;

  assign preempt = (mp_type_r == T_PRE) && !dw_last_r && (pre_frag_len_r >= pre_min_r)
      && (pre_pad_left_r >= FINAL_MIN) && (ex_waiting || i_hold);

  // FAULT ENTRY
  logic step;

  assign step = i_tx_ready;

  // The first word of a fault flushes the carried half and ends a cut mPacket with /E/ /T/.
  logic          entering;
  logic          entry_now;
  logic          cut_now;
  logic          entry_nxt;
  logic          cut_nxt;
  logic [XW-1:0] entry_data;

  assign entering   = link_ok_r && !link_ok;
  assign entry_now  = entry_r || entering;
  assign cut_now    = entering ? (gen_r != G_IDLE) : cut_r;
  assign entry_nxt  = entry_now && !step;
  assign cut_nxt    = cut_now;
  assign entry_data = cut_now ? {{6{XG_IDLE}}, XG_TERM, XG_ERROR} : IDLE_DATA;

  // STEP
  // One step for each word the PCS takes: the next logical word of the mPacket, aligned to
  // its own start, then shifted onto the lanes.
  logic [XW-1:0] lw_data;
  logic [XC-1:0] lw_ctrl;
  logic          lw_start;  // the logical word is a header
  logic          lw_shift;
  logic          pull;  // take the next data word of the mPacket
  logic          pull_first;  // it is the first data word of the mPacket
  logic          pull_pre;  // from the preemptable context
  logic          take_ex;
  logic          take_pre;
  logic          ended;  // /T/ placed
  logic [   2:0] end_lane;


  always_comb begin
    gen_nxt         = gen_r;
    mp_type_nxt     = mp_type_r;
    mp_from_pre_nxt = mp_from_pre_r;
    mp_final_nxt    = mp_final_r;
    tail_m_nxt      = tail_m_r;
    pre_busy_nxt    = pre_busy_r;
    pre_total_nxt   = pre_total_r;
    pre_fc_nxt      = pre_fc_r;
    pre_frag_nxt    = pre_frag_r;
    pre_min_nxt     = pre_min_r;
    ex_total_nxt    = ex_total_r;
    tx_fc_nxt       = tx_fc_r;
    respond_due_nxt = respond_due_r || i_verify_rcvd;
    drain_ex_nxt    = drain_ex_r;
    drain_pre_nxt   = drain_pre_r;
    lw_data         = IDLE_DATA;
    lw_ctrl         = '1;
    lw_start        = 1'b0;
    lw_shift        = shift_r;
    pull            = 1'b0;
    pull_first      = 1'b0;
    pull_pre        = mp_from_pre_r;
    ended           = 1'b0;
    end_lane        = 3'd0;
    verify_sent     = 1'b0;
    cnt_nxt         = '0;

    if (!link_ok) begin
      // LINK FAULT
      // Abandon the mPacket on the wire and drop both frames, taking their remainders.
      gen_nxt = G_IDLE;
      respond_due_nxt = 1'b0;
      tx_fc_nxt = 2'd0;
      if (gen_r != G_IDLE && !mp_from_pre_r && mp_type_r == T_FRAME) begin
        cnt_nxt[0]   = event_of(CNT_DROP, DROP_LINK_FAULT, '0);
        drain_ex_nxt = (ex_src_left_r != '0);
      end
      if (pre_busy_r || (gen_r != G_IDLE && mp_from_pre_r)) begin
        cnt_nxt[1] = event_of(CNT_DROP, DROP_LINK_FAULT, '0);
        drain_pre_nxt = (pre_src_left_r != '0);
      end
      pre_busy_nxt = 1'b0;
      lw_shift = 1'b0;
    end else if (step) begin
      unique case (gen_r)
        G_IDLE: begin
          if ((start_lane0 || start_lane4) && !entry_now) begin
            // respond, verify, express, resumed fragment, new preemptable frame
            if (respond_due_r) begin
              mp_type_nxt = T_RESPOND;
              mp_from_pre_nxt = 1'b0;
              respond_due_nxt = i_verify_rcvd;
              lw_start = 1'b1;
            end else if (verify_due) begin
              mp_type_nxt = T_VERIFY;
              mp_from_pre_nxt = 1'b0;
              verify_sent = 1'b1;
              lw_start = 1'b1;
            end else if (ex_waiting) begin
              mp_type_nxt = T_FRAME;
              mp_from_pre_nxt = 1'b0;
              ex_total_nxt = padded(i_ex_word.len);
              lw_start = 1'b1;
            end else if (pre_busy_r && !i_hold) begin
              mp_type_nxt = T_PRE;
              mp_from_pre_nxt = 1'b1;
              pre_frag_nxt = pre_frag_r + 2'd1;
              cnt_nxt[0] = event_of(CNT_MM_FRAG_TX, DROP_NONE, '0);
              lw_start = 1'b1;
            end else if (!pre_busy_r && pre_waiting && !(i_hold && active_now)) begin
              mp_type_nxt = active_now ? T_PRE : T_FRAME;
              mp_from_pre_nxt = 1'b1;
              pre_total_nxt = padded(i_pre_word.len);
              if (active_now) begin
                pre_busy_nxt = 1'b1;
                pre_fc_nxt = tx_fc_r;
                pre_frag_nxt = 2'd0;
                pre_min_nxt = LEN_W'(64 * (32'(i_cfg.mm_add_frag) + 1) - 4);
                tx_fc_nxt = tx_fc_r + 2'd1;
              end
              lw_start = 1'b1;
            end
          end
          if (lw_start) begin
            lw_data = header(
              mp_type_nxt,
              mp_type_nxt == T_PRE && pre_busy_r,
              (pre_busy_r ? pre_fc_r : tx_fc_r),
              pre_frag_r
            );
            lw_ctrl = 8'h01;
            lw_shift = !start_lane0;
            gen_nxt = G_DATA;
            mp_final_nxt = (mp_type_nxt == T_FRAME || mp_type_nxt == T_PRE);
            pull = 1'b1;
            pull_first = 1'b1;
            pull_pre = mp_from_pre_nxt;
          end
        end

        G_DATA: begin
          if (!dw_last_r) begin
            lw_data = dw_r;
            lw_ctrl = '0;
            if (preempt) begin
              gen_nxt = G_TAIL;
              tail_m_nxt = 3'd4;
              mp_final_nxt = 1'b0;
            end else begin
              pull = 1'b1;
            end
          end else begin
            {lw_ctrl, lw_data} = last_word(dw_r, dw_n_r, fcs_value);
            if (dw_n_r <= 4'd3) begin
              ended = 1'b1;
              end_lane = 3'(dw_n_r) + 3'd4;
            end else begin
              gen_nxt = G_TAIL;
              tail_m_nxt = 3'(dw_n_r - 4'd4);
            end
          end
        end

        default: begin
          {lw_ctrl, lw_data} = tail_word(tail_m_r, fcs_value);
          ended = 1'b1;
          end_lane = tail_m_r;
        end
      endcase

      // MPACKET END
      if (ended) begin
        gen_nxt = G_IDLE;
        if (mp_final_r && (mp_type_r == T_FRAME || mp_type_r == T_PRE)) begin
          cnt_nxt[1] = event_of(CNT_TX_FRAME, DROP_NONE,
                                (mp_from_pre_r ? pre_total_r : ex_total_r) + LEN_W'(FCS_BYTES));
        end
        if (mp_final_r && mp_type_r == T_PRE) pre_busy_nxt = 1'b0;
      end
    end
  end

  // DATA WORDS
  // A pulled word is masked past the frame and followed by zero padding to 60 bytes. Verify
  // and respond mPackets are 60 zero bytes through the same path.
  logic [LEN_W-1:0] src_left;
  logic [LEN_W-1:0] pad_left;
  logic [   XW-1:0] src_data;
  logic [   XW-1:0] pull_data;
  logic [      3:0] pull_n;
  logic [LEN_W-1:0] src_taken;
  logic [     31:0] frag_base;
  logic [     31:0] pre_base;

  always_comb begin
    if (pull_first) begin
      unique case (mp_type_nxt)
        T_FRAME: begin
          src_left = pull_pre ? i_pre_word.len : i_ex_word.len;
          pad_left = pull_pre ? pre_total_nxt : ex_total_nxt;
        end
        T_PRE: begin
          src_left = pre_busy_r ? pre_src_left_r : i_pre_word.len;
          pad_left = pre_busy_r ? pre_pad_left_r : pre_total_nxt;
        end
        default: begin
          src_left = '0;
          pad_left = LEN_W'(VERIFY_BYTES);
        end
      endcase
    end else begin
      src_left = pull_pre ? pre_src_left_r : ex_src_left_r;
      pad_left = pull_pre ? pre_pad_left_r : ex_pad_left_r;
    end
  end

  assign src_data  = pull_pre ? i_pre_word.data : i_ex_word.data;
  assign pull_data = keep_bytes(src_data, src_left);
  assign pull_n    = step_bytes(pad_left);
  assign src_taken = (src_left >= LEN_W'(WORD_BYTES)) ? LEN_W'(WORD_BYTES) : src_left;
  assign frag_base = pull_first ? CRC_INIT : crc_frag_r;
  assign pre_base  = (pull_first && !pre_busy_r) ? CRC_INIT : crc_pre_r;
  assign take_ex   = pull && !pull_pre && (src_left != '0);
  assign take_pre  = pull && pull_pre && (src_left != '0);

  always_comb begin
    dw_nxt           = dw_r;
    dw_n_nxt         = dw_n_r;
    dw_last_nxt      = dw_last_r;
    crc_frag_nxt     = crc_frag_r;
    crc_pre_nxt      = crc_pre_r;
    ex_src_left_nxt  = ex_src_left_r;
    ex_pad_left_nxt  = ex_pad_left_r;
    pre_src_left_nxt = pre_src_left_r;
    pre_pad_left_nxt = pre_pad_left_r;
    pre_frag_len_nxt = pre_frag_len_r;
    if (pull) begin
      dw_nxt       = pull_data;
      dw_n_nxt     = pull_n;
      dw_last_nxt  = (pad_left <= LEN_W'(WORD_BYTES));
      crc_frag_nxt = crc_word(frag_base, pull_data, pull_n);
      if (pull_pre) begin
        pre_src_left_nxt = src_left - src_taken;
        pre_pad_left_nxt = pad_left - LEN_W'(pull_n);
      end else begin
        ex_src_left_nxt = src_left - src_taken;
        ex_pad_left_nxt = pad_left - LEN_W'(pull_n);
      end
      if (mp_type_nxt == T_PRE) begin
        crc_pre_nxt = crc_word(pre_base, pull_data, pull_n);
        pre_frag_len_nxt = (pull_first ? '0 : pre_frag_len_r) + LEN_W'(pull_n);
      end
    end
    if (drain_ex_r && i_ex_valid && i_ex_word.eop) ex_src_left_nxt = '0;
    if (drain_pre_r && i_pre_valid && i_pre_word.eop) pre_src_left_nxt = '0;
  end

  assign o_ex_ready  = take_ex || drain_ex_r;
  assign o_pre_ready = take_pre || drain_pre_r;

  // LANE SHIFT
  logic [  HALF-1:0] carry_data;
  logic [HALF_C-1:0] carry_ctrl;

  assign carry_data = shift_r ? carry_data_r : IDLE_DATA[HALF-1:0];
  assign carry_ctrl = shift_r ? carry_ctrl_r : '1;

  always_comb begin
    out_data_nxt   = out_data_r;
    out_ctrl_nxt   = out_ctrl_r;
    shift_nxt      = shift_r;
    carry_data_nxt = carry_data_r;
    carry_ctrl_nxt = carry_ctrl_r;
    idles_nxt      = idles_r;
    dic_nxt        = dic_r;
    if (step) begin
      if (entry_now) begin
        // what is left of the carried half, then /E/ /T/ if an mPacket was cut
        out_data_nxt = shift_r ? {entry_data[HALF-1:0], carry_data_r} : entry_data;
        out_ctrl_nxt = '1;
        if (shift_r) out_ctrl_nxt[HALF_C-1:0] = carry_ctrl_r;
        shift_nxt = 1'b0;
        idles_nxt = IDLE_MAX;
        dic_nxt   = 2'd0;
      end else if (!link_ok) begin
        out_data_nxt = (i_link == LINK_LOCAL) ? RF_DATA : IDLE_DATA;
        out_ctrl_nxt = (i_link == LINK_LOCAL) ? RF_CTRL : '1;
        shift_nxt    = 1'b0;
        idles_nxt    = IDLE_MAX;
        dic_nxt      = 2'd0;
      end else begin
        if (lw_shift) begin
          out_data_nxt = {lw_data[HALF-1:0], carry_data};
          out_ctrl_nxt = {lw_ctrl[HALF_C-1:0], carry_ctrl};
        end else begin
          out_data_nxt = lw_data;
          out_ctrl_nxt = lw_ctrl;
        end
        shift_nxt      = lw_shift;
        carry_data_nxt = lw_data[XW-1:HALF];
        carry_ctrl_nxt = lw_ctrl[XC-1:HALF_C];
        if (lw_start) begin
          dic_nxt = dic_after;
        end else if (ended) begin
          idles_nxt = 5'd7 - 5'(end_lane);
        end else if (gen_r == G_IDLE) begin
          idles_nxt = (idles_r > IDLE_MAX - 5'd8) ? IDLE_MAX : idles_r + 5'd8;
        end
      end
    end else if (!link_ok) begin
      idles_nxt = IDLE_MAX;
    end
  end

  // HOLD AND EVENTS
  // A hold event waits for a free counter lane.
  fl_tsn_cnt_evt_t [1:0] cnt_out;

  always_comb begin
    cnt_out      = cnt_nxt;
    hold_evt_nxt = hold_evt_r || (i_hold && !hold_r);
    if (hold_evt_r) begin
      if (!cnt_out[1].valid) begin
        cnt_out[1]   = event_of(CNT_MM_HOLD, DROP_NONE, '0);
        hold_evt_nxt = i_hold && !hold_r;
      end else if (!cnt_out[0].valid) begin
        cnt_out[0]   = event_of(CNT_MM_HOLD, DROP_NONE, '0);
        hold_evt_nxt = i_hold && !hold_r;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r          <= G_IDLE;
      mp_type_r      <= T_FRAME;
      mp_from_pre_r  <= 1'b0;
      mp_final_r     <= 1'b1;
      dw_n_r         <= WORD_BYTES;
      dw_last_r      <= 1'b0;
      tail_m_r       <= '0;
      crc_frag_r     <= CRC_INIT;
      crc_pre_r      <= CRC_INIT;
      ex_src_left_r  <= '0;
      ex_pad_left_r  <= '0;
      ex_total_r     <= '0;
      pre_busy_r     <= 1'b0;
      pre_src_left_r <= '0;
      pre_pad_left_r <= '0;
      pre_total_r    <= '0;
      pre_frag_len_r <= '0;
      pre_fc_r       <= '0;
      pre_frag_r     <= '0;
      pre_min_r      <= '0;
      tx_fc_r        <= '0;
      shift_r        <= 1'b0;
      carry_data_r   <= IDLE_DATA[HALF-1:0];
      carry_ctrl_r   <= '1;
      idles_r        <= IDLE_MAX;
      dic_r          <= '0;
      out_data_r     <= IDLE_DATA;
      out_ctrl_r     <= '1;
      active_r       <= 1'b0;
      respond_due_r  <= 1'b0;
      hold_r         <= 1'b0;
      hold_evt_r     <= 1'b0;
      drain_ex_r     <= 1'b0;
      drain_pre_r    <= 1'b0;
      cnt_r          <= '0;
      link_ok_r      <= 1'b1;
      entry_r        <= 1'b0;
      cut_r          <= 1'b0;
    end else begin
      gen_r          <= gen_nxt;
      mp_type_r      <= mp_type_nxt;
      mp_from_pre_r  <= mp_from_pre_nxt;
      mp_final_r     <= mp_final_nxt;
      dw_n_r         <= dw_n_nxt;
      dw_last_r      <= dw_last_nxt;
      tail_m_r       <= tail_m_nxt;
      crc_frag_r     <= crc_frag_nxt;
      crc_pre_r      <= crc_pre_nxt;
      ex_src_left_r  <= ex_src_left_nxt;
      ex_pad_left_r  <= ex_pad_left_nxt;
      ex_total_r     <= ex_total_nxt;
      pre_busy_r     <= pre_busy_nxt;
      pre_src_left_r <= pre_src_left_nxt;
      pre_pad_left_r <= pre_pad_left_nxt;
      pre_total_r    <= pre_total_nxt;
      pre_frag_len_r <= pre_frag_len_nxt;
      pre_fc_r       <= pre_fc_nxt;
      pre_frag_r     <= pre_frag_nxt;
      pre_min_r      <= pre_min_nxt;
      tx_fc_r        <= tx_fc_nxt;
      shift_r        <= shift_nxt;
      carry_data_r   <= carry_data_nxt;
      carry_ctrl_r   <= carry_ctrl_nxt;
      idles_r        <= idles_nxt;
      dic_r          <= dic_nxt;
      out_data_r     <= out_data_nxt;
      out_ctrl_r     <= out_ctrl_nxt;
      active_r       <= active_nxt;
      respond_due_r  <= respond_due_nxt;
      hold_r         <= i_hold;
      hold_evt_r     <= hold_evt_nxt;
      drain_ex_r     <= drain_ex_nxt && !(drain_ex_r && i_ex_valid && i_ex_word.eop);
      drain_pre_r    <= drain_pre_nxt && !(drain_pre_r && i_pre_valid && i_pre_word.eop);
      cnt_r          <= cnt_out;
      link_ok_r      <= link_ok;
      entry_r        <= entry_nxt;
      cut_r          <= cut_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    dw_r <= dw_nxt;
  end

  assign o_tx_data      = out_data_r;
  assign o_tx_ctrl      = out_ctrl_r;
  assign o_mm_active    = active_r;
  assign o_verify_state = verify_state;
  assign o_cnt          = cnt_r;

  // The port record is shared by every unit, and the source length on sop fixes the last byte
  logic unused;
  assign unused = ^{i_cfg, i_ex_word.last, i_pre_word.last};

  // ASSERTIONS
`ifndef SYNTHESIS

  a_no_underrun_ex :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_ex |-> i_ex_valid)
  else $error("express source underrun");

  a_no_underrun_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_pre |-> i_pre_valid)
  else $error("preemptable source underrun");

  a_sop_first_ex :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_ex |-> (i_ex_word.sop == (pull_first)))
  else $error("express source word out of frame");

  a_eop_last_ex :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_ex |-> (i_ex_word.eop == (src_left <= LEN_W'(WORD_BYTES))))
  else $error("express source eop does not match its length");

  a_eop_last_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_pre |-> (i_pre_word.eop == (src_left <= LEN_W'(WORD_BYTES))))
  else $error("preemptable source eop does not match its length");

  a_express_never_preempted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step && link_ok && gen_r == G_DATA && mp_type_r == T_FRAME && !dw_last_r) |-> pull)
  else $error("a frame sent with SMD-E was preempted");

  a_active_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pre_busy_r || (gen_r != G_IDLE && mp_from_pre_r)) |-> active_r == pre_busy_r)
  else $error("preemption state differs from the format of the preemptable frame");
`endif

endmodule
