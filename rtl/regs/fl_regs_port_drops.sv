// Per-port drop counters, one for each ingress port and drop reason.
module fl_regs_port_drops
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS   = fl_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int NUM_SOURCES = NUM_PORTS + 3
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  fl_drop_ev_t [NUM_SOURCES-1:0] i_drop,
    input  logic                          i_clear,
    input  logic        [     PORT_W-1:0] i_clear_port,
    input  logic        [     DROP_W-1:0] i_clear_reason,
    input  logic        [     PORT_W-1:0] i_rd_port,
    input  logic        [     DROP_W-1:0] i_rd_reason,
    output logic        [           31:0] o_rd_data
);

  localparam int NUM_CODES = NUM_DROP_REASONS - 1;  // codes 1 .. 18, 0 is no drop
  localparam int NUM_COUNTERS = NUM_PORTS * NUM_CODES;
  localparam int COUNTER_W = $clog2(NUM_COUNTERS);
  localparam int HITS_W = $clog2(NUM_SOURCES + 1);

  typedef logic [NUM_COUNTERS-1:0] counter_vec_t;

  // SOURCE DECODE
  logic [NUM_SOURCES-1:0] source_valid;
  logic [NUM_SOURCES-1:0] source_known;
  logic [NUM_SOURCES-1:0] source_count;
  logic                   drop_any;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      source_valid[s] = i_drop[s].valid;
      source_known[s] = i_drop[s].reason != DROP_NONE
                        && i_drop[s].reason <= DROP_W'(NUM_CODES)
                        && 32'(i_drop[s].port) < NUM_PORTS;
    end
  end

  assign source_count = source_valid & source_known;
  assign drop_any = source_count != '0;

  // HITS PER COUNTER
  // Several sources may hit one counter in a cycle. The hit counts are kept as
  // bit planes, one vector per bit of the count, and each source is added to all
  // counters at once with a vector half-adder chain.
  counter_vec_t [HITS_W-1:0] hits_nxt;
  counter_vec_t [HITS_W-1:0] hits_r;
  logic                      hit_any_r;

  always_comb begin
    counter_vec_t [   HITS_W-1:0] planes;
    counter_vec_t                 carry;
    logic         [COUNTER_W-1:0] counter_index;

    planes        = '0;
    carry         = '0;
    counter_index = '0;
    if (drop_any) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        counter_index = COUNTER_W'(i_drop[s].port) * COUNTER_W'(NUM_CODES)
                        + COUNTER_W'(i_drop[s].reason) - 1'b1;
        carry = counter_vec_t'(source_count[s]) << counter_index;
        for (int b = 0; b < HITS_W; b++) begin
          planes[b] = planes[b] ^ carry;
          carry     = carry & ~planes[b];
        end
      end
    end
    hits_nxt = planes;
  end

  // The planes are written only around a drop, so they stay zero while hit_any_r is low.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r    <= '0;
      hit_any_r <= 1'b0;
    end else if (drop_any || hit_any_r) begin
      hits_r    <= hits_nxt;
      hit_any_r <= drop_any;
    end
  end

  // COUNTERS
  // Each port keeps its own bank of flops because a RAM could not take a dozen
  // increments in one cycle. A bank is enabled only in a cycle with hits or a
  // clear, which is rare.
  logic [NUM_PORTS-1:0][31:0] port_rd_data;
  logic                       code_used;
  logic [   DROP_W-1:0]       code_index;

  assign code_used  = i_rd_reason != '0 && i_rd_reason <= DROP_W'(NUM_CODES);
  assign code_index = i_rd_reason - 1'b1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [31:0] count_r[NUM_CODES];
    logic        clear;

    assign clear = i_clear && i_clear_port == PORT_W'(p) && i_clear_reason != '0
                   && i_clear_reason <= DROP_W'(NUM_CODES);

    // The loops are kept rolled in simulation, so that an idle cycle does no per-counter work.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        /*verilator unroll_disable*/
        for (int r = 0; r < NUM_CODES; r++) begin
          count_r[r] <= '0;
        end
      end else begin
        if (hit_any_r) begin
          /*verilator unroll_disable*/
          for (int r = 0; r < NUM_CODES; r++) begin
            logic [HITS_W-1:0] hits;
            logic [      32:0] sum;

            for (int b = 0; b < HITS_W; b++) begin
              hits[b] = hits_r[b][p*NUM_CODES+r];
            end
            sum = {1'b0, count_r[r]} + 33'(hits);
            count_r[r] <= sum[32] ? '1 : sum[31:0];
          end
        end

        // The clear is written last so that it wins over a hit in the same cycle.
        if (clear) begin
          count_r[i_clear_reason-1'b1] <= '0;
        end
      end
    end

    assign port_rd_data[p] = code_used ? count_r[code_index] : '0;
  end

  // READ
  assign o_rd_data = (32'(i_rd_port) < NUM_PORTS) ? port_rd_data[i_rd_port] : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_SOURCES-1:0] reason_unknown;

  assign reason_unknown = source_valid & ~source_known;

  function automatic int first_set(input logic [NUM_SOURCES-1:0] vector);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (vector[s]) return s;
    end
    return -1;
  endfunction

  a_reason_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reason_unknown == '0)
  else
    $error(
        "fl_regs_port_drops: drop event without a known reason on source %0d",
        first_set(
            reason_unknown
        )
    );
`endif

endmodule
