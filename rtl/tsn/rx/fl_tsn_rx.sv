// Receive MAC and MAC merge: SMD classification, reassembly, CRC checks and two frame streams.
module fl_tsn_rx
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
    input  logic                      i_rx_valid,
    input  logic             [XW-1:0] i_rx_data,
    input  logic             [XC-1:0] i_rx_ctrl,
    output logic                      o_word_valid,
    output fl_tsn_rx_word_t           o_word,
    output logic                      o_verify_rcvd,
    output logic                      o_respond_rcvd,
    output fl_tsn_link_e              o_link,
    output fl_tsn_cnt_evt_t  [   1:0] o_cnt
);

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_W = XW + XC + 2;
  localparam logic [3:0] WORD_BYTES = 4'd8;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BODY,
    ST_END
  } state_e;

  typedef enum logic [2:0] {
    K_EXP,
    K_START,
    K_CONT,
    K_VERIFY,
    K_RESPOND
  } kind_e;

  typedef struct packed {
    logic [XW-1:0] data;
    logic [XC-1:0] ctrl;
    fl_tsn_link_e  seq;
  } in_word_t;

  // INPUT QUEUE
  // The decoder takes an extra cycle at each frame end and for each stream it closes, so
  // words wait here. The PCS rate keeps the queue short.
  logic                  align_valid;
  logic         [XW-1:0] align_data;
  logic         [XC-1:0] align_ctrl;
  fl_tsn_link_e          align_seq;
  in_word_t              fifo_in;
  in_word_t              head;
  logic                  fifo_pop;
  logic                  fifo_full;
  logic                  fifo_empty;
  logic         [   3:0] fifo_count;

  fl_tsn_rx_align u_align (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rx_valid(i_rx_valid),
      .i_rx_data (i_rx_data),
      .i_rx_ctrl (i_rx_ctrl),
      .o_valid   (align_valid),
      .o_data    (align_data),
      .o_ctrl    (align_ctrl),
      .o_seq     (align_seq)
  );

  assign fifo_in = '{data: align_data, ctrl: align_ctrl, seq: align_seq};

  fl_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (align_valid),
      .i_data (fifo_in),
      .i_pop  (fifo_pop),
      .o_data (head),
      .o_full (fifo_full),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // STATE
  state_e                      state_r;
  kind_e                       kind_r;
  logic            [   XW-1:0] held_r;  // last body word, sent once the frame end is known
  logic                        held_valid_r;
  logic            [   XW-1:0] tail_r;  // word that holds the last data bytes
  logic            [      3:0] tail_n_r;  // data bytes in it, 1 to 8
  logic            [     31:0] fcs_r;  // the four bytes before /T/
  logic            [LEN_W-1:0] len_r;  // data bytes of this mPacket before the tail
  logic            [LEN_W-1:0] pre_len_r;  // data bytes of the frame in reassembly
  logic            [     31:0] crc_cur_r;  // over this mPacket
  logic            [     31:0] crc_pre_r;  // over the frame in reassembly
  logic                        exp_open_r;  // express stream has sent its sop
  logic                        pre_open_r;
  logic                        asm_busy_r;  // a preemptable frame is in reassembly
  logic            [      1:0] asm_fc_r;
  logic            [      1:0] asm_frag_r;  // next expected fragment count
  logic                        asm_multi_r;  // more than one fragment
  logic                        close_exp_r;  // express stream owes an eop with err
  fl_tsn_drop_e                close_exp_why_r;
  logic                        close_pre_r;
  fl_tsn_drop_e                close_pre_why_r;
  logic            [   XW-1:0] kept_r;  // last word of the fragments so far, not yet sent
  logic                        kept_valid_r;
  fl_tsn_link_e                link_r;

  state_e                      state_nxt;
  kind_e                       kind_nxt;
  logic            [   XW-1:0] held_nxt;
  logic                        held_valid_nxt;
  logic            [   XW-1:0] tail_nxt;
  logic            [      3:0] tail_n_nxt;
  logic            [     31:0] fcs_nxt;
  logic            [LEN_W-1:0] len_nxt;
  logic            [LEN_W-1:0] pre_len_nxt;
  logic            [     31:0] crc_cur_nxt;
  logic            [     31:0] crc_pre_nxt;
  logic                        exp_open_nxt;
  logic                        pre_open_nxt;
  logic                        asm_busy_nxt;
  logic            [      1:0] asm_fc_nxt;
  logic            [      1:0] asm_frag_nxt;
  logic                        asm_multi_nxt;
  logic                        close_exp_nxt;
  fl_tsn_drop_e                close_exp_why_nxt;
  logic                        close_pre_nxt;
  fl_tsn_drop_e                close_pre_why_nxt;
  logic            [   XW-1:0] kept_nxt;
  logic                        kept_valid_nxt;

  logic                        word_valid_nxt;
  fl_tsn_rx_word_t             word_nxt;
  logic                        verify_nxt;
  logic                        respond_nxt;
  fl_tsn_cnt_evt_t [      1:0] cnt_nxt;
  logic                        word_valid_r;
  fl_tsn_rx_word_t             word_r;
  logic                        verify_r;
  logic                        respond_r;
  fl_tsn_cnt_evt_t [      1:0] cnt_r;

  // HEADER CLASSIFICATION
  logic                        hdr_start;
  logic                        hdr_pre_fault;  // a fault among preamble bytes 1 to 5
  fl_tsn_drop_e                hdr_pre_why;
  logic            [      7:0] hdr_b6;
  logic            [      7:0] hdr_b7;
  logic            [      3:0] hdr_is_s;
  logic            [      3:0] hdr_is_c;
  logic            [      3:0] hdr_is_f;
  logic            [      1:0] hdr_fc_s;
  logic            [      1:0] hdr_fc_c;
  logic            [      1:0] hdr_frag;

  assign hdr_start = head.ctrl[0] && (head.data[7:0] == XG_START);
  assign hdr_b6 = head.data[55:48];
  assign hdr_b7 = head.data[63:56];

  // A /T/ ends the mPacket as a runt, any other control character is an error at its byte
  function automatic fl_tsn_drop_e ctrl_fault(input logic [7:0] value);
    return (value == XG_TERM) ? DROP_RUNT : DROP_XGMII_ERR;
  endfunction

  // first fault in byte order
  always_comb begin
    hdr_pre_fault = 1'b0;
    hdr_pre_why   = DROP_NONE;
    for (int i = 5; i >= 1; i--) begin
      if (head.ctrl[i]) begin
        hdr_pre_fault = 1'b1;
        hdr_pre_why   = ctrl_fault(head.data[8*i+:8]);
      end else if (head.data[8*i+:8] != XG_PREAMBLE) begin
        hdr_pre_fault = 1'b1;
        hdr_pre_why   = DROP_SMD;
      end
    end
  end

  always_comb begin
    hdr_fc_s = 2'd0;
    hdr_fc_c = 2'd0;
    hdr_frag = 2'd0;
    for (int i = 0; i < 4; i++) begin
      hdr_is_s[i] = (hdr_b7 == SMD_S[i]);
      hdr_is_c[i] = (hdr_b6 == SMD_C[i]);
      hdr_is_f[i] = (hdr_b7 == FRAG_CNT[i]);
      if (hdr_is_s[i]) hdr_fc_s = 2'(i);
      if (hdr_is_c[i]) hdr_fc_c = 2'(i);
      if (hdr_is_f[i]) hdr_frag = 2'(i);
    end
  end

  // A continuation that does not fit the frame in reassembly drops that frame once, for
  // the first fault from its frame count on
  fl_tsn_drop_e cont_why;

  always_comb begin
    if (hdr_fc_c != asm_fc_r) cont_why = DROP_FRAG_CNT;
    else if (head.ctrl[7]) cont_why = ctrl_fault(hdr_b7);
    else if (hdr_is_f == '0) cont_why = DROP_SMD;
    else if (hdr_frag != asm_frag_r) cont_why = DROP_FRAG_CNT;
    else cont_why = DROP_NONE;
  end

  // BODY WORD
  logic [     3:0] term_lane;  // first control lane, 8 if none
  logic            term_ok;
  logic [2*XW-1:0] pair;  // held word then this word, for the FCS bytes

  always_comb begin
    term_lane = 4'd8;
    for (int i = XC - 1; i >= 0; i--) begin
      if (head.ctrl[i]) term_lane = 4'(i);
    end
  end

  assign term_ok = (term_lane != 4'd8) && (head.data[8*term_lane[2:0]+:8] == XG_TERM);
  assign pair = {head.data, held_r};

  // END CHECKS
  logic [   31:0] crc_cur_end;
  logic [   31:0] crc_pre_end;
  logic           fcs_cur_good;
  logic           mcrc_good;
  logic           fcs_pre_good;
  logic [LEN_W:0] exp_total;
  logic [LEN_W:0] pre_total;

  assign crc_cur_end = crc_word(crc_cur_r, tail_r, tail_n_r);
  assign crc_pre_end = crc_word(crc_pre_r, tail_r, tail_n_r);
  assign fcs_cur_good = (fcs_r == ~crc_cur_end);
  assign mcrc_good = (fcs_r == (~crc_cur_end ^ MCRC_XOR));
  assign fcs_pre_good = (fcs_r == ~crc_pre_end);
  assign exp_total = {1'b0, len_r} + (LEN_W + 1)'(tail_n_r);
  assign pre_total = {1'b0, pre_len_r} + (LEN_W + 1)'(tail_n_r);

  function automatic fl_tsn_cnt_evt_t event_of(input fl_tsn_cnt_e id, input fl_tsn_drop_e reason,
                                               input logic [LEN_W-1:0] octets);
    fl_tsn_cnt_evt_t value;
    value.valid  = 1'b1;
    value.id     = id;
    value.reason = reason;
    value.octets = octets;
    return value;
  endfunction

  function automatic logic [LEN_W-1:0] with_fcs(input logic [LEN_W-1:0] bytes);
    return bytes + LEN_W'(FCS_BYTES);
  endfunction

  // DECODER
  // Bytes of the frame seen before this word, FCS included, for the oversize point
  localparam int OVERSIZE_AT = MAX_FRAME + FCS_BYTES + 1;

  logic           take;
  logic [LEN_W:0] seen_before;
  logic [LEN_W:0] seen_at_fault;
  logic           oversize_word;
  logic           oversize_fault;
  logic           fault_pending_r;  // a fault ordered set followed /T/ in the same word
  logic           fault_pending_nxt;
  logic           is_pre;
  logic           frag_end_good;

  assign is_pre = (kind_r == K_START || kind_r == K_CONT);
  assign seen_before = (is_pre ? {1'b0, pre_len_r} : {1'b0, len_r})
      + (held_valid_r ? (LEN_W + 1)'(WORD_BYTES) : '0);
  assign seen_at_fault = seen_before + (LEN_W + 1)'(term_lane);
  assign oversize_word = (seen_before + (LEN_W + 1)'(WORD_BYTES)) >= (LEN_W + 1)'(OVERSIZE_AT);
  assign oversize_fault = seen_at_fault >= (LEN_W + 1)'(OVERSIZE_AT);
  assign frag_end_good = mcrc_good && (tail_n_r == WORD_BYTES || tail_n_r == 4'd0);

  logic                  body_drop;  // the mPacket in progress is dropped for a fault in its body
  fl_tsn_drop_e          body_why;
  logic                  asm_fault;  // a fault ordered set reaches a frame still in reassembly
  logic                  frag_good;  // a good continuation ended, counted in a free lane
  logic            [1:0] frag_due_r;
  logic            [1:0] frag_due_nxt;
  fl_tsn_cnt_evt_t [1:0] cnt_out;

  always_comb begin
    state_nxt         = state_r;
    kind_nxt          = kind_r;
    held_nxt          = held_r;
    held_valid_nxt    = held_valid_r;
    tail_nxt          = tail_r;
    tail_n_nxt        = tail_n_r;
    fcs_nxt           = fcs_r;
    len_nxt           = len_r;
    pre_len_nxt       = pre_len_r;
    crc_cur_nxt       = crc_cur_r;
    crc_pre_nxt       = crc_pre_r;
    exp_open_nxt      = exp_open_r;
    pre_open_nxt      = pre_open_r;
    asm_busy_nxt      = asm_busy_r;
    asm_fc_nxt        = asm_fc_r;
    asm_frag_nxt      = asm_frag_r;
    asm_multi_nxt     = asm_multi_r;
    close_exp_nxt     = close_exp_r;
    close_exp_why_nxt = close_exp_why_r;
    close_pre_nxt     = close_pre_r;
    close_pre_why_nxt = close_pre_why_r;
    kept_nxt          = kept_r;
    kept_valid_nxt    = kept_valid_r;
    fault_pending_nxt = fault_pending_r;
    word_valid_nxt    = 1'b0;
    word_nxt          = '0;
    verify_nxt        = 1'b0;
    respond_nxt       = 1'b0;
    cnt_nxt           = '0;
    take              = 1'b0;
    body_drop         = 1'b0;
    body_why          = DROP_NONE;
    asm_fault         = 1'b0;
    frag_good         = 1'b0;

    if (close_pre_r) begin
      // pending stream ends go first, the decoder waits
      word_valid_nxt = 1'b1;
      word_nxt.pre   = 1'b1;
      word_nxt.eop   = 1'b1;
      word_nxt.err   = close_pre_why_r;
      close_pre_nxt  = 1'b0;
      pre_open_nxt   = 1'b0;
    end else if (close_exp_r) begin
      word_valid_nxt = 1'b1;
      word_nxt.eop   = 1'b1;
      word_nxt.err   = close_exp_why_r;
      close_exp_nxt  = 1'b0;
      exp_open_nxt   = 1'b0;
    end else if (state_r == ST_END) begin
      // FRAME OR FRAGMENT END
      state_nxt = ST_IDLE;
      fault_pending_nxt = 1'b0;
      word_nxt.data = tail_r;
      word_nxt.last = 3'(tail_n_r - 4'd1);
      unique case (kind_r)
        K_EXP: begin
          word_valid_nxt = 1'b1;
          word_nxt.sop   = !exp_open_r;
          word_nxt.eop   = 1'b1;
          exp_open_nxt   = 1'b0;
          if (!fcs_cur_good) word_nxt.err = DROP_FCS;
          else if (exp_total < (LEN_W + 1)'(MIN_FRAME)) word_nxt.err = DROP_RUNT;
          cnt_nxt[0] = (word_nxt.err == DROP_NONE) ?
              event_of(CNT_RX_FRAME, DROP_NONE, with_fcs(exp_total[LEN_W-1:0])) :
              event_of(CNT_DROP, word_nxt.err, '0);
        end
        K_START, K_CONT: begin
          word_valid_nxt = 1'b1;
          word_nxt.pre = 1'b1;
          word_nxt.sop = !pre_open_r;
          pre_open_nxt = 1'b1;
          frag_good = (kind_r == K_CONT) && (fcs_pre_good || frag_end_good);
          if (tail_n_r == 4'd0) begin
            word_nxt.data = kept_r;
            word_nxt.last = 3'd7;
          end
          if (fcs_pre_good) begin
            // final fragment
            word_nxt.eop = 1'b1;
            pre_open_nxt = 1'b0;
            asm_busy_nxt = 1'b0;
            if (pre_total < (LEN_W + 1)'(MIN_FRAME)) word_nxt.err = DROP_RUNT;
            if (word_nxt.err == DROP_NONE) begin
              cnt_nxt[0] = event_of(CNT_RX_FRAME, DROP_NONE, with_fcs(pre_total[LEN_W-1:0]));
              if (asm_multi_r) cnt_nxt[1] = event_of(CNT_MM_ASSY_OK, DROP_NONE, '0);
            end else begin
              cnt_nxt[0] = event_of(CNT_DROP, word_nxt.err, '0);
            end
          end else if (frag_end_good) begin
            // The last word of a fragment is kept back until the next continuation brings
            // data. A final mPacket that holds only the FCS then still has a word for its eop.
            word_valid_nxt = 1'b0;
            pre_open_nxt   = pre_open_r;
            if (tail_n_r != 4'd0) begin
              kept_nxt = tail_r;
              kept_valid_nxt = 1'b1;
            end
            pre_len_nxt = pre_len_r + LEN_W'(tail_n_r);
            crc_pre_nxt = crc_pre_end;
            if (fault_pending_r) begin
              cnt_nxt[1]        = event_of(CNT_DROP, DROP_LINK_FAULT, '0);
              close_pre_nxt     = pre_open_r;
              close_pre_why_nxt = DROP_LINK_FAULT;
              asm_busy_nxt      = 1'b0;
            end
          end else begin
            // A start with neither trailer is a frame with a bad FCS. A fragment that does
            // not end on an 8-byte boundary cannot be reassembled.
            word_nxt.eop = 1'b1;
            pre_open_nxt = 1'b0;
            asm_busy_nxt = 1'b0;
            if (!mcrc_good) word_nxt.err = (kind_r == K_START) ? DROP_FCS : DROP_MCRC;
            else word_nxt.err = DROP_FRAG_CNT;
            cnt_nxt[0] = event_of(CNT_DROP, word_nxt.err, '0);
            if (word_nxt.err != DROP_FCS) cnt_nxt[1] = event_of(CNT_MM_ASSY_ERR, DROP_NONE, '0);
          end
        end
        default: begin
          // Verify or respond, 60 zero bytes and an mCRC. MM_RX_EN 0 silences only a good
          // verify, and a bad one is still counted.
          if (mcrc_good && exp_total == (LEN_W + 1)'(VERIFY_BYTES)) begin
            verify_nxt  = (kind_r == K_VERIFY) && i_cfg.mm_rx_enable;
            respond_nxt = (kind_r == K_RESPOND);
          end else begin
            cnt_nxt[0] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
          end
        end
      endcase
    end else if (!fifo_empty) begin
      take = 1'b1;
      if (state_r == ST_IDLE) begin
        // HEADER
        if (hdr_start) begin
          held_valid_nxt = 1'b0;
          len_nxt = '0;
          crc_cur_nxt = CRC_INIT;
          state_nxt = ST_BODY;
          // Bytes 1 to 7 are checked in wire order, and a control character goes ahead of
          // an SMD fault at its own byte.
          if (hdr_pre_fault) begin
            state_nxt  = ST_IDLE;
            cnt_nxt[0] = event_of(CNT_DROP, hdr_pre_why, '0);
            if (hdr_pre_why == DROP_SMD) cnt_nxt[1] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
          end else if (head.ctrl[6] || (hdr_b6 == XG_PREAMBLE && head.ctrl[7])) begin
            state_nxt  = ST_IDLE;
            cnt_nxt[0] = event_of(CNT_DROP, ctrl_fault(head.ctrl[6] ? hdr_b6 : hdr_b7), '0);
          end else if (hdr_b6 == XG_PREAMBLE && hdr_b7 == SMD_E) begin
            kind_nxt = K_EXP;
          end else if (hdr_b6 == XG_PREAMBLE && hdr_b7 == SMD_R) begin
            kind_nxt = K_RESPOND;
          end else if (hdr_b6 == XG_PREAMBLE && hdr_b7 == SMD_V) begin
            kind_nxt = K_VERIFY;
          end else if (!i_cfg.mm_rx_enable
                       && ((hdr_b6 == XG_PREAMBLE && hdr_is_s != '0) || hdr_is_c != '0)) begin
            state_nxt  = ST_IDLE;
            cnt_nxt[0] = event_of(CNT_DROP, DROP_SMD, '0);
            cnt_nxt[1] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
          end else if (hdr_b6 == XG_PREAMBLE && hdr_is_s != '0) begin
            kind_nxt = K_START;
            if (asm_busy_r) begin
              cnt_nxt[0] = event_of(CNT_DROP, DROP_NEW_START, '0);
              cnt_nxt[1] = event_of(CNT_MM_ASSY_ERR, DROP_NONE, '0);
              close_pre_nxt = pre_open_r;
              close_pre_why_nxt = DROP_NEW_START;
            end
            asm_busy_nxt = 1'b1;
            asm_fc_nxt = hdr_fc_s;
            asm_frag_nxt = 2'd0;
            asm_multi_nxt = 1'b0;
            pre_len_nxt = '0;
            crc_pre_nxt = CRC_INIT;
            kept_valid_nxt = 1'b0;
          end else if (hdr_is_c != '0) begin
            kind_nxt = K_CONT;
            if (!asm_busy_r) begin
              state_nxt  = ST_IDLE;
              cnt_nxt[0] = event_of(CNT_DROP, DROP_NO_START, '0);
              cnt_nxt[1] = event_of(CNT_MM_ASSY_ERR, DROP_NONE, '0);
            end else if (cont_why != DROP_NONE) begin
              state_nxt  = ST_IDLE;
              cnt_nxt[0] = event_of(CNT_DROP, cont_why, '0);
              if (cont_why == DROP_SMD) begin
                cnt_nxt[1] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
              end else if (cont_why == DROP_FRAG_CNT) begin
                cnt_nxt[1] = event_of(CNT_MM_ASSY_ERR, DROP_NONE, '0);
              end
              close_pre_nxt = pre_open_r;
              close_pre_why_nxt = cont_why;
              asm_busy_nxt = 1'b0;
            end else begin
              asm_frag_nxt  = asm_frag_r + 2'd1;
              asm_multi_nxt = 1'b1;
            end
          end else begin
            state_nxt  = ST_IDLE;
            cnt_nxt[0] = event_of(CNT_DROP, DROP_SMD, '0);
            cnt_nxt[1] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
          end
        end else if (head.seq != LINK_OK) begin
          asm_fault = 1'b1;
        end
      end else begin
        // BODY
        // A fault is taken at its byte: oversize at byte 1,529, a control character other
        // than /T/ (a fault ordered set included) where it stands.
        if (term_lane == 4'd8 && oversize_word || term_lane != 4'd8 && oversize_fault) begin
          body_drop = 1'b1;
          body_why  = DROP_OVERSIZE;
        end else if (term_lane == 4'd8) begin
          held_nxt = head.data;
          held_valid_nxt = 1'b1;
          if (held_valid_r) begin
            len_nxt = len_r + LEN_W'(WORD_BYTES);
            crc_cur_nxt = crc_word(crc_cur_r, held_r, WORD_BYTES);
            unique case (kind_r)
              K_EXP: begin
                word_valid_nxt = 1'b1;
                word_nxt.sop   = !exp_open_r;
                word_nxt.data  = held_r;
                exp_open_nxt   = 1'b1;
              end
              K_START, K_CONT: begin
                word_valid_nxt = 1'b1;
                word_nxt.pre = 1'b1;
                word_nxt.sop = !pre_open_r;
                word_nxt.data = held_r;
                pre_open_nxt = 1'b1;
                pre_len_nxt = pre_len_r + LEN_W'(WORD_BYTES);
                crc_pre_nxt = crc_word(crc_pre_r, held_r, WORD_BYTES);
              end
              default: ;
            endcase
          end
        end else if (!term_ok) begin
          body_drop = 1'b1;
          body_why  = DROP_XGMII_ERR;
        end else if (!held_valid_r && term_lane < 4'd4) begin
          // too short to hold its SMD and a CRC
          body_drop = 1'b1;
          body_why  = DROP_RUNT;
        end else begin
          // The FCS is the four bytes before /T/, and the CRC checks at the end go ahead of
          // the length. A first word with /T/ in lanes 4 to 7 holds 0 to 3 data bytes.
          state_nxt = ST_END;
          fault_pending_nxt = (head.seq != LINK_OK);
          fcs_nxt = pair[8*(4+term_lane)+:32];
          if (!held_valid_r) begin
            tail_nxt   = head.data;
            tail_n_nxt = term_lane - 4'd4;
          end else if (term_lane >= 4'd5) begin
            tail_nxt = head.data;
            tail_n_nxt = term_lane - 4'd4;
            len_nxt = len_r + LEN_W'(WORD_BYTES);
            crc_cur_nxt = crc_word(crc_cur_r, held_r, WORD_BYTES);
            unique case (kind_r)
              K_EXP: begin
                word_valid_nxt = 1'b1;
                word_nxt.sop   = !exp_open_r;
                word_nxt.data  = held_r;
                exp_open_nxt   = 1'b1;
              end
              K_START, K_CONT: begin
                word_valid_nxt = 1'b1;
                word_nxt.pre = 1'b1;
                word_nxt.sop = !pre_open_r;
                word_nxt.data = held_r;
                pre_open_nxt = 1'b1;
                pre_len_nxt = pre_len_r + LEN_W'(WORD_BYTES);
                crc_pre_nxt = crc_word(crc_pre_r, held_r, WORD_BYTES);
              end
              default: ;
            endcase
          end else begin
            tail_nxt   = held_r;
            tail_n_nxt = term_lane + 4'd4;
          end
        end
      end
    end

    // BODY DROP
    if (body_drop) begin
      state_nxt  = ST_IDLE;
      cnt_nxt[0] = event_of(CNT_DROP, body_why, '0);
      unique case (kind_r)
        K_EXP: begin
          close_exp_nxt     = exp_open_r;
          close_exp_why_nxt = body_why;
        end
        K_START, K_CONT: begin
          close_pre_nxt     = pre_open_r;
          close_pre_why_nxt = body_why;
          asm_busy_nxt      = 1'b0;
        end
        default: begin
          cnt_nxt[0] = event_of(CNT_MM_SMD_ERR, DROP_NONE, '0);
        end
      endcase
      asm_fault = (head.seq != LINK_OK);
    end

    // The frame in reassembly, when it is not the mPacket dropped here, on a fault
    if (asm_fault && asm_busy_nxt) begin
      cnt_nxt[1]        = event_of(CNT_DROP, DROP_LINK_FAULT, '0);
      close_pre_nxt     = pre_open_r;
      close_pre_why_nxt = DROP_LINK_FAULT;
      asm_busy_nxt      = 1'b0;
    end

    // KEPT WORD
    // A continuation with data of its own sends the kept word from its first body word,
    // which sends nothing else. One that holds only a CRC leaves it for the frame end.
    if (take && state_r == ST_BODY && kind_r == K_CONT && kept_valid_r && !held_valid_r
        && !body_drop && term_lane > 4'd4) begin
      word_valid_nxt = 1'b1;
      word_nxt.pre   = 1'b1;
      word_nxt.sop   = !pre_open_r;
      word_nxt.data  = kept_r;
      pre_open_nxt   = 1'b1;
      kept_valid_nxt = 1'b0;
    end
    if (!asm_busy_nxt) kept_valid_nxt = 1'b0;
  end

  assign fifo_pop = take;

  // FRAGMENT EVENTS
  always_comb begin
    cnt_out      = cnt_nxt;
    frag_due_nxt = frag_due_r + 2'(frag_good);
    if (frag_due_r != '0) begin
      if (!cnt_out[1].valid) begin
        cnt_out[1]   = event_of(CNT_MM_FRAG_RX, DROP_NONE, '0);
        frag_due_nxt = frag_due_nxt - 2'd1;
      end else if (!cnt_out[0].valid) begin
        cnt_out[0]   = event_of(CNT_MM_FRAG_RX, DROP_NONE, '0);
        frag_due_nxt = frag_due_nxt - 2'd1;
      end
    end
  end

  // LINK STATE
  // A fault lasts from the first fault ordered set to the first word without one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= LINK_OK;
    end else if (fifo_pop) begin
      link_r <= head.seq;
    end
  end


  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      kind_r          <= K_EXP;
      held_valid_r    <= 1'b0;
      tail_n_r        <= WORD_BYTES;
      len_r           <= '0;
      pre_len_r       <= '0;
      crc_cur_r       <= CRC_INIT;
      crc_pre_r       <= CRC_INIT;
      exp_open_r      <= 1'b0;
      pre_open_r      <= 1'b0;
      asm_busy_r      <= 1'b0;
      asm_fc_r        <= '0;
      asm_frag_r      <= '0;
      asm_multi_r     <= 1'b0;
      close_exp_r     <= 1'b0;
      close_exp_why_r <= DROP_NONE;
      close_pre_r     <= 1'b0;
      close_pre_why_r <= DROP_NONE;
      kept_valid_r    <= 1'b0;
      fault_pending_r <= 1'b0;
      frag_due_r      <= '0;
      word_valid_r    <= 1'b0;
      verify_r        <= 1'b0;
      respond_r       <= 1'b0;
      cnt_r           <= '0;
    end else begin
      state_r         <= state_nxt;
      kind_r          <= kind_nxt;
      held_valid_r    <= held_valid_nxt;
      tail_n_r        <= tail_n_nxt;
      len_r           <= len_nxt;
      pre_len_r       <= pre_len_nxt;
      crc_cur_r       <= crc_cur_nxt;
      crc_pre_r       <= crc_pre_nxt;
      exp_open_r      <= exp_open_nxt;
      pre_open_r      <= pre_open_nxt;
      asm_busy_r      <= asm_busy_nxt;
      asm_fc_r        <= asm_fc_nxt;
      asm_frag_r      <= asm_frag_nxt;
      asm_multi_r     <= asm_multi_nxt;
      close_exp_r     <= close_exp_nxt;
      close_exp_why_r <= close_exp_why_nxt;
      close_pre_r     <= close_pre_nxt;
      close_pre_why_r <= close_pre_why_nxt;
      kept_valid_r    <= kept_valid_nxt;
      fault_pending_r <= fault_pending_nxt;
      frag_due_r      <= frag_due_nxt;
      word_valid_r    <= word_valid_nxt;
      verify_r        <= verify_nxt;
      respond_r       <= respond_nxt;
      cnt_r           <= cnt_out;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= held_nxt;
    tail_r <= tail_nxt;
    fcs_r  <= fcs_nxt;
    kept_r <= kept_nxt;
    word_r <= word_nxt;
  end

  assign o_word_valid   = word_valid_r;
  assign o_word         = word_r;
  assign o_verify_rcvd  = verify_r;
  assign o_respond_rcvd = respond_r;
  assign o_link         = link_r;
  assign o_cnt          = cnt_r;

  // The port record is shared by every unit
  logic unused;
  assign unused = ^{i_cfg, fifo_count};

  // ASSERTIONS
`ifndef SYNTHESIS

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_valid |-> !fifo_full)
  else $error("receive queue overflow");

  a_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_exp_r && state_r == ST_END))
  else $error("stream close during a frame end");

  a_runt_after_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_END && cnt_nxt[0].valid && cnt_nxt[0].id == CNT_DROP
      && cnt_nxt[0].reason == DROP_RUNT
      |-> (is_pre ? fcs_pre_good : fcs_cur_good))
  else $error("runt counted at the end of an mPacket with a bad CRC");

  a_bad_verify_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_END && !close_pre_r && (kind_r == K_VERIFY || kind_r == K_RESPOND)
      |-> cnt_nxt[0].valid == !(mcrc_good && exp_total == (LEN_W + 1)'(VERIFY_BYTES)))
  else $error("verify or respond counted wrongly");

  a_kept_in_reassembly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_valid_r |-> asm_busy_r)
  else $error("kept word outside a reassembly");

  a_good_end_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid_nxt && word_nxt.eop && word_nxt.err == DROP_NONE && word_nxt.pre
      && tail_n_r == 4'd0 |-> kept_valid_r)
  else $error("good frame ends without a data word");
`endif

endmodule
