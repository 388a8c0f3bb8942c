import sys

from vbmodel import interface as regs
from vbmodel.generate import LATENCY_LIMIT_CYCLES, CaseError, Generator, main, pick_range
from vbmodel.interface import queue_register
from vbmodel.memory import BEAT_BYTES, PAGE_BYTES

VARIANTS = ("gap", "pair", "page")
FILL_WAIT_CYCLES = 4500
DRAIN_CYCLES = 400000
PAIR_CYCLES = 20000


class IsolationIdle(Generator):
    """Queues of many tenants are rung once with rings deep enough to stay full for the whole run,
    and the probe queue then posts GCM jobs one sample after another. Every probe job is timed from
    its doorbell to its completion entry, and every busy queue must still have its last source byte
    to read when each of them completes."""

    page_offset = None

    def finish(self):
        p = self.program
        idle = self.case["idle"]
        variant = idle["variant"]
        if variant not in VARIANTS:
            raise CaseError(f"unknown variant {variant}")
        probe = idle["probe"]
        name = idle["name"]
        busy_group = idle["busy"]
        probe_group = dict(idle["job"])
        busy_queues = [queue for queue in sorted(self.queue_config) if queue != probe]
        per_job = 2 if variant == "pair" else 1
        config = self.queue_config[probe]
        if min(config["sq_size"], config["cq_size"]) <= per_job:
            raise CaseError(f"the rings of queue {probe} cannot hold {per_job} jobs")

        p.comment(f"{len(busy_queues)} queues filled")
        batch = {}
        for queue in busy_queues:
            queue_config = self.queue_config[queue]
            count = min(queue_config["sq_size"], queue_config["cq_size"]) - 1
            count = min(count, idle.get("busy_count", count))
            batch[queue] = [self.make_job(busy_group, queue) for _ in range(count)]
        for queue, jobs in batch.items():
            last = jobs[-1]
            p.emit("busy", f"{last.src + last.src_stream_length() - 1:x}")
        p.emit("busy_keep")
        self.ring_doorbells(batch)
        p.emit("wait", FILL_WAIT_CYCLES)

        for sample in range(idle["samples"]):
            if sample:
                if variant == "gap":
                    wait = pick_range(self.rng, idle["gap"])
                elif variant == "pair":
                    wait = pick_range(self.rng, idle["idle"])
                else:
                    wait = idle["idle"]
                p.emit("wait", wait)
            p.comment(f"sample {sample} on queue {probe}")
            state = self.engine.queues[probe]
            entry = config["cq_base"] + 16 * state.cq_tail
            jobs = [self.make_job(probe_group, probe) for _ in range(per_job)]
            self.ring_doorbells({probe: jobs})
            p.emit("latency", f"{name}_{sample}", f"{entry:x}", idle.get("limit", LATENCY_LIMIT_CYCLES))
            if per_job > 1:
                # the queue is idle again only once the second job has completed
                p.csr_poll(queue_register(probe, regs.Q_CQ_TAIL), 0xFFFF, PAIR_CYCLES)
            p.csr_w(queue_register(probe, regs.Q_CQ_HEAD), self.engine.queues[probe].cq_tail)

        p.comment("the filled queues drain")
        for queue in busy_queues:
            tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, DRAIN_CYCLES)
            p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        super().finish()

    def make_job(self, group, queue):
        self.page_offset = group.get("src_page_offset")
        try:
            return super().make_job(group, queue)
        finally:
            self.page_offset = None

    def take(self, length, group, base=None):
        # the first buffer of a job is its source, placed that many bytes before a page boundary
        offset, self.page_offset = self.page_offset, None
        if offset is None:
            return super().take(length, group, base)
        if not 0 < offset < length:
            raise CaseError(f"a source of {length} bytes cannot start {offset} bytes before a page")
        allocator = self.region(base)
        pool = self.rng.randrange(len(allocator.next))
        boundary = (allocator.next[pool] + offset + PAGE_BYTES - 1) // PAGE_BYTES * PAGE_BYTES
        start = boundary - offset
        end = start + length
        allocator.next[pool] = (end + BEAT_BYTES - 1) // BEAT_BYTES * BEAT_BYTES + BEAT_BYTES
        return start


if __name__ == "__main__":
    sys.exit(main(generator=IsolationIdle, description="Write the program of an idle queue isolation case."))
