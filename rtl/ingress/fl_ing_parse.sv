// Header parser, lookup requester and word gatherer of one ingress port.
module fl_ing_parse
  import fl_pkg::*;
  import fl_ing_defs_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the parser reads the PCF and marker fields only
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // STAGED BEATS
    input  logic          i_beat_valid,
    input  fl_ing_beat_t  i_beat,
    input  fl_ing_stamp_t i_stamp,
    output logic          o_beat_pop,

    // LOOKUP
    output logic                       o_lkup_valid,
    input  logic                       i_lkup_ready,
    output logic         [VL_ID_W-1:0] o_lkup_vl_id,
    input  logic                       i_lkup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // valid, in_port and tag are checked by forwarding
    input  fl_lkup_rsp_t               i_lkup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_vl_valid,
    output fl_ing_vl_t                 o_vl,
    input  logic                       i_vl_pop,

    // WORDS
    output logic         o_word_push,
    output fl_ing_word_t o_word,
    input  logic         i_word_full,

    // FRAME SUMMARY
    output logic          o_frame_push,
    output fl_ing_frame_t o_frame,
    input  logic          i_frame_full
);

  localparam int BEAT_CNT_W = 8;  // saturates past the longest frame
  localparam int BEAT_BYTES_W = $clog2(KEEP_W + 1);
  localparam int VL_FIFO_DEPTH = 2;
  localparam int VL_CNT_W = $clog2(VL_FIFO_DEPTH + 1);
  localparam int LANE_W = $clog2(BEATS_PER_WORD);

  // Header beats
  localparam logic [BEAT_CNT_W-1:0] BEAT_ETYPE = 8'd1;
  localparam logic [BEAT_CNT_W-1:0] BEAT_MEMBERSHIP = 8'd2;
  localparam logic [BEAT_CNT_W-1:0] BEAT_TYPE = 8'd3;
  localparam logic [BEAT_CNT_W-1:0] BEAT_TC = 8'd4;
  localparam logic [BEAT_CNT_W-1:0] BEAT_CLUSTER_TIME = 8'd5;

  // Length limits as last-beat index and bytes in the last beat
  localparam logic [BEAT_CNT_W-1:0] RUNT_BEAT = BEAT_CNT_W'(MIN_FRAME / KEEP_W);
  localparam logic [BEAT_BYTES_W-1:0] RUNT_BYTES = BEAT_BYTES_W'(MIN_FRAME % KEEP_W);
  localparam logic [BEAT_CNT_W-1:0] OVER_BEAT = BEAT_CNT_W'(MAX_FRAME / KEEP_W);
  localparam logic [BEAT_BYTES_W-1:0] OVER_BYTES = BEAT_BYTES_W'(MAX_FRAME % KEEP_W);
  localparam logic [BEAT_CNT_W-1:0] STORE_BEATS = BEAT_CNT_W'(MAX_FRAME_WORDS * BEATS_PER_WORD);

  function automatic logic [63:0] swap_bytes(input logic [63:0] value);
    for (int j = 0; j < 8; j++) begin
      swap_bytes[8*j+:8] = value[8*(7-j)+:8];
    end
  endfunction

  // BEAT POSITION
  logic [  BEAT_CNT_W-1:0] beat_r;
  logic                    first_beat;
  logic [      LANE_W-1:0] lane;
  logic [BEAT_BYTES_W-1:0] beat_bytes;
  logic [      DATA_W-1:0] beat_masked;
  logic [      DATA_W-1:0] beat_swapped;  // bytes 0..7 of the beat as a big-endian value

  assign first_beat = (beat_r == '0);
  assign lane = beat_r[LANE_W-1:0];
  assign beat_swapped = swap_bytes(beat_masked);

  always_comb begin
    beat_bytes = '0;
    for (int j = 0; j < KEEP_W; j++) begin
      beat_bytes = beat_bytes + BEAT_BYTES_W'(i_beat.keep[j]);
      beat_masked[8*j+:8] = i_beat.keep[j] ? i_beat.data[8*j+:8] : 8'h00;
    end
  end

  // FLOW CONTROL
  // Every frame start waits for a free lookup channel and for room for its response.
  logic                lkup_valid_r;
  logic                lkup_out_r;
  logic [VL_CNT_W-1:0] vl_count;
  logic                lkup_free;
  logic                word_done;
  logic                word_push;
  logic                take;

  assign lkup_free = !lkup_valid_r && !lkup_out_r && (vl_count < VL_CNT_W'(VL_FIFO_DEPTH));
  assign word_done = (lane == LANE_W'(BEATS_PER_WORD - 1)) || i_beat.last;
  assign word_push = word_done && (i_beat.last || (beat_r < STORE_BEATS));
  assign take = i_beat_valid && (!first_beat || lkup_free) && (!word_push || !i_word_full) &&
      (!i_beat.last || !i_frame_full);
  assign o_beat_pop = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (take) begin
      if (i_beat.last) begin
        beat_r <= '0;
      end else if (beat_r != '1) begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // LOOKUP
  logic               lkup_start;
  logic [VL_ID_W-1:0] vl_id_in;
  logic [VL_ID_W-1:0] lkup_vl_id_r;

  assign vl_id_in   = beat_swapped[31:16];
  assign lkup_start = take && first_beat && !i_beat.last && (beat_swapped[63:32] == i_cfg.marker);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkup_valid_r <= 1'b0;
      lkup_out_r   <= 1'b0;
    end else begin
      if (lkup_start) begin
        lkup_valid_r <= 1'b1;
      end else if (i_lkup_ready) begin
        lkup_valid_r <= 1'b0;
      end
      lkup_out_r <= (lkup_out_r || (lkup_valid_r && i_lkup_ready)) && !i_lkup_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lkup_start) begin
      lkup_vl_id_r <= vl_id_in;
    end
  end

  assign o_lkup_valid = lkup_valid_r;
  assign o_lkup_vl_id = lkup_vl_id_r;

  // Results, class 3 folded into a miss
  fl_ing_vl_t                          vl_in;
  logic       [$bits(fl_ing_vl_t)-1:0] vl_fifo_q;
  logic                                vl_full;
  logic                                vl_empty;

  always_comb begin
    vl_in.hit = i_lkup_rsp.hit && (i_lkup_rsp.entry.cls != 2'd3);
    vl_in.reason     = (!i_lkup_rsp.hit && (i_lkup_rsp.reason == DROP_WRONG_PORT)) ?
        DROP_WRONG_PORT : DROP_UNKNOWN_VL;
    vl_in.cls = i_lkup_rsp.entry.cls;
    vl_in.pcf_kind = i_lkup_rsp.entry.pcf_kind;
    vl_in.sm_bit = i_lkup_rsp.entry.sm_bit;
    vl_in.prio = i_lkup_rsp.entry.prio;
    vl_in.dest_mask = i_lkup_rsp.entry.dest_mask;
    vl_in.slot = i_lkup_rsp.entry.slot;
    vl_in.policer = i_lkup_rsp.entry.policer;
    vl_in.cell_quota = i_lkup_rsp.entry.cell_quota;
  end

  fl_fifo #(
      .DEPTH(VL_FIFO_DEPTH),
      .WIDTH($bits(fl_ing_vl_t))
  ) u_vl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_lkup_rsp_valid),
      .i_data (vl_in),
      .i_pop  (i_vl_pop),
      .o_data (vl_fifo_q),
      .o_full (vl_full),
      .o_empty(vl_empty),
      .o_count(vl_count)
  );

  assign o_vl_valid = !vl_empty;
  assign o_vl = vl_fifo_q;

  // FRAME START
  fl_ing_stamp_t               stamp_r;
  logic          [VL_ID_W-1:0] vl_id_r;
  logic                        lookup_r;

  always_ff @(posedge i_clk) begin
    if (take && first_beat) begin
      stamp_r <= i_stamp;
      vl_id_r <= vl_id_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= 1'b0;
    end else if (take && first_beat) begin
      lookup_r <= lkup_start;
    end
  end

  // PCF FIELDS
  // Checks are made on every frame, since the VL kind is not known yet.
  logic [       15:0] cycle_high_r;
  logic [CYCLE_W-1:0] cycle_r;
  logic [       31:0] membership_r;
  logic [        3:0] pcf_type_r;
  logic [       63:0] cluster_time_r;
  logic [       63:0] tc_r;
  logic               etype_ok_r;
  logic               body_ok_r;
  logic               one_member_r;
  logic               outside_mask_r;
  logic               type_ok_r;
  logic               is_cs_r;

  logic [       15:0] cycle_low;
  logic [       31:0] membership_in;
  logic               cycle_ok;
  logic [        7:0] type_in;

  assign cycle_low = beat_swapped[63:48];
  assign membership_in = beat_swapped[47:16];
  assign cycle_ok = (cycle_high_r == '0) && (cycle_low[15:CLUSTER_LEN_W] == '0) &&
      (cycle_low[CLUSTER_LEN_W-1:0] < i_cfg.cluster_len);
  assign type_in = beat_swapped[63:56];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      etype_ok_r     <= 1'b0;
      body_ok_r      <= 1'b0;
      one_member_r   <= 1'b0;
      outside_mask_r <= 1'b0;
      type_ok_r      <= 1'b0;
      is_cs_r        <= 1'b0;
    end else if (take) begin
      if (beat_r == BEAT_ETYPE) begin
        etype_ok_r <= (beat_swapped[31:16] == i_cfg.pcf_ethertype);
      end
      if (beat_r == BEAT_MEMBERSHIP) begin
        body_ok_r <= cycle_ok && (membership_in != '0) &&
            (beat_swapped[15:8] == i_cfg.sync_priority) && (beat_swapped[7:0] == i_cfg.domain);
        one_member_r <= ((membership_in & (membership_in - 1'b1)) == '0);
        outside_mask_r <= ((membership_in & ~i_cfg.master_mask) != '0);
      end
      if (beat_r == BEAT_TYPE) begin
        type_ok_r <= (type_in == {PCF_TYPE_IN, 4'h0}) || (type_in == {PCF_TYPE_CS, 4'h0}) ||
            (type_in == {PCF_TYPE_CA, 4'h0});
        is_cs_r <= (type_in == {PCF_TYPE_CS, 4'h0});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      if (beat_r == BEAT_ETYPE) begin
        cycle_high_r <= beat_swapped[15:0];
      end
      if (beat_r == BEAT_MEMBERSHIP) begin
        cycle_r      <= cycle_low[CYCLE_W-1:0];
        membership_r <= membership_in;
      end
      if (beat_r == BEAT_TYPE) begin
        pcf_type_r <= type_in[7:4];
      end
      if (beat_r == BEAT_TC) begin
        tc_r <= beat_swapped;
      end
      if (beat_r == BEAT_CLUSTER_TIME) begin
        cluster_time_r <= beat_swapped;
      end
    end
  end

  // TRANSPARENT CLOCK
  // TC - tr is split into two 32-bit halves one cycle apart. Both halves and the limit flags
  // are recomputed every cycle from the captured TC and stamp. With beat 4 in cycle c the
  // result is ready in cycle c + 3, which is the earliest that word 1 can be pushed.
  logic [31:0] tc_low_r;
  logic        tc_borrow_r;
  logic [31:0] tc_high_r;
  logic        tc_over_r;
  logic        tc_over_double_r;

  always_ff @(posedge i_clk) begin
    {tc_borrow_r, tc_low_r} <= {1'b0, tc_r[31:0]} - {1'b0, stamp_r.free[31:0]};
    tc_high_r <= tc_r[63:32] - stamp_r.free[63:32] - 32'(tc_borrow_r);
    tc_over_r <= (tc_r[63:48] != '0) || (tc_r[47:16] > i_cfg.dmax) ||
        ((tc_r[47:16] == i_cfg.dmax) && (tc_r[15:0] != '0));
    tc_over_double_r <= (tc_r[63:49] != '0) || (tc_r[48:17] > i_cfg.dmax) ||
        ((tc_r[48:17] == i_cfg.dmax) && (tc_r[16:0] != '0));
  end

  // WORD GATHERING
  logic [BEATS_PER_WORD-2:0][DATA_W-1:0] gather_r;
  logic [        WORD_W-1:0]             word_data;

  always_comb begin
    for (int l = 0; l < BEATS_PER_WORD; l++) begin
      if (LANE_W'(l) == lane) begin
        word_data[DATA_W*l+:DATA_W] = beat_masked;
      end else if (LANE_W'(l) < lane) begin
        word_data[DATA_W*l+:DATA_W] = gather_r[l];
      end else begin
        word_data[DATA_W*l+:DATA_W] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !word_done) begin
      gather_r[lane] <= beat_masked;
    end
  end

  assign o_word_push = take && word_push;
  assign o_word.data = word_data;
  assign o_word.tc_lane = swap_bytes({tc_high_r, tc_low_r});
  assign o_word.first = (beat_r < BEAT_CNT_W'(BEATS_PER_WORD));
  assign o_word.last = i_beat.last;
  assign o_word.has_data = (beat_r < STORE_BEATS);
  assign o_word.lookup = !first_beat && lookup_r;

  // FRAME SUMMARY
  // Wraps only for oversize frames, whose length is not used
  logic [LEN_W-1:0] length;

  assign length = LEN_W'({beat_r, 3'b000}) + LEN_W'(beat_bytes);

  assign o_frame_push = take && i_beat.last;

  always_comb begin
    o_frame.stamp = first_beat ? i_stamp : stamp_r;
    o_frame.vl_id = first_beat ? vl_id_in : vl_id_r;
    o_frame.lookup = !first_beat && lookup_r;
    o_frame.bank = i_beat.bank;
    o_frame.synced = i_beat.synced;
    o_frame.mac_error = i_beat.user;
    o_frame.runt = (beat_r < RUNT_BEAT) || ((beat_r == RUNT_BEAT) && (beat_bytes < RUNT_BYTES));
    o_frame.oversize = (beat_r > OVER_BEAT) || ((beat_r == OVER_BEAT) && (beat_bytes > OVER_BYTES));
    o_frame.length = length;
    o_frame.fields_ok = etype_ok_r && body_ok_r && type_ok_r && (!is_cs_r || one_member_r);
    o_frame.outside_mask = outside_mask_r;
    o_frame.tc_over = tc_over_r;
    o_frame.tc_over_double = tc_over_double_r;
    o_frame.is_cs = is_cs_r;
    o_frame.pcf_type = pcf_type_r;
    o_frame.cycle = cycle_r;
    o_frame.membership = membership_r;
    o_frame.cluster_time = cluster_time_r;
    o_frame.tc = tc_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The stall check compares with a copy taken when the stall began, so that every check
  // fits one single-cycle assertion.
  logic               lkup_stall_r;
  logic [VL_ID_W-1:0] lkup_held_r;

  always_ff @(posedge i_clk) begin
    lkup_stall_r <= i_rst_n && o_lkup_valid && !i_lkup_ready;
    if (o_lkup_valid && !i_lkup_ready) begin
      lkup_held_r <= o_lkup_vl_id;
    end
  end

  logic lookup_twice;
  logic lookup_moved;
  logic lookup_unasked;
  logic vl_over;
  logic word_over;
  logic frame_over;

  assign lookup_twice = lkup_valid_r && lkup_out_r;
  assign lookup_moved = lkup_stall_r && (!o_lkup_valid || (o_lkup_vl_id != lkup_held_r));
  assign lookup_unasked = i_lkup_rsp_valid && !(lkup_out_r || (lkup_valid_r && i_lkup_ready));
  assign vl_over = i_lkup_rsp_valid && vl_full;
  assign word_over = o_word_push && i_word_full;
  assign frame_over = o_frame_push && i_frame_full;

  a_parse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lookup_twice || lookup_moved || lookup_unasked || vl_over || word_over || frame_over))
  else begin
    if ($sampled(lookup_twice)) $error("fl_ing_parse: more than one lookup outstanding");
    if ($sampled(lookup_moved)) $error("fl_ing_parse: lookup request changed while stalled");
    if ($sampled(lookup_unasked)) $error("fl_ing_parse: lookup response without a request");
    if ($sampled(vl_over)) $error("fl_ing_parse: lookup result FIFO overflow");
    if ($sampled(word_over)) $error("fl_ing_parse: word FIFO overflow");
    if ($sampled(frame_over)) $error("fl_ing_parse: frame FIFO overflow");
  end
`endif

endmodule
