"""Reference model of the cross-trigger matrix, written from its specification."""
