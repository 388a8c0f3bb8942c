import sys
from dataclasses import dataclass

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import Descriptor, Mode, Status, queue_register

JOB_CYCLES = 40000
# descriptor bytes that hold no field
RESERVED_BYTES = (0x06, 0x07, 0x2C, 0x2D, 0x2E, 0x2F)


@dataclass
class RawDescriptor(Descriptor):
    """A descriptor with its reserved bytes set."""

    reserved: bytes = bytes(len(RESERVED_BYTES))

    def encode(self):
        out = bytearray(super().encode())
        for offset, value in zip(RESERVED_BYTES, self.reserved):
            out[offset] = value
        return bytes(out)


class DescriptorFields(Generator):
    """Each field rule of the descriptor checks broken alone, broken together with a bad key slot, and
    the fields that no rule covers set to values a check must ignore. Jobs that fail a check must
    move no data, and every status comes from the model."""

    def finish(self):
        options = self.case["desc_fields"]
        queue = options["queue"]
        config = self.queue_config[queue]
        tenant = config["tenant"]
        own = [slot for slot, owner in self.keys.items() if owner == tenant]
        other = [slot for slot, owner in self.keys.items() if owner != tenant]
        if not own or not other:
            raise CaseError("the case needs a key of the queue's tenant and one of another tenant")
        self.good_slot, self.other_slot = own[0], other[0]
        empty = [slot for slot in range(self.num_key_slots) if slot not in self.key_values]
        self.empty_slot = empty[-1]
        self.queue = queue
        jobs = self.broken_fields() + self.broken_with_key() + self.ignored_fields() + self.key_slots()
        room = min(config["sq_size"], config["cq_size"]) - 1
        for start in range(0, len(jobs), room):
            self.run_batch(jobs[start : start + room])
        statuses = {status for job in self.engine.jobs for status in job.statuses}
        if not {Status.OK, Status.BAD_DESCRIPTOR, Status.KEY_ERROR} <= statuses:
            raise CaseError("the case misses a status it is written for")
        super().finish()

    def run_batch(self, jobs):
        p = self.program
        self.ring_doorbells({self.queue: jobs})
        tail = p.csr_poll(queue_register(self.queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(self.queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()

    def job(self, kind, length, decrypt=False, aad=0, tag=0, unit=0, **fields):
        """A job whose streams are placed for the given fields, then changed by the keyword fields."""
        group = {"modes": [kind], "lengths": [length], "decrypt": float(decrypt), "aads": [aad], "tags": [tag],
                 "units": [unit], "keys": [self.good_slot]}
        descriptor = self.make_job(group, self.queue)
        raw = RawDescriptor(**vars(descriptor))
        for name, value in fields.items():
            setattr(raw, name, value)
        # a table address of a set SGL bit is 16-byte aligned, whatever its count
        if fields.get("src_sgl"):
            raw.src = self.table_address()
        if fields.get("dst_sgl"):
            raw.dst = self.table_address()
        return raw

    def table_address(self):
        return self.allocator.take(64, align=64)

    def make_job(self, group, queue):
        # lengths that break a rule are placed as given, the generator's own check would refuse them
        mode = group["modes"][0]
        descriptor = Descriptor(
            mode=Mode[mode.upper()],
            decrypt=bool(group["decrypt"]),
            tag_length=group["tags"][0],
            data_unit=group["units"][0],
            key_slot=group["keys"][0],
            cookie=self.new_cookie(),
            length=group["lengths"][0],
            aad_length=group["aads"][0],
            iv=self.rng.randbytes(16),
        )
        source = self.make_source(descriptor, False)
        self.place_streams(descriptor, {}, source, False)
        return descriptor

    def broken_fields(self):
        jobs = [self.job("ecb", 64, mode=mode) for mode in (5, 6, 7, 11, 15)]
        jobs += [self.job("ecb", 48 + extra) for extra in (1, 8, 15)]
        jobs += [self.job("cbc", 16 * 5 + extra, decrypt=True) for extra in (1, 15)]
        jobs += [self.job(mode, 64, aad_length=aad) for mode, aad in (("ecb", 1), ("cbc", 16), ("ctr", 64), ("xts", 255))]
        jobs += [self.job("gcm", 64, tag=tag, aad=16) for tag in (0, 1, 3, 17, 31)]
        jobs += [self.job("gcm", 32, decrypt=True, tag=tag) for tag in (2, 20)]
        jobs += [self.job("xts", length) for length in (0, 1, 15)]
        jobs += [self.job("xts", 512, unit=3), self.job("xts", 16, unit=3, decrypt=True)]
        jobs += [self.job("xts", length, unit=unit) for length, unit in ((513, 1), (1039, 1), (4097, 2), (4111, 2))]
        # an SGL bit with a count of zero while its stream is not empty
        jobs += [self.job(mode, 32, src_sgl=True, src_count=0) for mode in ("ecb", "cbc", "ctr", "xts")]
        jobs += [self.job(mode, 32, dst_sgl=True, dst_count=0) for mode in ("ecb", "ctr", "xts")]
        jobs += [
            self.job("gcm", 0, tag=4, dst_sgl=True, dst_count=0),
            self.job("gcm", 0, decrypt=True, tag=16, src_sgl=True, src_count=0),
            self.job("gcm", 0, aad=16, tag=8, src_sgl=True, src_count=0),
            self.job("gcm", 48, decrypt=True, tag=12, src_sgl=True, src_count=0),
        ]
        return jobs

    def broken_with_key(self):
        # the field rules are checked before the key
        bad_slots = (self.num_key_slots, self.empty_slot, self.other_slot, 0xFFFF)
        jobs = [self.job("ecb", 64, mode=9, key_slot=bad_slots[0])]
        jobs += [self.job("cbc", 40, key_slot=bad_slots[1])]
        jobs += [self.job("ctr", 16, aad_length=4, key_slot=bad_slots[2])]
        jobs += [self.job("gcm", 16, tag=3, key_slot=bad_slots[3])]
        jobs += [self.job("xts", 8, key_slot=bad_slots[2])]
        jobs += [self.job("xts", 600, unit=3, key_slot=bad_slots[1])]
        jobs += [self.job("ecb", 32, src_sgl=True, src_count=0, key_slot=bad_slots[0])]
        return jobs

    def ignored_fields(self):
        jobs = [self.job("ecb", 0, src_sgl=True, src_count=0, dst_sgl=True, dst_count=0)]
        jobs += [self.job("ctr", 0, src_sgl=True, src_count=0)]
        jobs += [self.job("gcm", 0, decrypt=True, tag=8, dst_sgl=True, dst_count=0)]
        jobs += [self.job("gcm", 0, aad=0, tag=16, src_sgl=True, src_count=0)]
        # tag length and data unit fields of the modes that do not use them
        jobs += [self.job(mode, 64, tag_length=31) for mode in ("ecb", "cbc", "ctr")]
        jobs += [self.job("xts", 64, tag_length=3)]
        jobs += [self.job(mode, 48, data_unit=3) for mode in ("ecb", "cbc", "ctr")]
        jobs += [self.job("gcm", 48, tag=16, data_unit=3)]
        # counts without their SGL bit, and reserved bytes
        jobs += [self.job("ctr", 100, src_count=3, dst_count=0xFFFF)]
        for mode in ("ecb", "cbc", "ctr", "gcm", "xts"):
            job = self.job(mode, 96, tag=16 if mode == "gcm" else 0)
            job.reserved = bytes((0xFF, 0x80, 0x01, 0xA5, 0x5A, 0xFF))
            jobs.append(job)
        # rules met at their edge
        jobs += [self.job("xts", 16), self.job("xts", 528, unit=1), self.job("xts", 4096 + 16, unit=2, decrypt=True)]
        jobs += [self.job("gcm", 16, tag=4), self.job("gcm", 16, tag=16, decrypt=True)]
        return jobs

    def key_slots(self):
        slots = (self.num_key_slots, self.num_key_slots + 1, 0xFFFF, self.empty_slot, self.other_slot)
        return [self.job("ctr", 48, key_slot=slot) for slot in slots]


if __name__ == "__main__":
    sys.exit(main(generator=DescriptorFields, description="Write the program of the descriptor field case."))
