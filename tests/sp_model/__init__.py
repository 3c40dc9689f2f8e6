"""Cycle-based Python reference model of survey-probe, written from the specification."""
