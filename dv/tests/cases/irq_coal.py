import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register, tenant_register

JOB_CYCLES = 20000
SMALL_JOBS = {"modes": ["ecb", "ctr"], "length": [16, 64]}
FAILING_JOBS = dict(SMALL_JOBS, errors={"bad_descriptor": 0.2, "key_error": 0.2, "write_error": 0.1})
# Reads of the interrupt come this many cycles before and after the coalescing timer runs out,
# counted from the poll that saw CQ_TAIL advance. The completion write is answered within 12
# cycles, so the engine counts the completion between its issue and a few cycles after that.
TIMER_MARGIN = 100
# CQ_TAIL advances when a completion write is issued, and the count may follow its response
WRITE_WAIT = 50


class IrqCoal(Generator):
    """Per-queue interrupt coalescing by count and by timer, o_irq against PENDING and
    CTRL.IRQ_ENABLE, completions of a disabled queue, and o_err_irq against each bit of
    IRQ_STATUS and IRQ_ENABLE."""

    def finish(self):
        table = self.case["irq_coal"]
        self.count(table["queue"], table["other_queue"])
        self.timer(table["queue"], table["long_timer"])
        self.disabled(table["ring_queue"])
        self.global_bits(table["queue"], table["error_queue"], table["reset_tenant"])
        super().finish()

    def count(self, queue, other):
        p = self.program
        p.comment(f"queue {queue}: a count of 3 without the timer, one job at a time")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 3)
        self.check_irq([queue, other])
        for number in range(7):
            self.run_jobs(queue, 1)
            self.check_irq([queue, other])
            if number == 4:
                p.comment("PENDING cleared between the counts of 3 and 6")
                self.clear(queue)
                self.check_irq([queue, other])
        p.comment(f"queue {other} raises its own line only")
        self.clear(queue)
        p.csr_w(queue_register(other, regs.Q_IRQ_COAL), 1)
        self.run_jobs(other, 1)
        self.check_irq([queue, other])
        self.clear(other)
        self.check_irq([queue, other])
        self.run_jobs(queue, 1)
        p.comment("o_irq follows CTRL.IRQ_ENABLE while PENDING stays set")
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        self.check_irq([queue])
        self.run_jobs(queue, 2)
        self.check_irq([queue])
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_IRQ_ENABLE)
        self.check_irq([queue])
        p.csr_w_resp(queue_register(queue, regs.Q_IRQ_STATUS), 1, 0xE)
        self.check_irq([queue])
        p.csr_w(queue_register(queue, regs.Q_IRQ_STATUS), 0xFFFFFFFE)
        self.check_irq([queue])
        self.clear(queue)
        self.check_irq([queue])
        p.comment("a count of 0 counts as 1, and a batch of five counts five")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 0)
        self.run_jobs(queue, 1)
        self.check_irq([queue, other])
        self.clear(queue)
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 4)
        self.run_jobs(queue, 5)
        self.check_irq([queue, other])
        self.clear(queue)
        self.run_jobs(queue, 2)
        self.check_irq([queue])
        self.run_jobs(queue, 1)
        self.check_irq([queue])
        self.clear(queue)
        p.comment("a count of 200 needs all 200 completions, those of failed jobs among them")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 200)
        room = self.queue_config[queue]["cq_size"] - 1
        left = 199
        while left:
            self.run_jobs(queue, min(room, left), FAILING_JOBS)
            left -= min(room, left)
        self.check_irq([queue])
        self.run_jobs(queue, 1)
        self.check_irq([queue])
        self.clear(queue)

    def timer(self, queue, long_timer):
        p = self.program
        for cycles in (400, long_timer):
            p.comment(f"queue {queue}: the timer of {cycles} cycles raises PENDING after one completion")
            p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 8 | cycles << 16)
            self.run_jobs(queue, 1)
            self.timed_check(queue, cycles - TIMER_MARGIN, False)
            self.timed_check(queue, 2 * TIMER_MARGIN, True)
            self.clear(queue)
        p.comment("the timer runs from the first uncounted completion, not from the last")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 8 | 1000 << 16)
        self.run_jobs(queue, 1)
        p.emit("wait", 500)
        self.run_jobs(queue, 1)
        self.timed_check(queue, 450, True)
        self.clear(queue)
        p.comment("a count reached first restarts the timer, which then waits for the next completion")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 2 | 1000 << 16)
        self.run_jobs(queue, 1)
        p.emit("wait", 200)
        self.engine.settle_irq_timer(queue, expired=False)
        self.run_jobs(queue, 1)
        self.check_irq([queue])
        self.clear(queue)
        p.emit("wait", 1200)
        self.check_irq([queue])
        self.run_jobs(queue, 1)
        self.timed_check(queue, 1000 - TIMER_MARGIN, False)
        self.timed_check(queue, 2 * TIMER_MARGIN, True)
        self.clear(queue)
        p.comment("a timer of 0 never raises PENDING")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 4)
        self.run_jobs(queue, 1)
        p.emit("wait", 3000)
        self.check_irq([queue])
        self.run_jobs(queue, 3)
        self.check_irq([queue])
        self.clear(queue)

    def disabled(self, queue):
        p = self.program
        config = self.queue_config[queue]
        room = config["cq_size"] - 1
        p.comment(f"queue {queue}: completions written after the queue is disabled do not count")
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 1)
        jobs = [self.make_job(SMALL_JOBS, queue) for _ in range(room + 1)]
        self.ring_doorbells({queue: jobs})
        p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", 2000)
        self.check_irq([queue])
        p.comment("o_irq stays high while the queue is disabled with PENDING set")
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_IRQ_ENABLE)
        self.check_irq([queue])
        self.clear(queue)
        self.check_irq([queue])
        tail = p.csr_r(queue_register(queue, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, JOB_CYCLES)
        tail = p.csr_r(queue_register(queue, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        self.check_irq([queue])
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_IRQ_ENABLE)
        self.run_jobs(queue, 1)
        self.check_irq([queue])
        self.clear(queue)

    def global_bits(self, queue, error_queue, tenant):
        p = self.program
        p.comment("o_err_irq against each bit of IRQ_STATUS and IRQ_ENABLE")
        p.csr_w(regs.REG_IRQ_STATUS, 0x1F)
        p.csr_w(regs.REG_IRQ_ENABLE, 0)
        p.comment("CFG_IGNORED from a write to an enabled queue's base")
        p.csr_w(queue_register(queue, regs.Q_SQ_BASE_HI), 0)
        p.emit("wait", WRITE_WAIT)
        self.bit_checks(regs.IRQ_CFG_IGNORED)
        p.comment(f"TENANT_RESET_DONE from a reset of tenant {tenant}, which has no queue")
        p.csr_w(tenant_register(tenant, regs.T_RESET), 1)
        p.csr_poll(tenant_register(tenant, regs.T_RESET), 0x1, 3000)
        p.csr_r(regs.REG_TRESET_DONE)
        self.bit_checks(regs.IRQ_TENANT_RESET_DONE)
        p.csr_w(regs.REG_TRESET_DONE, 1 << tenant)
        p.comment("LOG_OVERFLOW from seventeen more writes")
        for _ in range(regs.LOG_ENTRIES + 1):
            p.csr_w(queue_register(queue, regs.Q_SQ_BASE_HI), 0)
        p.emit("wait", WRITE_WAIT)
        self.bit_checks(regs.IRQ_LOG_OVERFLOW)
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(regs.LOG_ENTRIES):
            p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        p.comment(f"QUEUE_ERROR from a descriptor read error on queue {error_queue} while the log is full")
        config = self.queue_config[error_queue]
        if self.engine.queues[error_queue].sq_tail:
            raise CaseError(f"queue {error_queue} must not have run jobs")
        for _ in range(regs.LOG_ENTRIES):
            p.csr_w(queue_register(queue, regs.Q_SQ_BASE_HI), 0)
        p.emit("wait", WRITE_WAIT)
        p.csr_r(regs.REG_LOG_STATUS)
        job = self.make_job(SMALL_JOBS, error_queue)
        p.err(config["sq_base"], config["sq_base"] + 64, 2)
        self.ring_doorbells({error_queue: [job]})
        p.csr_poll(queue_register(error_queue, regs.Q_STATUS), regs.Q_STATUS_ERROR, JOB_CYCLES)
        self.engine.quiesce()
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_r(regs.REG_QUEUE_ERROR_HI)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_CFG_IGNORED | regs.IRQ_LOG_OVERFLOW)
        self.bit_checks(regs.IRQ_QUEUE_ERROR)
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(regs.LOG_ENTRIES + 1):
            p.csr_r(regs.REG_LOG_POP)
        p.csr_w(regs.REG_IRQ_ENABLE, self.case.get("irq_enable", 0x1F))
        p.emit("irq", 64, int(self.engine.err_irq()))

    def bit_checks(self, bit):
        p = self.program
        p.csr_r(regs.REG_IRQ_STATUS)
        for enable in (0x1F & ~bit, bit, 0x1F):
            p.csr_w(regs.REG_IRQ_ENABLE, enable)
            p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_IRQ_STATUS, 0x1F & ~bit)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w_resp(regs.REG_IRQ_STATUS, bit, 0xE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_IRQ_STATUS, bit)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_IRQ_ENABLE, 0)

    # helpers

    def run_jobs(self, queue, count, group=SMALL_JOBS):
        self.run_batch({queue: [self.make_job(group, queue) for _ in range(count)]}, JOB_CYCLES)
        self.program.emit("wait", WRITE_WAIT)
        self.engine.quiesce()

    def timed_check(self, queue, wait, expired):
        p = self.program
        p.emit("wait", wait)
        self.engine.settle_irq_timer(queue, expired)
        self.check_irq([queue])

    def clear(self, queue):
        self.program.csr_w(queue_register(queue, regs.Q_IRQ_STATUS), 1)

    def check_irq(self, queues):
        p = self.program
        for queue in queues:
            p.csr_r(queue_register(queue, regs.Q_IRQ_STATUS))
            level = self.engine.queue_irq(queue)
            if level is None:
                raise CaseError(f"the model cannot tell the interrupt of queue {queue}")
            p.emit("irq", queue, int(level))


if __name__ == "__main__":
    sys.exit(main(generator=IrqCoal, description="Write the program of an interrupt coalescing case."))
