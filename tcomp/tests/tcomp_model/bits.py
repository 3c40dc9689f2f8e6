"""Bit strings as Python integers: a writer that appends fields and a reader that takes them."""


def mask(width: int) -> int:
    return (1 << width) - 1


def to_signed(value: int, width: int) -> int:
    value &= mask(width)
    return value - (1 << width) if value >> (width - 1) else value


def fits_signed(value: int, width: int) -> bool:
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


class BitWriter:
    """Appends fields to a bit string. With lsb_first the first field takes the lowest bits
    (and each field's own bits stay in their order); otherwise the first field is the most
    significant and the string grows to the right."""

    def __init__(self, lsb_first: bool = True):
        self.lsb_first = lsb_first
        self.value = 0
        self.length = 0

    def put(self, value: int, width: int) -> "BitWriter":
        if width == 0:
            return self
        assert 0 <= value < (1 << width), f"value {value:#x} does not fit {width} bits"
        if self.lsb_first:
            self.value |= value << self.length
        else:
            self.value = (self.value << width) | value
        self.length += width
        return self

    def extend(self, other: "BitWriter") -> "BitWriter":
        assert other.lsb_first == self.lsb_first
        return self.put(other.value, other.length)


class BitReader:
    """Takes fields from a bit string in the order a BitWriter of the same kind put them."""

    def __init__(self, value: int, length: int, lsb_first: bool = True):
        self.value = value
        self.length = length
        self.lsb_first = lsb_first
        self.pos = 0

    def left(self) -> int:
        return self.length - self.pos

    def get(self, width: int) -> int:
        if width == 0:
            return 0
        if self.pos + width > self.length:
            raise EOFError(f"read of {width} bits at {self.pos} past the end ({self.length})")
        if self.lsb_first:
            field = (self.value >> self.pos) & mask(width)
        else:
            field = (self.value >> (self.length - self.pos - width)) & mask(width)
        self.pos += width
        return field

    def peek(self, width: int) -> int:
        pos = self.pos
        try:
            return self.get(width)
        finally:
            self.pos = pos
