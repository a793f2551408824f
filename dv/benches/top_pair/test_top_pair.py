"""A master and slave pair configured over AXI4-Lite, its dumps checked at u_corr against the lane model."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from bk_model import code as codes  # noqa: E402
from bk_model import lane  # noqa: E402
from bk_model import signal as signals  # noqa: E402
from bk_model.regs import Header  # noqa: E402
from packing import Package  # noqa: E402
from tbutil import start_from_random_state, watchdog  # noqa: E402

SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
CORE_PS = 2000
FE_PS = CORE_PS * FRAME_CYCLES

PACKAGE = Package()
REGS = Header()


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


def slot_config(fields):
    return lane.SlotConfig(**{name: fields[name] for name in lane.SlotConfig().as_dict()})


class CorrPorts:
    """Watches u_corr's ports every core cycle and keeps a lane model fed with what it took."""

    def __init__(self, corr):
        self.corr = corr
        self.model = lane.Correlator(SLOTS_PER_LANE, FRAME_CYCLES)
        self.cycle = 0
        self.frames = {}
        self.dumps = []
        self.commits = []
        self.ready_low = set()
        self.frame_index = None
        self.first_words = []

    def load_tables(self):
        tap_struct = PACKAGE["bk_tap_entry_t"]
        sec_struct = PACKAGE["bk_sec_entry_t"]
        taps = as_int(self.corr.tap_table.value)
        secs = as_int(self.corr.sec_table.value)
        for entry in range(16):
            value = tap_struct.unpack(taps >> (entry * tap_struct.width))
            self.model.tap_table[entry] = codes.TapEntry(value["length"], value["taps1"], value["taps2"],
                                                         value["reset_count"])
        for entry in range(8):
            value = sec_struct.unpack(secs >> (entry * sec_struct.width))
            self.model.sec_table[entry] = codes.SecEntry(value["length"], value["chips"])

    async def run(self, clock):
        corr = self.corr
        while True:
            await FallingEdge(clock)
            await ReadOnly()
            cycle = self.cycle
            self.cycle += 1
            if corr.frame_start.value == 1:
                frame = PACKAGE["bk_frame_t"].unpack(corr.frame.value)
                index = frame["index"]
                streams = tuple((s["i"], s["q"]) for s in frame["stream"])
                self.frames[index] = lane.Frame(index, cycle, streams, frame["blank"], frame["blanked"])
                if not frame["blank"] and len(self.first_words) < 200:
                    word = sum(((i & 0xF) << 4 | (q & 0xF)) << (8 * n) for n, (i, q) in enumerate(streams))
                    self.first_words.append((index, word))
                if index - 1 in self.frames:
                    self.model.frame(self.frames.pop(index - 1))
                self.frame_index = index
            if corr.commit_valid.value == 1 and corr.commit_ready.value == 1:
                commit = PACKAGE["bk_commit_t"].unpack(corr.commit.value)
                self.commits.append((cycle, commit))
                self.model.commit(cycle, commit["slot"], commit["pair"], commit["start"], commit["apply_index"],
                                  slot_config(commit["first"]), slot_config(commit["second"]))
            if corr.restart_valid.value == 1 and corr.restart_ready.value == 1:
                restart = PACKAGE["bk_restart_t"].unpack(corr.restart.value)
                self.model.restart(cycle, restart["slot"], restart["apply_index"], restart["carr_freq"],
                                   restart["code_rate"])
            if corr.update_valid.value == 1 and corr.update_ready.value == 1:
                value = PACKAGE["bk_update_t"].unpack(corr.update.value)
                value.pop("seq")
                self.model.update(cycle, lane.Update(**value))
            if corr.code_req_valid.value == 1 and corr.code_req_ready.value == 1:
                request = PACKAGE["bk_code_req_t"].unpack(corr.code_req.value)
                if request["write"] and request["addr"] < codes.WORDS_PER_LANE:
                    self.model.code_ram[request["lane"]].write(request["addr"], request["wdata"])
            if corr.dump_ready.value != 1:
                self.ready_low.add(cycle)
            elif corr.dump_valid.value == 1:
                self.dumps.append((cycle, PACKAGE["bk_dump_t"].unpack(corr.dump.value)))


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
    samples = 3500
    cocotb.start_soon(watchdog(dut.clk, (samples + 3000) * FRAME_CYCLES))
    if not hasattr(dut, "u_corr"):
        raise AssertionError("bk_top has no u_corr instance yet, so the pair's dumps cannot be checked")
    await start_from_random_state(dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
    for name in ("fe_valid", "fe_data", "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bid",
                 "m_axi_bresp"):
        getattr(dut, name).value = 0
    Clock(dut.clk, CORE_PS, unit="ps").start(start_high=False)
    Clock(dut.fe_clk, FE_PS, unit="ps").start(start_high=False)
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.fe_rst_n.value = 1

    # A Gold code through tap table entry 1, the signal on both antennas of band 0
    length, degree = 127, 7
    taps1, taps2 = signals.GOLD_PAIRS[degree]
    init1, init2 = 0x7F, 0x2D
    entry = codes.TapEntry(degree, taps1, taps2, 0)
    chips = codes.gold_chips(entry, init1, init2, length)
    rate = int(length / 640 * 2**32)
    if_cycles = 0.0173
    carrier = int(round(if_cycles * 2**32))

    await axil.write_dword(reg("TAP_TAPS1", 1), taps1)
    await axil.write_dword(reg("TAP_TAPS2", 1), taps2)
    await axil.write_dword(reg("TAP_LENGTH", 1), degree)
    await axil.write_dword(reg("TAP_RESET_COUNT", 1), 0)
    await axil.write_dword(reg("INGRESS_CTRL"), 0)
    await axil.write_dword(reg("CONTROL"), reg("CONTROL_ENABLE"))

    ports = CorrPorts(dut.u_corr)
    cocotb.start_soon(ports.run(dut.clk))
    await ClockCycles(dut.clk, 4)
    ports.load_tables()
    assert ports.model.tap_table[1] == entry, f"tap entry 1 reached the correlator as {ports.model.tap_table[1]}"

    total = 12000
    chip_rate = rate / 2**32 * signals.SAMPLE_RATE
    band0 = signals.Band("b0", if_cycles * signals.SAMPLE_RATE, 1575.42e6, chip_rate)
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
    period = 640
    start = ((now + 400 - lag) // period + 1) * period + lag

    master = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=0, code_src=lane.CODE_SRC_GOLD, code_index=1,
                             code_length=length, lfsr1_init=init1, lfsr2_init=init2, periods=1, spacing=16,
                             pull_in_set=0, track_set=1, carr_freq=carrier, code_rate=rate)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=0)
    for word, value in enumerate(config_words(master)):
        await axil.write_dword(reg("CFG_FIRST", word), value)
    for word, value in enumerate(config_words(slave)):
        await axil.write_dword(reg("CFG_SECOND", word), value)
    await axil.write_dword(reg("APPLY_INDEX_LO"), start & 0xFFFF_FFFF)
    await axil.write_dword(reg("APPLY_INDEX_HI"), start >> 32)
    await axil.write_dword(reg("COMMIT"), 2 | reg("COMMIT_PAIR") | reg("COMMIT_START"))

    while ports.frame_index is None or ports.frame_index < start + samples:
        await ClockCycles(dut.clk, 1000)
    end_cycle = ports.cycle - 1

    assert ports.commits, "the commit never reached the correlator"
    _, commit = ports.commits[0]
    assert commit["slot"] == 2 and commit["pair"] == 1 and commit["start"] == 1
    assert commit["apply_index"] == start
    assert slot_config(commit["first"]) == master and slot_config(commit["second"]).role == lane.ROLE_SLAVE

    output = lane.DumpOutput(SLOTS_PER_LANE)
    delivered, dropped = output.run(ports.model.dumps, lambda cycle: cycle not in ports.ready_low,
                                    end_cycle - 3 * FRAME_CYCLES)
    seen = [(cycle, dump) for cycle, dump in ports.dumps if cycle <= end_cycle - 3 * FRAME_CYCLES]
    pair_dumps = [dump for _, dump in seen if dump["slot"] == 2 and dump["role"] == lane.ROLE_MASTER]
    assert len(pair_dumps) >= 3, f"only {len(pair_dumps)} pair dumps of slot 2"
    errors = []
    if len(seen) != len(delivered):
        errors.append(f"{len(seen)} dumps at u_corr, model {len(delivered)}")
    for (cycle, dump), (model_cycle, expected) in zip(seen, delivered):
        want = {name: getattr(expected, name) for name in lane.Dump.FIELDS}
        got = {name: dump[name] for name in lane.Dump.FIELDS}
        if got != want or cycle != model_cycle:
            diff = {name: (got[name], want[name]) for name in want if got[name] != want[name]}
            errors.append(f"dump of slot {expected.slot} at {expected.index}: cycle {cycle}, model {model_cycle}, "
                          f"fields (seen, model) {diff}")
    assert not dropped and not errors, "\n".join(errors[:10])
    dut._log.info(f"lag {lag}, start {start}, {len(pair_dumps)} pair dumps, all {len(seen)} dumps match the model")
    for dump in pair_dumps[1:]:
        prompt = dump["prompt_i"] ** 2 + dump["prompt_q"] ** 2
        assert prompt > 2 * (dump["early_i"] ** 2 + dump["early_q"] ** 2), "no prompt peak on the pair's signal"
