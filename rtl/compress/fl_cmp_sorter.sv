// Odd-even merge sorting network, pipelined with a few compare-exchange levels a stage.
module fl_cmp_sorter #(
    // NUM must be a power of two
    parameter  int NUM       = 32,
    parameter  int WIDTH     = 32,
    parameter  int TAG_W     = 1,
    // Levels between two registers
    parameter  int PER_STAGE = 2,
    localparam int LOG_NUM   = $clog2(NUM),
    localparam int LEVELS    = (LOG_NUM * (LOG_NUM + 1)) >> 1,
    localparam int STAGES    = (LEVELS + PER_STAGE - 1) / PER_STAGE
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [  NUM-1:0][WIDTH-1:0] i_data,   // points first, all ones after
    input  logic [TAG_W-1:0]            i_tag,
    output logic                        o_valid,
    output logic [  NUM-1:0][WIDTH-1:0] o_data,
    output logic [TAG_W-1:0]            o_tag
);

  // NETWORK SHAPE
  // Batcher's iteration: merge span p = 1, 2, 4, ..., and within each span
  // compare distance k = p, p/2, ..., 1. Every (p, k) pair is one level.
  function automatic int level_span(int level);
    int index;
    int result;
    index  = 0;
    result = 1;
    for (int span = 1; span < NUM; span = span << 1) begin
      for (int gap = span; gap >= 1; gap = gap >> 1) begin
        if (index == level) begin
          result = span;
        end
        index++;
      end
    end
    return result;
  endfunction

  function automatic int level_dist(int level);
    int index;
    int result;
    index  = 0;
    result = 1;
    for (int span = 1; span < NUM; span = span << 1) begin
      for (int gap = span; gap >= 1; gap = gap >> 1) begin
        if (index == level) begin
          result = gap;
        end
        index++;
      end
    end
    return result;
  endfunction

  // Element is the lower end of a compare-exchange with elem + gap
  function automatic bit is_low(int span, int gap, int elem);
    int start;
    start = gap & (span - 1);
    if (elem < start || elem + gap >= NUM) begin
      return 1'b0;
    end
    return (((elem - start) & (2 * gap - 1)) < gap) &&
        ((elem & ~(2 * span - 1)) == ((elem + gap) & ~(2 * span - 1)));
  endfunction

  // Lower ends of every level, and log2 of its distance
  function automatic logic [LEVELS-1:0][NUM-1:0] level_lows();
    logic [LEVELS-1:0][NUM-1:0] mask;
    for (int lv = 0; lv < LEVELS; lv++) begin
      for (int elem = 0; elem < NUM; elem++) begin
        mask[lv][elem] = is_low(level_span(lv), level_dist(lv), elem);
      end
    end
    return mask;
  endfunction

  function automatic logic [LEVELS-1:0][LOG_NUM-1:0] level_shifts();
    logic [LEVELS-1:0][LOG_NUM-1:0] shift;
    for (int lv = 0; lv < LEVELS; lv++) begin
      shift[lv] = LOG_NUM'($clog2(level_dist(lv)));
    end
    return shift;
  endfunction

  localparam logic [LEVELS-1:0][NUM-1:0] LOW = level_lows();
  localparam logic [LEVELS-1:0][LOG_NUM-1:0] SHIFT = level_shifts();

  // STAGES
  // Stage 0 registers the feed, so the slot select in front of it and the
  // first levels do not share a cycle. Stage registers load every cycle
  // without an enable, which would cost a mux per flop in this library. The
  // idle feed is all ones, so an idle network holds still.
  logic [STAGES:0]                       valid_r;
  logic [STAGES:0][  NUM-1:0][WIDTH-1:0] data_r;
  logic [STAGES:0][TAG_W-1:0]            tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    tag_r[0]  <= i_tag;
  end

  // COMPARE-EXCHANGE LEVELS
  // Pairs of one level are disjoint, so the exchanges are done in place.
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int FIRST = s * PER_STAGE;
    localparam int LAST = ((s + 1) * PER_STAGE < LEVELS) ? (s + 1) * PER_STAGE : LEVELS;

    always_ff @(posedge i_clk) begin
      logic [  NUM-1:0][WIDTH-1:0] work;
      logic [WIDTH-1:0]            low;
      work = data_r[s];
      for (int lv = FIRST; lv < LAST; lv++) begin
        for (int e = 0; e < NUM; e++) begin
          if (LOW[lv][e] && work[e] > work[(e+(1<<SHIFT[lv]))%NUM]) begin
            low                          = work[(e+(1<<SHIFT[lv]))%NUM];
            work[(e+(1<<SHIFT[lv]))%NUM] = work[e];
            work[e]                      = low;
          end
        end
      end
      data_r[s+1] <= work;
      tag_r[s+1]  <= tag_r[s];
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_data  = data_r[STAGES];
  assign o_tag   = tag_r[STAGES];

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int points(logic [NUM-1:0][WIDTH-1:0] data);
    int result;
    result = 0;
    for (int e = 0; e < NUM; e++) begin
      result += int'(data[e] != '1);
    end
    return result;
  endfunction

  // Points first, empty entries after them
  function automatic logic feed_ok(logic [NUM-1:0][WIDTH-1:0] data);
    for (int e = 1; e < NUM; e++) begin
      if (data[e-1] == '1 && data[e] != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [WIDTH+LOG_NUM-1:0] total(logic [NUM-1:0][WIDTH-1:0] data);
    logic [WIDTH+LOG_NUM-1:0] result;
    result = '0;
    for (int e = 0; e < NUM; e++) begin
      result += (WIDTH + LOG_NUM)'(data[e]);
    end
    return result;
  endfunction

  typedef struct packed {
    int                       points;
    logic [WIDTH+LOG_NUM-1:0] total;
  } shadow_t;

  // Every check looks at the previous cycle, so that an idle sorter costs the
  // simulation nothing.
  shadow_t shadow_q    [$];
  logic    lost_r;
  logic    feed_bad_r;
  int      order_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_q.delete();
      lost_r      <= 1'b0;
      feed_bad_r  <= 1'b0;
      order_bad_r <= -1;
    end else begin
      lost_r      <= 1'b0;
      feed_bad_r  <= 1'b0;
      order_bad_r <= -1;
      if (o_valid) begin
        for (int e = NUM - 2; e >= 0; e--) begin
          if (o_data[e] > o_data[e+1]) begin
            order_bad_r <= e;
          end
        end
        if (shadow_q.size() == 0) begin
          lost_r <= 1'b1;
        end else begin
          lost_r <= (points(o_data) != shadow_q[0].points) || (total(o_data) != shadow_q[0].total);
          void'(shadow_q.pop_front());
        end
      end
      if (i_valid) begin
        feed_bad_r <= !feed_ok(i_data);
        shadow_q.push_back('{points: points(i_data), total: total(i_data)});
      end
    end
  end

  a_sorter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(feed_bad_r || lost_r || (order_bad_r >= 0)))
  else begin
    if ($sampled(feed_bad_r)) $error("fl_cmp_sorter: feed not points first, then all ones");
    if ($sampled(lost_r)) $error("fl_cmp_sorter: points changed on the way through");
    if ($sampled(order_bad_r) >= 0) begin
      $error("fl_cmp_sorter: output %0d out of order", $sampled(order_bad_r));
    end
  end
`endif

endmodule
