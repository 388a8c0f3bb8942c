import sys

from vbmodel import interface as regs
from vbmodel.generate import CaseError, Generator, main
from vbmodel.interface import encode_sgl, queue_register
from vbmodel.memory import BEAT_BYTES, RESP_DECERR, RESP_SLVERR

JOB_CYCLES = 60000
SLV, DEC = RESP_SLVERR, RESP_DECERR


class BusPoints(Generator):
    """SLVERR and DECERR on every class of AXI access at chosen points of a job: the last byte, a later
    chunk, the GCM additional data and tag, the stolen XTS block, a later SGL table pair, a descriptor
    in the middle of a four-descriptor read and the last completion of a run. A read error must leave
    the destination from the failing beat on unwritten. An unused SGL entry and a zero-length one that
    point at failing memory must not be read."""

    def finish(self):
        p = self.program
        options = self.case["bus_points"]
        self.payload_queue = options["payload_queue"]
        descriptor_queue, completion_queue = options["descriptor_queue"], options["completion_queue"]
        self.kept = []
        jobs = self.payload_jobs()
        config = self.queue_config[self.payload_queue]
        room = min(config["sq_size"], config["cq_size"]) - 1
        if len(jobs) > room:
            raise CaseError(f"queue {self.payload_queue} needs a ring of more than {len(jobs)} entries")

        p.comment(f"descriptor 1 of queue {descriptor_queue} answers DECERR, in the read of descriptors 0 to 3")
        config = self.queue_config[descriptor_queue]
        failed = config["sq_base"] + regs.DESCRIPTOR_BYTES
        p.err(failed, failed + regs.DESCRIPTOR_BYTES, DEC)
        stopped = {descriptor_queue: [self.make_job({"modes": ["ctr"], "length": [16, 600]}, descriptor_queue) for _ in range(6)]}

        # the failing beat holds the last entry of the run and one never written, so exactly one
        # completion write fails and one entry is logged
        p.comment(f"completion 4 of queue {completion_queue}, the last of its run, answers DECERR")
        config = self.queue_config[completion_queue]
        failed = config["cq_base"] + 4 * regs.COMPLETION_BYTES
        p.err(failed, failed + regs.COMPLETION_BYTES, DEC)
        stopped[completion_queue] = [self.make_job({"modes": ["ecb"], "length": [16, 256]}, completion_queue) for _ in range(5)]

        self.ring_doorbells({self.payload_queue: jobs, **stopped})
        self.kept_lines = [f"expect {address + offset:x} {data[offset : offset + 256].hex()}"
                           for address, data in self.kept for offset in range(0, len(data), 256)]
        tail = p.csr_poll(queue_register(self.payload_queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
        p.csr_w(queue_register(self.payload_queue, regs.Q_CQ_HEAD), tail)
        for queue in stopped:
            register = regs.REG_QUEUE_ERROR_LO if queue < 32 else regs.REG_QUEUE_ERROR_HI
            p.csr_poll(register, 1 << queue % 32, JOB_CYCLES)
            p.csr_poll(queue_register(queue, regs.Q_STATUS), regs.Q_STATUS_IDLE, JOB_CYCLES)
        p.csr_poll(regs.REG_STATUS, 0x1, JOB_CYCLES)
        self.engine.quiesce()
        p.csr_r(regs.REG_LOG_STATUS)
        while self.engine.log:
            p.csr_r(regs.REG_LOG_POP)

        p.comment("the stopped queues recover on new rings")
        for queue in stopped:
            p.csr_w(queue_register(queue, regs.Q_CTRL), 0)
        self.restart_queues(list(stopped))
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        again = {queue: [self.make_job({"modes": ["ecb", "ctr"], "length": [16, 256]}, queue) for _ in range(2)] for queue in stopped}
        self.ring_doorbells(again)
        for queue in again:
            tail = p.csr_poll(queue_register(queue, regs.Q_CQ_TAIL), 0xFFFF, JOB_CYCLES)
            p.csr_w(queue_register(queue, regs.Q_CQ_HEAD), tail)
        self.engine.quiesce()
        for line in self.kept_lines:
            p.lines.append(line)
        super().finish()

    def payload_jobs(self):
        jobs = []

        def add(group, side=None, offset=None, response=None, table_entry=None):
            job = self.make_job({"keys": list(self.keys), **group}, self.payload_queue)
            if side is not None:
                failed = self.fail_stream(job, side, offset, response)
                if side == "src" and not job.dst_sgl:
                    self.keep_after(job, failed)
            if table_entry is not None:
                side, entry = table_entry
                table = job.src if side == "src" else job.dst
                count = job.src_count if side == "src" else job.dst_count
                if entry >= count:
                    raise CaseError(f"an SGL table of {count} entries has no entry {entry}")
                self.program.err(table + 16 * entry + 8, table + 16 * entry + 9, response)
            jobs.append(job)
            # a good job after every failed one
            jobs.append(self.make_job({"keys": list(self.keys), "modes": ["ctr"], "length": [1, 300]}, self.payload_queue))

        flat = {"decrypt": 0.0}
        add({**flat, "modes": ["cbc"], "lengths": [4096]}, "src", -1, SLV)
        add({**flat, "modes": ["cbc"], "lengths": [4096], "decrypt": 1.0}, "src", 2148, DEC)
        add({**flat, "modes": ["ecb"], "lengths": [4096]}, "dst", -1, DEC)
        add({**flat, "modes": ["ctr"], "lengths": [3001]}, "dst", 1500, SLV)
        add({**flat, "modes": ["ctr"], "lengths": [1000]}, "dst", 0, DEC)
        gcm = {"modes": ["gcm"], "lengths": [500], "aads": [40], "tags": [16]}
        add({**gcm, "decrypt": 1.0}, "src", -1, SLV)
        add({**gcm, "decrypt": 1.0}, "src", 0, DEC)
        add({**gcm, "decrypt": 0.0, "tags": [12]}, "dst", -1, SLV)
        add({**gcm, "decrypt": 0.0, "tags": [12]}, "dst", 500, DEC)
        add({"modes": ["xts"], "lengths": [1000], "units": [0], "decrypt": 0.0}, "src", 996, DEC)
        add({"modes": ["xts"], "lengths": [2048], "units": [1], "decrypt": 1.0}, "dst", 1100, SLV)

        # later table pairs and the last element
        sgl = {"modes": ["ctr", "cbc"], "lengths": [480], "sgl_sizes": [[48, 80]]}
        add({**sgl, "src_sgl": 1.0}, table_entry=("src", 4), response=SLV)
        add({**sgl, "dst_sgl": 1.0}, table_entry=("dst", 3), response=DEC)
        add({**sgl, "src_sgl": 1.0}, "src", -1, DEC)
        add({**sgl, "dst_sgl": 1.0}, "dst", -1, SLV)

        # failing memory that the job must not touch
        jobs.append(self.unused_entries(SLV))
        jobs.append(self.unused_entries(DEC))
        return jobs

    def fail_stream(self, job, side, offset, response):
        """An error on the byte at a stream offset of the job, negative from the end."""
        if side == "src":
            segments = [(address, length) for address, length in self.read_ranges[job.cookie] if length]
            if job.src_sgl:
                segments = segments[:-1]
        else:
            segments = [(address, length) for address, length in self.dst_ranges[job.cookie] if length]
        total = sum(length for _, length in segments)
        position = offset % total
        start = 0
        for address, length in segments:
            if position < length:
                self.program.err(address + position, address + position + 1, response)
                # stream offset of the first byte of the failing beat inside this segment
                beat = (address + position) & ~(BEAT_BYTES - 1)
                return start + max(beat, address) - address
            position -= length
            start += length

    def keep_after(self, job, failed):
        """After a read error the job writes nothing of its stream from the failed read on, so the
        destination keeps its old bytes from the failing beat on. The failed read starts at or
        before that beat, and the model leaves the whole destination of a failed job open."""
        shift = job.aad_length if job.mode == regs.Mode.GCM else 0
        first = max(failed - shift, 0)
        length = job.dst_stream_length()
        if first < length:
            kept = self.engine.memory.read(job.dst + first, length - first)
            self.kept.append((job.dst + first, kept))

    def unused_entries(self, response):
        """A source table of a used pair, a zero-length entry and a pair past the stream, with the
        zero-length entry and the unused pair pointing at failing memory."""
        p = self.program
        job = self.make_job({"keys": list(self.keys), "modes": ["ecb"], "lengths": [96]}, self.payload_queue)
        source = self.engine.memory.read(job.src, job.length)
        trap = self.allocator.take(BEAT_BYTES, align=64)
        p.err(trap, trap + BEAT_BYTES, response)
        first = self.allocator.take(64)
        second = self.allocator.take(32)
        p.mem(first, source[:64])
        p.mem(second, source[64:])
        entries = [(first, 64), (trap, 0), (second, 32), (trap + 8, 0), (trap, 16), (trap, 32)]
        table = self.allocator.take(16 * len(entries), align=64)
        p.mem(table, encode_sgl(entries))
        # the last pair is past the stream, and its beat fails too
        p.err(table + 64, table + 96, response)
        job.src_sgl = True
        job.src = table
        job.src_count = len(entries)
        self.read_ranges[job.cookie] = [(first, 64), (second, 32), (table, 64)]
        return job


if __name__ == "__main__":
    sys.exit(main(generator=BusPoints, description="Write the program of the bus error point case."))
