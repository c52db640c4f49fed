// Turns each $equiv cell of the joined design into an assertion. Consumers keep the original
// copy's value, so both copies read the same state wherever the names match.
(* techmap_celltype = "$equiv" *)
module equiv_to_assert (
    A,
    B,
    Y
);
  input A;
  input B;
  output Y;

  assign Y = A;

  \$assert _TECHMAP_REPLACE_ (
      .A (A == B),
      .EN(1'b1)
  );
endmodule
