"""Reference model of axi4_checker, written from its specification chapter."""
