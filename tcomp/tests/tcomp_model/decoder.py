"""The software decoder of the specification's "Decoding" section: the ring's words, from the
oldest sync point to the end of the stream, back to the captured cycles."""

from dataclasses import dataclass

from .bits import mask, to_signed
from .fields import Table


class DecodeError(Exception):
    pass


@dataclass
class Decoded:
    time: int
    valid: bool
    record: int  # None for a cycle without a record
    trig: bool
    token: str  # record, run_repeat, run_empty, sync
    pos: int = 0  # stream bit of the token that coded the cycle


def join_words(words, word_w: int) -> int:
    """Ring words, oldest first, as one bit array: word r bit k at r * word_w + k."""
    stream = 0
    for index, word in enumerate(words):
        stream |= (word & mask(word_w)) << (index * word_w)
    return stream


def decode(table: Table, words, tail: int, start_index: int, start_bit: int,
           limit_cycles: int = 10_000_000):
    """Decode the `words` (ring word 0 first) from the sync token at (start_index, start_bit)
    to the end at (len(words) - 1) * WORD_W + tail. Returns [Decoded] in stream order."""
    word_w = table.word_w
    stream = join_words(words, word_w)
    end = (len(words) - 1) * word_w + tail
    nf = table.nf

    def bits(position, width):
        if position + width > end:
            raise DecodeError(f"a token runs past the end of the stream ({position} + "
                              f"{width} > {end})")
        return (stream >> position) & mask(width)

    def bit(position):
        return bits(position, 1)

    pos = start_index * word_w + start_bit
    if pos >= end:
        raise DecodeError(f"the sync point {pos} is not below the end {end}")
    if bits(pos, 3) != 0b011:
        raise DecodeError(f"no sync token at the oldest sync point (bit {pos})")
    ref = None
    time = None
    trig_next = False
    cycles = []
    while pos < end:
        if len(cycles) > limit_cycles:
            raise DecodeError("more cycles than the decoder's limit")
        token_pos = pos
        if bit(pos) == 0:  # record token
            if ref is None:
                raise DecodeError(f"record token before any sync at {pos}")
            bitmap = bits(pos + 1, nf)
            if bitmap == 0:
                raise DecodeError(f"record token with an empty bitmap at {pos}")
            pos += 1 + nf
            ref_fields = table.split(ref)
            rec = list(ref_fields)
            for index, f in enumerate(table.fields):
                if not (bitmap >> index) & 1:
                    continue
                if f.delta:
                    flag = bit(pos)
                    pos += 1
                    if flag == 0:
                        delta = to_signed(bits(pos, f.dwidth), f.dwidth)
                        pos += f.dwidth
                        rec[index] = (ref_fields[index] + delta) & mask(f.width)
                    else:
                        rec[index] = bits(pos, f.width)
                        pos += f.width
                else:
                    rec[index] = bits(pos, f.width)
                    pos += f.width
            ref = table.join(rec)
            time = (time + 1) & mask(64)
            cycles.append(Decoded(time, True, ref, trig_next, "record", token_pos))
            trig_next = False
        elif bit(pos + 1) == 0:  # run: 1, 0
            kind = bit(pos + 2)
            size = bit(pos + 3)
            width = 12 if size else 3
            count = bits(pos + 4, width) + 1
            pos += 4 + width
            if ref is None:
                raise DecodeError(f"run before any sync at {pos}")
            for k in range(count):
                time = (time + 1) & mask(64)
                cycles.append(Decoded(time, kind == 0, ref if kind == 0 else None,
                                      trig_next and k == 0,
                                      "run_repeat" if kind == 0 else "run_empty", token_pos))
            trig_next = False
        elif bit(pos + 2) == 0:  # sync: 1, 1, 0
            valid = bit(pos + 3)
            trig = bit(pos + 4)
            time = bits(pos + 5, 64)
            ref = bits(pos + 69, table.record_w)
            pos += 69 + table.record_w
            cycles.append(Decoded(time, valid == 1, ref if valid else None, trig == 1,
                                  "sync", token_pos))
            trig_next = False
        elif bit(pos + 3) == 0:  # marker: 1, 1, 1, 0
            trig_next = True
            pos += 4
        else:
            raise DecodeError(f"reserved token at {pos}")
    if pos != end:
        raise DecodeError(f"the last token ends at {pos}, past the end {end}")
    return cycles
