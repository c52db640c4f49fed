# Formal proofs, kept in their own fragment
include dv/formal/formal.mk
