// Pipelined sum a + b - c with a registered carry between segments.
module fl_prot_sum3 #(
    parameter int W = 48,
    parameter int SEGS = 2
) (
    input  logic         i_clk,
    input  logic [W-1:0] i_a,
    input  logic [W-1:0] i_b,
    input  logic [W-1:0] i_c,
    output logic [W-1:0] o_sum   // SEGS cycles after the operands
);

  localparam int SW = (W + SEGS - 1) / SEGS;
  localparam int PW = SW * SEGS;

  // CARRY-SAVE
  // a + b + ~c + 1: the +1 enters through the free low bit of the carry word.
  logic [PW-1:0] not_c;
  logic [PW-1:0] sum_word;
  logic [PW-1:0] carry_word;
  logic [PW-2:0] majority;
  logic [PW-1:0] a_word;
  logic [PW-1:0] b_word;

  assign a_word = PW'(i_a);
  assign b_word = PW'(i_b);
  assign not_c = ~PW'(i_c);
  assign sum_word = a_word ^ b_word ^ not_c;
  assign majority   = (a_word[PW-2:0] & b_word[PW-2:0]) | (a_word[PW-2:0] & not_c[PW-2:0])
      | (b_word[PW-2:0] & not_c[PW-2:0]);
  assign carry_word = {majority, 1'b1};

  // SEGMENTS
  /* verilator lint_off UNUSEDSIGNAL */  // consumed low bits and the last stage's words are trimmed in synthesis
  logic [PW-1:0] x_r[SEGS];
  logic [PW-1:0] y_r[SEGS];
  logic [PW-1:0] s_r[SEGS];
  logic          c_r[SEGS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < SEGS; s++) begin : g_seg
    logic [PW-1:0] x_in;
    logic [PW-1:0] y_in;
    logic [PW-1:0] s_in;
    logic          c_in;
    logic [  SW:0] seg;

    if (s == 0) begin : g_first
      assign x_in = sum_word;
      assign y_in = carry_word;
      assign s_in = '0;
      assign c_in = 1'b0;
    end else begin : g_next
      assign x_in = x_r[s-1];
      assign y_in = y_r[s-1];
      assign s_in = s_r[s-1];
      assign c_in = c_r[s-1];
    end

    assign seg = {1'b0, x_in[s*SW+:SW]} + {1'b0, y_in[s*SW+:SW]} + {{SW{1'b0}}, c_in};

    always_ff @(posedge i_clk) begin
      x_r[s] <= x_in;
      y_r[s] <= y_in;
      s_r[s] <= s_in | (PW'(seg[SW-1:0]) << (s * SW));
      c_r[s] <= seg[SW];
    end
  end

  assign o_sum = s_r[SEGS-1][W-1:0];

endmodule
