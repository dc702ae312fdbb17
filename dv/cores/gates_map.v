// Yosys gate cells to the scan-core gate library

module \$_NOT_ (
    input  A,
    output Y
);
  INV _TECHMAP_REPLACE_ (
      .A(A),
      .Y(Y)
  );
endmodule

module \$_BUF_ (
    input  A,
    output Y
);
  BUF _TECHMAP_REPLACE_ (
      .A(A),
      .Y(Y)
  );
endmodule

module \$_AND_ (
    input  A,
    input  B,
    output Y
);
  AND2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_NAND_ (
    input  A,
    input  B,
    output Y
);
  NAND2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_OR_ (
    input  A,
    input  B,
    output Y
);
  OR2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_NOR_ (
    input  A,
    input  B,
    output Y
);
  NOR2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_XOR_ (
    input  A,
    input  B,
    output Y
);
  XOR2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_XNOR_ (
    input  A,
    input  B,
    output Y
);
  XNOR2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_MUX_ (
    input  A,
    input  B,
    input  S,
    output Y
);
  MUX2 _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .S(S),
      .Y(Y)
  );
endmodule

module \$_DFF_P_ (
    input  D,
    input  C,
    output Q
);
  DFF _TECHMAP_REPLACE_ (
      .D (D),
      .CK(C),
      .Q (Q)
  );
endmodule
