"""Bit layouts of the package's packed structs (MSB first), for driving and reading the design."""

from .defs import NUM_FAULTS, Config

CFG_LAYOUT = ([("fault_en", NUM_FAULTS), ("trig_in_en", 1), ("freeze_count", 16),
               ("bl_mode", 2), ("cl", 5), ("cwl", 5), ("al_mode", 2), ("nwr", 5)]
              + [(name, 10) for name in Config().limit_names() if name != "t_refi"]
              + [("t_refi", 16)])
VIOL_LAYOUT = [("code", 5), ("rank", 2), ("bank", 3), ("cmd", 4), ("slot", 2), ("addr", 16),
               ("shortfall", 16)]
CMD_LAYOUT = [("valid", 1), ("cmd", 4), ("rank_mask", 4), ("rank", 2), ("bank", 3),
              ("addr", 16), ("ap", 1), ("bc4", 1), ("cke_prev", 4), ("cke", 4),
              ("self_ref", 4)]


def width(layout) -> int:
    return sum(bits for _, bits in layout)


def pack(layout, values) -> int:
    word = 0
    for name, bits in layout:
        value = values[name] if isinstance(values, dict) else getattr(values, name)
        word = (word << bits) | (int(value) & ((1 << bits) - 1))
    return word


def unpack(layout, word: int) -> dict:
    out = {}
    shift = width(layout)
    for name, bits in layout:
        shift -= bits
        out[name] = (word >> shift) & ((1 << bits) - 1)
    return out


def unpack_array(layout, word: int, count: int) -> list:
    """A packed array [count-1:0] of structs: element 0 in the low bits."""
    size = width(layout)
    return [unpack(layout, (word >> (index * size)) & ((1 << size) - 1))
            for index in range(count)]
