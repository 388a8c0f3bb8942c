import dataclasses

from . import interface as regs
from .inline import BEAT_BYTES, INLINE_TENANT_SHIFT, InlinePort, Sector, sector_bytes
from .interface import Status, tenant_register

LBA_LIMIT = 1 << 64
STALL_CYCLES = (500, 3000)
STALL_GAP = (100, 1500)
DRAIN_CYCLES_PER_BEAT = 8
DRAIN_CYCLES = 20000
CUT_WAIT = 60
PAUSE_CYCLES = 5000
TENANT_RESET_CYCLES = 3000
RESET_WAIT = 40
RESET_CYCLES = 4
ERROR_KINDS = ("key_error", "early_last", "late_last", "key_early_last", "key_late_last")
KEY_ERROR_KINDS = ("empty", "other", "range")
INLINE_STATUS = 0x0030


def refuse(text):
    from .generate import CaseError

    raise CaseError(text)


class InlineStimulus:
    """Sectors of a case for the inline port, their expected output and the port's events."""

    def __init__(self, generator):
        self.generator = generator
        self.case = generator.case
        self.rng = generator.rng
        self.program = generator.program
        self.port = InlinePort(generator.engine)
        self.groups = {}
        for group in self.case.get("sectors", []):
            self.groups.setdefault(group.get("step", 0), []).append(group)
        self.lba_next = {}
        self.turns = {}

    @property
    def enabled(self):
        return "inline" in self.case or bool(self.groups)

    def steps(self):
        return sorted(self.groups)

    def config_value(self):
        table = self.case.get("inline", {})
        return table.get("weight", 1) & 0xFF | (table.get("tenant", 0) & 0xF) << INLINE_TENANT_SHIFT

    def setup(self):
        if not self.enabled:
            return
        p = self.program
        table = self.case.get("inline", {})
        p.comment("inline port")
        p.csr_w(regs.REG_INLINE_CFG, self.config_value())
        p.csr_r(regs.REG_INLINE_CFG)
        if "backpressure" in table:
            p.emit("inline_bp", *table["backpressure"])

    # sectors

    def in_turn(self, group, name, choices):
        key = (id(group), name)
        index = self.turns.get(key, 0)
        self.turns[key] = index + 1
        return choices[index % len(choices)]

    def own_slots(self):
        tenant = self.port.tenant
        return sorted(slot for slot, owner in self.generator.keys.items() if owner == tenant)

    def pick_lba(self, group):
        rng = self.rng
        if "lba_start" in group:
            lba = self.lba_next.get(id(group), group["lba_start"])
            self.lba_next[id(group)] = (lba + 1) % LBA_LIMIT
            return lba
        style = rng.random()
        if style < 0.2:
            return LBA_LIMIT - 1 - rng.randrange(4)
        if style < 0.3:
            return (1 << 32) - 2 + rng.randrange(4)
        if style < 0.4:
            return rng.randrange(16)
        return rng.getrandbits(64)

    def bad_slot(self, group):
        rng = self.rng
        generator = self.generator
        kinds = [kind for kind in group.get("key_errors", KEY_ERROR_KINDS) if kind in KEY_ERROR_KINDS]
        loaded = set(generator.key_values) | set(generator.keys)
        choices = {
            "empty": [slot for slot in range(generator.num_key_slots) if slot not in loaded],
            "other": [slot for slot, owner in generator.keys.items() if owner != self.port.tenant],
            "range": list(range(generator.num_key_slots, 1 << 10)),
        }
        kinds = [kind for kind in kinds if choices[kind]]
        if not kinds:
            refuse("no key slot gives a key error")
        return rng.choice(choices[self.in_turn(group, "key", kinds)])

    def make_sector(self, group):
        rng = self.rng
        size = rng.choice(group.get("sizes", [512, 4096]))
        decrypt = rng.random() < group.get("decrypt", 0.5)
        slots = [slot for slot in group.get("keys", self.own_slots()) if slot in self.own_slots()]
        error = None
        for kind, probability in group.get("errors", {}).items():
            if kind not in ERROR_KINDS:
                refuse(f"unknown inline error {kind}")
            if error is None and rng.random() < probability:
                error = kind
        if error in ("key_error", "key_early_last", "key_late_last") or not slots:
            slot = self.bad_slot(group)
        else:
            slot = rng.choice(slots)
        data_length = size
        if error in ("early_last", "key_early_last") and "early_beats" in group:
            beats = self.in_turn(group, "early_beats", group["early_beats"])
            if not 1 <= beats < size // BEAT_BYTES:
                refuse(f"an early TLAST on beat {beats} does not end a sector of {size} bytes early")
            data_length = BEAT_BYTES * beats
        elif error in ("early_last", "key_early_last"):
            data_length = BEAT_BYTES * rng.randint(1, size // BEAT_BYTES - 1)
        elif error in ("late_last", "key_late_last") and "late_beats" in group:
            beats = self.in_turn(group, "late_beats", group["late_beats"])
            if beats < 1:
                refuse("a late TLAST comes one beat or more past the sector")
            data_length = size + BEAT_BYTES * beats
        elif error in ("late_last", "key_late_last"):
            data_length = size + BEAT_BYTES * rng.randint(1, 4)
        sector = Sector(slot, self.pick_lba(group), decrypt, size == 4096, rng.randbytes(data_length))
        return sector

    def send(self, sector):
        self.program.emit(
            "inline_in",
            f"{sector.slot:x}",
            f"{sector.lba:x}",
            f"{int(sector.decrypt) | int(sector.sector_4k) << 1:x}",
            sector.data.hex(),
        )

    def expect(self, result, alternative=None):
        if alternative is None:
            self.program.emit("inline_out", f"{result.status:x}", result.data.hex())
        else:
            self.program.emit("inline_out_or", f"{result.status:x}", result.data.hex(), f"{alternative:x}")

    def idle(self, level=1):
        # INLINE_STATUS is read against the specification, the engine model has no inline state
        self.program.emit("csr_r", f"{INLINE_STATUS:x}", f"{level:x}", "1")

    def drain_cycles(self, sectors):
        return DRAIN_CYCLES + DRAIN_CYCLES_PER_BEAT * sum(len(sector.data) // BEAT_BYTES for sector in sectors)

    # steps

    def start(self, step, options):
        """Queue the sectors of a step before its doorbells. Returns what finish needs."""
        groups = self.groups.get(step, [])
        if not groups:
            return None
        p = self.program
        if "inline_tenant" in options:
            # the tenant changes only while the port holds no sector
            p.comment(f"port moves to tenant {options['inline_tenant']}")
            self.idle()
            value = self.generator.engine.inline_cfg & ~(0xF << INLINE_TENANT_SHIFT)
            p.csr_w(regs.REG_INLINE_CFG, value | options["inline_tenant"] << INLINE_TENANT_SHIFT)
        sectors = [self.make_sector(group) for group in groups for _ in range(group.get("count", 1))]
        if any(name in options for name in ("inline_free", "inline_treset", "inline_reset")):
            # the first sector is cut in the middle of its input, so it is a whole 4 KiB sector with a good key
            slot = options.get("inline_free", self.rng.choice(self.own_slots() or [0]))
            if slot not in self.own_slots():
                refuse(f"slot {slot} is not the port tenant's")
            sectors[0] = Sector(slot, sectors[0].lba, sectors[0].decrypt, True, self.rng.randbytes(4096))
            if "inline_cut_error" in options:
                sectors[0] = self.cut_error(sectors[0], options)
        p.comment(f"step {step}: {len(sectors)} inline sectors")
        if "inline_measure" in options:
            p.emit("inline_rate", options["inline_measure"], "start")
        if "fairness" in options:
            p.emit("inline_share", self.port.weight)
        if "inline_hold" in options:
            p.emit("inline_stall", options["inline_hold"])
        for sector in sectors:
            self.send(sector)
        if "inline_reset" in options:
            self.reset_during(sectors, options)
            return None
        if "inline_treset" in options:
            self.tenant_reset_during(sectors, options)
        elif "inline_free" in options:
            self.free_during(sectors, options)
        else:
            for sector in sectors:
                self.expect(self.port.run(sector))
        return sectors

    def finish(self, step, options, sectors):
        if sectors is None:
            return
        p = self.program
        for _ in range(options.get("inline_stalls", 0)):
            p.emit("wait", self.rng.randint(*STALL_GAP))
            p.emit("inline_stall", self.rng.randint(*options.get("inline_stall_cycles", STALL_CYCLES)))
        p.emit("inline_drain", self.drain_cycles(sectors))
        self.idle()
        if "inline_measure" in options:
            p.emit("inline_rate", options["inline_measure"], "stop")
        self.settle_free(options)

    def cut_error(self, sector, options):
        """The cut sector also carries a key or framing error, placed in its input after the cut."""
        error = options["inline_cut_error"]
        if "inline_treset" not in options or "inline_hold" in options:
            refuse("inline_cut_error needs inline_treset without inline_hold")
        beats = sector_bytes(True) // BEAT_BYTES
        if error == "key_error":
            return dataclasses.replace(sector, slot=self.bad_slot({}))
        if error == "early_last":
            # well past the beats the source can send before the pause
            length = BEAT_BYTES * self.rng.randint(beats - 28, beats - 1)
            return dataclasses.replace(sector, data=sector.data[:length])
        if error == "late_last":
            extra = self.rng.randbytes(BEAT_BYTES * self.rng.randint(1, 4))
            return dataclasses.replace(sector, data=sector.data + extra)
        refuse(f"unknown inline_cut_error {error}")

    def tenant_reset_during(self, sectors, options):
        """Reset the port's tenant while its first sector waits for the rest of its input, or, with
        inline_hold, while finished sectors wait for the output port."""
        p = self.program
        generator = self.generator
        tenant = self.port.tenant
        if any(config["tenant"] == tenant for config in generator.queue_config.values()):
            refuse("the port's tenant has queues, which a tenant reset would need to restart")
        held = "inline_hold" in options
        for index, sector in enumerate(sectors):
            result = self.port.run(sector)
            if held:
                self.expect(result, Status.ABORTED)
            elif index == 0:
                # its output cannot start before its last input beat, so the reset always aborts it
                self.expect(type(result)(Status.ABORTED, bytes(sector.size)))
            else:
                self.expect(result)
        p.emit("wait", options.get("inline_treset_wait", CUT_WAIT))
        if not held:
            p.emit("inline_pause", PAUSE_CYCLES)
        p.comment(f"reset of tenant {tenant}, the port's tenant")
        p.csr_w(tenant_register(tenant, regs.T_RESET), 1)
        p.csr_poll(tenant_register(tenant, regs.T_RESET), 0x1, TENANT_RESET_CYCLES)
        p.csr_r(regs.REG_TRESET_DONE)
        p.csr_w(regs.REG_TRESET_DONE, 1 << tenant)
        p.csr_w(regs.REG_IRQ_STATUS, regs.IRQ_TENANT_RESET_DONE)
        p.csr_r(regs.REG_TRESET_DONE)
        p.csr_r(regs.REG_INLINE_CFG)

    def free_during(self, sectors, options):
        """FREE a slot while a sector that names it waits for the rest of its input."""
        p = self.program
        generator = self.generator
        slot = options["inline_free"]
        self.expect(self.port.run(sectors[0]))
        p.emit("wait", options.get("inline_free_wait", CUT_WAIT))
        p.emit("inline_pause", PAUSE_CYCLES)
        self.idle(0)
        generator.free_key(slot)
        generator.engine.hold_free(slot)
        p.key_r(regs.KEY_SLOT_STATE)
        # the waiting sector keeps the FREE running
        p.emit("key_r", f"{regs.KEY_STATUS:x}", "1", "1")
        for sector in sectors[1:]:
            self.expect(self.port.run(sector))

    def settle_free(self, options):
        if "inline_free" not in options:
            return
        p = self.program
        generator = self.generator
        slot = options["inline_free"]
        p.key_poll(regs.KEY_STATUS, 0x1, PAUSE_CYCLES + DRAIN_CYCLES)
        p.key_r(regs.KEY_STATUS, 0xF01)
        p.key_r(regs.KEY_SLOT_STATE)
        if not options.get("inline_reload"):
            return
        p.comment(f"new key in slot {slot}, seen by the sectors after it")
        generator.key_values[slot] = (self.rng.randbytes(16), self.rng.randbytes(16))
        generator.load_key({"slot": slot, "owner": self.port.tenant})
        sectors = [
            Sector(slot, self.pick_lba({}), self.rng.random() < 0.5, size == 4096, self.rng.randbytes(size))
            for size in (512, 4096, 512)
        ]
        for sector in sectors:
            self.send(sector)
        for sector in sectors:
            self.expect(self.port.run(sector))
        p.emit("inline_drain", self.drain_cycles(sectors))
        self.idle()

    def reset_during(self, sectors, options):
        """Reset the engine in the middle of a sector, offer a sector in the first cycle after it, then
        set up again and send the same sectors."""
        p = self.program
        generator = self.generator
        if any(config.get("moves") for config in generator.queue_config.values()):
            refuse("a reset after a queue moved its rings would set up a fenced ring again")
        p.emit("wait", options.get("inline_reset", RESET_WAIT))
        p.comment("reset in the middle of a sector")
        p.emit("reset", RESET_CYCLES)
        generator.engine.reset()
        generator.engine.quiesce()
        generator.keys = {}
        generator.freed = {}
        # offered in the first cycle after the reset and taken once the engine is enabled again
        first = sectors[0]
        self.send(first)
        p.csr_r(regs.REG_INLINE_CFG)
        p.csr_r(regs.REG_CTRL)
        generator.setup()
        self.expect(self.port.run(first))
        p.comment("the same sectors again")
        for sector in sectors:
            self.send(sector)
        for sector in sectors:
            self.expect(self.port.run(sector))
        p.emit("inline_drain", self.drain_cycles(sectors))
