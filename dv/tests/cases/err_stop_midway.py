import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register
from vbmodel.memory import RESP_DECERR, RESP_SLVERR

SLOW_CYCLES = 2500
SLOW_SOURCE_CYCLES = 2000
DISABLE_WAIT = 800
# the fetched jobs of a stopped queue have issued their source reads by then
ISSUE_WAIT = 400
EVENT_CYCLES = 10000
JOB_CYCLES = 40000


class StopMidway(Generator):
    """A queue disable, an abort and a tenant reset that land while a queue error is on its way or
    has just stopped the queue: a disable while the failing descriptor read is outstanding, a disable
    and an abort while the failing completion write is outstanding, an abort of a queue in its error state whose
    fetched jobs still read their sources, and a reset of a tenant whose first queue is in its error
    state while its other queues run jobs with payload errors."""

    def finish(self):
        options = self.case["stop_midway"]
        for name in ("disable_read", "disable_write", "abort"):
            if options[name] not in self.queue_config:
                raise CaseError(f"queue {options[name]} is not set up")
        self.disable_during_read(options["disable_read"])
        self.disable_during_write(options["disable_write"])
        self.disable_during_write(options["disable_write"], abort=True)
        self.abort_in_error(options["abort"])
        self.run_to_end(options["abort"])
        self.reset_in_error(options["reset"])
        super().finish()

    def error_register(self, queue):
        return regs.REG_QUEUE_ERROR_LO if queue < 32 else regs.REG_QUEUE_ERROR_HI

    def finish_stop(self, queue, entries, sources):
        """Check that no completion was written, give the sources their latency back and recover."""
        p = self.program
        for entry in entries:
            p.emit("check", f"{entry:x}", "00" * regs.COMPLETION_BYTES)
        for low, high in zip(sources[::2], sources[1::2]):
            p.emit("lat_range", f"{low:x}", f"{high:x}", 10, 60, 10, 60)
        self.recover(queue)

    def recover(self, queue):
        p = self.program
        p.csr_r(regs.REG_LOG_STATUS)
        while self.engine.log:
            p.csr_r(regs.REG_LOG_POP)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, EVENT_CYCLES)
        self.engine.quiesce()
        self.restart_queues([queue])
        p.csr_r(self.error_register(queue))
        p.csr_r(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_ERROR | regs.Q_STATUS_ENABLED)
        self.run_jobs({queue: [self.make_job({"modes": ["ecb", "cbc", "ctr"], "length": [16, 512]}, queue) for _ in range(3)]})

    def run_jobs(self, batch):
        self.run_batch(batch, JOB_CYCLES)
        self.engine.quiesce()

    def disable_during_read(self, queue):
        p = self.program
        config = self.queue_config[queue]
        ring = (config["sq_base"], config["sq_base"] + regs.DESCRIPTOR_BYTES * config["sq_size"])
        p.comment(f"queue {queue} disabled while its failing descriptor read is outstanding")
        p.emit("lat_range", f"{ring[0]:x}", f"{ring[1]:x}", SLOW_CYCLES, SLOW_CYCLES, 10, 60)
        p.err(ring[0], ring[0] + regs.DESCRIPTOR_BYTES, RESP_DECERR)
        self.ring_doorbells({queue: [self.make_job({"modes": ["ecb"], "length": [16, 256]}, queue)]})
        p.emit("wait", 50)
        p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
        p.emit("outstanding", f"{ring[0]:x}", f"{ring[1]:x}")
        p.csr_r(queue_register(queue, regs.Q_CTRL))
        # the read was issued before the stop, so its error still stops the queue and is logged
        p.csr_poll(self.error_register(queue), 1 << queue % 32, EVENT_CYCLES)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), 0x7, EVENT_CYCLES)
        p.emit("lat_range", f"{ring[0]:x}", f"{ring[1]:x}", 10, 60, 10, 60)
        self.recover(queue)

    def disable_during_write(self, queue, abort=False):
        p = self.program
        config = self.queue_config[queue]
        ring = (config["cq_base"], config["cq_base"] + regs.COMPLETION_BYTES * config["cq_size"])
        action = "aborted" if abort else "disabled"
        p.comment(f"queue {queue} {action} while its failing completion write is outstanding")
        p.emit("lat_range", f"{ring[0]:x}", f"{ring[1]:x}", 10, 60, SLOW_CYCLES, SLOW_CYCLES)
        p.err(ring[0], ring[0] + regs.COMPLETION_BYTES, RESP_SLVERR)
        self.ring_doorbells({queue: [self.make_job({"modes": ["ctr"], "length": [16, 256]}, queue)]})
        p.emit("wait", DISABLE_WAIT)
        # a fetched job writes its completion after the stop, so the error comes whenever it was issued
        if abort:
            p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE | regs.Q_CTRL_ABORT)
            p.csr_poll(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ABORT | regs.Q_CTRL_ENABLE, EVENT_CYCLES)
        else:
            p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_r(queue_register(queue, regs.Q_CTRL))
        p.csr_poll(self.error_register(queue), 1 << queue % 32, EVENT_CYCLES)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), 0x7, EVENT_CYCLES)
        p.emit("lat_range", f"{ring[0]:x}", f"{ring[1]:x}", 10, 60, 10, 60)
        self.recover(queue)

    def stop_after_fetch(self, queue, comment):
        """Two long jobs fetched by a read of their own, then a third descriptor whose read fails. The
        memory fails every beat of a failing burst, so the two are fetched first and polled for."""
        p = self.program
        config = self.queue_config[queue]
        p.comment(comment)
        jobs = [self.make_job({"modes": ["ecb", "ctr"], "length": [256, 1024]}, queue) for _ in range(3)]
        sources = []
        for job in jobs[:2]:
            for low, length in self.read_ranges[job.cookie]:
                p.emit("lat_range", f"{low:x}", f"{low + length:x}", SLOW_SOURCE_CYCLES, SLOW_SOURCE_CYCLES, 10, 60)
                sources += [low, low + length]
        start = self.engine.queues[queue].cq_tail
        entries = [config["cq_base"] + regs.COMPLETION_BYTES * (start + index) for index in range(len(jobs))]
        known = len(self.engine.jobs)
        self.ring_doorbells({queue: jobs[:2]})
        p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, EVENT_CYCLES)
        failed = config["sq_base"] + regs.DESCRIPTOR_BYTES * self.engine.queues[queue].sq_tail
        p.err(failed, failed + regs.DESCRIPTOR_BYTES, RESP_SLVERR)
        self.ring_doorbells({queue: jobs[2:]})
        p.csr_poll(self.error_register(queue), 1 << queue % 32, EVENT_CYCLES)
        return self.engine.jobs[known : known + 2], sources, entries

    def abort_in_error(self, queue):
        p = self.program
        _, sources, entries = self.stop_after_fetch(
            queue, f"queue {queue} aborted in its error state while its fetched jobs read their sources")
        p.emit("wait", ISSUE_WAIT)
        ctrl = p.csr_r(queue_register(queue, regs.Q_CTRL), 0)
        p.csr_w(queue_register(queue, regs.Q_CTRL), ctrl | regs.Q_CTRL_ABORT)
        # the fetched jobs still wait for their sources, so the abort is not done yet
        p.emit("outstanding", *(f"{word:x}" for word in sources))
        p.emit("csr_r", f"{queue_register(queue, regs.Q_CTRL):x}", f"{regs.Q_CTRL_ABORT:x}", f"{regs.Q_CTRL_ABORT:x}")
        p.csr_poll(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ABORT | regs.Q_CTRL_ENABLE, EVENT_CYCLES)
        p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ABORTING, EVENT_CYCLES)
        # a queue in its error state writes no completion, the abort's included
        self.finish_stop(queue, entries, sources)

    def run_to_end(self, queue):
        p = self.program
        fetched, sources, entries = self.stop_after_fetch(
            queue, f"queue {queue} stopped while its fetched jobs read their sources, which run to their end")
        p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE, EVENT_CYCLES)
        # the model cannot tell the read that failed from the one before it, the interface can
        for job in fetched:
            position = 0
            for address, length in job.dst.segments:
                p.emit("check", f"{address:x}", job.output[position : position + length].hex())
                position += length
        self.finish_stop(queue, entries, sources)

    def reset_in_error(self, queues):
        p = self.program
        first = queues[0]
        tenant = self.queue_config[first]["tenant"]
        if sorted(queues) != sorted(q for q, config in self.queue_config.items() if config["tenant"] == tenant):
            raise CaseError(f"the reset queues must be every queue of tenant {tenant}")
        p.comment(f"tenant {tenant} reset while queue {first} is in its error state and its other queues meet payload errors")
        batch = {}
        errors = {"read_error": 0.3, "write_error": 0.3, "sgl_read_error": 0.2}
        for queue in queues[1:]:
            group = {"modes": ["ecb", "cbc", "ctr", "xts"], "length": [256, 2048], "src_sgl": 0.3, "dst_sgl": 0.3,
                     "errors": errors, "cycle_errors": True}
            batch[queue] = [self.make_job(group, queue) for _ in range(6)]
            for job in batch[queue]:
                for low, length in self.read_ranges[job.cookie]:
                    if length:
                        p.emit("lat_range", f"{low:x}", f"{low + length:x}", SLOW_SOURCE_CYCLES // 2, SLOW_SOURCE_CYCLES, 10, 60)
        self.ring_doorbells(batch)
        fetched, _, _ = self.stop_after_fetch(first, f"queue {first} stopped after two fetched jobs")
        batch[first] = [job.descriptor for job in fetched]
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_POP)
        self.tenant_reset_during(batch, {"treset": tenant, "treset_wait": 20, "treset_outstanding": True})
        p.csr_r(self.error_register(first))
        self.run_jobs({queue: [self.make_job({"modes": ["ecb", "ctr"], "length": [16, 512]}, queue) for _ in range(2)] for queue in queues})


if __name__ == "__main__":
    sys.exit(main(generator=StopMidway, description="Write the program of the stop in the middle of an error case."))
