# make coverage: not built yet.
