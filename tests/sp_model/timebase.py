"""Time base model (cmn_timebase): a 64-bit counter of clock cycles, reset to 0, loadable."""

from .defs import TIME_MASK


class TimeBaseModel:
    """`time` is the value during the current cycle; step() ends the cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.time = 0

    def step(self, load=False, value=0):
        """End of a cycle: a load gives the next cycle `value`, else the count goes on."""
        self.time = (value if load else self.time + 1) & TIME_MASK
        return self.time


def _self_test():
    tb = TimeBaseModel()
    assert tb.time == 0 and tb.step() == 1
    assert tb.step(True, TIME_MASK) == TIME_MASK and tb.step() == 0


_self_test()
