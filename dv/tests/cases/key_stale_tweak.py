import sys

from vbmodel import interface as regs
from vbmodel.generate import KEY_CYCLES, CaseError, Generator, main
from vbmodel.generate_inline import CUT_WAIT, PAUSE_CYCLES
from vbmodel.inline import Sector
from vbmodel.interface import queue_register, tenant_register
from vbmodel.memory import RESP_SLVERR

SLOT_RESET = 5
SLOT_ERROR = 7
OLD_TENANT = 1
DROPPED_JOBS = 4
SECTOR_BYTES = 4096
# The testbench cannot wait for the first payload read, so the reset follows the doorbell after
# a wait around that read. A 4 KiB job needs its descriptor read, 128 read beats and its writes
# before it can complete, more than 230 cycles, so none of the four has a completion by then.
DROP_WAIT = (80, 160)
RESET_CYCLES = 3000
FETCH_CYCLES = 20000
JOB_CYCLES = 60000


class StaleTweak(Generator):
    """Frees and reloads a slot while dropped XTS jobs of its old owner may still read its tweak key."""

    def __init__(self, case, seed=None):
        super().__init__(case, seed)
        self.silent_entries = set()

    def finish(self):
        self.reset_to_other_tenant()
        self.read_error_to_other_tenant()
        self.reset_to_same_tenant()
        self.inline_tenant_change()
        super().finish()

    def expect_completion(self, memory, record):
        if record.address not in self.silent_entries:
            super().expect_completion(memory, record)
            return
        if record.previous is None:
            raise CaseError(f"the entry at {record.address:#x} held nothing known before its job")
        self.program.emit("expect", f"{record.address:x}", record.previous.hex())

    # sequences

    def reset_to_other_tenant(self):
        p = self.program
        p.comment("sequence A: tenant reset, slot reloaded for tenant 2")
        self.drop_by_reset(new_owner=2)
        p.comment("queue 0 moves to tenant 2")
        p.csr_w(queue_register(0, regs.Q_TENANT), 2)
        self.queue_config[0]["tenant"] = 2
        self.restart_queues([0])
        self.run_jobs({0: self.xts_jobs(0, SLOT_RESET), 1: self.xts_jobs(1, SLOT_RESET)})

    def read_error_to_other_tenant(self):
        p = self.program
        p.comment("sequence B: read error, slot reloaded for tenant 3")
        self.load_key({"slot": SLOT_ERROR, "owner": OLD_TENANT})
        p.comment("queue 0 returns to tenant 1")
        p.csr_w(queue_register(0, regs.Q_CTRL), 0)
        p.csr_poll(queue_register(0, regs.Q_STATUS), regs.Q_STATUS_IDLE, FETCH_CYCLES)
        p.csr_w(queue_register(0, regs.Q_TENANT), OLD_TENANT)
        self.queue_config[0]["tenant"] = OLD_TENANT
        self.restart_queues([0])

        (descriptor,) = self.xts_jobs(0, SLOT_ERROR, 1, [SECTOR_BYTES], [1])
        p.err(descriptor.src, descriptor.src + 1, RESP_SLVERR)
        old_keys = self.key_values[SLOT_ERROR]
        self.ring_doorbells({0: [descriptor]})
        # the FREE races the admission, so KEY_ERROR is as valid an outcome as READ_SLVERR
        p.csr_poll(queue_register(0, regs.Q_SQ_HEAD), 0xFFFF, FETCH_CYCLES)
        self.free_key(SLOT_ERROR)
        tail = p.csr_poll(queue_register(0, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        self.settle_free(SLOT_ERROR)
        p.csr_r(queue_register(0, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(0, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()

        new_keys = self.reload(SLOT_ERROR, 3)
        for job in self.engine_jobs([descriptor]):
            self.refuse_key(job, old_keys, new_keys)
        self.run_jobs({2: self.xts_jobs(2, SLOT_ERROR)})

    def reset_to_same_tenant(self):
        p = self.program
        p.comment("sequence C: tenant reset, slot reloaded for tenant 1")
        self.free_key(SLOT_RESET)
        self.settle_free(SLOT_RESET)
        self.reload(SLOT_RESET, OLD_TENANT)
        self.drop_by_reset(new_owner=OLD_TENANT)
        self.restart_queues([0])
        self.run_jobs({0: self.xts_jobs(0, SLOT_RESET)})

    def inline_tenant_change(self):
        """INLINE_CFG names tenant 2 while a sector on a slot of tenant 1 is in the port. The sector keeps
        the tenant sampled with its first beat."""
        p = self.program
        inline = self.inline
        p.comment("sequence D: inline tenant changed under a sector")
        inline.idle()
        p.csr_w(regs.REG_INLINE_CFG, 1 | OLD_TENANT << 16)
        sector = Sector(SLOT_RESET, self.rng.getrandbits(64), self.rng.random() < 0.5, True, self.rng.randbytes(SECTOR_BYTES))
        inline.send(sector)
        inline.expect(inline.port.run(sector))
        p.emit("wait", CUT_WAIT)
        p.emit("inline_pause", PAUSE_CYCLES)
        inline.idle(0)
        p.csr_w(regs.REG_INLINE_CFG, 1 | 2 << 16)
        p.csr_r(regs.REG_INLINE_CFG)
        p.emit("inline_drain", PAUSE_CYCLES + inline.drain_cycles([sector]))
        inline.idle()

    # steps

    def drop_by_reset(self, new_owner):
        """Four XTS jobs of tenant 1 on queue 0, reset while they run, with the FREE of their slot written
        at once and the slot loaded for new_owner once both are done."""
        p = self.program
        jobs = self.xts_jobs(0, SLOT_RESET, DROPPED_JOBS, [SECTOR_BYTES], [1])
        self.ring_doorbells({0: jobs})
        p.emit("wait", self.rng.randint(*DROP_WAIT))
        p.comment(f"reset of tenant {OLD_TENANT}, FREE of slot {SLOT_RESET}")
        p.csr_w(tenant_register(OLD_TENANT, regs.T_RESET), 1)
        self.free_key(SLOT_RESET)
        for job in self.engine_jobs(jobs):
            if job.completion is None:
                raise CaseError("a dropped job has no completion entry in the model")
            self.silent_entries.add(job.completion.address)
        p.csr_poll(regs.REG_TRESET_DONE, 1 << OLD_TENANT, RESET_CYCLES)
        p.csr_r(tenant_register(OLD_TENANT, regs.T_RESET))
        self.settle_free(SLOT_RESET)
        self.reload(SLOT_RESET, new_owner)

        p.csr_r(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_TRESET_DONE, 1 << OLD_TENANT)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
        p.csr_r(regs.REG_TRESET_DONE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD, regs.Q_CQ_TAIL):
            p.csr_r(queue_register(0, offset))

    def settle_free(self, slot):
        p = self.program
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        if p.key_r(regs.KEY_STATUS, 0xF01) != regs.KeyResult.OK << 8:
            raise CaseError(f"the FREE of slot {slot} does not end with OK")
        p.key_r(regs.KEY_SLOT_STATE)
        self.freed.pop(slot, None)
        self.key_values.pop(slot, None)

    def reload(self, slot, owner):
        """New keys in an empty slot. Returns the keys."""
        self.load_key({"slot": slot, "owner": owner})
        if self.keys.get(slot) != owner:
            raise CaseError(f"slot {slot} was not loaded for tenant {owner}")
        self.program.key_r(regs.KEY_SLOT_STATE)
        return self.key_values[slot]

    def xts_jobs(self, queue, slot, count=1, lengths=None, units=(0, 1, 2)):
        group = {"modes": ["xts"], "keys": [slot], "units": list(units), "length": [16, SECTOR_BYTES]}
        if lengths:
            group["lengths"] = lengths
        return [self.make_job(group, queue) for _ in range(count)]

    def run_jobs(self, batch):
        self.run_batch(batch, JOB_CYCLES)
        self.engine.quiesce()

    def engine_jobs(self, descriptors):
        cookies = {descriptor.cookie for descriptor in descriptors}
        return [job for job in self.engine.jobs if job.descriptor.cookie in cookies]


if __name__ == "__main__":
    sys.exit(main(generator=StaleTweak, description="Write the program of the stale tweak key case."))
