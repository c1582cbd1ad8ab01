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
  logic         [NUM_SOURCES-1:0] source_valid;
  logic         [NUM_SOURCES-1:0] source_known;
  counter_vec_t [NUM_SOURCES-1:0] source_hit;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [COUNTER_W-1:0] counter_index;

    assign source_valid[s] = i_drop[s].valid;
    assign source_known[s]  = i_drop[s].reason != DROP_NONE
                            && i_drop[s].reason <= DROP_W'(NUM_CODES)
                            && 32'(i_drop[s].port) < NUM_PORTS;
    assign counter_index    = COUNTER_W'(i_drop[s].port) * COUNTER_W'(NUM_CODES)
                            + COUNTER_W'(i_drop[s].reason) - 1'b1;
    assign source_hit[s] = counter_vec_t'(source_valid[s] && source_known[s]) << counter_index;
  end

  // HITS PER COUNTER
  // Several sources may hit one counter in a cycle. The hit counts are kept as
  // bit planes, one vector per bit of the count, and each source is added to all
  // counters at once with a vector half-adder chain.
  counter_vec_t [HITS_W-1:0] hits_nxt;
  counter_vec_t [HITS_W-1:0] hits_r;

  always_comb begin
    counter_vec_t [HITS_W-1:0] planes;
    counter_vec_t              carry;

    planes = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      carry = source_hit[s];
      for (int b = 0; b < HITS_W; b++) begin
        planes[b] = planes[b] ^ carry;
        carry     = carry & ~planes[b];
      end
    end
    hits_nxt = planes;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
    end else begin
      hits_r <= hits_nxt;
    end
  end

  // COUNTERS
  // Each port keeps its own bank of flops because a RAM could not take a dozen
  // increments in one cycle.
  logic [NUM_PORTS-1:0][31:0] port_rd_data;
  logic                       code_used;
  logic [   DROP_W-1:0]       code_index;

  assign code_used  = i_rd_reason != '0 && i_rd_reason <= DROP_W'(NUM_CODES);
  assign code_index = i_rd_reason - 1'b1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_CODES-1:0][31:0] count_r;

    for (genvar r = 0; r < NUM_CODES; r++) begin : g_code
      localparam int C = p * NUM_CODES + r;

      logic              clear;
      logic [HITS_W-1:0] hits;
      logic [      32:0] sum;

      for (genvar b = 0; b < HITS_W; b++) begin : g_bit
        assign hits[b] = hits_r[b][C];
      end

      assign clear = i_clear && i_clear_port == PORT_W'(p) && i_clear_reason == DROP_W'(r + 1);
      assign sum   = {1'b0, count_r[r]} + 33'(hits);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r[r] <= '0;
        end else if (clear) begin
          count_r[r] <= '0;
        end else if (sum[32]) begin
          count_r[r] <= '1;
        end else begin
          count_r[r] <= sum[31:0];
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
