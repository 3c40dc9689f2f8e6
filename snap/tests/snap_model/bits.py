"""Bit-stream helpers: values to a CHAIN_W-bit beat stream and back, 32-bit words."""


def mask(width: int) -> int:
    return (1 << width) - 1


def concat_lsb_first(fields) -> tuple:
    """[(value, width), ...] -> (value, total width), the first field at bit 0."""
    value = 0
    offset = 0
    for field, width in fields:
        value |= (int(field) & mask(width)) << offset
        offset += width
    return value, offset


def to_beats(value: int, width: int, chain_w: int) -> list:
    """A `width`-bit value as ceil(width / chain_w) beats of chain_w bits, bit 0 first."""
    beats = []
    for offset in range(0, width, chain_w):
        beats.append((value >> offset) & mask(chain_w))
    return beats


def from_beats(beats, chain_w: int) -> int:
    value = 0
    for index, beat in enumerate(beats):
        value |= (beat & mask(chain_w)) << (index * chain_w)
    return value


def to_words(value: int, width: int, word_w: int = 32) -> list:
    return [(value >> offset) & mask(word_w) for offset in range(0, width, word_w)]


def from_words(words, word_w: int = 32) -> int:
    value = 0
    for index, word in enumerate(words):
        value |= (word & mask(word_w)) << (index * word_w)
    return value


def ceil_div(numerator: int, denominator: int) -> int:
    return -(-numerator // denominator)
