"""A master and slave pair configured over AXI4-Lite, its dumps checked at u_corr against the lane model."""

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import pair_check  # noqa: E402
from bk_model import code as codes  # noqa: E402
from bk_model import signal as signals  # noqa: E402
from bk_model.regs import Header  # noqa: E402
from tbutil import start_from_random_state, watchdog  # noqa: E402

PACKAGE = pair_check.PACKAGE
REGS = Header()
FRAME_CYCLES = pair_check.FRAME_CYCLES
CORE_PS = pair_check.CORE_PS

# bk_top inputs in the order of a stimulus line, then the AXI4-Lite handshakes of the replay check
INPUTS = ("rst_n", "fe_rst_n", "fe_valid", "fe_data", "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid",
          "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready", "s_axil_araddr", "s_axil_arprot",
          "s_axil_arvalid", "s_axil_rready", "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp",
          "m_axi_bvalid")
HANDSHAKES = (("aw", "s_axil_awvalid", "s_axil_awready", None), ("w", "s_axil_wvalid", "s_axil_wready", None),
              ("b", "s_axil_bvalid", "s_axil_bready", "s_axil_bresp"),
              ("ar", "s_axil_arvalid", "s_axil_arready", None),
              ("r", "s_axil_rvalid", "s_axil_rready", "s_axil_rresp"))


def as_int(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def reg(name, *args):
    return REGS.value(f"BK_{name}", *args)


def config_words(config):
    """The eight staging words of one slot config, laid out as the register header gives them."""
    mode = (config.role << reg("MODE_ROLE_SHIFT")) | (reg("MODE_ANTENNA") if config.antenna else 0) \
        | (reg("MODE_BAND") if config.band else 0) | (reg("MODE_CODE_SRC_GOLD") if config.code_src else 0) \
        | (config.code_index << reg("MODE_CODE_INDEX_SHIFT")) | (config.code_length << reg("MODE_CODE_LENGTH_SHIFT"))
    lfsr = (config.lfsr1_init << reg("LFSR_INIT1_SHIFT")) | (config.lfsr2_init << reg("LFSR_INIT2_SHIFT"))
    track = (reg("TRACK_BOC") if config.boc else 0) | (reg("TRACK_SEC_ENABLE") if config.sec_enable else 0) \
        | (config.sec_index << reg("TRACK_SEC_INDEX_SHIFT")) | (config.periods << reg("TRACK_PERIODS_SHIFT")) \
        | (config.spacing << reg("TRACK_SPACING_SHIFT"))
    loop = (config.pull_in_set << reg("LOOP_PULL_IN_SHIFT")) | (config.track_set << reg("LOOP_TRACK_SHIFT"))
    return [mode, lfsr, track, loop, config.carr_freq & 0xFFFF_FFFF, config.code_rate, config.rel_freq & 0xFFFF_FFFF,
            0]


class Cycles:
    """Core cycles since the clocks started, as the replay testbench counts them."""

    def __init__(self):
        self.origin = get_sim_time("ps")

    def now(self):
        return int(get_sim_time("ps") - self.origin) // CORE_PS


class CorrPorts:
    """Records what u_corr's ports took and gave every core cycle, as the trace records of pair_check."""

    def __init__(self, corr, cycles):
        self.corr = corr
        self.cycles = cycles
        self.records = []
        self.frame_index = None
        self.first_words = []
        self.last_cycle = None
        self.restarts_taken = []
        self.start_noticed = False

    def load_tables(self):
        self.records.append((self.cycles.now(), "tables", as_int(self.corr.tap_table.value),
                             as_int(self.corr.sec_table.value)))

    async def run(self, clock):
        corr = self.corr
        records = self.records
        while True:
            await FallingEdge(clock)
            await ReadOnly()
            cycle = self.cycles.now()
            self.last_cycle = cycle
            if corr.frame_start.value == 1:
                word = as_int(corr.frame.value)
                records.append((cycle, "frame", word))
                frame = PACKAGE["bk_frame_t"].unpack(word)
                if not frame["blank"] and len(self.first_words) < 200:
                    streams = [(s["i"], s["q"]) for s in frame["stream"]]
                    packed = sum(((i & 0xF) << 4 | (q & 0xF)) << (8 * n) for n, (i, q) in enumerate(streams))
                    self.first_words.append((frame["index"], packed))
                self.frame_index = frame["index"]
            # Commits and restarts wait in u_corr's port entries, so each is recorded from its written
            # notice with the cycle before the write, in which it left the entry. A restart notice
            # comes a cycle after the write, and one that follows a commit with start is that commit's.
            start_noticed = self.start_noticed
            self.start_noticed = False
            if corr.restart_written_valid.value == 1 and not start_noticed:
                records.append((cycle - 2, "restart", self.restarts_taken.pop(0)))
            if corr.commit_written_valid.value == 1:
                word = as_int(corr.commit_written.value)
                records.append((cycle - 1, "commit", word))
                self.start_noticed = PACKAGE["bk_commit_t"].unpack(word)["start"] == 1
            if corr.restart_valid.value == 1 and corr.restart_ready.value == 1:
                self.restarts_taken.append(as_int(corr.restart.value))
            if corr.update_valid.value == 1 and corr.update_ready.value == 1:
                records.append((cycle, "update", as_int(corr.update.value)))
            if corr.code_req_valid.value == 1 and corr.code_req_ready.value == 1:
                records.append((cycle, "code", as_int(corr.code_req.value)))
            if corr.dump_ready.value != 1:
                records.append((cycle, "ready_low"))
            elif corr.dump_valid.value == 1:
                records.append((cycle, "dump", as_int(corr.dump.value)))


class Stimulus:
    """Records bk_top's inputs and AXI4-Lite handshakes every core cycle, for the gate-level replay."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.lines = []
        self.handshakes = []

    async def run(self):
        dut = self.dut
        last = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = self.cycles.now()
            values = tuple(as_int(getattr(dut, name).value) for name in INPUTS)
            if values != last:
                self.lines.append(f"{cycle} " + " ".join(f"{value:x}" for value in values))
                last = values
            for kind, valid, ready, response in HANDSHAKES:
                if getattr(dut, valid).value == 1 and getattr(dut, ready).value == 1:
                    extra = f" {as_int(getattr(dut, response).value):x}" if response else ""
                    self.handshakes.append(f"{cycle} {kind}{extra}")

    def write(self, folder, start, samples, tables_cycle, end_cycle):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        header = f"{start} {samples} {tables_cycle} {end_cycle} {len(self.lines)}"
        (folder / "stimulus.txt").write_text("\n".join([header, *self.lines]) + "\n")
        (folder / "handshakes.txt").write_text("\n".join(self.handshakes) + "\n")


async def drive_fe(dut, words):
    """One fe_data word per fe_clk cycle, changed on the falling edge."""
    for word in words:
        await FallingEdge(dut.fe_clk)
        dut.fe_valid.value = 1
        dut.fe_data.value = int(word)


def find_lag(observed, words):
    """Offset from fe word number to sample index, from the first non-blank frames the correlator took."""
    first_index, first_word = observed[0]
    for position in range(min(len(words), 200)):
        if all(words[position + index - first_index] == word for index, word in observed):
            return first_index - position
    raise AssertionError("the frames at u_corr do not follow the fe words in order")


def pack_fe(samples):
    words = np.zeros(samples.shape[1], dtype=np.uint64)
    for stream in range(4):
        i_part = samples[stream, :, 0].astype(np.int64) & 0xF
        q_part = samples[stream, :, 1].astype(np.int64) & 0xF
        words |= ((i_part << 4 | q_part) << (8 * stream)).astype(np.uint64)
    return words


@cocotb.test()
async def top_pair_dumps(dut):
    """Slot 2 master on antenna 0 and slot 3 slave on antenna 1, dumps at u_corr against the model."""
    # TOP_PAIR_SAMPLES shortens the run for the gate-level replay, and TOP_PAIR_STIMULUS names the folder
    # that its stimulus is recorded in
    samples = int(os.environ.get("TOP_PAIR_SAMPLES", pair_check.SAMPLES))
    stimulus_folder = os.environ.get("TOP_PAIR_STIMULUS")
    cocotb.start_soon(watchdog(dut.clk, (samples + 3000) * FRAME_CYCLES))
    if not hasattr(dut, "u_corr"):
        raise AssertionError("bk_top has no u_corr instance yet, so the pair's dumps cannot be checked")
    await start_from_random_state(dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
    for name in ("fe_valid", "fe_data", "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bid",
                 "m_axi_bresp"):
        getattr(dut, name).value = 0
    Clock(dut.clk, CORE_PS, unit="ps").start(start_high=False)
    Clock(dut.fe_clk, pair_check.FE_PS, unit="ps").start(start_high=False)
    cycles = Cycles()
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
    stimulus = Stimulus(dut, cycles) if stimulus_folder else None
    if stimulus:
        cocotb.start_soon(stimulus.run())
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.fe_rst_n.value = 1

    # A Gold code through tap table entry 1, the signal on both antennas of band 0
    entry = pair_check.gold_entry()
    chips = codes.gold_chips(entry, pair_check.GOLD_INIT1, pair_check.GOLD_INIT2, pair_check.GOLD_LENGTH)
    rate = pair_check.code_rate()

    await axil.write_dword(reg("TAP_TAPS1", 1), entry.taps1)
    await axil.write_dword(reg("TAP_TAPS2", 1), entry.taps2)
    await axil.write_dword(reg("TAP_LENGTH", 1), pair_check.GOLD_DEGREE)
    await axil.write_dword(reg("TAP_RESET_COUNT", 1), 0)
    await axil.write_dword(reg("INGRESS_CTRL"), 0)
    await axil.write_dword(reg("CONTROL"), reg("CONTROL_ENABLE"))

    ports = CorrPorts(dut.u_corr, cycles)
    cocotb.start_soon(ports.run(dut.clk))
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    await ReadOnly()
    ports.load_tables()
    tables_cycle = cycles.now()
    await ClockCycles(dut.clk, 1)

    total = 12000
    chip_rate = rate / 2**32 * signals.SAMPLE_RATE
    band0 = signals.Band("b0", pair_check.IF_CYCLES * signals.SAMPLE_RATE, 1575.42e6, chip_rate)
    band1 = signals.Band("b1", 0.0, 1176.45e6, chip_rate)
    spread = signals.bits_to_chips(chips)
    satellite = signals.Satellite(azimuth_deg=0.0, elevation_deg=90.0, range_rate=0.0, range_accel=0.0,
                                  transmit_offset=0.0, carrier_phase0=(0.1, 0.0), codes=(spread, spread),
                                  cn0=70.0)
    signal = signals.SignalModel(bands=(band0, band1), satellites=[satellite],
                                 baseline=signals.Baseline(length=0.0, yaw_rate_dps=0.0),
                                 impairments=signals.Impairments(noise_sigma=2.0), seed=5)
    words = pack_fe(signal.samples(0, total, total))
    cocotb.start_soon(drive_fe(dut, words))

    # The sample index the correlator sees for fe word n is n + lag; the code starts at a code epoch of the signal
    while len(ports.first_words) < 100:
        await ClockCycles(dut.clk, 100)
    lag = find_lag(ports.first_words, words)
    now = await axil.read_dword(reg("SAMPLE_LO"))
    period = pair_check.CODE_PERIOD
    start = ((now + 400 - lag) // period + 1) * period + lag

    master, slave = pair_check.pair_configs()
    for word, value in enumerate(config_words(master)):
        await axil.write_dword(reg("CFG_FIRST", word), value)
    for word, value in enumerate(config_words(slave)):
        await axil.write_dword(reg("CFG_SECOND", word), value)
    await axil.write_dword(reg("APPLY_INDEX_LO"), start & 0xFFFF_FFFF)
    await axil.write_dword(reg("APPLY_INDEX_HI"), start >> 32)
    await axil.write_dword(reg("COMMIT"), 2 | reg("COMMIT_PAIR") | reg("COMMIT_START"))

    while ports.frame_index is None or ports.frame_index < start + samples:
        await ClockCycles(dut.clk, 1000)
    await FallingEdge(dut.clk)
    await ReadOnly()
    end_cycle = ports.last_cycle
    ports.records.append((end_cycle, "end"))
    if stimulus:
        stimulus.write(stimulus_folder, start, samples, tables_cycle, end_cycle)

    summary = pair_check.check_records(ports.records, start, samples)
    dut._log.info(f"lag {lag}, {summary}")
