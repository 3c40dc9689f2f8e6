"""Address rules and byte lanes of the AMBA AXI protocol specification (AXI4), as the
block's specification states them: pure functions of one address handshake or one beat."""

from .defs import ADDR_RULES, FIXED, INCR, WRAP, BURST_RSVD_TYPE

RULE = {name: index for index, name in enumerate(ADDR_RULES)}


def is_pow2(value: int) -> bool:
    return value > 0 and value & (value - 1) == 0


def addr_faults(ax: dict, bus_size: int) -> list:
    """Address rule indices (0..9) violated by one AW or AR handshake payload."""
    nbytes = 1 << ax["size"]
    beats = ax["len"] + 1
    total = nbytes * beats
    addr = ax["addr"]
    burst = ax["burst"]
    faults = []
    if burst == BURST_RSVD_TYPE:
        faults.append(RULE["BURST_RSVD"])
    if burst == WRAP and beats not in (2, 4, 8, 16):
        faults.append(RULE["WRAP_LEN"])
    if burst == WRAP and addr % nbytes != 0:
        faults.append(RULE["WRAP_ALIGN"])
    if burst == FIXED and beats > 16:
        faults.append(RULE["FIXED_LEN"])
    if burst == INCR and ((addr % 4096) // nbytes) * nbytes + total > 4096:
        faults.append(RULE["CROSS_4K"])
    if ax["size"] > bus_size:
        faults.append(RULE["SIZE_WIDE"])
    if ax["lock"]:
        if beats > 16:
            faults.append(RULE["EXCL_LEN"])
        if not is_pow2(beats) or total > 128:
            faults.append(RULE["EXCL_BYTES"])
        elif addr % total != 0:
            faults.append(RULE["EXCL_ALIGN"])
    cache = ax["cache"]
    if (cache >> 1) & 1 == 0 and (cache >> 2) != 0:
        faults.append(RULE["CACHE_RSVD"])
    return faults


def lanes_defined(ax: dict, bus_size: int) -> bool:
    """The burst's write strobes are checked (no reserved burst, no bad WRAP, size fits)."""
    bad = {RULE["BURST_RSVD"], RULE["WRAP_LEN"], RULE["WRAP_ALIGN"], RULE["SIZE_WIDE"]}
    return not bad.intersection(addr_faults(ax, bus_size))


def beat_lanes(ax: dict, beat: int, dbb: int) -> tuple:
    """(lo, hi) byte lanes of beat `beat` of a burst with defined lanes."""
    nbytes = 1 << ax["size"]
    total = nbytes * (ax["len"] + 1)
    addr = ax["addr"]
    aligned = addr - addr % nbytes
    if beat == 0 or ax["burst"] == FIXED:
        lo = addr % dbb
    elif ax["burst"] == INCR:
        lo = (aligned + beat * nbytes) % dbb
    else:
        wrap_mask = min(total, dbb) - 1
        lo = ((aligned % dbb) & ~wrap_mask) | ((aligned + beat * nbytes) & wrap_mask)
    hi = lo - lo % nbytes + nbytes - 1
    return lo, hi


def strobe_summary(strb: int, dbb: int) -> tuple:
    """(any, lowest set lane, highest set lane); lanes 0 when no strobe is set."""
    strb &= (1 << dbb) - 1
    if strb == 0:
        return 0, 0, 0
    return 1, (strb & -strb).bit_length() - 1, strb.bit_length() - 1


def strobe_bad(summary: tuple, lanes: tuple) -> bool:
    any_set, first, last = summary
    lo, hi = lanes
    return bool(any_set) and (first < lo or last > hi)
