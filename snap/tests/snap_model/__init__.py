"""Python reference model of snap_chain, written from its specification (doc/snap/)."""
