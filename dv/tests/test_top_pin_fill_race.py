import pyuvm
from test_top_fill_set import PinRaces


@pyuvm.test()
class PinRacesFillsFastMemory(PinRaces):
    """The PIN races of the fill-set tests with a 4-cycle memory, so that fills of the set arrive every few cycles."""

    memory_latency = 4
