import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from monitors import Sampler

REQUEST_FIELDS = ("did", "pid", "pid_valid", "read", "write", "exec", "priv", "addr", "group", "last")
RESPONSE_FIELDS = ("did", "pid", "pid_valid", "group", "code")


def known(handle):
    """The signal's value, or None while it holds X or Z."""
    value = handle.value
    return int(value) if value.is_resolvable else None


class PageRequestPort:
    """Device side of one port's page-request and page-response channels.

    Requests are sent in call order. Signals are sampled and driven only from
    the sampler's callbacks right after the clock edge, so a request given to
    send() is presented from the next edge on (a request given during reset
    is presented in the first cycle after it). Listeners are called with the
    port and the request or response dict in the cycle of its handshake.
    """

    def __init__(self, dut, port, clock, sampler=None, seed=None):
        self.dut = dut
        self.port = port
        self.clock = clock
        self.rng = random.Random(port * 1021 + 7 if seed is None else seed)
        self.request = {name: getattr(dut, f"s{port}_prq_{name}") for name in REQUEST_FIELDS + ("valid",)}
        self.request_ready = getattr(dut, f"s{port}_prq_ready")
        self.response = {name: getattr(dut, f"s{port}_prs_{name}") for name in RESPONSE_FIELDS + ("valid",)}
        self.response_ready = getattr(dut, f"s{port}_prs_ready")
        self.responses = []
        self.sent = []
        self.request_listeners = []
        self.response_listeners = []
        self.errors = []
        self.ready_probability = 1.0
        self.queue = deque()
        self.current = None
        self.driven_ready = 0
        self.held_response = None
        self.cycle = 0
        self.reset_cycles = 0
        self.reset_run = 0
        self.running = False
        self.idle()
        if sampler is None:
            sampler = Sampler(clock, dut.rst_ni)
            cocotb.start_soon(sampler.run())
        self.sampler = sampler
        sampler.callbacks.append(self.sample)
        sampler.reset_callbacks.append(self.sample_reset)

    # driving

    def idle(self):
        """Drop the request being driven and every queued one; their send() returns None."""
        for entry in ([self.current] if self.current else []) + list(self.queue):
            entry["event"].set()
        self.queue.clear()
        self.current = None
        self.held_response = None
        self.request["valid"].value = 0
        self.drive_ready()

    def set_ready(self, probability):
        self.ready_probability = probability
        if probability <= 0.0:
            self.drive_ready(0)

    def drive_ready(self, value=None):
        if value is None:
            value = int(self.rng.random() < self.ready_probability)
        self.driven_ready = value
        self.response_ready.value = value

    def drive_request(self, entry):
        values = entry["fields"]
        for name in REQUEST_FIELDS:
            self.request[name].value = values[name]
        self.request["valid"].value = 1

    async def send(self, did, pid, pid_valid, read, write, exec_, priv, page, group, last):
        fields = {
            "did": did,
            "pid": pid,
            "pid_valid": int(pid_valid),
            "read": int(read),
            "write": int(write),
            "exec": int(exec_),
            "priv": int(priv),
            "addr": page,
            "group": group,
            "last": int(last),
        }
        entry = {"fields": fields, "event": Event(), "cycle": None}
        self.queue.append(entry)
        await entry["event"].wait()
        return entry["cycle"]

    def next_request(self):
        self.current = self.queue.popleft() if self.queue else None
        if self.current is None:
            self.request["valid"].value = 0
        else:
            self.drive_request(self.current)

    # sampling

    def sample(self, cycle):
        self.cycle = cycle
        ready = known(self.request_ready)
        valid = known(self.response["valid"])
        if ready is None or valid is None:
            self.errors.append(f"cycle {cycle} port {self.port}: X on the page-request ready or page-response valid")
        if self.reset_run >= (1 if self.running else 2) and (ready or valid):
            self.errors.append(f"cycle {cycle} port {self.port}: page-request ready or page-response valid in the last cycle of reset")
        self.reset_run = 0
        self.running = True
        if self.current is not None and ready:
            self.current["cycle"] = cycle
            request = dict(self.current["fields"], port=self.port, cycle=cycle)
            self.sent.append(request)
            for listener in self.request_listeners:
                listener(self.port, request)
            self.current["event"].set()
            self.current = None
        if self.current is None:
            self.next_request()

        if valid:
            values = {name: int(self.response[name].value) for name in RESPONSE_FIELDS}
            if self.held_response is not None and values != self.held_response:
                self.errors.append(
                    f"cycle {cycle} port {self.port}: page response changed while valid and not taken, "
                    f"{self.held_response} then {values}"
                )
            if self.driven_ready:
                response = dict(values, cycle=cycle)
                self.responses.append(response)
                self.held_response = None
                for listener in self.response_listeners:
                    listener(self.port, response)
            else:
                self.held_response = values
        elif self.held_response is not None:
            self.errors.append(f"cycle {cycle} port {self.port}: page response withdrawn before it was taken")
            self.held_response = None
        self.drive_ready()

    def sample_reset(self, cycle):
        self.cycle = cycle
        self.reset_cycles += 1
        self.held_response = None
        # The first edge that sees rst_ni low still samples the cycle before reset. At the start of a test
        # the clock's first edge comes with the reset write, so the block may not have seen it there.
        self.reset_run += 1
        if self.reset_run > (1 if self.running else 2):
            if known(self.request_ready):
                self.errors.append(f"cycle {cycle} port {self.port}: page-request channel ready in reset")
            if known(self.response["valid"]):
                self.errors.append(f"cycle {cycle} port {self.port}: page response valid in reset")
        if self.current is None:
            self.next_request()
        self.drive_ready()

    async def wait_responses(self, count, timeout_cycles=10_000):
        """Wait until count responses have been taken in all; return whether they were."""
        for _ in range(timeout_cycles):
            if len(self.responses) >= count:
                return True
            await RisingEdge(self.clock)
        return len(self.responses) >= count
