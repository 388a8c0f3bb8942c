from dataclasses import dataclass, field

from . import modes
from .interface import (
    COMPLETION_BYTES,
    DESCRIPTOR_BYTES,
    ENGINE_ID,
    LOG_ENTRIES,
    NUM_TENANTS,
    SGL_ENTRY_BYTES,
    XTS_DATA_UNIT_BYTES,
    Completion,
    Descriptor,
    KeyCommand,
    KeyResult,
    LogCode,
    Mode,
    SlotState,
    Status,
)
from . import interface as regs
from .memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR, Memory, overlaps
from .sm4 import Sm4

MAX_DESCRIPTORS_PER_READ = 4
PAGE_BYTES = 4096
MAX_COMPLETIONS_PER_WRITE = 16
# builds of the testbench keep these parameters at their defaults
NUM_JOBS = 256
CACHE_ENTRIES = 16
LANDING_BYTES_PER_PIPE = 21504

READ_STATUS = {RESP_SLVERR: Status.READ_SLVERR, RESP_DECERR: Status.READ_DECERR}
WRITE_STATUS = {RESP_SLVERR: Status.WRITE_SLVERR, RESP_DECERR: Status.WRITE_DECERR}


class NotModelled(Exception):
    """Raised for a request whose outcome depends on timing the model does not follow."""


@dataclass
class KeySlot:
    state: int = SlotState.EMPTY
    owner: int = 0
    data_key: bytes = bytes(16)
    tweak_key: bytes = bytes(16)


@dataclass
class StreamMap:
    segments: list = field(default_factory=list)
    table_reads: list = field(default_factory=list)
    short: bool = False


@dataclass
class Job:
    queue: int
    index: int
    descriptor: Descriptor
    statuses: frozenset
    sq_head: int
    key_slot: int = -1
    src: StreamMap = field(default_factory=StreamMap)
    dst: StreamMap = field(default_factory=StreamMap)
    output: bytes = None
    completion: object = None
    descriptor_range: tuple = None
    admitted: bool = False
    dst_before: list = None
    dst_alternatives: list = field(default_factory=list)


@dataclass
class CompletionRecord:
    """One completion entry the engine writes. Each alternative is a Completion that may appear."""

    queue: int
    cq_index: int
    address: int
    alternatives: list
    defined: bool = True
    previous: bytes = None
    maybe_unwritten: bool = False


@dataclass
class QueueState:
    sq_base: int = 0
    cq_base: int = 0
    sq_log2: int = 1
    cq_log2: int = 1
    tenant: int = 0
    weight: int = 1
    enabled: bool = False
    irq_enable: bool = False
    sq_tail: int = 0
    sq_head: int = 0
    cq_head: int = 0
    cq_tail: int = 0
    phase: int = 1
    error: bool = False
    aborting: bool = False
    pointers_known: bool = True
    irq_coal: int = 0
    irq_pending: bool = False
    irq_count: int = 0
    irq_uncertain: bool = False
    pending: list = field(default_factory=list)

    @property
    def sq_size(self):
        return 1 << self.sq_log2

    @property
    def cq_size(self):
        return 1 << self.cq_log2

    def idle(self):
        return not self.pending


class Engine:
    """Job-level model of the engine, driven through the host and key port registers.

    Requests take effect at once and the engine is idle between requests unless a
    completion ring is full, so the model answers register reads as the hardware
    does once it has gone quiet.
    """

    def __init__(self, num_queues=64, num_key_slots=1024, num_pipes=2, memory=None):
        self.num_queues = num_queues
        self.num_key_slots = num_key_slots
        self.num_pipes = num_pipes
        self.memory = memory if memory is not None else Memory()
        self.queues = [QueueState() for _ in range(num_queues)]
        self.tenants = [self._tenant_reset_values() for _ in range(NUM_TENANTS)]
        self.slots = [KeySlot() for _ in range(num_key_slots)]
        self.engine_enable = False
        self.irq_status = 0
        self.irq_enable = 0
        self.inline_cfg = 0
        self.log = []
        self.log_overflow = False
        self.key_staging = [0] * 8
        self.key_slot = 0
        self.key_owner = 0
        self.key_result = KeyResult.OK
        self.jobs = []
        self.completions = []
        self.hazards = []
        self._clear_window()
        self.treset_done = 0
        self.key_result_choices = None
        self._frees = {}
        self._unadmitted = []

    # memory

    def load(self, address, data):
        self.memory.write(address, data)

    def quiesce(self):
        """Mark a point where every earlier request has finished on the bus."""
        self._clear_window()
        self._unadmitted = []
        self._settle_frees()

    def mark_admitted(self):
        """Mark a point where every descriptor fetched so far has passed its key check."""
        self._unadmitted = []

    def reset(self):
        """i_rst_n low. Registers and key slots return to their reset values and memory stays.

        Jobs since the last quiet point stop at a point the model does not follow, so their
        destinations and completion entries become undefined.
        """
        for job in self._window + [job for queue in self.queues for job in queue.pending]:
            for address, length in job.dst.segments:
                self.memory.mark_undefined(address, length)
            if job.completion is not None:
                job.completion.defined = False
                self.memory.mark_undefined(job.completion.address, COMPLETION_BYTES)
        self.queues = [QueueState() for _ in range(self.num_queues)]
        self.tenants = [self._tenant_reset_values() for _ in range(NUM_TENANTS)]
        self.slots = [KeySlot() for _ in range(self.num_key_slots)]
        self.engine_enable = False
        self.irq_status = 0
        self.irq_enable = 0
        self.inline_cfg = 0
        self.log = []
        self.log_overflow = False
        self.key_staging = [0] * 8
        self.key_slot = 0
        self.key_owner = 0
        self.key_result = KeyResult.OK
        self._clear_window()
        self.treset_done = 0
        self.key_result_choices = None
        self._frees = {}
        self._unadmitted = []

    def _tenant_reset_values(self):
        # every cap but the pipeline's resets to three quarters of its pool, at least 1
        return {
            regs.T_WEIGHT: 1,
            regs.T_CAP_PIPE_SLOTS: 0,
            regs.T_CAP_READ_TAGS: 48,
            regs.T_CAP_BUF_BYTES: self.num_pipes * LANDING_BYTES_PER_PIPE,
            regs.T_CAP_JOBS: max(3 * (NUM_JOBS - self.num_queues) // 4, 1),
            regs.T_CAP_CACHE: 3 * CACHE_ENTRIES // 4,
        }

    def expected_memory(self):
        """Memory as the engine leaves it, with the destinations of unfinished jobs undefined."""
        memory = self.memory.copy()
        for queue in self.queues:
            for job in queue.pending:
                for address, length in job.dst.segments:
                    memory.mark_undefined(address, length)
        return memory

    # log and interrupts

    def _log_event(self, code, queue, detail=None):
        if code in (LogCode.DESC_READ, LogCode.CMPL_WRITE):
            self.irq_status |= regs.IRQ_QUEUE_ERROR
        elif code == LogCode.CFG_IGNORED:
            self.irq_status |= regs.IRQ_CFG_IGNORED
        if len(self.log) >= LOG_ENTRIES:
            self.log_overflow = True
            self.irq_status |= regs.IRQ_LOG_OVERFLOW
            return
        self.log.append((code, queue, detail))

    def unexpected_response(self, write, axi_id):
        """An R beat (or with write a B response) whose ID has nothing outstanding. The entry
        gives no queue, so the queue field of LOG_POP is not compared."""
        self.irq_status |= regs.IRQ_UNEXPECTED_ID
        self._log_event(LogCode.UNEXPECTED_B if write else LogCode.UNEXPECTED_R, None, axi_id)

    def err_irq(self):
        return bool(self.irq_status & self.irq_enable)

    def queue_irq(self, queue):
        state = self.queues[queue]
        if not state.irq_enable:
            return False
        if state.irq_uncertain and not state.irq_pending:
            return None
        return state.irq_pending

    def _count_completion(self, state):
        if not state.enabled:
            return
        threshold = (state.irq_coal & 0xFF) or 1
        state.irq_count += 1
        if state.irq_count >= threshold:
            state.irq_pending = True
            state.irq_count = 0
        elif state.irq_coal >> 16:
            state.irq_uncertain = True

    def settle_irq_timer(self, queue, expired):
        """The caller's word on the coalescing timer of a queue that no abort or tenant reset touched:
        whether IRQ_COAL[31:16] cycles have run since its first uncounted completion."""
        state = self.queues[queue]
        if not state.irq_coal >> 16 or not state.irq_count:
            return
        if expired:
            state.irq_pending = True
            state.irq_count = 0
        state.irq_uncertain = False

    # host port

    def write_host(self, address, data, strobe=0xF):
        """Write a host register. Returns the AXI response."""
        target = self._decode_host(address)
        if target is None:
            return RESP_SLVERR
        kind, index, offset = target
        old = self._read_host_raw(kind, index, offset) or 0
        if isinstance(old, tuple):
            old = old[0]
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        merged = (old & ~mask) | (data & mask)
        if kind == "global":
            self._write_global(offset, merged, data & mask)
        elif kind == "queue":
            self._write_queue(index, offset, merged, data & mask)
        else:
            self._write_tenant(index, offset, merged, data & mask)
        return RESP_OKAY

    def read_host(self, address):
        """Read a host register. Returns (value, mask, response); mask covers the bits the model knows."""
        target = self._decode_host(address)
        if target is None:
            return 0, 0xFFFFFFFF, RESP_SLVERR
        kind, index, offset = target
        value = self._read_host_raw(kind, index, offset)
        mask = 0xFFFFFFFF
        if value is None:
            value, mask = 0, 0
        elif isinstance(value, tuple):
            value, mask = value
        if kind == "global" and offset == regs.REG_LOG_STATUS:
            self.log_overflow = False
        elif kind == "global" and offset == regs.REG_LOG_POP and self.log:
            code, queue, detail = self.log.pop(0)
            if detail is None:
                value, mask = code | queue << 8, 0xFFFF
            if queue is None:
                mask &= ~0xFF00
        return value, mask, RESP_OKAY

    def _decode_host(self, address):
        if address & 3:
            return None
        if address <= regs.REG_INLINE_STATUS:
            return "global", 0, address
        if regs.QUEUE_BASE <= address < regs.QUEUE_BASE + regs.QUEUE_STRIDE * self.num_queues:
            index, offset = divmod(address - regs.QUEUE_BASE, regs.QUEUE_STRIDE)
            if offset <= regs.Q_IRQ_STATUS:
                return "queue", index, offset
            return None
        if regs.TENANT_BASE <= address < regs.TENANT_BASE + regs.TENANT_STRIDE * NUM_TENANTS:
            index, offset = divmod(address - regs.TENANT_BASE, regs.TENANT_STRIDE)
            if offset <= regs.T_RESET:
                return "tenant", index, offset
        return None

    def _idle(self):
        return all(queue.idle() for queue in self.queues)

    def _read_host_raw(self, kind, index, offset):
        if kind == "global":
            return self._read_global(offset)
        if kind == "queue":
            return self._read_queue(index, offset)
        if offset == regs.T_RESET:
            return 0
        return self.tenants[index].get(offset, 0)

    def _read_global(self, offset):
        if offset == regs.REG_ID:
            return ENGINE_ID
        if offset == regs.REG_PARAMS:
            return self.num_queues | self.num_pipes << 8 | self.num_key_slots << 16
        if offset == regs.REG_CTRL:
            return int(self.engine_enable)
        if offset == regs.REG_STATUS:
            return int(self._idle())
        if offset == regs.REG_IRQ_STATUS:
            return self.irq_status
        if offset == regs.REG_IRQ_ENABLE:
            return self.irq_enable
        if offset == regs.REG_LOG_STATUS:
            return len(self.log) | int(self.log_overflow) << 8
        if offset == regs.REG_LOG_POP:
            if not self.log:
                return 0
            code, queue, detail = self.log[0]
            return code | (queue or 0) << 8 | (detail or 0) << 16
        if offset in (regs.REG_QUEUE_ERROR_LO, regs.REG_QUEUE_ERROR_HI):
            first = 0 if offset == regs.REG_QUEUE_ERROR_LO else 32
            value = 0
            for bit in range(32):
                queue = first + bit
                if queue < self.num_queues and self.queues[queue].error:
                    value |= 1 << bit
            return value
        if offset == regs.REG_TRESET_DONE:
            return self.treset_done
        if offset == regs.REG_INLINE_CFG:
            return self.inline_cfg
        if offset == regs.REG_INLINE_STATUS:
            return 1
        return 0

    def _write_global(self, offset, value, written):
        if offset == regs.REG_CTRL:
            self.engine_enable = bool(value & 1)
            if self.engine_enable:
                for queue in range(self.num_queues):
                    self._fetch(queue)
        elif offset == regs.REG_IRQ_STATUS:
            self.irq_status &= ~written
        elif offset == regs.REG_TRESET_DONE:
            self.treset_done &= ~written
        elif offset == regs.REG_IRQ_ENABLE:
            self.irq_enable = value & 0x1F
        elif offset == regs.REG_INLINE_CFG:
            self.inline_cfg = value & 0x000F00FF

    def _read_queue(self, queue, offset):
        state = self.queues[queue]
        if offset == regs.Q_SQ_BASE_LO:
            return state.sq_base & 0xFFFFFF00
        if offset == regs.Q_SQ_BASE_HI:
            return state.sq_base >> 32
        if offset == regs.Q_CQ_BASE_LO:
            return state.cq_base & 0xFFFFFF00
        if offset == regs.Q_CQ_BASE_HI:
            return state.cq_base >> 32
        if offset == regs.Q_RING_SIZE:
            return state.sq_log2 | state.cq_log2 << 8
        if offset == regs.Q_TENANT:
            return state.tenant
        if offset == regs.Q_WEIGHT:
            return state.weight
        if offset == regs.Q_CTRL:
            value = int(state.enabled) | int(state.irq_enable) << 1 | int(state.aborting) * regs.Q_CTRL_ABORT
            # ENABLE drops at a point of the abort the model does not follow
            return (value, 0xFFFFFFFF & ~regs.Q_CTRL_ENABLE) if state.aborting else value
        if offset == regs.Q_STATUS:
            value = (
                int(state.enabled) * regs.Q_STATUS_ENABLED
                | int(state.idle()) * regs.Q_STATUS_IDLE
                | int(state.error) * regs.Q_STATUS_ERROR
                | int(state.aborting) * regs.Q_STATUS_ABORTING
            )
            return (value, 0xFFFFFFFF & ~regs.Q_STATUS_ENABLED) if state.aborting else value
        if offset == regs.Q_SQ_TAIL:
            return state.sq_tail
        if offset in (regs.Q_SQ_HEAD, regs.Q_CQ_TAIL):
            if not state.pointers_known:
                return None
            if offset == regs.Q_SQ_HEAD:
                return None if state.pending else state.sq_head
            return state.cq_tail
        if offset == regs.Q_CQ_HEAD:
            return state.cq_head
        if offset == regs.Q_IRQ_COAL:
            return state.irq_coal
        if offset == regs.Q_IRQ_STATUS:
            if state.irq_uncertain and not state.irq_pending:
                return None
            return int(state.irq_pending)
        return 0

    def _write_queue(self, queue, offset, value, written):
        state = self.queues[queue]
        if offset in (
            regs.Q_SQ_BASE_LO,
            regs.Q_SQ_BASE_HI,
            regs.Q_CQ_BASE_LO,
            regs.Q_CQ_BASE_HI,
            regs.Q_RING_SIZE,
            regs.Q_TENANT,
        ):
            if state.enabled or not state.idle():
                self._log_event(LogCode.CFG_IGNORED, queue, offset)
                return
            if offset == regs.Q_SQ_BASE_LO:
                state.sq_base = (state.sq_base & ~0xFFFFFFFF) | (value & 0xFFFFFF00)
            elif offset == regs.Q_SQ_BASE_HI:
                state.sq_base = (state.sq_base & 0xFFFFFFFF) | value << 32
            elif offset == regs.Q_CQ_BASE_LO:
                state.cq_base = (state.cq_base & ~0xFFFFFFFF) | (value & 0xFFFFFF00)
            elif offset == regs.Q_CQ_BASE_HI:
                state.cq_base = (state.cq_base & 0xFFFFFFFF) | value << 32
            elif offset == regs.Q_RING_SIZE:
                sq_log2, cq_log2 = value & 0xF, value >> 8 & 0xF
                if not sq_log2 or not cq_log2:
                    raise NotModelled("ring sizes are 1 to 15")
                state.sq_log2, state.cq_log2 = sq_log2, cq_log2
            else:
                state.tenant = value & 0xF
        elif offset == regs.Q_WEIGHT:
            state.weight = value & 0xFF
        elif offset == regs.Q_CTRL:
            self._write_queue_ctrl(queue, value)
        elif offset == regs.Q_SQ_TAIL:
            state.sq_tail = (value & 0xFFFF) % state.sq_size
            self._fetch(queue)
        elif offset == regs.Q_CQ_HEAD:
            state.cq_head = (value & 0xFFFF) % state.cq_size
            self._post_completions(queue)
            self._fetch(queue)
        elif offset == regs.Q_IRQ_COAL:
            state.irq_coal = value & 0xFFFF00FF
        elif offset == regs.Q_IRQ_STATUS:
            if written & 1:
                state.irq_pending = False

    def _write_queue_ctrl(self, queue, value):
        state = self.queues[queue]
        if value & regs.Q_CTRL_ABORT:
            state.irq_enable = bool(value & regs.Q_CTRL_IRQ_ENABLE)
            self._abort(queue)
            return
        enable = bool(value & regs.Q_CTRL_ENABLE)
        if enable and not state.enabled:
            if not state.idle():
                self._log_event(LogCode.CFG_IGNORED, queue, regs.Q_CTRL)
                return
            state.enabled = True
            state.sq_head = state.sq_tail = state.cq_head = state.cq_tail = 0
            state.phase = 1
            state.error = False
            state.pointers_known = True
        elif not enable:
            state.enabled = False
        state.irq_enable = bool(value & regs.Q_CTRL_IRQ_ENABLE)
        self._fetch(queue)

    def _write_tenant(self, tenant, offset, value, written):
        if offset == regs.T_RESET:
            if written & 1:
                self._tenant_reset(tenant)
            return
        widths = {
            regs.T_WEIGHT: 0xFF,
            regs.T_CAP_PIPE_SLOTS: 0xFF,
            regs.T_CAP_READ_TAGS: 0x7F,
            regs.T_CAP_BUF_BYTES: 0xFFFFF,
            regs.T_CAP_JOBS: 0x1FF,
            regs.T_CAP_CACHE: 0x1F,
        }
        self.tenants[tenant][offset] = value & widths[offset]

    # key port

    def write_key(self, address, data, strobe=0xF):
        """Write a key port register with byte strobes. Returns the AXI response."""
        if self.key_response(address) != RESP_OKAY:
            return RESP_SLVERR
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        data &= mask
        if regs.KEY_DATA <= address < regs.KEY_SLOT:
            index = address // 4
            self.key_staging[index] = (self.key_staging[index] & ~mask | data) & 0xFFFFFFFF
        elif address == regs.KEY_SLOT:
            self.key_slot = (self.key_slot & ~mask | data) & 0x3FF
        elif address == regs.KEY_OWNER:
            self.key_owner = (self.key_owner & ~mask | data) & 0xF
        elif address == regs.KEY_CMD:
            if not strobe & 1:
                raise NotModelled("a KEY_CMD write without the byte of its command field")
            self._key_command(data & 0x3)
            self.key_staging = [0] * 8
        return RESP_OKAY

    def key_response(self, address):
        """AXI response of a key port access, SLVERR outside the map."""
        if address & 3 or address > regs.KEY_PARAMS:
            return RESP_SLVERR
        return RESP_OKAY

    def read_key(self, address):
        if address == regs.KEY_SLOT:
            return self.key_slot
        if address == regs.KEY_OWNER:
            return self.key_owner
        if address == regs.KEY_STATUS:
            return int(self._key_busy()) | self.key_result << 8
        if address == regs.KEY_SLOT_STATE:
            if self.key_slot >= self.num_key_slots:
                return 0
            slot = self.slots[self.key_slot]
            return slot.state | slot.owner << 4
        if address == regs.KEY_PARAMS:
            return self.num_key_slots
        return 0

    def read_key_known(self, address):
        """Mask of the bits of a key port read that the model can vouch for."""
        running = any(not free["held"] for free in self._frees.values())
        if address == regs.KEY_STATUS:
            mask = 0xFFFFFFFF
            if running:
                mask &= ~0xF01
            for bit in range(4):
                if self.key_result_choices and len({choice >> bit & 1 for choice in self.key_result_choices}) > 1:
                    mask &= ~(1 << (8 + bit))
            return mask
        if address == regs.KEY_SLOT_STATE:
            free = self._frees.get(self.key_slot)
            if free is not None and not free["held"]:
                return 0xFFFFFF00
        return 0xFFFFFFFF

    def hold_free(self, slot):
        """The caller vouches that a job admitted with the slot is still in the table, so its FREE runs."""
        free = self._frees.get(slot)
        if free is None:
            raise NotModelled(f"no FREE of slot {slot} is running")
        free["held"] = True
        self.slots[slot] = free["slot"]

    def settle_key(self):
        """KEY_STATUS.BUSY was polled low, so every FREE has completed."""
        self._settle_frees()
        if self._key_busy():
            raise NotModelled("a FREE waits for jobs that wait for completion ring space")

    def _settle_frees(self):
        for free in self._frees.values():
            free["held"] = False
        self._finish_frees()
        self._frees = {
            number: free for number, free in self._frees.items() if self.slots[number].state == SlotState.FREEING
        }

    def _key_busy(self):
        return any(slot.state == SlotState.FREEING for slot in self.slots)

    def _key_command(self, command):
        if any(not free["held"] for free in self._frees.values()):
            raise NotModelled("a key command before KEY_STATUS.BUSY was polled low after a FREE")
        previous = self.key_result
        self.key_result_choices = None
        if self._key_busy():
            self.key_result = KeyResult.BUSY
            if self._frees:
                # a command refused with BUSY is the last command, also once the FREE completes
                freeing = self.key_slot < self.num_key_slots and self.slots[self.key_slot].state == SlotState.FREEING
                if command == KeyCommand.LOAD and freeing:
                    self.key_result_choices = {KeyResult.BUSY, KeyResult.OCCUPIED}
            return
        if command not in (KeyCommand.LOAD, KeyCommand.FREE):
            self.key_result = KeyResult.BAD_CMD
            return
        if self.key_slot >= self.num_key_slots:
            self.key_result = KeyResult.RANGE
            return
        slot = self.slots[self.key_slot]
        if command == KeyCommand.LOAD:
            if slot.state != SlotState.EMPTY:
                self.key_result = KeyResult.OCCUPIED
                return
            key = b"".join(word.to_bytes(4, "big") for word in self.key_staging)
            slot.data_key, slot.tweak_key = key[:16], key[16:]
            slot.owner = self.key_owner
            slot.state = SlotState.VALID
            self.key_result = KeyResult.OK
            return
        if slot.state == SlotState.EMPTY:
            self.key_result = KeyResult.EMPTY
            return
        slot.state = SlotState.FREEING
        self.key_result = KeyResult.OK
        # the result field may keep the last result until the FREE completes
        self.key_result_choices = {previous, KeyResult.OK}
        self._frees[self.key_slot] = {"held": False, "slot": slot}
        self._race_free(self.key_slot)
        self._finish_frees()

    def _race_free(self, number):
        # a descriptor fetched since the last admission point may pass its key check before the FREE or after
        for job in self._unadmitted:
            if job.key_slot != number or Status.KEY_ERROR in job.statuses:
                continue
            if job.output is not None and job.dst_before is not None:
                position = 0
                for (address, length), before in zip(job.dst.segments, job.dst_before):
                    job.dst_alternatives.append((address, [before, job.output[position : position + length]]))
                    position += length
            for address, length in job.dst.segments:
                self.memory.mark_undefined(address, length)
            self._add_status(job, Status.KEY_ERROR)

    def _finish_frees(self):
        in_use = {job.key_slot for queue in self.queues for job in queue.pending}
        in_use |= {number for number, free in self._frees.items() if free["held"]}
        for number, slot in enumerate(self.slots):
            if slot.state == SlotState.FREEING and number not in in_use:
                self.slots[number] = KeySlot()

    # descriptor fetch

    def _fetch(self, queue):
        state = self.queues[queue]
        while self.engine_enable and state.enabled and not state.error and state.sq_head != state.sq_tail:
            index = state.sq_head
            address = state.sq_base + DESCRIPTOR_BYTES * index
            if self.memory.access_responses(address, DESCRIPTOR_BYTES):
                self._descriptor_read_error(queue, index)
                return
            descriptor = Descriptor.decode(self.memory.read(address, DESCRIPTOR_BYTES))
            state.sq_head = (index + 1) % state.sq_size
            job = self._execute(queue, index, descriptor)
            job.sq_head = state.sq_head
            job.descriptor_range = (address, address + DESCRIPTOR_BYTES)
            self._check_hazards(job)
            self._enter_window(job)
            self._unadmitted.append(job)
            state.pending.append(job)
            self.jobs.append(job)
            self._post_completions(queue)

    def _descriptor_read_error(self, queue, index):
        # Descriptors are read several to a burst, so the ones just before the failed one may
        # be lost with it, and completions since the last quiet point may not be written.
        state = self.queues[queue]
        state.error = True
        state.pointers_known = False
        self._log_event(LogCode.DESC_READ, queue)
        page = (state.sq_base + DESCRIPTOR_BYTES * index) // PAGE_BYTES
        for job in self._window_jobs(queue):
            if job.completion is not None:
                job.completion.defined = False
                self.memory.mark_undefined(job.completion.address, COMPLETION_BYTES)
            same_read = (index - job.index) % state.sq_size < MAX_DESCRIPTORS_PER_READ and (
                state.sq_base + DESCRIPTOR_BYTES * job.index
            ) // PAGE_BYTES == page
            if same_read or job in state.pending:
                for address, length in job.dst.segments:
                    self.memory.mark_undefined(address, length)
        state.pending.clear()
        self._fetched_ahead(queue, (index + 1) % state.sq_size)
        self._finish_frees()

    def _window_jobs(self, queue):
        return [job for job in self._window if job.queue == queue]

    # job execution

    def _precheck(self, queue, descriptor):
        mode = descriptor.mode
        if mode > Mode.XTS:
            return Status.BAD_DESCRIPTOR
        if mode in (Mode.ECB, Mode.CBC) and descriptor.length % 16:
            return Status.BAD_DESCRIPTOR
        if descriptor.aad_length and mode != Mode.GCM:
            return Status.BAD_DESCRIPTOR
        if mode == Mode.GCM and not 4 <= descriptor.tag_length <= 16:
            return Status.BAD_DESCRIPTOR
        if mode == Mode.XTS:
            if descriptor.length < 16 or descriptor.data_unit == 3:
                return Status.BAD_DESCRIPTOR
            unit = XTS_DATA_UNIT_BYTES[descriptor.data_unit]
            if unit and 1 <= descriptor.length % unit <= 15:
                return Status.BAD_DESCRIPTOR
        if descriptor.src_sgl and not descriptor.src_count and descriptor.src_stream_length():
            return Status.BAD_DESCRIPTOR
        if descriptor.dst_sgl and not descriptor.dst_count and descriptor.dst_stream_length():
            return Status.BAD_DESCRIPTOR
        slot_number = descriptor.key_slot
        if slot_number >= self.num_key_slots:
            return Status.KEY_ERROR
        slot = self.slots[slot_number]
        if slot.state != SlotState.VALID or slot.owner != self.queues[queue].tenant:
            return Status.KEY_ERROR
        return None

    def _map_stream(self, address, sgl, count, length):
        stream = StreamMap()
        if not sgl:
            if length:
                stream.segments.append((address, length))
            return stream
        if address & 0xF:
            raise NotModelled("SGL table not 16-byte aligned")
        remaining = length
        for entry in range(count):
            if not remaining:
                break
            entry_address = address + SGL_ENTRY_BYTES * entry
            stream.table_reads.append((entry_address, SGL_ENTRY_BYTES))
            raw = self.memory.read(entry_address, SGL_ENTRY_BYTES)
            segment_address = int.from_bytes(raw[0:8], "little")
            segment_length = min(int.from_bytes(raw[8:12], "little"), remaining)
            if segment_length:
                stream.segments.append((segment_address, segment_length))
                remaining -= segment_length
        stream.short = remaining > 0
        return stream

    def _run_failures(self, src, dst):
        failures = set()
        for stream in (src, dst):
            if stream.short:
                failures.add(Status.BAD_DESCRIPTOR)
            for address, length in stream.table_reads:
                failures |= {READ_STATUS[r] for r in self.memory.access_responses(address, length)}
        for address, length in src.segments:
            failures |= {READ_STATUS[r] for r in self.memory.access_responses(address, length)}
        for address, length in dst.segments:
            failures |= {WRITE_STATUS[r] for r in self.memory.access_responses(address, length)}
        return failures

    def _execute(self, queue, index, descriptor):
        status = self._precheck(queue, descriptor)
        job = Job(queue, index, descriptor, frozenset(), 0)
        if status is not None:
            job.statuses = frozenset({status})
            return job
        job.admitted = True
        job.key_slot = descriptor.key_slot
        job.src = self._map_stream(
            descriptor.src, descriptor.src_sgl, descriptor.src_count, descriptor.src_stream_length()
        )
        job.dst = self._map_stream(
            descriptor.dst, descriptor.dst_sgl, descriptor.dst_count, descriptor.dst_stream_length()
        )
        failures = self._run_failures(job.src, job.dst)
        if failures:
            # the first failure depends on bus timing, so any of them may be reported
            job.statuses = frozenset(failures)
            for address, length in job.dst.segments:
                self.memory.mark_undefined(address, length)
            return job
        source = b"".join(self.memory.read(address, length) for address, length in job.src.segments)
        output, authentic = self._crypt(descriptor, self.slots[descriptor.key_slot], source)
        job.output = output
        if all(self.memory.is_defined(a + i) for a, n in job.dst.segments for i in range(n)):
            job.dst_before = [self.memory.read(address, length) for address, length in job.dst.segments]
        position = 0
        for address, length in job.dst.segments:
            self.memory.write(address, output[position : position + length])
            position += length
        job.statuses = frozenset({Status.OK if authentic else Status.AUTH_FAIL})
        return job

    def _crypt(self, descriptor, slot, source):
        cipher = Sm4(slot.data_key)
        mode = descriptor.mode
        decrypt = descriptor.decrypt
        if mode == Mode.ECB:
            function = modes.ecb_decrypt if decrypt else modes.ecb_encrypt
            return function(cipher, source), True
        if mode == Mode.CBC:
            function = modes.cbc_decrypt if decrypt else modes.cbc_encrypt
            return function(cipher, descriptor.iv, source), True
        if mode == Mode.CTR:
            return modes.ctr_crypt(cipher, descriptor.iv, source), True
        if mode == Mode.GCM:
            iv = descriptor.iv[:12]
            aad = source[: descriptor.aad_length]
            payload = source[descriptor.aad_length : descriptor.aad_length + descriptor.length]
            if decrypt:
                tag = source[descriptor.aad_length + descriptor.length :]
                return modes.gcm_decrypt(cipher, iv, aad, payload, tag)
            ciphertext, tag = modes.gcm_encrypt(cipher, iv, aad, payload, descriptor.tag_length)
            return ciphertext + tag, True
        function = modes.xts_decrypt if decrypt else modes.xts_encrypt
        number = int.from_bytes(descriptor.iv, "little")
        unit = XTS_DATA_UNIT_BYTES[descriptor.data_unit]
        return function(cipher, Sm4(slot.tweak_key), number, source, unit), True

    # completions

    def _post_completions(self, queue):
        state = self.queues[queue]
        while state.pending and not state.error and (state.cq_tail + 1) % state.cq_size != state.cq_head:
            job = state.pending[0]
            address = state.cq_base + COMPLETION_BYTES * state.cq_tail
            if self.memory.access_responses(address, COMPLETION_BYTES):
                self._completion_write_error(queue, address)
                return
            alternatives = [
                Completion(job.descriptor.cookie, status, job.sq_head, queue, state.phase)
                for status in sorted(job.statuses)
            ]
            previous = None
            if all(self.memory.is_defined(address + i) for i in range(COMPLETION_BYTES)):
                previous = self.memory.read(address, COMPLETION_BYTES)
            self.memory.write(address, alternatives[0].encode())
            if len(alternatives) > 1:
                self.memory.mark_undefined(address + 8, 2)
            job.completion = CompletionRecord(queue, state.cq_tail, address, alternatives, previous=previous)
            self.completions.append(job.completion)
            self._check_completion_hazards(job)
            state.pending.pop(0)
            state.cq_tail = (state.cq_tail + 1) % state.cq_size
            if state.cq_tail == 0:
                state.phase ^= 1
            self._count_completion(state)
        if state.aborting and not state.pending:
            state.aborting = False
        self._finish_frees()

    # abort and tenant reset

    def _latest_record(self, address):
        return next((record for record in reversed(self.completions) if record.address == address), None)

    def _add_status(self, job, status):
        job.statuses = job.statuses | {status}
        record = job.completion
        if record is None or any(entry.status == status for entry in record.alternatives):
            return
        first = record.alternatives[0]
        record.alternatives.append(Completion(first.cookie, status, first.sq_head, first.queue, first.phase))
        record.alternatives.sort(key=lambda entry: entry.status)
        if self._latest_record(record.address) is record:
            self.memory.mark_undefined(record.address + 8, 2)

    def unfinished_jobs(self, queue):
        """Jobs of the queue that may still be in the engine."""
        window = self._window_jobs(queue)
        return window + [job for job in self.queues[queue].pending if job not in window]

    def _abort(self, queue):
        # Every job that may still run gets ABORTED or its own status, and its payload writes may be
        # partly done.
        state = self.queues[queue]
        state.enabled = False
        jobs = self.unfinished_jobs(queue)
        for job in jobs:
            job.dst_alternatives = []
            for address, length in job.dst.segments:
                self.memory.mark_undefined(address, length)
            self._add_status(job, Status.ABORTED)
        if jobs:
            state.irq_pending = False
            state.irq_uncertain = True
        state.aborting = bool(state.pending)

    def _tenant_reset(self, tenant):
        # Work of the tenant stops at a point the model does not follow. A completion written before
        # the reset stays in memory, and none is written after it.
        for number, state in enumerate(self.queues):
            if state.tenant != tenant:
                continue
            jobs = self.unfinished_jobs(number)
            for job in jobs:
                job.dst_alternatives = []
                for address, length in job.dst.segments:
                    self.memory.mark_undefined(address, length)
                record = job.completion
                if record is not None:
                    record.maybe_unwritten = True
                    if self._latest_record(record.address) is record:
                        self.memory.mark_undefined(record.address, COMPLETION_BYTES)
            if jobs:
                state.irq_pending = False
                state.irq_uncertain = True
            state.pending.clear()
            state.sq_head = state.sq_tail = state.cq_head = state.cq_tail = 0
            state.phase = 1
            state.enabled = False
            state.aborting = False
            state.pointers_known = True
        # a dropped job takes no part in a later FREE's race
        self._unadmitted = [job for job in self._unadmitted if self.queues[job.queue].tenant != tenant]
        self.treset_done |= 1 << tenant
        self.irq_status |= regs.IRQ_TENANT_RESET_DONE
        self._finish_frees()

    def _completion_write_error(self, queue, address):
        # completions written since the last quiet point may share the failed burst
        state = self.queues[queue]
        state.error = True
        state.pointers_known = False
        self._log_event(LogCode.CMPL_WRITE, queue)
        self.memory.mark_undefined(address, COMPLETION_BYTES)
        for job in self._window_jobs(queue):
            record = job.completion
            if record is None:
                continue
            same_burst = (
                record.address // PAGE_BYTES == address // PAGE_BYTES
                and 0 < address - record.address < COMPLETION_BYTES * MAX_COMPLETIONS_PER_WRITE
            )
            if same_burst:
                record.defined = False
                self.memory.mark_undefined(record.address, COMPLETION_BYTES)
        for job in state.pending[1:]:
            for segment_address, length in job.dst.segments:
                self.memory.mark_undefined(segment_address, length)
        state.pending.clear()
        self._fetched_ahead(queue, state.sq_head)
        self._finish_frees()

    def _fetched_ahead(self, queue, index):
        # The engine may have fetched any of the descriptors rung before the error, and a fetched job
        # runs to its end without a completion, so its destination holds either its old bytes or its
        # output. A descriptor whose own beats fail is not fetched, but the later ones still may be.
        state = self.queues[queue]
        while index != state.sq_tail:
            address = state.sq_base + DESCRIPTOR_BYTES * index
            if self.memory.access_responses(address, DESCRIPTOR_BYTES):
                index = (index + 1) % state.sq_size
                continue
            descriptor = Descriptor.decode(self.memory.read(address, DESCRIPTOR_BYTES))
            job = self._execute(queue, index, descriptor)
            index = (index + 1) % state.sq_size
            job.sq_head = index
            job.descriptor_range = (address, address + DESCRIPTOR_BYTES)
            if job.output is not None and job.dst_before is not None:
                position = 0
                for (segment_address, length), before in zip(job.dst.segments, job.dst_before):
                    job.dst_alternatives.append((segment_address, [before, job.output[position : position + length]]))
                    position += length
            for segment_address, length in job.dst.segments:
                self.memory.mark_undefined(segment_address, length)
            self._check_hazards(job)
            self._enter_window(job)
            self._unadmitted.append(job)
            self.jobs.append(job)

    # hazards

    def _job_ranges(self, job):
        reads = [(a, a + n) for a, n in job.src.table_reads + job.dst.table_reads + job.src.segments]
        if job.descriptor_range:
            reads.append(job.descriptor_range)
        writes = [(a, a + n) for a, n in job.dst.segments]
        if job.completion is not None:
            writes.append((job.completion.address, job.completion.address + COMPLETION_BYTES))
        return reads, writes

    # The ranges of the jobs in the window are kept by 4 KiB page, so a check
    # looks only at the ranges that share a page with it.

    def _clear_window(self):
        self._window = []
        self._window_members = set()
        self._window_pages = {}

    @staticmethod
    def _pages(span):
        low, high = span
        return range(low // PAGE_BYTES, max(low, high - 1) // PAGE_BYTES + 1)

    def _index_range(self, job, span, is_write):
        for page in self._pages(span):
            self._window_pages.setdefault(page, []).append((span, job, is_write))

    def _enter_window(self, job):
        self._window.append(job)
        self._window_members.add(id(job))
        reads, writes = self._job_ranges(job)
        for span in reads:
            self._index_range(job, span, False)
        for span in writes:
            self._index_range(job, span, True)

    def _window_overlaps(self, job, span, writes_only):
        others = {}
        for page in self._pages(span):
            for other_span, other, is_write in self._window_pages.get(page, ()):
                if other is not job and (is_write or not writes_only) and overlaps(span, other_span):
                    others[id(other)] = other
        return others.values()

    def _check_against_window(self, job, reads, writes):
        for write in writes:
            for other in self._window_overlaps(job, write, False):
                self.hazards.append((job, other, write))
        for read in reads:
            for other in self._window_overlaps(job, read, True):
                self.hazards.append((job, other, read))

    def _check_hazards(self, job):
        self._check_in_place(job)
        self._check_against_window(job, *self._job_ranges(job))

    def _check_completion_hazards(self, job):
        address = job.completion.address
        span = (address, address + COMPLETION_BYTES)
        self._check_against_window(job, [], [span])
        if id(job) in self._window_members:
            self._index_range(job, span, True)

    def _check_in_place(self, job):
        # a destination byte may only overlay the source byte it is computed from
        descriptor = job.descriptor
        shift = descriptor.aad_length if descriptor.mode == Mode.GCM else 0
        tables = [(a, a + n) for a, n in job.src.table_reads + job.dst.table_reads]
        src_offset = 0
        src_runs = []
        for address, length in job.src.segments:
            src_runs.append((address, length, src_offset))
            src_offset += length
        dst_offset = 0
        for address, length in job.dst.segments:
            span = (address, address + length)
            if any(overlaps(span, table) for table in tables):
                self.hazards.append((job, job, span))
            for s_address, s_length, s_offset in src_runs:
                low = max(address, s_address)
                high = min(address + length, s_address + s_length)
                if low >= high:
                    continue
                aligned = s_offset - s_address == dst_offset - address + shift
                in_payload = dst_offset + (high - address) <= descriptor.length
                if not (aligned and in_payload):
                    self.hazards.append((job, job, (low, high)))
            dst_offset += length
