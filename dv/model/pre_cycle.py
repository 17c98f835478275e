# Cycle model of the tower preprocessor at its ports

import numpy as np

from model import preproc as pre

POWER_ON_RESET = 16
APB_CYCLES = 2
SPY_READ_CYCLES = 14
CORE, HALO = 0, 1


class PreCaseError(ValueError):
    pass


class Transfer:
    def __init__(self, write, addr, data=0, strb=0xF, earliest=0, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.earliest = earliest
        self.label = label
        self.setup = None
        self.error = None
        self.read_value = None
        self.other = None

    @property
    def spy(self):
        return not self.write and pre.REG_SPY_BASE <= (self.addr & ~3) < pre.REG_SPY_BASE + 0x800

    @property
    def cycles(self):
        return SPY_READ_CYCLES if self.spy else APB_CYCLES


class Script:
    """Everything the testbench drives, by cycle."""

    def __init__(self):
        self.resets = [(0, POWER_ON_RESET)]
        self.strobes = {}
        self.bc0_alone = set()
        self.adc = {}
        self.transfers = []
        self.end = 0

    def in_reset(self, cycle):
        return any(first <= cycle < first + length for first, length in self.resets)

    def schedule(self, transfers):
        """Give every transfer its setup cycle in order. A spy read keeps the bus for its longest wait."""
        next_free = 0
        for item in transfers:
            setup = max(item.earliest, next_free)
            for cycle in range(setup, setup + item.cycles):
                if self.in_reset(cycle):
                    raise PreCaseError(f"transfer {item.label} {item.addr:04x} at cycle {setup} meets a reset")
            item.setup = setup
            next_free = setup + item.cycles
        self.transfers = transfers


class Lock:
    """The expected frames of one phase lock, by crossing number within the lock."""

    def __init__(self, number):
        self.number = number
        self.frames = {}
        self.first_expected = None


class Frame:
    def __init__(self, lock, index, seq, start, taken_at, bcid, id_locked):
        self.lock = lock
        self.index = index
        self.seq = seq
        self.start = start
        self.e = taken_at
        self.bcid = bcid
        self.id_locked = id_locked
        self.settings = None
        self.data = np.zeros(pre.CHANNELS, dtype=np.int64)
        self.in_order = [False] * pre.BEATS
        self.beat_error = [False] * pre.BEATS
        self.spy_words = [0] * pre.BEATS
        self.taken = False
        self.first_of_settings = False
        self.orbit_length = pre.ORBIT_LENGTH_RESET


class PreCycleModel:
    def __init__(self, script, named=()):
        self.script = script
        self.named = list(named)
        self.frames_out = []
        self.links = [dict(), dict()]
        self.dont_care = set()
        self.notes = []
        self.decisions = []
        self.totals = {"crossings": 0, "expected": 0, "sent": 0, "missing": 0, "bad": 0, "sat": 0,
                       "timing": 0, "nonzero": 0, "switches": 0, "resyncs": 0, "captures": 0,
                       "not_expected": 0, "abandoned": 0, "bc0_errors": 0, "strobe_errors": 0,
                       "orbit_writes": 0}
        self.captures = []
        self.reset_state(None)

    def reset_state(self, cycle):
        self.phase_locked = False
        self.id_locked = False
        self.next_start = None
        self.last_bcid = None
        self.seq = 0
        self.lock = None
        self.locks = 0 if cycle is None else self.locks
        self.last_expected_e = None
        self.orbit_length = pre.ORBIT_LENGTH_RESET
        self.orbit_length_before = pre.ORBIT_LENGTH_RESET
        self.adc_delay = 0
        self.adc_delay_active = 0
        self.spy_bcid = 0
        self.shadow = pre.Settings()
        self.active = self.shadow.copy()
        self.armed_from = None
        self.armed_until = None
        self.boundary = None
        self.starts_after = 0
        self.in_flight_until = None
        self.configured_from = None
        self.counters = {}
        self.rates = np.zeros(pre.CHANNELS, dtype=np.int64)
        self.events = {}
        self.expected_beats = {}
        self.spy_ram = None
        self.spy_done_from = None
        self.spy_armed_from = None
        self.spy_armed_until = None
        self.spy_capture = None
        self.spy_dirty = False

    # Status and counters
    def switch_busy(self, cycle):
        armed = self.armed_from is not None and cycle >= self.armed_from and \
            (self.armed_until is None or cycle <= self.armed_until)
        in_flight = self.boundary is not None and cycle > self.boundary and \
            (self.in_flight_until is None or cycle <= self.in_flight_until)
        return armed, in_flight

    def status(self, cycle):
        armed, in_flight = self.switch_busy(cycle)
        configured = self.configured_from is not None and cycle >= self.configured_from
        spy_armed = self.spy_armed_from is not None and cycle >= self.spy_armed_from and \
            (self.spy_armed_until is None or cycle < self.spy_armed_until)
        spy_done = self.spy_done_from is not None and cycle >= self.spy_done_from
        bits = [self.phase_locked, self.id_locked, armed, in_flight, configured, spy_armed, spy_done]
        return sum(int(bool(bit)) << index for index, bit in enumerate(bits))

    def count(self, cycle, name, amount=1):
        if amount:
            self.events.setdefault(cycle, []).append(("count", name, amount))
            if name in ("BC0_ERRORS", "STROBE_ERRORS"):
                self.totals[name.lower()] += amount

    def bump(self, name, amount):
        self.counters[name] = min(pre.COUNTER_MAX, self.counters.get(name, 0) + amount)

    # Registers
    def decode(self, addr):
        """Kind of a word address: a name, or None when unmapped."""
        fixed = {pre.REG_IDENT: "ro", pre.REG_VERSION: "ro", pre.REG_CTRL: "ctrl", pre.REG_STATUS: "ro",
                 pre.REG_ORBIT_LENGTH: "rw", pre.REG_ADC_DELAY: "rw", pre.REG_SPY_BCID: "rw"}
        if addr in fixed:
            return fixed[addr]
        if addr in pre.COUNTERS:
            return "ro"
        if addr in pre.SHADOW_ADDRESSES:
            return "shadow"
        if pre.REG_RATE_BASE <= addr < pre.REG_RATE_BASE + 4 * pre.CHANNELS:
            return "ro"
        if pre.REG_SPY_BASE <= addr < pre.REG_SPY_BASE + pre.REG_SPY_STRIDE * pre.SPY_WORDS:
            return "ro" if (addr % pre.REG_SPY_STRIDE) // 4 < pre.SPY_PARTS else None
        return None

    def spy_part(self, ram, addr):
        word, part = divmod(addr - pre.REG_SPY_BASE, pre.REG_SPY_STRIDE)
        if ram is None:
            return 0
        return (ram[word] >> (32 * (part // 4))) & 0xFFFFFFFF

    def read(self, item, cycle):
        addr = item.addr & ~3
        kind = self.decode(addr)
        if kind is None:
            return 0, 1
        values = {pre.REG_IDENT: pre.IDENT_VALUE, pre.REG_VERSION: pre.VERSION_VALUE, pre.REG_CTRL: 0,
                  pre.REG_STATUS: self.status(cycle), pre.REG_ORBIT_LENGTH: self.orbit_length,
                  pre.REG_ADC_DELAY: self.adc_delay, pre.REG_SPY_BCID: self.spy_bcid}
        if addr in values:
            return values[addr], 0
        if addr in pre.COUNTERS:
            return self.counters.get(pre.COUNTERS[addr], 0), 0
        if kind == "shadow":
            return self.shadow.read_word(addr), 0
        if pre.REG_RATE_BASE <= addr < pre.REG_RATE_BASE + 4 * pre.CHANNELS:
            return int(self.rates[(addr - pre.REG_RATE_BASE) // 4]), 0

        # Spy words: zero until the first capture is done, then old or new during a later one
        capturing = self.status(cycle) >> pre.STATUS_SPY_ARMED & 1
        if self.spy_ram is None:
            return 0, 0
        if self.spy_dirty:
            raise PreCaseError(f"spy read at cycle {cycle} meets words of an abandoned capture, which the model "
                               "does not know")
        old = self.spy_part(self.spy_ram, addr)
        if capturing:
            item.pending_spy = (self.spy_capture, addr)
        return old, 0

    def write(self, item, cycle, setup_status):
        addr, data = item.addr & ~3, item.data
        kind = self.decode(addr)
        if kind is None or kind == "ro" or item.strb != 0xF:
            return 1
        armed = setup_status >> pre.STATUS_SET_ARMED & 1 or setup_status >> pre.STATUS_SET_IN_FLIGHT & 1
        if kind == "shadow":
            if armed:
                return 1
            self.shadow.write_word(addr, data)
            return 0
        if addr == pre.REG_ORBIT_LENGTH:
            if data & 0xFFF < pre.ORBIT_LENGTH_MIN:
                return 1
            self.orbit_length = data & 0xFFF
            self.totals["orbit_writes"] += 1
            return 0
        if addr == pre.REG_ADC_DELAY:
            if data & 0xF > pre.ADC_DELAY_MAX:
                return 1
            self.adc_delay = data & 0xF
            return 0
        if addr == pre.REG_SPY_BCID:
            self.spy_bcid = data & 0xFFF
            return 0

        # Commands
        if data & pre.CTRL_SET_ARM and armed:
            return 1
        if data & pre.CTRL_SET_ARM:
            self.armed_from = cycle + 1
            self.armed_until = None
            self.boundary = None
            self.in_flight_until = None
            self.starts_after = 0
        if data & pre.CTRL_COUNTER_CLEAR:
            self.counters = {}
            self.rates[:] = 0
        if data & pre.CTRL_SPY_ARM:
            # Abandon a capture in progress, whose words stay in the RAM
            if self.spy_capture is not None:
                self.spy_capture["abandoned"] = cycle
                if self.spy_capture["frames"] and self.spy_ram is not None:
                    self.spy_dirty = True
                self.totals["abandoned"] += 1
            self.spy_armed_from = cycle + 1
            self.spy_armed_until = None
            self.spy_done_from = None
            self.spy_capture = {"arm": cycle, "frames": [], "words": None, "done": None}
            self.captures.append(self.spy_capture)
        return 0

    # Crossings
    def start_crossing(self, cycle, bc0, strobe, first):
        orbit_length = self.orbit_length_before
        if first or self.last_bcid + 1 >= orbit_length:
            bcid = 0
        else:
            bcid = self.last_bcid + 1
        if bc0 and not strobe:
            if not self.id_locked or bcid != 0:
                self.count(cycle + 1, "BC0_ERRORS")
        elif bc0:
            if not self.id_locked:
                self.id_locked = True
                bcid = 0
            elif bcid != 0:
                self.count(cycle + 1, "BC0_ERRORS")
        self.last_bcid = bcid
        self.next_start = cycle + pre.XING
        self.totals["crossings"] += 1
        index = self.seq
        self.seq += 1

        # Settings switch: boundary at crossing ID 0, new settings three crossing starts later
        if self.boundary is not None and self.in_flight_until is None:
            self.starts_after += 1
        if self.armed_from is not None and self.armed_until is None and self.id_locked and bcid == 0 \
                and cycle >= self.armed_from:
            self.armed_until = cycle
            self.boundary = cycle
            self.starts_after = 0

        taken_at = cycle + self.adc_delay_active
        if self.last_expected_e is not None and taken_at - self.last_expected_e < pre.XING:
            self.totals["not_expected"] += 1
            self.notes.append(f"crossing {self.totals['crossings'] - 1} of lock {self.lock.number} expects no frame")
            return
        self.last_expected_e = taken_at
        frame = Frame(self.lock, index, self.totals["crossings"] - 1, cycle, taken_at, bcid, self.id_locked)
        frame.orbit_length = orbit_length
        if self.boundary is not None and self.in_flight_until is None and self.starts_after >= 3:
            self.active = self.shadow.copy(f"switch{self.totals['switches'] + 1}")
            self.active.reset_copy = False
            words = self.active.words()
            for settings in self.named:
                if settings.words() == words:
                    self.active.name = settings.name
                    break
            self.in_flight_until = taken_at + 1
            if self.configured_from is None:
                self.configured_from = taken_at + 2
            self.armed_from = None
            self.totals["switches"] += 1
            self.events.setdefault(taken_at + 2, []).append(("switch_done", None, 0))
            frame.first_of_settings = True
        frame.settings = self.active
        if self.lock.first_expected is None:
            self.lock.first_expected = index
        self.lock.frames[index] = frame
        self.totals["expected"] += 1
        for beat in range(pre.BEATS):
            self.expected_beats[taken_at + beat] = (frame, beat)
        self.events.setdefault(taken_at + pre.BEATS + 1, []).append(("missing", frame, 0))
        self.events.setdefault(taken_at + pre.BEATS - 1 + pre.HEADER_DELAY, []).append(("header", frame, 0))

        # Spy capture from the first expected frame on SPY_BCID after the arm
        capture = self.spy_capture
        if capture is not None and capture["done"] is None and "abandoned" not in capture:
            if not capture["frames"] and bcid == self.spy_bcid and cycle > capture["arm"]:
                capture["frames"].append(frame)
            elif capture["frames"] and len(capture["frames"]) < pre.SPY_XINGS:
                capture["frames"].append(frame)
            if len(capture["frames"]) == pre.SPY_XINGS:
                capture["done"] = taken_at + pre.BEATS + 2
                self.events.setdefault(capture["done"] - 1, []).append(("spy_done", capture, 0))

    def take_beat(self, cycle):
        frame, beat = self.expected_beats.pop(cycle)
        valid, sof, error, data = self.script.adc.get(cycle, (0, 0, 0, 0))
        in_order = bool(valid) and bool(sof) == (beat == 0)
        frame.in_order[beat] = in_order
        frame.beat_error[beat] = bool(valid and error)
        for lane in range(pre.LANES):
            frame.data[pre.LANES * beat + lane] = (data >> (pre.ADC_SAMPLE_W * lane)) & pre.SATURATED
        all_in_order = all(frame.in_order[:beat + 1])
        frame.spy_words[beat] = ((data if valid else 0) | (int(bool(valid and error)) << pre.SPY_ERROR_BIT)
                                 | (int(all_in_order) << pre.SPY_IN_ORDER_BIT))
        if frame.beat_error[beat]:
            self.count(cycle + 2, "BEAT_ERRORS")
        if beat == pre.BEATS - 1:
            frame.taken = all(frame.in_order)

    def decide(self, frame):
        lock = frame.lock
        samples = np.zeros((pre.WINDOW, pre.CHANNELS), dtype=np.int64)
        bad = np.zeros(pre.CHANNELS, dtype=bool)
        for offset in range(pre.WINDOW):
            index = frame.index - (pre.WINDOW - 1) + offset
            source = lock.frames.get(index)
            if source is None or not source.taken or index < lock.first_expected:
                bad[:] = True
                continue
            samples[offset] = source.data
            for beat in range(pre.BEATS):
                if source.beat_error[beat]:
                    bad[pre.LANES * beat:pre.LANES * (beat + 1)] = True
        return pre.decide(samples, bad, frame.settings)

    def send_header(self, cycle, frame):
        decisions = self.decide(frame)
        settings = frame.settings
        bcid = frame.bcid - pre.LOOKAHEAD
        if bcid < 0:
            bcid += frame.orbit_length
        error = bool(decisions.bad.any()) or settings.reset_copy
        good = decisions.good
        self.rates += (good & (decisions.et != 0)).astype(np.int64)
        np.minimum(self.rates, pre.COUNTER_MAX, out=self.rates)
        self.bump("SAT_PULSES", int(np.sum(decisions.saturated_rule & good & (decisions.et == pre.ET_MAX))))
        record = {"cycle": cycle, "seq": frame.seq - pre.LOOKAHEAD, "frame_seq": frame.seq, "bcid": bcid,
                  "beat7": frame.e + pre.BEATS - 1, "settings": settings.name, "sent": frame.id_locked,
                  "error": error, "decisions": decisions, "halo": bool(settings.halo_enable),
                  "words": [None, None], "length": pre.LINK_WORDS}
        self.decisions.append(record)
        self.totals["bad"] += int(np.sum(decisions.bad))
        self.totals["sat"] += int(np.sum(decisions.et == pre.ET_MAX))
        self.totals["timing"] += int(np.sum(decisions.timing))
        self.totals["nonzero"] += int(np.sum(decisions.et != 0))
        if not frame.id_locked:
            return
        if error:
            self.bump("ERROR_FRAMES", 1)
        self.totals["sent"] += 1
        for link, link_id, enabled in ((CORE, settings.core_id, True),
                                       (HALO, settings.halo_id, bool(settings.halo_enable))):
            if not enabled:
                continue
            words = pre.link_frame(decisions.et, decisions.timing, bcid, link_id, error)
            record["words"][link] = words
            for word_index, word in enumerate(words):
                at = cycle + word_index
                if at in self.links[link]:
                    raise PreCaseError(f"link frames overlap at cycle {at}")
                self.links[link][at] = (int(word_index == 0), word, record)
        self.frames_out.append(record)

    def apply_event(self, cycle, event):
        kind, what, amount = event
        if kind == "count":
            self.bump(what, amount)
        elif kind == "missing":
            if not what.taken:
                self.bump("MISSING_FRAMES", 1)
                self.totals["missing"] += 1
        elif kind == "header":
            self.send_header(cycle, what)
        elif kind == "spy_done":
            words = []
            for frame in what["frames"]:
                words.extend(frame.spy_words)
            what["words"] = words
            if what is self.spy_capture:
                self.spy_ram = words
                self.spy_dirty = False
                self.spy_done_from = cycle + 1
                self.spy_armed_until = cycle + 1
                self.spy_capture = None
                self.totals["captures"] += 1
        elif kind == "switch_done":
            pass
        else:
            raise AssertionError(kind)

    def cut_outputs(self, cycle):
        """Reset starting in this cycle: words after it are never sent, and this cycle is not judged."""
        self.dont_care.add(cycle)
        for link in (CORE, HALO):
            for at in [at for at in self.links[link] if at >= cycle]:
                record = self.links[link].pop(at)[2]
                record["length"] = min(record["length"], cycle - record["cycle"])

    def run(self):
        script = self.script
        by_setup = {}
        for item in script.transfers:
            by_setup.setdefault(item.setup, []).append(item)
        by_access = {item.setup + 1: item for item in script.transfers}
        reset_first = {first for first, _ in script.resets}
        setup_status = {}

        for cycle in range(script.end + 1):
            if script.in_reset(cycle):
                if cycle in reset_first:
                    self.cut_outputs(cycle)
                self.reset_state(cycle)
                continue

            # Crossing IDs count with the orbit length held in the cycle before the start
            held_orbit_length = self.orbit_length

            # Reads and refusals see the state held in their setup cycle
            for item in by_setup.get(cycle, []):
                setup_status[item.setup] = self.status(cycle)
                if not item.write:
                    item.read_value, item.error = self.read(item, cycle)

            # Events counted in this cycle
            for event in self.events.pop(cycle, []):
                self.apply_event(cycle, event)

            # Crossing timing
            access = by_access.get(cycle)
            resync = False
            if access is not None and access.write and access.addr & ~3 == pre.REG_CTRL and access.strb == 0xF \
                    and access.data & pre.CTRL_RESYNC:
                armed = setup_status[access.setup] >> pre.STATUS_SET_ARMED & 3
                resync = not (access.data & pre.CTRL_SET_ARM and armed)
            strobe = cycle in script.strobes
            bc0 = (strobe and bool(script.strobes[cycle])) or cycle in script.bc0_alone
            if resync:
                self.phase_locked = False
                self.id_locked = False
                self.totals["resyncs"] += 1
            elif self.phase_locked:
                if cycle == self.next_start:
                    self.start_crossing(cycle, bc0, strobe, False)
                else:
                    if strobe:
                        self.count(cycle + 1, "STROBE_ERRORS")
                    if bc0:
                        self.count(cycle + 1, "BC0_ERRORS")
            elif strobe:
                self.phase_locked = True
                self.locks += 1
                self.lock = Lock(self.locks)
                self.adc_delay_active = self.adc_delay
                self.start_crossing(cycle, bc0, strobe, True)

            # ADC beats of expected frames
            if cycle in self.expected_beats:
                self.take_beat(cycle)

            # Writes change their register at the end of the access cycle
            if access is not None and access.write:
                access.error = self.write(access, cycle, setup_status[access.setup])
            self.orbit_length_before = held_orbit_length

        # Spy reads made during a capture may return the word that it captured
        for item in script.transfers:
            pending = getattr(item, "pending_spy", None)
            if pending is not None:
                capture, addr = pending
                if "abandoned" in capture:
                    raise PreCaseError(f"spy read at cycle {item.setup} falls in a capture that is abandoned later, "
                                       "whose words the model does not know")
                if capture["words"] is not None:
                    item.other = self.spy_part(capture["words"], addr)
            if item.error is None:
                raise PreCaseError(f"transfer {item.addr:04x} at cycle {item.setup} was never served")

        # Frames past the end are checked up to the last cycle
        for record in self.frames_out:
            record["length"] = max(0, min(record["length"], script.end + 1 - record["cycle"]))
