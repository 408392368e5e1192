from collections import Counter, defaultdict, deque

from lgn_model.formats import PTE_A, PTE_D, Access, FaultRecord, PageRequest, Reg, page_record_reserved_bits

OKAY = 0
SLVERR = 2
WALK_IDS = range(0, 8)
DIRECTORY_ID = 8
COMMAND_ID = 9
FAULT_QUEUE_ID = 10
PAGE_QUEUE_ID = 11


class Scoreboard:
    """Checks every port against the model's set of legal answers.

    Upstream transactions are matched to downstream ones by ID order
    (reads) or AW order (writes); a transaction that never goes downstream
    must end in a local SLVERR that the model allows, and its fault record,
    when one is due, must appear in the fault queue.
    """

    def __init__(self, model, errors, log):
        self.model = model
        self.errors = errors
        self.log = log
        self.cycle = lambda: 0
        self.pending_reads = defaultdict(lambda: defaultdict(deque))
        self.pending_writes = defaultdict(deque)
        self.in_flight = {}
        self.records = []
        self.msi_seen = []
        self.fault_msi_seen = 0
        self.completed = Counter()
        self.local_errors = []
        self.updates = []
        self.reachable = None
        self.reachable_key = None
        self.walker_reads = 0
        self.reported = set()
        self.posted = set()
        self.msi_errors = []
        self.page_writes = deque()
        self.page_records = []
        self.page_msi_seen = 0
        self.hints = Counter()

    def reset(self):
        self.pending_reads.clear()
        self.pending_writes.clear()
        self.in_flight.clear()
        self.local_errors.clear()
        self.records.clear()
        self.posted.clear()
        self.page_writes.clear()

    def error(self, text):
        self.errors.append(f"cycle {self.cycle()}: {text}")

    def error_once(self, key, text):
        if key not in self.reported:
            self.reported.add(key)
            self.error(text)

    # legal answers

    def access_of(self, transaction):
        return Access(
            transaction.address,
            did=transaction.did,
            pid=transaction.pid,
            write=transaction.write,
            exec=transaction.instruction and not transaction.write,
            priv=transaction.privileged,
            port=transaction.port,
            axi_id=transaction.axi_id,
        )

    def outcomes(self, transaction):
        return self.model.legal_outcomes(self.access_of(transaction))

    def translations(self, transaction):
        return [outcome for outcome in self.outcomes(transaction) if not outcome.fault]

    # upstream

    def upstream_address(self, transaction):
        if self.model.quiesced:
            kind = "AW" if transaction.write else "AR"
            self.error(f"port {transaction.port}: {kind} va {transaction.address:#x} accepted while the block is stopped")
        transaction.stamp = self.model.access_seen(self.access_of(transaction))
        if transaction.write:
            self.pending_writes[transaction.port].append(transaction)
        else:
            self.pending_reads[transaction.port][transaction.axi_id].append(transaction)

    # downstream issue

    def downstream_address(self, down):
        port = down.port
        if down.write:
            queue = self.pending_writes[port]
        else:
            queue = self.pending_reads[port][down.axi_id]
        candidates = [entry for entry in queue if entry.downstream is None and entry.response is None]
        if not candidates:
            kind = "AW" if down.write else "AR"
            self.error(f"port {port}: downstream {kind} id {down.axi_id:#x} addr {down.address:#x} matches no upstream transaction")
            return
        match = None
        for index, upstream in enumerate(candidates):
            legal = [outcome for outcome in self.translations(upstream) if outcome.pa & ((1 << 48) - 1) == down.address]
            if legal:
                match = index
                break
        if match is None:
            self.report_mismatch(candidates[0], down)
            return
        for earlier in candidates[:match]:
            can_fault = any(outcome.fault for outcome in self.outcomes(earlier))
            if down.write and not can_fault:
                self.error(f"port {port}: write va {upstream.address:#x} issued downstream ahead of write va {earlier.address:#x}")
            elif not down.write:
                self.error(
                    f"port {port}: read id {down.axi_id:#x} va {upstream.address:#x} issued downstream before the earlier "
                    f"read va {earlier.address:#x} of its ID was issued or had its error response sent"
                )
        upstream.downstream = down
        down.upstream = upstream
        self.in_flight[(port, down.serial, down.write)] = (down, upstream, legal)
        self.model.translation_used(self.access_of(upstream), legal[0], getattr(upstream, "stamp", None))
        if down.fields() != upstream.fields():
            self.error(f"port {port}: fields changed downstream: upstream {upstream.fields()} downstream {down.fields()}")

    def report_mismatch(self, upstream, down):
        expected = ", ".join(str(outcome) for outcome in self.outcomes(upstream))
        self.error(
            f"port {upstream.port}: {'write' if upstream.write else 'read'} va {upstream.address:#x} did {upstream.did} "
            f"pid {upstream.pid} went downstream to {down.address:#x}; legal: {expected}"
        )
        upstream.downstream = down
        down.upstream = upstream

    def downstream_done(self, down):
        self.in_flight.pop((down.port, down.serial, down.write), None)

    # upstream completion

    def upstream_read_done(self, read):
        self.pending_reads[read.port][read.axi_id].remove(read)
        self.completed["read"] += 1
        if read.downstream is not None:
            self.check_no_hint(read)
            down = read.downstream
            if [beat for beat in read.beats] != [beat for beat in down.beats]:
                self.error(f"port {read.port}: read id {read.axi_id:#x} va {read.address:#x} data or response changed on the way up")
            return
        self.local_error(read, [response for _, response in read.beats], [data for data, _ in read.beats])

    def upstream_write_done(self, write):
        self.pending_writes[write.port].remove(write)
        self.completed["write"] += 1
        if write.downstream is not None:
            self.check_no_hint(write)
            down = write.downstream
            if write.response != down.response:
                self.error(f"port {write.port}: BRESP {write.response} upstream but {down.response} downstream")
            if write.w_beats != down.w_beats:
                upstream_beats = [(hex(data), hex(strobe)) for data, strobe in write.w_beats]
                downstream_beats = [(hex(data), hex(strobe)) for data, strobe in down.w_beats]
                self.error(
                    f"port {write.port}: write data changed on the way down for va {write.address:#x}: "
                    f"upstream {upstream_beats} downstream {downstream_beats}"
                )
            return
        self.local_error(write, [write.response], [0])

    def local_error(self, transaction, responses, data):
        kind = "write" if transaction.write else "read"
        if any(response != SLVERR for response in responses) or any(data):
            self.error(f"port {transaction.port}: local {kind} response {responses} with data, expected SLVERR and zero data")
        faults = [outcome for outcome in self.outcomes(transaction) if outcome.fault]
        if not faults:
            legal = ", ".join(str(outcome) for outcome in self.outcomes(transaction))
            self.error(
                f"port {transaction.port}: {kind} va {transaction.address:#x} did {transaction.did} was answered locally "
                f"(never went downstream); legal: {legal}"
            )
            return
        self.check_hint(transaction, faults)
        self.local_errors.append((transaction, [outcome for outcome in faults if outcome.hint == self.hint_of(transaction)]))

    # page-request hint on RUSER[0] and BUSER[0]

    @staticmethod
    def hint_of(transaction):
        return bool(transaction.users and transaction.users[0] & 1)

    def check_no_hint(self, transaction):
        if any(user & 1 for user in transaction.users):
            kind = "RUSER" if not transaction.write else "BUSER"
            self.error(f"port {transaction.port}: {kind}[0] set on a response that came from downstream, va {transaction.address:#x}")

    def check_hint(self, transaction, faults):
        if not transaction.users:
            return
        kind = "write" if transaction.write else "read"
        name = "BUSER" if transaction.write else "RUSER"
        hint = self.hint_of(transaction)
        if any(user & 1 != int(hint) for user in transaction.users):
            self.error(f"port {transaction.port}: {name}[0] differs between the beats of the local error of {kind} va {transaction.address:#x}: {transaction.users}")
        allowed = {outcome.hint for outcome in faults}
        if hint not in allowed:
            causes = ", ".join(str(outcome) for outcome in faults)
            self.error(
                f"port {transaction.port}: {kind} va {transaction.address:#x} did {transaction.did} ended with {name}[0]={int(hint)}, "
                f"the model allows {sorted(int(value) for value in allowed)} ({causes})"
            )
        self.hints[hint] += 1

    # walker port

    def walker_read(self, read):
        self.walker_reads += 1
        # the walker may have read the current tables, so a later store must not overwrite them in place
        self.model.seal()
        if read.axi_id == COMMAND_ID:
            base = self.model.queue_base(Reg.CQ_BASE_LO, Reg.CQ_BASE_HI)
            end = read.address + 8 * (read.length + 1)
            if not base <= read.address < end <= base + 16 * self.model.cq_entries or read.address % 16:
                self.error(f"command read at {read.address:#x} ARLEN {read.length} outside the ring at {base:#x}")
            elif read.length not in (1, 3, 5, 7):
                self.error(f"command read at {read.address:#x} with ARLEN {read.length}")
            else:
                first = (read.address - base) // 16
                unposted = [index for index in range(first, first + (read.length + 1) // 2) if index not in self.posted]
                if unposted:
                    self.error(f"command read at {read.address:#x} reaches entries {unposted} that CQ_TAIL never covered")
            return
        if read.axi_id not in WALK_IDS and read.axi_id != DIRECTORY_ID:
            self.error(f"walker read with ID {read.axi_id}")
            return
        allowed = (0,) if read.axi_id in WALK_IDS else (0, 1, 7)
        if read.length not in allowed:
            self.error(f"walker read ID {read.axi_id} at {read.address:#x} with ARLEN {read.length}")
        key = (self.model.memory.version, self.model.dir_mode, self.model.ddt_base, self.model.settled_order())
        if self.reachable_key != key:
            self.reachable = self.model.reachable_pages(pids=self.pids)
            self.reachable_key = key
        if read.address >> 12 not in self.reachable:
            self.error(f"walker read ID {read.axi_id} at {read.address:#x} outside tables reachable from an enabled context")

    pids = (0,)

    def walker_write(self, write, original):
        if write.axi_id == PAGE_QUEUE_ID and not write.atop:
            self.page_queue_write(write)
            return
        if write.atop:
            if write.axi_id not in WALK_IDS:
                self.error_once("atomic id", f"AtomicCompare with AWID {write.axi_id}")
            compare, swap = write.beats[0][0], write.beats[1][0]
            if swap & ~(PTE_A | PTE_D) != compare & ~(PTE_A | PTE_D) or swap & compare != compare or swap == compare:
                self.error(f"AtomicCompare at {write.address:#x} swaps {compare:#x} for {swap:#x}")
            self.updates.append((write.address, compare, swap, original))
            return
        if write.length == 3 and write.size == 3:
            if write.axi_id != FAULT_QUEUE_ID:
                self.error_once("record id", f"fault record write with AWID {write.axi_id}, expected {FAULT_QUEUE_ID}")
            words = [beat[0] for beat in write.beats]
            if any(beat[1] != 0xFF for beat in write.beats):
                self.error(f"fault record write at {write.address:#x} with partial strobes")
            base = self.model.queue_base(Reg.FQ_BASE_LO, Reg.FQ_BASE_HI)
            if not base <= write.address < base + 32 * self.model.fq_entries or write.address % 32:
                self.error(f"fault record written at {write.address:#x}, outside the ring at {base:#x}")
            record = FaultRecord.decode(words)
            if record.reserved_bits(words):
                self.error(f"fault record at {write.address:#x} has reserved bits set: {[hex(word) for word in words]}")
            self.records.append((write.address, record))
            if record.stalled:
                self.model.stall_seen(record)
            return
        if write.length == 0 and write.size == 2:
            if write.error:
                self.msi_errors.append(write.address)
                return
            data = write.beats[0][0]
            strobe = write.beats[0][1]
            expected_strobe = 0xF0 if write.address & 4 else 0x0F
            if strobe != expected_strobe or data >> 32 != data & 0xFFFF_FFFF:
                self.error(f"MSI write at {write.address:#x} strobe {strobe:#x} data {data:#x}")
            self.msi(write.address, data & 0xFFFF_FFFF, write.axi_id)
            return
        self.error(f"walker write ID {write.axi_id} at {write.address:#x} size {write.size} length {write.length} is no record, MSI or update")

    def page_queue_write(self, write):
        pages = self.model.page_requests
        if write.length == 3 and write.size == 3:
            words = [beat[0] for beat in write.beats]
            if any(beat[1] != 0xFF for beat in write.beats):
                self.error(f"page-request record write at {write.address:#x} with partial strobes")
            base = pages.base
            if not base <= write.address < base + 32 * pages.entries or write.address % 32:
                self.error(f"page-request record written at {write.address:#x}, outside the ring at {base:#x}")
            if page_record_reserved_bits(words):
                self.error(f"page-request record at {write.address:#x} has reserved bits set: {[hex(word) for word in words]}")
            port, _ = PageRequest.from_record(words)
            for text in pages.record_issued(port, write.address, words):
                self.error(text)
            self.page_records.append((write.address, words))
            self.page_writes.append("record")
            return
        if write.length == 0 and write.size == 2:
            data = write.beats[0][0]
            strobe = write.beats[0][1]
            expected_strobe = 0xF0 if write.address & 4 else 0x0F
            if strobe != expected_strobe or data >> 32 != data & 0xFFFF_FFFF:
                self.error(f"page-queue MSI write at {write.address:#x} strobe {strobe:#x} data {data:#x}")
            expected = (pages.msi_address(), self.model.registers[Reg.PQ_MSI_DATA])
            if not self.model.registers[Reg.PQ_CTRL] & 2 or (write.address, data & 0xFFFF_FFFF) != expected:
                self.error(f"page-queue MSI {data & 0xFFFF_FFFF:#x} to {write.address:#x} not expected")
            self.page_msi_seen += 1
            self.page_writes.append("msi")
            return
        self.error(f"write with the page queue's ID at {write.address:#x} size {write.size} length {write.length} is no record or MSI")

    def page_queue_response(self, okay):
        if not self.page_writes:
            self.error("B response with the page queue's ID and no write of it outstanding")
            return
        kind = self.page_writes.popleft()
        pages = self.model.page_requests
        if kind == "record":
            for text in pages.record_acknowledged(okay):
                self.error(text)
        elif not okay:
            pages.msi_error()

    # page-request channels

    def page_request(self, port, request):
        if self.model.quiesced:
            self.error(f"port {port}: page request {request} taken while the block is stopped")
        self.model.page_requests.request(port, request)

    def page_response(self, port, response):
        for text in self.model.page_requests.response_seen(port, response):
            self.error(text)

    def settle_page_requests(self):
        """Take every request still waiting as one that left no trace, as at a quiet point."""
        for text in self.model.page_requests.settle():
            self.error(text)

    def msi(self, address, data, axi_id):
        fq_address = self.model.queue_base(Reg.FQ_MSI_ADDR_LO, Reg.FQ_MSI_ADDR_HI) | (
            self.model.registers[Reg.FQ_MSI_ADDR_LO] & 0xFFC
        )
        if self.model.expected_msi and self.model.expected_msi[0][:2] == (address, data):
            if axi_id != COMMAND_ID:
                self.error_once("sync msi id", f"SYNC MSI write with AWID {axi_id}, expected {COMMAND_ID}")
            self.model.expected_msi.pop(0)
            sync = self.model.sync_completed()
            self.msi_seen.append((address, data))
            self.sync_check(sync)
        elif self.model.registers[Reg.FQ_CTRL] & 2 and (address, data) == (fq_address, self.model.registers[Reg.FQ_MSI_DATA]):
            if axi_id != FAULT_QUEUE_ID:
                self.error_once("fault msi id", f"fault MSI write with AWID {axi_id}, expected {FAULT_QUEUE_ID}")
            self.fault_msi_seen += 1
        else:
            self.error(f"MSI write {data:#x} to {address:#x} not expected (next SYNC MSI: {self.model.expected_msi[:1]})")

    def sync_check(self, sync):
        """A completed SYNC leaves no downstream transaction in flight on a covered entry."""
        for down, upstream, legal in list(self.in_flight.values()):
            still = [outcome for outcome in self.translations(upstream) if outcome.pa & ((1 << 48) - 1) == down.address]
            if not still:
                self.error(
                    f"SYNC {sync.index} completed while port {down.port} still waits for a response to "
                    f"va {upstream.address:#x} -> {down.address:#x}, which a covered entry translated"
                )

    def command_tail(self, old, new, entries):
        index = old
        while index != new:
            self.posted.add(index)
            index = (index + 1) % entries

    # end of test

    def missing_records(self):
        unmatched = [record.without_stall() for _, record in self.records]
        missing = 0
        for _, faults in self.local_errors:
            wanted = [outcome.record for outcome in faults if outcome.record is not None]
            if not wanted or any(outcome.record is None for outcome in faults):
                continue
            match = next((record for record in unmatched if record in wanted), None)
            if match is None:
                missing += 1
            else:
                unmatched.remove(match)
        return missing

    def final_page_check(self):
        pages = self.model.page_requests
        self.settle_page_requests()
        for port, response in pages.missing_responses():
            if port not in pages.stopped:
                self.error(f"port {port}: page response {response} never sent")
        if pages.in_flight:
            self.error(f"{len(pages.in_flight)} page-request record writes never acknowledged")

    def final_check(self, expect_records=True):
        for port, ids in self.pending_reads.items():
            for axi_id, queue in ids.items():
                for read in queue:
                    self.error(f"port {port}: read id {axi_id:#x} va {read.address:#x} never got its response")
        for port, queue in self.pending_writes.items():
            for write in queue:
                self.error(f"port {port}: write id {write.axi_id:#x} va {write.address:#x} never got its response")
        unmatched = list(self.records)
        for transaction, faults in self.local_errors:
            wanted = [outcome.record for outcome in faults if outcome.record is not None]
            if not wanted:
                continue
            match = next((entry for entry in unmatched if entry[1].without_stall() in wanted), None)
            if match is not None:
                unmatched.remove(match)
            elif expect_records and not any(outcome.record is None for outcome in faults):
                self.error(f"no fault record for port {transaction.port} va {transaction.address:#x}; expected {wanted[0]}")
        for address, record in unmatched:
            if record.stalled:
                continue
            self.error(f"fault record at {address:#x} matches no terminated transaction: {record}")
