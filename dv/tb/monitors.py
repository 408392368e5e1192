from collections import defaultdict, deque
from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge

ADDRESS_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region", "user")


@dataclass
class Transaction:
    port: int
    write: bool
    axi_id: int
    address: int
    length: int
    size: int
    burst: int
    lock: int
    cache: int
    prot: int
    qos: int
    region: int
    user: int
    cycle: int
    serial: int = 0
    beats: list = field(default_factory=list)
    w_beats: list = field(default_factory=list)
    response: int = None
    done_cycle: int = None
    downstream: object = None
    valid_cycle: int = None
    users: list = field(default_factory=list)

    @property
    def did(self):
        return self.user & 0xFFFF

    @property
    def pid(self):
        return self.user >> 16 & 0xFFFFF

    @property
    def privileged(self):
        return bool(self.prot & 1)

    @property
    def instruction(self):
        return bool(self.prot & 4)

    def fields(self):
        return (self.axi_id, self.length, self.size, self.burst, self.lock, self.cache, self.prot, self.qos, self.region, self.user)


class Sampler:
    """One cycle counter for every monitor, so that cycle numbers compare across ports."""

    def __init__(self, clock, reset):
        self.clock = clock
        self.reset = reset
        self.cycle = 0
        self.callbacks = []
        self.reset_callbacks = []

    async def run(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(self.reset.value):
                for callback in self.reset_callbacks:
                    callback(self.cycle)
                continue
            for callback in self.callbacks:
                callback(self.cycle)


class AxiPortMonitor:
    """Watches one AXI4 port; upstream ports also check the one-response-in-order invariant."""

    def __init__(self, dut, prefix, port, sampler, upstream, errors):
        self.port = port
        self.prefix = prefix
        self.upstream = upstream
        self.errors = errors
        self.handles = {}
        for channel in ("aw", "ar"):
            for name in ADDRESS_FIELDS + ("valid", "ready"):
                self.handles[channel + name] = getattr(dut, f"{prefix}_{channel}{name}")
        for name in ("wdata", "wstrb", "wlast", "wvalid", "wready", "bid", "bresp", "bvalid", "bready"):
            self.handles[name] = getattr(dut, f"{prefix}_{name}")
        for name in ("rid", "rdata", "rresp", "rlast", "rvalid", "rready"):
            self.handles[name] = getattr(dut, f"{prefix}_{name}")
        # the hint bits exist only upstream, from release 1.1 on
        self.user_bits = upstream and hasattr(dut, f"{prefix}_ruser")
        if self.user_bits:
            self.handles["ruser"] = getattr(dut, f"{prefix}_ruser")
            self.handles["buser"] = getattr(dut, f"{prefix}_buser")
        self.listeners = defaultdict(list)
        self.serial = 0
        self.early_w = False
        self.history = deque(maxlen=6)
        self.clear()
        if upstream:
            sampler.callbacks.insert(0, self.sample)
        else:
            sampler.callbacks.append(self.sample)
        sampler.reset_callbacks.append(lambda cycle: self.clear())

    def clear(self):
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.write_order = deque()
        self.w_pending = deque()
        self.ar_waiting = None
        self.aw_waiting = None

    def on(self, event, callback):
        self.listeners[event].append(callback)

    def emit(self, event, *args):
        for callback in self.listeners[event]:
            callback(*args)

    def get(self, name):
        return int(self.handles[name].value)

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle} {self.prefix}: {text}")

    def address(self, channel, cycle):
        values = [self.get(channel + name) for name in ADDRESS_FIELDS]
        self.serial += 1
        return Transaction(self.port, channel == "aw", *values[:2], *values[2:], cycle, self.serial)

    def sample(self, cycle):
        if not self.upstream:
            names = ("awvalid", "awready", "wvalid", "wready", "wlast")
            self.history.append((cycle, *(str(self.handles[name].value) for name in names)))
        for channel in ("ar", "aw"):
            valid = self.get(channel + "valid")
            waiting_name = channel + "_waiting"
            if valid and getattr(self, waiting_name) is None:
                setattr(self, waiting_name, cycle)
            if valid and self.get(channel + "ready"):
                transaction = self.address(channel, cycle)
                transaction.valid_cycle = getattr(self, waiting_name)
                setattr(self, waiting_name, None)
                if channel == "ar":
                    self.reads[transaction.axi_id].append(transaction)
                    self.emit(channel, transaction)
                else:
                    self.writes[transaction.axi_id].append(transaction)
                    self.write_order.append(transaction)
                    self.emit(channel, transaction)
                    self.attach_w(cycle)
            elif not valid:
                setattr(self, waiting_name, None)

        if self.get("wvalid") and self.get("wready"):
            beat = (self.get("wdata"), self.get("wstrb"), self.get("wlast"))
            self.w_pending.append(beat)
            waiting = any(len(write.w_beats) < write.length + 1 for write in self.write_order)
            # AWVALID already high counts as issued, even before AWREADY
            if not self.upstream and not waiting and self.aw_waiting is None and not self.early_w:
                self.early_w = True
                trace = " ".join(f"{entry[0]}:aw{entry[1]}{entry[2]}/w{entry[3]}{entry[4]}{entry[5]}" for entry in self.history)
                self.error(cycle, f"W beat sent downstream before the AW of its write (cycle:awvalid awready/wvalid wready wlast {trace})")
            self.attach_w(cycle)

        if self.get("rvalid") and self.get("rready"):
            self.r_beat(cycle)
        if self.get("bvalid") and self.get("bready"):
            self.b_response(cycle)

    def attach_w(self, cycle):
        while self.w_pending:
            target = next((write for write in self.write_order if len(write.w_beats) < write.length + 1), None)
            if target is None:
                return
            data, strobe, last = self.w_pending.popleft()
            target.w_beats.append((data, strobe))
            if bool(last) != (len(target.w_beats) == target.length + 1):
                self.error(cycle, f"WLAST on beat {len(target.w_beats) - 1} of a {target.length + 1}-beat write")
            if len(target.w_beats) == target.length + 1:
                self.emit("w_done", target)

    def r_beat(self, cycle):
        axi_id = self.get("rid")
        queue = self.reads.get(axi_id)
        if not queue:
            if self.upstream:
                self.error(cycle, f"R beat with RID {axi_id:#x} and no read outstanding")
            return
        read = queue[0]
        read.beats.append((self.get("rdata"), self.get("rresp")))
        if self.user_bits:
            read.users.append(self.get("ruser"))
        last = bool(self.get("rlast"))
        if last != (len(read.beats) == read.length + 1):
            self.error(cycle, f"RLAST {int(last)} on beat {len(read.beats) - 1} of a {read.length + 1}-beat read")
        if last or len(read.beats) == read.length + 1:
            queue.popleft()
            read.done_cycle = cycle
            responses = {response for _, response in read.beats}
            read.response = max(responses)
            self.emit("r_done", read)

    def b_response(self, cycle):
        axi_id = self.get("bid")
        queue = self.writes.get(axi_id)
        if not queue:
            if self.upstream:
                self.error(cycle, f"B with BID {axi_id:#x} and no write outstanding")
            return
        write = queue.popleft()
        write.response = self.get("bresp")
        if self.user_bits:
            write.users.append(self.get("buser"))
        write.done_cycle = cycle
        if self.upstream and len(write.w_beats) != write.length + 1:
            self.error(cycle, f"B for a write whose {write.length + 1} W beats have not all been accepted")
        if write in self.write_order:
            self.write_order.remove(write)
        self.emit("b_done", write)

    def outstanding(self):
        return sum(len(queue) for queue in self.reads.values()) + sum(len(queue) for queue in self.writes.values())


class PageChannelMonitor:
    """Watches one port's page-request and page-response handshakes."""

    REQUEST = ("did", "pid", "pid_valid", "read", "write", "exec", "priv", "addr", "group", "last")
    RESPONSE = ("did", "pid", "pid_valid", "group", "code")

    def __init__(self, dut, port, sampler):
        # imported here so that unit testbenches without the model on their path keep using this file
        from lgn_model.formats import PageRequest, PageResponse

        self.make_request = PageRequest
        self.make_response = PageResponse
        self.port = port
        self.request = {name: getattr(dut, f"s{port}_prq_{name}") for name in self.REQUEST + ("valid", "ready")}
        self.response = {name: getattr(dut, f"s{port}_prs_{name}") for name in self.RESPONSE + ("valid", "ready")}
        self.listeners = defaultdict(list)
        self.requests = []
        self.responses = []
        sampler.callbacks.append(self.sample)

    def on(self, event, callback):
        self.listeners[event].append(callback)

    @staticmethod
    def high(handle):
        value = handle.value
        return value.is_resolvable and int(value) == 1

    def sample(self, cycle):
        if self.high(self.request["valid"]) and self.high(self.request["ready"]):
            values = {name: int(self.request[name].value) for name in self.REQUEST}
            request = self.make_request(
                did=values["did"],
                page=values["addr"],
                pid=values["pid"],
                pid_valid=bool(values["pid_valid"]),
                read=bool(values["read"]),
                write=bool(values["write"]),
                exec=bool(values["exec"]),
                priv=bool(values["priv"]),
                group=values["group"],
                last=bool(values["last"]),
            )
            self.requests.append((cycle, request))
            for callback in self.listeners["request"]:
                callback(self.port, request)
        if self.high(self.response["valid"]) and self.high(self.response["ready"]):
            values = {name: int(self.response[name].value) for name in self.RESPONSE}
            response = self.make_response(values["did"], values["pid"], bool(values["pid_valid"]), values["group"], values["code"])
            self.responses.append((cycle, response))
            for callback in self.listeners["response"]:
                callback(self.port, response)


class WalkerResponseMonitor:
    """Reports the BRESP of every walker-port write of one AXI ID, in order."""

    def __init__(self, dut, prefix, axi_id, sampler, callback):
        self.handles = {name: getattr(dut, f"{prefix}_{name}") for name in ("bid", "bresp", "bvalid", "bready")}
        self.axi_id = axi_id
        self.callback = callback
        sampler.callbacks.append(self.sample)

    @staticmethod
    def high(handle):
        value = handle.value
        return value.is_resolvable and int(value) == 1

    def sample(self, cycle):
        handles = self.handles
        if self.high(handles["bvalid"]) and self.high(handles["bready"]) and int(handles["bid"].value) == self.axi_id:
            self.callback(int(handles["bresp"].value) == 0)
