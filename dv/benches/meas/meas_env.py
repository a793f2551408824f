"""Correlator, integrity-manager and DMA stand-ins around bk_meas, and the checks on its ports."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from meas_model import (
    BUILD_DELAY, EV_EPOCH_SKIP, EVENT_FIELDS, INDEX_MASK, ROLE_OFF, SNAPSHOT_FIELDS, STATUS_FIELDS,
    SlotPlan, expected_band_stream, expected_records, first_epoch, pack, signed, unpack, width,
)
from tbutil import start_from_random_state

CLOCK_PERIOD_NS = 2
LANES = 4
SNAPSHOT_DELAY = 8
SNAPSHOT_W = width(SNAPSHOT_FIELDS)
MARGIN = 8


class Build:
    """One taken epoch as the bench sees it through the build."""

    def __init__(self, epoch, snapshots, statuses):
        self.epoch = epoch
        self.snapshots = snapshots
        self.statuses = statuses
        self.verdict = set()
        self.band = []
        self.band_closed = False
        self.requests = []
        self.records = []
        self.first_band_cycle = None
        self.done_cycle = None
        self.expected = None

    def expected_count(self):
        return sum(1 for snap in self.snapshots.values() if snap["role"] != ROLE_OFF)


class MeasEnv:
    def __init__(self, dut, seed, plan_roles=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slots_per_lane = int(dut.SLOTS_PER_LANE.value)
        self.frame_cycles = 16 if self.slots_per_lane == 4 else 28
        self.slots = LANES * self.slots_per_lane
        self.plan = SlotPlan(self.slots, self.rng, plan_roles)
        self.errors = []
        self.cycle = 0
        self.requests = deque()

        # Register inputs and stand-in behaviour
        self.epoch_next = 0
        self.epoch_period = 1024
        self.epoch_enable = 0
        self.status_ready_chance = 0.7
        self.status_latency = (1, 6)
        self.band_ready_chance = 0.6
        self.verdict_delay = (1, 30)
        self.record_ready_chance = 0.5
        self.record_hold = False
        self.hold_last_record = False
        self.event_ready_chance = 1.0
        self.slip_chance = 0.3

        # Schedules of driven pulses
        self.snapshot_at = {}
        self.status_queue = deque()
        self.status_free_at = 0
        self.verdict_at = None

        # What was seen
        self.builds = deque()
        self.current_frame = None
        self.frame_snapshots = None
        self.expect_next = None
        self.expected_hits = []
        self.taken_pulses = []
        self.skipped_pulses = []
        self.events = []
        self.in_reset = True
        self.reset_seen = 0
        self.band_valid_before = False
        self.frame_cycles_at = {}

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(message)

    # Start-up
    async def start(self):
        dut = self.dut
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        self.drive_inputs()
        dut.snapshot_valid.value = 0
        dut.snapshot.value = 0
        dut.status_rsp_valid.value = 0
        dut.status_rsp.value = 0
        dut.verdict_valid.value = 0
        dut.verdict_slip.value = 0
        dut.index_load.value = 0
        dut.index_value.value = 0
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self.run_cycles())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def drive_inputs(self):
        dut = self.dut
        dut.epoch_next.value = self.epoch_next
        dut.epoch_period.value = self.epoch_period
        dut.epoch_enable.value = self.epoch_enable
        rng = self.rng
        dut.status_req_ready.value = int(rng.random() < self.status_ready_chance)
        dut.band_ready.value = int(rng.random() < self.band_ready_chance)
        hold = self.record_hold
        build = self.building()
        if self.hold_last_record and build is not None and build.expected_count():
            hold = hold or len(build.records) == build.expected_count() - 1
        dut.record_ready.value = int(not hold and rng.random() < self.record_ready_chance)
        dut.event_ready.value = int(rng.random() < self.event_ready_chance)

    # Software side, applied by the cycle loop at the next rising edge
    def set_epochs(self, next_value=None, period=None, enable=None):
        def action():
            if next_value is not None:
                self.epoch_next = next_value
            if period is not None:
                self.epoch_period = period
            if enable is not None:
                self.epoch_enable = enable
        self.requests.append(action)

    def load_index(self, value):
        """The frame timer jumps to this index at the next frame."""
        def action():
            self.dut.index_load.value = 1
            self.dut.index_value.value = value
        self.requests.append(action)

    # Cycle loop
    async def run_cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        dut.index_load.value = 0
        enable_before = self.epoch_enable
        while self.requests:
            self.requests.popleft()()
        self.drive_inputs()
        self.enable_rose = self.epoch_enable and not enable_before

        lanes = self.snapshot_at.pop(self.cycle, {})
        valid = 0
        data = 0
        for lane, snap in lanes.items():
            valid |= 1 << lane
            data |= pack(SNAPSHOT_FIELDS, snap) << (lane * SNAPSHOT_W)
        dut.snapshot_valid.value = valid
        dut.snapshot.value = data

        if self.status_queue and self.status_queue[0][0] == self.cycle:
            _, status = self.status_queue.popleft()
            dut.status_rsp_valid.value = 1
            dut.status_rsp.value = pack(STATUS_FIELDS, status)
        else:
            dut.status_rsp_valid.value = 0

        if self.verdict_at is not None and self.verdict_at[0] == self.cycle:
            bits = 0
            for slot in self.verdict_at[1]:
                bits |= 1 << slot
            dut.verdict_valid.value = 1
            dut.verdict_slip.value = bits
            self.verdict_at = None
        else:
            dut.verdict_valid.value = 0

    def reset_view(self):
        self.snapshot_at.clear()
        self.status_queue.clear()
        self.verdict_at = None
        self.builds.clear()
        self.expected_hits.clear()
        self.taken_pulses.clear()
        self.skipped_pulses.clear()
        self.events.clear()
        self.frame_snapshots = None
        self.expect_next = None
        self.band_valid_before = False

    def sample(self):
        dut = self.dut
        if not int(dut.rst_n.value):
            if not self.in_reset:
                self.reset_seen += 1
            self.in_reset = True
            self.reset_view()
            for name in ("status_req_valid", "band_valid", "record_valid", "event_valid",
                         "epoch_arm", "epoch_taken", "epoch_skipped"):
                if int(getattr(dut, name).value):
                    self.fail(f"{name} is high while rst_n is low")
            return
        first_after_reset = self.in_reset
        self.in_reset = False

        frame_cycle = int(dut.frame_cycle.value)
        index = int(dut.sample_index.value)
        if first_after_reset and self.epoch_enable:
            self.expect_next = first_epoch(self.epoch_next, self.epoch_period, index)
        elif self.enable_rose:
            self.expect_next = self.checked_first_epoch(index)
        elif not self.epoch_enable:
            self.expect_next = None

        if frame_cycle == 0:
            self.frame_cycles_at[index] = self.cycle
            self.frame_start(index)
        self.correlator(frame_cycle, index)
        self.pulses(frame_cycle, index)
        self.status_port()
        self.band_port(index)
        self.record_port()
        self.event_port()

    def checked_first_epoch(self, index):
        epoch = first_epoch(self.epoch_next, self.epoch_period, index)
        for near in range(index - MARGIN, index + MARGIN):
            if first_epoch(self.epoch_next, self.epoch_period, near & INDEX_MASK) != epoch:
                self.fail("test set-up: the first epoch is too close to the enable to be certain")
        return epoch

    # Epoch expectations, made at each frame start
    def frame_start(self, index):
        if self.expect_next is None or index != self.expect_next:
            return
        last_cycle_before = self.cycle - 1
        previous = self.builds[-1] if self.builds else None
        if previous is None:
            taken = True
        elif previous.done_cycle is None:
            taken = False
        else:
            slack = last_cycle_before - (previous.done_cycle + 2)
            if abs(slack) < MARGIN:
                self.fail("test set-up: the previous epoch ended too close to this one")
            taken = slack >= 0
        self.expected_hits.append((index, taken))
        self.expect_next = (index + self.epoch_period) & INDEX_MASK

    def correlator(self, frame_cycle, index):
        dut = self.dut
        if frame_cycle >= self.slots_per_lane:
            return
        armed = int(dut.epoch_arm.value) and int(dut.epoch_index.value) == index
        if frame_cycle == 0:
            self.frame_snapshots = None
            if armed:
                self.frame_snapshots = self.plan.snapshot_table()
                build = Build(index, self.frame_snapshots, self.plan.status_table(index))
                self.builds.append(build)
        if armed != (self.frame_snapshots is not None):
            self.fail(f"arm or epoch index changed inside the frame of sample {index}")
            return
        if armed:
            for lane in range(LANES):
                slot = lane * self.slots_per_lane + frame_cycle
                self.snapshot_at.setdefault(self.cycle + SNAPSHOT_DELAY, {})[lane] = (
                    self.frame_snapshots[slot])

    def pulses(self, frame_cycle, index):
        dut = self.dut
        if int(dut.epoch_taken.value):
            self.taken_pulses.append(index)
            if frame_cycle != 1:
                self.fail("epoch_taken outside the second cycle of a frame")
        if int(dut.epoch_skipped.value):
            self.skipped_pulses.append(index)
            if frame_cycle != 1:
                self.fail("epoch_skipped outside the second cycle of a frame")

    def building(self):
        """The build in progress: the oldest taken epoch not finished."""
        for build in self.builds:
            if build.done_cycle is None:
                return build
        return None

    def status_port(self):
        dut = self.dut
        if not (int(dut.status_req_valid.value) and int(dut.status_req_ready.value)):
            return
        build = self.building()
        slot = int(dut.status_req_slot.value)
        if build is None or not build.band_closed:
            self.fail(f"status request for slot {slot} outside a record pass")
            return
        build.requests.append(slot)
        respond = max(self.cycle + self.rng.randint(*self.status_latency), self.status_free_at + 1)
        self.status_free_at = respond
        self.status_queue.append((respond, build.statuses.get(slot, {})))

    def band_port(self, index):
        dut = self.dut
        valid = int(dut.band_valid.value)
        build = self.building()
        if valid and not self.band_valid_before and build is not None and not build.band:
            if build.first_band_cycle is None:
                build.first_band_cycle = self.cycle
        self.band_valid_before = bool(valid)
        if not (valid and int(dut.band_ready.value)):
            return
        if build is None or build.band_closed:
            self.fail("band check entry outside a band pass")
            return
        if int(dut.band_end.value):
            build.band_closed = True
            build.verdict = self.plan.verdict(self.slip_chance)
            self.verdict_at = (self.cycle + self.rng.randint(*self.verdict_delay), build.verdict)
            if not build.expected_count():
                build.done_cycle = self.verdict_at[0] + self.slots + 4
        else:
            build.band.append((int(dut.band_slot.value), signed(int(dut.band_phase.value), 48)))

    def record_port(self):
        dut = self.dut
        if not (int(dut.record_valid.value) and int(dut.record_ready.value)):
            return
        build = self.building()
        if build is None:
            self.fail("a record with no epoch being built")
            return
        build.records.append(int(dut.record.value))
        if len(build.records) == build.expected_count():
            build.done_cycle = self.cycle

    def event_port(self):
        dut = self.dut
        if int(dut.event_valid.value) and int(dut.event_ready.value):
            self.events.append(unpack(EVENT_FIELDS, int(dut.event_out.value)))

    # Checks
    def check_builds(self, builds=None):
        for build in builds if builds is not None else [b for b in self.builds if b.done_cycle]:
            epoch = build.epoch
            band = expected_band_stream(build.snapshots)
            if build.band != band:
                self.fail(f"epoch {epoch}: band entries {build.band[:4]}..., expected {band[:4]}...")
            # Nothing may come out before the build sample; the band pass walks every slot once
            start = self.frame_cycles_at.get((epoch + BUILD_DELAY) & INDEX_MASK)
            first = build.first_band_cycle
            if start is None or first is None or not 0 <= first - start <= self.slots + 4:
                self.fail(f"epoch {epoch}: first band output in cycle {first}, the build sample "
                          f"started in cycle {start}")
            expected = expected_records(epoch, build.snapshots, build.statuses, build.verdict)
            slots = [slot for slot, _ in expected]
            if build.requests != slots:
                self.fail(f"epoch {epoch}: status requests {build.requests}, expected {slots}")
            values = [value for _, value in expected]
            if len(build.records) != len(values):
                self.fail(f"epoch {epoch}: {len(build.records)} records, expected {len(values)}")
            for number, (seen, wanted) in enumerate(zip(build.records, values)):
                if seen != wanted:
                    words = [(seen >> (64 * w)) & ((1 << 64) - 1) for w in range(8)]
                    want = [(wanted >> (64 * w)) & ((1 << 64) - 1) for w in range(8)]
                    bad = [w for w in range(8) if words[w] != want[w]]
                    self.fail(f"epoch {epoch} record {number} (slot {slots[number]}): words {bad} "
                              f"{[hex(words[w]) for w in bad]}, expected {[hex(want[w]) for w in bad]}")

    def check_epochs(self):
        taken = [index for index, was_taken in self.expected_hits if was_taken]
        skipped = [index for index, was_taken in self.expected_hits if not was_taken]
        if self.taken_pulses != taken:
            self.fail(f"epochs taken at {self.taken_pulses}, expected {taken}")
        if self.skipped_pulses != skipped:
            self.fail(f"epochs skipped at {self.skipped_pulses}, expected {skipped}")
        built = [build.epoch for build in self.builds]
        if built != taken:
            self.fail(f"snapshots taken at {built}, expected {taken}")
        return taken, skipped

    def check_counters(self, taken, skipped, records):
        dut = self.dut
        for name, value in (("epoch_count", taken), ("epoch_skip_count", skipped),
                            ("record_count", records)):
            seen = int(getattr(dut, name).value)
            if seen != value:
                self.fail(f"{name} {seen}, expected {value}")

    def check_skip_events(self, skipped):
        seen = [(event["kind"], event["slot"], event["detail"], event["index"])
                for event in self.events]
        wanted = [(EV_EPOCH_SKIP, 0, 0, index) for index in skipped]
        if seen != wanted:
            self.fail(f"events {seen}, expected {wanted}")

    async def wait_for_builds(self, count, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if len([b for b in self.builds if b.done_cycle is not None]) >= count:
                await ClockCycles(self.dut.clk, 8)
                return
        self.fail(f"{count} epochs were not built within {limit} cycles")

    def finish(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} mismatches, first ones:\n{shown}")
