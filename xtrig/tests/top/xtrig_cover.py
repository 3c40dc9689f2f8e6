"""Cover points of the xtrig_matrix top bench (cocotb-coverage), with the bins that a build
of the given parameters can reach; `missing()` lists the empty bins."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from xtrig_model import defs as D

PATH_CLASSES = ["same->same", "same->async", "async->same", "async->async"]
CLOCK_SETS = ["ends", "between", "drift"]


def bins(p: D.Params) -> dict:
    has_async = bool(p.PORT_ASYNC)
    out = {}
    out["top.fate"] = [("same", "delivered")] + ([("async", "delivered"),
                                                   ("async", "merged"),
                                                   ("async", "discarded")] if has_async else [])
    out["top.path"] = [(cls, s) for cls in PATH_CLASSES for s in CLOCK_SETS
                       if has_async or cls == "same->same"]
    rules = [("same", r) for r in ("blocked", "merged", "now", "delayed")]
    if has_async:
        rules += [("async", r) for r in ("discarded", "blocked", "merged", "now", "delayed",
                                         "pending_absorbed")]
    if p.EXT_OUT:
        rules += [("ext", r) for r in ("blocked", "merged", "now", "delayed")]
    out["top.out_rule"] = rules
    out["top.fault"] = ["LOG_FULL", "OUT_MERGED"] + (["IN_MERGED", "MERGE_SAT"] if has_async
                                                     else [])
    out["top.log"] = ["to_frozen", "to_frozen_at_0", "full", "event_in_rearm_cycle"]
    out["top.commit"] = [D.R_NONE, D.R_DELAY_RANGE, D.R_LOG_FREEZE_RANGE]
    if p.CHANNELS < 8:
        out["top.commit"].append(D.R_CHANNEL_RANGE)
    out["top.serr"] = [D.RD_UNMAPPED, D.RD_HIST_RUNNING, D.RD_HIST_RANGE, D.WR_UNMAPPED,
                       D.WR_READ_ONLY, D.WR_BAD_COMMAND]
    if has_async:
        out["top.port_reset"] = ["pending_discarded", "transfer_in_flight", "pulse_cut",
                                 "output_in_crossing", "output_pending", "delay_running"]
        out["top.transfer"] = ["plain", "merged", "in_flight_delivered"]
    if p.EXT_IN:
        out["top.ext"] = [(edge, f) for edge in ("rise", "fall") for f in ("F0", "F>0")] \
            + [("ignored", "F>0")]
    return out


class Cover:
    def __init__(self, p: D.Params):
        self.bins = bins(p)
        self.samplers = {}
        for name, bin_list in self.bins.items():
            @CoverPoint(name, xf=lambda value: value, bins=list(bin_list))
            def sampler(value):
                pass
            self.samplers[name] = sampler

    def sample(self, point: str, value):
        name = "top." + point
        sampler = self.samplers.get(name)
        if sampler is not None and value in self.bins[name]:
            sampler(value)

    def missing(self) -> list:
        out = []
        for name in self.bins:
            for bin_, hits in coverage_db[name].detailed_coverage.items():
                if not hits:
                    out.append((name, bin_))
        return out

    def summary(self) -> dict:
        return {name: f"{sum(1 for h in coverage_db[name].detailed_coverage.values() if h)}"
                      f"/{len(self.bins[name])}" for name in self.bins}
