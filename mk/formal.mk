# make formal: not built yet.
