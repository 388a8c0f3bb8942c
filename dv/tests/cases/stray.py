import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register

JOBS = {"length": [16, 2048]}
JOB_CYCLES = 200000
# cycles a stray beat may wait for its ID to be free, and for the end of a transaction with it
STRAY_CYCLES = 20000
# the interface gives no bound from the beat to its log entry, so the entry is polled for
LOG_CYCLES = 1000
CHANNELS = {"r": False, "b": True}


class Stray(Generator):
    """R beats and B responses whose ID has nothing outstanding, sent while the engine is idle
    or between the requests of running jobs, against the error log, IRQ_STATUS and o_err_irq.
    Jobs before and after them, and around them, must complete as the model says."""

    def finish(self):
        table = self.case["stray"]
        queues = sorted(self.queue_config)
        self.run_jobs(queues, table.get("jobs", 2))
        if table.get("idle"):
            self.idle(table["idle"])
        if table.get("overflow"):
            self.overflow()
        if table.get("traffic"):
            self.traffic(queues, table["traffic"], table.get("traffic_jobs", 8))
        self.run_jobs(queues, table.get("jobs", 2))
        super().finish()

    def idle(self, strays):
        p = self.program
        self.engine.quiesce()
        for number, (channel, axi_id, response) in enumerate(strays):
            p.comment(f"engine idle: stray {channel} id {axi_id:#x} response {response}")
            self.send("stray", channel, axi_id, response)
            p.csr_poll(regs.REG_LOG_STATUS, 0x1F, LOG_CYCLES)
            p.csr_poll(regs.REG_IRQ_STATUS, regs.IRQ_UNEXPECTED_ID, LOG_CYCLES)
            p.emit("irq", 64, int(self.engine.err_irq()))
            if number == 0:
                self.enable_checks()
            p.csr_r(regs.REG_IRQ_STATUS)
            p.csr_r(regs.REG_LOG_POP)
            p.csr_r(regs.REG_LOG_STATUS)
            p.csr_r(regs.REG_LOG_POP)
            self.queue_checks()
            p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_UNEXPECTED_ID)
            p.csr_r(regs.REG_IRQ_STATUS)
            p.emit("irq", 64, int(self.engine.err_irq()))

    def enable_checks(self):
        p = self.program
        bit = regs.IRQ_UNEXPECTED_ID
        for enable in (0x1F & ~bit, bit, 0x1F):
            p.csr_w(regs.REG_IRQ_ENABLE, enable)
            p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_w(regs.REG_IRQ_STATUS, 0x1F & ~bit)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))

    def overflow(self):
        p = self.program
        p.comment("seventeen strays one after the other fill the log and set LOG_OVERFLOW")
        self.engine.quiesce()
        for number in range(regs.LOG_ENTRIES + 1):
            channel = "rb"[number % 2]
            axi_id = (0x7F, 0x48, 0x00, 0x40, 0x3F, 0x60)[number % 6]
            self.send("stray", channel, axi_id, 0)
        p.csr_poll(regs.REG_IRQ_STATUS, regs.IRQ_UNEXPECTED_ID | regs.IRQ_LOG_OVERFLOW, LOG_CYCLES)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(regs.LOG_ENTRIES + 1):
            p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        self.queue_checks()
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_UNEXPECTED_ID | regs.IRQ_LOG_OVERFLOW)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))

    def traffic(self, queues, strays, count):
        p = self.program
        p.comment("strays between the requests of running jobs")
        batch = {queue: [self.make_job(JOBS, queue) for _ in range(count)] for queue in queues}
        self.ring_doorbells(batch)
        for command, channel, axi_id, response, wait in strays:
            if command not in ("stray", "stray_after"):
                raise CaseError(f"no stray command {command}")
            if wait:
                p.emit("wait", wait)
            self.send(command, channel, axi_id, response)
        for queue in queues:
            tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
            p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        p.csr_poll(regs.REG_STATUS, 0x1, JOB_CYCLES)
        self.engine.quiesce()
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(len(strays) + 1):
            p.csr_r(regs.REG_LOG_POP)
        self.queue_checks()
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_UNEXPECTED_ID | regs.IRQ_LOG_OVERFLOW)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.emit("irq", 64, int(self.engine.err_irq()))

    # helpers

    def send(self, command, channel, axi_id, response):
        if channel not in CHANNELS:
            raise CaseError(f"no stray channel {channel}")
        self.program.emit(command, channel, f"{axi_id:x}", response, STRAY_CYCLES)
        self.engine.unexpected_response(CHANNELS[channel], axi_id)

    def queue_checks(self):
        p = self.program
        p.csr_r(regs.REG_QUEUE_ERROR_LO)
        p.csr_r(regs.REG_QUEUE_ERROR_HI)
        for queue in sorted(self.queue_config):
            p.csr_r(queue_register(queue, regs.Q_STATUS), 0x7)

    def run_jobs(self, queues, count):
        self.run_batch({queue: [self.make_job(JOBS, queue) for _ in range(count)] for queue in queues}, JOB_CYCLES)
        self.program.csr_poll(regs.REG_STATUS, 0x1, JOB_CYCLES)
        self.engine.quiesce()


if __name__ == "__main__":
    sys.exit(main(generator=Stray, description="Write the program of a stray response case."))
