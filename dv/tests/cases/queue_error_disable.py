import sys

from vbmodel import interface as regs
from vbmodel.generate import Generator, main
from vbmodel.interface import queue_register
from vbmodel.memory import RESP_SLVERR

JOBS = 6
FAILED_ENTRY = 1
JOB_CYCLES = 60000


class QueueErrorDisable(Generator):
    """Stops queue 0 by an error on the beat of its first two completion entries, then disables it,
    waits until it is idle and enables it again on new rings, while queue 1 of the same tenant runs
    beside it."""

    def finish(self):
        p = self.program
        group = {"length": [2048, 4096], "modes": ["ecb", "ctr", "xts"]}
        entry = self.queue_config[0]["cq_base"] + 16 * FAILED_ENTRY
        p.err(entry, entry + 16, RESP_SLVERR)
        batch = {queue: [self.make_job(group, queue) for _ in range(JOBS)] for queue in (0, 1)}
        self.ring_doorbells(batch)
        p.csr_poll(regs.REG_QUEUE_ERROR_LO, 1, JOB_CYCLES)
        p.csr_r(regs.REG_LOG_POP)

        p.comment("recovery of queue 0")
        p.csr_w(queue_register(0, regs.Q_CTRL), 0)
        p.csr_poll(queue_register(0, regs.Q_STATUS), regs.Q_STATUS_IDLE, JOB_CYCLES)
        tail = p.csr_poll(queue_register(1, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(1, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        self.restart_queues([0])
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_QUEUE_ERROR)

        p.comment("queue 0 runs again")
        self.ring_doorbells({0: [self.make_job(group, 0) for _ in range(3)]})
        tail = p.csr_poll(queue_register(0, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(0, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()


if __name__ == "__main__":
    sys.exit(main(generator=QueueErrorDisable, description="Write the program of the queue error recovery case."))
