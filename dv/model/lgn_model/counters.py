from .formats import PAGE_SHIFT

XLATE_FIRST = 0x100
UTLB_HIT_FIRST = 0x110
PORTS = 4
UTLB_ENTRIES = 32
MASK32 = 0xFFFF_FFFF


class Unpredictable(Exception):
    pass


class PortCounters:
    """XLATE_Pp and UTLB_HIT_Pp, predicted from the handshakes that the testbench reports.

    A handshake hits when the same-page filter of its channel or the port's
    micro-TLB holds a translation of its device ID, process ID and 4 KiB page
    that allows the access. The micro-TLB is taken to keep every translation
    used since the last invalidation while it has a free entry, so a port that
    uses more pages than it has entries cannot be predicted.
    """

    def __init__(self):
        self.values = {}
        self.filters = {}
        self.utlbs = [set() for _ in range(PORTS)]
        for port in range(PORTS):
            self.values[XLATE_FIRST + 4 * port] = 0
            self.values[UTLB_HIT_FIRST + 4 * port] = 0

    def handshake(self, port, write, access, allowed):
        """Count one accepted AR or AW; allowed tells whether a held translation of its page permits it."""
        key = (access.did, access.pid, access.address >> PAGE_SHIFT)
        self.add(XLATE_FIRST + 4 * port)
        held = self.filters.get((port, write)) == key or key in self.utlbs[port]
        hit = held and allowed
        if hit:
            self.add(UTLB_HIT_FIRST + 4 * port)
        return hit

    def used(self, port, write, access):
        """A translation of this access was used on the channel."""
        key = (access.did, access.pid, access.address >> PAGE_SHIFT)
        self.filters[(port, write)] = key
        self.utlbs[port].add(key)
        if len(self.utlbs[port]) > UTLB_ENTRIES:
            raise Unpredictable(f"port {port} used {len(self.utlbs[port])} pages, more than its micro-TLB holds")

    def invalidate(self):
        self.filters.clear()
        for utlb in self.utlbs:
            utlb.clear()

    def add(self, offset, count=1):
        self.values[offset] = (self.values[offset] + count) & MASK32

    def clear(self, offset):
        if offset in self.values:
            self.values[offset] = 0

    def value(self, offset):
        return self.values.get(offset)
