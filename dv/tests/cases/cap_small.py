import sys

from vbmodel import interface as regs
from vbmodel.generate import Generator, main
from vbmodel.interface import tenant_register

FIRST_JOBS = 3
JOB_CYCLES = 10000
# XTS of 544 bytes and CTR of 624 bytes, each more than two 256-byte chunks
SMALL_CAP_JOBS = (("xts", 544), ("ctr", 624), ("xts", 544))


class CapSmall(Generator):
    """One queue runs three jobs under CAP_BUF_BYTES of 512, then software lowers the cap below two
    slots and posts three more. With no slot held the cap blocks nothing, so they must complete."""

    def finish(self):
        p = self.program
        table = self.case["cap_small"]
        queue, cap = table["queue"], table["cap"]
        tenant = self.queue_config[queue]["tenant"]

        p.comment(f"queue {queue}: three jobs under the first cap")
        self.run_jobs(queue, [self.make_job({"modes": ["ecb", "ctr", "xts"], "length": [16, 1024]}, queue)
                              for _ in range(FIRST_JOBS)])

        p.comment(f"CAP_BUF_BYTES of tenant {tenant} lowered to {cap} with nothing held")
        p.csr_w(tenant_register(tenant, regs.T_CAP_BUF_BYTES), cap)
        p.csr_r(tenant_register(tenant, regs.T_CAP_BUF_BYTES))
        self.run_jobs(queue, [self.make_job({"modes": [mode], "lengths": [length]}, queue)
                              for mode, length in SMALL_CAP_JOBS])
        super().finish()

    def run_jobs(self, queue, jobs):
        self.run_batch({queue: jobs}, JOB_CYCLES)
        self.engine.quiesce()


if __name__ == "__main__":
    sys.exit(main(generator=CapSmall, description="Write the program of a small buffer cap case."))
