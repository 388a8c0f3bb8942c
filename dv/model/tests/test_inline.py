import pathlib
import random
import tomllib

import pytest

from independent import libcrypto_sm4_xts, sm4_ecb
from vbmodel import interface as regs
from vbmodel.engine import Engine
from vbmodel.generate import generate
from vbmodel.inline import InlinePort, Sector, encode_user, sector_transform
from vbmodel.interface import Status, key_words

LBAS = [0, 1, 0xFFFF_FFFF, 1 << 32, (1 << 63) - 1, 1 << 63, (1 << 64) - 2, (1 << 64) - 1]


def lba_tweak(lba):
    return lba.to_bytes(16, "little")


def keys(rng):
    while True:
        data_key, tweak_key = rng.randbytes(16), rng.randbytes(16)
        if data_key != tweak_key:
            return data_key, tweak_key


def times_alpha(tweak):
    # byte loop of IEEE Std 1619-2018
    out = bytearray(16)
    carry = 0
    for j in range(16):
        out[j] = ((tweak[j] << 1) + carry) & 0xFF
        carry = tweak[j] >> 7
    if carry:
        out[0] ^= 0x87
    return bytes(out)


def whitened_ecb(data_key, tweak_key, lba, data, decrypt):
    """XTS of whole blocks from SM4-ECB of cryptography and the IEEE byte loop."""
    tweak = sm4_ecb(tweak_key, lba_tweak(lba))
    out = []
    for offset in range(0, len(data), 16):
        block = bytes(a ^ b for a, b in zip(data[offset : offset + 16], tweak))
        block = sm4_ecb(data_key, block, encrypt=not decrypt)
        out.append(bytes(a ^ b for a, b in zip(block, tweak)))
        tweak = times_alpha(tweak)
    return b"".join(out)


@pytest.mark.parametrize("size", [512, 4096])
@pytest.mark.parametrize("lba", LBAS)
def test_sector_against_openssl_library(size, lba):
    rng = random.Random(f"inline-{size}-{lba}")
    data_key, tweak_key = keys(rng)
    data = rng.randbytes(size)
    ciphertext = sector_transform(data_key, tweak_key, lba, False, data)
    assert ciphertext == libcrypto_sm4_xts(data_key + tweak_key, lba_tweak(lba), data)
    plaintext = libcrypto_sm4_xts(data_key + tweak_key, lba_tweak(lba), data, encrypt=False)
    assert sector_transform(data_key, tweak_key, lba, True, data) == plaintext
    assert sector_transform(data_key, tweak_key, lba, True, ciphertext) == data


@pytest.mark.parametrize("decrypt", [False, True])
def test_sector_against_whitened_ecb(decrypt):
    rng = random.Random(f"inline-ecb-{decrypt}")
    for _ in range(8):
        data_key, tweak_key = keys(rng)
        lba = rng.choice(LBAS + [rng.getrandbits(64)])
        size = rng.choice((512, 4096))
        data = rng.randbytes(size)
        expected = whitened_ecb(data_key, tweak_key, lba, data, decrypt)
        assert sector_transform(data_key, tweak_key, lba, decrypt, data) == expected


def test_lba_is_64_bits():
    rng = random.Random(3)
    data_key, tweak_key = keys(rng)
    data = rng.randbytes(512)
    assert sector_transform(data_key, tweak_key, 1 << 64, False, data) == sector_transform(
        data_key, tweak_key, 0, False, data
    )


def test_user_layout():
    assert encode_user(0, 0, False, False) == 0
    assert encode_user(0, (1 << 64) - 1, False, False) == (1 << 64) - 1
    assert encode_user(0x3FF, 0, False, False) == 0x3FF << 64
    assert encode_user(0, 0, True, False) == 1 << 74
    assert encode_user(0, 0, False, True) == 1 << 75
    assert encode_user(5, 0x1234, True, True) == 0xC05_0000_0000_0000_1234


def load(engine, slot, owner, data_key, tweak_key):
    for index, word in enumerate(key_words(data_key, tweak_key)):
        engine.write_key(regs.KEY_DATA + 4 * index, word)
    engine.write_key(regs.KEY_SLOT, slot)
    engine.write_key(regs.KEY_OWNER, owner)
    engine.write_key(regs.KEY_CMD, regs.KeyCommand.LOAD)


def test_port_key_checks():
    rng = random.Random(9)
    engine = Engine(num_queues=4, num_key_slots=16, num_pipes=1)
    port = InlinePort(engine)
    engine.write_host(regs.REG_INLINE_CFG, 3 << 16 | 6)
    assert (port.tenant, port.weight) == (3, 6)
    own = keys(rng)
    load(engine, 2, 3, *own)
    load(engine, 4, 5, *keys(rng))
    data = rng.randbytes(4096)

    result = port.run(Sector(2, 77, False, True, data))
    assert result.status == Status.OK
    assert result.data == libcrypto_sm4_xts(own[0] + own[1], lba_tweak(77), data)

    for slot in (4, 7, 15):
        result = port.run(Sector(slot, 77, False, False, data[:512]))
        assert (result.status, result.data) == (Status.KEY_ERROR, bytes(512))
    result = port.run(Sector(16, 77, True, True, data))
    assert (result.status, result.data) == (Status.KEY_ERROR, bytes(4096))

    # the port's tenant decides, so a new tenant loses the old one's slots
    engine.write_host(regs.REG_INLINE_CFG, 5 << 16)
    assert port.weight == 1
    assert port.run(Sector(2, 77, False, False, data[:512])).status == Status.KEY_ERROR
    assert port.run(Sector(4, 77, False, False, data[:512])).status == Status.OK


def test_port_freeing_slot():
    rng = random.Random(10)
    engine = Engine(num_queues=4, num_key_slots=16, num_pipes=1)
    port = InlinePort(engine)
    engine.write_host(regs.REG_INLINE_CFG, 1 << 16)
    load(engine, 9, 1, *keys(rng))
    engine.write_key(regs.KEY_SLOT, 9)
    engine.write_key(regs.KEY_CMD, regs.KeyCommand.FREE)
    engine.hold_free(9)
    assert port.run(Sector(9, 0, False, False, bytes(512))).status == Status.KEY_ERROR
    engine.settle_key()
    assert port.run(Sector(9, 0, False, False, bytes(512))).status == Status.KEY_ERROR


CASES = sorted((pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases").glob("*.toml"))
INLINE_CASES = [case for case in CASES if "sectors" in tomllib.loads(case.read_text())]
FRAME_ERROR = 9


class InlineReplay:
    """Reads a program's inline commands with its own reading of the key port and INLINE_CFG."""

    def __init__(self, num_key_slots):
        self.num_key_slots = num_key_slots
        self.staging = [0] * 8
        self.slot = 0
        self.owner = 0
        self.keys = {}
        self.freeing = set()
        self.inline_cfg = 0
        self.waiting = []
        self.pairs = []
        self.events = []

    def run(self, text):
        for number, line in enumerate(text.splitlines()):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            name, args = words[0], words[1:]
            if name == "key_w":
                self.key_write(int(args[0], 16), int(args[1], 16), number)
            elif name == "key_poll" and int(args[0], 16) == 0x2C and not int(args[1], 16) & 1:
                for slot in self.freeing:
                    self.keys.pop(slot, None)
                self.freeing.clear()
            elif name == "csr_w" and int(args[0], 16) == 0x2C:
                self.inline_cfg = int(args[1], 16)
            elif name == "csr_w" and int(args[0], 16) >= 0x3000 and int(args[0], 16) % 0x20 == 0x18:
                self.events.append(("treset", (int(args[0], 16) - 0x3000) // 0x20, number))
            elif name == "reset":
                self.keys, self.freeing, self.inline_cfg, self.waiting = {}, set(), 0, []
            elif name == "inline_in":
                flags = int(args[2], 16)
                self.waiting.append((int(args[0], 16), int(args[1], 16), flags, bytes.fromhex(args[3]), number))
            elif name in ("inline_out", "inline_out_or"):
                sector = self.waiting.pop(0)
                alternative = int(args[2], 16) if name == "inline_out_or" else None
                reference = self.reference(*sector[:4])
                self.pairs.append((sector, int(args[0], 16), bytes.fromhex(args[1]), alternative, reference))

    def key_write(self, address, value, number):
        if address < 0x20:
            self.staging[address // 4] = value
        elif address == 0x20:
            self.slot = value
        elif address == 0x24:
            self.owner = value
        elif address == 0x28 and value == 1 and self.slot not in self.keys:
            key = b"".join(word.to_bytes(4, "big") for word in self.staging)
            self.keys[self.slot] = (self.owner, key)
            self.staging = [0] * 8
        elif address == 0x28 and value == 2:
            self.freeing.add(self.slot)
            self.events.append(("free", self.slot, number))
            self.staging = [0] * 8

    def reference(self, slot, lba, flags, data):
        size = 4096 if flags & 2 else 512
        if len(data) != size:
            return FRAME_ERROR, bytes(size)
        tenant = self.inline_cfg >> 16 & 0xF
        if slot >= self.num_key_slots or slot not in self.keys or slot in self.freeing or self.keys[slot][0] != tenant:
            return Status.KEY_ERROR, bytes(size)
        key = self.keys[slot][1]
        return Status.OK, libcrypto_sm4_xts(key, lba_tweak(lba), data, encrypt=not flags & 1)

    def later(self, kind, target, number):
        return any(event == kind and value == target and at > number for event, value, at in self.events)


@pytest.mark.parametrize("case", INLINE_CASES, ids=[case.stem for case in INLINE_CASES])
def test_inline_expectations_against_openssl_library(case):
    table = tomllib.loads(case.read_text())
    replay = InlineReplay(table.get("build", {}).get("key_slots", 1024))
    replay.run(generate(table))
    assert replay.pairs
    assert not replay.waiting
    tenant = table.get("inline", {}).get("tenant", 0)
    statuses = set()
    for (slot, _, _, _, number), status, data, alternative, reference in replay.pairs:
        statuses.add(status)
        if (status, data) != reference:
            # only a reset of the port's tenant after the sector was offered aborts it
            assert (status, data) == (Status.ABORTED, bytes(len(data)))
            assert replay.later("treset", tenant, number)
        if alternative == Status.ABORTED:
            assert replay.later("treset", tenant, number)
        elif alternative is not None:
            assert alternative == Status.KEY_ERROR and replay.later("free", slot, number)
    assert Status.OK in statuses


def test_inline_errors_case_reaches_every_status():
    case = next(path for path in INLINE_CASES if path.stem == "inline_errors")
    replay = InlineReplay(1024)
    replay.run(generate(tomllib.loads(case.read_text())))
    assert {status for _, status, _, _, _ in replay.pairs} == {Status.OK, Status.KEY_ERROR, FRAME_ERROR}
    lengths = {len(sector[3]) - (4096 if sector[2] & 2 else 512) for sector, *_ in replay.pairs}
    assert min(lengths) < 0 < max(lengths)


def test_inline_basic_case_wraps_the_lba():
    case = next(path for path in INLINE_CASES if path.stem == "inline_basic")
    replay = InlineReplay(1024)
    replay.run(generate(tomllib.loads(case.read_text())))
    lbas = [sector[1] for sector, *_ in replay.pairs]
    assert (1 << 64) - 1 in lbas and 0 in lbas
    assert {sector[2] for sector, *_ in replay.pairs} == {0, 1, 2, 3}


def test_error_order_case_has_sectors_with_both_errors():
    case = next(case for case in INLINE_CASES if case.stem == "inline_error_order")
    table = tomllib.loads(case.read_text())
    replay = InlineReplay(table["build"]["key_slots"])
    replay.run(generate(table))
    tenant = table["inline"]["tenant"]
    both = 0
    for (slot, _, flags, data, _), status, _, _, _ in replay.pairs:
        size = 4096 if flags & 2 else 512
        bad_key = slot not in replay.keys or replay.keys[slot][0] != tenant
        if bad_key and len(data) != size:
            assert status == FRAME_ERROR
            both += 1
    assert both >= 10


@pytest.mark.parametrize("name", ["inline_x_frames", "inline_x_frames_min"])
def test_frames_case_ends_sectors_at_the_edges_of_both_sizes(name):
    case = next(path for path in INLINE_CASES if path.stem == name)
    table = tomllib.loads(case.read_text())
    replay = InlineReplay(table["build"]["key_slots"])
    replay.run(generate(table))
    framings = set()
    for (_, _, flags, data, _), status, output, _, _ in replay.pairs:
        size = 4096 if flags & 2 else 512
        assert len(output) == size
        if len(data) != size:
            assert status == FRAME_ERROR and output == bytes(size)
            framings.add((size, len(data) // 32))
    assert {(512, 1), (4096, 1), (4096, 16), (4096, 127), (512, 17), (512, 128), (4096, 129), (4096, 256)} <= framings


def test_sector_keys_place_the_early_and_late_tlast():
    table = {
        "inline": {"tenant": 1},
        "key": [{"slot": 2, "owner": 1}],
        "sectors": [
            {"count": 2, "sizes": [4096], "errors": {"early_last": 1.0}, "early_beats": [1, 16]},
            {"count": 2, "sizes": [512], "errors": {"late_last": 1.0}, "late_beats": [112, 1]},
        ],
    }
    replay = InlineReplay(1024)
    replay.run(generate(table))
    assert [len(sector[3]) // 32 for sector, *_ in replay.pairs] == [1, 16, 128, 17]
    assert all(status == FRAME_ERROR for _, status, *_ in replay.pairs)
