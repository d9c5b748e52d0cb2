// Flop mapping of make synth and make pnr, read by the OpenROAD flow as its
// DFF_MAP_FILE
//
// By default the flow turns a synchronous reset into logic in front of the
// flop, and ABC may merge that logic with the flop's own feedback, for
// example into a multiplexer selected by the flop's output. Both inputs of
// such a multiplexer are 0 in reset, so the hardware resets, but a simulation
// from X sees an unknown select and the flop stays X for as long as reset is
// held. The rules below keep the reset in one cell at the D pin, after the
// rest of the flop's logic, where ABC does not see it: an AND2 for a reset to
// 0 and an OR2 for a reset to 1, with an enable as a multiplexer in front of
// it. The flow's dfflegalize keeps the types named here, which are every type
// that the RTL infers, and would otherwise build one type from another.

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

// Enable without reset, kept so that dfflegalize does not build it from a type
// with a reset
module $_DFFE_PP_ (
    input  D,
    input  C,
    input  E,
    output Q
);
  wire next;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (next),
      .Q  (Q)
  );
endmodule

module $_DFFE_PN_ (
    input  D,
    input  C,
    input  E,
    output Q
);
  wire next;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (next),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is low
module $_SDFF_PN0_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire reset_d;
  AND2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is high
module $_SDFF_PP0_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire reset_d, run;
  \$_NOT_ reset_invert (
      .A(R),
      .Y(run)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(run),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is low
module $_SDFF_PN1_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire reset_d, reset;
  \$_NOT_ reset_invert (
      .A(R),
      .Y(reset)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(reset),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is high
module $_SDFF_PP1_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire reset_d;
  OR2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is low, over an enable active high
module $_SDFFE_PN0P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is low, over an enable active low
module $_SDFFE_PN0N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is low, over an enable active high
module $_SDFFE_PN1P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d, reset;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_NOT_ reset_invert (
      .A(R),
      .Y(reset)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(reset),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is low, over an enable active low
module $_SDFFE_PN1N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d, reset;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_NOT_ reset_invert (
      .A(R),
      .Y(reset)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(reset),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is high, over an enable active high
module $_SDFFE_PP0P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d, run;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_NOT_ reset_invert (
      .A(R),
      .Y(run)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(run),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is high, over an enable active low
module $_SDFFE_PP0N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d, run;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_NOT_ reset_invert (
      .A(R),
      .Y(run)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(run),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is high, over an enable active high
module $_SDFFE_PP1P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is high, over an enable active low
module $_SDFFE_PP1N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(R),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// A reset that acts only while the flop is enabled, as Yosys infers where the
// reset implies the enable. The reset term is the reset ANDed with the enable.

// Reset to 0 while R is low and E is high
module $_SDFFCE_PN0P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, keep, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_ORNOT_ reset_term (
      .A(R),
      .B(E),
      .Y(keep)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(keep),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is low and E is low
module $_SDFFCE_PN0N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, keep, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_OR_ reset_term (
      .A(R),
      .B(E),
      .Y(keep)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(keep),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is low and E is high
module $_SDFFCE_PN1P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, set, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_ANDNOT_ reset_term (
      .A(E),
      .B(R),
      .Y(set)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(set),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is low and E is low
module $_SDFFCE_PN1N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, set, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_NOR_ reset_term (
      .A(R),
      .B(E),
      .Y(set)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(set),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is high and E is high
module $_SDFFCE_PP0P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, keep, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_NAND_ reset_term (
      .A(R),
      .B(E),
      .Y(keep)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(keep),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 0 while R is high and E is low
module $_SDFFCE_PP0N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, keep, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_ORNOT_ reset_term (
      .A(E),
      .B(R),
      .Y(keep)
  );
  AND2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(keep),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is high and E is high
module $_SDFFCE_PP1P_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, set, reset_d;
  \$_MUX_ hold (
      .A(Q),
      .B(D),
      .S(E),
      .Y(next)
  );
  \$_AND_ reset_term (
      .A(R),
      .B(E),
      .Y(set)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(set),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule

// Reset to 1 while R is high and E is low
module $_SDFFCE_PP1N_ (
    input  D,
    input  C,
    input  R,
    input  E,
    output Q
);
  wire next, set, reset_d;
  \$_MUX_ hold (
      .A(D),
      .B(Q),
      .S(E),
      .Y(next)
  );
  \$_ANDNOT_ reset_term (
      .A(R),
      .B(E),
      .Y(set)
  );
  OR2x2_ASAP7_75t_R reset_gate (
      .A(next),
      .B(set),
      .Y(reset_d)
  );
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (reset_d),
      .Q  (Q)
  );
endmodule
