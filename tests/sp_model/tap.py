"""Tap model: the registered watched port plus the address-window bits (doc: Tap)."""

from .defs import ADDR_W, DATA_W, ID_W, PortCycle, TapRecord, mask


def win_hit(addr, cfg):
    """Inclusive window [win_lo, win_hi]; win_lo > win_hi is empty."""
    return 1 if cfg.win_lo <= addr <= cfg.win_hi else 0


class TapModel:
    """One step per E cycle: the port of cycle N in, the tap record of E cycle N+1 out."""

    def __init__(self, id_w=ID_W):
        self.id_w = id_w
        self.reset()

    def reset(self):
        # Per-id in-window bits reset to 0; the data flops are not reset (not modelled).
        self.win_bits = [0] * (1 << self.id_w)
        self.last = TapRecord()

    def step(self, port: PortCycle, cfg) -> TapRecord:
        addr = port.addr & mask(ADDR_W)
        rsp_id = port.rsp_id & mask(self.id_w)
        req_id = port.id & mask(self.id_w)
        req = 1 if port.req else 0
        rvalid = 1 if port.rvalid else 0
        gnt = 1 if port.gnt else 0
        we = 1 if port.we else 0
        win_req = win_hit(addr, cfg)
        # The response sees the bit as it stood at the start of the cycle.
        win_rsp = self.win_bits[rsp_id]
        win = 1 if ((req and win_req) or (rvalid and win_rsp)) else 0
        rec = TapRecord(req=req, we=we, gnt=gnt, rvalid=rvalid, addr=addr,
                        wdata=port.wdata & mask(DATA_W), id=req_id,
                        rdata=port.rdata & mask(DATA_W), rsp_id=rsp_id,
                        ext_trig=1 if port.trig_in else 0, win_req=win_req, win_rsp=win_rsp,
                        win=win)
        # A read's grant writes its id's bit at the end of the E cycle.
        if req and gnt and not we:
            self.win_bits[req_id] = win_req
        self.last = rec
        return rec
