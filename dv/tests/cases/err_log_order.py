import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register
from vbmodel.memory import RESP_DECERR, RESP_SLVERR

CONFIG_OFFSETS = (regs.Q_SQ_BASE_LO, regs.Q_SQ_BASE_HI, regs.Q_CQ_BASE_LO, regs.Q_CQ_BASE_HI, regs.Q_RING_SIZE, regs.Q_TENANT)
FIRST_EVENTS = 12
EVENT_CYCLES = 5000
JOB_CYCLES = 20000


class LogOrder(Generator):
    """Fills the error log with distinct entries of every queue event, overflows it with a configuration
    write, a descriptor read error and a completion write error, and reads the entries back in order.
    The queue errors of the dropped events must still show, and each queue error must find its entry
    in the log."""

    def finish(self):
        p = self.program
        options = self.case["log_order"]
        queues = options["queues"]
        desc_first, cmpl_queue, desc_full = options["error_queues"]
        for queue in queues + options["error_queues"]:
            if queue not in self.queue_config:
                raise CaseError(f"queue {queue} is not set up")
        self.writes = 0

        p.comment("empty log")
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment("configuration writes to enabled queues, each with its own queue and offset")
        for index in range(FIRST_EVENTS):
            self.config_write(queues[index % len(queues)], CONFIG_OFFSETS[index % len(CONFIG_OFFSETS)])
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment(f"descriptor read error of queue {desc_first}, DECERR")
        self.descriptor_error(desc_first, RESP_DECERR)
        self.config_write(queues[0], regs.Q_TENANT)
        self.config_write(queues[-1], regs.Q_RING_SIZE)

        p.comment(f"completion write error of queue {cmpl_queue}, the sixteenth entry")
        config = self.queue_config[cmpl_queue]
        p.err(config["cq_base"], config["cq_base"] + regs.COMPLETION_BYTES, RESP_SLVERR)
        self.ring_doorbells({cmpl_queue: [self.make_job({"modes": ["ecb"], "lengths": [0]}, cmpl_queue)]})
        self.poll_error(cmpl_queue)
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment("a configuration write finds the log full")
        self.config_write(queues[1 % len(queues)], regs.Q_CQ_BASE_HI)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment(f"descriptor read error of queue {desc_full} while the log is full")
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_LOG_OVERFLOW | regs.IRQ_QUEUE_ERROR)
        p.csr_r(regs.REG_IRQ_STATUS)
        self.descriptor_error(desc_full, RESP_SLVERR)
        p.csr_r(regs.REG_IRQ_STATUS)

        cmpl_full = queues[0]
        p.comment(f"completion write error of queue {cmpl_full} while the log is full")
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_LOG_OVERFLOW | regs.IRQ_QUEUE_ERROR)
        config = self.queue_config[cmpl_full]
        entry = config["cq_base"] + regs.COMPLETION_BYTES * self.engine.queues[cmpl_full].cq_tail
        p.err(entry, entry + regs.COMPLETION_BYTES, RESP_DECERR)
        self.ring_doorbells({cmpl_full: [self.make_job({"modes": ["ecb"], "lengths": [0]}, cmpl_full)]})
        register = regs.REG_QUEUE_ERROR_LO if cmpl_full < 32 else regs.REG_QUEUE_ERROR_HI
        p.csr_poll(register, 1 << cmpl_full % 32, EVENT_CYCLES)
        p.csr_r(regs.REG_IRQ_STATUS)

        p.comment("one entry out, which leaves the overflow bit, and one more in")
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_STATUS)
        self.config_write(queues[2 % len(queues)], regs.Q_SQ_BASE_HI)
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment("every entry in order")
        while self.engine.log:
            p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_r(regs.REG_QUEUE_ERROR_HI)

        p.comment("interrupt bits cleared one at a time under a partial enable")
        p.csr_w(regs.REG_IRQ_ENABLE, regs.IRQ_LOG_OVERFLOW | regs.IRQ_TENANT_RESET_DONE)
        p.emit("irq", 64, int(self.engine.err_irq()))
        for bit in (regs.IRQ_QUEUE_ERROR, regs.IRQ_LOG_OVERFLOW, regs.IRQ_CFG_IGNORED):
            p.csr_w(regs.REG_IRQ_STATUS, bit)
            p.csr_r(regs.REG_IRQ_STATUS)
            p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_IRQ_ENABLE, self.case.get("irq_enable", 0x1F))

        p.comment("the stopped queues recover on new rings")
        stopped = [desc_first, cmpl_queue, desc_full, cmpl_full]
        for queue in stopped:
            p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, EVENT_CYCLES)
        self.engine.quiesce()
        self.restart_queues(stopped)
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_r(regs.REG_QUEUE_ERROR_HI)
        batch = {queue: [self.make_job({"modes": ["ecb", "ctr"], "length": [16, 256]}, queue)] for queue in stopped}
        self.ring_doorbells(batch)
        for queue in stopped:
            tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
            p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()

    def config_write(self, queue, offset):
        p = self.program
        self.writes += 1
        address = queue_register(queue, offset)
        value = (0x5A00 + self.writes) << 8 if offset in (regs.Q_SQ_BASE_LO, regs.Q_CQ_BASE_LO) else self.writes
        p.csr_w(address, value)
        p.csr_r(address)

    def descriptor_error(self, queue, response):
        p = self.program
        config = self.queue_config[queue]
        p.err(config["sq_base"], config["sq_base"] + regs.DESCRIPTOR_BYTES, response)
        self.ring_doorbells({queue: [self.make_job({"modes": ["ecb"], "lengths": [0]}, queue)]})
        self.poll_error(queue)
        p.csr_r(regs.REG_LOG_STATUS)

    def poll_error(self, queue):
        # the queue error shows only once its entry is in the log or counted as an overflow, so the
        # read of LOG_STATUS right after the poll must count it
        p = self.program
        register = regs.REG_QUEUE_ERROR_LO if queue < 32 else regs.REG_QUEUE_ERROR_HI
        p.csr_poll(register, 1 << queue % 32, EVENT_CYCLES)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_ERROR | regs.Q_STATUS_ENABLED)
        p.csr_r(regs.REG_IRQ_STATUS, regs.IRQ_QUEUE_ERROR)


if __name__ == "__main__":
    sys.exit(main(generator=LogOrder, description="Write the program of the error log order case."))
