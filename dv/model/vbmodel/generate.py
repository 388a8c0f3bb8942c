import argparse
import random
import sys
import tomllib

from . import interface as regs
from . import modes
from .engine import Engine
from .generate_inline import InlineStimulus
from .interface import Descriptor, Mode, Status, encode_sgl, key_words, queue_register, tenant_register
from .memory import BEAT_BYTES, PAGE_BYTES, RESP_DECERR, RESP_SLVERR
from .sm4 import Sm4

MODE_NAMES = {"ecb": Mode.ECB, "cbc": Mode.CBC, "ctr": Mode.CTR, "gcm": Mode.GCM, "xts": Mode.XTS}
ERROR_KINDS = ("bad_descriptor", "key_error", "auth_fail", "read_error", "write_error")
# drawn only when a group names them, so older cases keep their programs
EXTRA_ERROR_KINDS = ("sgl_read_error", "sgl_short")
KEY_ERROR_KINDS = ("range", "empty", "other", "freed")
LINE_BYTES = 256
RING_BASE = 0x1_0000_0000
RING_STRIDE = 0x10_0000
CQ_OFFSET = 0x8_0000
DATA_BASES = (0x0100_0000, 0x2_0000_0000)
KEY_CYCLES = 1000
FREE_WAIT_CYCLES = 2000
ADMIT_WAIT_CYCLES = 200
# a job this long that is the last of its queue is still in the table during the checks of a FREE,
# since its 1,024 read beats outlast the admission wait, the race wait and some 30 register accesses
HOLD_BYTES = 32768
RACE_WAIT_LIMIT = 500
TENANT_RESET_CYCLES = 3000
RING_MOVE_BYTES = 0x2_0000
RESET_CYCLES = 4
FAIRNESS_WINDOW_BYTES = 262144
FAIRNESS_PERCENT = 5
LATENCY_WAIT_CYCLES = 2000
LATENCY_LIMIT_CYCLES = 1500
COMPARE_PERCENT = (10, 20)
WINDOW_PERCENT = 50
# CAP_READ_TAGS of a tenant left at its reset value
READ_TAGS_RESET = 48


class CaseError(Exception):
    pass


def hex_bytes(data):
    return data.hex()


class Allocator:
    """Bump allocator. Buffers never share a 32-byte beat, so an injected error hits one buffer."""

    def __init__(self, rng, bases=DATA_BASES):
        self.rng = rng
        self.next = list(bases)

    def take(self, length, align=1, cross_page=False):
        pool = self.rng.randrange(len(self.next))
        if align > BEAT_BYTES:
            start = (self.next[pool] + align - 1) // align * align
        elif cross_page and length >= 2:
            boundary = (self.next[pool] + length + PAGE_BYTES - 1) // PAGE_BYTES * PAGE_BYTES
            start = boundary - self.rng.randint(1, length - 1)
        else:
            start = self.next[pool] + self.rng.randrange(0, BEAT_BYTES, align)
        gap = BEAT_BYTES * self.rng.choice((1, 1, 1, self.rng.randrange(1, 128)))
        end = start + max(length, 1)
        self.next[pool] = (end + BEAT_BYTES - 1) // BEAT_BYTES * BEAT_BYTES + gap
        return start


class Program:
    """Emits program lines and applies every request to the model as it goes."""

    def __init__(self, engine):
        self.engine = engine
        self.lines = []

    def comment(self, text):
        self.lines.append("# " + text)

    def emit(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def mem(self, address, data):
        self.engine.load(address, data)
        for offset in range(0, len(data), LINE_BYTES):
            self.emit("mem", f"{address + offset:x}", hex_bytes(data[offset : offset + LINE_BYTES]))

    def err(self, low, high, response):
        self.engine.memory.add_error_range(low, high, response)
        self.emit("err", f"{low:x}", f"{high:x}", f"{response:x}")

    def csr_w(self, address, data):
        if self.engine.write_host(address, data) != 0:
            raise CaseError(f"host write to {address:#x} is outside the map")
        self.emit("csr_w", f"{address:x}", f"{data:x}")

    def csr_r(self, address, mask=0xFFFFFFFF):
        value, known, response = self.engine.read_host(address)
        if response:
            raise CaseError(f"host read of {address:#x} is outside the map")
        if known & mask:
            self.emit("csr_r", f"{address:x}", f"{value & known & mask:x}", f"{known & mask:x}")
        return value

    def csr_poll(self, address, mask, cycles):
        value, known, _ = self.engine.read_host(address)
        if known & mask != mask:
            raise CaseError(f"the model cannot tell the value of {address:#x} to poll for")
        self.emit("csr_poll", f"{address:x}", f"{value & mask:x}", f"{mask:x}", cycles)
        return value

    def key_w(self, address, data):
        self.engine.write_key(address, data)
        self.emit("key_w", f"{address:x}", f"{data:x}")

    def key_r(self, address, mask=0xFFFFFFFF):
        value = self.engine.read_key(address)
        mask &= self.engine.read_key_known(address)
        if mask:
            self.emit("key_r", f"{address:x}", f"{value & mask:x}", f"{mask:x}")
        return value

    def key_poll(self, address, mask, cycles):
        if address == regs.KEY_STATUS and mask & 1:
            self.engine.settle_key()
        value = self.engine.read_key(address)
        if self.engine.read_key_known(address) & mask != mask:
            raise CaseError(f"the model cannot tell the value of key register {address:#x} to poll for")
        self.emit("key_poll", f"{address:x}", f"{value & mask:x}", f"{mask:x}", cycles)

    def csr_w_resp(self, address, data, strobe=0xF):
        response = self.engine.write_host(address, data, strobe)
        self.emit("csr_w_resp", f"{address:x}", f"{data:x}", f"{strobe:x}", response)
        return response

    def csr_r_resp(self, address, mask=0xFFFFFFFF):
        value, known, response = self.engine.read_host(address)
        self.emit("csr_r_resp", f"{address:x}", f"{value & known & mask:x}", f"{known & mask:x}", response)
        return value

    def key_w_resp(self, address, data, strobe=0xF):
        response = self.engine.write_key(address, data, strobe)
        self.emit("key_w_resp", f"{address:x}", f"{data:x}", f"{strobe:x}", response)
        return response

    def key_r_resp(self, address, mask=0xFFFFFFFF):
        response = self.engine.key_response(address)
        value = self.engine.read_key(address) if response == 0 else 0
        mask &= self.engine.read_key_known(address)
        self.emit("key_r_resp", f"{address:x}", f"{value & mask:x}", f"{mask:x}", response)
        return value

    def expect_memory(self, memory, address, length):
        for start, defined, count in memory.defined_runs(address, length):
            if not defined:
                continue
            for offset in range(0, count, LINE_BYTES):
                size = min(LINE_BYTES, count - offset)
                self.emit("expect", f"{start + offset:x}", hex_bytes(memory.read(start + offset, size)))

    def text(self):
        return "\n".join(self.lines) + "\n"


def expand(tables, single, plural, member, members):
    """Tables naming several numbers (a list, or an inclusive range) become one table per number."""
    entries = []
    for table in tables:
        ranged = f"{single}_range"
        if plural in table:
            numbers = list(table[plural])
        elif ranged in table:
            first, last = table[ranged]
            numbers = list(range(first, last + 1))
        else:
            entries.append(table)
            continue
        for index, number in enumerate(numbers):
            entry = {key: value for key, value in table.items() if key not in (plural, ranged, members)}
            entry[single] = number
            if members in table:
                entry[member] = table[members][index % len(table[members])]
            entries.append(entry)
    return entries


def group_queues(group):
    if "queues" in group:
        return list(group["queues"])
    if "queue_range" in group:
        first, last = group["queue_range"]
        return list(range(first, last + 1))
    if "queue" not in group:
        raise CaseError("a jobs group names no queue")
    return [group["queue"]]


def partial_length(rng, length):
    """A length that ends inside a block."""
    if length % 16:
        return length
    if length < 16:
        return rng.randint(1, 15)
    return length - rng.randint(1, 15)


def pick_range(rng, bounds):
    if isinstance(bounds, int):
        return bounds
    low, high = bounds
    return rng.randint(low, high)


def pick_length(rng, bounds, mode, unit):
    low, high = bounds if not isinstance(bounds, int) else (bounds, bounds)
    if mode == Mode.XTS:
        low = max(low, 16)
    for _ in range(1000):
        style = rng.random()
        if style < 0.3:
            length = rng.randint(low, min(high, low + 64))
        elif style < 0.5:
            length = min(high, max(low, 16 * rng.randint(0, high // 16) + rng.choice((-1, 0, 1))))
        else:
            length = rng.randint(low, high)
        if mode in (Mode.ECB, Mode.CBC):
            length -= length % 16
        if mode == Mode.XTS and unit and 1 <= length % unit <= 15:
            continue
        if low <= length <= high:
            return length
    raise CaseError(f"no length in {bounds} fits mode {mode.name}")


def check_length(length, mode, unit):
    if mode in (Mode.ECB, Mode.CBC) and length % 16:
        raise CaseError(f"length {length} is not a multiple of 16 for mode {mode.name}")
    if mode == Mode.XTS and (length < 16 or unit and 1 <= length % unit <= 15):
        raise CaseError(f"length {length} breaks the XTS rules for data units of {unit} bytes")


def merge_ranges(ranges):
    """(address, length) pairs as sorted, merged (low, high) pairs."""
    merged = []
    for low, high in sorted((address, address + length) for address, length in ranges if length):
        if merged and low <= merged[-1][1]:
            merged[-1] = (merged[-1][0], max(merged[-1][1], high))
        else:
            merged.append((low, high))
    return merged


class Generator:
    def __init__(self, case, seed=None):
        self.case = case
        self.seed = case.get("seed", 1) if seed is None else seed
        self.rng = random.Random(self.seed)
        build = case.get("build", {})
        self.num_queues = build.get("queues", 64)
        self.num_key_slots = build.get("key_slots", 1024)
        self.num_pipes = build.get("pipes", 2)
        self.engine = Engine(self.num_queues, self.num_key_slots, self.num_pipes)
        self.program = Program(self.engine)
        self.allocator = Allocator(self.rng)
        self.keys = {}
        self.key_values = {}
        self.freed = {}
        self.queue_config = {}
        self.tenant_weights = {}
        self.rotation = {}
        self.dst_ranges = {}
        self.read_ranges = {}
        self.turns = {}
        self.cq_ranges = []
        self.regions = {}
        self.timing_groups = {}
        self.cycles_per_byte = case.get("cycles_per_byte", 8)
        self.checks = case.get("checks", {})
        self.read_caps = {}
        self.job_caps = {}
        self.reserved = {}
        self.inline = InlineStimulus(self)

    # setup

    def run(self):
        p = self.program
        p.comment(f"seed {self.seed}")
        p.emit("config", self.num_queues, self.num_key_slots, self.num_pipes)
        memory = self.case.get("memory", {})
        if "latency" in memory:
            p.emit("lat", *memory["latency"])
        if "backpressure" in memory:
            p.emit("bp", *memory["backpressure"])
        if "interleave" in memory:
            p.emit("interleave", memory["interleave"])
        if "order" in memory:
            p.emit("order", memory["order"])
        for entry in memory.get("range", []):
            p.emit("lat_range", f"{entry['low']:x}", f"{entry['high']:x}", *entry["latency"])
        self.port_checks()
        self.setup()
        if self.checks.get("read_caps"):
            for tenant in range(regs.NUM_TENANTS):
                cap = self.read_caps.get(tenant, READ_TAGS_RESET)
                if cap:
                    p.emit("read_cap", tenant, cap)
        if self.checks.get("job_caps"):
            # a CAP_JOBS written by software bounds the shared entries, and every queue adds its own
            limits = dict(self.job_caps)
            limits.update({tenant: shared for tenant, shared in self.checks.get("job_limits", [])})
            for tenant, cap in sorted(limits.items()):
                queues = sum(1 for config in self.queue_config.values() if config["tenant"] == tenant)
                if cap:
                    p.emit("job_cap", tenant, cap + queues)
        steps = {}
        for group in self.case.get("jobs", []):
            steps.setdefault(group.get("step", 0), []).append(group)
        for step in self.inline.steps():
            steps.setdefault(step, [])
        options = {entry["step"]: entry for entry in self.case.get("step", [])}
        for step in sorted(steps):
            self.run_step(step, steps[step], options.get(step, {}))
        self.finish()
        return p.text()

    def setup(self):
        p = self.program
        for tenant in expand(self.case.get("tenant", []), "id", "ids", None, None):
            self.setup_tenant(tenant)
        for key in expand(self.case.get("key", []), "slot", "slots", "owner", "owners"):
            self.load_key(key)
        for queue in expand(self.case.get("queue", []), "id", "ids", "tenant", "tenants"):
            self.setup_queue(queue)
        self.inline.setup()
        p.csr_w(regs.REG_IRQ_ENABLE, self.case.get("irq_enable", 0x1F))
        p.csr_w(regs.REG_CTRL, 1)

    def port_checks(self):
        """Port rules of the interface that the testbench checks in every cycle of the program."""
        p = self.program
        if "read_beats_max" in self.checks:
            p.emit("read_beats_max", self.checks["read_beats_max"])
        if "write_ids" in self.checks:
            p.emit("write_id_limit", *self.checks["write_ids"])

    def track_jobs(self, queue, jobs):
        """Name the tenant of each job's source and destination bytes for the per-tenant port rules."""
        p = self.program
        tenant = self.queue_config[queue]["tenant"]
        for job in jobs:
            if self.checks.get("read_caps"):
                for address, length in self.read_ranges.get(job.cookie, []):
                    if length:
                        p.emit("rtrack", f"{address:x}", f"{address + length:x}", tenant)
            if "write_ids" in self.checks:
                for address, length in self.dst_ranges.get(job.cookie, []):
                    if length:
                        p.emit("track", f"{address:x}", f"{address + length:x}", tenant)

    def completion_data(self, jobs):
        """Lines that make the testbench compare each job's destination when its completion is written."""
        lines = []
        for job in jobs:
            if job.completion is None or job.output is None:
                continue
            if not job.statuses <= {Status.OK, Status.AUTH_FAIL}:
                continue
            position = 0
            for address, length in job.dst.segments:
                piece = job.output[position : position + length]
                position += length
                for offset in range(0, len(piece), LINE_BYTES):
                    lines.append(
                        f"cmpl_data {job.completion.address:x} {address + offset:x} "
                        f"{hex_bytes(piece[offset : offset + LINE_BYTES])}"
                    )
        return lines

    def setup_tenant(self, tenant):
        number = tenant["id"]
        fields = {
            "weight": regs.T_WEIGHT,
            "cap_pipe_slots": regs.T_CAP_PIPE_SLOTS,
            "cap_read_tags": regs.T_CAP_READ_TAGS,
            "cap_buf_bytes": regs.T_CAP_BUF_BYTES,
            "cap_jobs": regs.T_CAP_JOBS,
            "cap_cache": regs.T_CAP_CACHE,
        }
        for name, offset in fields.items():
            if name in tenant:
                value = pick_range(self.rng, tenant[name])
                self.program.csr_w(tenant_register(number, offset), value)
                if name == "weight":
                    self.tenant_weights[number] = value
                if name == "cap_read_tags":
                    self.read_caps[number] = value
                if name == "cap_jobs":
                    self.job_caps[number] = value

    def load_key(self, key):
        p = self.program
        slot = key["slot"]
        if slot in self.key_values:
            data_key, tweak_key = self.key_values[slot]
        else:
            data_key = bytes.fromhex(key["data"]) if "data" in key else self.rng.randbytes(16)
            tweak_key = bytes.fromhex(key["tweak"]) if "tweak" in key else self.rng.randbytes(16)
            self.key_values[slot] = (data_key, tweak_key)
        p.comment(f"key slot {slot} owner {key.get('owner', 0)}")
        self.write_load(slot, key.get("owner", 0), key_words(data_key, tweak_key))
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        result = p.key_r(regs.KEY_STATUS, 0xF01) >> 8
        if result == regs.KeyResult.OK:
            self.keys[slot] = key.get("owner", 0)

    def write_load(self, slot, owner, words):
        """The key words, slot, owner and LOAD command of one load, without waiting for its result."""
        p = self.program
        for index, word in enumerate(words):
            p.key_w(regs.KEY_DATA + 4 * index, word)
        p.key_w(regs.KEY_SLOT, slot)
        p.key_w(regs.KEY_OWNER, owner)
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)

    def free_key(self, slot):
        p = self.program
        p.comment(f"free key slot {slot}")
        p.key_w(regs.KEY_SLOT, slot)
        p.key_w(regs.KEY_CMD, regs.KeyCommand.FREE)
        if slot in self.keys:
            self.freed[slot] = self.keys.pop(slot)

    def setup_queue(self, queue):
        p = self.program
        number = queue["id"]
        if number >= self.num_queues:
            raise CaseError(f"queue {number} is not built")
        sq_log2 = queue.get("sq_log2", 4)
        cq_log2 = queue.get("cq_log2", 4)
        sq_base = RING_BASE + RING_STRIDE * number
        cq_base = sq_base + CQ_OFFSET
        tenant = queue.get("tenant", 0)
        self.queue_config[number] = dict(
            sq_base=sq_base, cq_base=cq_base, sq_size=1 << sq_log2, cq_size=1 << cq_log2, tenant=tenant
        )
        self.cq_ranges.append((cq_base, 16 << cq_log2))
        if self.checks.get("job_caps"):
            p.emit(
                "job_track",
                f"{sq_base:x}",
                f"{sq_base + (64 << sq_log2):x}",
                f"{cq_base:x}",
                f"{cq_base + (16 << cq_log2):x}",
                tenant,
            )
        p.comment(f"queue {number} tenant {tenant}")
        p.csr_w(queue_register(number, regs.Q_SQ_BASE_LO), sq_base & 0xFFFFFFFF)
        p.csr_w(queue_register(number, regs.Q_SQ_BASE_HI), sq_base >> 32)
        p.csr_w(queue_register(number, regs.Q_CQ_BASE_LO), cq_base & 0xFFFFFFFF)
        p.csr_w(queue_register(number, regs.Q_CQ_BASE_HI), cq_base >> 32)
        p.csr_w(queue_register(number, regs.Q_RING_SIZE), sq_log2 | cq_log2 << 8)
        p.csr_w(queue_register(number, regs.Q_TENANT), tenant)
        if "weight" in queue:
            p.csr_w(queue_register(number, regs.Q_WEIGHT), pick_range(self.rng, queue["weight"]))
        if "irq_coal" in queue:
            p.csr_w(queue_register(number, regs.Q_IRQ_COAL), queue["irq_coal"])
        p.csr_w(queue_register(number, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_IRQ_ENABLE * queue.get("irq", 0))

    # jobs

    def run_step(self, step, groups, options):
        p = self.program
        pending = {}
        for group in groups:
            if group.get("after_swap"):
                continue
            for queue in group_queues(group):
                if queue not in self.queue_config:
                    raise CaseError(f"jobs for queue {queue}, which the case does not set up")
                jobs = [self.make_job(group, queue) for _ in range(group.get("count", 1))]
                if "group" in group:
                    for job in jobs:
                        self.timing_groups[job.cookie] = group["group"]
                pending.setdefault(queue, []).extend(jobs)
        measure = options.get("measure")
        measure_bytes = sum(job.length for jobs in pending.values() for job in jobs)
        sectors = self.inline.start(step, options)
        batch_number = 0
        while any(pending.values()):
            p.comment(f"step {step} batch {batch_number}")
            first_batch = batch_number == 0
            batch_number += 1
            batch = {}
            for queue, jobs in pending.items():
                config = self.queue_config[queue]
                room = min(config["sq_size"], config["cq_size"]) - 1
                batch[queue], pending[queue] = jobs[:room], jobs[room:]
            if first_batch and "progress" in options:
                for queue, jobs in batch.items():
                    if jobs:
                        p.csr_w(queue_register(queue, regs.Q_IRQ_STATUS), 1)
            if first_batch and measure:
                p.emit("measure", measure, "start", 0)
            batch_bytes = sum(job.src_stream_length() + job.dst_stream_length() for jobs in batch.values() for job in jobs)
            cycles = 20000 + self.cycles_per_byte * batch_bytes
            late = set(options.get("after_free", [])) if first_batch else set()
            if first_batch and "free_reload" in options:
                late |= set(options.get("race", [])) | set(options.get("after_load", []))
            probe = options.get("latency") if first_batch else None
            if first_batch and "fairness" in options:
                self.mark_fairness(batch, pending)
            held = {}
            if first_batch and options.get("abort_doorbell"):
                for queue in options.get("abort", []):
                    count = options["abort_doorbell"]
                    if len(batch.get(queue, [])) <= count:
                        raise CaseError(f"queue {queue} has no jobs left to run before its abort")
                    batch[queue], held[queue] = batch[queue][:-count], batch[queue][-count:]
            if first_batch:
                self.idle_resets(options)
            if probe is not None and options.get("latency_backlog"):
                self.mark_busy(batch, probe)
            timed = self.window_held(groups, options) if first_batch else set()
            early = {queue: jobs for queue, jobs in batch.items() if queue not in late | timed and queue != probe}
            self.ring_doorbells(early)
            if timed:
                p.emit("wait", options["window_wait"])
                p.comment("doorbells of the timed window")
                self.ring_doorbells({queue: jobs for queue, jobs in batch.items() if queue in timed})
            if timed and "window_drain" in options:
                # the memory answers fast once the window has passed, so the step drains quickly
                p.emit("wait", options["window_cycles"])
                p.emit("lat", *options["window_drain"])
                for entry in self.case.get("memory", {}).get("range", []):
                    p.emit("lat_range", f"{entry['low']:x}", f"{entry['high']:x}", *options["window_drain"])
            if probe is not None:
                self.probe_latency(batch, probe, options)
            if first_batch and "reset_after" in options:
                self.reset(options["reset_after"], options.get("reset_cycles", RESET_CYCLES), options.get("reset_key_first", False))
                pending = {}
                break
            if first_batch and "rewrite" in options:
                self.rewrite_during([queue for queue, jobs in batch.items() if jobs and queue not in late], options["rewrite"])
            if first_batch and options.get("free"):
                self.free_during([queue for queue, jobs in batch.items() if jobs and queue not in late], options["free"], cycles)
            if first_batch and "free_reload" in options:
                self.free_reload(batch, options, late, cycles)
                late = set()
            self.ring_doorbells({queue: jobs for queue, jobs in batch.items() if queue in late})
            if first_batch and "cfg_write" in options:
                self.config_write_during(batch, options["cfg_write"])
            swap = None
            if first_batch and "swap" in options:
                deferred = [group for group in groups if group.get("after_swap")]

                def swap(dropped, batch=batch, deferred=deferred, cycles=cycles):
                    self.swap_key(batch, options, deferred, cycles, dropped)

            if first_batch and "abort" in options:
                self.abort_during(batch, options, held, cycles, swap)
                swap = None
            if first_batch and "treset" in options:
                self.tenant_reset_during(batch, options, swap)
                swap = None
            if swap is not None:
                swap(False)
            if first_batch and "progress" in options:
                self.check_progress(batch, options["progress"], cycles, options.get("progress_wait", 0))
            for queue, jobs in batch.items():
                if jobs:
                    tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, cycles)
                    p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
            self.engine.quiesce()
        self.inline.finish(step, options, sectors)
        if measure:
            minimum = [options["measure_minimum"]] if "measure_minimum" in options else []
            p.emit("measure", measure, "stop", measure_bytes, *minimum)
        if "compare" in options:
            p.emit("compare", *options["compare"], *options.get("compare_percent", COMPARE_PERCENT))
        if "window" in options:
            if "window_cycles" not in options:
                raise CaseError("a window step needs window_cycles")
            if "window_share" in options:
                if "window_percent" in options:
                    raise CaseError("a window step takes window_percent or window_share, not both")
                p.emit("window_share", *options["window"], options["window_cycles"], options["window_share"],
                       *options.get("window_busy", []))
            else:
                p.emit("window", *options["window"], options["window_cycles"],
                       options.get("window_percent", WINDOW_PERCENT), *options.get("window_busy", []))
        if "fairness" in options:
            window = options.get("fairness_window", FAIRNESS_WINDOW_BYTES)
            p.emit("fairness", options["fairness"], window, options.get("fairness_percent", FAIRNESS_PERCENT))
        if options.get("free"):
            p.key_poll(regs.KEY_STATUS, 0x1, cycles)
            p.key_r(regs.KEY_STATUS, 0xF01)

    def ring_doorbells(self, batch):
        p = self.program
        for queue, jobs in batch.items():
            if not jobs:
                continue
            state = self.engine.queues[queue]
            config = self.queue_config[queue]
            tail = state.sq_tail
            entry = state.cq_tail
            for job in jobs:
                p.mem(config["sq_base"] + 64 * tail, self.encoded(job))
                tail = (tail + 1) % config["sq_size"]
            self.track_jobs(queue, jobs)
            # the model runs the jobs at the doorbell, and their checks go in ahead of it
            mark = len(p.lines)
            known = len(self.engine.jobs)
            p.csr_w(queue_register(queue, regs.Q_SQ_TAIL), tail)
            if self.checks.get("completion_data"):
                p.lines[mark:mark] = self.completion_data(self.engine.jobs[known:])
            for job in jobs:
                if job.cookie in self.timing_groups:
                    address = config["cq_base"] + 16 * entry
                    p.emit("job", self.timing_groups[job.cookie], f"{address:x}", job.length)
                entry = (entry + 1) % config["cq_size"]

    def run_batch(self, batch, cycles):
        """Ring the doorbells of a batch, then consume each queue's completions once they are in."""
        p = self.program
        self.ring_doorbells(batch)
        for queue in batch:
            tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, cycles)
            p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)

    def mark_fairness(self, batch, pending):
        """Tell the testbench whose destinations are whose and where each queue's backlog ends."""
        p = self.program
        if any(pending.values()):
            raise CaseError("a fairness step must fit its rings in one batch")
        weights = self.tenant_weights
        tenants = sorted({self.queue_config[queue]["tenant"] for queue, jobs in batch.items() if jobs})
        for tenant in tenants:
            p.emit("share", tenant, weights.get(tenant, 1) or 1)
        for queue, jobs in batch.items():
            if not jobs:
                continue
            tenant = self.queue_config[queue]["tenant"]
            for job in jobs:
                for address, length in self.dst_ranges.get(job.cookie, []):
                    if length:
                        p.emit("track", f"{address:x}", f"{address + length:x}", tenant)
            last = jobs[-1]
            if last.src_sgl or not last.src_stream_length():
                raise CaseError(f"the last job of queue {queue} needs a flat, nonempty source")
            p.emit("backlog", f"{last.src + last.src_stream_length() - 1:x}", tenant)

    def window_held(self, groups, options):
        """Queues of the window's second group, rung window_wait cycles after the other queues of the step."""
        if "window_wait" not in options:
            return set()
        if "window" not in options:
            raise CaseError("window_wait needs a window")
        name = options["window"][1]
        held = {queue for group in groups if group.get("group") == name for queue in group_queues(group)}
        others = {queue for group in groups if group.get("group") != name for queue in group_queues(group)}
        if not held or held & others:
            raise CaseError(f"the queues of group {name} must run only that group in the step")
        return held

    def mark_busy(self, batch, probe):
        """Each other queue of the batch must still have source bytes to read when the timed job completes."""
        for queue, jobs in batch.items():
            if queue == probe or not jobs:
                continue
            last = jobs[-1]
            if last.src_sgl or not last.src_stream_length():
                raise CaseError(f"the last job of queue {queue} needs a flat, nonempty source")
            self.program.emit("busy", f"{last.src + last.src_stream_length() - 1:x}")

    def probe_latency(self, batch, queue, options):
        """Ring one queue's first job once the others are busy and time it to its completion entry."""
        p = self.program
        if not batch.get(queue):
            raise CaseError(f"the latency queue {queue} has no job in the first batch")
        config = self.queue_config[queue]
        entry = config["cq_base"] + 16 * self.engine.queues[queue].cq_tail
        p.emit("wait", options.get("latency_wait", LATENCY_WAIT_CYCLES))
        p.comment(f"latency of queue {queue}")
        self.ring_doorbells({queue: batch[queue]})
        p.emit("latency", options.get("latency_name", f"latency_q{queue}"), f"{entry:x}",
               options.get("latency_limit", LATENCY_LIMIT_CYCLES))
        if options.get("latency_busy", False):
            # the other queues must still be running when the job completes
            p.emit("csr_r", f"{regs.REG_STATUS:x}", "0", "1")

    def free_reload(self, batch, options, late, cycles):
        """FREE a slot while jobs admitted with it run, try a LOAD while the FREE waits, then LOAD a new key."""
        p = self.program
        slot = options["free_reload"]
        if slot not in self.keys:
            raise CaseError(f"slot {slot} holds no key to free")
        owner = self.keys[slot]
        rung = [queue for queue, jobs in batch.items() if jobs and queue not in late]
        holding = [
            queue
            for queue in rung
            if batch[queue][-1].key_slot == slot and batch[queue][-1].length >= HOLD_BYTES
        ]
        if not holding:
            raise CaseError(f"no queue ends its batch with a job of {HOLD_BYTES} bytes or more on slot {slot}")
        for queue in rung:
            p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, 20000)
        p.emit("wait", ADMIT_WAIT_CYCLES)
        self.engine.mark_admitted()
        race = [queue for queue in options.get("race", []) if batch.get(queue)]
        self.ring_doorbells({queue: batch[queue] for queue in race})
        if "race_wait" in options:
            wait = pick_range(self.rng, options["race_wait"])
            if wait > RACE_WAIT_LIMIT:
                raise CaseError(f"a race wait above {RACE_WAIT_LIMIT} cycles may outlast the held FREE")
            p.emit("wait", wait)
        self.free_key(slot)
        self.engine.hold_free(slot)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_r(regs.KEY_STATUS)
        self.busy_commands(options, owner)
        self.ring_doorbells({queue: batch[queue] for queue in options.get("after_free", []) if batch.get(queue)})

        p.comment(f"LOAD of slot {slot} while its FREE runs")
        data_key, tweak_key = self.rng.randbytes(16), self.rng.randbytes(16)
        self.write_load(slot, (owner + 1) % regs.NUM_TENANTS, key_words(data_key, tweak_key))
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_poll(regs.KEY_STATUS, 0x1, cycles)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)

        p.comment(f"new key in slot {slot}")
        self.write_load(slot, owner, key_words(data_key, tweak_key))
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)
        if self.engine.slots[slot].state != regs.SlotState.VALID:
            raise CaseError(f"the new key of slot {slot} was not loaded")
        self.keys[slot] = owner
        self.freed.pop(slot, None)
        self.key_values[slot] = (data_key, tweak_key)
        self.ring_doorbells({queue: batch[queue] for queue in options.get("after_load", []) if batch.get(queue)})

    def busy_commands(self, options, owner):
        """Commands on other slots while a FREE is held are refused with BUSY and change nothing."""
        p = self.program
        empty = options.get("busy_load")
        if empty is not None:
            if empty in self.key_values or empty >= self.num_key_slots:
                raise CaseError(f"slot {empty} is not an empty slot for the busy LOAD")
            p.comment(f"LOAD of empty slot {empty} while a FREE runs")
            self.write_load(empty, owner, [self.rng.getrandbits(32) for _ in range(8)])
            if p.key_r(regs.KEY_STATUS) != regs.KeyResult.BUSY << 8 | 1:
                raise CaseError("the busy LOAD is not refused with BUSY")
            p.key_r(regs.KEY_SLOT_STATE)
        valid = options.get("busy_free")
        if valid is not None:
            if valid not in self.keys:
                raise CaseError(f"slot {valid} holds no key for the busy FREE")
            p.comment(f"FREE of valid slot {valid} while a FREE runs")
            p.key_w(regs.KEY_SLOT, valid)
            p.key_w(regs.KEY_CMD, regs.KeyCommand.FREE)
            if p.key_r(regs.KEY_STATUS) != regs.KeyResult.BUSY << 8 | 1:
                raise CaseError("the busy FREE is not refused with BUSY")
            p.key_r(regs.KEY_SLOT_STATE)

    def swap_key(self, batch, options, deferred, cycles, dropped):
        """FREE a slot once its jobs are admitted, or right after the write that drops them, LOAD it for
        another tenant the moment the FREE completes and ring that tenant's jobs on it. No block the
        old owner's jobs write may be the output of the new key."""
        p = self.program
        slot = options["swap"]
        if slot not in self.keys:
            raise CaseError(f"slot {slot} holds no key to swap")
        owner = options["swap_owner"]
        old_keys = self.key_values[slot]
        old_jobs = [job for job in self.engine.jobs if job.queue in batch and job.descriptor.key_slot == slot]
        if not dropped:
            for queue, jobs in batch.items():
                if any(job.key_slot == slot for job in jobs):
                    p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, cycles)
            p.emit("wait", ADMIT_WAIT_CYCLES + pick_range(self.rng, options.get("swap_wait", 0)))
        # a dropping step starts at least ADMIT_WAIT_CYCLES after the fetch, and a job that is dropped
        # must keep its undefined destination rather than gain the images of a refused admission
        self.engine.mark_admitted()
        self.free_key(slot)
        p.key_poll(regs.KEY_STATUS, 0x1, cycles)
        p.key_r(regs.KEY_STATUS, 0xF01)
        new_keys = (self.rng.randbytes(16), self.rng.randbytes(16))
        self.key_values.pop(slot)
        self.load_key({"slot": slot, "owner": owner, "data": new_keys[0].hex(), "tweak": new_keys[1].hex()})
        if self.keys.get(slot) != owner:
            raise CaseError(f"slot {slot} was not loaded for tenant {owner}")
        self.freed.pop(slot, None)
        late = {}
        for group in deferred:
            for queue in group_queues(group):
                late.setdefault(queue, []).extend(self.make_job(group, queue) for _ in range(group.get("count", 1)))
        self.ring_doorbells(late)
        for queue, jobs in late.items():
            batch.setdefault(queue, []).extend(jobs)
        for job in old_jobs:
            self.refuse_key(job, old_keys, new_keys)

    def refuse_key(self, job, old_keys, new_keys):
        """Refuse every whole block of the job's destination as it would be under the new key."""
        descriptor = job.descriptor
        if descriptor.mode != Mode.XTS or descriptor.src_sgl or descriptor.dst_sgl or descriptor.dst == descriptor.src:
            return
        source = self.engine.memory.read(descriptor.src, descriptor.length)
        function = modes.xts_decrypt if descriptor.decrypt else modes.xts_encrypt
        number = int.from_bytes(descriptor.iv, "little")
        unit = regs.XTS_DATA_UNIT_BYTES[descriptor.data_unit]
        pairs = ((old_keys[0], new_keys[1]), (new_keys[0], old_keys[1]), new_keys)
        for data_key, tweak_key in pairs:
            image = function(Sm4(data_key), Sm4(tweak_key), number, source, unit)
            whole = len(image) - len(image) % 16
            for offset in range(0, whole, LINE_BYTES):
                piece = image[offset : min(whole, offset + LINE_BYTES)]
                self.program.emit("refuse", f"{descriptor.dst + offset:x}", hex_bytes(piece))

    def config_write_during(self, batch, queues):
        """A configuration write to an enabled queue is dropped and logged."""
        p = self.program
        offsets = (regs.Q_SQ_BASE_LO, regs.Q_SQ_BASE_HI, regs.Q_CQ_BASE_LO, regs.Q_CQ_BASE_HI, regs.Q_RING_SIZE, regs.Q_TENANT)
        for queue in queues:
            offset = self.rng.choice(offsets)
            address = queue_register(queue, offset)
            old = p.csr_r(address)
            p.comment(f"configuration write to enabled queue {queue}")
            p.csr_w(address, old ^ (0x100 if offset in (regs.Q_SQ_BASE_LO, regs.Q_CQ_BASE_LO) else 0x1))
            p.csr_r(address)
            p.csr_r(regs.REG_IRQ_STATUS, regs.IRQ_CFG_IGNORED)
            p.emit("irq", 64, int(self.engine.err_irq()))
            p.csr_r(regs.REG_LOG_STATUS, 0x1F)
            p.csr_r(regs.REG_LOG_POP)
            p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_CFG_IGNORED)
            p.csr_r(regs.REG_IRQ_STATUS, regs.IRQ_CFG_IGNORED)
            p.emit("irq", 64, int(self.engine.err_irq()))

    def abort_during(self, batch, options, held, cycles, swap=None):
        """Abort queues while their jobs run, once the engine has fetched every descriptor rung so far."""
        p = self.program
        queues = [queue for queue in options["abort"] if batch.get(queue)]
        # a queue whose tenant is at its job cap fetches only as the tenant's jobs end
        for queue in queues:
            p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, cycles)
        if "abort_wait" in options:
            p.emit("wait", pick_range(self.rng, options["abort_wait"]))
        for queue in queues:
            p.comment(f"abort queue {queue}")
            ctrl = p.csr_r(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_w(queue_register(queue, regs.Q_CTRL), ctrl | regs.Q_CTRL_ABORT)
        for queue in queues:
            if held.get(queue):
                p.comment(f"doorbell of queue {queue} during its abort")
                self.ring_doorbells({queue: held[queue]})
        if swap is not None:
            swap(True)
        for queue in queues:
            p.csr_poll(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ABORT | regs.Q_CTRL_ENABLE, cycles)
            if options.get("first_access"):
                # the new rings are written in the first cycle after the abort is seen done
                self.restart_queues([queue])
                continue
            p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE, cycles)
            for offset in (regs.Q_STATUS, regs.Q_CTRL, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_TAIL):
                p.csr_r(queue_register(queue, offset))
        if not options.get("first_access"):
            self.restart_queues(queues)
        for queue in queues:
            batch[queue] = []

    def tenant_reset_during(self, batch, options, swap=None):
        """Reset a tenant in the middle of traffic, check its queues, then enable them on new rings."""
        p = self.program
        tenant = options["treset"]
        queues = sorted(queue for queue, config in self.queue_config.items() if config["tenant"] == tenant)
        p.emit("wait", pick_range(self.rng, options.get("treset_wait", 1000)))
        p.comment(f"tenant {tenant} reset in the middle of traffic")
        name = f"tenant_reset_t{tenant}"
        p.emit("measure", name, "start", 0)
        p.csr_w(tenant_register(tenant, regs.T_RESET), 1)
        if options.get("treset_outstanding"):
            self.check_outstanding(batch, queues)
        if "treset_doorbell" in options:
            # a doorbell written while the reset runs is lost, so the model never sees it
            for queue in queues:
                tail = options["treset_doorbell"] % self.queue_config[queue]["sq_size"]
                p.emit("csr_w", f"{queue_register(queue, regs.Q_SQ_TAIL):x}", f"{tail:x}")
            p.emit("csr_r", f"{tenant_register(tenant, regs.T_RESET):x}", "1", "1")
        if swap is not None:
            swap(True)
        p.csr_poll(tenant_register(tenant, regs.T_RESET), 0x1, options.get("treset_cycles", TENANT_RESET_CYCLES))
        p.emit("measure", name, "stop", 0)
        if "treset_free" in options:
            self.free_after_reset(tenant, options)
        if options.get("first_access"):
            # the new rings are written in the first cycle after the reset is seen done
            self.restart_queues(queues)
        p.csr_r(regs.REG_TRESET_DONE)
        p.csr_r(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        for queue in queues:
            for offset in (
                regs.Q_SQ_HEAD,
                regs.Q_SQ_TAIL,
                regs.Q_CQ_HEAD,
                regs.Q_CQ_TAIL,
                regs.Q_STATUS,
                regs.Q_SQ_BASE_LO,
                regs.Q_SQ_BASE_HI,
                regs.Q_CQ_BASE_LO,
                regs.Q_CQ_BASE_HI,
                regs.Q_RING_SIZE,
                regs.Q_TENANT,
            ):
                p.csr_r(queue_register(queue, offset))
            p.csr_r(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_ABORT)
        p.csr_w(regs.REG_TRESET_DONE, 1 << tenant)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
        p.csr_r(regs.REG_TRESET_DONE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        if not options.get("first_access"):
            self.restart_queues(queues)
        for queue in queues:
            batch[queue] = []

    def free_after_reset(self, tenant, options):
        """FREE a slot of the reset tenant in the first cycle after the reset is seen done. Nothing of the
        tenant is left, so the FREE completes at once, and the slot is loaded with a new key."""
        p = self.program
        slot = options["treset_free"]
        if self.keys.get(slot) != tenant:
            raise CaseError(f"slot {slot} is not a slot of tenant {tenant}")
        owner = options.get("treset_free_owner", tenant)
        self.free_key(slot)
        p.key_poll(regs.KEY_STATUS, 0x1, options.get("treset_free_cycles", KEY_CYCLES))
        p.key_r(regs.KEY_STATUS, 0xF01)
        p.key_r(regs.KEY_SLOT_STATE)
        self.freed.pop(slot, None)
        self.key_values.pop(slot, None)
        self.load_key({"slot": slot, "owner": owner})
        if self.keys.get(slot) != owner:
            raise CaseError(f"slot {slot} was not loaded for tenant {owner}")
        p.key_r(regs.KEY_SLOT_STATE)

    def check_outstanding(self, batch, queues):
        """A read of the queues' rings, tables or sources was issued before the last write and is still open."""
        ranges = []
        for queue in queues:
            config = self.queue_config[queue]
            ranges.append((config["sq_base"], 64 * config["sq_size"]))
            for job in batch.get(queue, []):
                ranges += self.read_ranges.get(job.cookie, [])
        ranges = merge_ranges(ranges)
        if not ranges:
            raise CaseError(f"queues {queues} have nothing to read")
        self.program.emit("outstanding", *(f"{word:x}" for low, high in ranges for word in (low, high)))

    def idle_resets(self, options):
        """An abort, a tenant reset or an engine reset while the engine is quiet, each followed at once by
        the first access that needs it done."""
        p = self.program
        if any(key in options for key in ("idle_reset", "idle_abort", "idle_treset")):
            p.csr_poll(regs.REG_STATUS, 0x1, 20000)
        if "idle_reset" in options:
            self.reset(0, options["idle_reset"], options.get("reset_key_first", False))
        for queue in options.get("idle_abort", []):
            p.comment(f"abort of idle queue {queue}")
            ctrl = p.csr_r(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_w(queue_register(queue, regs.Q_CTRL), ctrl | regs.Q_CTRL_ABORT)
            p.csr_poll(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ABORT | regs.Q_CTRL_ENABLE, 1000)
            self.restart_queues([queue])
        if "idle_treset" in options:
            tenant = options["idle_treset"]
            queues = sorted(queue for queue, config in self.queue_config.items() if config["tenant"] == tenant)
            p.comment(f"tenant {tenant} reset while idle")
            p.csr_w(tenant_register(tenant, regs.T_RESET), 1)
            p.csr_poll(tenant_register(tenant, regs.T_RESET), 0x1, options.get("treset_cycles", TENANT_RESET_CYCLES))
            self.restart_queues(queues)
            p.csr_r(regs.REG_TRESET_DONE)
            p.csr_w(regs.REG_TRESET_DONE, 1 << tenant)
            p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
            p.csr_r(regs.REG_TRESET_DONE)

    def restart_queues(self, queues):
        """Overwrite what the stopped jobs may have written and fence their old rings, then enable the
        queues on new rings. Nothing of the stopped jobs may land after this point."""
        p = self.program
        for queue in queues:
            config = self.queue_config[queue]
            for job in self.engine.unfinished_jobs(queue):
                for address, length in self.dst_ranges.get(job.descriptor.cookie, []):
                    if length and not all(self.engine.memory.is_defined(address + i) for i in range(length)):
                        p.mem(address, self.rng.randbytes(length))
                job.dst_alternatives = []
            # a completion write that comes after this point gets an error response and is logged
            p.err(config["cq_base"], config["cq_base"] + 16 * config["cq_size"], RESP_SLVERR)
            moves = config.get("moves", 0) + 1
            if moves > 3 or config["sq_size"] * 64 > RING_MOVE_BYTES or config["cq_size"] * 16 > RING_MOVE_BYTES:
                raise CaseError(f"the rings of queue {queue} cannot move")
            config["moves"] = moves
            config["sq_base"] += RING_MOVE_BYTES
            config["cq_base"] += RING_MOVE_BYTES
            self.cq_ranges.append((config["cq_base"], 16 * config["cq_size"]))
            p.comment(f"queue {queue} on new rings")
            p.csr_w(queue_register(queue, regs.Q_SQ_BASE_LO), config["sq_base"] & 0xFFFFFFFF)
            p.csr_w(queue_register(queue, regs.Q_SQ_BASE_HI), config["sq_base"] >> 32)
            p.csr_w(queue_register(queue, regs.Q_CQ_BASE_LO), config["cq_base"] & 0xFFFFFFFF)
            p.csr_w(queue_register(queue, regs.Q_CQ_BASE_HI), config["cq_base"] >> 32)
            irq = self.engine.queues[queue].irq_enable
            p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_IRQ_ENABLE * irq)
            for offset in (regs.Q_CTRL, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD, regs.Q_CQ_TAIL):
                p.csr_r(queue_register(queue, offset))

    def free_during(self, queues, slots, cycles):
        """FREE while the batch runs, once the descriptors rung so far have surely been admitted."""
        p = self.program
        for queue in queues:
            p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, 20000)
        p.emit("wait", FREE_WAIT_CYCLES)
        self.engine.mark_admitted()
        for index, slot in enumerate(slots):
            if index:
                p.key_poll(regs.KEY_STATUS, 0x1, cycles)
            self.free_key(slot)

    def rewrite_during(self, queues, slots):
        """A LOAD of a valid slot while jobs admitted with it run is refused with OCCUPIED, and the
        jobs keep the old key."""
        p = self.program
        for queue in queues:
            p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, 20000)
        p.emit("wait", ADMIT_WAIT_CYCLES)
        self.engine.mark_admitted()
        for slot in slots:
            if slot not in self.keys:
                raise CaseError(f"slot {slot} holds no key to rewrite")
            p.comment(f"LOAD of valid slot {slot} while its jobs run")
            self.write_load(slot, (self.keys[slot] + 1) % regs.NUM_TENANTS, [self.rng.getrandbits(32) for _ in range(8)])
            p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
            if p.key_r(regs.KEY_STATUS) != regs.KeyResult.OCCUPIED << 8:
                raise CaseError(f"the LOAD of valid slot {slot} is not refused with OCCUPIED")
            p.key_r(regs.KEY_SLOT_STATE)

    def check_progress(self, batch, queue, cycles, wait=0):
        """Once one queue has finished its batch, every other queue of the batch has a completion."""
        p = self.program
        if not batch.get(queue):
            raise CaseError(f"the progress queue {queue} has no jobs in the first batch")
        p.comment(f"progress once queue {queue} is done")
        p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, cycles)
        if wait:
            p.emit("wait", wait)
        for other, jobs in batch.items():
            if jobs:
                p.csr_r(queue_register(other, regs.Q_IRQ_STATUS), 0x1)

    def reset(self, wait, cycles, key_first=False):
        """A reset in the middle of the batch, the first accesses in the cycle after it, then setup again.
        With key_first the key port takes the first access and the host port follows."""
        p = self.program
        if any(config.get("moves") for config in self.queue_config.values()):
            raise CaseError("a reset after a queue moved its rings would set up a fenced ring again")
        if wait:
            p.emit("wait", wait)
            p.comment("reset in the middle of traffic")
        else:
            p.comment("reset while idle")
        p.emit("reset", cycles)
        self.engine.reset()
        self.engine.quiesce()
        self.keys = {}
        self.freed = {}
        p.comment("first accesses after the reset")
        if key_first:
            p.key_r(regs.KEY_STATUS)
            p.key_r(regs.KEY_PARAMS)
            self.key_reads_after_reset()
        p.csr_r(regs.REG_ID)
        p.csr_r(regs.REG_PARAMS)
        p.csr_r(regs.REG_CTRL)
        p.csr_r(regs.REG_IRQ_STATUS)
        for queue in sorted(self.queue_config):
            for offset in (regs.Q_RING_SIZE, regs.Q_TENANT, regs.Q_CTRL, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD):
                p.csr_r(queue_register(queue, offset))
        p.csr_poll(regs.REG_STATUS, 0x1, 100)
        for queue in sorted(self.queue_config):
            for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_CQ_TAIL, regs.Q_IRQ_STATUS):
                p.csr_r(queue_register(queue, offset))
        if not key_first:
            self.key_reads_after_reset()
        self.setup()

    def key_reads_after_reset(self):
        """Every slot that held a key reads empty."""
        p = self.program
        for slot in sorted(self.key_values):
            p.key_w(regs.KEY_SLOT, slot)
            p.key_r(regs.KEY_SLOT_STATE)

    def make_job(self, group, queue):
        rng = self.rng
        tenant = self.queue_config[queue]["tenant"]
        mode = MODE_NAMES[rng.choice(group.get("modes", list(MODE_NAMES)))]
        decrypt = rng.random() < group.get("decrypt", 0.5)
        unit = rng.choice(group.get("units", [0, 1, 2])) if mode == Mode.XTS else 0
        unit_bytes = regs.XTS_DATA_UNIT_BYTES[unit]
        if "lengths" in group:
            length = self.in_turn(group, "lengths")
            check_length(length, mode, unit_bytes)
        else:
            length = pick_length(rng, group.get("length", [0, 1024]), mode, unit_bytes)
        if "partial_tail" in group and mode == Mode.CTR and rng.random() < group["partial_tail"]:
            length = partial_length(rng, length)
        if "zero_length" in group and mode != Mode.XTS and rng.random() < group["zero_length"]:
            length = 0
        aad = pick_range(rng, group.get("aad", [0, 64])) if mode == Mode.GCM and "aads" not in group else 0
        tag = pick_range(rng, group.get("tag", [4, 16])) if mode == Mode.GCM and "tags" not in group else 0
        if mode == Mode.GCM and "aads" in group:
            aad = self.in_turn(group, "aads")
        if mode == Mode.GCM and "tags" in group:
            tag = self.in_turn(group, "tags")
        slots = [slot for slot in group.get("keys", list(self.keys)) if self.keys.get(slot) == tenant]
        if group.get("key_per_queue") and slots:
            # the n-th queue of the group takes the n-th key of the group
            index = group_queues(group).index(queue)
            slots = [group["keys"][index % len(group["keys"])]]
            if self.keys.get(slots[0]) != tenant:
                raise CaseError(f"key {slots[0]} is not a key of tenant {tenant}")
        if not slots:
            raise CaseError(f"no key of tenant {tenant} for queue {queue}")
        descriptor = Descriptor(
            mode=mode,
            decrypt=decrypt,
            tag_length=tag,
            data_unit=unit,
            key_slot=rng.choice(slots),
            cookie=self.new_cookie(),
            length=length,
            aad_length=aad,
            iv=self.make_iv(mode, group, length),
        )
        error = self.pick_error(group, mode, decrypt)
        if error in ("sgl_read_error", "sgl_short") and not descriptor.length:
            descriptor.length = 16
        if error == "bad_descriptor":
            self.break_descriptor(descriptor, group)
            if "bad_key" in group and rng.random() < group["bad_key"]:
                # the descriptor check comes first, so the job still completes with BAD_DESCRIPTOR
                descriptor.key_slot = self.bad_slot(tenant, group)
        elif error == "key_error":
            descriptor.key_slot = self.bad_slot(tenant, group)
        source = self.make_source(descriptor, error == "auth_fail")
        in_place = rng.random() < group.get("in_place", 0.0) and error is None
        self.place_streams(descriptor, group, source, in_place, error)
        if "empty_tables" in group and not descriptor.length and not in_place and error is None:
            self.empty_tables(descriptor, group["empty_tables"])
        if "unused_fields" in group and rng.random() < group["unused_fields"]:
            self.fill_unused(descriptor)
        if error in ("read_error", "write_error"):
            self.inject_bus_error(descriptor, error, group)
        elif error == "sgl_read_error":
            self.inject_table_error(descriptor, group)
        return descriptor

    def empty_tables(self, descriptor, probability):
        """An SGL bit with a count of zero on a side of a job of zero LENGTH. The side's stream may still
        hold GCM additional data or a tag."""
        for side in ("src", "dst"):
            if getattr(descriptor, f"{side}_sgl") or self.rng.random() >= probability:
                continue
            setattr(descriptor, f"{side}_sgl", True)
            setattr(descriptor, f"{side}_count", 0)
            setattr(descriptor, side, self.allocator.take(16, align=16))

    def fill_unused(self, descriptor):
        """Random values in the descriptor fields that the job's mode does not use and in its reserved
        bytes, which the engine must ignore."""
        rng = self.rng
        if descriptor.mode != Mode.GCM:
            descriptor.tag_length = rng.randint(0, 31)
        if descriptor.mode != Mode.XTS:
            descriptor.data_unit = rng.randint(0, 3)
        if not descriptor.src_sgl:
            descriptor.src_count = rng.randint(0, 0xFFFF)
        if not descriptor.dst_sgl:
            descriptor.dst_count = rng.randint(0, 0xFFFF)
        for side in ("src", "dst"):
            if getattr(descriptor, f"{side}_sgl"):
                table = getattr(descriptor, side)
                for entry in range(getattr(descriptor, f"{side}_count")):
                    self.program.mem(table + 16 * entry + 12, rng.randbytes(4))
        self.reserved[descriptor.cookie] = {0x06: rng.randbytes(2), 0x2C: rng.randbytes(4)}

    def encoded(self, descriptor):
        data = bytearray(descriptor.encode())
        for offset, value in self.reserved.get(descriptor.cookie, {}).items():
            data[offset : offset + len(value)] = value
        return bytes(data)

    def in_turn(self, group, name):
        """The next value of a list of the group, taken in order and repeated."""
        key = (id(group), name)
        index = self.turns.get(key, 0)
        self.turns[key] = index + 1
        return group[name][index % len(group[name])]

    def rotate(self, group, name, choices):
        """Draws from choices, or takes them in turn when the group sets cycle_errors."""
        if not group.get("cycle_errors"):
            return self.rng.choice(choices)
        key = (id(group), name)
        index = self.rotation.get(key, 0)
        self.rotation[key] = index + 1
        return choices[index % len(choices)]

    def new_cookie(self):
        while True:
            cookie = self.rng.getrandbits(64)
            if cookie not in self.dst_ranges:
                self.dst_ranges[cookie] = []
                return cookie

    def make_iv(self, mode, group, length):
        rng = self.rng
        if "ivs" in group:
            iv = bytes.fromhex(self.in_turn(group, "ivs"))
            if len(iv) != 16:
                raise CaseError(f"IV {iv.hex()} is not 16 bytes")
            return iv
        if mode == Mode.CTR and "wrap_blocks" in group:
            wrap_block = self.in_turn(group, "wrap_blocks")
            if not 1 <= wrap_block < (length + 15) // 16:
                raise CaseError(f"a CTR job of {length} bytes cannot wrap at block {wrap_block}")
            return rng.randbytes(12) + ((1 << 32) - wrap_block).to_bytes(4, "big")
        if mode == Mode.CTR and "ctr_wrap" in group:
            blocks = (length + 15) // 16
            if blocks >= 2 and rng.random() < group["ctr_wrap"]:
                # block k of the job carries counter 0
                wrap_block = rng.randint(1, blocks - 1)
                return rng.randbytes(12) + ((1 << 32) - wrap_block).to_bytes(4, "big")
            return rng.randbytes(16)
        if mode == Mode.CTR and rng.random() < 0.25:
            return rng.randbytes(12) + ((1 << 32) - rng.randint(1, 8)).to_bytes(4, "big")
        return rng.randbytes(16)

    def pick_error(self, group, mode, decrypt):
        weights = group.get("errors", {})
        for kind in ERROR_KINDS:
            if kind == "auth_fail" and not (mode == Mode.GCM and decrypt):
                continue
            if self.rng.random() < weights.get(kind, 0.0):
                return kind
        for kind in EXTRA_ERROR_KINDS:
            if kind in weights and self.rng.random() < weights[kind]:
                return kind
        return None

    def break_descriptor(self, descriptor, group):
        rng = self.rng
        rules = ["mode", "sgl_empty"]
        if descriptor.mode in (Mode.ECB, Mode.CBC):
            rules.append("length")
        if descriptor.mode != Mode.GCM:
            rules.append("aad")
        if descriptor.mode == Mode.GCM:
            rules.append("tag")
        if descriptor.mode == Mode.XTS:
            rules += ["xts_short", "xts_unit", "xts_tail"]
        if "bad_rules" in group:
            rules.append("dst_sgl_empty")
            rules = [rule for rule in group["bad_rules"] if rule in rules]
            if not rules:
                raise CaseError(f"no rule of {group['bad_rules']} applies to mode {descriptor.mode.name}")
            rule = self.rotate(group, f"rule {descriptor.mode.name}", rules)
        else:
            rule = rng.choice(rules)
        if rule == "mode":
            descriptor.mode = rng.randint(5, 15)
        elif rule == "length" and "bad_lengths" in group:
            descriptor.length = self.in_turn(group, "bad_lengths")
            if descriptor.length % 16 == 0:
                raise CaseError(f"bad length {descriptor.length} is a multiple of 16")
        elif rule == "length":
            descriptor.length += rng.randint(1, 15)
        elif rule == "aad":
            descriptor.aad_length = rng.randint(1, 64)
        elif rule == "tag":
            descriptor.tag_length = rng.choice((0, 1, 2, 3, 17, 31))
        elif rule == "xts_short" and "bad_lengths" in group:
            descriptor.length = self.in_turn(group, "bad_lengths")
            if descriptor.length >= 16:
                raise CaseError(f"bad length {descriptor.length} is not below 16 for XTS")
        elif rule == "xts_short":
            descriptor.length = rng.randint(0, 15)
        elif rule == "xts_unit":
            descriptor.data_unit = 3
        elif rule == "xts_tail" and "bad_lengths" in group:
            size = regs.XTS_DATA_UNIT_BYTES[descriptor.data_unit]
            descriptor.length = self.in_turn(group, "bad_lengths")
            if not size or not 1 <= descriptor.length % size <= 15:
                raise CaseError(f"bad length {descriptor.length} leaves no unit of 1 to 15 bytes")
        elif rule == "xts_tail":
            descriptor.data_unit = rng.choice((1, 2))
            size = regs.XTS_DATA_UNIT_BYTES[descriptor.data_unit]
            descriptor.length = size * rng.randint(1, 2) + rng.randint(1, 15)
        elif rule == "dst_sgl_empty":
            descriptor.length = max(descriptor.length, 16)
            descriptor.dst_sgl = True
            descriptor.dst_count = 0
        else:
            descriptor.length = max(descriptor.length, 16)
            descriptor.src_sgl = True
            descriptor.src_count = 0

    def bad_slot(self, tenant, group):
        rng = self.rng
        if "key_errors" in group:
            kind = self.rotate(group, "key", [kind for kind in group["key_errors"] if kind in KEY_ERROR_KINDS])
            loaded = set(self.key_values) | set(self.keys)
            choices = {
                "range": [rng.randint(self.num_key_slots, 0xFFFF)],
                "empty": [slot for slot in range(self.num_key_slots) if slot not in loaded],
                "other": [slot for slot, owner in self.keys.items() if owner != tenant],
                "freed": list(self.freed),
            }[kind]
            if not choices:
                raise CaseError(f"no key slot for a {kind} key error")
            return rng.choice(choices)
        others = [slot for slot, owner in self.keys.items() if owner != tenant]
        empty = [slot for slot in range(self.num_key_slots) if slot not in self.keys]
        choices = [lambda: rng.randint(self.num_key_slots, 0xFFFF)]
        if others:
            choices.append(lambda: rng.choice(others))
        if empty:
            choices.append(lambda: rng.choice(empty))
        return rng.choice(choices)()

    def make_source(self, descriptor, corrupt_tag):
        rng = self.rng
        if descriptor.mode != Mode.GCM:
            return rng.randbytes(descriptor.src_stream_length())
        aad = rng.randbytes(descriptor.aad_length)
        payload = rng.randbytes(descriptor.length)
        if not descriptor.decrypt:
            return aad + payload
        tag_length = descriptor.tag_length
        if not 4 <= tag_length <= 16:
            return aad + payload + rng.randbytes(tag_length)
        # a decryption source carries the tag of its ciphertext, so most jobs authenticate
        slot_key = self.engine.slots[descriptor.key_slot].data_key if descriptor.key_slot in self.keys else bytes(16)
        ciphertext, tag = modes.gcm_encrypt(Sm4(slot_key), descriptor.iv[:12], aad, payload, tag_length)
        if corrupt_tag:
            position = rng.randrange(tag_length)
            tag = tag[:position] + bytes([tag[position] ^ (1 << rng.randrange(8))]) + tag[position + 1 :]
        return aad + ciphertext + tag

    def split(self, length, group, cuts=()):
        rng = self.rng
        if "sgl_sizes" in group:
            sizes = []
            while sum(sizes) < length:
                low, high = rng.choice(group["sgl_sizes"])
                sizes.append(min(rng.randint(low, high), length - sum(sizes)))
            sizes = sizes or [0]
        else:
            pieces = rng.randint(1, max(1, min(group.get("sgl_entries", 6), length or 1)))
            points = sorted(rng.randint(0, length) for _ in range(pieces - 1))
            sizes = [b - a for a, b in zip([0] + points, points + [length])]
        if cuts:
            points = [0]
            for size in sizes:
                points.append(points[-1] + size)
            points = sorted(set(points) | {cut for cut in cuts if 0 < cut < length})
            sizes = [b - a for a, b in zip(points, points[1:])] or [0]
        if rng.random() < 0.2:
            sizes.insert(rng.randrange(len(sizes) + 1), 0)
        return sizes

    def take(self, length, group, base=None):
        """A flat buffer or SGL element, crossing a page or aligned as the group asks."""
        cross = "page_cross" in group and self.rng.random() < group["page_cross"]
        return self.region(base).take(length, group.get("buffer_align", 1), cross)

    def region(self, base):
        """The shared data allocator, or one of its own for a group's region of memory."""
        if base is None:
            return self.allocator
        if base not in self.regions:
            self.regions[base] = Allocator(self.rng, (base,))
        return self.regions[base]

    def place_streams(self, descriptor, group, source, in_place, error=None):
        rng = self.rng
        src_length = len(source)
        dst_length = descriptor.dst_stream_length()
        use_src_sgl = rng.random() < group.get("src_sgl", 0.0) and not in_place
        use_dst_sgl = rng.random() < group.get("dst_sgl", 0.0) and not in_place
        short_side = None
        if error in ("sgl_read_error", "sgl_short"):
            # the failure needs a table on one side
            side = self.rotate(group, error, ["src", "dst"])
            use_src_sgl |= side == "src"
            use_dst_sgl |= side == "dst"
            if error == "sgl_short":
                short_side = side
            descriptor.error_side = side
        if descriptor.src_sgl:
            use_src_sgl = False
        reads = self.read_ranges.setdefault(descriptor.cookie, [])
        if use_src_sgl:
            descriptor.src_sgl = True
            sizes = self.split(src_length, group, self.stream_cuts(descriptor, group, "src"))
            descriptor.src, descriptor.src_count, segments = self.place_sgl(source, sizes, group, short_side == "src")
            reads += segments + [(descriptor.src, 16 * descriptor.src_count)]
        elif not descriptor.src_sgl:
            descriptor.src = self.take(src_length, group)
            self.program.mem(descriptor.src, source)
            reads.append((descriptor.src, src_length))
        if in_place:
            shift = descriptor.aad_length if descriptor.mode == Mode.GCM else 0
            descriptor.dst = descriptor.src + shift
            self.dst_ranges[descriptor.cookie] = [(descriptor.dst, dst_length)]
            return
        if descriptor.dst_sgl:
            self.dst_ranges[descriptor.cookie] = []
        elif use_dst_sgl:
            descriptor.dst_sgl = True
            garbage = rng.randbytes(dst_length)
            sizes = self.split(dst_length, group, self.stream_cuts(descriptor, group, "dst"))
            descriptor.dst, descriptor.dst_count, segments = self.place_sgl(
                garbage, sizes, group, short_side == "dst", group.get("dst_base"), group.get("dst_table_base")
            )
            self.dst_ranges[descriptor.cookie] = segments
            reads.append((descriptor.dst, 16 * descriptor.dst_count))
        else:
            descriptor.dst = self.take(dst_length, group, group.get("dst_base"))
            self.program.mem(descriptor.dst, rng.randbytes(dst_length))
            self.dst_ranges[descriptor.cookie] = [(descriptor.dst, dst_length)]

    def stream_cuts(self, descriptor, group, side):
        """Stream offsets that the group wants on an SGL element boundary."""
        cuts = []
        gcm = descriptor.mode == Mode.GCM
        payload = descriptor.aad_length if gcm and side == "src" else 0
        for name in group.get("cuts", []):
            if name == "tail" and descriptor.length % 16:
                cuts.append(payload + descriptor.length - descriptor.length % 16)
            elif name == "aad" and gcm and side == "src":
                cuts.append(descriptor.aad_length)
            elif name == "tag" and gcm and descriptor.decrypt == (side == "src") and descriptor.tag_length >= 2:
                start = payload + descriptor.length
                cuts += [start, start + self.rng.randint(1, descriptor.tag_length - 1)]
            elif name not in ("tail", "aad", "tag"):
                raise CaseError(f"unknown cut {name}")
        return cuts

    def place_sgl(self, data, sizes, group=None, short=False, base=None, table_base=None):
        group = group or {}
        if short:
            # the table ends one to all bytes of its last element before the stream does
            last = max(index for index, size in enumerate(sizes) if size)
            sizes = list(sizes)
            sizes[last] -= self.rng.randint(1, sizes[last])
        entries = []
        position = 0
        for size in sizes:
            address = self.take(size, group, base)
            if size:
                self.program.mem(address, data[position : position + size])
            entries.append((address, size))
            position += size
        if self.rng.random() < 0.2 and not short:
            entries.append((self.allocator.take(16), 16))
        table = self.region(table_base).take(16 * len(entries), align=16)
        self.program.mem(table, encode_sgl(entries))
        return table, len(entries), [(a, n) for a, n in entries[: len(sizes)] if n]

    def pick_response(self, group, kind):
        if group.get("cycle_errors"):
            # table errors also alternate between the two tables, so each response meets each table
            responses = [RESP_SLVERR, RESP_SLVERR, RESP_DECERR, RESP_DECERR] if kind == "table" else [RESP_SLVERR, RESP_DECERR]
            return self.rotate(group, f"response {kind}", responses)
        return self.rng.choice((RESP_SLVERR, RESP_DECERR))

    def inject_bus_error(self, descriptor, kind, group=None):
        rng = self.rng
        response = self.pick_response(group or {}, kind)
        if kind == "read_error":
            address, length, sgl = descriptor.src, descriptor.src_stream_length(), descriptor.src_sgl
        else:
            address, length, sgl = descriptor.dst, descriptor.dst_stream_length(), descriptor.dst_sgl
        if not length:
            return
        if sgl:
            raw = self.engine.memory.read(address, 16)
            address = int.from_bytes(raw[:8], "little")
            length = min(int.from_bytes(raw[8:12], "little"), length)
            if not length:
                return
        target = address + rng.randrange(length)
        self.program.err(target, target + 1, response)

    def inject_table_error(self, descriptor, group):
        """An error response on the first entry of the source or destination SGL table."""
        response = self.pick_response(group, "table")
        table = descriptor.src if descriptor.error_side == "src" else descriptor.dst
        target = table + self.rng.randrange(16)
        self.program.err(target, target + 1, response)

    # final checks

    def finish(self):
        p = self.program
        memory = self.engine.expected_memory()
        p.comment("final state")
        p.csr_poll(regs.REG_STATUS, 0x1, 20000)
        for queue in sorted(self.queue_config):
            p.csr_r(queue_register(queue, regs.Q_STATUS), 0x7)
            p.csr_r(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF)
            p.csr_r(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF)
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_r(regs.REG_QUEUE_ERROR_HI)
        if not self.case.get("log_refusals", False):
            p.csr_r(regs.REG_LOG_STATUS, 0x1F)
        for queue in sorted(self.queue_config):
            level = self.engine.queue_irq(queue)
            if level is not None:
                p.emit("irq", queue, int(level))
        p.emit("irq", 64, int(self.engine.err_irq()))
        # only the last completion written to a ring entry is still in memory at the end
        final = {record.address: record for record in self.engine.completions}
        for address in sorted(final):
            self.expect_completion(memory, final[address])
        allowed = list(self.cq_ranges)
        for job in self.engine.jobs:
            ranges = self.dst_ranges.get(job.descriptor.cookie, [])
            for address, length in ranges:
                p.expect_memory(memory, address, length)
            for address, images in job.dst_alternatives:
                for offset in range(0, len(images[0]), LINE_BYTES):
                    pieces = [hex_bytes(image[offset : offset + LINE_BYTES]) for image in images]
                    p.emit("expect_any", f"{address + offset:x}", *pieces)
            if job.admitted:
                allowed += ranges
        for address, length in allowed:
            if length:
                p.emit("allow", f"{address:x}", f"{address + length:x}")
        if self.engine.hazards:
            raise CaseError(f"the case makes {len(self.engine.hazards)} overlapping accesses")
        p.emit("end")

    def expect_completion(self, memory, record):
        p = self.program
        if not record.defined:
            return
        if record.maybe_unwritten:
            # written before the tenant reset took effect, or never
            if record.previous is not None:
                images = list(dict.fromkeys([record.previous] + [entry.encode() for entry in record.alternatives]))
                p.emit("expect_any" if len(images) > 1 else "expect", f"{record.address:x}", *map(hex_bytes, images))
            return
        first = record.alternatives[0].encode()
        if len(record.alternatives) == 1:
            p.expect_memory(memory, record.address, 16)
            return
        p.emit("expect", f"{record.address:x}", hex_bytes(first[:8]))
        p.emit("expect", f"{record.address + 10:x}", hex_bytes(first[10:]))
        statuses = [entry.encode()[8:10] for entry in record.alternatives]
        p.emit("expect_any", f"{record.address + 8:x}", *(hex_bytes(status) for status in statuses))


def generate(case, seed=None):
    return Generator(case, seed).run()


def main(argv=None, generator=Generator, description="Turn a case file into a top-level test program."):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("case")
    parser.add_argument("-o", "--output", default="-")
    parser.add_argument("--seed", type=int)
    args = parser.parse_args(argv)
    with open(args.case, "rb") as handle:
        case = tomllib.load(handle)
    try:
        text = generator(case, args.seed).run()
    except CaseError as error:
        print(f"{args.case}: {error}", file=sys.stderr)
        return 1
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
