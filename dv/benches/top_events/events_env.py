"""Cycle-placed register writes, noise streams and model runs for the top-level event tests."""

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_model import chain, ingress, lane
from bk_model.signal import GOLD_PAIRS
from chain_env import (CORE_PS, INDEX_MASK, ChainBench, Commit, LoopPlan, check_frames, coefficient_words,
                       compare_dumps, compare_updates, config_words, cycle_watchdog, hz_word, model_frames, reg,
                       short_code_thresholds, word_streams)

BENCH = "top_events"
SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
SLOTS = 4 * SLOTS_PER_LANE

# A Gold code of 127 chips at exactly 1/8 chip per sample, so every integration is 1,016 samples
GOLD_LENGTH = 127
GOLD_ENTRY = 1
EIGHTH_CHIP = 1 << 29
CODE_PERIOD = GOLD_LENGTH * 8


def gold_config(role=lane.ROLE_SINGLE, antenna=0, band=0, spacing=16, carrier_hz=1.25e6, **changes):
    config = lane.SlotConfig(role=role, antenna=antenna, band=band, code_src=lane.CODE_SRC_GOLD,
                             code_index=GOLD_ENTRY, code_length=GOLD_LENGTH, lfsr1_init=0x7F, lfsr2_init=0x2D,
                             periods=1, spacing=spacing, pull_in_set=0, track_set=1,
                             carr_freq=hz_word(carrier_hz), code_rate=EIGHTH_CHIP)
    return replace(config, **changes)


def fixed_code_coefficients():
    """Pull-in and tracking sets with the code loop and its aiding off, so every code rate stays put."""
    plan = LoopPlan(integration=CODE_PERIOD / 20.46e6, pll=100.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=20.46e6 / 8, carrier=1575.42e6)
    pull_in = coefficient_words(plan, True)
    track = coefficient_words(plan, False)
    for words in (pull_in, track):
        words[5] = words[6] = words[7] = 0
    return pull_in, track


class ParityChainModel(chain.ChainModel):
    """The chain model with the correlator's channel-state parity reports passed on to the integrity model."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.reports_done = 0

    def _config_copies(self, cycle):
        super()._config_copies(cycle)
        reports = self.corr.state_errors
        while self.reports_done < len(reports) and reports[self.reports_done].cycle < cycle:
            self.integ.state_error(reports[self.reports_done].slot)
            self.reports_done += 1


def build_parity_model(bench, log, firmware, flips=()):
    """The chain model loaded as build_model does, with the testbench's bit flips at their cycles."""
    model = ParityChainModel(bench.slots_per_lane, bench.frame_cycles)
    for entry, values in firmware.taps.items():
        model.set_tap(entry, *values)
    for (lane_number, address), word in firmware.code_words.items():
        model.write_code(lane_number, address, word)
    for number, words in firmware.coefs.items():
        model.set_coef(number, words)
    model.set_thresholds(firmware.thresholds)
    if len(log.commits) != len(firmware.commits):
        raise AssertionError(f"{len(firmware.commits)} commits written, {len(log.commits)} taken by u_corr")
    for taken, written in zip(log.commits, firmware.commits):
        if (taken["slot"], taken["pair"], taken["start"], taken["apply_index"]) != \
                (written.slot, written.pair, written.start, written.apply_index):
            raise AssertionError(f"u_corr took commit {taken}, firmware wrote {written}")
        model.commit(taken["cycle"], written.slot, written.pair, written.start, written.apply_index,
                     written.first, written.second)
    if firmware.epoch is not None:
        model.plan_epochs(firmware.epoch[0], firmware.epoch[1])
    for cycle, slot, table in flips:
        model.corr.flip(cycle, slot, table)
    return model


class EventsBench(ChainBench):
    """The chain bench with register writes placed on a chosen cycle and noise streams."""

    def __init__(self, dut):
        super().__init__(dut, BENCH, SLOTS_PER_LANE, FRAME_CYCLES)
        self.words = None
        self.valid = None

    def cycle(self):
        return int(self.dut.cycle.value)

    def noise_stream(self, samples, seed, sigma=2.0, gaps=()):
        """Gaussian noise on all four streams; gaps are (start line, length) with fe_valid low."""
        rng = np.random.default_rng(seed)
        iq = np.clip(np.rint(rng.standard_normal((4, samples, 2)) * sigma), -8, 7).astype(np.int8)
        self.words = ingress.pack_streams(iq)
        self.valid = np.ones(samples, dtype=bool)
        for start, length in gaps:
            self.valid[start:start + length] = False
            self.words[start:start + length] = 0
        self.write_stream(self.valid, self.words)

    async def wait_cycle(self, cycle):
        """Returns at the falling edge just before rising edge `cycle` (numbered as in the port log)."""
        now = self.cycle()
        if cycle - now > 8:
            await Timer((cycle - now - 4) * CORE_PS, unit="ps")
        while True:
            await FallingEdge(self.dut.clk)
            now = self.cycle()
            if now >= cycle:
                break
        if now != cycle:
            raise AssertionError(f"asked for cycle {cycle}, already at {now}")

    async def write_at(self, address, value, cycle=None):
        """One AXI4-Lite write with AW and W first offered at rising edge `cycle`; returns (bresp, first edge)."""
        dut = self.dut
        if cycle is None:
            await FallingEdge(dut.clk)
            cycle = self.cycle()
        else:
            await self.wait_cycle(cycle)
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value & 0xFFFF_FFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        address_done = data_done = False
        response = None
        for _ in range(2000):
            await RisingEdge(dut.clk)
            ready_sampled = (bool(dut.s_axil_awready.value), bool(dut.s_axil_wready.value))
            response_sampled = bool(dut.s_axil_bvalid.value) and bool(dut.s_axil_bready.value)
            if response_sampled:
                response = int(dut.s_axil_bresp.value)
            address_done = address_done or ready_sampled[0]
            data_done = data_done or ready_sampled[1]
            await FallingEdge(dut.clk)
            if address_done:
                dut.s_axil_awvalid.value = 0
            if data_done:
                dut.s_axil_wvalid.value = 0
            if response is not None:
                break
            dut.s_axil_bready.value = int(address_done and data_done)
        dut.s_axil_bready.value = 0
        self.axil.write_if.b_channel.clear()
        if response is None:
            raise AssertionError(f"no write response for 0x{address:05x} in 2,000 cycles")
        return response, cycle

    async def start_noise_run(self, samples, seed, gaps=()):
        """Tap entry, fixed-code loop sets, thresholds, enable and the stream; returns (lag, first live)."""
        firmware = self.firmware
        self.noise_stream(samples, seed, gaps=gaps)
        taps1, taps2 = GOLD_PAIRS[7]
        await firmware.load_tap(GOLD_ENTRY, 7, taps1, taps2, 0)
        pull_in, track = fixed_code_coefficients()
        await firmware.load_coefficients(0, pull_in)
        await firmware.load_coefficients(1, track)
        await firmware.load_thresholds(short_code_thresholds(10.0).words())
        await firmware.write("INGRESS_CTRL", 0)
        await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
        await self.play()
        return await self.find_lag(self.words)

    async def commit_at(self, slot, first, second, start, apply_index, cycle):
        """Staging words through the master, then COMMIT offered at rising edge `cycle`."""
        firmware = self.firmware
        pair = second is not None
        for word, value in enumerate(config_words(first)):
            await firmware.write("CFG_FIRST", value, word)
        if pair:
            for word, value in enumerate(config_words(second)):
                await firmware.write("CFG_SECOND", value, word)
        await firmware.write("APPLY_INDEX_LO", apply_index & 0xFFFF_FFFF)
        await firmware.write("APPLY_INDEX_HI", (apply_index >> 32) & 0xFFFF)
        command = slot | (reg("COMMIT_PAIR") if pair else 0) | (reg("COMMIT_START") if start else 0)
        response, offered = await self.write_at(reg("COMMIT"), command, cycle)
        if response != 0:
            raise AssertionError(f"commit to slot {slot} refused with response {response}")
        firmware.commits.append(Commit(slot, int(pair), int(start), apply_index & INDEX_MASK, replace(first),
                                       replace(second) if pair else lane.SlotConfig()))
        return offered

    def frames(self, log, lag, live):
        first, last = min(log.frames), max(log.frames)
        return list(model_frames(self.words, lag, live, first, last)), first, last


def gap_frames(words, valid, lag, live_from, first, last):
    """model_frames with the stream's gap lines blank, as the ingress FIFO passes them."""
    for index, blank, word in model_frames(words, lag, live_from, first, last):
        line = index - lag
        if not blank and not valid[line]:
            yield index, True, 0
        else:
            yield index, blank, word


def run_frames(tb, model, log, frames, watch=None):
    """Feeds the frames to the model; watch(model, index) runs after each frame."""
    for index, blank, word in frames:
        streams = ((0, 0),) * 4 if blank else word_streams(word)
        model.frame(index, log.frame_cycle(index, tb.frame_cycles), streams, blank)
        if watch is not None:
            watch(model, index)
    return model


def model_errors(log, model, last):
    return compare_dumps(log, model, last - 2) + compare_updates(log, model, last - 64 + 256)


async def start_bench(dut, samples, what):
    cocotb.start_soon(cycle_watchdog(samples * FRAME_CYCLES, what))
    tb = EventsBench(dut)
    await tb.start()
    return tb


__all__ = ["BENCH", "CODE_PERIOD", "EIGHTH_CHIP", "EventsBench", "FRAME_CYCLES", "INDEX_MASK", "SLOTS",
           "SLOTS_PER_LANE", "ParityChainModel", "build_parity_model", "check_frames", "gap_frames",
           "gold_config", "model_errors", "run_frames", "start_bench"]
