import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register

HELD_JOBS = 8
SETTLE_CYCLES = 100
JOB_CYCLES = 20000


class TresetCqFull(Generator):
    """A tenant whose queue has a full completion ring, with done jobs waiting for room that software
    never gives, is reset while a queue of another tenant keeps completing jobs."""

    def finish(self):
        p = self.program
        table = self.case["cq_full"]
        held, other = table["queue_reset"], table["queue_other"]
        config = self.queue_config[held]
        tenant = config["tenant"]
        if self.queue_config[other]["tenant"] == tenant:
            raise CaseError("the other queue needs a tenant of its own")

        group = {"modes": ["ecb", "cbc", "ctr", "xts"], "length": table.get("length", [16, 256])}
        room = min(self.queue_config[other]["sq_size"], self.queue_config[other]["cq_size"]) - 1
        p.comment(f"queue {held} fills its ring of {config['cq_size']}, which software never reads")
        self.ring_doorbells({held: [self.make_job({"modes": ["ecb"], "lengths": [16]}, held) for _ in range(HELD_JOBS)]})
        if not self.engine.queues[held].pending:
            raise CaseError(f"queue {held} has no completion waiting for room")
        p.csr_poll(queue_register(held, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", SETTLE_CYCLES)

        p.comment(f"queue {other} keeps completing jobs")
        jobs = [self.make_job(group, other) for _ in range(min(table.get("jobs", room), room))]
        self.ring_doorbells({other: jobs})
        self.tenant_reset_during({held: []}, {"treset": tenant, "treset_wait": table.get("wait", [50, 400])})

        # A queue is one stream, and each block of a CBC encryption waits for the one before it to
        # leave the pipe, so the batch gets the generator's budget per byte and not a fixed one.
        batch_bytes = sum(job.src_stream_length() + job.dst_stream_length() for job in jobs)
        cycles = JOB_CYCLES + self.cycles_per_byte * batch_bytes
        tail = p.csr_poll(queue_register(other, regs.Q_CQ_TAIL), 0xFFFF, cycles)
        p.csr_w(queue_register(other, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()


if __name__ == "__main__":
    sys.exit(main(generator=TresetCqFull, description="Write the program of the full ring tenant reset case."))
