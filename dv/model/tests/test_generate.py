import functools
import pathlib
import struct
import tomllib

import pytest
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from independent import libcrypto_sm4_xts, sm4_ecb
from vbmodel.generate import CaseError, Generator, generate
from vbmodel.interface import Status

CASES = sorted((pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases").glob("*.toml"))
# cases of the inline port alone have no completion to check here, test_inline.py checks their sectors
JOB_CASES = [case for case in CASES if "jobs" in tomllib.loads(case.read_text())]
ARITY = {
    "config": 3,
    "mem": 2,
    "lat": 4,
    "bp": 5,
    "interleave": 1,
    "order": 1,
    "err": 3,
    "allow": 2,
    "csr_w": 2,
    "csr_r": 3,
    "csr_poll": 4,
    "key_w": 2,
    "key_r": 3,
    "key_poll": 4,
    "wait": 1,
    "reset": 1,
    "irq": 2,
    "expect": 2,
    "measure": 3,
    "share": 2,
    "track": 3,
    "backlog": 2,
    "busy": 1,
    "busy_keep": 0,
    "fairness": 3,
    "latency": 3,
    "lat_range": 6,
    "job": 3,
    "compare": 4,
    "refuse": 2,
    "end": 0,
    "inline_in": 4,
    "inline_out": 2,
    "inline_out_or": 3,
    "inline_bp": 2,
    "inline_stall": 1,
    "inline_pause": 1,
    "inline_drain": 1,
    "inline_rate": 2,
    "inline_share": 1,
    "cmpl_data": 3,
    "read_beats_max": 1,
    "rtrack": 3,
    "read_cap": 2,
    "write_id_limit": 4,
    "job_track": 5,
    "job_cap": 2,
}


@functools.cache
def generated(case):
    return generate(tomllib.loads(case.read_text()))


def commands(text):
    for line in text.splitlines():
        if line and not line.startswith("#"):
            words = line.split()
            yield words[0], words[1:]


class Checker:
    """Replays a program with an independent reading of the interface and cryptography as the cipher."""

    def __init__(self):
        self.memory = {}
        self.expected = {}
        self.registers = {}
        self.staging = [0] * 8
        self.key_slot = 0
        self.key_owner = 0
        self.keys = {}
        self.heads = {}
        self.jobs = []
        self.options = {}
        self.option_start = {}
        self.enabled = {}
        self.positions = {}
        self.epochs = {}
        self.consumed = {}
        self.freeing = set()

    def read(self, address, length):
        return bytes(self.memory.get(address + i, 0) for i in range(length))

    def queue(self, number):
        base = 0x1000 + 0x40 * number
        word = lambda offset: self.registers.get(base + offset, 0)
        ring = word(0x10) or 0x101
        return dict(
            sq_base=(word(0x04) << 32) | (word(0x00) & ~0xFF),
            cq_base=(word(0x0C) << 32) | (word(0x08) & ~0xFF),
            sq_size=1 << (ring & 0xF),
            cq_size=1 << (ring >> 8 & 0xF),
        )

    def run(self, text):
        for name, args in commands(text):
            if name == "mem":
                address = int(args[0], 16)
                for i, byte in enumerate(bytes.fromhex(args[1])):
                    self.memory[address + i] = byte
            elif name == "key_w":
                self.key_write(int(args[0], 16), int(args[1], 16))
            elif name == "csr_w":
                self.csr_write(int(args[0], 16), int(args[1], 16))
            elif name == "expect":
                address = int(args[0], 16)
                for i, byte in enumerate(bytes.fromhex(args[1])):
                    self.expected[address + i] = byte
            elif name == "expect_any":
                address = int(args[0], 16)
                self.options[address] = [bytes.fromhex(word) for word in args[1:]]
                for i in range(len(self.options[address][0])):
                    self.option_start[address + i] = address
            elif name == "key_poll":
                if int(args[0], 16) == 0x2C and int(args[2], 16) & 1 and not int(args[1], 16) & 1:
                    # BUSY polled low, so every FREE has completed
                    self.freeing.clear()
            elif name == "reset":
                # completions of the jobs cut by the reset are not defined, so only later jobs are checked
                self.registers = {}
                self.heads = {}
                self.enabled = {}
                self.positions = {}
                self.consumed = {}
                self.freeing = set()
                self.keys = {}
                self.staging = [0] * 8
                self.key_slot = 0
                self.key_owner = 0
                self.jobs = []

    def key_write(self, address, data):
        if address < 0x20:
            self.staging[address // 4] = data
        elif address == 0x20:
            self.key_slot = data
        elif address == 0x24:
            self.key_owner = data
        elif address == 0x28:
            if self.freeing:
                # every command while a FREE runs is refused with BUSY
                pass
            elif data == 1:
                key = b"".join(word.to_bytes(4, "big") for word in self.staging)
                if self.key_slot not in self.freeing:
                    self.keys.setdefault(self.key_slot, (key, self.key_owner))
            elif data == 2:
                if self.keys.pop(self.key_slot, None) is not None:
                    self.freeing.add(self.key_slot)
            self.staging = [0] * 8

    def csr_write(self, address, data):
        if 0x1000 <= address < 0x2000 and (address - 0x1000) % 0x40 <= 0x14:
            # ring and tenant registers take writes only while their queue is disabled
            if self.enabled.get((address - 0x1000) // 0x40):
                return
        self.registers[address] = data
        if 0x3000 <= address < 0x3200 and address % 0x20 == 0x18 and data & 1:
            self.tenant_reset((address - 0x3000) // 0x20)
        if 0x1000 <= address < 0x2000 and (address - 0x1000) % 0x40 == 0x1C:
            self.queue_control((address - 0x1000) // 0x40, data)
        if 0x1000 <= address < 0x2000 and (address - 0x1000) % 0x40 == 0x2C:
            self.consume((address - 0x1000) // 0x40, data)
        if 0x1000 <= address < 0x2000 and (address - 0x1000) % 0x40 == 0x24:
            number = (address - 0x1000) // 0x40
            if not self.enabled.get(number):
                return
            config = self.queue(number)
            head = self.heads.get(number, 0)
            while head != data:
                raw = self.read(config["sq_base"] + 64 * head, 64)
                head = (head + 1) % config["sq_size"]
                self.jobs.append(self.snapshot(number, raw, head))
            self.heads[number] = head

    def consume(self, number, head):
        """A CQ_HEAD write hands back entries, so the jobs behind them have finished."""
        if not self.enabled.get(number):
            return
        size = self.queue(number)["cq_size"]
        consumed = self.consumed.get(number, 0)
        consumed += (head - consumed) % size
        self.consumed[number] = consumed
        for job in self.running(number):
            if job["position"] < consumed:
                job["finished"] = True

    def running(self, number):
        """Jobs of the queue's current enable that have not been seen to finish."""
        epoch = self.epochs.get(number, 0)
        return [job for job in self.jobs if job["queue"] == number and job["epoch"] == epoch and not job.get("finished")]

    def queue_control(self, number, data):
        if data & 4:
            # fetched jobs may complete with ABORTED
            self.enabled[number] = False
            for job in self.running(number):
                job["aborted"] = True
        elif data & 1 and not self.enabled.get(number):
            self.enabled[number] = True
            self.heads[number] = 0
            self.positions[number] = 0
            self.consumed[number] = 0
            self.epochs[number] = self.epochs.get(number, 0) + 1
            self.registers[0x1000 + 0x40 * number + 0x24] = 0
        elif not data & 1:
            self.enabled[number] = False

    def tenant_reset(self, tenant):
        # work of the tenant's queues is dropped, a completion may or may not have been written
        for number in list(self.enabled):
            if self.registers.get(0x1000 + 0x40 * number + 0x14, 0) & 0xF != tenant:
                continue
            self.enabled[number] = False
            self.heads[number] = 0
            for job in self.running(number):
                job["dropped"] = True

    def images(self, address, length):
        """Every byte string the program accepts at address."""
        if address in self.options and len(self.options[address][0]) == length:
            return self.options[address]
        result = [b""]
        position = address
        while position < address + length:
            if position in self.options:
                pieces = self.options[position]
                result = [done + piece for done in result for piece in pieces]
                position += len(pieces[0])
            else:
                result = [done + self.expected_bytes(position, 1) for done in result]
                position += 1
        return result

    def admits(self, address, data):
        """Whether the expectations at address accept data, None when nothing there is expected."""
        seen = False
        position = 0
        while position < len(data):
            here = address + position
            if here in self.expected:
                seen = True
                if self.expected[here] != data[position]:
                    return False
                position += 1
            elif here in self.option_start:
                seen = True
                start = self.option_start[here]
                pieces = self.options[start]
                offset = here - start
                size = len(pieces[0]) - offset
                if data[position : position + size] not in [piece[offset:] for piece in pieces]:
                    return False
                position += size
            else:
                position += 1
        return True if seen else None

    def stream(self, address, sgl, count, length):
        if not sgl:
            return [(address, length)] if length else []
        segments = []
        for entry in range(count):
            if not length:
                break
            segment, size = struct.unpack("<QI", self.read(address + 16 * entry, 12))
            size = min(size, length)
            if size:
                segments.append((segment, size))
                length -= size
        assert length == 0
        return segments

    def snapshot(self, queue, raw, sq_head):
        ctrl, slot, cookie, src, dst, length, aad, src_count, dst_count = struct.unpack("<IH2xQQQIIHH", raw[:44])
        job = dict(
            queue=queue,
            sq_head=sq_head,
            cookie=cookie,
            mode=ctrl & 0xF,
            decrypt=bool(ctrl & 0x10),
            tag=ctrl >> 8 & 0x1F,
            unit=ctrl >> 16 & 3,
            slot=slot,
            length=length,
            aad=aad,
            iv=raw[48:64],
            src=(src, bool(ctrl & 0x20), src_count),
            dst=(dst, bool(ctrl & 0x40), dst_count),
            key=self.keys.get(slot),
            epoch=self.epochs.get(queue, 0),
        )
        config = self.queue(queue)
        position = self.positions.get(queue, 0)
        self.positions[queue] = position + 1
        job["position"] = position
        job["entry"] = config["cq_base"] + 16 * (position % config["cq_size"])
        job["phase"] = 1 - (position // config["cq_size"]) % 2
        job["before"] = next((other for other in reversed(self.jobs) if other["entry"] == job["entry"]), None)
        return job

    def expected_output(self, job):
        key, _ = job["key"]
        data_key, tweak_key = key[:16], key[16:]
        gcm = job["mode"] == 3
        src_length = job["length"] + (job["aad"] + (job["tag"] if job["decrypt"] else 0) if gcm else 0)
        segments = self.stream(*job["src"], src_length)
        source = b"".join(self.read(address, length) for address, length in segments)
        iv = job["iv"]
        mode = job["mode"]
        if mode in (0, 1):
            cipher_mode = modes.ECB() if mode == 0 else modes.CBC(iv)
            context = Cipher(algorithms.SM4(data_key), cipher_mode)
            worker = context.decryptor() if job["decrypt"] else context.encryptor()
            return worker.update(source) + worker.finalize(), True
        if mode == 2:
            blocks = (len(source) + 15) // 16
            low = int.from_bytes(iv[12:], "big")
            counters = b"".join(iv[:12] + ((low + i) % (1 << 32)).to_bytes(4, "big") for i in range(blocks))
            return bytes(a ^ b for a, b in zip(source, sm4_ecb(data_key, counters))), True
        if mode == 3:
            aad = source[: job["aad"]]
            payload = source[job["aad"] : job["aad"] + job["length"]]
            encryptor = Cipher(algorithms.SM4(data_key), modes.GCM(iv[:12])).encryptor()
            encryptor.authenticate_additional_data(aad)
            if not job["decrypt"]:
                return encryptor.update(payload) + encryptor.finalize() + encryptor.tag[: job["tag"]], True
            keystream = Cipher(algorithms.SM4(data_key), modes.CTR(iv[:12] + (2).to_bytes(4, "big"))).encryptor()
            plaintext = keystream.update(payload)
            encryptor.update(plaintext)
            encryptor.finalize()
            return plaintext, encryptor.tag[: job["tag"]] == source[job["aad"] + job["length"] :]
        unit = {0: len(source), 1: 512, 2: 4096}[job["unit"]]
        number = int.from_bytes(iv, "little")
        out = b""
        for index, offset in enumerate(range(0, len(source), unit)):
            tweak = ((number + index) % (1 << 128)).to_bytes(16, "little")
            out += libcrypto_sm4_xts(data_key + tweak_key, tweak, source[offset : offset + unit], not job["decrypt"])
        return out, True

    def expected_bytes(self, address, length):
        missing = [address + i for i in range(length) if address + i not in self.expected]
        assert not missing, f"no expect for {len(missing)} bytes from {missing[0]:#x}"
        return bytes(self.expected[address + i] for i in range(length))


@pytest.mark.parametrize("case", CASES, ids=[case.stem for case in CASES])
def test_case_generates_a_wellformed_program(case):
    text = generated(case)
    lines = list(commands(text))
    assert lines[-1] == ("end", [])
    for name, args in lines:
        if name == "expect_any":
            assert len(args) >= 3
            assert len({len(option) for option in args[1:]}) == 1
            continue
        if name == "outstanding":
            assert args and len(args) % 2 == 0
            bounds = [int(word, 16) for word in args]
            assert all(low < high for low, high in zip(bounds[::2], bounds[1::2]))
            continue
        if name in ("window", "window_share"):
            # two group names, the cycles and the percentage or share, then any busy groups
            assert len(args) >= 4
            int(args[2])
            int(args[3])
            continue
        assert name in ARITY, name
        if name == "inline_rate":
            assert len(args) == 2 and args[1] in ("start", "stop")
            continue
        if name == "measure" and args[1] == "stop" and len(args) == 4:
            int(args[3])
            args = args[:3]
        assert len(args) == ARITY[name], (name, args)
        if name == "measure":
            assert args[1] in ("start", "stop")
            int(args[2])
            continue
        if name in ("share", "fairness"):
            # decimal tenant and weight, or the window and percentage after a name
            for word in args[1:] if name == "fairness" else args:
                int(word)
            continue
        if name == "latency":
            int(args[1], 16)
            int(args[2])
            continue
        if name == "job":
            int(args[1], 16)
            int(args[2])
            continue
        if name == "compare":
            int(args[2])
            int(args[3])
            continue
        if name in ("read_beats_max", "read_cap", "write_id_limit", "job_cap"):
            for word in args:
                int(word)
            continue
        if name in ("track", "backlog", "rtrack", "job_track"):
            int(args[-1])
            args = args[:-1]
        if name == "order":
            assert args[0] in ("oldest", "random")
            continue
        for word in args:
            int(word, 16)


def final_completions(checker):
    """Jobs whose completion entry is not overwritten later, with the entry address and phase."""
    return {job["entry"]: (job, job["phase"]) for job in checker.jobs}


@pytest.mark.parametrize("case", JOB_CASES, ids=[case.stem for case in JOB_CASES])
def test_case_expectations_against_cryptography(case):
    text = generated(case)
    checker = Checker()
    checker.run(text)
    final = final_completions(checker)
    assert final
    checked = 0
    for entry, (job, phase) in final.items():
        images = checker.images(entry, 16)
        statuses = set()
        for image in images:
            cookie, status, sq_head, queue, flags = struct.unpack("<QHHHH", image)
            if (cookie, sq_head, queue, flags) != (job["cookie"], job["sq_head"], job["queue"], phase):
                # only a job dropped by a tenant reset may leave its entry as it was
                assert job.get("dropped") and len(images) > 1
                before = job["before"]
                assert image == bytes(16) or before and (cookie, sq_head, queue) == (
                    before["cookie"],
                    before["sq_head"],
                    before["queue"],
                )
                continue
            assert status <= 8 and (status != 8 or job.get("aborted"))
            statuses.add(status)
        if job.get("aborted") or job.get("dropped"):
            # what the job wrote is overwritten once it has stopped
            for address, length in checker.stream(*job["dst"], job["length"]):
                assert checker.admits(address, checker.read(address, length)) is not False
            continue
        if len(images) > 1:
            if 0 in statuses:
                output, _ = checker.expected_output(job)
                segments = checker.stream(*job["dst"], len(output))
                position = 0
                for address, length in segments:
                    assert checker.admits(address, output[position : position + length])
                    position += length
            continue
        (status,) = statuses
        if status not in (0, 7):
            continue
        output, authentic = checker.expected_output(job)
        assert status == (0 if authentic else 7)
        segments = checker.stream(*job["dst"], len(output))
        written = b"".join(checker.expected_bytes(address, length) for address, length in segments)
        assert written == output
        checked += 1
    assert checked >= len(final) // 2


def test_errors_case_reaches_every_status():
    case = next(path for path in CASES if path.stem == "errors")
    text = generated(case)
    checker = Checker()
    checker.run(text)
    statuses = set()
    for entry in final_completions(checker):
        statuses.add(struct.unpack("<H", checker.expected_bytes(entry + 8, 2))[0])
    assert statuses == set(range(8))


def test_case_without_a_key_is_refused():
    case = {"queue": [{"id": 0}], "jobs": [{"queue": 0, "count": 1}]}
    with pytest.raises(CaseError):
        generate(case)


def case_text(name):
    return generated(next(path for path in CASES if path.stem == name))


def final_statuses(text):
    checker = Checker()
    checker.run(text)
    return {struct.unpack("<H", checker.expected_bytes(entry + 8, 2))[0] for entry in final_completions(checker)}


def test_errors_basic_case_reaches_every_status_of_the_built_modes():
    assert final_statuses(case_text("errors_basic")) == set(range(7))


def sgl_elements(checker, job, length):
    address, sgl, count = job["dst"]
    return checker.stream(address, sgl, count, length)


def test_sgl_sizes_and_page_crossing():
    case = {
        "key": [{"slot": 1, "owner": 0}],
        "queue": [{"id": 0, "sq_log2": 5, "cq_log2": 5}],
        "jobs": [
            {
                "queue": 0,
                "count": 30,
                "modes": ["ctr"],
                "length": [200, 900],
                "src_sgl": 1.0,
                "dst_sgl": 1.0,
                "sgl_sizes": [[1, 15], [100, 100]],
                "page_cross": 1.0,
            }
        ],
    }
    checker = Checker()
    checker.run(generate(case))
    crossing = 0
    for job in checker.jobs:
        for side in ("src", "dst"):
            address, sgl, count = job[side]
            assert sgl
            segments = checker.stream(address, sgl, count, job["length"])
            assert sum(size for _, size in segments) == job["length"]
            for position, (segment, size) in enumerate(segments):
                last = position == len(segments) - 1
                assert 1 <= size <= 15 or size == 100 or last
                crossing += segment // 4096 != (segment + size - 1) // 4096
    assert crossing > len(checker.jobs)


def test_ctr_wrap_case_wraps_inside_every_job():
    checker = Checker()
    checker.run(case_text("ctr_wrap"))
    for job in checker.jobs:
        blocks = (job["length"] + 15) // 16
        start = int.from_bytes(job["iv"][12:], "big")
        assert job["mode"] == 2
        assert start + blocks > 1 << 32
        if job["queue"] == 5:
            assert job["length"] % 16


def test_zero_len_case_mixes_empty_and_normal_jobs():
    checker = Checker()
    checker.run(case_text("zero_len"))
    for queue in (3, 50):
        lengths = [job["length"] for job in checker.jobs if job["queue"] == queue]
        empty = [index for index, length in enumerate(lengths) if length == 0]
        assert empty and len(empty) < len(lengths)
        assert min(empty) < max(index for index, length in enumerate(lengths) if length)
        assert {job["mode"] for job in checker.jobs if job["queue"] == queue and not job["length"]} == {0, 1, 2}


def test_measure_step_counts_the_payload():
    text = case_text("measure_cbc32")
    lines = [args for name, args in commands(text) if name == "measure"]
    assert [args[1] for args in lines] == ["start", "stop"]
    checker = Checker()
    checker.run(text)
    assert int(lines[1][2]) == sum(job["length"] for job in checker.jobs) == 1 << 20


def test_reset_step_checks_only_later_jobs():
    text = case_text("first_access")
    names = [name for name, _ in commands(text)]
    reset = names.index("reset")
    assert names[reset + 1] == "csr_r"
    checker = Checker()
    checker.run(text)
    assert checker.jobs and all(job["queue"] in (10, 60) for job in checker.jobs)


def element_boundaries(checker, address, sgl, count, length):
    """Stream offsets at which an SGL element ends, the end of the stream left out."""
    assert sgl
    boundaries = set()
    position = 0
    for _, size in checker.stream(address, sgl, count, length):
        position += size
        boundaries.add(position)
    return boundaries - {length}


def test_xts_tail_case_splits_every_tail_length_in_both_directions():
    checker = Checker()
    checker.run(case_text("xts_tail"))
    seen = {}
    for job in checker.jobs:
        assert job["mode"] == 4
        tail = job["length"] % 16
        unit = {0: job["length"], 1: 512, 2: 4096}[job["unit"]]
        assert tail and job["length"] % unit >= 16 or job["length"] % unit == 0
        seen.setdefault((job["unit"], job["decrypt"]), set()).add(tail)
        cut = job["length"] - tail
        assert cut in element_boundaries(checker, *job["src"], job["length"])
        assert cut in element_boundaries(checker, *job["dst"], job["length"])
    assert seen == {(unit, decrypt): set(range(1, 16)) for unit in (0, 1, 2) for decrypt in (False, True)}


def test_gcm_corners_case_covers_empty_streams_aad_tags_and_split_tags():
    checker = Checker()
    checker.run(case_text("gcm_corners"))
    jobs = checker.jobs
    assert all(job["mode"] == 3 for job in jobs)
    for decrypt in (False, True):
        group = [job for job in jobs if job["decrypt"] == decrypt]
        assert any(job["aad"] == 0 and job["length"] == 0 for job in group)
        assert {1, 15, 17, 20} <= {job["aad"] for job in group}
        assert {job["tag"] for job in group} == set(range(4, 17))
    inside = set()
    for job in jobs:
        side = "src" if job["decrypt"] else "dst"
        address, sgl, count = job[side]
        if not sgl:
            continue
        start = job["length"] + (job["aad"] if job["decrypt"] else 0)
        length = start + job["tag"]
        boundaries = element_boundaries(checker, address, sgl, count, length)
        assert start in boundaries or start == 0
        if any(start < point < length for point in boundaries):
            inside.add((job["decrypt"], checker.expected_output(job)[1]))
    # decryptions that pass and that fail, and encryptions, with the tag split inside
    assert inside == {(False, True), (True, True), (True, False)}
    statuses = [struct.unpack("<H", checker.expected_bytes(job["entry"] + 8, 2))[0] for job in jobs]
    assert statuses.count(7) == 8 and set(statuses) == {0, 7}


def test_ctr_chunks_case_wraps_on_and_inside_256_byte_chunks():
    checker = Checker()
    checker.run(case_text("ctr_chunks"))
    on_chunk = inside = on_page = 0
    for job in checker.jobs:
        source, sgl, _ = job["src"]
        assert job["mode"] == 2 and not sgl and source % 256 == 0
        wrap = (1 << 32) - int.from_bytes(job["iv"][12:], "big")
        assert 16 * wrap < job["length"]
        offset = 16 * wrap
        on_chunk += offset % 256 == 0
        on_page += offset % 4096 == 0
        inside += offset % 256 != 0
    assert on_chunk >= 8 and on_page >= 2 and inside >= 8


TENANT_RESET_CASES = ["treset", "treset_min", "treset_keys", "treset_cbc", "treset_early", "treset_stress", "reset_first"]


@pytest.mark.parametrize("name", TENANT_RESET_CASES)
def test_tenant_resets_check_a_read_outstanding(name):
    lines = list(commands(case_text(name)))
    resets = [
        index
        for index, (command, args) in enumerate(lines)
        if command == "csr_w" and 0x3000 <= int(args[0], 16) < 0x3200 and int(args[0], 16) % 0x20 == 0x18
    ]
    assert any(lines[index + 1][0] == "outstanding" for index in resets)


def test_first_access_follows_the_abort_and_the_tenant_reset():
    lines = [(command, args) for command, args in commands(case_text("reset_first")) if command not in ("mem", "err")]
    for index, (command, args) in enumerate(lines):
        if command == "csr_poll" and (int(args[0], 16) >= 0x3000 or (int(args[0], 16) - 0x1000) % 0x40 == 0x1C):
            following = lines[index + 1] if lines[index + 1][0] != "measure" else lines[index + 2]
            assert following[0] == "csr_w" and (int(following[1][0], 16) - 0x1000) % 0x40 == 0x00


def length_class(length):
    if length == 0:
        return "empty"
    if length < 16:
        return "partial_block"
    if length == 16:
        return "one_block"
    if length < 256:
        return "one_chunk"
    if length == 256:
        return "chunk"
    return "several_chunks" if length < 4096 else "pages"


def test_mode_lengths_case_reaches_rejected_and_rare_lengths():
    checker = Checker()
    checker.run(case_text("mode_lengths"))
    seen = {}
    for job in checker.jobs:
        mode = "invalid" if job["mode"] > 4 else ("ecb", "cbc", "ctr", "gcm", "xts")[job["mode"]]
        status = struct.unpack("<H", checker.expected_bytes(job["entry"] + 8, 2))[0]
        seen.setdefault((mode, length_class(job["length"])), set()).add(status)
    rejected = [("cbc", "partial_block"), ("xts", "empty"), ("xts", "partial_block")]
    rejected += [("invalid", name) for name in ("empty", "partial_block", "one_block", "one_chunk", "chunk",
                                                "several_chunks", "pages")]
    for pair in rejected:
        assert seen[pair] == {1}
    assert seen[("xts", "one_block")] == {0}
    assert seen[("gcm", "chunk")] == {0}


def register_writes(text):
    return [(int(args[0], 16), int(args[1], 16)) for name, args in commands(text) if name == "csr_w"]


def test_drawn_weights_and_caps_stay_in_range_and_follow_the_seed():
    case = {
        "tenant": [{"id_range": [0, 15], "weight": [1, 8]}, {"ids": [2, 7], "cap_jobs": [1, 3]}],
        "key": [{"slot": 5, "owner": 0}],
        "queue": [{"id_range": [0, 3], "weight": [2, 4]}],
    }
    drawn = []
    for seed in (1, 2, 3, 4):
        writes = register_writes(generate(case, seed))
        # tenant t at 0x3000 + 0x20 * t, WEIGHT at 0x00 and CAP_JOBS at 0x10
        tenant_weights = [data for address, data in writes if 0x3000 <= address < 0x3200 and address % 0x20 == 0x00]
        caps = {(address - 0x3010) // 0x20: data for address, data in writes if 0x3000 <= address < 0x3200 and address % 0x20 == 0x10}
        # queue q at 0x1000 + 0x40 * q, WEIGHT at 0x18
        queue_weights = [data for address, data in writes if 0x1000 <= address < 0x1100 and address % 0x40 == 0x18]
        assert len(tenant_weights) == 16 and all(1 <= weight <= 8 for weight in tenant_weights)
        assert sorted(caps) == [2, 7] and all(1 <= cap <= 3 for cap in caps.values())
        assert len(queue_weights) == 4 and all(2 <= weight <= 4 for weight in queue_weights)
        drawn.append(tuple(tenant_weights))
    assert len(set(drawn)) > 1


def test_fairness_shares_use_the_drawn_weights():
    case = {
        "tenant": [{"ids": [0, 1], "weight": [2, 9]}],
        "key": [{"slot": 5, "owner": 0}, {"slot": 6, "owner": 1}],
        "queue": [{"id": 0, "tenant": 0}, {"id": 1, "tenant": 1}],
        "jobs": [{"queues": [0, 1], "count": 2, "modes": ["ecb"], "length": [64, 256]}],
        "step": [{"step": 0, "fairness": "f"}],
    }
    text = generate(case, 3)
    writes = dict(register_writes(text))
    shares = {int(args[0]): int(args[1]) for name, args in commands(text) if name == "share"}
    assert shares == {0: writes[0x3000], 1: writes[0x3020]}


@pytest.mark.parametrize(
    "case",
    [case for case in CASES if tomllib.loads(case.read_text()).get("checks", {}).get("completion_data")],
    ids=lambda case: case.stem,
)
def test_completion_data_matches_the_final_expectations(case):
    """The bytes a completion entry must find are the bytes its destination holds at the end."""
    expected = {}
    checked = []
    for name, args in commands(generated(case)):
        if name == "expect":
            data = bytes.fromhex(args[1])
            for offset, value in enumerate(data):
                expected[int(args[0], 16) + offset] = value
        elif name == "cmpl_data":
            checked.append((int(args[1], 16), bytes.fromhex(args[2])))
    assert checked
    for address, data in checked:
        for offset, value in enumerate(data):
            assert expected.get(address + offset) == value, hex(address + offset)


def status_of(checker, job):
    return struct.unpack("<H", checker.expected_bytes(job["entry"] + 8, 2))[0]


def refused_descriptor(job):
    """Rule 1 of the descriptor checks of the interface, read from the descriptor alone."""
    mode, length, unit = job["mode"], job["length"], {0: 0, 1: 512, 2: 4096, 3: None}[job["unit"]]
    if mode > 4 or mode in (0, 1) and length % 16 or job["aad"] and mode != 3:
        return True
    if mode == 3 and not 4 <= job["tag"] <= 16:
        return True
    if mode == 4 and (length < 16 or unit is None or unit and 1 <= length % unit <= 15):
        return True
    src_length = length + (job["aad"] + (job["tag"] if job["decrypt"] else 0) if mode == 3 else 0)
    dst_length = length + (job["tag"] if mode == 3 and not job["decrypt"] else 0)
    for (_, sgl, count), stream in ((job["src"], src_length), (job["dst"], dst_length)):
        if sgl and not count and stream:
            return True
    return False


def test_modes_fields_case_fills_unused_fields_and_orders_the_checks():
    checker = Checker()
    checker.run(case_text("modes_fields"))
    jobs = [job for job, _ in final_completions(checker).values()]
    ok = [job for job in jobs if status_of(checker, job) == 0]
    # unused fields of passing jobs hold values their own modes would refuse
    assert any(job["mode"] != 3 and not 4 <= job["tag"] <= 16 for job in ok)
    assert any(job["mode"] != 4 and job["unit"] == 3 for job in ok)
    assert any(not job["src"][1] and job["src"][2] for job in ok)
    # an SGL bit with a count of zero passes only on a side whose stream is empty
    empty_ok = [job for job in ok if job["src"][1] and not job["src"][2] or job["dst"][1] and not job["dst"][2]]
    assert any(job["mode"] == 3 and job["decrypt"] and job["dst"][1] for job in empty_ok)
    assert any(job["mode"] == 3 and not job["decrypt"] and job["src"][1] for job in empty_ok)
    both = 0
    for job in jobs:
        assert (status_of(checker, job) == 1) == refused_descriptor(job) or status_of(checker, job) == 2
        bad_key = job["key"] is None or job["key"][1] != 14
        if refused_descriptor(job) and bad_key:
            assert status_of(checker, job) == 1
            both += 1
    assert both >= 15


def test_modes_fields_case_writes_reserved_bytes():
    case = tomllib.loads(next(path for path in CASES if path.stem == "modes_fields").read_text())
    generator = Generator(case)
    generator.run()
    memory = generator.engine.memory
    # only the last descriptor written to each ring entry is still in memory
    last = {job.descriptor_range[0]: job for job in generator.engine.jobs}
    filled = [job for job in last.values() if job.descriptor.cookie in generator.reserved]
    assert len(filled) >= 10
    assert any(job.statuses == {Status.OK} for job in filled)
    for job in filled:
        address = job.descriptor_range[0]
        values = generator.reserved[job.descriptor.cookie]
        assert memory.read(address + 0x06, 2) == values[0x06] and memory.read(address + 0x2C, 4) == values[0x2C]
    tables = [job for job in filled if job.descriptor.src_sgl and job.descriptor.src_count]
    assert any(memory.read(job.descriptor.src + 12, 4) != bytes(4) for job in tables)


def test_modes_xts_edges_case_steals_across_chunk_edges_and_refuses_unit_tails():
    checker = Checker()
    checker.run(case_text("modes_xts_edges"))
    straddle = set()
    ivs = set()
    jobs = [job for job, _ in final_completions(checker).values()]
    for job in jobs:
        status = status_of(checker, job)
        assert status == (1 if refused_descriptor(job) else 0)
        if status:
            continue
        unit = {0: job["length"], 1: 512, 2: 4096}[job["unit"]]
        last = job["length"] % unit or unit
        start = job["length"] - last
        pair = start + last - last % 16 - 16
        if last % 16 and pair // 256 != (job["length"] - 1) // 256:
            straddle.add((job["unit"], job["decrypt"], last % 16))
        ivs.add(int.from_bytes(job["iv"], "little"))
    assert {(0, decrypt, tail) for decrypt in (False, True) for tail in range(1, 16)} <= straddle
    assert (1 << 128) - 1 in ivs and (1 << 64) - 1 in ivs
    refused = {(job["unit"], job["length"] % 4096) for job in jobs if status_of(checker, job) == 1}
    assert {(1, 513 % 4096), (1, 527), (2, 1), (2, 15)} <= refused
    assert any(unit == 3 for unit, _ in refused)


def test_modes_gcm_edges_case_puts_tags_across_chunk_edges():
    checker = Checker()
    checker.run(case_text("modes_gcm_edges"))
    jobs = [job for job, _ in final_completions(checker).values()]
    across = set()
    for job in jobs:
        assert job["mode"] == 3 and status_of(checker, job) in (0, 7)
        if job["decrypt"]:
            start = job["aad"] + job["length"]
            if start // 256 != (start + job["tag"] - 1) // 256:
                across.add(status_of(checker, job))
    assert across == {0, 7}
    sources = {(job["aad"] + job["length"]) % 256 for job in jobs}
    assert {0, 1, 255} <= sources


def test_new_job_keys_fill_fields_order_checks_and_take_ivs():
    iv = "ffffffffffffffff0000000000000000"
    case = {
        "key": [{"slot": 3, "owner": 1}, {"slot": 4, "owner": 2}],
        "queue": [{"id": 0, "tenant": 1, "sq_log2": 5, "cq_log2": 5}],
        "jobs": [
            {"queue": 0, "count": 6, "modes": ["ecb", "ctr"], "length": [16, 64], "unused_fields": 1.0, "ivs": [iv]},
            {"queue": 0, "count": 6, "modes": ["ctr"], "length": [0, 0], "empty_tables": 1.0},
            {"queue": 0, "count": 6, "modes": ["ecb"], "length": [16, 64], "errors": {"bad_descriptor": 1.0},
             "bad_rules": ["length"], "bad_key": 1.0, "key_errors": ["other"]},
        ],
    }
    generator = Generator(case)
    generator.run()
    jobs = generator.engine.jobs
    filled, empty, broken = jobs[:6], jobs[6:12], jobs[12:]
    assert all(job.descriptor.iv == bytes.fromhex(iv) and job.statuses == {Status.OK} for job in filled)
    assert all(job.descriptor.cookie in generator.reserved for job in filled)
    assert all(job.descriptor.src_sgl and job.descriptor.dst_sgl and not job.descriptor.src_count for job in empty)
    assert all(job.statuses == {Status.OK} for job in empty)
    assert all(job.descriptor.key_slot == 4 and job.statuses == {Status.BAD_DESCRIPTOR} for job in broken)
