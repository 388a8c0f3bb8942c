import sys

from vbmodel import interface as regs
from vbmodel.generate import Generator, main
from vbmodel.interface import queue_register

ROUNDS = 3
JOBS = 6
FETCH_CYCLES = 20000
JOB_CYCLES = 60000


class QueueDisable(Generator):
    """Disables queue 0 while its fetched jobs run, then enables it again once it is idle."""

    def finish(self):
        p = self.program
        group = {"length": [256, 2048]}
        for number in range(ROUNDS):
            p.comment(f"round {number}: queue 0 disabled under its jobs")
            batch = {queue: [self.make_job(group, queue) for _ in range(JOBS)] for queue in (0, 1)}
            self.ring_doorbells(batch)
            p.csr_poll(queue_register(0, regs.Q_SQ_HEAD), 0xFFFF, FETCH_CYCLES)
            p.csr_w(queue_register(0, regs.Q_CTRL), 0)
            for queue in batch:
                tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
                p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
            p.csr_poll(queue_register(0, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, FETCH_CYCLES)
            self.engine.quiesce()
            p.csr_w(queue_register(0, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
            for offset in (regs.Q_CTRL, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD, regs.Q_CQ_TAIL):
                p.csr_r(queue_register(0, offset))
        super().finish()


if __name__ == "__main__":
    sys.exit(main(generator=QueueDisable, description="Write the program of the queue disable case."))
