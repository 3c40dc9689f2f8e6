# make mutants: not built yet.
