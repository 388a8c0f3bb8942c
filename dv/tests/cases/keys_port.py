import sys

from vbmodel import interface as regs
from vbmodel.generate import KEY_CYCLES, CaseError, Generator, main
from vbmodel.interface import queue_register

# LOAD completes within 16 cycles of its write, and a poll read can wait a few cycles more
LOAD_CYCLES = 40
JOB_CYCLES = 60000
# addresses outside the map, several of them equal to a register in their low six bits
OUTSIDE = (0x38, 0x3C, 0x40, 0x4C, 0x60, 0x64, 0x68, 0x6C, 0x70, 0x74, 0x80, 0xA8, 0xE8, 0xF0, 0xFC)
CHECK_JOBS = {"modes": ["ecb", "ctr", "xts"], "length": [16, 600], "units": [0]}


class KeysPort(Generator):
    """Key port map, byte strobes and staging words. Every key it loads is then used by ECB, CTR
    and XTS jobs, so the data and tweak keys the slot took are checked by the model's output."""

    def finish(self):
        p = self.program
        table = self.case["keys_port"]
        queue = table["queue"]
        tenant = self.queue_config[queue]["tenant"]
        busy_queue = table["busy_queue"]
        slots = table["slots"]
        if any(slot in self.keys for slot in slots):
            raise CaseError("the slots of the sequence must start empty")

        p.comment("addresses outside the map answer SLVERR with data zero")
        for address in OUTSIDE:
            p.key_r_resp(address)

        p.comment("a staged key, then writes outside the map that must change nothing")
        self.stage(self.rng_words(8))
        p.key_w(regs.KEY_SLOT, slots[0])
        p.key_w(regs.KEY_OWNER, tenant)
        for address in OUTSIDE:
            data = regs.KeyCommand.LOAD if address & 0x3F == regs.KEY_CMD else self.rng.getrandbits(32)
            if p.key_w_resp(address, data) == 0:
                raise CaseError(f"key address {address:#x} is inside the map")
        p.key_r(regs.KEY_SLOT)
        p.key_r(regs.KEY_OWNER)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)

        p.comment("writes to the read-only registers are ignored, staging words read as zero")
        for address in (regs.KEY_STATUS, regs.KEY_SLOT_STATE, regs.KEY_PARAMS):
            p.key_w_resp(address, 0xFFFFFFFF)
            p.key_r(address)
        for index in range(8):
            p.key_r(regs.KEY_DATA + 4 * index)

        p.comment("byte strobes on the staging words, KEY_SLOT and KEY_OWNER")
        for index, strobe in ((0, 0x5), (3, 0x8), (5, 0xA), (7, 0x1), (2, 0x0)):
            p.key_w_resp(regs.KEY_DATA + 4 * index, self.rng.getrandbits(32), strobe)
        p.key_w_resp(regs.KEY_SLOT, 0xFFFFFFFF, 0x2)
        p.key_r(regs.KEY_SLOT)
        p.key_w_resp(regs.KEY_SLOT, slots[0], 0x1)
        p.key_r(regs.KEY_SLOT)
        p.key_w_resp(regs.KEY_SLOT, slots[0], 0x3)
        p.key_w_resp(regs.KEY_OWNER, 0xFFFFFFF0 | tenant ^ 0x5, 0xE)
        p.key_r(regs.KEY_OWNER)

        p.comment("LOAD with the reserved bits of KEY_CMD set, while jobs of another queue run")
        busy_jobs = [self.make_job({"modes": ["xts", "ctr"], "length": [8192, 16384], "units": [1, 2]}, busy_queue)
                     for _ in range(3)]
        self.ring_doorbells({busy_queue: busy_jobs})
        p.emit("wait", 300)
        p.key_w(regs.KEY_CMD, 0xFFFFFFFC | regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, LOAD_CYCLES)
        self.loaded(slots[0], tenant)

        p.comment("a refused LOAD clears the staging words, so the next LOAD takes a zero key")
        self.stage(self.rng_words(8))
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        p.key_r(regs.KEY_STATUS)
        p.key_w(regs.KEY_SLOT, slots[1])
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, LOAD_CYCLES)
        self.loaded(slots[1], tenant)

        p.comment("an unknown command clears them, and a partly staged key follows")
        self.stage(self.rng_words(8))
        p.key_w(regs.KEY_CMD, 0)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        p.key_r(regs.KEY_STATUS)
        p.key_w(regs.KEY_DATA + 4, self.rng.getrandbits(32))
        p.key_w(regs.KEY_DATA + 24, self.rng.getrandbits(32))
        p.key_w(regs.KEY_SLOT, slots[2])
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, LOAD_CYCLES)
        self.loaded(slots[2], tenant)

        p.comment("a FREE of an empty slot clears them")
        self.stage(self.rng_words(8))
        p.key_w(regs.KEY_SLOT, slots[3])
        p.key_w(regs.KEY_CMD, regs.KeyCommand.FREE)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        p.key_r(regs.KEY_STATUS)
        if self.num_key_slots < 1024:
            p.comment("so does a command to a slot above NUM_KEY_SLOTS")
            self.stage(self.rng_words(8))
            p.key_w(regs.KEY_SLOT, self.num_key_slots + slots[3])
            p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
            p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
            p.key_r(regs.KEY_STATUS)
            p.key_w(regs.KEY_SLOT, slots[3])
        p.key_w(regs.KEY_DATA + 12, self.rng.getrandbits(32))
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, LOAD_CYCLES)
        self.loaded(slots[3], tenant)

        p.comment("jobs on every slot loaded above")
        jobs = [self.make_job(dict(CHECK_JOBS, keys=[slot]), queue) for slot in slots for _ in range(3)]
        self.ring_doorbells({queue: jobs})
        for number in (queue, busy_queue):
            tail = p.csr_poll(queue_register(number, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
            p.csr_w(queue_register(number, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()

    def rng_words(self, count):
        return [self.rng.getrandbits(32) for _ in range(count)]

    def stage(self, words):
        for index, word in enumerate(words):
            self.program.key_w(regs.KEY_DATA + 4 * index, word)

    def loaded(self, slot, owner):
        p = self.program
        if p.key_r(regs.KEY_STATUS) != 0:
            raise CaseError(f"the LOAD of slot {slot} did not succeed in the model")
        p.key_r(regs.KEY_SLOT)
        p.key_r(regs.KEY_OWNER)
        p.key_r(regs.KEY_SLOT_STATE)
        for index in range(8):
            p.key_r(regs.KEY_DATA + 4 * index)
        self.keys[slot] = owner


if __name__ == "__main__":
    sys.exit(main(generator=KeysPort, description="Write the program of a key port map and staging case."))
