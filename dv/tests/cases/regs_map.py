import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import NUM_TENANTS, queue_register, tenant_register

JOB_CYCLES = 20000
SMALL_JOBS = {"modes": ["ecb", "ctr"], "length": [16, 64]}
RW_STAR = (
    regs.Q_SQ_BASE_LO,
    regs.Q_SQ_BASE_HI,
    regs.Q_CQ_BASE_LO,
    regs.Q_CQ_BASE_HI,
    regs.Q_RING_SIZE,
    regs.Q_TENANT,
)
GLOBAL_READ_ONLY = (
    regs.REG_ID,
    regs.REG_PARAMS,
    regs.REG_STATUS,
    regs.REG_LOG_STATUS,
    regs.REG_LOG_POP,
    regs.REG_QUEUE_ERROR_LO,
    regs.REG_QUEUE_ERROR_HI,
    regs.REG_INLINE_STATUS,
)


class RegsMap(Generator):
    """Reset values of every tenant register, the holes and aliases of the host map, writes to
    read-only registers, byte strobes on RW and RW1C registers, and configuration writes that are
    dropped and logged, with the register offset in the log entry."""

    def setup(self):
        p = self.program
        p.comment("tenant registers at reset, before any setup write")
        for tenant in range(NUM_TENANTS):
            for offset in regs.TENANT_REGISTERS:
                p.csr_r(tenant_register(tenant, offset))
        super().setup()

    def finish(self):
        table = self.case["regs_map"]
        self.holes()
        self.aliases(table["queue"])
        self.read_only(table["queue"])
        self.strobes(table["reset_tenants"])
        self.dropped(table["queue"], table["ring_queue"])
        super().finish()

    def holes(self):
        p = self.program
        p.comment("offsets that hold no register answer SLVERR with data zero")
        last_queue = self.num_queues - 1
        addresses = [0x34, 0x38, 0x3C, 0x40, 0x100, 0x800, 0xFFC]
        for queue in (0, last_queue):
            addresses.append(queue_register(queue, 0x3C))
        for tenant in (0, NUM_TENANTS - 1):
            addresses.append(tenant_register(tenant, 0x1C))
        addresses += [queue_register(self.num_queues, 0), 0x2000, 0x2FFC, tenant_register(NUM_TENANTS, 0)]
        addresses += [0x4000, 0x7FFC, 0x8000, 0xC010, 0xF000, 0xFFFC]
        for address in addresses:
            if p.csr_r_resp(address) != 0 or self.engine.read_host(address)[2] == 0:
                raise CaseError(f"host address {address:#x} is inside the map")

    def aliases(self, queue):
        p = self.program
        p.comment("writes outside the map whose low bits name a writable register change nothing")
        targets = [
            regs.REG_IRQ_ENABLE,
            regs.REG_INLINE_CFG,
            queue_register(queue, regs.Q_WEIGHT),
            queue_register(queue, regs.Q_IRQ_COAL),
            tenant_register(0, regs.T_WEIGHT),
            tenant_register(0, regs.T_CAP_CACHE),
            tenant_register(NUM_TENANTS - 1, regs.T_CAP_JOBS),
        ]
        writes = []
        for target in targets:
            writes += [target | 0x4000, target | 0x8000, target | 0xC000]
        for offset in (regs.Q_WEIGHT, regs.Q_IRQ_COAL, regs.Q_CQ_HEAD):
            writes.append(queue_register(self.num_queues + queue, offset))
            writes.append(queue_register(queue, offset) + 0x1000)
        for offset in (regs.T_WEIGHT, regs.T_CAP_CACHE, regs.T_RESET):
            writes.append(tenant_register(NUM_TENANTS, offset))
            writes.append(tenant_register(2 * NUM_TENANTS - 1, offset))
        writes += [queue_register(queue, 0x3C), tenant_register(0, 0x1C)]
        for address in writes:
            if self.engine.read_host(address)[2] == 0:
                raise CaseError(f"host address {address:#x} is inside the map")
            p.csr_w_resp(address, 0xFFFFFFFF)
        for target in targets:
            p.csr_r(target)
        for offset in (regs.Q_WEIGHT, regs.Q_IRQ_COAL, regs.Q_CQ_HEAD, regs.Q_STATUS):
            p.csr_r(queue_register(queue, offset))
        for tenant in (0, NUM_TENANTS - 1):
            for offset in regs.TENANT_REGISTERS:
                p.csr_r(tenant_register(tenant, offset))
        p.csr_r(regs.REG_TRESET_DONE)
        p.csr_r(regs.REG_IRQ_STATUS)

    def read_only(self, queue):
        p = self.program
        p.comment("the log holds two entries, then read-only registers are written")
        p.csr_w(queue_register(queue, regs.Q_TENANT), 0xF)
        p.csr_w(queue_register(queue, regs.Q_CQ_BASE_LO), 0xFFFFFFFF)
        for address in GLOBAL_READ_ONLY:
            p.csr_w_resp(address, 0xFFFFFFFF)
        p.csr_w(regs.REG_CTRL, 0xFFFFFFFF)
        p.csr_r(regs.REG_CTRL)
        p.csr_w(regs.REG_CTRL, 1)
        for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_CQ_TAIL):
            p.csr_w_resp(queue_register(queue, offset), 0xFFFFFFFF)
        for address in GLOBAL_READ_ONLY:
            if address not in (regs.REG_LOG_STATUS, regs.REG_LOG_POP):
                p.csr_r(address)
        for offset in (regs.Q_STATUS, regs.Q_SQ_HEAD, regs.Q_CQ_TAIL):
            p.csr_r(queue_register(queue, offset))
        p.comment("LOG_STATUS still counts both entries, and the pops return them in order")
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        p.comment("an overflow bit stays set through writes of LOG_STATUS until it is read")
        for _ in range(regs.LOG_ENTRIES + 2):
            p.csr_w(queue_register(queue, regs.Q_RING_SIZE), 0x101)
        p.csr_w_resp(regs.REG_LOG_STATUS, 0)
        p.csr_w_resp(regs.REG_LOG_STATUS, 0xFFFFFFFF)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(regs.LOG_ENTRIES + 1):
            p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_LOG_STATUS)
        p.csr_w(regs.REG_IRQ_STATUS, 0x1F)

    def strobes(self, tenants):
        p = self.program
        p.comment("byte strobes on RW registers")
        p.csr_w_resp(regs.REG_INLINE_CFG, 0xFFFFFFFF, 0x4)
        p.csr_r(regs.REG_INLINE_CFG)
        p.csr_w_resp(regs.REG_INLINE_CFG, 0x00000005, 0x3)
        p.csr_r(regs.REG_INLINE_CFG)
        p.csr_w(regs.REG_INLINE_CFG, 0)
        tenant = tenants[0]
        reset_value = self.engine.read_host(tenant_register(tenant, regs.T_CAP_BUF_BYTES))[0]
        p.csr_w_resp(tenant_register(tenant, regs.T_CAP_BUF_BYTES), 0xFFFFFFFF, 0x4)
        p.csr_r(tenant_register(tenant, regs.T_CAP_BUF_BYTES))
        p.csr_w_resp(tenant_register(tenant, regs.T_CAP_BUF_BYTES), 0x12345678, 0x2)
        p.csr_r(tenant_register(tenant, regs.T_CAP_BUF_BYTES))
        p.csr_w(tenant_register(tenant, regs.T_CAP_BUF_BYTES), reset_value)
        p.csr_r(tenant_register(tenant, regs.T_CAP_BUF_BYTES))
        p.comment("RESET starts nothing without its byte or its bit")
        p.csr_w_resp(tenant_register(tenant, regs.T_RESET), 0xFFFFFFFF, 0xE)
        p.csr_w(tenant_register(tenant, regs.T_RESET), 0xFFFFFFFE)
        p.csr_r(tenant_register(tenant, regs.T_RESET))
        p.csr_r(regs.REG_TRESET_DONE)
        p.comment(f"resets of tenants {tenants}, which have no queue, then RW1C under byte strobes")
        for number in tenants:
            p.csr_w(tenant_register(number, regs.T_RESET), 1)
            p.csr_poll(tenant_register(number, regs.T_RESET), 0x1, 3000)
        p.csr_r(regs.REG_TRESET_DONE)
        p.csr_r(regs.REG_IRQ_STATUS)
        for data, strobe in ((0xFFFFFFFF, 0xC), (0, 0xF), (0xFFFF, 0x2), (0xFFFF, 0x1)):
            p.csr_w_resp(regs.REG_TRESET_DONE, data, strobe)
            p.csr_r(regs.REG_TRESET_DONE)
        for data, strobe in ((0xFFFFFFFF, 0xE), (regs.IRQ_TENANT_RESET_DONE, 0x1)):
            p.csr_w_resp(regs.REG_IRQ_STATUS, data, strobe)
            p.csr_r(regs.REG_IRQ_STATUS)

    def dropped(self, queue, ring_queue):
        p = self.program
        p.comment(f"each RW* register of enabled queue {queue} is dropped and logged with its offset")
        values = {offset: self.engine.read_host(queue_register(queue, offset))[0] for offset in RW_STAR}
        for offset in RW_STAR:
            p.csr_w(queue_register(queue, offset), values[offset] ^ 0x0F0F0F00)
        for offset in RW_STAR:
            p.csr_r(queue_register(queue, offset))
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in RW_STAR:
            p.csr_r(regs.REG_LOG_POP)
        p.comment("WEIGHT, IRQ_COAL and CTRL with its reserved bits take writes to an enabled queue without a log entry")
        p.csr_w(queue_register(queue, regs.Q_WEIGHT), 0x1FF)
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 0xABCD1234)
        p.csr_w(queue_register(queue, regs.Q_CTRL), 0xFFFFFFFF & ~regs.Q_CTRL_ABORT)
        for offset in (regs.Q_WEIGHT, regs.Q_IRQ_COAL, regs.Q_CTRL):
            p.csr_r(queue_register(queue, offset))
        p.csr_w(queue_register(queue, regs.Q_IRQ_COAL), 0)
        p.csr_w(queue_register(queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        p.csr_w(queue_register(queue, regs.Q_WEIGHT), 1)
        p.csr_r(regs.REG_LOG_STATUS)

        p.comment(f"queue {ring_queue} disabled while a done job waits for ring space")
        config = self.queue_config[ring_queue]
        room = config["cq_size"] - 1
        if config["sq_size"] <= room + 1:
            raise CaseError(f"queue {ring_queue} needs a submission ring of more than {room + 1} entries")
        self.ring_doorbells({ring_queue: [self.make_job(SMALL_JOBS, ring_queue) for _ in range(room + 1)]})
        p.csr_poll(queue_register(ring_queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.emit("wait", 2000)
        p.csr_w(queue_register(ring_queue, regs.Q_CTRL), 0)
        p.csr_r(queue_register(ring_queue, regs.Q_STATUS))
        p.csr_r(regs.REG_STATUS)
        p.comment("RW* writes and an enable are dropped and logged while the queue is not idle")
        values = {offset: self.engine.read_host(queue_register(ring_queue, offset))[0] for offset in RW_STAR}
        for offset in RW_STAR:
            p.csr_w(queue_register(ring_queue, offset), values[offset] ^ 0x0F0F0F00)
        p.csr_w(queue_register(ring_queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        for offset in RW_STAR + (regs.Q_CTRL, regs.Q_STATUS):
            p.csr_r(queue_register(ring_queue, offset))
        p.csr_r(regs.REG_LOG_STATUS)
        for _ in range(len(RW_STAR) + 1):
            p.csr_r(regs.REG_LOG_POP)
        p.csr_r(regs.REG_IRQ_STATUS)
        p.csr_w(regs.REG_IRQ_STATUS, 0x1F)
        p.comment("room in the ring, then the queue is idle and takes the same writes")
        tail = p.csr_r(queue_register(ring_queue, regs.Q_CQ_TAIL))
        p.csr_w(queue_register(ring_queue, regs.Q_CQ_HEAD), tail)
        p.csr_poll(queue_register(ring_queue, regs.Q_STATUS), regs.Q_STATUS_IDLE, JOB_CYCLES)
        self.engine.quiesce()
        p.csr_w(queue_register(ring_queue, regs.Q_CQ_BASE_LO), (values[regs.Q_CQ_BASE_LO] + 0x1000) | 0xFF)
        p.csr_r(queue_register(ring_queue, regs.Q_CQ_BASE_LO))
        p.csr_w(queue_register(ring_queue, regs.Q_CQ_BASE_LO), values[regs.Q_CQ_BASE_LO])
        p.csr_w(queue_register(ring_queue, regs.Q_CTRL), regs.Q_CTRL_ENABLE)
        p.csr_r(queue_register(ring_queue, regs.Q_STATUS))
        p.csr_w(queue_register(ring_queue, regs.Q_CQ_HEAD), 0x13)
        p.csr_r(queue_register(ring_queue, regs.Q_CQ_HEAD))
        p.csr_w(queue_register(ring_queue, regs.Q_CQ_HEAD), 0)
        p.csr_r(regs.REG_LOG_STATUS)


if __name__ == "__main__":
    sys.exit(main(generator=RegsMap, description="Write the program of a host register map case."))
