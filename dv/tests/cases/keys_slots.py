import sys

from vbmodel import interface as regs
from vbmodel.generate import KEY_CYCLES, CaseError, Generator, main
from vbmodel.inline import SLOT_BITS, Sector
from vbmodel.interface import Status, key_words, queue_register

JOB_CYCLES = 60000
IDLE_CYCLES = 20000
HOLD_WAIT = 3000
GOOD_JOBS = {"modes": ["ecb", "cbc", "ctr", "gcm", "xts"], "length": [16, 1500]}


class KeysSlots(Generator):
    """Key slot numbers and owners as a job sees them at admission: descriptor slots at or above
    NUM_KEY_SLOTS whose low bits name a valid slot of the queue's tenant, a queue moved to another
    tenant, a slot freed and loaded for another tenant with the same key, and a FREE that waits
    for a done job held in the table by a full completion ring."""

    def finish(self):
        table = self.case["keys_slots"]
        self.aliases(table)
        self.inline_aliases(table)
        self.moved_queue(table)
        self.same_key_other_owner(table)
        self.free_behind_full_ring(table)
        super().finish()

    def aliases(self, table):
        p = self.program
        queue, slot = table["queue"], table["slot"]
        p.comment("descriptor slots at or above NUM_KEY_SLOTS whose low bits name a valid slot")
        aliases = [number for number in table["aliases"] if number >= self.num_key_slots]
        jobs = []
        for number in aliases:
            jobs.append(self.make_job(dict(GOOD_JOBS, keys=[slot]), queue))
            bad = self.make_job(dict(GOOD_JOBS, keys=[slot]), queue)
            bad.key_slot = number
            jobs.append(bad)
        self.run_jobs({queue: jobs})
        self.expect_statuses(jobs[1::2], Status.KEY_ERROR)

    def inline_aliases(self, table):
        """Sectors whose ten-bit slot is at or above NUM_KEY_SLOTS with the low bits of a valid slot."""
        p = self.program
        numbers = [number for number in table["aliases"] if self.num_key_slots <= number < 1 << SLOT_BITS]
        if not self.inline.enabled or not numbers:
            return
        p.comment("inline sectors on the same slot numbers, with good sectors between them")
        sectors = []
        for number in numbers:
            for slot in (table["slot"], number):
                sectors.append(Sector(slot, self.rng.getrandbits(64), self.rng.random() < 0.5, False, self.rng.randbytes(512)))
        for sector in sectors:
            self.inline.send(sector)
        for sector in sectors:
            self.inline.expect(self.inline.port.run(sector))
        p.emit("inline_drain", self.inline.drain_cycles(sectors))
        self.inline.idle()

    def moved_queue(self, table):
        p = self.program
        queue, slot, other_slot, other = table["queue"], table["slot"], table["other_slot"], table["other_tenant"]
        tenant = self.queue_config[queue]["tenant"]
        for new_tenant in (other, tenant):
            p.comment(f"queue {queue} moved to tenant {new_tenant}")
            self.move_queue(queue, new_tenant)
            own = slot if new_tenant == tenant else other_slot
            foreign = other_slot if new_tenant == tenant else slot
            jobs = [self.make_job(dict(GOOD_JOBS, keys=[own]), queue) for _ in range(3)]
            for _ in range(3):
                bad = self.make_job(dict(GOOD_JOBS, keys=[own]), queue)
                bad.key_slot = foreign
                jobs.append(bad)
            self.rng.shuffle(jobs)
            self.run_jobs({queue: jobs})

    def same_key_other_owner(self, table):
        p = self.program
        queue, other_queue, shared = table["queue"], table["other_queue"], table["shared_slot"]
        tenant = self.queue_config[queue]["tenant"]
        other = self.queue_config[other_queue]["tenant"]
        if self.keys.get(shared) != tenant:
            raise CaseError(f"slot {shared} must start as a key of tenant {tenant}")
        words = key_words(*self.key_values[shared])
        p.comment(f"slot {shared} in the cache for tenant {tenant}, then the same key for tenant {other}")
        self.run_jobs({queue: [self.make_job(dict(GOOD_JOBS, keys=[shared]), queue) for _ in range(4)]})
        self.free_and_load(shared, other, words)
        jobs = [self.make_job(dict(GOOD_JOBS, keys=[table["slot"]]), queue) for _ in range(4)]
        for job in jobs[::2]:
            job.key_slot = shared
        other_jobs = [self.make_job(dict(GOOD_JOBS, keys=[shared]), other_queue) for _ in range(4)]
        self.run_jobs({queue: jobs, other_queue: other_jobs})
        self.expect_statuses(jobs[::2], Status.KEY_ERROR)

        p.comment(f"slot {shared} back to tenant {tenant} with a new key")
        self.free_and_load(shared, tenant, [self.rng.getrandbits(32) for _ in range(8)])
        jobs = [self.make_job(dict(GOOD_JOBS, keys=[shared]), queue) for _ in range(4)]
        other_jobs = [self.make_job(dict(GOOD_JOBS, keys=[table["other_slot"]]), other_queue) for _ in range(2)]
        for job in other_jobs:
            job.key_slot = shared
        self.run_jobs({queue: jobs, other_queue: other_jobs})
        self.expect_statuses(other_jobs, Status.KEY_ERROR)

    def free_behind_full_ring(self, table):
        p = self.program
        queue, slot = table["ring_queue"], table["ring_slot"]
        config = self.queue_config[queue]
        room = config["cq_size"] - 1
        if config["sq_size"] <= room + 1:
            raise CaseError(f"queue {queue} needs a submission ring of more than {room + 1} entries")
        p.comment(f"slot {slot} freed while a done job of queue {queue} waits for completion ring space")
        jobs = [self.make_job({"modes": ["ecb", "ctr", "xts"], "length": [16, 512], "keys": [slot]}, queue)
                for _ in range(room + 1)]
        self.ring_doorbells({queue: jobs})
        p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", HOLD_WAIT)
        self.engine.mark_admitted()
        self.free_key(slot)
        self.engine.hold_free(slot)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_r(regs.KEY_STATUS, 0x1)
        p.emit("wait", HOLD_WAIT)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_r(regs.KEY_STATUS, 0x1)
        p.comment(f"a FREE of valid slot {table['slot']} meanwhile is refused with BUSY, the last command")
        for index in range(8):
            p.key_w(regs.KEY_DATA + 4 * index, self.rng.getrandbits(32))
        p.key_w(regs.KEY_SLOT, table["slot"])
        p.key_w(regs.KEY_CMD, regs.KeyCommand.FREE)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_w(regs.KEY_SLOT, slot)
        p.comment("room in the ring lets the held job complete and the FREE finish")
        tail = p.csr_r(queue_register(queue, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        p.key_poll(regs.KEY_STATUS, 0x1, JOB_CYCLES)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)
        p.key_w(regs.KEY_SLOT, table["slot"])
        p.key_r(regs.KEY_SLOT_STATE)
        p.comment(f"the refused FREE cleared the staging words, so a LOAD of slot {slot} takes a zero key")
        p.key_w(regs.KEY_SLOT, slot)
        p.key_w(regs.KEY_OWNER, config["tenant"])
        p.key_w(regs.KEY_CMD, regs.KeyCommand.LOAD)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        if p.key_r(regs.KEY_STATUS) != 0:
            raise CaseError(f"the LOAD of slot {slot} did not succeed in the model")
        p.key_r(regs.KEY_SLOT_STATE)
        self.keys[slot] = config["tenant"]
        self.freed.pop(slot, None)
        tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        self.expect_statuses(jobs, Status.OK, Status.AUTH_FAIL)
        self.run_jobs({queue: [self.make_job(dict(GOOD_JOBS, keys=[slot]), queue) for _ in range(room)]})

    # helpers

    def run_jobs(self, batch):
        self.run_batch(batch, JOB_CYCLES)
        self.engine.quiesce()

    def move_queue(self, queue, tenant):
        p = self.program
        p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, IDLE_CYCLES)
        p.csr_w(queue_register(queue, regs.Q_TENANT), tenant)
        p.csr_r(queue_register(queue, regs.Q_TENANT))
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        self.queue_config[queue]["tenant"] = tenant

    def free_and_load(self, slot, owner, words):
        p = self.program
        self.free_key(slot)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        p.key_r(regs.KEY_STATUS)
        p.key_r(regs.KEY_SLOT_STATE)
        self.write_load(slot, owner, words)
        p.key_poll(regs.KEY_STATUS, 0x1, KEY_CYCLES)
        if p.key_r(regs.KEY_STATUS) != 0:
            raise CaseError(f"the LOAD of slot {slot} did not succeed in the model")
        p.key_r(regs.KEY_SLOT_STATE)
        self.keys[slot] = owner
        self.freed.pop(slot, None)

    def expect_statuses(self, descriptors, *statuses):
        cookies = {descriptor.cookie for descriptor in descriptors}
        for job in self.engine.jobs:
            if job.descriptor.cookie in cookies and not job.statuses <= set(statuses):
                raise CaseError(f"job {job.descriptor.cookie:#x} has statuses {sorted(job.statuses)} in the model")


if __name__ == "__main__":
    sys.exit(main(generator=KeysSlots, description="Write the program of a key slot number and owner case."))
