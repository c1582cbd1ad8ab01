// Icarus removes one clock event per behavioural flop in a pass that is quadratic in the
// fanout of the clock net, which stalls elaboration of the whole netlist. The table form
// has no event and keeps X on the output until a known value is clocked in.
primitive fl_gls_dff_table(q, clk, d);
  output q;
  reg q;
  input clk, d;
  table
    // clk   d : q : q+
    (01) 0 : ? : 0;
    (01) 1 : ? : 1;
    (01) x : ? : x;
    (0x) ? : ? : x;
    (x1) ? : ? : x;
    (?0) ? : ? : -;
    (1x) ? : ? : -;
    (x0) ? : ? : -;
    ? (??) : ? : -;
  endtable
endprimitive

module fl_gls_dff (
    input  wire C,
    input  wire D,
    output wire Q
);
  fl_gls_dff_table u_table (
      Q,
      C,
      D
  );
endmodule
