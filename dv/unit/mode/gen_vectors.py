import argparse
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from vbmodel import modes as model
from vbmodel.sm4 import Sm4

BLOCK = 16
SLOT_BYTES = 256
BEAT_BYTES = 32
CACHE_ENTRIES = 16
NUM_QUEUES = 64
NUM_TENANTS = 16

MODE_ECB, MODE_CBC, MODE_CTR, MODE_GCM, MODE_XTS = 0, 1, 2, 3, 4
SEC_PAYLOAD, SEC_AAD, SEC_TAG = 0, 1, 2
ST_OK, ST_BAD_DESCRIPTOR, ST_KEY_ERROR, ST_READ_SLVERR, ST_READ_DECERR = 0, 1, 2, 3, 4
ST_AUTH_FAIL = 7
GCM_MODES = [(MODE_GCM, 0), (MODE_GCM, 1)]
DU_WHOLE, DU_512, DU_4K = 0, 1, 2
DU_BYTES = {DU_WHOLE: None, DU_512: 512, DU_4K: 4096}
MASK64 = (1 << 64) - 1
MASK128 = (1 << 128) - 1


def ecb(key, data, encrypt):
    context = Cipher(algorithms.SM4(key), modes.ECB())
    worker = context.encryptor() if encrypt else context.decryptor()
    return worker.update(data) + worker.finalize()


def cbc(key, iv, data, encrypt):
    context = Cipher(algorithms.SM4(key), modes.CBC(iv))
    worker = context.encryptor() if encrypt else context.decryptor()
    return worker.update(data) + worker.finalize()


def blocks_of(data):
    return [data[i : i + BLOCK] for i in range(0, len(data), BLOCK)]


def xor(left, right):
    return bytes(a ^ b for a, b in zip(left, right))


def ctr_counters(iv, count):
    """Counter blocks whose low 32 bits count up modulo 2^32."""
    high = iv[:12]
    low = int.from_bytes(iv[12:], "big")
    return [high + ((low + i) & 0xFFFFFFFF).to_bytes(4, "big") for i in range(count)]


class Profile:
    """Knobs of one test, written to the vector file or used to shape its jobs."""

    def __init__(self, **fields):
        self.streams = 8
        self.jobs_per_stream = (4, 10)
        self.modes = [(MODE_ECB, 0), (MODE_ECB, 1), (MODE_CBC, 0), (MODE_CBC, 1), (MODE_CTR, 0), (MODE_CTR, 1)]
        self.unsupported_rate = 0.0
        self.job_blocks = (0, 40)
        self.zero_job_rate = 0.03
        self.chunk_bytes = (1, 256)
        self.small_chunk_rate = 0.15
        self.zero_chunk_rate = 0.0
        self.aligned = False
        self.error_rate = 0.0
        self.drop_after_error = 0.5
        self.ctr_wrap_rate = 0.2
        self.tenants = 4
        self.caps = {}
        # testbench knobs
        self.grant_rate = 60
        self.land_min = 4
        self.land_max = 150
        self.out_avail_rate = 100
        self.out_return_max = 20
        self.land_return_max = 10
        self.entry_fill_max = 0
        self.entry_refill_rate = 0
        self.other_pipe_rate = 5
        self.zero_land_pulse = 50
        self.discards = []
        self.resets = []
        self.min_occupancy = 0
        self.measure_occupancy = 0
        self.max_ahead = 0
        # gcm jobs: additional data and payload lengths, tag lengths, wrong tags
        self.aad_lengths = [0, 1, 15, 16, 17, 20, (300, 700)]
        self.payload_lengths = [0, 1, 15, 16, 17, 31, 32, 33, 255, 256, 257, 300, (1, 300)]
        self.tag_lengths = (4, 16)
        self.wrong_tag_rate = 0.25
        # xts jobs: data unit sizes, partial final block rate, unit numbers near
        # the 64-bit and 128-bit carries, a chunk cut inside the stolen pair
        self.xts_units = [DU_WHOLE, DU_512, DU_4K]
        self.xts_partial_rate = 0.5
        self.xts_carry_rate = 0.2
        self.xts_split_rate = 0.5
        self.xts_bytes = None
        self.xts_steal_all = 0
        # refused key reads: a cache entry whose fill is refused at a cycle, and
        # the share of xts key slots whose tweak key reads are refused
        self.refused_entry = -1
        self.refused_at = 0
        self.refused_slot_rate = 0.0
        # share of jobs granted in the express class, in percent
        self.express_rate = 0
        self.__dict__.update(fields)


# landing, grants and chunks of the profiles that measure pipe occupancy
LOAD_FLOW = dict(
    zero_job_rate=0.0,
    aligned=True,
    small_chunk_rate=0.0,
    land_min=2,
    land_max=20,
    grant_rate=100,
    other_pipe_rate=0,
    tenants=1,
    measure_occupancy=1,
)

PROFILES = {
    "mixed": Profile(streams=24, jobs_per_stream=(6, 14), tenants=6),
    "short": Profile(
        streams=3,
        jobs_per_stream=(20, 30),
        chunk_bytes=(1, 24),
        small_chunk_rate=0.6,
        zero_chunk_rate=0.08,
        job_blocks=(0, 12),
        zero_job_rate=0.08,
        land_min=1,
        land_max=12,
        grant_rate=90,
    ),
    "single": Profile(
        streams=2,
        modes=[(MODE_ECB, 0), (MODE_ECB, 1), (MODE_CBC, 1), (MODE_CTR, 0), (MODE_CTR, 1)],
        jobs_per_stream=(20, 30),
        job_blocks=(1, 60),
        small_chunk_rate=0.1,
        land_min=1,
        land_max=8,
        grant_rate=100,
    ),
    "ctr_wrap": Profile(
        streams=16,
        modes=[(MODE_CTR, 0), (MODE_CTR, 1)],
        ctr_wrap_rate=1.0,
        job_blocks=(1, 30),
        jobs_per_stream=(6, 10),
    ),
    "cbc_load_32": Profile(
        streams=32,
        modes=[(MODE_CBC, 0)],
        jobs_per_stream=(3, 3),
        job_blocks=(128, 128),
        **LOAD_FLOW,
        max_ahead=2,
        min_occupancy=88,
    ),
    "cbc_load_48": Profile(
        streams=48,
        modes=[(MODE_CBC, 0)],
        jobs_per_stream=(2, 2),
        job_blocks=(128, 128),
        **LOAD_FLOW,
        max_ahead=2,
        min_occupancy=95,
    ),
    "errors": Profile(
        streams=20,
        jobs_per_stream=(6, 12),
        error_rate=0.06,
        unsupported_rate=0.08,
        tenants=5,
        discards=[(300 + 250 * i, 20 + (i * 37) % 200, i % 20) for i in range(16)],
    ),
    "reset": Profile(
        streams=16,
        jobs_per_stream=(10, 16),
        error_rate=0.02,
        tenants=4,
        resets=[(1500, 3), (3000, 10), (3400, 1)],
    ),
    "keys": Profile(
        streams=10,
        jobs_per_stream=(8, 14),
        job_blocks=(0, 20),
        land_min=1,
        land_max=20,
        grant_rate=25,
        entry_fill_max=200,
        entry_refill_rate=40,
    ),
    # One capped tenant with one chunk at a time. The read of a carried tail
    # waits behind the cap until the end marker has left the pipe, so for a few
    # cycles after the hand-over only the landing slot keeps the tenant busy.
    "capped_tail": Profile(
        streams=1,
        tenants=1,
        caps={0: 1},
        jobs_per_stream=(20, 30),
        job_blocks=(1, 20),
        chunk_bytes=(17, 47),
        small_chunk_rate=0.0,
        grant_rate=5,
        max_ahead=1,
        other_pipe_rate=0,
    ),
    "gcm": Profile(
        streams=16,
        modes=GCM_MODES,
        jobs_per_stream=(6, 12),
        tenants=4,
    ),
    # small chunks, so that additional data and tags straddle chunks
    "gcm_short": Profile(
        streams=4,
        modes=GCM_MODES,
        jobs_per_stream=(12, 20),
        aad_lengths=[0, 1, 15, 16, 17, 20, 33, (34, 300)],
        payload_lengths=[0, 1, 15, 16, 17, 20, (1, 120)],
        chunk_bytes=(1, 24),
        small_chunk_rate=0.6,
        land_min=1,
        land_max=12,
        grant_rate=90,
    ),
    "gcm_mixed": Profile(
        streams=40,
        modes=[(MODE_ECB, 0), (MODE_CBC, 0), (MODE_CBC, 1), (MODE_CTR, 0)] + GCM_MODES * 2,
        jobs_per_stream=(5, 10),
        tenants=6,
        error_rate=0.02,
        discards=[(800 + 900 * i, 10 + (i * 53) % 120, i % 40) for i in range(8)],
    ),
    # long gcm encryptions on 32 streams, one block per cycle into the pipe
    "gcm_load": Profile(
        streams=32,
        modes=[(MODE_GCM, 0)],
        jobs_per_stream=(3, 3),
        aad_lengths=[16],
        payload_lengths=[2048],
        tag_lengths=(16, 16),
        **LOAD_FLOW,
        max_ahead=2,
        min_occupancy=90,
    ),
    "xts": Profile(
        streams=16,
        modes=[(MODE_XTS, 0), (MODE_XTS, 1)],
        jobs_per_stream=(6, 12),
        job_blocks=(1, 48),
        zero_job_rate=0.0,
        xts_units=[DU_WHOLE, DU_512],
        tenants=4,
    ),
    "xts_steal": Profile(
        streams=6,
        modes=[(MODE_XTS, 0), (MODE_XTS, 1)],
        jobs_per_stream=(30, 40),
        job_blocks=(1, 6),
        zero_job_rate=0.0,
        xts_partial_rate=1.0,
        xts_split_rate=0.7,
        xts_units=[DU_WHOLE],
        xts_steal_all=1,
        chunk_bytes=(1, 40),
        small_chunk_rate=0.4,
        zero_chunk_rate=0.05,
        land_min=1,
        land_max=30,
        grant_rate=80,
    ),
    "xts_units": Profile(
        streams=5,
        modes=[(MODE_XTS, 0), (MODE_XTS, 1)],
        jobs_per_stream=(2, 4),
        job_blocks=(1, 2),
        zero_job_rate=0.0,
        xts_bytes=[(DU_512, 512, 8 * 512), (DU_4K, 4096, 3 * 4096)],
        xts_carry_rate=0.5,
        land_min=1,
        land_max=40,
        grant_rate=90,
    ),
    "xts_mixed": Profile(
        streams=32,
        modes=[(MODE_ECB, 0), (MODE_CBC, 0), (MODE_CBC, 1), (MODE_CTR, 0), (MODE_XTS, 0), (MODE_XTS, 1),
               (MODE_XTS, 0), (MODE_XTS, 1)],
        jobs_per_stream=(6, 10),
        job_blocks=(1, 40),
        zero_job_rate=0.0,
        xts_units=[DU_WHOLE, DU_512],
        error_rate=0.02,
        tenants=6,
        discards=[(2000 + 900 * i, 30 + (i * 53) % 150, 3 * i) for i in range(6)],
    ),
    "xts_load_16": Profile(
        streams=16,
        modes=[(MODE_XTS, 0), (MODE_XTS, 1)],
        jobs_per_stream=(3, 3),
        job_blocks=(256, 256),
        **LOAD_FLOW,
        xts_partial_rate=0.0,
        xts_units=[DU_4K],
        max_ahead=3,
        min_occupancy=95,
    ),
    # Jobs on entry 15 wait for a fill that is refused at cycle 400, and a
    # quarter of the xts key slots refuse their tweak key reads. Those jobs
    # write nothing and their chunks end with KEY_ERROR.
    "key_refused": Profile(
        streams=24,
        modes=[(MODE_ECB, 0), (MODE_CBC, 0), (MODE_CTR, 1), (MODE_XTS, 0), (MODE_XTS, 1), (MODE_XTS, 0),
               (MODE_XTS, 1)] + GCM_MODES,
        jobs_per_stream=(6, 10),
        job_blocks=(1, 40),
        zero_job_rate=0.0,
        xts_units=[DU_WHOLE, DU_512],
        error_rate=0.03,
        unsupported_rate=0.03,
        tenants=6,
        refused_entry=15,
        refused_at=400,
        refused_slot_rate=0.25,
        discards=[(1500 + 700 * i, 20 + (i * 53) % 150, 5 * i) for i in range(6)],
    ),
    # A third of the jobs express, with output slots held long after their
    # hand-over, so that normal claims often meet the express reserve.
    "express_mixed": Profile(
        streams=32,
        modes=[(MODE_ECB, 0), (MODE_CBC, 0), (MODE_CBC, 1), (MODE_CTR, 0), (MODE_XTS, 0), (MODE_XTS, 1)]
        + GCM_MODES,
        jobs_per_stream=(6, 10),
        job_blocks=(1, 40),
        zero_job_rate=0.0,
        xts_units=[DU_WHOLE, DU_512],
        error_rate=0.02,
        tenants=6,
        express_rate=30,
        out_return_max=300,
        discards=[(1500 + 800 * i, 20 + (i * 53) % 150, 5 * i) for i in range(6)],
    ),
    "caps": Profile(
        streams=20,
        jobs_per_stream=(5, 10),
        tenants=4,
        caps={0: 1, 1: 2, 2: 5},
        out_avail_rate=35,
        out_return_max=120,
        land_max=400,
        entry_fill_max=300,
        entry_refill_rate=2,
        other_pipe_rate=15,
    ),
}


class Writer:
    def __init__(self, stream):
        self.stream = stream

    def line(self, *fields):
        self.stream.write(" ".join(str(f) for f in fields) + "\n")


def hex_or_dash(data):
    return data.hex() if data else "-"


def pick_length(rng, choices):
    choice = rng.choice(choices)
    return rng.randint(*choice) if isinstance(choice, tuple) else choice
def xts_length(rng, profile, du_size):
    """A job length that admission accepts: at least 16 bytes, no unit of 1 to 15 bytes."""
    if profile.xts_bytes is not None:
        low, high = profile.xts_bytes
    else:
        low, high = 16 * profile.job_blocks[0], 16 * profile.job_blocks[1]
    while True:
        length = rng.randint(max(low, BLOCK), max(high, BLOCK))
        if rng.random() >= profile.xts_partial_rate:
            length -= length % BLOCK
        elif length % BLOCK == 0:
            length += rng.randint(1, BLOCK - 1)
        size = DU_BYTES[du_size]
        if length >= BLOCK and (size is None or not 1 <= length % size < BLOCK):
            return length


def xts_unit_number(rng, profile):
    if rng.random() >= profile.xts_carry_rate:
        return rng.getrandbits(128)
    near = rng.choice([MASK64, MASK128])
    number = near - rng.randint(0, 3)
    if near == MASK64:
        number |= rng.getrandbits(64) << 64
    return number & MASK128


def make_job(rng, profile):
    mode, decrypt = rng.choice(profile.modes)
    if rng.random() < profile.unsupported_rate:
        mode, decrypt = rng.choice([(MODE_XTS, 0), (MODE_XTS, 1)])
    if mode == MODE_XTS:
        if profile.xts_bytes is not None:
            du_size, low, high = rng.choice(profile.xts_bytes)
            length = xts_length(rng, Profile(xts_bytes=(low, high), xts_partial_rate=profile.xts_partial_rate),
                                du_size)
        else:
            du_size = rng.choice(profile.xts_units)
            length = xts_length(rng, profile, du_size)
        iv = xts_unit_number(rng, profile).to_bytes(BLOCK, "little")
        return mode, decrypt, iv, rng.randbytes(length), du_size
    if rng.random() < profile.zero_job_rate:
        length = 0
    else:
        count = rng.randint(*profile.job_blocks)
        length = count * BLOCK
        if mode == MODE_CTR and count:
            length -= rng.randint(0, BLOCK - 1)
    iv = bytearray(rng.randbytes(BLOCK))
    if mode == MODE_CTR and rng.random() < profile.ctr_wrap_rate:
        blocks = (length + BLOCK - 1) // BLOCK
        low = (0x100000000 - rng.randint(0, max(blocks, 1) + 1)) & 0xFFFFFFFF
        iv[12:] = low.to_bytes(4, "big")
    iv = bytes(iv)
    data = rng.randbytes(length)
    return mode, decrypt, iv, data, DU_WHOLE


def crypt_xts(key, tweak_key, decrypt, iv, data, du_size, entry, table):
    """Model output of an xts job, with the blocks the mode unit sends to the pipe.

    The pipe blocks follow the ciphertext stealing of IEEE Std 1619: the last full
    block with its tweak, then the final partial block completed from that result
    with the other tweak. The assembled output must equal the model's.
    """
    data_cipher = Sm4(key)
    function = data_cipher.decrypt_block if decrypt else data_cipher.encrypt_block
    number = int.from_bytes(iv, "little")
    size = DU_BYTES[du_size] or len(data)
    out = []

    def run(block, tweak):
        whitened = xor(block, tweak)
        result = function(whitened)
        table[(entry, decrypt, whitened)] = result
        return xor(result, tweak)

    for index, offset in enumerate(range(0, len(data), size)):
        unit = data[offset : offset + size]
        full, partial = divmod(len(unit), BLOCK)
        tweaks = model.xts_tweaks(Sm4(tweak_key), number + index, full + (1 if partial else 0))
        blocks = blocks_of(unit)
        if not partial:
            out += [run(block, tweak) for block, tweak in zip(blocks, tweaks)]
            continue
        out += [run(blocks[i], tweaks[i]) for i in range(full - 1)]
        first, second = tweaks[full - 1], tweaks[full]
        if decrypt:
            first, second = second, first
        head = run(blocks[full - 1], first)
        out.append(run(blocks[full] + head[partial:], second))
        out.append(head[:partial])
    result = b"".join(out)
    crypt = model.xts_decrypt if decrypt else model.xts_encrypt
    expected = crypt(Sm4(key), Sm4(tweak_key), number, data, DU_BYTES[du_size])
    if result != expected:
        raise AssertionError("pipe blocks of an xts job do not assemble to the model's output")
    return result


def xts_out_bound(position, length):
    """Output bytes a chunk ending at position may hand over: whole blocks, never the stolen one."""
    if position >= length:
        return length
    bound = position - position % BLOCK
    if length % BLOCK:
        bound = min(bound, (length // BLOCK - 1) * BLOCK)
    return bound


class GcmJob:
    """Sections of the source stream and the expected destination of one GCM job."""

    def __init__(self, rng, profile, key, decrypt):
        self.aad = rng.randbytes(pick_length(rng, profile.aad_lengths))
        payload = rng.randbytes(pick_length(rng, profile.payload_lengths))
        self.tag_len = rng.randint(*profile.tag_lengths)
        # bytes 12 to 15 of the descriptor IV are not part of a GCM IV
        self.iv = rng.randbytes(BLOCK)
        cipher = Sm4(key)
        ciphertext, tag = model.gcm_encrypt(cipher, self.iv[:12], self.aad, payload, self.tag_len)
        if decrypt:
            tag = bytearray(tag)
            if rng.random() < profile.wrong_tag_rate:
                bit = rng.randrange(8 * self.tag_len)
                tag[bit // 8] ^= 0x80 >> (bit % 8)
            tag = bytes(tag)
            self.data = ciphertext
            self.out, ok = model.gcm_decrypt(cipher, self.iv[:12], self.aad, ciphertext, tag)
            if self.out != payload:
                sys.exit("the model's GCM decryption does not return the plaintext")
            self.status = ST_OK if ok else ST_AUTH_FAIL
            self.sections = [(SEC_AAD, self.aad), (SEC_PAYLOAD, ciphertext), (SEC_TAG, tag)]
            self.tag = b""
        else:
            self.data = payload
            self.out = ciphertext
            self.status = ST_OK
            self.sections = [(SEC_AAD, self.aad), (SEC_PAYLOAD, payload)]
            self.tag = tag

    def pipe_entries(self, key, entry, table):
        """J0 and the payload counters from inc32(J0), through the forward cipher."""
        cipher = Sm4(key)
        j0 = model.gcm_pre_counter_block(self.iv[:12])
        count = (len(self.data) + BLOCK - 1) // BLOCK
        for counter in [j0] + model.counter_blocks(model.increment32(j0), count):
            table[(entry, 0, counter)] = cipher.encrypt_block(counter)


# The pipe table maps every block the mode unit may send to the pipe to its SM4
# result, so the behavioral pipe of the testbench needs no cipher of its own.
def crypt_job(key, mode, decrypt, iv, data, entry, table):
    """Return the output bytes and add the job's pipe transactions to the table."""
    if mode == MODE_ECB:
        out = ecb(key, data, not decrypt)
        for block, result in zip(blocks_of(data), blocks_of(out)):
            table[(entry, decrypt, block)] = result
        return out
    if mode == MODE_CBC:
        out = cbc(key, iv, data, not decrypt) if data else b""
        if decrypt:
            results = blocks_of(ecb(key, data, False)) if data else []
            for block, result in zip(blocks_of(data), results):
                table[(entry, 1, block)] = result
        else:
            chain = iv
            for block, result in zip(blocks_of(data), blocks_of(out)):
                table[(entry, 0, xor(block, chain))] = result
                chain = result
        return out
    if mode == MODE_CTR:
        count = (len(data) + BLOCK - 1) // BLOCK
        counters = ctr_counters(iv, count)
        stream = ecb(key, b"".join(counters), True) if count else b""
        for counter, result in zip(counters, blocks_of(stream)):
            table[(entry, 0, counter)] = result
        return xor(data, stream[: len(data)])
    return b""


def cut_chunks(rng, profile, length, chunks=None, split=None):
    """Chunk offsets and lengths that cover the job, each fitting one landing slot."""
    chunks = [] if chunks is None else chunks
    left = length
    done = 0
    while True:
        offset = 0 if profile.aligned else rng.randrange(BEAT_BYTES)
        room = SLOT_BYTES - offset
        if left and rng.random() < profile.zero_chunk_rate and chunks:
            size = 0
        elif rng.random() < profile.small_chunk_rate:
            size = rng.randint(1, BLOCK - 1)
        else:
            size = rng.randint(*profile.chunk_bytes)
        size = min(size, room, left)
        if profile.aligned:
            size = min(room, left)
        if split is not None and done < split < done + size:
            size = split - done
        chunks.append((offset, size))
        left -= size
        done += size
        if left == 0:
            break
    return chunks


def cut_sections(rng, profile, sections):
    """Chunks of the non-empty sections in order, as offset, size, section, section_last."""
    chunks = []
    for section, data in sections:
        if not data:
            continue
        pieces = cut_chunks(rng, profile, len(data), [])
        for index, (offset, size) in enumerate(pieces):
            chunks.append((offset, size, section, int(index == len(pieces) - 1)))
    if not chunks:
        offset = 0 if profile.aligned else rng.randrange(BEAT_BYTES)
        chunks.append((offset, 0, SEC_PAYLOAD, 1))
    return chunks


def gcm_chunk_output(job, chunk, start, position, last):
    """Output bytes of a GCM chunk that covers source bytes [start, position) of its section."""
    _, size, section, section_last = chunk
    expected = b""
    if section == SEC_PAYLOAD and size:
        out_start = start - start % BLOCK
        out_end = position if section_last else position - position % BLOCK
        expected = job.out[out_start:out_end]
    if last:
        expected += job.tag
    return expected


def generate(profile, seed, out):
    rng = random.Random(seed)
    writer = Writer(out)
    keys = [rng.randbytes(BLOCK) for _ in range(CACHE_ENTRIES)]
    tweak_keys = {}
    refused_slots = set()
    table = {}
    queues = rng.sample(range(NUM_QUEUES), profile.streams)
    tenant_of = {q: rng.randrange(profile.tenants) for q in queues}

    body = []
    totals = {"jobs": 0, "chunks": 0, "blocks": 0}
    for queue in queues:
        jobs = rng.randint(*profile.jobs_per_stream)
        body.append(("stream", queue, tenant_of[queue], jobs))
        for _ in range(jobs):
            entry = rng.randrange(CACHE_ENTRIES)
            key = keys[entry]
            mode, decrypt, iv, data, du_size = make_job(rng, profile)
            gcm = None
            if mode == MODE_GCM:
                gcm = GcmJob(rng, profile, key, decrypt)
                gcm.pipe_entries(key, entry, table)
                iv, data = gcm.iv, gcm.data
                chunks = cut_sections(rng, profile, gcm.sections)
            else:
                split = None
                if mode == MODE_XTS:
                    key_slot = rng.randrange(1024)
                    if key_slot not in tweak_keys and rng.random() < profile.refused_slot_rate:
                        refused_slots.add(key_slot)
                    tweak_keys.setdefault(key_slot, rng.randbytes(BLOCK))
                    output = crypt_xts(key, tweak_keys[key_slot], decrypt, iv, data, du_size, entry, table)
                    # a cut between the start of the last full block and the end of the job
                    if len(data) % BLOCK and rng.random() < profile.xts_split_rate:
                        last_full = (len(data) // BLOCK - 1) * BLOCK
                        split = rng.randint(last_full + 1, len(data) - 1)
                else:
                    output = crypt_job(key, mode, decrypt, iv, data, entry, table)
                pieces = cut_chunks(rng, profile, len(data), split=split)
                chunks = [(offset, size, SEC_PAYLOAD, int(i == len(pieces) - 1)) for i, (offset, size) in enumerate(pieces)]
            supported = mode in (MODE_ECB, MODE_CBC, MODE_CTR, MODE_GCM, MODE_XTS)
            refused = entry == profile.refused_entry or (mode == MODE_XTS and key_slot in refused_slots)

            error_at = None
            error_status = ST_OK
            landed = [i for i, chunk in enumerate(chunks) if chunk[1]]
            if landed and rng.random() < profile.error_rate * len(chunks):
                error_at = rng.choice(landed)
                error_status = rng.choice([ST_READ_SLVERR, ST_READ_DECERR])
            drop = error_at is not None and rng.random() < profile.drop_after_error

            job_id = rng.randrange(256)
            if mode != MODE_XTS:
                key_slot = rng.randrange(1024)
            aad_len, tag_len = (len(gcm.aad), gcm.tag_len) if gcm else (0, 0)
            body.append(
                ("job", queue, job_id, mode, decrypt, entry, key_slot, iv.hex(), len(data), len(chunks), aad_len, tag_len,
                 du_size)
            )
            totals["jobs"] += 1

            position = 0
            for index, chunk in enumerate(chunks):
                offset, size, section, section_last = chunk
                if index and section != chunks[index - 1][2]:
                    position = 0
                start = position
                position += size
                last = index == len(chunks) - 1
                failed = error_at is not None and index >= error_at
                status = error_status if error_at == index else ST_OK
                dropped = 1 if (drop and index > error_at) else 0
                source = dict(gcm.sections)[section] if gcm else data

                # a block belongs to the chunk that completes it
                exp_status = ST_OK
                if gcm:
                    expected = gcm_chunk_output(gcm, chunk, start, position, last)
                    if last:
                        exp_status = gcm.status
                else:
                    out_start = start - start % BLOCK
                    out_end = position if (last and mode == MODE_CTR) else position - position % BLOCK
                    if mode == MODE_XTS:
                        out_start = xts_out_bound(start, len(data))
                        out_end = xts_out_bound(position, len(data))
                    expected = output[out_start:out_end]
                exp_discard = 0
                if not supported:
                    expected, exp_status, exp_discard = b"", ST_BAD_DESCRIPTOR, 1
                elif failed:
                    expected, exp_status, exp_discard = b"", error_status, 1
                elif refused:
                    # a chunk without output may end before the refusal arrives
                    exp_discard = 2 if not expected else 1
                    expected, exp_status = b"", ST_KEY_ERROR
                body.append(
                    ("chunk", offset, size, section, status, dropped, len(expected), exp_status, exp_discard, section_last)
                )
                body.append(("in", hex_or_dash(source[start:position])))
                body.append(("out", hex_or_dash(expected)))
                totals["chunks"] += 1
                totals["blocks"] += (len(expected) + BLOCK - 1) // BLOCK

    writer.line("cfg", "streams", profile.streams)
    for name in (
        "grant_rate",
        "land_min",
        "land_max",
        "out_avail_rate",
        "out_return_max",
        "land_return_max",
        "entry_fill_max",
        "entry_refill_rate",
        "other_pipe_rate",
        "zero_land_pulse",
        "min_occupancy",
        "measure_occupancy",
        "max_ahead",
        "xts_steal_all",
        "express_rate",
    ):
        writer.line("cfg", name, getattr(profile, name))
    for tenant, cap in sorted(profile.caps.items()):
        writer.line("cap", tenant, cap)
    for start, cycles, stream in profile.discards:
        writer.line("discard", start, cycles, queues[stream % len(queues)])
    for cycle, cycles in profile.resets:
        writer.line("reset", cycle, cycles)
    for entry, key in enumerate(keys):
        writer.line("hkey", entry, model.gcm_hash_subkey(Sm4(key)).hex())
    for slot, tweak_key in sorted(tweak_keys.items()):
        writer.line("tkey", slot, tweak_key.hex())
    for slot in sorted(refused_slots):
        writer.line("tkey_refused", slot)
    if profile.refused_entry >= 0:
        writer.line("entry_refused", profile.refused_entry, profile.refused_at)
    for (entry, decrypt, block), result in table.items():
        writer.line("pipe", entry, decrypt, block.hex(), result.hex())
    for record in body:
        writer.line(*record)
    writer.line("end")
    return totals


def main():
    parser = argparse.ArgumentParser(description="Write stimulus and expected results for the vb_mode unit testbench.")
    parser.add_argument("--profile", required=True, choices=sorted(PROFILES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.out, "w", encoding="ascii") as out:
        totals = generate(PROFILES[args.profile], args.seed, out)
    print(f"{args.profile}: {totals['jobs']} jobs, {totals['chunks']} chunks, {totals['blocks']} output blocks", file=sys.stderr)


if __name__ == "__main__":
    main()
