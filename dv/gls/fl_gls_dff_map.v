module \$_DFF_P_ (
    input  wire C,
    input  wire D,
    output wire Q
);
  fl_gls_dff u_dff (
      .C(C),
      .D(D),
      .Q(Q)
  );
endmodule
