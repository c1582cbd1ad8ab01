// Pipelined odd-even merge sorting network, one compare-exchange level per stage.
module fl_cmp_sorter #(
    // NUM must be a power of two
    parameter  int NUM     = 32,
    parameter  int WIDTH   = 32,
    parameter  int TAG_W   = 1,
    localparam int LOG_NUM = $clog2(NUM),
    localparam int LEVELS  = (LOG_NUM * (LOG_NUM + 1)) >> 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [  NUM-1:0][WIDTH-1:0] i_data,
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

  function automatic logic [NUM-1:0] low_mask(int span, int gap);
    logic [NUM-1:0] mask;
    for (int elem = 0; elem < NUM; elem++) begin
      mask[elem] = is_low(span, gap, elem);
    end
    return mask;
  endfunction

  // STAGES
  // Stage registers are packed so that synthesis sees flops, not a memory.
  // They load every cycle without an enable, which would cost a mux per flop
  // in this library. The idle feed is all ones, so an idle network holds still.
  logic [LEVELS:0]                       valid_r;
  logic [LEVELS:0][  NUM-1:0][WIDTH-1:0] data_r;
  logic [LEVELS:0][TAG_W-1:0]            tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    tag_r[0]  <= i_tag;
  end

  // COMPARE-EXCHANGE LEVELS
  // Each level is written as its own loop. One assignment of the whole stage
  // array, as in {levels, i_data}, ran some 80 times slower in Verilator.
  for (genvar lv = 0; lv < LEVELS; lv++) begin : g_level
    localparam int DIST = level_dist(lv);
    localparam logic [NUM-1:0] LOW = low_mask(level_span(lv), DIST);
    localparam logic [NUM-1:0] PAIRED = LOW | (LOW << DIST);

    always_ff @(posedge i_clk) begin
      tag_r[lv+1] <= tag_r[lv];

      for (int e = 0; e + DIST < NUM; e++) begin
        if (LOW[e]) begin
          if (data_r[lv][e] > data_r[lv][e+DIST]) begin
            data_r[lv+1][e]      <= data_r[lv][e+DIST];
            data_r[lv+1][e+DIST] <= data_r[lv][e];
          end else begin
            data_r[lv+1][e]      <= data_r[lv][e];
            data_r[lv+1][e+DIST] <= data_r[lv][e+DIST];
          end
        end
      end

      for (int e = 0; e < NUM; e++) begin
        if (!PAIRED[e]) begin
          data_r[lv+1][e] <= data_r[lv][e];
        end
      end
    end
  end

  assign o_valid = valid_r[LEVELS];
  assign o_data  = data_r[LEVELS];
  assign o_tag   = tag_r[LEVELS];

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int first_clear(logic [NUM-2:0] bits);
    for (int e = 0; e < NUM - 1; e++) begin
      if (!bits[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  logic [NUM-2:0] in_order;

  for (genvar e = 0; e + 1 < NUM; e++) begin : g_in_order
    assign in_order[e] = o_data[e] <= o_data[e+1];
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> &in_order)
  else $error("fl_cmp_sorter: output %0d out of order", first_clear($sampled(in_order)));
`endif

endmodule
