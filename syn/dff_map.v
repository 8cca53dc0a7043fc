// ASAP7 reset flops have only QN, so we invert D instead of Q and let synthesis fold the inverter into the logic
// Module names are written without the escape, because the flow reads them with a pattern that rejects it.

// Flops without reset keep the cell the flow picks by itself
module $_DFF_P_ (
    input  D,
    input  C,
    output Q
);
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (D),
      .Q  (Q)
  );
endmodule

// Reset to 0 sets the stored inverse
module $_DFF_PN0_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire d_n;

  \$_NOT_ inverter (
      .A(D),
      .Y(d_n)
  );

  DFFASRHQNx1_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK   (C),
      .D     (d_n),
      .RESETN(1'b1),
      .SETN  (R),
      .QN    (Q)
  );
endmodule

// Reset to 1 clears the stored inverse
module $_DFF_PN1_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire d_n;

  \$_NOT_ inverter (
      .A(D),
      .Y(d_n)
  );

  DFFASRHQNx1_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK   (C),
      .D     (d_n),
      .RESETN(R),
      .SETN  (1'b1),
      .QN    (Q)
  );
endmodule
