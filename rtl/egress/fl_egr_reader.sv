// Frame reader and AXI4-Stream master of one egress port, with the transparent-clock patch.
module fl_egr_reader
  import fl_pkg::*;
#(
    parameter int PACE_W = 36
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic     [      31:0] i_static_delay,
    input logic     [      31:0] i_byte_time,
    input logic     [      20:0] i_pace_window,
    input logic     [PACE_W-1:0] i_pace_ahead,
    // Stamps are taken mod 2^64 in 48.16 ns.
    /* verilator lint_off UNUSEDSIGNAL */
    input fl_time_t              i_free_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // TT PREFETCH STAGE
    input  logic     i_tt_load,
    input  fl_cell_t i_tt_cell,
    input  logic     i_tt_clear,
    output logic     o_tt_ready,

    // PCF, RC AND BE PREFETCH STAGE
    input  logic                  i_queue_load,
    input  fl_cell_t              i_queue_cell,
    input  logic                  i_queue_build,
    input  logic     [WORD_W-1:0] i_queue_word0,
    input  logic     [WORD_W-1:0] i_queue_word1,
    input  logic                  i_queue_clear,
    output logic                  o_queue_ready,

    // START
    input  logic             i_start,
    input  logic             i_start_tt,
    input  logic [LEN_W-1:0] i_start_len,
    input  logic             i_start_pcf,
    input  logic             i_start_cells,
    output logic             o_idle,
    output logic             o_pace_ok,

    // RELEASE
    output logic     o_rel_valid,
    output fl_cell_t o_rel_cell,
    input  logic     i_rel_ack,

    // BUFFER READS
    output logic       o_rd_valid,
    input  logic       i_rd_ready,
    output fl_rd_req_t o_rd,
    input  logic       i_rd_rsp_valid,
    input  fl_rd_rsp_t i_rd_rsp,

    // EGRESS STREAM
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic              o_tx_tlast
);

  localparam int NUM_STAGES = 2;
  localparam int STAGE_TT = 0;
  localparam int STAGE_QUEUE = 1;
  localparam int GEN_W = 3;
  // Three words cover the first twelve beats, which a MAC with an empty FIFO may take back to back.
  localparam int PREFETCH = 3;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_AW = 2;
  localparam int FIFO_COUNT_W = 3;
  localparam int WORDS_W = LEN_W - 4;
  localparam int BEATS_W = LEN_W - 2;
  localparam int LANE_W = 2;
  localparam int TC_BEAT = 4;  // bytes 32..39
  localparam int DEST_ACT = 0;
  localparam int DEST_TT = 1;
  localparam int DEST_QUEUE = 2;

  typedef enum logic [1:0] {
    STG_EMPTY,
    STG_FETCH,
    STG_READY
  } stage_e;

  typedef struct packed {
    logic             live;
    logic [1:0]       dest;
    logic [1:0]       word;
    logic [GEN_W-1:0] gen;
    logic             link;
  } tag_t;

  function automatic logic [63:0] swap_bytes(input logic [63:0] value);
    for (int i = 0; i < 8; i++) begin
      swap_bytes[8*i+:8] = value[56-8*i+:8];
    end
  endfunction

  // PREFETCH STAGES
  stage_e   [NUM_STAGES-1:0]                           stage_state_r;
  logic     [NUM_STAGES-1:0][   GEN_W-1:0]             stage_gen_r;
  fl_cell_t [NUM_STAGES-1:0]                           stage_cell_r;
  logic     [NUM_STAGES-1:0][         1:0]             stage_issued_r;
  logic     [NUM_STAGES-1:0][PREFETCH-1:0]             stage_got_r;
  logic     [NUM_STAGES-1:0][PREFETCH-1:0][WORD_W-1:0] stage_word_r;
  fl_cell_t [NUM_STAGES-1:0]                           stage_next_r;
  logic     [NUM_STAGES-1:0]                           stage_load;
  logic     [NUM_STAGES-1:0]                           stage_clear;
  fl_cell_t [NUM_STAGES-1:0]                           stage_load_cell;
  logic     [NUM_STAGES-1:0]                           stage_want;
  logic     [NUM_STAGES-1:0]                           stage_issue;
  logic     [NUM_STAGES-1:0]                           stage_take;

  assign stage_load[STAGE_TT] = i_tt_load;
  assign stage_load[STAGE_QUEUE] = i_queue_load;
  assign stage_clear[STAGE_TT] = i_tt_clear;
  assign stage_clear[STAGE_QUEUE] = i_queue_clear || i_queue_build;
  assign stage_load_cell[STAGE_TT] = i_tt_cell;
  assign stage_load_cell[STAGE_QUEUE] = i_queue_cell;
  assign o_tt_ready = (stage_state_r[STAGE_TT] == STG_READY);
  assign o_queue_ready = (stage_state_r[STAGE_QUEUE] == STG_READY);

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      stage_want[s] = (stage_state_r[s] == STG_FETCH) && (stage_issued_r[s] != 2'(PREFETCH));
      stage_take[s] = i_start && (i_start_tt == (s == STAGE_TT));
    end
  end

  // ACTIVE FRAME
  logic                        active_issue;
  logic                        active_want;
  logic     [     WORDS_W-1:0] active_left_r;
  fl_cell_t                    active_cell_r;
  logic                        active_cell_valid_r;
  logic     [             2:0] active_word_r;
  fl_cell_t                    active_next_r;
  logic                        active_next_known_r;
  logic     [FIFO_COUNT_W-1:0] active_out_r;
  logic     [FIFO_COUNT_W-1:0] active_credit_r;
  logic                        active_rel_need_r;
  fl_cell_t                    active_head_r;
  logic                        rel_pend_r;
  fl_cell_t                    rel_cell_r;

  assign active_want = (active_left_r != '0) && (active_credit_r != '0) && active_cell_valid_r;

  // READ REQUEST
  logic                        rd_valid_r;
  fl_rd_req_t                  rd_req_r;
  tag_t                        rd_tag_r;
  logic                        rd_load;
  logic                        rd_handshake;
  tag_t       [BUF_RD_LAT-1:0] tag_pipe_r;
  logic       [BUF_RD_LAT-1:0] pipe_valid_r;
  tag_t                        rsp_tag;

  assign rd_load = !rd_valid_r || i_rd_ready;
  assign rd_handshake = rd_valid_r && i_rd_ready;
  assign active_issue = rd_load && active_want;
  assign stage_issue[STAGE_TT] = rd_load && !active_want && stage_want[STAGE_TT];
  assign stage_issue[STAGE_QUEUE] = rd_load && !active_want && !stage_want[STAGE_TT] && stage_want[STAGE_QUEUE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r   <= 1'b0;
      rd_tag_r     <= '0;
      tag_pipe_r   <= '0;
      pipe_valid_r <= '0;
    end else begin
      if (rd_load) begin
        rd_valid_r <= active_want || stage_want[STAGE_TT] || stage_want[STAGE_QUEUE];
        if (active_issue) begin
          rd_tag_r <= '{
              live: 1'b1,
              dest: 2'(DEST_ACT),
              word: 2'd0,
              gen: '0,
              link: (active_word_r == '0)
          };
        end else if (stage_issue[STAGE_TT]) begin
          rd_tag_r <= '{
              live: 1'b1,
              dest: 2'(DEST_TT),
              word: stage_issued_r[STAGE_TT],
              gen: stage_gen_r[STAGE_TT],
              link: (stage_issued_r[STAGE_TT] == '0)
          };
        end else begin
          rd_tag_r <= '{
              live: 1'b1,
              dest: 2'(DEST_QUEUE),
              word: stage_issued_r[STAGE_QUEUE],
              gen: stage_gen_r[STAGE_QUEUE],
              link: (stage_issued_r[STAGE_QUEUE] == '0)
          };
        end
      end else if (((rd_tag_r.dest == 2'(DEST_TT)) && (stage_load[STAGE_TT] || stage_clear[STAGE_TT]))
                   || ((rd_tag_r.dest == 2'(DEST_QUEUE)) && (stage_load[STAGE_QUEUE] || stage_clear[STAGE_QUEUE]))) begin
        // A waiting prefetch read whose stage was retargeted still goes out, but its data is dropped.
        rd_tag_r.live <= 1'b0;
      end
      tag_pipe_r[0]   <= rd_handshake ? rd_tag_r : '0;
      pipe_valid_r[0] <= rd_handshake;
      for (int i = 1; i < BUF_RD_LAT; i++) begin
        tag_pipe_r[i]   <= tag_pipe_r[i-1];
        pipe_valid_r[i] <= pipe_valid_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_issue) begin
      rd_req_r <= '{cell_idx: active_cell_r, word: active_word_r, tt: 1'b0};
    end else if (stage_issue[STAGE_TT]) begin
      rd_req_r <= '{
          cell_idx: stage_cell_r[STAGE_TT],
          word: WORD_IDX_W'(stage_issued_r[STAGE_TT]),
          tt: 1'b1
      };
    end else if (stage_issue[STAGE_QUEUE]) begin
      rd_req_r <= '{
          cell_idx: stage_cell_r[STAGE_QUEUE],
          word: WORD_IDX_W'(stage_issued_r[STAGE_QUEUE]),
          tt: 1'b0
      };
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_req_r;
  assign rsp_tag = tag_pipe_r[BUF_RD_LAT-1];

  // STAGE UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        stage_state_r[s]  <= STG_EMPTY;
        stage_gen_r[s]    <= '0;
        stage_issued_r[s] <= '0;
        stage_got_r[s]    <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        if (stage_issue[s]) begin
          stage_issued_r[s] <= stage_issued_r[s] + 1'b1;
        end
        if (rsp_tag.live && (rsp_tag.dest == 2'(s + 1)) && (rsp_tag.gen == stage_gen_r[s])
            && (stage_state_r[s] == STG_FETCH)) begin
          stage_got_r[s][rsp_tag.word] <= 1'b1;
          if ((stage_got_r[s] | (PREFETCH'(1) << rsp_tag.word)) == '1) begin
            stage_state_r[s] <= STG_READY;
          end
        end
        if (stage_take[s]) begin
          stage_state_r[s] <= STG_EMPTY;
        end
        if (stage_clear[s] || stage_load[s]) begin
          stage_gen_r[s]    <= stage_gen_r[s] + 1'b1;
          stage_issued_r[s] <= '0;
          stage_got_r[s]    <= '0;
          stage_state_r[s]  <= stage_load[s] ? STG_FETCH : STG_EMPTY;
        end
      end
      if (i_queue_build) begin
        stage_state_r[STAGE_QUEUE] <= STG_READY;
        stage_got_r[STAGE_QUEUE]   <= '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage_load[s]) begin
        stage_cell_r[s] <= stage_load_cell[s];
      end
      if (rsp_tag.live && (rsp_tag.dest == 2'(s + 1)) && (rsp_tag.gen == stage_gen_r[s])) begin
        stage_word_r[s][rsp_tag.word] <= i_rd_rsp.data;
        if (rsp_tag.link) begin
          stage_next_r[s] <= i_rd_rsp.next;
        end
      end
    end
    if (i_queue_build) begin
      stage_word_r[STAGE_QUEUE][0] <= i_queue_word0;
      stage_word_r[STAGE_QUEUE][1] <= i_queue_word1;
      stage_word_r[STAGE_QUEUE][2] <= '0;
    end
  end

  // START
  logic     [            63:0] start_stored;
  fl_cell_t                    start_next;
  fl_cell_t                    start_cell;
  logic     [     WORDS_W-1:0] start_words;
  logic     [     BEATS_W-1:0] start_beats;
  logic     [             2:0] start_rem;
  logic     [FIFO_COUNT_W-1:0] start_held;

  // The prefetched words are selected inside the start branches below, so that an idle port does
  // not copy three 256-bit words every cycle in simulation.
  assign start_stored = i_start_tt ? stage_word_r[STAGE_TT][1][63:0]
                                   : stage_word_r[STAGE_QUEUE][1][63:0];
  assign start_next = i_start_tt ? stage_next_r[STAGE_TT] : stage_next_r[STAGE_QUEUE];
  assign start_cell = i_start_tt ? stage_cell_r[STAGE_TT] : stage_cell_r[STAGE_QUEUE];
  assign start_words = WORDS_W'((LEN_W + 1)'(i_start_len) + (LEN_W + 1)'(31) >> 5);
  assign start_beats = BEATS_W'((LEN_W + 1)'(i_start_len) + (LEN_W + 1)'(7) >> 3);
  assign start_rem = i_start_len[2:0];
  assign start_held = (start_words < WORDS_W'(PREFETCH)) ? FIFO_COUNT_W'(start_words)
                                                         : FIFO_COUNT_W'(PREFETCH);

  // WORD FIFO
  logic [      WORD_W-1:0] fifo_r       [FIFO_DEPTH];
  logic [     FIFO_AW-1:0] fifo_wr_r;
  logic [     FIFO_AW-1:0] fifo_rd_r;
  logic [FIFO_COUNT_W-1:0] fifo_count_r;
  logic                    fifo_push;
  logic                    fifo_pop;

  assign fifo_push = rsp_tag.live && (rsp_tag.dest == 2'(DEST_ACT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else if (i_start) begin
      fifo_wr_r <= FIFO_AW'(start_held);
      fifo_rd_r <= '0;
      fifo_count_r <= start_held;
    end else begin
      if (fifo_push) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_r <= fifo_rd_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int k = 0; k < PREFETCH; k++) begin
        fifo_r[k] <= i_start_tt ? stage_word_r[STAGE_TT][k] : stage_word_r[STAGE_QUEUE][k];
      end
    end else if (fifo_push) begin
      fifo_r[fifo_wr_r] <= i_rd_rsp.data;
    end
  end

  // CHAIN WALK
  // The link of a cell comes with the read of its word 0, and a move to the next cell waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_left_r       <= '0;
      active_cell_valid_r <= 1'b0;
      active_word_r       <= '0;
      active_next_known_r <= 1'b0;
      active_out_r        <= '0;
      active_credit_r     <= '0;
      active_rel_need_r   <= 1'b0;
      rel_pend_r          <= 1'b0;
    end else if (i_start) begin
      active_left_r <= (start_words > WORDS_W'(PREFETCH)) ? start_words - WORDS_W'(PREFETCH) : '0;
      active_cell_valid_r <= 1'b1;
      active_word_r <= 3'(PREFETCH);
      active_next_known_r <= 1'b1;
      active_out_r <= '0;
      active_credit_r <= FIFO_COUNT_W'(FIFO_DEPTH) - start_held;
      active_rel_need_r <= i_start_cells && (start_words > WORDS_W'(PREFETCH));
      rel_pend_r <= i_start_cells && (start_words <= WORDS_W'(PREFETCH));
    end else begin
      active_out_r    <= active_out_r + FIFO_COUNT_W'(active_issue) - FIFO_COUNT_W'(fifo_push);
      active_credit_r <= active_credit_r - FIFO_COUNT_W'(active_issue) + FIFO_COUNT_W'(fifo_pop);
      if (active_issue) begin
        active_left_r <= active_left_r - 1'b1;
        active_word_r <= active_word_r + 1'b1;
        if (active_word_r == 3'd7) begin
          active_cell_valid_r <= active_next_known_r;
          active_next_known_r <= 1'b0;
        end
      end
      if (fifo_push && rsp_tag.link) begin
        if (!active_cell_valid_r) begin
          active_cell_valid_r <= 1'b1;
        end else begin
          active_next_known_r <= 1'b1;
        end
      end
      if (active_rel_need_r && (active_left_r == '0) && (active_out_r == '0)) begin
        active_rel_need_r <= 1'b0;
        rel_pend_r        <= 1'b1;
      end else if (i_rel_ack) begin
        rel_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      active_cell_r <= start_cell;
      active_next_r <= start_next;
      active_head_r <= start_cell;
      rel_cell_r <= start_cell;
    end else begin
      if (active_issue && (active_word_r == 3'd7)) begin
        active_cell_r <= active_next_r;
      end
      if (fifo_push && rsp_tag.link) begin
        if (!active_cell_valid_r) begin
          active_cell_r <= i_rd_rsp.next;
        end else begin
          active_next_r <= i_rd_rsp.next;
        end
      end
      if (active_rel_need_r && (active_left_r == '0) && (active_out_r == '0)) begin
        rel_cell_r <= active_head_r;
      end
    end
  end

  assign o_rel_valid = rel_pend_r;
  assign o_rel_cell  = rel_cell_r;

  // BEAT EMITTER
  logic               tx_on_r;
  logic [BEATS_W-1:0] beat_r;
  logic [BEATS_W-1:0] nbeats_r;
  logic [ KEEP_W-1:0] last_keep_r;
  logic               patch_r;
  logic               first_pend_r;
  logic               out_valid_r;
  logic [ DATA_W-1:0] out_data_r;
  logic [ KEEP_W-1:0] out_keep_r;
  logic               out_last_r;
  logic               tx_handshake;
  logic               beat_load;
  logic               beat_is_last;
  logic               tc_ready_r;
  logic [       63:0] tc_value;

  assign tx_handshake = out_valid_r && i_tx_tready;
  assign beat_is_last = (beat_r == nbeats_r - 1'b1);
  assign beat_load = tx_on_r && (beat_r < nbeats_r) && (!out_valid_r || i_tx_tready)
                     && (fifo_count_r != '0)
                     && (!patch_r || (beat_r != BEATS_W'(TC_BEAT)) || tc_ready_r);
  assign fifo_pop = beat_load && ((beat_r[LANE_W-1:0] == '1) || beat_is_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_on_r      <= 1'b0;
      out_valid_r  <= 1'b0;
      first_pend_r <= 1'b0;
      beat_r       <= '0;
      nbeats_r     <= '0;
      patch_r      <= 1'b0;
    end else if (i_start) begin
      tx_on_r      <= 1'b1;
      out_valid_r  <= 1'b1;
      first_pend_r <= 1'b1;
      beat_r       <= BEATS_W'(1);
      nbeats_r     <= start_beats;
      patch_r      <= i_start_pcf;
    end else begin
      if (tx_handshake) begin
        first_pend_r <= 1'b0;
      end
      if (tx_handshake && out_last_r) begin
        tx_on_r <= 1'b0;
      end
      if (beat_load) begin
        out_valid_r <= 1'b1;
        beat_r      <= beat_r + 1'b1;
      end else if (tx_handshake) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      out_data_r  <= i_start_tt ? stage_word_r[STAGE_TT][0][DATA_W-1:0]
                                : stage_word_r[STAGE_QUEUE][0][DATA_W-1:0];
      out_keep_r <= '1;
      out_last_r <= 1'b0;
      last_keep_r <= (start_rem == '0) ? '1 : ~(KEEP_W'('1) << start_rem);
    end else if (beat_load) begin
      out_data_r <= (patch_r && (beat_r == BEATS_W'(TC_BEAT))) ? swap_bytes(
          tc_value
      ) : fifo_r[fifo_rd_r][DATA_W*beat_r[LANE_W-1:0]+:DATA_W];
      out_keep_r <= beat_is_last ? last_keep_r : '1;
      out_last_r <= beat_is_last;
    end
  end

  assign o_tx_tvalid = out_valid_r;
  assign o_tx_tdata = out_data_r;
  assign o_tx_tkeep = out_keep_r;
  assign o_tx_tlast = out_last_r;
  assign o_idle = !tx_on_r && !rel_pend_r && !active_rel_need_r && (active_out_r == '0);

  // TRANSPARENT CLOCK
  // Sent TC = stored + first-beat stamp + static delay x 2^16, added in 32-bit halves: the stored
  // and delay terms at the start, the stamp at the first-beat handshake.
  logic [63:0] tc_stored;
  logic [31:0] base_low_r;
  logic        base_carry_r;
  logic [31:0] stored_high_r;
  logic [15:0] delay_high_r;
  logic [31:0] base_high_r;
  logic        base_step_r;
  logic [32:0] sum_low;
  logic [31:0] tc_low_r;
  logic        tc_carry_r;
  logic [31:0] stamp_high_r;
  logic [31:0] tc_high_r;
  logic        tc_step_r;

  assign tc_stored = swap_bytes(start_stored);
  assign sum_low   = {1'b0, base_low_r} + {1'b0, i_free_time[31:0]};
  assign tc_value  = {tc_high_r, tc_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_step_r <= 1'b0;
      tc_step_r   <= 1'b0;
      tc_ready_r  <= 1'b0;
    end else begin
      base_step_r <= i_start;
      tc_step_r   <= tx_handshake && first_pend_r;
      if (i_start) begin
        tc_ready_r <= 1'b0;
      end else if (tc_step_r) begin
        tc_ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      {base_carry_r, base_low_r} <= {1'b0, tc_stored[31:0]} + {1'b0, i_static_delay[15:0], 16'h0};
      stored_high_r <= tc_stored[63:32];
      delay_high_r <= i_static_delay[31:16];
    end
    if (base_step_r) begin
      base_high_r <= stored_high_r + 32'(delay_high_r) + 32'(base_carry_r);
    end
    if (tx_handshake && first_pend_r) begin
      tc_low_r     <= sum_low[31:0];
      tc_carry_r   <= sum_low[32];
      stamp_high_r <= i_free_time[63:32];
    end
    if (tc_step_r) begin
      tc_high_r <= base_high_r + stamp_high_r + 32'(tc_carry_r);
    end
  end

  // PACING
  // The pacing point moves on by the wire time of each frame from the later of its own value and
  // one cycle before the start. Its update ends four cycles after the first-beat handshake, and
  // starts wait until the compare below has seen it.
  localparam int SPAN_W = PACE_W - 2;
  localparam int STALE_LSB = 22;  // 64 ns, more than three cycles at any period

  logic              span_valid;
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] span_r;
  logic [PACE_W-1:0] now_pace;
  logic [       3:0] pace_step_r;
  logic              pace_pend_r;
  logic              pace_have_r;
  logic [PACE_W-1:0] pace_start_r;
  logic [PACE_W-1:0] pace_late_r;
  logic [PACE_W-1:0] pace_base_r;
  logic [PACE_W-1:0] pace_point_r;
  logic [PACE_W-1:0] pace_gap;
  logic [PACE_W-1:0] pace_lead;
  logic              pace_open_r;
  logic              pace_stale_r;

  // The step is 3 bytes short of the wire's average, the most the deficit idle count can shorten a
  // gap, so a busy port is never behind its MAC.
  fl_egr_wire #(
      .WT_W     (SPAN_W),
      .TAG_W    (1),
      .OVERHEAD (21),
      .DROP_BITS(0)
  ) u_span (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_start),
      .i_len      (i_start_len),
      .i_tag      (1'b0),
      .i_byte_time(i_byte_time),
      .o_valid    (span_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_tag      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_wire_time(span)
  );

  assign now_pace  = i_free_time[PACE_W-1:0];
  assign pace_gap  = pace_point_r - pace_late_r;
  assign pace_lead = pace_point_r + ~i_pace_ahead;  // p - ahead - 1, negative once ahead >= p

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_step_r  <= '0;
      pace_pend_r  <= 1'b0;
      pace_have_r  <= 1'b0;
      pace_open_r  <= 1'b0;
      pace_stale_r <= 1'b0;
    end else begin
      pace_step_r <= {pace_step_r[2:0], tx_handshake && first_pend_r};
      if (i_start) begin
        pace_pend_r <= 1'b1;
      end else if (pace_step_r[3]) begin
        pace_pend_r <= 1'b0;
      end
      if (pace_step_r[2]) begin
        pace_have_r <= 1'b1;
      end else if (pace_stale_r && !pace_pend_r) begin
        pace_have_r <= 1'b0;
      end
      pace_open_r  <= pace_lead[PACE_W-1];
      pace_stale_r <= pace_lead[PACE_W-1] && (pace_lead[PACE_W-2:STALE_LSB] != '1);
    end
  end

  // b = max(p, s - W), then p = b + span
  always_ff @(posedge i_clk) begin
    if (span_valid) begin
      span_r <= span;
    end
    if (tx_handshake && first_pend_r) begin
      pace_start_r <= now_pace;
    end
    if (pace_step_r[0]) begin
      pace_late_r <= pace_start_r - PACE_W'(i_pace_window);
    end
    if (pace_step_r[1]) begin
      pace_base_r <= (pace_have_r && !pace_gap[PACE_W-1]) ? pace_point_r : pace_late_r;
    end
    if (pace_step_r[2]) begin
      pace_point_r <= pace_base_r + PACE_W'(span_r);
    end
  end

  // The compare was made with the timer of the cycle after next, so a start decided now has its
  // first beat taken no earlier than the first cycle at or past the pacing point.
  assign o_pace_ok = !pace_pend_r && (!pace_have_r || pace_open_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int READER_CHECKS = 10;

  logic [             15:0] frame_cycles_r;
  logic [             15:0] frame_beats_r;
  logic [READER_CHECKS-1:0] reader_fault;
  logic [       PACE_W-1:0] pace_past;
  logic                     pace_check_r;
  logic                     pace_gate_r;

  assign pace_past = now_pace - pace_point_r;

  // The gate seen in one cycle must match the timer of the next, when the first beat could go.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_check_r <= 1'b0;
      pace_gate_r  <= 1'b0;
    end else begin
      pace_check_r <= !pace_pend_r && pace_have_r;
      pace_gate_r  <= pace_open_r;
    end
  end

  // MAC rate from the first beat on, in cycles from that beat and beats after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      frame_cycles_r <= '0;
      frame_beats_r  <= '0;
    end else if (tx_on_r && (!first_pend_r || tx_handshake)) begin
      frame_cycles_r <= frame_cycles_r + 1'b1;
      frame_beats_r  <= frame_beats_r + 16'(tx_handshake && !first_pend_r);
    end
  end

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && !i_tx_tready |=> out_valid_r && $stable(
      out_data_r
  ) && $stable(
      out_keep_r
  ) && $stable(
      out_last_r
  ))
  else $error("fl_egr_reader: egress beat changed while stalled");

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && !i_rd_ready |=> rd_valid_r && $stable(
      rd_req_r
  ))
  else $error("fl_egr_reader: read request changed while waiting");

  // The stream may pause inside a frame only once the MAC has taken beats faster than
  // 10 Gb/s since the first beat, that is more than three in every eight cycles. The wait
  // for the first beat is not counted, because the MAC drains nothing while it holds a start.
  always_comb begin
    reader_fault = '0;
    reader_fault[0] = tx_on_r && !out_valid_r && !first_pend_r
                      && !(32'(frame_beats_r) * 8 > 32'(frame_cycles_r) * 3);
    reader_fault[1] = i_rd_rsp_valid != pipe_valid_r[BUF_RD_LAT-1];
    reader_fault[2] = i_start && !(o_idle && (i_start_tt ? o_tt_ready : o_queue_ready)
                                   && (fifo_count_r == '0));
    reader_fault[3] = (fifo_count_r > FIFO_COUNT_W'(FIFO_DEPTH))
                      || (fifo_push && (fifo_count_r == FIFO_COUNT_W'(FIFO_DEPTH)));
    reader_fault[4] = fifo_push && rsp_tag.link && active_cell_valid_r && active_next_known_r;
    reader_fault[5] = beat_load && patch_r && (beat_r == BEATS_W'(TC_BEAT)) && !tc_ready_r;
    reader_fault[6] = i_start && (rel_pend_r || active_rel_need_r);
    reader_fault[7] = tx_handshake && first_pend_r && pace_have_r && pace_past[PACE_W-1];
    reader_fault[8] = pace_check_r && (pace_gate_r == pace_past[PACE_W-1]);
    reader_fault[9] = i_start && !o_pace_ok;
  end

  function automatic string reader_fault_text(input logic [READER_CHECKS-1:0] fault);
    if (fault[0]) return "egress stream paused inside a frame";
    if (fault[1]) return "read response without a request";
    if (fault[2]) return "start while busy or without its first words";
    if (fault[3]) return "word FIFO overflow";
    if (fault[4]) return "link arrived twice for one cell";
    if (fault[5]) return "TC beat without its value";
    if (fault[6]) return "frame started before the previous one was released";
    if (fault[7]) return "first beat taken before the pacing point";
    if (fault[8]) return "pacing gate differs from the timer at the first-beat cycle";
    if (fault[9]) return "start while the pacing gate is closed";
    return "no check failed";
  endfunction

  a_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reader_fault == '0)
  else $error("fl_egr_reader: %s", reader_fault_text(reader_fault));
`endif

endmodule
