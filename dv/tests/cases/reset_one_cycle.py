import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main, pick_range
from vbmodel.interface import queue_register, tenant_register

JOBS = 10
SECTORS = 3
JOB_CYCLES = 60000


class ResetOneCycle(Generator):
    """i_rst_n is low for exactly one clock edge while a queue has ten jobs in flight, the inline port
    holds three sectors and a key LOAD runs. Registers are read from the first cycle after it, and the
    same work then runs again and must complete."""

    def finish(self):
        p = self.program
        table = self.case["one_cycle"]
        queue, load_slot = table["queue"], table["load_slot"]
        tenant = self.queue_config[queue]["tenant"]
        group = {"modes": ["ecb", "cbc", "ctr", "xts", "gcm"], "length": table.get("length", [1024, 8192])}
        sector_group = {"sizes": [4096]}
        if load_slot in self.keys:
            raise CaseError(f"slot {load_slot} already holds a key")

        p.comment("work in flight")
        sectors = [self.inline.make_sector(sector_group) for _ in range(SECTORS)]
        for sector in sectors:
            self.inline.send(sector)
        self.ring_doorbells({queue: [self.make_job(group, queue) for _ in range(JOBS)]})
        p.emit("wait", pick_range(self.rng, table.get("wait", [40, 200])))
        p.comment(f"LOAD of slot {load_slot}, still running at the reset")
        self.key_values[load_slot] = (self.rng.randbytes(16), self.rng.randbytes(16))
        self.write_load(load_slot, tenant, regs.key_words(*self.key_values[load_slot]))

        p.comment("reset of one clock edge")
        p.emit("reset", 1)
        self.engine.reset()
        self.engine.quiesce()
        self.keys = {}
        self.freed = {}
        p.csr_r(regs.REG_ID)
        p.csr_r(regs.REG_CTRL)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.csr_r(regs.REG_INLINE_CFG)
        p.csr_r(regs.REG_LOG_STATUS)
        for number in sorted(self.queue_config):
            for offset in (regs.Q_RING_SIZE, regs.Q_TENANT, regs.Q_WEIGHT, regs.Q_CTRL, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD):
                p.csr_r(queue_register(number, offset))
        for offset in regs.TENANT_REGISTERS:
            p.csr_r(tenant_register(tenant, offset))
        p.csr_poll(regs.REG_STATUS, 0x1, 100)
        p.csr_r(regs.REG_INLINE_STATUS)
        for number in sorted(self.queue_config):
            for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_CQ_TAIL, regs.Q_IRQ_STATUS):
                p.csr_r(queue_register(number, offset))
        p.key_r(regs.KEY_STATUS)
        self.key_reads_after_reset()
        self.key_values.pop(load_slot)

        p.comment("the same kind of work again")
        self.setup()
        for sector in sectors:
            self.inline.send(sector)
        batch = {queue: [self.make_job(group, queue) for _ in range(JOBS)]}
        self.ring_doorbells(batch)
        for sector in sectors:
            self.inline.expect(self.inline.port.run(sector))
        p.emit("inline_drain", self.inline.drain_cycles(sectors))
        tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()


if __name__ == "__main__":
    sys.exit(main(generator=ResetOneCycle, description="Write the program of the one-cycle reset case."))
