// Per-port drop counters, one for each ingress port and drop reason.
module fl_regs_port_drops
  import fl_pkg::*;
#(
    parameter int NUM_SOURCES = 2 * NUM_PORTS + 2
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
  localparam int HITS_W = $clog2(NUM_SOURCES + 1);

  typedef logic [HITS_W-1:0] hits_t;

  // HITS PER COUNTER
  // Several sources may hit one counter in a cycle, so each counter adds its
  // hit count rather than one.
  hits_t [NUM_PORTS-1:0][NUM_CODES-1:0] hits_nxt;
  hits_t [NUM_PORTS-1:0][NUM_CODES-1:0] hits_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < NUM_CODES; r++) begin
        hits_nxt[p][r] = '0;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          hits_nxt[p][r] = hits_nxt[p][r]
                         + hits_t'(i_drop[s].valid
                                   && i_drop[s].port == PORT_W'(p)
                                   && i_drop[s].reason == DROP_W'(r + 1));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
    end else begin
      hits_r <= hits_nxt;
    end
  end

  // COUNTERS
  // Each port keeps its own bank of flops; a RAM could not take a dozen
  // increments in one cycle.
  logic [NUM_PORTS-1:0][31:0] port_rd_data;
  logic                       code_used;
  logic [   DROP_W-1:0]       code_index;

  assign code_used  = i_rd_reason != '0 && i_rd_reason <= DROP_W'(NUM_CODES);
  assign code_index = i_rd_reason - 1'b1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_CODES-1:0][31:0] count_r;

    for (genvar r = 0; r < NUM_CODES; r++) begin : g_code
      logic        clear;
      logic [32:0] sum;

      assign clear = i_clear && i_clear_port == PORT_W'(p) && i_clear_reason == DROP_W'(r + 1);
      assign sum   = {1'b0, count_r[r]} + 33'(hits_r[p][r]);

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
  assign o_rd_data = port_rd_data[i_rd_port];

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_assert
    a_reason_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop[s].valid |-> i_drop[s].reason != DROP_NONE
                       && i_drop[s].reason <= DROP_W'(NUM_CODES))
    else $error("fl_regs_port_drops: drop event without a known reason");
  end
`endif

endmodule
