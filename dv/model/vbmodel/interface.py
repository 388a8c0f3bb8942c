import enum
from dataclasses import dataclass

DESCRIPTOR_BYTES = 64
COMPLETION_BYTES = 16
SGL_ENTRY_BYTES = 16
NUM_TENANTS = 16
ENGINE_ID = 0x5642_0100


class Mode(enum.IntEnum):
    ECB = 0
    CBC = 1
    CTR = 2
    GCM = 3
    XTS = 4


class Status(enum.IntEnum):
    OK = 0
    BAD_DESCRIPTOR = 1
    KEY_ERROR = 2
    READ_SLVERR = 3
    READ_DECERR = 4
    WRITE_SLVERR = 5
    WRITE_DECERR = 6
    AUTH_FAIL = 7
    ABORTED = 8
    FRAME_ERROR = 9


class LogCode(enum.IntEnum):
    DESC_READ = 1
    CMPL_WRITE = 2
    UNEXPECTED_R = 3
    UNEXPECTED_B = 4
    CFG_IGNORED = 5
    KEY_REFUSED = 6


class KeyResult(enum.IntEnum):
    OK = 0
    RANGE = 1
    OCCUPIED = 2
    EMPTY = 3
    BUSY = 4
    BAD_CMD = 5


class KeyCommand(enum.IntEnum):
    LOAD = 1
    FREE = 2


class SlotState(enum.IntEnum):
    EMPTY = 0
    VALID = 1
    FREEING = 2


XTS_DATA_UNIT_BYTES = {0: None, 1: 512, 2: 4096}

# global registers
REG_ID = 0x0000
REG_PARAMS = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_ENABLE = 0x0014
REG_LOG_STATUS = 0x0018
REG_LOG_POP = 0x001C
REG_QUEUE_ERROR_LO = 0x0020
REG_QUEUE_ERROR_HI = 0x0024
REG_TRESET_DONE = 0x0028
REG_INLINE_CFG = 0x002C
REG_INLINE_STATUS = 0x0030

IRQ_QUEUE_ERROR = 1 << 0
IRQ_UNEXPECTED_ID = 1 << 1
IRQ_CFG_IGNORED = 1 << 2
IRQ_TENANT_RESET_DONE = 1 << 3
IRQ_LOG_OVERFLOW = 1 << 4
LOG_ENTRIES = 16

# queue registers, at QUEUE_BASE + QUEUE_STRIDE * q
QUEUE_BASE = 0x1000
QUEUE_STRIDE = 0x40
Q_SQ_BASE_LO = 0x00
Q_SQ_BASE_HI = 0x04
Q_CQ_BASE_LO = 0x08
Q_CQ_BASE_HI = 0x0C
Q_RING_SIZE = 0x10
Q_TENANT = 0x14
Q_WEIGHT = 0x18
Q_CTRL = 0x1C
Q_STATUS = 0x20
Q_SQ_TAIL = 0x24
Q_SQ_HEAD = 0x28
Q_CQ_HEAD = 0x2C
Q_CQ_TAIL = 0x30
Q_IRQ_COAL = 0x34
Q_IRQ_STATUS = 0x38

Q_CTRL_ENABLE = 1 << 0
Q_CTRL_IRQ_ENABLE = 1 << 1
Q_CTRL_ABORT = 1 << 2

Q_STATUS_ENABLED = 1 << 0
Q_STATUS_IDLE = 1 << 1
Q_STATUS_ERROR = 1 << 2
Q_STATUS_ABORTING = 1 << 3
Q_STATUS_RESETTING = 1 << 4

# tenant registers, at TENANT_BASE + TENANT_STRIDE * t
TENANT_BASE = 0x3000
TENANT_STRIDE = 0x20
T_WEIGHT = 0x00
T_CAP_PIPE_SLOTS = 0x04
T_CAP_READ_TAGS = 0x08
T_CAP_BUF_BYTES = 0x0C
T_CAP_JOBS = 0x10
T_CAP_CACHE = 0x14
T_RESET = 0x18
TENANT_REGISTERS = (T_WEIGHT, T_CAP_PIPE_SLOTS, T_CAP_READ_TAGS, T_CAP_BUF_BYTES, T_CAP_JOBS, T_CAP_CACHE, T_RESET)

# key port
KEY_DATA = 0x00
KEY_SLOT = 0x20
KEY_OWNER = 0x24
KEY_CMD = 0x28
KEY_STATUS = 0x2C
KEY_SLOT_STATE = 0x30
KEY_PARAMS = 0x34


def queue_register(queue, offset):
    return QUEUE_BASE + QUEUE_STRIDE * queue + offset


def tenant_register(tenant, offset):
    return TENANT_BASE + TENANT_STRIDE * tenant + offset


def key_words(data_key, tweak_key=bytes(16)):
    """KEY_DATA0 to KEY_DATA7 for a data key and a tweak key, each word big-endian."""
    key = bytes(data_key) + bytes(tweak_key)
    if len(key) != 32:
        raise ValueError("keys are 16 bytes each")
    return [int.from_bytes(key[4 * i : 4 * i + 4], "big") for i in range(8)]


@dataclass
class Descriptor:
    mode: int = Mode.ECB
    decrypt: bool = False
    src_sgl: bool = False
    dst_sgl: bool = False
    tag_length: int = 0
    data_unit: int = 0
    key_slot: int = 0
    cookie: int = 0
    src: int = 0
    dst: int = 0
    length: int = 0
    aad_length: int = 0
    src_count: int = 0
    dst_count: int = 0
    iv: bytes = bytes(16)

    @property
    def ctrl(self):
        return (
            (self.mode & 0xF)
            | int(self.decrypt) << 4
            | int(self.src_sgl) << 5
            | int(self.dst_sgl) << 6
            | (self.tag_length & 0x1F) << 8
            | (self.data_unit & 0x3) << 16
        )

    def encode(self):
        out = bytearray(DESCRIPTOR_BYTES)
        out[0x00:0x04] = self.ctrl.to_bytes(4, "little")
        out[0x04:0x06] = self.key_slot.to_bytes(2, "little")
        out[0x08:0x10] = self.cookie.to_bytes(8, "little")
        out[0x10:0x18] = self.src.to_bytes(8, "little")
        out[0x18:0x20] = self.dst.to_bytes(8, "little")
        out[0x20:0x24] = self.length.to_bytes(4, "little")
        out[0x24:0x28] = self.aad_length.to_bytes(4, "little")
        out[0x28:0x2A] = self.src_count.to_bytes(2, "little")
        out[0x2A:0x2C] = self.dst_count.to_bytes(2, "little")
        out[0x30:0x40] = bytes(self.iv)
        return bytes(out)

    @classmethod
    def decode(cls, data):
        ctrl = int.from_bytes(data[0x00:0x04], "little")
        return cls(
            mode=ctrl & 0xF,
            decrypt=bool(ctrl >> 4 & 1),
            src_sgl=bool(ctrl >> 5 & 1),
            dst_sgl=bool(ctrl >> 6 & 1),
            tag_length=ctrl >> 8 & 0x1F,
            data_unit=ctrl >> 16 & 0x3,
            key_slot=int.from_bytes(data[0x04:0x06], "little"),
            cookie=int.from_bytes(data[0x08:0x10], "little"),
            src=int.from_bytes(data[0x10:0x18], "little"),
            dst=int.from_bytes(data[0x18:0x20], "little"),
            length=int.from_bytes(data[0x20:0x24], "little"),
            aad_length=int.from_bytes(data[0x24:0x28], "little"),
            src_count=int.from_bytes(data[0x28:0x2A], "little"),
            dst_count=int.from_bytes(data[0x2A:0x2C], "little"),
            iv=bytes(data[0x30:0x40]),
        )

    def is_gcm(self):
        return self.mode == Mode.GCM

    def src_stream_length(self):
        if self.is_gcm():
            return self.aad_length + self.length + (self.tag_length if self.decrypt else 0)
        return self.length

    def dst_stream_length(self):
        if self.is_gcm() and not self.decrypt:
            return self.length + self.tag_length
        return self.length


def encode_sgl(entries):
    """SGL table bytes for a list of (address, length) entries."""
    out = bytearray()
    for address, length in entries:
        out += address.to_bytes(8, "little") + length.to_bytes(4, "little") + bytes(4)
    return bytes(out)


@dataclass(frozen=True)
class Completion:
    cookie: int
    status: int
    sq_head: int
    queue: int
    phase: int

    def encode(self):
        return (
            self.cookie.to_bytes(8, "little")
            + self.status.to_bytes(2, "little")
            + self.sq_head.to_bytes(2, "little")
            + self.queue.to_bytes(2, "little")
            + (self.phase & 1).to_bytes(2, "little")
        )

    @classmethod
    def decode(cls, data):
        return cls(
            cookie=int.from_bytes(data[0:8], "little"),
            status=int.from_bytes(data[8:10], "little"),
            sq_head=int.from_bytes(data[10:12], "little"),
            queue=int.from_bytes(data[12:14], "little"),
            phase=int.from_bytes(data[14:16], "little") & 1,
        )
