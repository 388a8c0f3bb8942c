import random
import struct

import pytest
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from independent import crypt, libcrypto_sm4_xts
from vbmodel.engine import Engine, NotModelled
from vbmodel.memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR

SQ_BASE = 0x10000
CQ_BASE = 0x20000
SGL_BASE = 0x30000
SRC_BASE = 0x100000
DST_BASE = 0x200000

ECB, CBC, CTR, GCM, XTS = range(5)
OK, BAD_DESCRIPTOR, KEY_ERROR, READ_SLVERR, READ_DECERR, WRITE_SLVERR, WRITE_DECERR, AUTH_FAIL, ABORTED = range(9)


def queue_reg(queue, offset):
    return 0x1000 + 0x40 * queue + offset


def descriptor(
    mode,
    slot,
    cookie,
    src,
    dst,
    length,
    decrypt=False,
    aad=0,
    tag=0,
    unit=0,
    iv=bytes(16),
    src_count=0,
    dst_count=0,
    src_sgl=False,
    dst_sgl=False,
):
    ctrl = mode | decrypt << 4 | src_sgl << 5 | dst_sgl << 6 | tag << 8 | unit << 16
    head = struct.pack("<IH2xQQQIIHH4x", ctrl, slot, cookie, src, dst, length, aad, src_count, dst_count)
    return head + iv


def completion(cookie, status, sq_head, queue, phase):
    return struct.pack("<QHHHH", cookie, status, sq_head, queue, phase)


def sgl(entries):
    return b"".join(struct.pack("<QI4x", address, length) for address, length in entries)


def load_key(engine, slot, owner, data_key, tweak_key=bytes(16)):
    key = data_key + tweak_key
    for i in range(8):
        engine.write_key(4 * i, int.from_bytes(key[4 * i : 4 * i + 4], "big"))
    engine.write_key(0x20, slot)
    engine.write_key(0x24, owner)
    engine.write_key(0x28, 1)
    return engine.read_key(0x2C) >> 8 & 0xF


def setup_queue(engine, queue=0, tenant=0, sq_log2=4, cq_log2=4, sq_base=SQ_BASE, cq_base=CQ_BASE):
    engine.write_host(queue_reg(queue, 0x00), sq_base & 0xFFFFFFFF)
    engine.write_host(queue_reg(queue, 0x04), sq_base >> 32)
    engine.write_host(queue_reg(queue, 0x08), cq_base & 0xFFFFFFFF)
    engine.write_host(queue_reg(queue, 0x0C), cq_base >> 32)
    engine.write_host(queue_reg(queue, 0x10), sq_log2 | cq_log2 << 8)
    engine.write_host(queue_reg(queue, 0x14), tenant)
    engine.write_host(queue_reg(queue, 0x1C), 1)
    engine.write_host(0x0008, 1)


def submit(engine, descriptors, queue=0, sq_base=SQ_BASE, first=0):
    size = 1 << (engine.read_host(queue_reg(queue, 0x10))[0] & 0xF)
    for i, entry in enumerate(descriptors):
        engine.load(sq_base + 64 * ((first + i) % size), entry)
    engine.write_host(queue_reg(queue, 0x24), (first + len(descriptors)) % size)


def cq_entry(engine, index, cq_base=CQ_BASE):
    return engine.memory.read(cq_base + 16 * index, 16)


def new_engine(seed, tenant=0, slot=5):
    rng = random.Random(seed)
    engine = Engine(num_queues=8, num_key_slots=64)
    data_key, tweak_key = rng.randbytes(16), rng.randbytes(16)
    assert load_key(engine, slot, tenant, data_key, tweak_key) == 0
    setup_queue(engine, tenant=tenant)
    return engine, rng, data_key, tweak_key


def sm4(key, mode, data, encrypt=True):
    return crypt(algorithms.SM4(key), mode, data, encrypt)


def gcm_reference(key, iv, aad, payload, tag_length):
    worker = Cipher(algorithms.SM4(key), modes.GCM(iv)).encryptor()
    worker.authenticate_additional_data(aad)
    ciphertext = worker.update(payload) + worker.finalize()
    return ciphertext, worker.tag[:tag_length]


@pytest.mark.parametrize("decrypt", [False, True])
def test_ecb_cbc_ctr_jobs(decrypt):
    engine, rng, key, _ = new_engine(1 + decrypt)
    iv = rng.randbytes(16)
    counter = rng.randbytes(12) + b"\xff\xff\xff\xfe"
    sources = [rng.randbytes(256), rng.randbytes(64), rng.randbytes(77)]
    entries = [
        descriptor(ECB, 5, 0x11, SRC_BASE, DST_BASE, 256, decrypt),
        descriptor(CBC, 5, 0x22, SRC_BASE + 0x1000, DST_BASE + 0x1000, 64, decrypt, iv=iv),
        descriptor(CTR, 5, 0x33, SRC_BASE + 0x2000, DST_BASE + 0x2000, 77, decrypt, iv=counter),
    ]
    for i, source in enumerate(sources):
        engine.load(SRC_BASE + 0x1000 * i, source)
    submit(engine, entries)
    encrypt = not decrypt
    assert engine.memory.read(DST_BASE, 256) == sm4(key, modes.ECB(), sources[0], encrypt)
    assert engine.memory.read(DST_BASE + 0x1000, 64) == sm4(key, modes.CBC(iv), sources[1], encrypt)
    counters = b"".join(counter[:12] + ((0xFFFFFFFE + i) % (1 << 32)).to_bytes(4, "big") for i in range(5))
    keystream = sm4(key, modes.ECB(), counters)
    expected = bytes(a ^ b for a, b in zip(sources[2], keystream))
    assert engine.memory.read(DST_BASE + 0x2000, 77) == expected
    assert engine.memory.read(DST_BASE + 0x2000 + 77, 16) == bytes(16)
    for i, cookie in enumerate((0x11, 0x22, 0x33)):
        assert cq_entry(engine, i) == completion(cookie, OK, i + 1, 0, 1)
    assert engine.read_host(queue_reg(0, 0x30))[0] == 3
    assert engine.read_host(queue_reg(0, 0x28))[0] == 3
    assert engine.hazards == []


@pytest.mark.parametrize("aad_length, length, tag", [(0, 0, 16), (13, 0, 4), (0, 40, 12), (20, 100, 16), (33, 16, 7)])
def test_gcm_jobs(aad_length, length, tag):
    engine, rng, key, _ = new_engine(aad_length * 1000 + length)
    iv = rng.randbytes(12)
    aad = rng.randbytes(aad_length)
    payload = rng.randbytes(length)
    ciphertext, full_tag = gcm_reference(key, iv, aad, payload, tag)
    engine.load(SRC_BASE, aad + payload)
    engine.load(SRC_BASE + 0x1000, aad + ciphertext + full_tag)
    bad_tag = bytes([full_tag[0] ^ 0x80]) + full_tag[1:]
    engine.load(SRC_BASE + 0x2000, aad + ciphertext + bad_tag)
    entries = [
        descriptor(GCM, 5, 1, SRC_BASE, DST_BASE, length, aad=aad_length, tag=tag, iv=iv + bytes(4)),
        descriptor(GCM, 5, 2, SRC_BASE + 0x1000, DST_BASE + 0x1000, length, True, aad_length, tag, iv=iv + bytes(4)),
        descriptor(GCM, 5, 3, SRC_BASE + 0x2000, DST_BASE + 0x2000, length, True, aad_length, tag, iv=iv + bytes(4)),
    ]
    submit(engine, entries)
    assert engine.memory.read(DST_BASE, length + tag + 1) == ciphertext + full_tag + b"\x00"
    assert engine.memory.read(DST_BASE + 0x1000, length + 1) == payload + b"\x00"
    assert engine.memory.read(DST_BASE + 0x2000, length + 1) == payload + b"\x00"
    assert cq_entry(engine, 0) == completion(1, OK, 1, 0, 1)
    assert cq_entry(engine, 1) == completion(2, OK, 2, 0, 1)
    assert cq_entry(engine, 2) == completion(3, AUTH_FAIL, 3, 0, 1)


XTS_CASES = [(0, 16), (0, 37), (0, 1000), (1, 512 * 3), (1, 512 * 2 + 100), (2, 4096 + 17)]


@pytest.mark.parametrize("unit, length", XTS_CASES)
@pytest.mark.parametrize("decrypt", [False, True])
def test_xts_jobs(unit, length, decrypt):
    engine, rng, key, tweak_key = new_engine(unit * 10000 + length + decrypt)
    number = rng.getrandbits(128)
    source = rng.randbytes(length)
    engine.load(SRC_BASE, source)
    iv = number.to_bytes(16, "little")
    submit(engine, [descriptor(XTS, 5, 9, SRC_BASE, DST_BASE, length, decrypt, unit=unit, iv=iv)])
    size = {0: length, 1: 512, 2: 4096}[unit]
    expected = b""
    for index, offset in enumerate(range(0, length, size)):
        tweak = ((number + index) % (1 << 128)).to_bytes(16, "little")
        expected += libcrypto_sm4_xts(key + tweak_key, tweak, source[offset : offset + size], not decrypt)
    assert engine.memory.read(DST_BASE, length) == expected
    assert cq_entry(engine, 0) == completion(9, OK, 1, 0, 1)


def test_sgl_streams():
    engine, rng, key, _ = new_engine(3)
    iv = rng.randbytes(16)
    source = rng.randbytes(160)
    src_entries = [(SRC_BASE + 0x13, 5), (SRC_BASE + 0x400, 0), (SRC_BASE + 0x801, 100), (SRC_BASE + 0xFF0, 55)]
    dst_entries = [(DST_BASE + 0x7, 33), (DST_BASE + 0x100, 127), (DST_BASE + 0x300, 50)]
    position = 0
    for address, length in src_entries:
        engine.load(address, source[position : position + length])
        position += length
    engine.load(SGL_BASE, sgl(src_entries))
    engine.load(SGL_BASE + 0x100, sgl(dst_entries))
    entry = descriptor(
        CBC, 5, 7, SGL_BASE, SGL_BASE + 0x100, 160, iv=iv, src_count=4, dst_count=3, src_sgl=True, dst_sgl=True
    )
    submit(engine, [entry])
    expected = sm4(key, modes.CBC(iv), source)
    assert engine.memory.read(DST_BASE, 0x7) == bytes(7)
    assert engine.memory.read(DST_BASE + 0x7, 33) == expected[:33]
    assert engine.memory.read(DST_BASE + 0x7 + 33, 8) == bytes(8)
    assert engine.memory.read(DST_BASE + 0x100, 128) == expected[33:160] + b"\x00"
    assert engine.memory.read(DST_BASE + 0x300, 50) == bytes(50)
    assert cq_entry(engine, 0) == completion(7, OK, 1, 0, 1)


BAD_CASES = {
    "mode": dict(mode=5, length=16),
    "ecb length": dict(mode=ECB, length=17),
    "cbc length": dict(mode=CBC, length=8),
    "aad outside gcm": dict(mode=CTR, length=16, aad=4),
    "gcm tag short": dict(mode=GCM, length=16, tag=3),
    "gcm tag long": dict(mode=GCM, length=16, tag=17),
    "xts short": dict(mode=XTS, length=15),
    "xts unit 3": dict(mode=XTS, length=512, unit=3),
    "xts unit tail": dict(mode=XTS, length=512 + 15, unit=1),
    "src sgl empty": dict(mode=CTR, length=16, src_sgl=True),
    "dst sgl empty": dict(mode=CTR, length=16, dst_sgl=True),
}


@pytest.mark.parametrize("name", BAD_CASES)
def test_bad_descriptor_moves_nothing(name):
    engine, rng, _, _ = new_engine(4)
    fields = dict(BAD_CASES[name])
    mode = fields.pop("mode")
    length = fields.pop("length")
    engine.load(SRC_BASE, rng.randbytes(1024))
    engine.load(DST_BASE, b"\xa5" * 1024)
    submit(engine, [descriptor(mode, 5, 0x44, SRC_BASE, DST_BASE, length, **fields)])
    assert engine.memory.read(DST_BASE, 1024) == b"\xa5" * 1024
    assert cq_entry(engine, 0) == completion(0x44, BAD_DESCRIPTOR, 1, 0, 1)


def test_checks_allow_empty_streams():
    engine, _, key, _ = new_engine(5)
    entries = [
        descriptor(CTR, 5, 1, 0, 0, 0, src_sgl=True, dst_sgl=True),
        descriptor(ECB, 5, 2, 0, 0, 0),
        descriptor(GCM, 5, 3, 0, DST_BASE, 0, tag=16, src_sgl=True),
    ]
    submit(engine, entries)
    assert [cq_entry(engine, i)[8:10] for i in range(3)] == [b"\x00\x00"] * 3
    assert engine.memory.read(DST_BASE, 16) == gcm_reference(key, bytes(12), b"", b"", 16)[1]


def test_bad_descriptor_comes_before_key_error():
    engine, _, _, _ = new_engine(6)
    submit(engine, [descriptor(ECB, 63, 1, SRC_BASE, DST_BASE, 17), descriptor(ECB, 63, 2, SRC_BASE, DST_BASE, 16)])
    assert cq_entry(engine, 0) == completion(1, BAD_DESCRIPTOR, 1, 0, 1)
    assert cq_entry(engine, 1) == completion(2, KEY_ERROR, 2, 0, 1)


def test_key_errors():
    engine, rng, _, _ = new_engine(7, tenant=2)
    assert load_key(engine, 6, 3, rng.randbytes(16)) == 0
    engine.load(DST_BASE, b"\x5a" * 64)
    entries = [
        descriptor(ECB, 64, 1, SRC_BASE, DST_BASE, 16),
        descriptor(ECB, 7, 2, SRC_BASE, DST_BASE, 16),
        descriptor(ECB, 6, 3, SRC_BASE, DST_BASE, 16),
        descriptor(ECB, 5, 4, SRC_BASE, DST_BASE, 16),
    ]
    submit(engine, entries)
    assert [cq_entry(engine, i)[8:10] for i in range(4)] == [bytes([KEY_ERROR, 0])] * 3 + [bytes([OK, 0])]


def test_free_fails_later_jobs():
    engine, _, _, _ = new_engine(8)
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 2)
    assert engine.read_key(0x2C) == 0
    assert engine.read_key(0x30) == 0
    submit(engine, [descriptor(ECB, 5, 1, SRC_BASE, DST_BASE, 16)])
    assert cq_entry(engine, 0) == completion(1, KEY_ERROR, 1, 0, 1)


def test_ring_wrap_and_phase():
    engine, rng, key, _ = new_engine(9)
    engine.write_host(queue_reg(0, 0x1C), 0)
    setup_queue(engine, sq_log2=2, cq_log2=2)
    source = rng.randbytes(16)
    engine.load(SRC_BASE, source)
    expected = []
    index = 0
    for batch in range(4):
        entries = [descriptor(ECB, 5, 100 + index + i, SRC_BASE, DST_BASE + 16 * (index + i), 16) for i in range(3)]
        submit(engine, entries, first=index)
        for i in range(3):
            position = index + i
            phase = 1 - (position // 4) % 2
            expected.append((position % 4, completion(100 + position, OK, (position + 1) % 4, 0, phase)))
        index += 3
        assert engine.read_host(queue_reg(0, 0x30))[0] == index % 4
        for slot, entry in expected[-3:]:
            assert cq_entry(engine, slot) == entry
        engine.write_host(queue_reg(0, 0x2C), index % 4)
    assert engine.memory.read(DST_BASE, 16) == sm4(key, modes.ECB(), source)


def test_full_completion_ring_holds_jobs():
    engine, rng, _, _ = new_engine(10)
    engine.write_host(queue_reg(0, 0x1C), 0)
    setup_queue(engine, sq_log2=3, cq_log2=2)
    engine.load(SRC_BASE, rng.randbytes(16 * 5))
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE + 16 * i, DST_BASE + 16 * i, 16) for i in range(5)])
    assert engine.read_host(queue_reg(0, 0x30))[0] == 3
    assert engine.read_host(0x000C)[0] == 0
    assert engine.read_host(queue_reg(0, 0x20))[0] & 2 == 0
    expected = engine.expected_memory()
    assert [expected.is_defined(DST_BASE + 16 * i) for i in range(5)] == [True] * 3 + [False] * 2
    engine.write_host(queue_reg(0, 0x2C), 2)
    assert engine.read_host(queue_reg(0, 0x30))[0] == 1
    assert cq_entry(engine, 3) == completion(3, OK, 4, 0, 1)
    assert cq_entry(engine, 0) == completion(4, OK, 5, 0, 0)
    assert engine.read_host(0x000C)[0] == 1


@pytest.mark.parametrize("where, response, status", [
    ("src", RESP_SLVERR, READ_SLVERR),
    ("src", RESP_DECERR, READ_DECERR),
    ("dst", RESP_SLVERR, WRITE_SLVERR),
    ("dst", RESP_DECERR, WRITE_DECERR),
    ("src table", RESP_SLVERR, READ_SLVERR),
    ("dst table", RESP_DECERR, READ_DECERR),
])
def test_bus_errors(where, response, status):
    engine, rng, _, _ = new_engine(11)
    engine.load(SRC_BASE, rng.randbytes(64))
    engine.load(SGL_BASE, sgl([(SRC_BASE, 64)]))
    engine.load(SGL_BASE + 0x100, sgl([(DST_BASE, 64)]))
    targets = {"src": SRC_BASE + 40, "dst": DST_BASE + 63, "src table": SGL_BASE + 8, "dst table": SGL_BASE + 0x100}
    target = targets[where]
    engine.memory.add_error_range(target, target + 1, response)
    entry = descriptor(CTR, 5, 1, SGL_BASE, SGL_BASE + 0x100, 64, src_count=1, dst_count=1, src_sgl=True, dst_sgl=True)
    submit(engine, [entry])
    assert cq_entry(engine, 0) == completion(1, status, 1, 0, 1)
    assert not any(engine.memory.is_defined(DST_BASE + i) for i in range(64))
    assert engine.memory.is_defined(DST_BASE + 64)


def test_short_sgl_is_bad_descriptor():
    engine, _, _, _ = new_engine(12)
    engine.load(SGL_BASE, sgl([(SRC_BASE, 16), (SRC_BASE + 0x100, 0)]))
    submit(engine, [descriptor(CTR, 5, 1, SGL_BASE, DST_BASE, 17, src_count=2, src_sgl=True)])
    assert cq_entry(engine, 0) == completion(1, BAD_DESCRIPTOR, 1, 0, 1)
    assert not engine.memory.is_defined(DST_BASE)


def test_sgl_entries_past_the_stream_are_not_read():
    engine, rng, key, _ = new_engine(13)
    engine.load(SRC_BASE, rng.randbytes(32))
    engine.load(SGL_BASE, sgl([(SRC_BASE, 32), (SRC_BASE + 0x100, 16), (SRC_BASE + 0x200, 16)]))
    engine.memory.add_error_range(SGL_BASE + 0x20, SGL_BASE + 0x30, RESP_SLVERR)
    submit(engine, [descriptor(ECB, 5, 1, SGL_BASE, DST_BASE, 32, src_count=3, src_sgl=True)])
    assert cq_entry(engine, 0) == completion(1, OK, 1, 0, 1)


def test_two_failures_allow_either_status():
    engine, _, _, _ = new_engine(14)
    engine.memory.add_error_range(SRC_BASE, SRC_BASE + 1, RESP_SLVERR)
    engine.memory.add_error_range(DST_BASE, DST_BASE + 1, RESP_DECERR)
    submit(engine, [descriptor(ECB, 5, 1, SRC_BASE, DST_BASE, 64)])
    record = engine.completions[0]
    assert sorted(entry.status for entry in record.alternatives) == [READ_SLVERR, WRITE_DECERR]
    assert not engine.memory.is_defined(CQ_BASE + 8)
    assert engine.memory.read(CQ_BASE, 8) == (1).to_bytes(8, "little")


def test_descriptor_read_error_stops_queue():
    engine, _, _, _ = new_engine(15)
    engine.memory.add_error_range(SQ_BASE + 64 * 2, SQ_BASE + 64 * 2 + 1, RESP_SLVERR)
    engine.write_host(0x0014, 1)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(4)])
    assert engine.read_host(queue_reg(0, 0x20))[0] & 4
    assert engine.read_host(0x0020)[0] == 1
    assert engine.read_host(0x0010)[0] & 1
    assert engine.err_irq()
    assert engine.read_host(0x0018)[0] & 0x1F == 1
    value, mask, _ = engine.read_host(0x001C)
    assert (value & mask, mask & 0xFFFF) == (0x0001, 0xFFFF)
    assert engine.read_host(0x0018)[0] & 0x1F == 0
    assert not engine.memory.is_defined(DST_BASE + 16)


def test_descriptor_read_error_keeps_later_rung_jobs_running():
    engine, rng, key, _ = new_engine(19)
    plaintext = rng.randbytes(16)
    engine.load(SRC_BASE, plaintext)
    engine.load(DST_BASE, bytes(96))
    engine.memory.add_error_range(SQ_BASE + 64 * 2, SQ_BASE + 64 * 3, RESP_SLVERR)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(6)])
    assert [job.descriptor.cookie for job in engine.jobs] == [0, 1, 3, 4, 5]
    output = sm4(key, modes.ECB(), plaintext)
    for job in engine.jobs[2:]:
        assert job.completion is None
        assert not engine.memory.is_defined(job.descriptor.dst)
        assert job.dst_alternatives == [(job.descriptor.dst, [bytes(16), output])]
    assert engine.memory.read(DST_BASE + 32, 16) == bytes(16)


def test_completion_write_error_stops_queue():
    engine, _, _, _ = new_engine(16)
    engine.memory.add_error_range(CQ_BASE + 16 * 4, CQ_BASE + 16 * 4 + 1, RESP_DECERR)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(2)])
    engine.quiesce()
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(2, 6)], first=2)
    assert engine.read_host(0x0020)[0] == 1
    assert engine.read_host(0x001C)[0] & 0xFFFF == 0x0002
    assert cq_entry(engine, 1) == completion(1, OK, 2, 0, 1)
    assert [engine.memory.is_defined(CQ_BASE + 16 * i) for i in range(6)] == [True, True, False, False, False, True]


def test_completion_write_error_keeps_rung_jobs_running():
    engine, rng, key, _ = new_engine(18)
    plaintext = rng.randbytes(64)
    engine.load(SRC_BASE, plaintext)
    engine.load(DST_BASE, bytes(192))
    engine.memory.add_error_range(CQ_BASE, CQ_BASE + 1, RESP_SLVERR)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 64 * i, 64) for i in range(3)])
    assert engine.read_host(0x0020)[0] == 1
    assert [job.descriptor.cookie for job in engine.jobs] == [0, 1, 2]
    assert engine.memory.read(DST_BASE, 64) == sm4(key, modes.ECB(), plaintext)
    for job in engine.jobs[1:]:
        assert job.completion is None
        assert not engine.memory.is_defined(job.descriptor.dst)
        assert job.dst_alternatives == [(job.descriptor.dst, [bytes(64), sm4(key, modes.ECB(), plaintext)])]
    assert [cq_entry(engine, i) for i in (1, 2)] == [bytes(16), bytes(16)]


def test_config_write_to_enabled_queue_is_ignored():
    engine, _, _, _ = new_engine(17)
    engine.write_host(0x0014, 4)
    assert engine.write_host(queue_reg(0, 0x14), 3) == RESP_OKAY
    assert engine.read_host(queue_reg(0, 0x14))[0] == 0
    assert engine.read_host(0x001C)[0] == 0x0014_0005
    assert engine.read_host(0x0010)[0] == 4
    engine.write_host(0x0010, 4)
    assert engine.read_host(0x0010)[0] == 0


def test_register_map():
    engine = Engine(num_queues=8, num_key_slots=64, num_pipes=2)
    assert engine.read_host(0x0000)[0] == 0x56420100
    assert engine.read_host(0x0004)[0] == 8 | 2 << 8 | 64 << 16
    assert engine.read_host(queue_reg(0, 0x10))[0] == 0x0101
    assert engine.read_host(queue_reg(8, 0x00))[2] == RESP_SLVERR
    assert engine.write_host(queue_reg(8, 0x00), 1) == RESP_SLVERR
    assert engine.read_host(0x3000 + 0x20 * 16)[2] == RESP_SLVERR
    assert engine.read_host(0x0030)[0] == 1
    assert engine.read_host(0x0034)[2] == RESP_SLVERR
    engine.write_host(0x002C, 0xFFFFFFFF, strobe=0x1)
    assert engine.read_host(0x002C)[0] == 0xFF


def test_key_port_results():
    engine = Engine(num_queues=8, num_key_slots=64)
    assert load_key(engine, 3, 4, bytes(range(16))) == 0
    assert engine.read_key(0x30) == 1 | 4 << 4
    assert load_key(engine, 3, 4, bytes(16)) == 2
    assert load_key(engine, 64, 4, bytes(16)) == 1
    engine.write_key(0x20, 9)
    engine.write_key(0x28, 2)
    assert engine.read_key(0x2C) >> 8 == 3
    engine.write_key(0x28, 3)
    assert engine.read_key(0x2C) >> 8 == 5
    assert engine.read_key(0x00) == 0
    assert engine.read_key(0x34) == 64


def test_key_port_map_and_strobes():
    engine = Engine(num_queues=8, num_key_slots=64)
    for address in (0x38, 0x3C, 0x68, 0xFC):
        assert engine.key_response(address) == RESP_SLVERR
    assert engine.key_response(0x34) == RESP_OKAY
    key = bytes(range(16))
    for i in range(4):
        engine.write_key(4 * i, int.from_bytes(key[4 * i : 4 * i + 4], "big"))
    engine.write_key(0x20, 7)
    # a write outside the map changes nothing, also where its low bits name a register
    assert engine.write_key(0x68, 1) == RESP_SLVERR
    assert engine.write_key(0x60, 9) == RESP_SLVERR
    assert engine.read_key(0x20) == 7 and engine.read_key(0x30) == 0
    # byte strobes merge into the staging words and KEY_SLOT
    engine.write_key(0x00, 0xAABBCCDD, strobe=0x5)
    engine.write_key(0x20, 0xFFFF, strobe=0x2)
    assert engine.read_key(0x20) == 0x307
    engine.write_key(0x20, 0x0009, strobe=0x3)
    engine.write_key(0x28, 1)
    assert engine.read_key(0x2C) == 0 and engine.read_key(0x30) == 1
    assert engine.slots[9].data_key == bytes([0x00, 0xBB, 0x02, 0xDD]) + key[4:]
    with pytest.raises(NotModelled):
        engine.write_key(0x28, 0x100, strobe=0x2)


def test_every_command_clears_the_staging_words():
    engine = Engine(num_queues=8, num_key_slots=64)
    assert load_key(engine, 3, 1, bytes(range(16)), bytes(range(16, 32))) == 0
    # refused commands clear the staged key as well
    for command, result in ((1, 2), (0, 5), (3, 5)):
        for i in range(8):
            engine.write_key(4 * i, 0x11111111 * (i + 1))
        engine.write_key(0x28, command)
        assert engine.read_key(0x2C) >> 8 == result
    engine.write_key(0x20, 4)
    engine.write_key(0x28, 1)
    assert engine.read_key(0x2C) == 0
    assert engine.slots[4].data_key == bytes(16) and engine.slots[4].tweak_key == bytes(16)
    assert engine.slots[4].owner == 1
    # the reserved bits of KEY_CMD are not part of the command
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 0xFFFFFFFD)
    assert engine.read_key(0x2C) == 0 and engine.read_key(0x30) == 1 | 1 << 4


def test_free_waits_for_jobs_in_the_table():
    engine, _, _, _ = new_engine(18)
    engine.write_host(queue_reg(0, 0x1C), 0)
    setup_queue(engine, sq_log2=3, cq_log2=1)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(3)])
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 2)
    assert engine.read_key(0x2C) == 1
    assert engine.read_key(0x30) & 3 == 2
    submit(engine, [descriptor(ECB, 5, 3, SRC_BASE, DST_BASE + 48, 16)], first=3)
    engine.write_host(queue_reg(0, 0x2C), 1)
    engine.write_host(queue_reg(0, 0x2C), 0)
    engine.write_host(queue_reg(0, 0x2C), 1)
    assert [engine.completions[i].alternatives[0].status for i in range(4)] == [OK, OK, OK, KEY_ERROR]
    assert engine.read_key(0x2C) == 0
    assert engine.read_key(0x30) == 0


def test_interrupt_coalescing():
    engine, _, _, _ = new_engine(19)
    engine.write_host(queue_reg(0, 0x34), 3)
    engine.write_host(queue_reg(0, 0x1C), 3)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(2)])
    assert engine.queue_irq(0) is False
    submit(engine, [descriptor(ECB, 5, 2, SRC_BASE, DST_BASE + 32, 16)], first=2)
    assert engine.queue_irq(0) is True
    engine.write_host(queue_reg(0, 0x38), 1)
    assert engine.queue_irq(0) is False


def test_interrupt_timer_on_the_callers_word():
    engine, _, _, _ = new_engine(20)
    engine.write_host(queue_reg(0, 0x34), 4 | 300 << 16)
    engine.write_host(queue_reg(0, 0x1C), 3)
    submit(engine, [descriptor(ECB, 5, 0, SRC_BASE, DST_BASE, 16)])
    assert engine.queue_irq(0) is None
    engine.settle_irq_timer(0, expired=False)
    assert engine.queue_irq(0) is False
    engine.settle_irq_timer(0, expired=True)
    assert engine.queue_irq(0) is True
    engine.write_host(queue_reg(0, 0x38), 1)
    # the timer restarted with the count, so four more completions set PENDING by count alone
    submit(engine, [descriptor(ECB, 5, 1 + i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(3)], first=1)
    engine.settle_irq_timer(0, expired=False)
    assert engine.queue_irq(0) is False
    submit(engine, [descriptor(ECB, 5, 4, SRC_BASE, DST_BASE + 48, 16)], first=4)
    assert engine.queue_irq(0) is True and engine.read_host(queue_reg(0, 0x38))[1] == 0xFFFFFFFF


def test_hazards():
    engine, _, _, _ = new_engine(20)
    submit(engine, [descriptor(CTR, 5, 1, SRC_BASE, SRC_BASE, 64)])
    assert engine.hazards == []
    submit(engine, [descriptor(CTR, 5, 2, SRC_BASE, SRC_BASE + 16, 64)], first=1)
    assert engine.hazards
    engine.hazards.clear()
    engine.quiesce()
    first_job = descriptor(CTR, 5, 3, SRC_BASE + 0x1000, DST_BASE, 64)
    second_job = descriptor(CTR, 5, 4, DST_BASE + 32, DST_BASE + 0x1000, 64)
    submit(engine, [first_job, second_job], first=2)
    assert engine.hazards


def completion_statuses(engine, index):
    return sorted(entry.status for entry in engine.completions[index].alternatives)


def test_abort_completes_every_fetched_job_once():
    engine, rng, _, _ = new_engine(21)
    engine.load(SRC_BASE, rng.randbytes(64))
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(2)])
    submit(engine, [descriptor(ECB, 9, 2, SRC_BASE, DST_BASE + 32, 16)], first=2)
    engine.write_host(queue_reg(0, 0x1C), 5)
    assert [completion_statuses(engine, i) for i in range(3)] == [[OK, ABORTED], [OK, ABORTED], [KEY_ERROR, ABORTED]]
    assert not engine.memory.is_defined(CQ_BASE + 8) and engine.memory.is_defined(CQ_BASE + 10)
    assert not engine.memory.is_defined(DST_BASE)
    assert engine.read_host(queue_reg(0, 0x1C))[0] & 5 == 0
    assert engine.read_host(queue_reg(0, 0x20))[0] & 0x1F == 0x2
    submit(engine, [descriptor(ECB, 5, 3, SRC_BASE, DST_BASE + 48, 16)], first=3)
    assert len(engine.jobs) == 3
    assert engine.read_host(queue_reg(0, 0x24))[0] == 4
    assert engine.read_host(queue_reg(0, 0x28))[0] == 3
    engine.write_host(queue_reg(0, 0x1C), 1)
    assert [engine.read_host(queue_reg(0, offset))[0] for offset in (0x24, 0x28, 0x2C, 0x30)] == [0, 0, 0, 0]


def test_abort_waits_for_completion_ring_space():
    engine, _, _, _ = new_engine(22)
    engine.write_host(queue_reg(0, 0x1C), 0)
    setup_queue(engine, sq_log2=3, cq_log2=1)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(3)])
    engine.write_host(queue_reg(0, 0x1C), 5)
    value, mask, _ = engine.read_host(queue_reg(0, 0x1C))
    assert value & mask == 4 and not mask & 1
    assert engine.read_host(queue_reg(0, 0x20))[0] & 0x8
    for head in (1, 0):
        engine.write_host(queue_reg(0, 0x2C), head)
    assert completion_statuses(engine, 2) == [OK, ABORTED]
    assert engine.read_host(queue_reg(0, 0x1C)) == (0, 0xFFFFFFFF, RESP_OKAY)
    engine.quiesce()
    engine.write_host(queue_reg(0, 0x1C), 5)
    assert completion_statuses(engine, 2) == [OK, ABORTED]


def test_tenant_reset_drops_work_of_the_tenant_only():
    engine, rng, key, _ = new_engine(23)
    assert load_key(engine, 6, 1, rng.randbytes(16)) == 0
    setup_queue(engine, queue=1, tenant=1, sq_base=SQ_BASE + 0x1000, cq_base=CQ_BASE + 0x1000)
    source = rng.randbytes(32)
    engine.load(SRC_BASE, source)
    submit(engine, [descriptor(ECB, 5, i, SRC_BASE, DST_BASE + 16 * i, 16) for i in range(2)])
    submit(engine, [descriptor(ECB, 6, 7, SRC_BASE + 16, DST_BASE + 64, 16)], queue=1, sq_base=SQ_BASE + 0x1000)
    engine.write_host(0x3000 + 0x18, 1)
    assert engine.read_host(0x3000 + 0x18)[0] == 0
    assert engine.read_host(0x0028)[0] == 1
    assert engine.read_host(0x0010)[0] & 0x8
    assert [engine.read_host(queue_reg(0, offset))[0] for offset in (0x1C, 0x24, 0x28, 0x2C, 0x30)] == [0] * 5
    assert engine.read_host(queue_reg(0, 0x14))[0] == 0 and engine.read_host(queue_reg(0, 0x00))[0] == SQ_BASE
    records = engine.completions[:2]
    assert all(record.maybe_unwritten and record.previous == bytes(16) for record in records)
    assert not engine.memory.is_defined(CQ_BASE) and not engine.memory.is_defined(DST_BASE)
    assert engine.memory.read(CQ_BASE + 0x1000, 16) == completion(7, OK, 1, 1, 1)
    assert engine.memory.is_defined(DST_BASE + 64)
    engine.write_key(0x20, 5)
    assert engine.read_key(0x30) == 1
    engine.write_host(0x0028, 1)
    assert engine.read_host(0x0028)[0] == 0
    engine.write_host(queue_reg(0, 0x1C), 1)
    engine.quiesce()
    submit(engine, [descriptor(ECB, 5, 9, SRC_BASE, DST_BASE + 128, 16)])
    assert engine.memory.read(DST_BASE + 128, 16) == sm4(key, modes.ECB(), source[:16])
    assert engine.memory.read(CQ_BASE, 16) == completion(9, OK, 1, 0, 1)


def test_free_races_descriptors_fetched_since_the_admission_point():
    engine, rng, key, _ = new_engine(24)
    source = rng.randbytes(32)
    engine.load(SRC_BASE, source)
    engine.load(DST_BASE, bytes(range(16)))
    submit(engine, [descriptor(ECB, 5, 0, SRC_BASE, DST_BASE, 16)])
    engine.mark_admitted()
    submit(engine, [descriptor(ECB, 5, 1, SRC_BASE + 16, DST_BASE + 16, 16)], first=1)
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 2)
    assert completion_statuses(engine, 0) == [OK]
    assert completion_statuses(engine, 1) == [OK, KEY_ERROR]
    (address, images), = engine.jobs[1].dst_alternatives
    assert address == DST_BASE + 16 and images == [bytes(16), sm4(key, modes.ECB(), source[16:])]
    assert engine.read_key_known(0x2C) & 0xF01 == 0
    assert engine.read_key_known(0x30) & 0xFF == 0
    with pytest.raises(NotModelled):
        engine.write_key(0x28, 1)


def test_load_while_a_held_free_runs():
    engine, _, _, _ = new_engine(25, tenant=3)
    submit(engine, [descriptor(ECB, 5, 0, SRC_BASE, DST_BASE, 16)])
    engine.mark_admitted()
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 2)
    engine.hold_free(5)
    assert engine.read_key(0x30) == 2 | 3 << 4 and engine.read_key_known(0x30) == 0xFFFFFFFF
    assert engine.read_key(0x2C) & 1 and engine.read_key_known(0x2C) & 1
    submit(engine, [descriptor(ECB, 5, 1, SRC_BASE, DST_BASE + 16, 16)], first=1)
    assert completion_statuses(engine, 1) == [KEY_ERROR]
    assert load_key(engine, 5, 4, bytes(range(16))) in (2, 4)
    assert engine.read_key_known(0x2C) & 0xF01 == 0x901
    assert engine.read_key(0x30) == 2 | 3 << 4
    engine.settle_key()
    assert engine.read_key(0x30) == 0 and engine.read_key(0x2C) & 1 == 0
    assert engine.read_key_known(0x2C) & 0xF01 == 0x901
    assert load_key(engine, 5, 3, bytes(range(16))) == 0
    assert engine.read_key(0x30) == 1 | 3 << 4


def test_busy_refusal_stays_the_last_result_after_the_free():
    engine, _, _, _ = new_engine(26, tenant=3)
    assert load_key(engine, 6, 3, bytes(range(16))) == 0
    submit(engine, [descriptor(ECB, 5, 0, SRC_BASE, DST_BASE, 16)])
    engine.mark_admitted()
    engine.write_key(0x20, 5)
    engine.write_key(0x28, 2)
    engine.hold_free(5)
    engine.write_key(0x20, 6)
    engine.write_key(0x28, 2)
    assert engine.read_key(0x2C) == 4 << 8 | 1 and engine.read_key_known(0x2C) == 0xFFFFFFFF
    engine.settle_key()
    assert engine.read_key(0x2C) == 4 << 8 and engine.read_key_known(0x2C) == 0xFFFFFFFF
    assert engine.read_key(0x30) == 1 | 3 << 4


def test_reset_returns_registers_and_slots_and_cuts_running_jobs():
    engine, rng, key, _ = new_engine(11)
    source = rng.randbytes(64)
    engine.load(SRC_BASE, source)
    submit(engine, [descriptor(ECB, 5, 0x44, SRC_BASE, DST_BASE, 64)])
    engine.quiesce()
    assert engine.memory.read(DST_BASE, 64) == sm4(key, modes.ECB(), source)
    engine.load(SRC_BASE + 0x1000, source)
    submit(engine, [descriptor(ECB, 5, 0x55, SRC_BASE + 0x1000, DST_BASE + 0x1000, 64)], first=1)
    engine.reset()
    expected = engine.expected_memory()
    assert all(expected.is_defined(DST_BASE + i) for i in range(64))
    assert not any(expected.is_defined(DST_BASE + 0x1000 + i) for i in range(64))
    assert not any(expected.is_defined(CQ_BASE + 16 + i) for i in range(16))
    assert expected.read(CQ_BASE, 16) == completion(0x44, OK, 1, 0, 1)
    assert engine.memory.read(SRC_BASE, 64) == source
    assert engine.read_host(0x0008)[0] == 0
    assert engine.read_host(0x000C)[0] & 1
    assert engine.read_host(queue_reg(0, 0x10))[0] == 0x101
    for offset in (0x00, 0x14, 0x1C, 0x24, 0x28, 0x2C, 0x30):
        assert engine.read_host(queue_reg(0, offset))[0] == 0
    engine.write_key(0x20, 5)
    assert engine.read_key(0x30) == 0


def test_unexpected_responses_log_their_id_and_set_unexpected_id():
    engine = Engine(4, 16, 1)
    engine.write_host(0x0014, 1 << 1)
    engine.unexpected_response(False, 0x40)
    engine.unexpected_response(True, 0x7F)
    assert engine.read_host(0x0010)[0] == 1 << 1
    assert engine.err_irq()
    assert engine.read_host(0x0018)[0] == 2
    assert engine.read_host(0x001C)[:2] == (3 | 0x40 << 16, 0xFFFF00FF)
    assert engine.read_host(0x001C)[:2] == (4 | 0x7F << 16, 0xFFFF00FF)
    assert engine.read_host(0x001C)[:2] == (0, 0xFFFFFFFF)
    engine.write_host(0x0010, 1 << 1)
    assert engine.read_host(0x0010)[0] == 0 and not engine.err_irq()
    for axi_id in range(17):
        engine.unexpected_response(True, axi_id)
    assert engine.read_host(0x0010)[0] == 1 << 1 | 1 << 4
    assert engine.read_host(0x0018)[0] == 16 | 1 << 8
    assert engine.read_host(0x0018)[0] == 16
    assert engine.read_host(0x001C)[0] == 4
