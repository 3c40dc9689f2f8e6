"""Reference model of the DDR3 command-timing checker, written from its specification."""
