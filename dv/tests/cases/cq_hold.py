import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main, pick_range
from vbmodel.interface import queue_register
from vbmodel.memory import RESP_SLVERR

HELD_JOBS = 8
OTHER_JOBS = 6
FAILED_DESCRIPTOR = 3
SETTLE_CYCLES = 300
JOB_CYCLES = 20000
LAND_CYCLES = 200
LOG_ENTRY_MASK = 0xFFFF
SPREAD_FIRST = 20
SPREAD_STEP = 60
EXTRA_LOG_READS = 3
VARIANTS = ("treset", "desc_error", "cmpl_error")


class CqHold(Generator):
    """Queue B holds its CQ_HEAD while its completions fill a ring of four entries. Queue A of another
    tenant then has its work dropped by a tenant reset, a descriptor read error or a completion write
    error, and only after that does B's software take its entries. Every entry of B is checked as it
    is written against CQ_TAIL and CQ_HEAD."""

    def finish(self):
        p = self.program
        hold = self.case["cq_hold"]
        variant = hold["variant"]
        if variant not in VARIANTS:
            raise CaseError(f"unknown variant {variant}")
        first, second = hold["queue_a"], hold["queue_b"]
        config_a, config_b = self.queue_config[first], self.queue_config[second]
        if config_a["tenant"] == config_b["tenant"]:
            raise CaseError("queues A and B need tenants of their own")
        group = {"modes": ["ecb"], "lengths": [16]}
        delay = pick_range(self.rng, hold.get("wait", [20, 200]))

        p.comment(f"queue {second} fills its ring of {config_b['cq_size']} with CQ_HEAD held")
        p.emit("cq_guard", second, f"{config_b['cq_base']:x}", config_b["cq_size"])
        self.ring_doorbells({second: [self.make_job(group, second) for _ in range(HELD_JOBS)]})
        if not self.engine.queues[second].pending:
            raise CaseError(f"queue {second} has no completion waiting for room")
        p.csr_poll(queue_register(second, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", SETTLE_CYCLES)

        p.comment(f"queue {first}: {variant} {delay} cycles after its doorbell")
        if variant == "desc_error":
            address = config_a["sq_base"] + regs.DESCRIPTOR_BYTES * FAILED_DESCRIPTOR
            p.emit("lat_range", f"{config_a['sq_base']:x}", f"{config_a['sq_base'] + 64 * config_a['sq_size']:x}",
                   delay, delay, delay, delay)
            p.err(address, address + regs.DESCRIPTOR_BYTES, RESP_SLVERR)
        if variant == "cmpl_error":
            address = config_a["cq_base"]
            p.emit("lat_range", f"{config_a['cq_base']:x}", f"{config_a['cq_base'] + 16 * config_a['cq_size']:x}",
                   delay, delay, delay, delay)
            p.err(address, address + regs.COMPLETION_BYTES, RESP_SLVERR)
        batch = {first: [self.make_job(group, first) for _ in range(OTHER_JOBS)]}
        # the jobs of A end one after another, so some end after the event and are dropped
        for index, job in enumerate(batch[first]):
            latency = SPREAD_FIRST + SPREAD_STEP * index
            for low, length in self.read_ranges[job.cookie]:
                p.emit("lat_range", f"{low:x}", f"{low + length:x}", latency, latency, latency, latency)
        self.ring_doorbells(batch)
        if variant == "treset":
            self.tenant_reset_during(batch, {"treset": config_a["tenant"], "treset_wait": delay})
        else:
            p.csr_poll(regs.REG_QUEUE_ERROR_LO if first < 32 else regs.REG_QUEUE_ERROR_HI, 1 << first % 32, JOB_CYCLES)
            p.csr_poll(queue_register(first, regs.Q_STATUS), regs.Q_STATUS_IDLE, JOB_CYCLES)
            entry = p.csr_r(regs.REG_LOG_POP) & LOG_ENTRY_MASK
            if variant == "cmpl_error":
                # the memory fails whole beats, and a completion burst of A issued before the error
                # response returns may fail too, so up to three more entries of the same code and
                # queue may follow the first
                for _ in range(EXTRA_LOG_READS):
                    p.emit("csr_r", f"{regs.REG_LOG_POP:x}", "0", f"{~entry & LOG_ENTRY_MASK:x}")

        p.comment(f"queue {second} takes its entries")
        while True:
            self.take_entries(second)
            if not self.engine.queues[second].pending:
                break
        self.take_entries(second)
        super().finish()

    def take_entries(self, queue):
        # entries are given back once their writes have landed, as software reading them by their
        # phase would, because CQ_TAIL moves when a write is issued
        p = self.program
        tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", LAND_CYCLES)
        self.engine.quiesce()
        p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)


if __name__ == "__main__":
    sys.exit(main(generator=CqHold, description="Write the program of a held completion ring case."))
