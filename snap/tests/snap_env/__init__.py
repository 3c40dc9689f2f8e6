"""Bench pieces shared by the snap_chain benches: clock and reset, register-port driver,
per-cycle random segment data, cycle watchdog."""
