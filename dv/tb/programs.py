import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from vbmodel import modes as model_modes  # noqa: E402
from vbmodel.sm4 import Sm4  # noqa: E402

LINE_BYTES = 256
RING_BASE = 0x1_0000_0000
RING_STRIDE = 0x10_0000
CQ_OFFSET = 0x8_0000
SOURCE_BASE = 0x0100_0000
DESTINATION_BASE = 0x0200_0000
RERUN_BASE = 0x0300_0000
MODE_ECB = 0
MODE_CTR = 2
KEY_CYCLES = 1000
JOBS_PER_PHASE = 8
MEASURE_JOB_BYTES = 8192
GLOBAL_CTRL = 0x0008
INLINE_CFG = 0x002C
INLINE_STATUS = 0x0030
INLINE_OK = 0
INLINE_KEY_ERROR = 2
INLINE_FRAME_ERROR = 9
INLINE_CYCLES = 20000


def queue_register(queue, offset):
    return 0x1000 + 0x40 * queue + offset


# expected payloads come from SM4 of the cryptography package
def sm4_ecb(key, data):
    encryptor = Cipher(algorithms.SM4(key), modes.ECB()).encryptor()
    return encryptor.update(data) + encryptor.finalize()


def sm4_ctr(key, counter_block, data):
    # the engine counts only the low 32 bits, so counters are kept far from a wrap
    assert int.from_bytes(counter_block[12:], "big") + len(data) // 16 + 1 < 1 << 32
    encryptor = Cipher(algorithms.SM4(key), modes.CTR(counter_block)).encryptor()
    return encryptor.update(data) + encryptor.finalize()


def descriptor(mode, slot, cookie, source, destination, length, iv=bytes(16)):
    entry = bytearray(64)
    entry[0x00:0x04] = mode.to_bytes(4, "little")
    entry[0x04:0x06] = slot.to_bytes(2, "little")
    entry[0x08:0x10] = cookie.to_bytes(8, "little")
    entry[0x10:0x18] = source.to_bytes(8, "little")
    entry[0x18:0x20] = destination.to_bytes(8, "little")
    entry[0x20:0x24] = length.to_bytes(4, "little")
    entry[0x30:0x40] = iv
    return bytes(entry)


def completion(cookie, status, sq_head, queue, phase):
    return (cookie.to_bytes(8, "little") + status.to_bytes(2, "little") + sq_head.to_bytes(2, "little")
            + queue.to_bytes(2, "little") + phase.to_bytes(2, "little"))


class Program:
    def __init__(self, seed, config):
        self.lines = [f"# seed {seed}", "config " + " ".join(str(value) for value in config)]
        self.allowed = []
        self.expected = []

    def emit(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def comment(self, text):
        self.lines.append("# " + text)

    def mem(self, address, data):
        for offset in range(0, len(data), LINE_BYTES):
            self.emit("mem", f"{address + offset:x}", data[offset : offset + LINE_BYTES].hex())

    def expect(self, address, data):
        self.expected.append((address, data))

    def allow(self, address, length):
        self.allowed.append((address, length))

    def csr_w(self, address, data):
        self.emit("csr_w", f"{address:x}", f"{data:x}")

    def csr_r(self, address, data, mask=0xFFFFFFFF):
        self.emit("csr_r", f"{address:x}", f"{data:x}", f"{mask:x}")

    def load_key(self, slot, owner, key):
        self.comment(f"key slot {slot} owner {owner}")
        for index in range(8):
            word = (key + bytes(16))[4 * index : 4 * index + 4]
            self.emit("key_w", f"{4 * index:x}", word.hex())
        self.emit("key_w", "20", f"{slot:x}")
        self.emit("key_w", "24", f"{owner:x}")
        self.emit("key_w", "28", "1")
        self.emit("key_poll", "2c", "0", "1", KEY_CYCLES)
        self.emit("key_r", "2c", "0", "f01")

    def setup_queue(self, queue, tenant, log2):
        sq_base = RING_BASE + RING_STRIDE * queue
        cq_base = sq_base + CQ_OFFSET
        self.comment(f"queue {queue} tenant {tenant}")
        self.csr_w(queue_register(queue, 0x00), sq_base & 0xFFFFFFFF)
        self.csr_w(queue_register(queue, 0x04), sq_base >> 32)
        self.csr_w(queue_register(queue, 0x08), cq_base & 0xFFFFFFFF)
        self.csr_w(queue_register(queue, 0x0C), cq_base >> 32)
        self.csr_w(queue_register(queue, 0x10), log2 | log2 << 8)
        self.csr_w(queue_register(queue, 0x14), tenant)
        self.csr_w(queue_register(queue, 0x1C), 1)
        self.allow(cq_base, 16 << log2)
        return sq_base, cq_base

    def finish(self):
        for address, data in self.expected:
            for offset in range(0, len(data), LINE_BYTES):
                self.emit("expect", f"{address + offset:x}", data[offset : offset + LINE_BYTES].hex())
        for address, length in self.allowed:
            self.emit("allow", f"{address:x}", f"{address + length:x}")
        self.emit("end")
        return "\n".join(self.lines) + "\n"


def add_job(program, rng, queue, rings, index, slot, key, job, cookie):
    """Writes the descriptor and source of a job, its expected result and completion."""
    sq_base, cq_base = rings
    mode, source, destination, length = job
    data = rng.randbytes(length)
    iv = rng.randbytes(12) + rng.randrange(1 << 16).to_bytes(4, "big") if mode == MODE_CTR else bytes(16)
    program.mem(source, data)
    program.mem(sq_base + 64 * index, descriptor(mode, slot, cookie, source, destination, length, iv))
    program.allow(destination, length)
    result = sm4_ecb(key, data) if mode == MODE_ECB else sm4_ctr(key, iv, data)
    program.expect(destination, result)
    program.expect(cq_base + 16 * index, completion(cookie, 0, index + 1, queue, 1))


def reset_traffic(seed, config=(64, 1024, 2), queues=((0, 0, 3), (5, 1, 9))):
    """Jobs of two tenants are in flight when the reset comes. The first access
    follows in the cycle after the reset ends, registers read their reset
    values, the key slots are empty, and new jobs then run correctly."""
    rng = random.Random(seed)
    program = Program(seed, config)
    program.emit("lat", 10, 80, 10, 80)
    program.emit("bp", 20, 20, 20, 20, 20)
    program.emit("interleave", 40)
    keys = {queue: rng.randbytes(16) for queue, _, _ in queues}
    for queue, tenant, slot in queues:
        program.load_key(slot, tenant, keys[queue])
    rings = {queue: program.setup_queue(queue, tenant, 4) for queue, tenant, _ in queues}
    program.csr_w(0x8, 1)

    program.comment("traffic in flight at the reset")
    for queue, _, slot in queues:
        sq_base, _ = rings[queue]
        for index in range(8):
            source = SOURCE_BASE + 0x10_0000 * queue + 0x1000 * index
            destination = DESTINATION_BASE + 0x10_0000 * queue + 0x1000 * index
            program.mem(source, rng.randbytes(4096))
            program.mem(sq_base + 64 * index, descriptor(MODE_ECB, slot, index, source, destination, 4096))
            program.allow(destination, 4096)
    for queue, _, _ in queues:
        program.csr_w(queue_register(queue, 0x24), 8)
    program.emit("wait", rng.randrange(100, 1500))
    program.emit("reset", rng.randrange(1, 20))

    program.comment("reset values, the first read in the cycle after the reset")
    program.csr_r(0x0, 0x5642_0100)
    program.csr_r(0x8, 0)
    program.emit("csr_poll", "c", "1", "1", 100)
    program.csr_r(0x10, 0)
    program.csr_r(0x18, 0, 0x11F)
    for queue, _, slot in queues:
        program.csr_r(queue_register(queue, 0x10), 0x101)
        program.csr_r(queue_register(queue, 0x1C), 0, 0x7)
        program.csr_r(queue_register(queue, 0x20), 0x2, 0x1F)
        for offset in (0x24, 0x28, 0x2C, 0x30):
            program.csr_r(queue_register(queue, offset), 0, 0xFFFF)
        program.emit("key_w", "20", f"{slot:x}")
        program.emit("key_r", "30", "0", "3")
        program.emit("irq", queue, 0)
    program.emit("irq", 64, 0)

    program.comment("new jobs after the reset")
    for queue, tenant, slot in queues:
        program.load_key(slot, tenant, keys[queue])
    rings = {queue: program.setup_queue(queue, tenant, 4) for queue, tenant, _ in queues}
    program.csr_w(0x8, 1)
    tails = {}
    for queue, _, slot in queues:
        tails[queue] = 4
        for index in range(tails[queue]):
            mode = rng.choice((MODE_ECB, MODE_CTR))
            length = rng.randrange(1, 2000)
            if mode == MODE_ECB:
                length = (length + 15) // 16 * 16
            offset = 0 if mode == MODE_ECB else rng.randrange(32)
            source = RERUN_BASE + 0x10_0000 * queue + 0x1000 * index + offset
            destination = RERUN_BASE + 0x10_0000 * queue + 0x8_0000 + 0x1000 * index + rng.randrange(32)
            job = (mode, source, destination, length)
            add_job(program, rng, queue, rings[queue], index, slot, keys[queue], job, 0x100 * queue + index)
    for queue, _, _ in queues:
        program.csr_w(queue_register(queue, 0x24), tails[queue])
    for queue, _, _ in queues:
        program.emit("csr_poll", f"{queue_register(queue, 0x30):x}", f"{tails[queue]:x}", "ffff", 100000)
    program.emit("csr_poll", "c", "1", "1", 20000)
    return program.finish()


def measure(seed):
    """Throughput of one queue for aligned ECB and unaligned CTR jobs of 8 KiB."""
    rng = random.Random(seed)
    program = Program(seed, (64, 1024, 2))
    key = rng.randbytes(16)
    program.load_key(0, 0, key)
    rings = program.setup_queue(0, 0, 5)
    program.csr_w(0x8, 1)
    phases = (("ecb_aligned", MODE_ECB, 0, 0), ("ctr_unaligned", MODE_CTR, 3, 21))
    tail = 0
    for name, mode, source_offset, destination_offset in phases:
        for index in range(tail, tail + JOBS_PER_PHASE):
            source = SOURCE_BASE + 0x10000 * index + source_offset
            destination = DESTINATION_BASE + 0x10000 * index + destination_offset
            job = (mode, source, destination, MEASURE_JOB_BYTES)
            add_job(program, rng, 0, rings, index, 0, key, job, index)
        tail += JOBS_PER_PHASE
        program.emit("measure", name, "start", 0)
        program.csr_w(queue_register(0, 0x24), tail)
        program.emit("csr_poll", f"{queue_register(0, 0x30):x}", f"{tail:x}", "ffff", 200000)
        program.emit("measure", name, "stop", MEASURE_JOB_BYTES * JOBS_PER_PHASE)
    program.emit("csr_poll", "c", "1", "1", 20000)
    return program.finish()


def reset_traffic_min(seed):
    return reset_traffic(seed, (4, 16, 1), ((0, 0, 3), (3, 1, 15)))


# one sector of each size and direction through the inline port, then one with
# an empty key slot, one ended early and one ended late, each followed by a good
# sector, expected data from the reference model's XTS
def inline_smoke(seed):
    rng = random.Random(seed)
    program = Program(seed, (4, 16, 1))
    slot, empty_slot, tenant = 3, 5, 0
    data_key, tweak_key = rng.randbytes(16), rng.randbytes(16)
    program.load_key(slot, tenant, data_key + tweak_key)
    program.csr_w(INLINE_CFG, tenant << 16 | 1)
    program.csr_w(GLOBAL_CTRL, 1)

    def good_sector(size, decrypt):
        lba = rng.randrange(1 << 64)
        data = rng.randbytes(size)
        function = model_modes.xts_decrypt if decrypt else model_modes.xts_encrypt
        result = function(Sm4(data_key), Sm4(tweak_key), lba, data, size)
        flags = decrypt | (size == 4096) << 1
        program.comment(f"sector of {size} bytes, decrypt {decrypt}, lba {lba:x}")
        program.emit("inline_in", f"{slot:x}", f"{lba:x}", f"{flags:x}", data.hex())
        program.emit("inline_out", f"{INLINE_OK:x}", INLINE_CYCLES, result.hex())

    for size, decrypt in [(512, 0), (512, 1), (4096, 0), (4096, 1)]:
        good_sector(size, decrypt)
    program.comment("sector naming an empty key slot")
    program.emit("inline_in", f"{empty_slot:x}", "0", "0", rng.randbytes(512).hex())
    program.emit("inline_out", f"{INLINE_KEY_ERROR:x}", INLINE_CYCLES, bytes(512).hex())
    good_sector(512, 0)
    # the testbench source raises TLAST on the last beat of the bytes it is given
    program.comment("512-byte sector with TLAST on its eighth beat")
    program.emit("inline_in", f"{slot:x}", "0", "0", rng.randbytes(256).hex())
    program.emit("inline_out", f"{INLINE_FRAME_ERROR:x}", INLINE_CYCLES, bytes(512).hex())
    good_sector(512, 1)
    program.comment("512-byte sector with TLAST four beats after its last")
    program.emit("inline_in", f"{slot:x}", "0", "0", rng.randbytes(640).hex())
    program.emit("inline_out", f"{INLINE_FRAME_ERROR:x}", INLINE_CYCLES, bytes(512).hex())
    good_sector(4096, 0)
    program.csr_r(INLINE_STATUS, 1)
    return program.finish()


PROGRAMS = {
    "reset_traffic": reset_traffic,
    "reset_traffic_min": reset_traffic_min,
    "measure": measure,
    "inline_smoke": inline_smoke,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a top-level test program.")
    parser.add_argument("name", choices=sorted(PROGRAMS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-o", "--output", default="-")
    args = parser.parse_args(argv)
    text = PROGRAMS[args.name](args.seed)
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
