import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import queue_register, tenant_register

RING_REGION = 0x8_0000_0000
ROUND_STRIDE = 0x40_0000
CQ_OFFSET = 0x20_0000
EXTRA_JOBS = 3
EVENT_WAIT = 30
HOLD_WAIT = 1000
BATCH_CYCLES = 20000
CYCLES_PER_JOB = 40
EVENT_CYCLES = 10000
TENANT_RESET_CYCLES = 3000


class RingWrap(Generator):
    """Rounds of jobs that wrap the submission and completion rings of a size at least once, with
    doorbells written out of range: SQ_TAIL and CQ_HEAD carry a multiple of the ring size and set bits
    above the field, and a CQ_HEAD one past CQ_TAIL holds the first jobs. In some rounds a disable or a
    reset of the queue's tenant lands while a batch crosses the end of a ring, and the queue then runs
    on from pointers of zero on the same rings."""

    def finish(self):
        options = self.case["ring_wrap"]
        queues = options["queues"]
        tenants = {self.queue_config[queue]["tenant"] for queue in queues}
        if len(tenants) != len(queues):
            raise CaseError("each queue of the rounds needs a tenant of its own")
        for number, entry in enumerate(options["rounds"]):
            sq_log2, cq_log2, event = entry[:3]
            count = entry[3] if len(entry) > 3 else None
            self.run_round(number, queues[number % len(queues)], sq_log2, cq_log2, event, count)
        super().finish()

    def junk(self):
        return self.rng.getrandbits(16) << 16

    def out_of_range(self, value, size):
        """The value plus a multiple of the size that still fits the field, with bits above it set."""
        multiples = (0x10000 - value - 1) // size
        return value + size * self.rng.randint(0, multiples) | self.junk()

    def run_round(self, number, queue, sq_log2, cq_log2, event, count=None):
        p = self.program
        config = self.queue_config[queue]
        p.comment(f"round {number}: queue {queue}, SQ of {1 << sq_log2}, CQ of {1 << cq_log2}, {event or 'no event'}")
        if self.engine.queues[queue].enabled:
            p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED, EVENT_CYCLES)
        config["sq_base"] = RING_REGION + ROUND_STRIDE * number
        config["cq_base"] = config["sq_base"] + CQ_OFFSET
        config["sq_size"], config["cq_size"] = 1 << sq_log2, 1 << cq_log2
        self.cq_ranges.append((config["cq_base"], 16 << cq_log2))
        p.csr_w(queue_register(queue, regs.Q_SQ_BASE_LO), config["sq_base"] & 0xFFFFFFFF)
        p.csr_w(queue_register(queue, regs.Q_SQ_BASE_HI), config["sq_base"] >> 32)
        p.csr_w(queue_register(queue, regs.Q_CQ_BASE_LO), config["cq_base"] & 0xFFFFFFFF)
        p.csr_w(queue_register(queue, regs.Q_CQ_BASE_HI), config["cq_base"] >> 32)
        p.csr_w(queue_register(queue, regs.Q_RING_SIZE), sq_log2 | cq_log2 << 8 | self.junk())
        p.csr_r(queue_register(queue, regs.Q_RING_SIZE))
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)

        # a doorbell at the head, written out of range, fetches nothing
        size = config["sq_size"]
        p.csr_w(queue_register(queue, regs.Q_SQ_TAIL), self.out_of_range(0, size))
        p.csr_r(queue_register(queue, regs.Q_SQ_TAIL))

        room = min(config["sq_size"], config["cq_size"]) - 1
        # a round given a count runs that many jobs, too few to wrap a large ring
        total = count if count is not None else max(config["sq_size"], config["cq_size"]) + EXTRA_JOBS
        group = {"modes": ["ecb", "ctr"], "lengths": self.case["ring_wrap"].get("lengths", [0, 0, 0, 16])}
        # a CQ_HEAD written out of range one past CQ_TAIL leaves the ring full, so no completion is
        # written until CQ_HEAD is written back
        held = min(room, 3)
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), self.out_of_range(1 % config["cq_size"], config["cq_size"]))
        p.csr_r(queue_register(queue, regs.Q_CQ_HEAD))
        self.ring(queue, [self.make_job(group, queue) for _ in range(held)])
        p.emit("wait", HOLD_WAIT)
        p.csr_r(queue_register(queue, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), self.out_of_range(0, config["cq_size"]))
        self.take_entries(queue, held)
        done = held
        crossed = False
        while done < total:
            count = min(room, total - done)
            state = self.engine.queues[queue]
            crossing = state.sq_tail + count >= config["sq_size"] or state.cq_tail + count >= config["cq_size"]
            jobs = [self.make_job(group, queue) for _ in range(count)]
            self.ring(queue, jobs)
            if event and crossing and not crossed and done:
                crossed = True
                self.stop(queue, event, count)
            else:
                self.take_entries(queue, count)
            done += count

    def ring(self, queue, jobs):
        p = self.program
        config = self.queue_config[queue]
        tail = self.engine.queues[queue].sq_tail
        for job in jobs:
            p.mem(config["sq_base"] + regs.DESCRIPTOR_BYTES * tail, job.encode())
            tail = (tail + 1) % config["sq_size"]
        p.csr_w(queue_register(queue, regs.Q_SQ_TAIL), self.out_of_range(tail, config["sq_size"]))
        p.csr_r(queue_register(queue, regs.Q_SQ_TAIL))

    def take_entries(self, queue, count):
        p = self.program
        config = self.queue_config[queue]
        tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, BATCH_CYCLES + CYCLES_PER_JOB * count)
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), self.out_of_range(tail, config["cq_size"]))
        p.csr_r(queue_register(queue, regs.Q_CQ_HEAD))
        self.engine.quiesce()

    def stop(self, queue, event, count):
        p = self.program
        if event == "disable":
            # the batch is fetched, so the disable stops no descriptor the model has run
            p.csr_poll(queue_register(queue, regs.Q_SQ_HEAD), 0xFFFF, BATCH_CYCLES + CYCLES_PER_JOB * count)
            # the fetched jobs run to their end and write their completions across the wrap
            p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
            p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE | regs.Q_STATUS_ENABLED,
                       BATCH_CYCLES + CYCLES_PER_JOB * count)
            self.take_entries(queue, 0)
        elif event == "treset":
            p.emit("wait", EVENT_WAIT)
            tenant = self.queue_config[queue]["tenant"]
            p.csr_w(tenant_register(tenant, regs.T_RESET), 1)
            p.csr_poll(tenant_register(tenant, regs.T_RESET), 0x1, TENANT_RESET_CYCLES)
            p.csr_r(regs.REG_TRESET_DONE)
            p.csr_w(regs.REG_TRESET_DONE, 1 << tenant)
            p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
            self.engine.quiesce()
        else:
            raise CaseError(f"unknown event {event}")
        for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD, regs.Q_CQ_TAIL):
            p.csr_r(queue_register(queue, offset))
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_SQ_TAIL, regs.Q_CQ_HEAD, regs.Q_CQ_TAIL):
            p.csr_r(queue_register(queue, offset))


if __name__ == "__main__":
    sys.exit(main(generator=RingWrap, description="Write the program of the ring wrap case."))
