from dataclasses import dataclass

from . import modes
from .interface import NUM_TENANTS, SlotState, Status

FRAME_ERROR = 9
from .sm4 import Sm4

BEAT_BYTES = 32
SECTOR_BYTES = (512, 4096)
LBA_BITS = 64
SLOT_BITS = 10
USER_DECRYPT = 74
USER_SECTOR_4K = 75
INLINE_WEIGHT_MASK = 0xFF
INLINE_TENANT_SHIFT = 16


def sector_bytes(sector_4k):
    return SECTOR_BYTES[int(bool(sector_4k))]


def encode_user(slot, lba, decrypt, sector_4k):
    """TUSER of the first input beat as an integer."""
    return (
        (lba & ((1 << LBA_BITS) - 1))
        | (slot & ((1 << SLOT_BITS) - 1)) << LBA_BITS
        | int(bool(decrypt)) << USER_DECRYPT
        | int(bool(sector_4k)) << USER_SECTOR_4K
    )


def sector_transform(data_key, tweak_key, lba, decrypt, data):
    """One sector as one XTS data unit with the LBA as its tweak value."""
    function = modes.xts_decrypt if decrypt else modes.xts_encrypt
    return function(Sm4(data_key), Sm4(tweak_key), lba & ((1 << LBA_BITS) - 1), data)


@dataclass
class Sector:
    slot: int
    lba: int
    decrypt: bool
    sector_4k: bool
    data: bytes

    @property
    def size(self):
        return sector_bytes(self.sector_4k)

    @property
    def user(self):
        return encode_user(self.slot, self.lba, self.decrypt, self.sector_4k)

    def framed(self):
        return len(self.data) == self.size


@dataclass
class SectorResult:
    status: int
    data: bytes


class InlinePort:
    """The inline port of an engine model, one sector at a time in the order they enter."""

    def __init__(self, engine):
        self.engine = engine

    @property
    def tenant(self):
        return self.engine.inline_cfg >> INLINE_TENANT_SHIFT & (NUM_TENANTS - 1)

    @property
    def weight(self):
        return (self.engine.inline_cfg & INLINE_WEIGHT_MASK) or 1

    def key_status(self, slot):
        engine = self.engine
        if slot >= engine.num_key_slots:
            return Status.KEY_ERROR
        key = engine.slots[slot]
        if key.state != SlotState.VALID or key.owner != self.tenant:
            return Status.KEY_ERROR
        return Status.OK

    def run(self, sector):
        if not sector.framed():
            return SectorResult(FRAME_ERROR, bytes(sector.size))
        status = self.key_status(sector.slot)
        if status != Status.OK:
            return SectorResult(status, bytes(sector.size))
        key = self.engine.slots[sector.slot]
        output = sector_transform(key.data_key, key.tweak_key, sector.lba, sector.decrypt, sector.data)
        return SectorResult(Status.OK, output)
