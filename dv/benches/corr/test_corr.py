"""bk_corr tests against the lane model."""

import bisect
import math
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import stimulus
from bk_model import code as codes
from bk_model import lane
from bk_model import signal as signals
from harness import FRAME_CYCLES, LANES, SLOTS, SLOTS_PER_LANE, CorrBench, find_code_rams, rate_word
from tbutil import watchdog

STREAM_BAND1 = (1, 3)


async def start_bench(dut, cycles, **options):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = CorrBench(dut, **options)
    stimulus.load_tables(bench.model, bench.rng)
    await bench.start()
    return bench


def load_memory(bench, count=3, lengths=(200, 1200), lanes=range(LANES)):
    """Random memory codes 0 .. count-1 in each lane; returns [(index, length)] per lane."""
    loaded = [[] for _ in range(LANES)]
    for lane_number in lanes:
        for index in range(count):
            length = bench.rng.randrange(*lengths)
            stimulus.load_memory_code(bench, lane_number, index, stimulus.random_chips(bench.rng, length))
            loaded[lane_number].append((index, length))
    return loaded


def lane_of(slot):
    return slot // SLOTS_PER_LANE


def read_cycle(bench, slot, index):
    return bench.frame_origin + index * FRAME_CYCLES + slot % SLOTS_PER_LANE


def epoch_samples(start, length, rate, count):
    """Samples of the first `count` code epochs after a restart at `start`, with a fixed rate."""
    return [start + -(-n * length * 2**32 // rate) - 1 for n in range(1, count + 1)]


def dumps_of(bench, slot):
    return [entry.value for entry in bench.dumps if entry.value["slot"] == slot]


def accumulators_zero(dump, slave=False):
    names = ("slave_i", "slave_q") if slave else ("early_i", "early_q", "prompt_i", "prompt_q",
                                                  "late_i", "late_q")
    return all(dump[name] == 0 for name in names)


def random_pairs(bench, memory, now, share=0.35, off=0.3):
    rng = bench.rng
    for pair in range(SLOTS // 2):
        master = 2 * pair
        codes_here = memory[lane_of(master)]
        choice = rng.random()
        start = now + rng.randrange(60, 600)
        if choice < off:
            continue
        if choice < off + share:
            first = stimulus.random_single(rng, lane.ROLE_MASTER, codes_here)
            second = stimulus.random_slave(rng, first)
            bench.commit(master, first, second, pair=True, start=True, apply_index=start)
        else:
            bench.commit(master, stimulus.random_single(rng, memory_codes=codes_here), start=True,
                         apply_index=start)
            if choice < 0.85:
                bench.commit(master + 1, stimulus.random_single(rng, memory_codes=codes_here), start=True,
                             apply_index=now + rng.randrange(60, 600))


def arm_epochs(bench, first, last, spacing=650):
    for epoch in range(first, last, spacing):
        bench.arm_epoch(epoch + bench.rng.randrange(0, 100))


@cocotb.test()
async def corr_random(dut):
    """Random singles and pairs on fixed seeds, with loop updates, epochs and output backpressure."""
    samples = 3000
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    memory = load_memory(bench)
    await bench.until_idle()
    stimulus.LoopStandIn(bench, bench.rng)
    bench.dump_ready = lambda cycle: ((cycle * 0x9E3779B1) >> 13) & 3 != 0
    now = bench.index_now()
    random_pairs(bench, memory, now)
    arm_epochs(bench, now + 700, now + samples)
    await bench.until_index(now + samples)
    await bench.finish()
    bench.expect(len(bench.dumps) > 40, f"only {len(bench.dumps)} dumps")
    bench.expect(len(bench.update_results) > 30, f"only {len(bench.update_results)} loop updates were taken")
    bench.report()


@cocotb.test()
async def corr_gold(dut):
    """Every Gold tap entry, and a pair on a Gold signal from the signal generator."""
    samples = 3200
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    rng = bench.rng

    # The signal generator builds Gold codes on its own; both must give the same chips
    for degree, (taps1, taps2) in signals.GOLD_PAIRS.items():
        for reset_count in (0, 100):
            entry = codes.TapEntry(degree, taps1, taps2, reset_count)
            init1, init2 = rng.randrange(1, 1 << degree), rng.randrange(1, 1 << degree)
            ours = codes.gold_chips(entry, init1, init2, 1000)
            theirs = signals.gold_bits(degree, taps1, taps2, init1, init2, 1000, reset_count)
            assert ours == [int(bit) for bit in theirs], f"Gold degree {degree} differs from the signal generator"

    # A strong Gold signal on both antennas of band 0
    entry_number = 0
    length = stimulus.gold_length(entry_number)
    init1, init2 = 0x7F, 0x2B
    chips = codes.gold_chips(bench.model.tap_table[entry_number], init1, init2, length)
    code_rate_word = stimulus.rate_for(length, 640)
    if_word = rate_word(0.0123)
    now = bench.index_now()
    start = now + 200
    chip_rate = code_rate_word / 2**32 * signals.SAMPLE_RATE
    band = signals.Band("b0", if_word / 2**32 * signals.SAMPLE_RATE, 1575.42e6, chip_rate)
    band1 = signals.Band("b1", 0.0, 1176.45e6, chip_rate)
    spread = signals.bits_to_chips(chips)
    satellite = signals.Satellite(
        azimuth_deg=0.0, elevation_deg=90.0, range_rate=0.0, range_accel=0.0,
        transmit_offset=-start / signals.SAMPLE_RATE, carrier_phase0=(0.0, 0.0),
        codes=(spread, spread), cn0=70.0)
    model = signals.SignalModel(bands=(band, band1), satellites=[satellite],
                                baseline=signals.Baseline(length=0.0, yaw_rate_dps=0.0),
                                impairments=signals.Impairments(noise_sigma=2.0), seed=7)
    bench.source.use_signal(model, now + samples + 2000)
    tracker = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=0, code_src=lane.CODE_SRC_GOLD,
                              code_index=entry_number, code_length=length, lfsr1_init=init1, lfsr2_init=init2,
                              periods=1, spacing=16, carr_freq=lane.wrap32(if_word), code_rate=code_rate_word)
    bench.commit(0, tracker, lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0), pair=True, start=True,
                 apply_index=start)

    # Every tap entry on the other slots
    entries = sorted(stimulus.GOLD_ENTRIES) + list(range(8, 16))
    for slot in range(2, SLOTS):
        entry = entries[slot % len(entries)]
        config = stimulus.random_single(rng, lane.ROLE_SINGLE, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=entry,
                         code_length=stimulus.gold_length(entry),
                         code_rate=stimulus.rate_for(stimulus.gold_length(entry), rng.randrange(520, 1400)))
        bench.commit(slot, config, start=True, apply_index=now + rng.randrange(50, 500))
    stimulus.LoopStandIn(bench, rng, skip={0})
    arm_epochs(bench, now + 800, now + samples)
    await bench.until_index(now + samples)
    await bench.finish()

    tracked = [dump for dump in dumps_of(bench, 0) if dump["generation"] == 1][:3]
    bench.expect(tracked, "the tracking pair never dumped")
    for dump in tracked:
        prompt = dump["prompt_i"] ** 2 + dump["prompt_q"] ** 2
        early = dump["early_i"] ** 2 + dump["early_q"] ** 2
        late = dump["late_i"] ** 2 + dump["late_q"] ** 2
        bench.expect(prompt > 2 * early and prompt > 2 * late, f"no prompt peak on the Gold signal: {dump}")
        angle = math.atan2(dump["slave_q"] * dump["prompt_i"] - dump["slave_i"] * dump["prompt_q"],
                           dump["slave_i"] * dump["prompt_i"] + dump["slave_q"] * dump["prompt_q"])
        bench.expect(abs(angle) < 0.3, f"slave and master prompts {angle / (2 * math.pi):.3f} cycle apart")
    bench.report()


@cocotb.test()
async def corr_memory(dut):
    """Random memory codes in all 14 places of every lane, and codes 14 and 15 that read nothing."""
    samples = 3000
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 40000)
    rng = bench.rng
    memory = load_memory(bench, count=14, lengths=(300, 1100))
    # One full-length code per lane
    for lane_number in range(LANES):
        stimulus.load_memory_code(bench, lane_number, 13, stimulus.random_chips(rng, 4096))
        memory[lane_number][13] = (13, 4096)
    await bench.until_idle()
    now = bench.index_now()
    for slot in range(SLOTS):
        codes_here = list(memory[lane_of(slot)])
        if slot % 9 == 5:
            codes_here = [(14, 500), (15, 700)]
        config = stimulus.random_single(rng, memory_codes=codes_here, gold=False)
        if config.code_index == 13 and config.code_length == 4096:
            config = replace(config, code_rate=0xC000_0000)
        bench.commit(slot, config, start=True, apply_index=now + rng.randrange(50, 600))
    stimulus.LoopStandIn(bench, rng)

    # Host reads of words in use while the lanes run
    for number in range(200):
        bench.code_read(rng.randrange(LANES), rng.randrange(codes.WORDS_PER_LANE),
                        not_before=bench.cycle + 1000 + number * 300)
    bench.code_read(1, codes.WORDS_PER_LANE + 5)
    arm_epochs(bench, now + 800, now + samples)
    await bench.until_index(now + samples)
    await bench.finish()
    bench.expect(bench.code_responses and len(bench.dumps) > 40,
                 f"{len(bench.code_responses)} code responses and {len(bench.dumps)} dumps are too few")
    bench.report()


@cocotb.test()
async def corr_boc(dut):
    """BOC(1,1) on every running slot, early-late spacings from 0 to 31."""
    samples = 2500
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    rng = bench.rng
    memory = load_memory(bench)
    await bench.until_idle()
    now = bench.index_now()
    for slot in range(0, SLOTS, 2):
        config = stimulus.random_single(rng, lane.ROLE_MASTER, memory[lane_of(slot)], boc=1, secondary=0)
        config = replace(config, spacing=(slot // 2) % 32)
        if slot % 4 == 0:
            bench.commit(slot, config, stimulus.random_slave(rng, config), pair=True, start=True,
                         apply_index=now + rng.randrange(50, 500))
        else:
            bench.commit(slot, replace(config, role=lane.ROLE_SINGLE), start=True,
                         apply_index=now + rng.randrange(50, 500))
            bench.commit(slot + 1, replace(config, role=lane.ROLE_SINGLE, boc=0, spacing=rng.randrange(17)),
                         start=True, apply_index=now + rng.randrange(50, 500))
    stimulus.LoopStandIn(bench, rng)
    arm_epochs(bench, now + 700, now + samples)
    await bench.until_index(now + samples)
    await bench.finish()
    bench.expect(len(bench.dumps) > 40, f"only {len(bench.dumps)} dumps")
    bench.report()


@cocotb.test()
async def corr_secondary(dut):
    """Secondary codes of every table entry, with sync, count adjusts and full integrations."""
    samples = 4000
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    rng = bench.rng
    now = bench.index_now()
    for master_slot in range(0, SLOTS, 2):
        configs = []
        for slot in (master_slot, master_slot + 1):
            entry = rng.choice([0, 4, 7])
            length = stimulus.gold_length(entry)
            config = stimulus.random_single(rng, gold=True, secondary=1)
            configs.append(replace(config, code_src=lane.CODE_SRC_GOLD, code_index=entry, code_length=length,
                                   sec_index=slot % 8, periods=rng.randrange(1, 21),
                                   code_rate=stimulus.rate_for(length, rng.randrange(30, 200))))
        if rng.random() < 0.4:
            master = replace(configs[0], role=lane.ROLE_MASTER)
            bench.commit(master_slot, master, stimulus.random_slave(rng, master), pair=True, start=True,
                         apply_index=now + rng.randrange(50, 500))
        else:
            for slot, config in zip((master_slot, master_slot + 1), configs):
                bench.commit(slot, config, start=True, apply_index=now + rng.randrange(50, 500))
    stimulus.LoopStandIn(bench, rng, adjust_chance=0.5)
    arm_epochs(bench, now + 700, now + samples, spacing=900)
    await bench.until_index(now + samples)
    await bench.finish()
    synced = [entry for entry in bench.dumps if entry.value["sec_sync"] and entry.value["full_periods"]]
    bench.expect(synced, "no dump ran with secondary sync and full integration")
    bench.report()


@cocotb.test()
async def corr_roles(dut):
    """OFF, SINGLE, MASTER and SLAVE, and the changes between them, with status reads."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    now = bench.index_now()

    def single(role=lane.ROLE_SINGLE):
        config = stimulus.random_single(rng, role, gold=True, samples=(520, 700))
        return replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=127,
                       code_rate=stimulus.rate_for(127, 560))

    # Slot 0: configured without a start, idle until a restart arrives on the restart port
    bench.commit(0, single())
    # Slots 2 and 3: a pair, later split by turning the slave OFF and then the master OFF
    master = single(lane.ROLE_MASTER)
    bench.commit(2, master, stimulus.random_slave(rng, master), pair=True, start=True, apply_index=now + 100)
    # Slots 4 and 5: a running single that becomes a master without a restart
    bench.commit(4, single(), start=True, apply_index=now + 120)
    # Slots 6 and 7: two singles, the odd one on its own
    bench.commit(6, single(), start=True, apply_index=now + 140)
    bench.commit(7, single(), start=True, apply_index=now + 160)
    # Slots 30 and 31: a pair whose master is later turned OFF, leaving the slave idle
    master = single(lane.ROLE_MASTER)
    bench.commit(30, master, stimulus.random_slave(rng, master), pair=True, start=True, apply_index=now + 90)
    # A start whose apply sample has already passed
    bench.commit(60, single(), start=True, apply_index=now - 1000)
    # A restart and an update to an OFF slot
    bench.restart(9, now + 50, 1234, rate_word(0.2))
    bench.update(lane.Update(slot=10, generation=0, apply_index=now + 60))
    await bench.until_index(now + 700)
    status_idle = await bench.read_status(0)
    bench.restart(0, bench.index_now() + 20, rate_word(0.01), rate_word(0.22))
    await bench.until_index(now + 1300)

    # Split pair 2/3 and make 4 a master of a new slave
    bench.commit(3, lane.SlotConfig())
    master = replace(single(lane.ROLE_MASTER), code_rate=bench.model.slots[4].config.code_rate)
    bench.commit(4, master, stimulus.random_slave(rng, master), pair=True)
    bench.commit(30, lane.SlotConfig())
    # A restart and an update sent to a slave slot
    bench.restart(31, bench.index_now() + 10, 99, rate_word(0.3))
    bench.update(lane.Update(slot=31, generation=0, apply_index=bench.index_now() + 30))
    await bench.until_index(now + 2400)
    bench.commit(2, lane.SlotConfig())
    bench.commit(4, single())
    await bench.until_index(now + 3400)
    statuses = {slot: await bench.read_status(slot) for slot in (0, 2, 3, 4, 5, 6, 7, 30, 31, 60)}
    await bench.finish()

    bench.expect(status_idle["role"] == lane.ROLE_SINGLE and status_idle["restart_pending"] == 0,
                 f"slot 0 configured without a start reads {status_idle}")
    early = [d for d in dumps_of(bench, 0) if lane.index_diff(d["index"], now + 700) < 0]
    bench.expect(not early, "an idle single dumped before its restart")
    bench.expect(dumps_of(bench, 0), "slot 0 never ran after its restart")
    roles_2 = [(d["index"], d["role"]) for d in dumps_of(bench, 2)]
    bench.expect(any(role == lane.ROLE_MASTER for _, role in roles_2), "pair 2/3 made no pair dump")
    bench.expect(any(role == lane.ROLE_SINGLE for _, role in roles_2), "master 2 never dumped alone")
    for index, role in roles_2:
        if role == lane.ROLE_SINGLE:
            later = [r for i, r in roles_2 if lane.index_diff(i, index) > 0]
            bench.expect(lane.ROLE_MASTER not in later, "master 2 paired again after its slave was turned OFF")
    bench.expect(any(d["role"] == lane.ROLE_MASTER for d in dumps_of(bench, 4)), "slot 4 never dumped as a pair")
    bench.expect(dumps_of(bench, 7) and all(d["role"] == lane.ROLE_SINGLE for d in dumps_of(bench, 7)),
                 "the single in odd slot 7 did not dump as a single")
    bench.expect(not dumps_of(bench, 31) and not dumps_of(bench, 3), "a slave dumped on its own")
    bench.expect(dumps_of(bench, 60), "a start with a passed apply sample never applied")
    for slot, status in statuses.items():
        expected = bench.model.status(slot, bench.cycle)
        bench.expect(status["role"] == expected["role"] and status["generation"] == expected["generation"],
                     f"slot {slot} status {status}, model {expected}")
    bench.report()


@cocotb.test()
async def corr_all_dump(dut):
    """Every slot dumps on one sample, first as 112 singles, then as 56 pairs."""
    bench = await start_bench(dut, 150000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    now = bench.index_now()
    start = now + 200
    for slot in range(SLOTS):
        config = stimulus.random_single(rng, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate)
        bench.commit(slot, config, start=True, apply_index=start)
    # The pair commits land at the second dump, so the third is made of pairs
    first, second, third = epoch_samples(start, length, rate, 3)
    await bench.until_index(first + 60)
    for slot in range(0, SLOTS, 2):
        config = replace(bench.model.slots[slot].config, role=lane.ROLE_MASTER)
        bench.commit(slot, config, stimulus.random_slave(rng, config), pair=True)
    await bench.until_index(third + 200)
    await bench.finish()
    for index, count, role in ((first, SLOTS, lane.ROLE_SINGLE), (second, SLOTS, lane.ROLE_SINGLE),
                               (third, SLOTS // 2, lane.ROLE_MASTER)):
        made = [entry.value for entry in bench.dumps if entry.value["index"] == index]
        bench.expect(len(made) == count and all(d["role"] == role for d in made),
                     f"{len(made)} dumps at sample {index}, {count} of role {role} expected")
    bench.expect(bench.read_counters()["overrun"] == 0, "a dump was dropped with the output always ready")
    bench.report()


@cocotb.test()
async def corr_overrun(dut):
    """The dump output stalls long enough for every lane FIFO to overflow, then drains."""
    bench = await start_bench(dut, 250000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 560)
    now = bench.index_now()
    for slot in range(SLOTS):
        config = stimulus.random_single(rng, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate)
        # Dumps of one lane fall at least three samples apart, so overrun events never queue up
        bench.commit(slot, config, start=True, apply_index=now + 100 + 3 * (slot % SLOTS_PER_LANE) + (slot // 28))
    stall_from = bench.cycle + 800 * FRAME_CYCLES
    stall_to = stall_from + 1500 * FRAME_CYCLES
    bench.dump_ready = lambda cycle: not (stall_from <= cycle < stall_to)
    await bench.until_index(now + 3200)
    await bench.finish()
    lanes = {dump.lane for dump in bench.expected_dropped}
    bench.expect(lanes == set(range(LANES)), f"only lanes {sorted(lanes)} overflowed")
    kinds = [event[0] for event in bench.seen_events]
    bench.expect(kinds.count(lane.EV_DUMP_OVERRUN) == len(bench.expected_dropped),
                 f"{kinds.count(lane.EV_DUMP_OVERRUN)} overrun events for {len(bench.expected_dropped)} dropped dumps")
    bench.report()


@cocotb.test()
async def corr_gaps(dut):
    """Blank and blanked samples, single and in runs, which every slot skips identically."""
    samples = 3000
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    rng = bench.rng
    now = bench.index_now()
    for start in range(now + 300, now + samples, 400):
        run = rng.choice([1, 2, 7, 40, 150])
        bench.source.blank.update(range(start, start + run))
    bench.source.blanked.update(rng.sample(range(now, now + samples), 200))
    memory = load_memory(bench, lanes=range(LANES))
    await bench.until_idle()
    now = bench.index_now()
    # Twins: the same config and start in lanes 0 and 2 must dump the same values
    twins = []
    for offset in range(0, SLOTS_PER_LANE, 2):
        config = stimulus.random_single(rng, lane.ROLE_MASTER, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD)
        start = now + rng.randrange(50, 400)
        slave = stimulus.random_slave(rng, config)
        for base in (0, 2 * SLOTS_PER_LANE):
            bench.commit(base + offset, config, slave, pair=True, start=True, apply_index=start)
        twins.append((offset, 2 * SLOTS_PER_LANE + offset))
    for offset in range(SLOTS_PER_LANE, 2 * SLOTS_PER_LANE):
        bench.commit(offset, stimulus.random_single(rng, memory_codes=memory[1]), start=True,
                     apply_index=now + rng.randrange(50, 400))
    arm_epochs(bench, now + 700, now + samples)
    await bench.until_index(now + samples)
    await bench.finish()
    compared = 0
    for first, second in twins:
        ours = [{k: v for k, v in d.items() if k != "slot"} for d in dumps_of(bench, first)]
        theirs = [{k: v for k, v in d.items() if k != "slot"} for d in dumps_of(bench, second)]
        bench.expect(ours == theirs, f"slots {first} and {second} dumped differently across the gaps")
        compared += len(ours)
    bench.expect(compared > 20, f"only {compared} twin dumps to compare")
    bench.report()


@cocotb.test()
async def corr_restart_parked(dut):
    """A restart parked one code period ahead while the slot keeps dumping and updates arrive."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    now = bench.index_now()
    master = stimulus.random_single(rng, lane.ROLE_MASTER, gold=True)
    master = replace(master, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate,
                     periods=1)
    for slot in (0, 40, 86):
        bench.commit(slot, master, stimulus.random_slave(rng, master), pair=True, start=True,
                     apply_index=now + 100)
    loop = stimulus.LoopStandIn(bench, rng, max_wait=3000)
    await bench.until_index(now + 1400)

    park = bench.index_now() + 640
    restart_freq = lane.wrap32(rng.randrange(-2**28, 2**28))
    restart_rate = stimulus.rate_for(length, 590)
    written = bench.cycle
    for slot in (0, 40, 86):
        bench.restart(slot, park, restart_freq, restart_rate)
    await bench.until_index(park + 2600)
    await bench.finish()

    for slot in (0, 40, 86):
        dumps = dumps_of(bench, slot)
        old = [d for d in dumps if d["generation"] == 1]
        new = [d for d in dumps if d["generation"] == 2]
        bench.expect(old and new, f"slot {slot}: {len(old)} old and {len(new)} new dumps")
        bench.expect(all(lane.index_diff(d["index"], park) < 0 for d in old),
                     f"slot {slot} made an old-generation dump after the restart")
        if not new:
            continue
        bench.expect(new[0]["carr_freq"] == restart_freq and new[0]["code_rate"] == restart_rate,
                     f"slot {slot}: the first dump after the restart runs on {new[0]['carr_freq']}, "
                     f"{new[0]['code_rate']}, not the restart's words")
        bench.expect(new[0]["samples"] == lane.index_diff(new[0]["index"], park) + 1,
                     f"first integration after the restart starts at {new[0]['index'] - new[0]['samples'] + 1}, "
                     f"not {park}")
        new_words = {restart_freq} | {u.carr_freq for u in loop.sent if u.slot == slot and u.generation == 2}
        for dump in new:
            bench.expect(dump["carr_freq"] in new_words,
                         f"slot {slot} runs on an old-generation word after the restart")
    stale = [(cycle, u) for cycle, u, kept in bench.update_results if cycle > written and u.generation == 1]
    bench.expect(stale, "no old-generation update arrived while the restart was parked")
    bench.report()


@cocotb.test()
async def corr_update_after_restart(dut):
    """A loop update stored before a restart and falling due after it is discarded."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    now = bench.index_now()
    for slot in (0, 2):
        config = stimulus.random_single(rng, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate)
        bench.commit(slot, config, start=True, apply_index=now + 100)
    first = epoch_samples(now + 100, length, rate, 1)[0]
    await bench.until_index(first + 20)
    sent = {}
    for slot, restart_offset in ((0, 100), (2, 400)):
        dump = dumps_of(bench, slot)[-1]
        update = lane.Update(slot=slot, generation=dump["generation"], apply_index=dump["index"] + 256,
                             carr_freq=lane.wrap32(dump["carr_freq"] + 777), code_rate=dump["code_rate"])
        bench.update(update)
        await bench.until_idle()
        sent[slot] = update
        # Slot 0 restarts before the update falls due; slot 2 restarts after it, while still pending
        bench.restart(slot, dump["index"] + restart_offset, lane.wrap32(rng.randrange(-2**27, 2**27)), rate)
    discards_before = bench.read_counters()["discard"]
    await bench.until_index(first + 2000)
    await bench.finish()
    for slot, update in sent.items():
        bench.expect(all(d["carr_freq"] != update.carr_freq for d in dumps_of(bench, slot)),
                     f"slot {slot} applied an update stored before its restart")
    discarded = bench.read_counters()["discard"] - discards_before
    bench.expect(discarded == 2, f"{discarded} updates discarded, 2 expected")
    bench.report()


@cocotb.test()
async def corr_generation_alias(dut):
    """Sixteen restarts written before the first applies share one generation, so an older update stays old."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    now = bench.index_now()
    slot = 5
    config = stimulus.random_single(rng, gold=True)
    config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate)
    bench.commit(slot, config, start=True, apply_index=now + 100)
    first = epoch_samples(now + 100, length, rate, 1)[0]
    await bench.until_index(first + 20)

    # The restarts park past the update's apply sample, and the update comes after all of them
    dump = dumps_of(bench, slot)[-1]
    park = dump["index"] + 1500
    words = [lane.wrap32(rng.randrange(-2**27, 2**27)) for _ in range(16)]
    for word in words:
        bench.restart(slot, park, word, rate)
    await bench.until_idle()
    update = lane.Update(slot=slot, generation=dump["generation"], apply_index=dump["index"] + 256,
                         carr_freq=lane.wrap32(dump["carr_freq"] + 777), code_rate=dump["code_rate"])
    discards_before = bench.read_counters()["discard"]
    bench.update(update)
    await bench.until_idle()
    await bench.until_index(park + 1400)
    await bench.finish()

    bench.expect(bench.read_counters()["discard"] - discards_before == 1,
                 "the update of the old generation was not discarded")
    dumps = dumps_of(bench, slot)
    bench.expect(all(d["carr_freq"] != update.carr_freq for d in dumps),
                 "the slot ran on an update older than sixteen restarts")
    new = [d for d in dumps if lane.index_diff(d["index"], park) >= 0]
    bench.expect(new and all(d["generation"] == (dump["generation"] + 1) & lane.GEN_MASK for d in new),
                 f"dumps after the restart carry generations {sorted({d['generation'] for d in new})}, "
                 f"not one step on from {dump['generation']}")
    bench.expect(new and new[0]["carr_freq"] == words[-1], "the last restart written did not stand")
    bench.report()


@cocotb.test()
async def corr_pair_commit_offsets(dut):
    """A pair commit taken at every cycle offset around the master's and the slave's dumps."""
    bench = await start_bench(dut, 250000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 560)
    offsets = list(range(-6, 13))
    bench.source.zero_streams = set(STREAM_BAND1)
    now = bench.index_now()
    start = now + 100
    pairs = []
    slots_used = {(2 * number) % SLOTS_PER_LANE + SLOTS_PER_LANE * (number % LANES) for number in range(len(offsets))}
    assert len(slots_used) == len(offsets)
    for number, offset in enumerate(offsets):
        master_slot = (2 * number) % SLOTS_PER_LANE + SLOTS_PER_LANE * (number % LANES)
        master = stimulus.random_single(rng, lane.ROLE_MASTER, gold=True)
        master = replace(master, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate,
                         band=0, periods=1)
        slave = replace(stimulus.random_slave(rng, master), band=0)
        # Two samples between pairs keep their commit windows apart
        pair_start = start + 2 * number
        bench.commit(master_slot, master, slave, pair=True, start=True, apply_index=pair_start)
        pairs.append((master_slot, offset, master, slave, pair_start))
    await bench.until_index(start + 700)

    plans = []
    for master_slot, offset, master, slave, pair_start in pairs:
        epochs = epoch_samples(pair_start, length, rate, 3)
        target = epochs[1]
        taken = read_cycle(bench, master_slot, target) + offset
        entry = bench.commit(master_slot, replace(master, band=1), replace(slave, band=1), pair=True,
                             not_before=taken)
        plans.append((master_slot, offset, target, epochs[2], taken, entry))
    bench.commits.queue = type(bench.commits.queue)(sorted(bench.commits.queue, key=lambda e: e.not_before))
    await bench.until_index(start + 2400)
    await bench.finish()

    for master_slot, offset, target, after, taken, entry in plans:
        bench.expect(entry.taken == taken, f"pair {master_slot}: commit taken in cycle {entry.taken}, planned {taken}")
        dumps = {d["index"]: d for d in dumps_of(bench, master_slot)}
        for dump in dumps.values():
            bench.expect(accumulators_zero(dump) == accumulators_zero(dump, slave=True),
                         f"pair {master_slot} sample {dump['index']}: master and slave on different configs")
        if after not in dumps:
            bench.expect(False, f"pair {master_slot} made no dump at sample {after}")
            continue
        applies_now = taken <= read_cycle(bench, master_slot, target) - 2
        bench.expect(accumulators_zero(dumps[after]) == applies_now,
                     f"pair {master_slot}, offset {offset}: commit applied at the wrong dump")
    bench.report()


@cocotb.test()
async def corr_commit_at_dump(dut):
    """A shadowed write taken at every cycle offset around that slot's dump."""
    bench = await start_bench(dut, 250000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 560)
    offsets = list(range(-6, 13))
    bench.source.zero_streams = set(STREAM_BAND1)
    now = bench.index_now()
    start = now + 100
    slots = []
    for number, offset in enumerate(offsets):
        slot = number * 5 % SLOTS
        config = stimulus.random_single(rng, gold=True)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate,
                         band=0)
        slot_start = start + 2 * number
        bench.commit(slot, config, start=True, apply_index=slot_start)
        slots.append((slot, offset, config, slot_start))
    await bench.until_index(start + 700)
    plans = []
    for slot, offset, config, slot_start in slots:
        epochs = epoch_samples(slot_start, length, rate, 3)
        taken = read_cycle(bench, slot, epochs[1]) + offset
        entry = bench.commit(slot, replace(config, band=1), not_before=taken)
        plans.append((slot, offset, epochs[1], epochs[2], taken, entry))
    bench.commits.queue = type(bench.commits.queue)(sorted(bench.commits.queue, key=lambda e: e.not_before))
    await bench.until_index(start + 2400)
    await bench.finish()
    for slot, offset, target, after, taken, entry in plans:
        bench.expect(entry.taken == taken, f"slot {slot}: commit taken in cycle {entry.taken}, planned {taken}")
        dumps = {d["index"]: d for d in dumps_of(bench, slot)}
        if target not in dumps or after not in dumps:
            bench.expect(False, f"slot {slot} made no dump at sample {target} or {after}")
            continue
        applies_now = taken <= read_cycle(bench, slot, target) - 2
        bench.expect(accumulators_zero(dumps[after]) == applies_now,
                     f"slot {slot}, offset {offset}: commit applied at the wrong dump")
        bench.expect(not accumulators_zero(dumps[target]), f"slot {slot} was on the zero stream before its commit")
    bench.report()


@cocotb.test()
async def corr_rel_half_wrap(dut):
    """A slave whose relative phase sits at the half-cycle wrap, on a signal half a cycle apart."""
    samples = 5000
    bench = await start_bench(dut, (samples + 1500) * FRAME_CYCLES + 20000)
    length, rate = 127, stimulus.rate_for(127, 520)
    entry = bench.model.tap_table[0]
    chips = np.array(signals.bits_to_chips(codes.gold_chips(entry, 0x55, 0x33, length)))
    if_cycles = 0.0071
    now = bench.index_now()
    start = now + 100

    class HalfCycleSignal:
        """Band 0 on both antennas, antenna 1 half a carrier cycle ahead, with noise."""

        def samples(self, first, count, total):
            index = np.arange(first, first + count) - start
            code_phase = (index * rate) // 2**32
            replica = chips[np.mod(code_phase, length)]
            phase = 2 * np.pi * if_cycles * index
            noise = np.random.default_rng(first).normal(0, 1.0, size=(4, count, 2))
            out = np.zeros((4, count, 2))
            for stream, offset in ((0, 0.0), (2, np.pi)):
                out[stream, :, 0] = 5 * replica * np.cos(phase + offset)
                out[stream, :, 1] = 5 * replica * np.sin(phase + offset)
            return np.clip(np.rint(out + noise), -8, 7).astype(np.int8)

    bench.source.use_signal(HalfCycleSignal(), 0)
    master = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=0, code_src=lane.CODE_SRC_GOLD, code_index=0,
                             code_length=length, lfsr1_init=0x55, lfsr2_init=0x33, periods=1, spacing=8,
                             carr_freq=lane.wrap32(round(if_cycles * 2**32)), code_rate=rate)
    for slot, rel_freq in ((0, 0), (2, 1 << 12), (4, -(1 << 12))):
        bench.commit(slot, master, lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=rel_freq),
                     pair=True, start=True, apply_index=start)
    # Slot 2 and 4 are stepped to plus and minus half a cycle and dither across it
    half_steps = {2: [2**30, 2**30 - 1], 4: [-(2**31)]}

    def on_dump(cycle, dump):
        slot = dump["slot"]
        if slot not in (2, 4):
            return
        steps = half_steps[slot]
        step = steps.pop(0) if steps else 0
        rel = -dump["rel_freq"]
        update = lane.Update(slot=slot, generation=dump["generation"], apply_index=dump["index"] + 256,
                             carr_freq=dump["carr_freq"], code_rate=dump["code_rate"], rel_freq=rel,
                             rel_phase_step=step)
        bench.update(update, not_before=cycle + 100)

    bench.dump_listeners.append(on_dump)
    arm_epochs(bench, now + 400, now + samples, spacing=300)
    await bench.until_index(now + samples)
    await bench.finish()

    for dump in dumps_of(bench, 0)[1:]:
        angle = math.atan2(dump["slave_q"] * dump["prompt_i"] - dump["slave_i"] * dump["prompt_q"],
                           dump["slave_i"] * dump["prompt_i"] + dump["slave_q"] * dump["prompt_q"])
        bench.expect(abs(abs(angle) - math.pi) < 0.3, f"unsteered slave is {angle / (2 * math.pi):.3f} cycle off")
    wrapped = 0
    for dump in dumps_of(bench, 2)[3:] + dumps_of(bench, 4)[3:]:
        angle = math.atan2(dump["slave_q"] * dump["prompt_i"] - dump["slave_i"] * dump["prompt_q"],
                           dump["slave_i"] * dump["prompt_i"] + dump["slave_q"] * dump["prompt_q"])
        bench.expect(abs(angle) < 0.3,
                     f"slave {dump['slot'] + 1} at the wrap is {angle / (2 * math.pi):.3f} cycle off")
        wrapped += 1
    near_half = [s.value["rel_phase"] for s in bench.snapshots if s.value["slot"] in (3, 5)
                 and abs(abs(s.value["rel_phase"]) - 2**31) < 2**26]
    bench.expect(wrapped > 4 and near_half, "the relative phase never sat at the half-cycle wrap")
    bench.report()


@cocotb.test()
async def corr_code_parity(dut):
    """A code RAM bit flipped through the backdoor raises the parity event and marks the dump degraded."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    rams = find_code_rams(dut)
    load_memory(bench, count=2, lengths=(600, 601))
    await bench.until_idle()
    now = bench.index_now()
    length = 600
    rate = stimulus.rate_for(length, 700)
    for lane_number in range(LANES):
        slot = lane_number * SLOTS_PER_LANE + 3
        config = stimulus.random_single(rng, memory_codes=[(1, length)], gold=False)
        config = replace(config, code_rate=rate)
        bench.commit(slot, config, start=True, apply_index=now + 100)
    await bench.until_index(now + 900)
    lane_number = 2
    word = 1 * codes.WORDS_PER_CODE + 9
    bit = rng.randrange(34)
    rams[lane_number].flip(word, bit)
    bench.model.code_ram[lane_number].flip_bit(word, bit)
    bench.code_read(lane_number, word)
    await bench.until_index(now + 2400)
    bench.code_write(lane_number, word, bench.model.code_ram[lane_number].read(word)[0] ^ (1 << 5))
    await bench.until_index(now + 3800)
    await bench.finish()
    slot = lane_number * SLOTS_PER_LANE + 3
    events = [e for e in bench.seen_events if e[0] == lane.EV_CODE_PARITY]
    bench.expect(events and all(e[1] == slot and e[2] == (lane_number << 11) | word for e in events),
                 f"code parity events {events[:4]} do not all name slot {slot}, lane {lane_number}, word {word}")
    degraded = [d for d in dumps_of(bench, slot) if d["degraded"]]
    bench.expect(degraded, "no dump was marked degraded")
    bench.expect(any(r.value["parity_error"] for r in bench.code_responses),
                 "the host read did not see the parity error")
    bench.expect(dumps_of(bench, slot) and not dumps_of(bench, slot)[-1]["degraded"],
                 "dumps stay degraded after the word was rewritten")
    bench.report()


@cocotb.test()
async def corr_late_update(dut):
    """Loop updates that arrive after their apply sample are applied at once and counted."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    now = bench.index_now()
    random_pairs(bench, [[] for _ in range(LANES)], now, off=0.5)
    stimulus.LoopStandIn(bench, rng, late_chance=0.5)
    await bench.until_index(now + 1200)
    running = [slot for slot in range(SLOTS) if bench.model.slots[slot].running]
    slot = running[0]
    far = lane.Update(slot=slot, generation=bench.model.slots[slot].state.generation,
                      apply_index=bench.index_now() - 70000, carr_freq=bench.model.slots[slot].state.carr_freq,
                      code_rate=bench.model.slots[slot].state.code_rate)
    bench.update(far)
    await bench.until_index(now + 3000)
    await bench.finish()
    late = [e for e in bench.seen_events if e[0] == lane.EV_LATE_UPDATE]
    bench.expect(len(late) > 5, f"only {len(late)} late updates")
    bench.expect(any(e[1] == slot and e[2] == 65535 for e in late), "a late count past 65,535 did not saturate")
    bench.report()


@cocotb.test()
async def corr_event_drop(dut):
    """Events held while event_ready stays low: one per lane and source waits, the rest are dropped."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    now = bench.index_now()
    for slot in range(0, SLOTS, 3):
        config = stimulus.random_single(rng, gold=True, samples=(520, 700))
        bench.commit(slot, replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=127,
                                   code_rate=stimulus.rate_for(127, rng.randrange(520, 700))),
                     start=True, apply_index=now + rng.randrange(50, 400))
    stimulus.LoopStandIn(bench, rng, late_chance=1.0)
    stall_from = bench.cycle + 900 * FRAME_CYCLES
    stall_to = stall_from + 1500 * FRAME_CYCLES
    bench.event_ready = lambda cycle: not (stall_from <= cycle < stall_to)
    await bench.until_index(now + 3200)
    await bench.finish()
    near = [e for e in bench.model.events if min(abs(e.cycle - stall_from), abs(e.cycle - stall_to)) < 40]
    bench.expect(not near, f"the plan put events {near[:3]} next to a change of event_ready")
    bench.expect(len(bench.dropped_events) > 4, f"only {len(bench.dropped_events)} events were dropped")
    bench.report()


@cocotb.test()
async def corr_code_host_access(dut):
    """Host code RAM accesses are served within 4 frames while every slot reads at 0.75 chip per sample."""
    bench = await start_bench(dut, 200000)
    rng = bench.rng
    for lane_number in range(LANES):
        for index in range(4):
            stimulus.load_memory_code(bench, lane_number, index, stimulus.random_chips(rng, 4096))
    await bench.until_idle()
    now = bench.index_now()
    for slot in range(SLOTS):
        config = stimulus.random_single(rng, memory_codes=[(slot % 4, 4096)], gold=False)
        config = replace(config, code_rate=0xC000_0000)
        # Lanes 0 and 1 read in step, lanes 2 and 3 at scattered phases
        start = now + 100 if slot < 2 * SLOTS_PER_LANE else now + 100 + rng.randrange(4)
        bench.commit(slot, config, start=True, apply_index=start)
    await bench.until_index(now + 110)
    bench.code.waits.clear()
    first_access = len(bench.code_accesses)
    for number in range(1500):
        lane_number = rng.randrange(LANES)
        if rng.random() < 0.5:
            bench.code_write(lane_number, rng.randrange(4 * codes.WORDS_PER_CODE, codes.WORDS_PER_LANE),
                             rng.getrandbits(32))
        else:
            bench.code_read(lane_number, rng.randrange(codes.WORDS_PER_LANE))
    await bench.until_idle()
    waits = list(bench.code.waits)
    await bench.finish()
    bench.expect(len(waits) == 1500, f"{len(waits)} host accesses were taken, 1,500 offered")
    # Once held, an access reaches its RAM within 4 frames, as the rate limit allows. An access that
    # waited in the skid entry counts from the access before it, as one taken in that cycle would.
    taken = [cycle for cycle, _, _, _ in bench.code_accesses[first_access:]]
    responses = [entry.cycle for entry in bench.code_responses][first_access:]
    accesses = [response - 2 for response in responses]
    held = [start if number == 0 else max(start, accesses[number - 1])
            for number, start in enumerate(taken[:len(accesses)])]
    spans = [access - start for start, access in zip(held, accesses)]
    bench.expect(len(responses) == len(taken) and max(spans, default=0) <= 4 * FRAME_CYCLES,
                 f"a held host access waited {max(spans, default=0)} cycles for its RAM cycle")
    bench.report()


@cocotb.test()
async def corr_reset(dut):
    """Core reset in mid-traffic, and a commit, restart, update and code access in the first cycle after it."""
    bench = await start_bench(dut, 250000)
    rng = bench.rng
    memory = load_memory(bench)
    await bench.until_idle()
    now = bench.index_now()
    random_pairs(bench, memory, now)
    loop = stimulus.LoopStandIn(bench, rng)
    arm_epochs(bench, now + 500, now + 1800)
    for number in range(40):
        bench.code_read(rng.randrange(LANES), rng.randrange(codes.WORDS_PER_LANE),
                        not_before=bench.cycle + 300 * number)
    await bench.until_index(now + 1500)
    before = len(bench.dumps)
    loop.enabled = False
    config = replace(stimulus.random_single(rng, memory_codes=memory[0]), role=lane.ROLE_SINGLE)

    def offer():
        bench.commit(0, config, start=True, apply_index=50)
        bench.restart(0, 60, 4321, config.code_rate)
        bench.update(lane.Update(slot=0, generation=1, apply_index=10))
        bench.code_read(0, 3)

    await bench.reset(offer=offer)
    await bench.until_index(2)
    bench.expect(bench.first_cycle_checks, "no first cycle after reset was checked")
    loop.enabled = True
    random_pairs(bench, memory, bench.index_now())
    await bench.until_index(1800)
    await bench.finish()
    bench.expect(before > 10 and len(bench.dumps) > 10, f"{before} dumps before the reset and {len(bench.dumps)} after")
    bench.report()


@cocotb.test()
async def corr_acq_source(dut):
    """The acquisition code source: Gold chips, copies of memory codes, and a copy over a bad word."""
    bench = await start_bench(dut, 120000)
    rng = bench.rng
    clock = dut.clk
    copy_lane = 2
    loaded = {}
    for index in (5, 6):
        loaded[index] = stimulus.random_chips(rng, 4096)
        stimulus.load_memory_code(bench, copy_lane, index, loaded[index])
    await bench.until_idle()

    # Lane 2 keeps reading its RAM while the copies run
    now = bench.index_now()
    for offset in range(0, SLOTS_PER_LANE, 3):
        config = stimulus.random_single(rng, memory_codes=[(5, 4096), (6, 4096)], gold=False)
        bench.commit(copy_lane * SLOTS_PER_LANE + offset, replace(config, code_rate=0xC000_0000), start=True,
                     apply_index=now + 20)
    await bench.until_index(now + 30)

    async def read_chips(source, index, length, init1=0, init2=0, count=600):
        dut.acq_code_src.value = source
        dut.acq_code_index.value = index
        dut.acq_code_length.value = length
        dut.acq_lfsr1_init.value = init1
        dut.acq_lfsr2_init.value = init2
        await FallingEdge(clock)
        chips = []
        restarts = []
        dut.acq_code_restart.value = 1
        dut.acq_code_advance.value = 1
        for number in range(count):
            await FallingEdge(clock)
            chips.append(as_bit(dut.acq_code_chip.value))
            restart = number > 0 and rng.random() < 0.01
            advance = rng.random() < 0.8
            dut.acq_code_restart.value = int(restart)
            dut.acq_code_advance.value = int(advance)
            restarts.append((restart, advance))
        dut.acq_code_restart.value = 0
        dut.acq_code_advance.value = 0
        # Expected positions: a restart wins over an advance in the same cycle
        positions = [0]
        for restart, advance in restarts[:-1]:
            positions.append(0 if restart else (positions[-1] + 1) % length if advance else positions[-1])
        return chips, positions

    def as_bit(value):
        return int(value) & 1

    # Gold, from tap entry 1
    entry = bench.model.tap_table[1]
    gold = codes.gold_chips(entry, 0x155, 0x2AA, 1023)
    chips, positions = await read_chips(1, 1, 1023, 0x155, 0x2AA, count=1500)
    wrong = [n for n, (chip, position) in enumerate(zip(chips, positions)) if chip != gold[position]]
    bench.expect(not wrong, f"Gold source differs at {len(wrong)} reads, first at read {wrong[:1]}")

    async def copy(index):
        dut.acq_copy_lane.value = copy_lane
        dut.acq_copy_code.value = index
        dut.acq_copy_start.value = 1
        await FallingEdge(clock)
        dut.acq_copy_start.value = 0
        for waited in range(4 * 128 * FRAME_CYCLES):
            await FallingEdge(clock)
            if dut.acq_copy_busy.value == 0:
                return waited
        raise AssertionError("the code copy never finished")

    await copy(5)
    bench.expect(dut.acq_copy_error.value == 0, "a clean copy reported a parity error")
    chips, positions = await read_chips(0, 0, 3000, count=3500)
    wrong = [n for n, (chip, position) in enumerate(zip(chips, positions)) if chip != loaded[5][position]]
    bench.expect(not wrong, f"copied memory code differs at {len(wrong)} reads, first at read {wrong[:1]}")

    # A bad word in code 6 sets the copy error, and the next start clears it
    rams = find_code_rams(dut)
    word = 6 * codes.WORDS_PER_CODE + 77
    rams[copy_lane].flip(word, 3)
    bench.model.code_ram[copy_lane].flip_bit(word, 3)
    await copy(6)
    bench.expect(dut.acq_copy_error.value == 1, "a copy over a bad word reported no error")
    await copy(5)
    bench.expect(dut.acq_copy_error.value == 0, "the copy error survived the next start")
    bench.code_write(copy_lane, word, bench.model.code_ram[copy_lane].read(word)[0])
    await bench.finish()
    bench.report()


def gold_single(rng, role=lane.ROLE_SINGLE):
    """A slot on Gold entry 0 with a period of about 520 samples, so it dumps at every epoch."""
    config = stimulus.random_single(rng, role, gold=True)
    return replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=127,
                   code_rate=stimulus.rate_for(127, 520), periods=1)


def flip_cycle(bench, slot, index):
    """A cycle between the write-back of the slot's visit of index - 1 and its read of index."""
    return read_cycle(bench, slot, index - 1) + 14


def snapshot_of(bench, slot, index):
    found = [s.value for s in bench.snapshots
             if s.value["slot"] == slot and s.cycle - read_cycle(bench, slot, index) == lane.READ_TO_SNAPSHOT]
    return found[0] if found else None


def planned(bench, entry, cycle, what):
    """The entry left bk_corr's port entry, to be written in the next cycle, in the planned cycle.

    A commit without start leaves in the cycle it is taken. One with start leaves a cycle later at
    the earliest, so the plans offer it a cycle ahead.
    """
    bench.expect(entry.accepted == cycle, f"{what} left the port entry in cycle {entry.accepted}, planned for {cycle}")


@cocotb.test()
async def corr_snapshot_commit_at_epoch(dut):
    """Commits that apply at an epoch dump: the snapshot shows the role and words the visit ran with."""
    bench = await start_bench(dut, 80000)
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second = epoch_samples(start, 127, rate, 2)

    single = gold_single(rng)
    master = gold_single(rng, lane.ROLE_MASTER)
    slave = stimulus.random_slave(rng, master)
    bench.commit(0, single, start=True, apply_index=start)
    for slot in (2, 4, 6, 30):
        bench.commit(slot, master, slave, pair=True, start=True, apply_index=start)
    bench.commit(8, single, start=True, apply_index=start)
    bench.arm_epoch(first)
    bench.arm_epoch(second)
    await bench.until_index(start + 100)

    # All apply at the first dump, which is also the epoch
    off = lane.SlotConfig()
    bench.commit(0, off)
    bench.commit(2, off)
    bench.commit(4, replace(master, band=1 - master.band), replace(slave, rel_freq=-slave.rel_freq), pair=True)
    bench.commit(7, off)
    bench.commit(8, replace(single, role=lane.ROLE_MASTER), stimulus.random_slave(rng, single), pair=True)
    bench.commit(30, replace(master, role=lane.ROLE_SINGLE))
    # Slot 12 is OFF and takes its commit at once in the epoch visit
    taken = read_cycle(bench, 12, first) - 4
    commit_12 = bench.commit(12, single, not_before=taken)
    await bench.until_index(second + 40)
    await bench.finish()

    planned(bench, commit_12, taken, "the commit to slot 12")

    expectations = {
        0: (lane.ROLE_SINGLE, lane.ROLE_OFF), 2: (lane.ROLE_MASTER, lane.ROLE_OFF),
        3: (lane.ROLE_SLAVE, lane.ROLE_SLAVE), 4: (lane.ROLE_MASTER, lane.ROLE_MASTER),
        7: (lane.ROLE_SLAVE, lane.ROLE_OFF), 8: (lane.ROLE_SINGLE, lane.ROLE_MASTER),
        9: (lane.ROLE_OFF, lane.ROLE_SLAVE), 30: (lane.ROLE_MASTER, lane.ROLE_SINGLE),
        31: (lane.ROLE_SLAVE, lane.ROLE_SLAVE), 12: (lane.ROLE_SINGLE, lane.ROLE_SINGLE)}
    for slot, roles in expectations.items():
        seen = (snapshot_of(bench, slot, first), snapshot_of(bench, slot, second))
        if None in seen:
            bench.expect(False, f"slot {slot} has no snapshot at sample {first} or {second}")
            continue
        bench.expect((seen[0]["role"], seen[1]["role"]) == roles,
                     f"slot {slot} snapshots show roles {seen[0]['role']}, {seen[1]['role']}, expected {roles}")
    for slot in (0, 2, 7):
        at_epoch = snapshot_of(bench, slot, first)
        if at_epoch is not None:
            bench.expect(at_epoch["carr_freq"] != 0 and at_epoch["carr_phase"] != 0,
                         f"slot {slot} turned OFF at its epoch dump reports zeros: {at_epoch}")
    bench.report()


@cocotb.test()
async def corr_odd_own_commit(dut):
    """An odd slot's own commit under its own conditions, meeting a pair commit in the same visit."""
    bench = await start_bench(dut, 80000)
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second = epoch_samples(start, 127, rate, 2)
    restart_at = start + 260

    singles = {slot: gold_single(rng) for slot in (0, 1, 2, 3, 10, 12, 13)}
    for slot, config in singles.items():
        bench.commit(slot, config, start=True, apply_index=start)
    pairs = {}
    for master_slot in (6, 8):
        master = gold_single(rng, lane.ROLE_MASTER)
        pairs[master_slot] = (master, stimulus.random_slave(rng, master))
        bench.commit(master_slot, *pairs[master_slot], pair=True, start=True, apply_index=start)
    await bench.until_index(start + 40)

    def pair_of(slot):
        master = replace(singles[slot], role=lane.ROLE_MASTER)
        return master, stimulus.random_slave(rng, master)

    def moved(slot):
        return replace(singles[slot], band=1 - singles[slot].band)

    plans = []
    # Pair 0/1: the own commit lands in the master's read cycle, so the odd slot ends on its own config
    bench.commit(0, *pair_of(0), pair=True)
    taken = read_cycle(bench, 0, first) - 1
    plans.append(("own commit of slot 1", bench.commit(1, moved(1), not_before=taken), taken))
    # Pair 2/3: the own commit goes first and both apply at the dump, where slot 3 ends on its own
    bench.commit(3, moved(3))
    bench.commit(2, *pair_of(2), pair=True)
    # Pair 6/7: the slave's own commit starts it as a single in mid-integration
    bench.commit(7, replace(pairs[6][0], role=lane.ROLE_SINGLE), start=True, apply_index=restart_at)
    # Pair 8/9: the slave's own commit waits for the next pair dump
    bench.commit(9, lane.SlotConfig())
    # Pair 10/11: slot 11 is OFF, takes its own config at once and the pair's at the end of the visit
    bench.commit(10, *pair_of(10), pair=True)
    taken = read_cycle(bench, 10, first) - 1
    plans.append(("own commit of slot 11", bench.commit(11, moved(10), not_before=taken), taken))
    # Pair 12/13: a pair start and the odd slot's own start fall due in the same frame
    bench.commit(12, *pair_of(12), pair=True, start=True, apply_index=restart_at)
    taken = read_cycle(bench, 12, restart_at) - 1
    plans.append(("own commit of slot 13", bench.commit(13, moved(13), start=True, apply_index=restart_at,
                                                        not_before=taken - 1), taken))
    bench.commits.queue = type(bench.commits.queue)(sorted(bench.commits.queue, key=lambda e: e.not_before))
    await bench.until_index(second + 40)
    statuses = {slot: await bench.read_status(slot) for slot in (1, 3, 7, 9, 11, 13)}
    await bench.finish()

    for what, entry, cycle in plans:
        planned(bench, entry, cycle, what)

    def roles_at(slot, index):
        return [d["role"] for d in dumps_of(bench, slot) if d["index"] == index]

    bench.expect(roles_at(1, second) == [lane.ROLE_SINGLE] and roles_at(0, second) == [lane.ROLE_SINGLE],
                 f"pair 0/1 at sample {second}: slot 0 {roles_at(0, second)}, slot 1 {roles_at(1, second)}")
    bench.expect(roles_at(2, second) == [lane.ROLE_SINGLE] and roles_at(3, second) == [lane.ROLE_SINGLE],
                 f"pair 2/3 at sample {second}: slot 2 {roles_at(2, second)}, slot 3 {roles_at(3, second)}")
    sevens = [d for d in dumps_of(bench, 7) if lane.index_diff(d["index"], restart_at) > 0]
    bench.expect(sevens and sevens[0]["samples"] == lane.index_diff(sevens[0]["index"], restart_at) + 1,
                 f"slot 7 did not start as a single at sample {restart_at}: {sevens[:1]}")
    bench.expect(roles_at(8, first) == [lane.ROLE_MASTER] and roles_at(8, second) == [lane.ROLE_SINGLE],
                 f"master 8 dumps {roles_at(8, first)} at {first} and {roles_at(8, second)} at {second}")
    bench.expect(roles_at(10, second) == [lane.ROLE_MASTER], f"pair 10/11 made no pair dump at sample {second}")
    thirteens = [d for d in dumps_of(bench, 13) if lane.index_diff(d["index"], restart_at) > 0]
    bench.expect(thirteens and all(d["role"] == lane.ROLE_SINGLE for d in thirteens),
                 f"slot 13 did not run as a single after its own start: {thirteens[:1]}")
    for slot, status in statuses.items():
        expected = bench.model.status(slot, bench.cycle)
        bench.expect(status["role"] == expected["role"], f"slot {slot} status {status}, model {expected}")
    bench.report()


@cocotb.test()
async def corr_pair_and_own_shadow(dut):
    """A pair commit and a commit of the odd slot, both pending, each keep their own config."""
    bench = await start_bench(dut, 90000)
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second, third = epoch_samples(start, 127, rate, 3)

    # Pairs 2/3 and 10/11 run, slot 5 runs as a single and slot 4 is OFF
    pairs = {}
    for master_slot in (2, 10):
        master = gold_single(rng, lane.ROLE_MASTER)
        pairs[master_slot] = (master, stimulus.random_slave(rng, master))
        bench.commit(master_slot, *pairs[master_slot], pair=True, start=True, apply_index=start)
    single = gold_single(rng)
    bench.commit(5, single, start=True, apply_index=start)
    await bench.until_index(start + 40)

    # Slot 3 goes OFF at the first pair dump, and master 2 dumps alone at the second
    bench.commit(3, lane.SlotConfig())

    # Slot 11: its own commit, then a pair commit, both at the first pair dump, where it ends on its own
    eleven = replace(pairs[10][0], role=lane.ROLE_SINGLE, band=1 - pairs[10][0].band)
    bench.commit(11, eleven)
    bench.commit(10, *pairs[10], pair=True)

    # Slot 5: its own start, then a pair start that has already fallen due
    own_at = start + 190
    moved = replace(single, band=1 - single.band)
    master = gold_single(rng, lane.ROLE_MASTER)
    bench.commit(5, moved, start=True, apply_index=own_at)
    bench.commit(4, master, stimulus.random_slave(rng, master), pair=True, start=True, apply_index=start)
    await bench.until_index(start + 80)
    as_slave = await bench.read_status(5)

    # Slot 3, OFF: in the frame before master 2's second dump, a pair commit to apply at that dump,
    # and after slot 3's visit a commit of its own, which it takes at once in the dump frame
    plans = []
    taken = read_cycle(bench, 2, second - 1) - 2
    plans.append(("pair commit 2", bench.commit(2, *pairs[2], pair=True, not_before=taken), taken))
    taken = read_cycle(bench, 3, second - 1) + 2
    three = replace(pairs[2][0], role=lane.ROLE_SINGLE, band=1 - pairs[2][0].band)
    plans.append(("own commit 3", bench.commit(3, three, not_before=taken), taken))
    await bench.until_index(third + 40)
    statuses = {slot: await bench.read_status(slot) for slot in (3, 5, 11)}
    await bench.finish()

    for what, entry, cycle in plans:
        planned(bench, entry, cycle, what)

    def roles_at(slot, index):
        return [d["role"] for d in dumps_of(bench, slot) if d["index"] == index]

    bench.expect(as_slave["role"] == lane.ROLE_SLAVE and as_slave["config_pending"] == 1 and
                 as_slave["restart_pending"] == 1,
                 f"slot 5 after the pair start: {as_slave}, a slave with its own commit and start pending expected")
    bench.expect(statuses[3]["role"] == lane.ROLE_SLAVE, f"slot 3 ends as {statuses[3]}, a slave expected")
    bench.expect(roles_at(2, second) == [lane.ROLE_SINGLE] and roles_at(2, third) == [lane.ROLE_MASTER],
                 f"master 2 dumps {roles_at(2, second)} at {second} and {roles_at(2, third)} at {third}")
    bench.expect(statuses[11]["role"] == lane.ROLE_SINGLE, f"slot 11 ends as {statuses[11]}, a single expected")
    bench.expect(roles_at(10, first) == [lane.ROLE_MASTER] and roles_at(10, second) == [lane.ROLE_SINGLE],
                 f"master 10 dumps {roles_at(10, first)} at {first} and {roles_at(10, second)} at {second}")
    fives = [d for d in dumps_of(bench, 5) if lane.index_diff(d["index"], own_at) >= 0]
    bench.expect(fives and fives[0]["role"] == lane.ROLE_SINGLE and
                 fives[0]["samples"] == lane.index_diff(fives[0]["index"], own_at) + 1,
                 f"slot 5 did not start as a single at sample {own_at}: {fives[:1]}")
    bench.expect(statuses[5]["role"] == lane.ROLE_SINGLE and statuses[5]["config_pending"] == 0,
                 f"slot 5 ends as {statuses[5]}, a single expected")
    for slot, status in statuses.items():
        expected = bench.model.status(slot, bench.cycle)
        bench.expect(status == expected, f"slot {slot} status {status}, model {expected}")
    bench.report()


@cocotb.test()
async def corr_lone_master(dut):
    """A slave that leaves SLAVE at once in the frame of its master's pair dump, so the master dumps alone."""
    bench = await start_bench(dut, 55000)
    rng = bench.rng
    now = bench.index_now()
    rate = stimulus.rate_for(127, 520)
    start = now + 60
    first, second = epoch_samples(start, 127, rate, 2)
    start_full = start + 560
    lone_full = epoch_samples(start_full, 127, rate, 1)[0]

    # Pairs whose slaves leave at sample first, and pair 110/111 whose slave leaves at lone_full
    masters = (6, 8, 40, 58, 110)
    pairs = {}
    for master_slot in masters:
        master = gold_single(rng, lane.ROLE_MASTER)
        pairs[master_slot] = (master, stimulus.random_slave(rng, master))
        pair_start = start_full if master_slot == 110 else start
        bench.commit(master_slot, *pairs[master_slot], pair=True, start=True, apply_index=pair_start)

    # Lane 3 fills its dump FIFO while the output is held: 84 and 85 dump twice before lone_full and 86 to
    # 109 once, 28 in all. Slot 0 dumps first, so its dump is the one that waits in the output register.
    early = lone_full - epoch_samples(0, 127, rate, 2)[1]
    fillers = {0: early - 5, 84: early - 2, 85: early - 1}
    fillers.update({slot: early + 10 + slot - 86 for slot in range(86, 110)})
    for slot, slot_start in fillers.items():
        bench.commit(slot, gold_single(rng), start=True, apply_index=slot_start)
    stall_from = read_cycle(bench, 0, lone_full - 530)
    stall_to = read_cycle(bench, 0, lone_full + 2)
    bench.dump_ready = lambda cycle: not (stall_from <= cycle < stall_to)
    in_stall = {slot: [index for index in epoch_samples(slot_start, 127, rate, 3)
                       if lone_full - 530 <= index < lone_full] for slot, slot_start in fillers.items()}
    assert first < lone_full - 535 and in_stall[0]
    assert sum(len(in_stall[slot]) for slot in range(84, 110)) == SLOTS_PER_LANE
    assert min(in_stall[0]) < min(index for slot in range(84, 110) for index in in_stall[slot])

    # Snapshots before the slaves leave, on the sample they leave and on lone_full
    for index in (first - 100, first, lone_full):
        bench.arm_epoch(index)
    bench.check_event_cycles = True

    # Slave 9 is marked degraded by a reload in mid-integration, then reloaded from a bad shadow in the
    # frame of its master's dump and turned OFF. The lone dump of master 8 carries only its own flag.
    bench.flip(lane.TABLE_CONFIG, 9, flip_cycle(bench, 9, first - 200))
    for table in (lane.TABLE_CONFIG, lane.TABLE_SHADOW):
        bench.flip(table, 9, flip_cycle(bench, 9, first))

    # Own commits go in after the pair commits have applied
    after_start = read_cycle(bench, 0, start + 5)
    own = {
        7: bench.commit(7, gold_single(rng), start=True, apply_index=first, not_before=after_start),
        41: bench.commit(41, lane.SlotConfig(), start=True, apply_index=first, not_before=after_start),
        111: bench.commit(111, gold_single(rng), start=True, apply_index=lone_full,
                          not_before=read_cycle(bench, 0, start_full + 5)),
    }

    # Pair 58/59 also applies a pair commit at the dump. Slot 59's own commit leaves one cycle before the
    # master's read cycle, so the master still reads the pair's SLAVE config and slot 59 ends as a slave.
    moved = replace(pairs[58][0], band=1 - pairs[58][0].band)
    bench.commit(58, moved, stimulus.random_slave(rng, moved), pair=True, not_before=after_start)
    taken_59 = read_cycle(bench, 58, first) - 1
    own[59] = bench.commit(59, gold_single(rng), start=True, apply_index=first, not_before=taken_59 - 1)
    bench.commits.queue = type(bench.commits.queue)(sorted(bench.commits.queue, key=lambda e: e.not_before))

    # Master 6 applies a loop update in its lone dump visit, relative words included
    update = lane.Update(slot=6, generation=1, apply_index=first,
                         carr_freq=lane.wrap32(pairs[6][0].carr_freq + 4321), code_rate=rate,
                         rel_freq=0x1234, rel_phase_step=0x5_0000, sec_sync=1)
    bench.update(update, not_before=after_start)

    await bench.until_index(lone_full + 40)
    statuses = {slot: await bench.read_status(slot) for slot in (7, 9, 41, 59, 111)}
    await bench.finish()

    planned(bench, own[59], taken_59, "the own commit of slot 59")
    for slot in (7, 41, 111):
        latest = read_cycle(bench, slot, first if slot != 111 else lone_full) - 2
        bench.expect(own[slot].accepted is not None and own[slot].accepted <= latest,
                     f"own commit of slot {slot} left the port entry in cycle {own[slot].accepted}, after {latest}")

    def dump_at(slot, index):
        found = [d for d in dumps_of(bench, slot) if d["index"] == index]
        return found[0] if len(found) == 1 else None

    for master_slot in (6, 8, 40, 58):
        made = dump_at(master_slot, first)
        bench.expect(made is not None and made["role"] == lane.ROLE_SINGLE
                     and (made["slave_i"], made["slave_q"], made["rel_freq"]) == (0, 0, 0),
                     f"master {master_slot} at sample {first}: {made}, a lone master dump expected")
    lone_eight = dump_at(8, first)
    bench.expect(lone_eight is not None and lone_eight["degraded"] == 0,
                 f"the lone dump of master 8 took the degraded flag of the slave it left behind: {lone_eight}")
    lone_six = dump_at(6, first)
    bench.expect(lone_six is not None and lone_six["carr_freq"] == update.carr_freq,
                 f"master 6 did not apply its update in the lone dump visit: {lone_six}")
    seven = dump_at(7, second)
    bench.expect(seven is not None and seven["role"] == lane.ROLE_SINGLE and seven["generation"] == 1
                 and seven["samples"] == second - first + 1,
                 f"slot 7 did not start as a single at sample {first}: {seven}")
    bench.expect(not dumps_of(bench, 9) and not dumps_of(bench, 41), "slot 9 or 41 dumped after leaving SLAVE")
    later = dump_at(58, second)
    bench.expect(later is not None and later["role"] == lane.ROLE_MASTER,
                 f"pair 58/59 did not pair again after its commit at the lone dump: {later}")

    # Lane 3: the lone master dump is the one push that finds the FIFO full
    dropped = [(dump.slot, dump.index, dump.role) for dump in bench.expected_dropped]
    bench.expect(dropped == [(110, lone_full, lane.ROLE_SINGLE)], f"dropped dumps {dropped}")
    bench.expect((lane.EV_DUMP_OVERRUN, 110, 3, lone_full) in bench.seen_events,
                 f"no DUMP_OVERRUN event for the lone dump of slot 110: {bench.seen_events}")
    bench.expect(dump_at(110, lone_full) is None, "the dropped lone dump of slot 110 left bk_corr")

    roles = {7: (lane.ROLE_SLAVE, lane.ROLE_SINGLE), 9: (lane.ROLE_SLAVE, lane.ROLE_OFF),
             41: (lane.ROLE_SLAVE, lane.ROLE_OFF), 59: (lane.ROLE_SLAVE, lane.ROLE_SINGLE)}
    for slot, expected in roles.items():
        seen = (snapshot_of(bench, slot, first - 100), snapshot_of(bench, slot, first))
        bench.expect(None not in seen and (seen[0]["role"], seen[1]["role"]) == expected,
                     f"slot {slot} snapshots at samples {first - 100} and {first}: {seen}, roles {expected} expected")
    for slot in (6, 8, 40, 58):
        seen = snapshot_of(bench, slot, first)
        bench.expect(seen is not None and seen["role"] == lane.ROLE_MASTER,
                     f"master {slot} snapshot at sample {first}: {seen}")
    seen = (snapshot_of(bench, 110, lone_full), snapshot_of(bench, 111, lone_full))
    bench.expect(None not in seen and (seen[0]["role"], seen[1]["role"]) == (lane.ROLE_MASTER, lane.ROLE_SINGLE),
                 f"pair 110/111 snapshots at sample {lone_full}: {seen}")
    for slot, role in ((7, lane.ROLE_SINGLE), (9, lane.ROLE_OFF), (41, lane.ROLE_OFF), (59, lane.ROLE_SLAVE),
                       (111, lane.ROLE_SINGLE)):
        bench.expect(statuses[slot]["role"] == role, f"slot {slot} status {statuses[slot]}, role {role} expected")
    bench.report()


@cocotb.test()
async def corr_state_parity(dut):
    """A bit flipped in each channel-state table, and what the lane reports and does with the slot."""
    bench = await start_bench(dut, 80000)
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second = epoch_samples(start, 127, rate, 2)
    off = lane.SlotConfig()

    configs = {slot: gold_single(rng) for slot in (0, 2, 6, 8, 28, 30, 32, 34, 84, 86, 88)}
    for slot, config in configs.items():
        bench.commit(slot, config, start=slot != 30, apply_index=start)
    master = gold_single(rng, lane.ROLE_MASTER)
    bench.commit(4, master, stimulus.random_slave(rng, master), pair=True, start=True, apply_index=start)
    await bench.until_index(start + 20)

    # Active config of a single and of a slave, restart entry, idle state, config with its shadow
    bench.flip(lane.TABLE_CONFIG, 0, flip_cycle(bench, 0, start + 200))
    bench.flip(lane.TABLE_CONFIG, 5, flip_cycle(bench, 5, start + 210))
    bench.restart(28, first + 300, configs[28].carr_freq, configs[28].code_rate)
    bench.flip(lane.TABLE_RESTART, 28, flip_cycle(bench, 28, start + 300))
    bench.flip(lane.TABLE_STATE, 30, flip_cycle(bench, 30, start + 310))
    bench.restart(30, start + 420, configs[30].carr_freq, configs[30].code_rate,
                  not_before=read_cycle(bench, 30, start + 360))
    bench.flip(lane.TABLE_CONFIG, 34, flip_cycle(bench, 34, start + 320))
    bench.flip(lane.TABLE_SHADOW, 34, flip_cycle(bench, 34, start + 320))

    # Shadow of a commit at slot 6's dump, reported in the same cycle as slot 8's check
    bench.commit(6, replace(configs[6], band=1 - configs[6].band))
    bench.flip(lane.TABLE_SHADOW, 6, flip_cycle(bench, 6, first - 5))
    bench.flip(lane.TABLE_CONFIG, 8, flip_cycle(bench, 8, first))

    # Shadow of an at-once commit to OFF slot 57
    taken = read_cycle(bench, 57, start + 330) - 8
    commit_57 = bench.commit(57, configs[0], not_before=taken)
    bench.flip(lane.TABLE_SHADOW, 57, taken + 4)

    # Three checks of lane 3 in one frame while the event output is held: the third finds its register full
    stall_from = read_cycle(bench, 84, start + 699)
    stall_to = read_cycle(bench, 84, start + 700) + 60
    bench.event_ready = lambda cycle: not (stall_from <= cycle < stall_to)
    for slot in (84, 86, 88):
        bench.flip(lane.TABLE_CONFIG, slot, flip_cycle(bench, slot, start + 700))

    # Slot 32: state of a running slot just after its dump, which then is turned OFF and started again
    bench.flip(lane.TABLE_STATE, 32, flip_cycle(bench, 32, first + 3))
    bench.commit(32, off, start=True, apply_index=first + 4, not_before=read_cycle(bench, 32, first + 3) + 10)
    bench.commit(32, configs[32], start=True, apply_index=first + 40,
                 not_before=read_cycle(bench, 32, first + 20))

    # Slot 2: a stored update that is flipped before it falls due
    await bench.until_index(first + 30)
    dump = dumps_of(bench, 2)[-1]
    held = lane.Update(slot=2, generation=dump["generation"], apply_index=first + 256,
                       carr_freq=lane.wrap32(dump["carr_freq"] + 999), code_rate=dump["code_rate"])
    bench.update(held)
    bench.flip(lane.TABLE_UPDATE, 2, flip_cycle(bench, 2, first + 120))
    await bench.until_index(second + 80)
    statuses = {slot: await bench.read_status(slot) for slot in (6, 28, 34, 57)}
    await bench.finish()

    planned(bench, commit_57, taken, "the commit to slot 57")
    reported = {(slot, table) for _, _, slot, table in bench.state_errors}
    for slot, table in ((0, 1), (2, 3), (5, 1), (8, 1), (28, 4), (30, 0), (32, 0), (34, 1), (57, 2),
                        (84, 1), (86, 1), (88, 1)):
        bench.expect((slot, table) in reported, f"no state error for slot {slot} table {table}: {sorted(reported)}")
    bench.expect((6, 2) not in reported, "slot 6's error was shown on the port in the cycle of slot 8's")
    parity = {event[1]: event[2] for event in bench.seen_events if event[0] == lane.EV_STATE_PARITY}
    bench.expect(parity.get(6) == 1 and parity.get(34) == 1 and parity.get(57) == 1 and parity.get(0) == 0,
                 f"STATE_PARITY details by slot: {parity}")
    dropped = [(event.kind, event.slot) for event in bench.dropped_events]
    bench.expect(dropped == [(lane.EV_STATE_PARITY, 88)], f"dropped events {dropped}, expected slot 88's")

    def dump_at(slot, index):
        found = [d for d in dumps_of(bench, slot) if d["index"] == index]
        return found[0] if found else None

    for slot, index, degraded in ((0, first, 1), (0, second, 0), (4, first, 1), (8, first, 1), (28, first, 1),
                                  (2, second, 1), (84, second, 1)):
        made = dump_at(slot, index)
        bench.expect(made is not None and made["degraded"] == degraded,
                     f"slot {slot} dump at sample {index}: {made and made['degraded']}, degraded {degraded} expected")
    late = dump_at(2, second)
    bench.expect(late is None or late["carr_freq"] != held.carr_freq, "slot 2 applied an update whose word failed")
    bench.expect(not [d for d in dumps_of(bench, 28) if d["generation"] != 1], "slot 28 ran a restart that failed")
    bench.expect(not [d for d in dumps_of(bench, 6) if d["index"] != first] and not dumps_of(bench, 34),
                 "a slot turned OFF by a shadow error kept dumping")
    bench.expect([d for d in dumps_of(bench, 30) if lane.index_diff(d["index"], start + 420) > 0],
                 "idle slot 30 never ran after its restart")
    bench.expect([d for d in dumps_of(bench, 32) if lane.index_diff(d["index"], first + 40) > 0],
                 "slot 32 never ran after it was started again")
    for slot, status in statuses.items():
        expected = bench.model.status(slot, bench.cycle)
        bench.expect(status == expected, f"slot {slot} status {status}, model {expected}")
    bench.report()


def ready_pattern(rng, first_cycle, last_cycle, low=(1, 40), high=(1, 12)):
    """event_ready in random runs, low more often than high, so held events meet many of its changes."""
    changes = []
    cycle = first_cycle
    level = True
    while cycle < last_cycle:
        cycle += rng.randrange(*(high if level else low))
        changes.append(cycle)
        level = not level

    def ready(cycle):
        if cycle < first_cycle or cycle >= last_cycle:
            return True
        return bisect.bisect_right(changes, cycle) % 2 == 0

    return ready


@cocotb.test()
async def corr_event_timing(dut):
    """Late updates, code parity errors and overruns arriving next to changes of event_ready."""
    bench = await start_bench(dut, 110000)
    rng = bench.rng
    code_lane = 2
    chips = stimulus.random_chips(rng, 300)
    stimulus.load_memory_code(bench, code_lane, 0, chips)
    await bench.until_idle()
    now = bench.index_now()
    start = now + 60
    first, second = epoch_samples(start, 127, stimulus.rate_for(127, 520), 2)

    for slot in list(range(0, 16, 2)) + list(range(SLOTS_PER_LANE, SLOTS_PER_LANE + 16, 2)):
        bench.commit(slot, gold_single(rng), start=True, apply_index=start + rng.randrange(4))
    memory = stimulus.random_single(rng, memory_codes=[(0, 300)], gold=False)
    memory = replace(memory, code_rate=stimulus.rate_for(300, 560), periods=1)
    for offset in (1, 6, 11):
        bench.commit(code_lane * SLOTS_PER_LANE + offset, memory, start=True, apply_index=start + 7 * offset)
    for offset in range(SLOTS_PER_LANE):
        bench.commit(3 * SLOTS_PER_LANE + offset, gold_single(rng), start=True, apply_index=start + offset)
    stimulus.LoopStandIn(bench, rng, late_chance=1.0)

    # A bad word in the middle of code 0, read by every advance that fetches one of its chips
    word = 4
    bit = rng.randrange(34)
    find_code_rams(dut)[code_lane].flip(word, bit)
    bench.model.code_ram[code_lane].flip_bit(word, bit)

    # Lane 3 overflows while the dump output is held, so its second dumps are dropped
    stall_from = read_cycle(bench, 0, first - 30)
    stall_to = read_cycle(bench, 0, second + 40)
    bench.dump_ready = lambda cycle: not (stall_from <= cycle < stall_to)
    end = second + 520
    bench.event_ready = ready_pattern(rng, read_cycle(bench, 0, start), read_cycle(bench, 0, end))
    bench.check_event_cycles = True
    await bench.until_index(end)
    await bench.finish()

    made = list(bench.model.events) + lane.overrun_events(bench.expected_dropped)
    made = [event for event in made if event.cycle >= bench.output_start]
    kinds = {kind: sum(1 for event in made if event.kind == kind)
             for kind in (lane.EV_DUMP_OVERRUN, lane.EV_LATE_UPDATE, lane.EV_CODE_PARITY)}
    bench.expect(all(count >= 5 for count in kinds.values()), f"too few events of some type: {kinds}")
    bench.expect(len(bench.dropped_events) >= 5, f"only {len(bench.dropped_events)} events were dropped")

    # The plan must make the outcome depend on each type's arrival cycle, or it checks nothing of it
    def outcome(shifts):
        moved = [replace(event, cycle=event.cycle + shifts.get(event.kind, 0)) for event in made]
        kept, dropped = lane.EventOutput().run(moved, bench.event_ready, bench.cycle)
        return len(dropped), sorted((event.taken,) + event.key() for event in kept)

    nominal = outcome({})
    variants = {"overrun one cycle early": {lane.EV_DUMP_OVERRUN: -1},
                "late update one cycle late": {lane.EV_LATE_UPDATE: 1},
                "late update one cycle early": {lane.EV_LATE_UPDATE: -1},
                "code parity one cycle late": {lane.EV_CODE_PARITY: 1},
                "code parity one cycle early": {lane.EV_CODE_PARITY: -1}}
    blind = [name for name, shifts in variants.items() if outcome(shifts) == nominal]
    bench.expect(not blind, f"the test cannot tell these arrival cycles apart from the specified ones: {blind}")
    drops = {name: outcome(shifts)[0] for name, shifts in variants.items()}
    dut._log.info(f"events made {kinds}, dropped {nominal[0]}; drops with shifted arrivals {drops}")
    bench.report()


@cocotb.test()
async def corr_restart_mark(dut):
    """The restarted mark in dumps and snapshots: restarts, slave initialization at once and at a dump, idle slaves."""
    bench = await start_bench(dut, 150000)
    rng = bench.rng
    rate = stimulus.rate_for(127, 520)
    now = bench.index_now()
    start = now + 60
    single = gold_single(rng)
    master = gold_single(rng, lane.ROLE_MASTER)
    slave = stimulus.random_slave(rng, master)
    bench.commit(0, single, start=True, apply_index=start)
    for slot in (2, 4):
        bench.commit(slot, master, slave, pair=True, start=True, apply_index=start)
    bench.commit(6, single, start=True, apply_index=start)
    bench.arm_epoch(start + 100)
    await bench.until_index(start + 2 * 520 + 40)

    # Restarts at an epoch sample, a master made SINGLE, a single paired with an OFF slot at its dump
    written = bench.index_now()
    restart_at = written + 150
    bench.restart(0, restart_at, single.carr_freq, rate)
    bench.commit(2, master, slave, pair=True, start=True, apply_index=restart_at)
    bench.commit(4, replace(master, role=lane.ROLE_SINGLE))
    bench.commit(6, replace(single, role=lane.ROLE_MASTER), stimulus.random_slave(rng, single), pair=True)

    # Epochs at the restart sample, at the first dump after it and at slot 6's joining dump
    pair_dump = epoch_samples(restart_at, 127, rate, 1)[0]
    join_at = next(index for index in epoch_samples(start, 127, rate, 8) if index > written + 2)
    for epoch in sorted({restart_at, pair_dump, join_at} | set(range(restart_at + 200, restart_at + 3200, 310))):
        bench.arm_epoch(epoch)
    await bench.until_index(restart_at + 1700)
    bench.commit(4, master, slave, pair=True)
    await bench.until_index(restart_at + 3300)
    await bench.finish()

    def snapshots(slot):
        found = []
        for entry in bench.snapshots:
            if entry.value["slot"] == slot:
                offset = entry.cycle - lane.READ_TO_SNAPSHOT - bench.frame_origin - slot % SLOTS_PER_LANE
                found.append(dict(entry.value, index=offset // FRAME_CYCLES))
        return found

    # Marked from a restart until the next dump
    for slot, pair in ((0, False), (2, True)):
        dumps = dumps_of(bench, slot)
        for applied in (start, restart_at):
            after = [d for d in dumps if lane.index_diff(d["index"], applied) > 0]
            if len(after) < 2:
                bench.expect(False, f"slot {slot}: fewer than two dumps after the restart at {applied}")
                continue
            bench.expect(after[0]["restarted"] == 1 and after[0]["slave_restarted"] == int(pair),
                         f"slot {slot}: first dump after the restart at {applied} carries {after[0]['restarted']}, "
                         f"{after[0]['slave_restarted']}")
            bench.expect(after[1]["restarted"] == 0 and after[1]["slave_restarted"] == 0,
                         f"slot {slot}: second dump after the restart at {applied} is still marked")
            for part in (slot, slot + 1) if pair else (slot,):
                marked = [s for s in snapshots(part) if 0 <= lane.index_diff(s["index"], applied)
                          and lane.index_diff(s["index"], after[0]["index"]) < 0]
                bench.expect(marked and all(s["restarted"] == 1 for s in marked),
                             f"slot {part}: snapshots between the restart at {applied} and its dump {marked}")
    at_restart = snapshot_of(bench, 0, restart_at)
    bench.expect(at_restart is not None and at_restart["restarted"] == 1,
                 f"slot 0 snapshot at its restart sample {restart_at}: {at_restart}")
    for slot in (0, 2, 3):
        at_dump = snapshot_of(bench, slot, pair_dump)
        bench.expect(at_dump is not None and at_dump["restarted"] == 0,
                     f"slot {slot} snapshot at its dump sample {pair_dump}: {at_dump}")

    # Idle slave while its master is SINGLE, marked into the first pair dump after the re-pair
    dumps = dumps_of(bench, 4)
    singles = [d["index"] for d in dumps if d["role"] == lane.ROLE_SINGLE]
    repaired = [d for d in dumps if singles and lane.index_diff(d["index"], singles[-1]) > 0]
    bench.expect(singles and repaired, f"slot 4 dumps {[(d['index'], d['role']) for d in dumps]}")
    if singles and repaired:
        idle = [s for s in snapshots(5) if lane.index_diff(s["index"], singles[0]) > 0
                and lane.index_diff(s["index"], repaired[0]["index"]) < 0]
        bench.expect(idle and all(s["restarted"] == 1 and s["role"] == lane.ROLE_SLAVE for s in idle),
                     f"slot 5 snapshots while idle {idle}")
        bench.expect(repaired[0]["role"] == lane.ROLE_MASTER and repaired[0]["slave_restarted"] == 1
                     and repaired[0]["restarted"] == 0, f"slot 4 first pair dump after the re-pair {repaired[0]}")

    # OFF slave initialized at the end of its master's dump visit
    dumps = dumps_of(bench, 6)
    pairs = [d for d in dumps if d["role"] == lane.ROLE_MASTER]
    singles = [d["index"] for d in dumps if d["role"] == lane.ROLE_SINGLE
               and (not pairs or lane.index_diff(d["index"], pairs[0]["index"]) < 0)]
    bench.expect(pairs and singles, f"slot 6 dumps {[(d['index'], d['role']) for d in dumps]}")
    if pairs and singles:
        bench.expect(pairs[0]["slave_restarted"] == 1 and pairs[0]["restarted"] == 0,
                     f"slot 6 first pair dump {pairs[0]}")
        joined = [s for s in snapshots(7) if lane.index_diff(s["index"], singles[-1]) > 0
                  and lane.index_diff(s["index"], pairs[0]["index"]) < 0]
        bench.expect(all(s["restarted"] == 1 and s["role"] == lane.ROLE_SLAVE for s in joined),
                     f"slot 7 snapshots before its first pair dump {joined}")
        bench.expect(singles[-1] == join_at, f"slot 6 joined its slave at {singles[-1]}, not at {join_at}")
        at_dump = snapshot_of(bench, 7, join_at)
        bench.expect(at_dump is not None and at_dump["role"] == lane.ROLE_OFF and at_dump["restarted"] == 0,
                     f"slot 7 snapshot at the dump that initialized it {at_dump}")
def frame_of(bench, cycle):
    return (cycle - bench.frame_origin) // FRAME_CYCLES


# A restart whose stepped bit is clear still waits for its slot's visit, at most this long
VISIT_HOLD_SLACK = FRAME_CYCLES


@cocotb.test()
async def corr_generation_wrap(dut):
    """Twenty and more restarts of one slot offered back to back, by commit with start, by handoff and mixed.

    A slot's generation steps at most once per 32-sample block. A restart taken while its slot has
    stepped in the current block waits in its port entry until the block ends, and one taken otherwise
    waits no longer than the visit hold. An update of the dump before the burst is stored when the burst
    starts and is discarded when it falls due, never applied. Dumps and counters against the model.
    """
    bench = await start_bench(dut, 900000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    now = bench.index_now()
    # Slot 5 by commits offered back to back, 33 by handoffs offered back to back, 61 alternating
    # between the two, each restart offered once the one before it was written, since a waiting
    # handoff goes ahead of a waiting commit. A restart taken just
    # after a step replaces the stepping one, so 34 restarts are needed to bring the generation round.
    plans = {5: ("commit", 20), 33: ("restart", 34), 61: ("mixed", 34)}
    configs = {}
    for slot in plans:
        config = stimulus.random_single(rng, gold=True, secondary=0)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate,
                         periods=1)
        configs[slot] = config
        bench.commit(slot, config, start=True, apply_index=now + 100)
    first = epoch_samples(now + 100, length, rate, 1)[0]

    async def burst(slot, not_before):
        """An update of the slot's first dump from `not_before` on, stored, and then the restarts."""
        while not [d for d in dumps_of(bench, slot) if lane.index_diff(d["index"], not_before) >= 0]:
            await FallingEdge(dut.clk)
        dump = [d for d in dumps_of(bench, slot) if lane.index_diff(d["index"], not_before) >= 0][0]
        update = lane.Update(slot=slot, generation=dump["generation"], apply_index=dump["index"] + lane.UPDATE_DELAY,
                             carr_freq=lane.wrap32(dump["carr_freq"] + 777), code_rate=dump["code_rate"])
        entry = bench.update(update)
        while entry.taken is None:
            await FallingEdge(dut.clk)
        how, count = plans[slot]
        words = [lane.wrap32(rng.randrange(-2**27, 2**27)) for _ in range(count)]
        entries = []
        pushed = bench.cycle
        for number, word in enumerate(words):
            by_commit = how == "commit" or (how == "mixed" and number % 2 == 0)
            if by_commit:
                item = bench.commit(slot, replace(configs[slot], carr_freq=word), start=True,
                                    apply_index=bench.index_now())
            else:
                item = bench.restart(slot, bench.index_now(), word, rate)
            entries.append((by_commit, item))
            if how == "mixed":
                while item.written is None:
                    await FallingEdge(dut.clk)
        while any(item.written is None for _, item in entries):
            await FallingEdge(dut.clk)
        # Each entry may leave from the cycle after it was taken
        takes = []
        for number, (by_commit, item) in enumerate(entries):
            label = f"slot {slot} {'commit' if by_commit else 'restart'} {number}"
            takes.append((label, item.taken + 1, item.accepted))
        return dump, update, words, takes, pushed

    # One slot at a time, because a waiting handoff holds every commit and would stretch a commit burst
    results = {5: await burst(5, first)}
    for slot in (33, 61):
        results[slot] = await burst(slot, bench.index_now() + 40)
    await bench.until_index(bench.index_now() + 1400)
    await bench.finish()

    def block_of(cycle):
        return frame_of(bench, cycle) // lane.STEP_BLOCK

    model = bench.model
    for slot, (dump, update, words, takes, pushed) in results.items():
        bench.errors += lane.restart_take_errors(model, slot, takes, block_of, VISIT_HOLD_SLACK)
        steps = [written for written in model.stepping_writes(slot) if written > takes[0][1]]
        if plans[slot][1] > 32:
            bench.expect(len(steps) >= 16, f"slot {slot}: {len(steps)} steps in the burst, too few to bring the "
                                           f"generation round")
        offers = [frame_of(bench, offered) for _, offered, _ in takes]
        dut._log.info(f"slot {slot} ({plans[slot][0]}): dump at {dump['index']}, offered from sample {offers[0]}, "
                      f"written at samples {[frame_of(bench, taken + 1) for _, _, taken in takes]}, "
                      f"{len(model.stepping_writes(slot))} steps in all")
        if plans[slot][0] != "mixed":
            bench.expect(lane.index_diff(frame_of(bench, pushed), dump["index"]) < 256,
                         f"slot {slot}: the restarts were offered {lane.index_diff(frame_of(bench, pushed), dump['index'])} "
                         f"samples after the dump")
        dumps = dumps_of(bench, slot)
        bench.expect(all(d["carr_freq"] != update.carr_freq for d in dumps),
                     f"slot {slot} ran on the update of generation {dump['generation']} after {len(words)} restarts")
        last_taken = frame_of(bench, takes[-1][2])
        later = [d for d in dumps if lane.index_diff(d["index"], last_taken) > 0]
        final = model.generation_at(slot, bench.cycle)
        bench.expect(later and later[0]["carr_freq"] == words[-1] and later[0]["generation"] == final,
                     f"slot {slot}: first dump after the burst {later[:1]}, expected the last restart's word "
                     f"and generation {final}")
    bench.report()


# (name, pair, start) of the commits offered around a handoff restart
AROUND_HANDOFF = (("single", False, False), ("single start", False, True), ("pair", True, False),
                  ("pair start", True, True))


@cocotb.test()
async def corr_commit_around_handoff(dut):
    """A commit to a handoff's slot offered in every cycle from 4 before to 4 after the restart is offered.

    Both are taken into their port entries at once. No commit leaves its entry from the cycle the
    restart is offered until the restart has left its own. A commit without start offered before
    the restart leaves at once, one offered while the restart waits leaves in the cycle after it, and
    a later one in its own cycle. A commit with start also waits out its slot's visit and the
    32-sample step limit, and its restart, written after the handoff's, replaces it. Every commit is
    applied, with dumps, events and counters against the lane model.
    """
    bench = await start_bench(dut, 900000)
    rng = bench.rng
    length, rate = 127, stimulus.rate_for(127, 600)
    slots = {"single": 9, "single start": 37, "pair": 12, "pair start": 40}
    configs = {}
    now = bench.index_now()
    for name, pair, start in AROUND_HANDOFF:
        slot = slots[name]
        role = lane.ROLE_MASTER if pair else lane.ROLE_SINGLE
        config = stimulus.random_single(rng, role, gold=True, secondary=0)
        config = replace(config, code_src=lane.CODE_SRC_GOLD, code_index=0, code_length=length, code_rate=rate,
                         periods=1)
        second = stimulus.random_slave(rng, config) if pair else None
        configs[name] = (config, second)
        bench.commit(slot, config, second, pair=pair, start=True, apply_index=now + 100)
    await bench.until_index(now + 800)

    trials = []
    for name, pair, start in AROUND_HANDOFF:
        slot = slots[name]
        config, second = configs[name]
        for offset in range(-4, 5):
            await bench.until_index(bench.index_now() + 80)
            offer = bench.cycle + 3 * FRAME_CYCLES
            word = lane.wrap32(rng.randrange(-2**27, 2**27))
            handoff = bench.restart(slot, bench.index_now() + 40, word, rate, not_before=offer)
            moved = replace(config, carr_freq=lane.wrap32(rng.randrange(-2**27, 2**27)))
            commit = bench.commit(slot, moved, second, pair=pair, start=start, apply_index=bench.index_now(),
                                  not_before=offer + offset)
            await bench.until_idle()
            trials.append((name, start, offset, offer, handoff, commit))
    await bench.until_index(bench.index_now() + 1400)
    await bench.finish()

    def block_of(cycle):
        return frame_of(bench, cycle) // lane.STEP_BLOCK

    for name, start, offset, offer, handoff, commit in trials:
        label = f"{name} commit offered {offset:+d} from the restart's offer"
        offered = offer + offset
        bench.expect(handoff.taken == offer and commit.taken == offered,
                     f"{label}: restart taken in {handoff.taken - offer:+d} and commit in {commit.taken - offer:+d}, "
                     f"both expected at their offer")
        bench.expect(not offer <= commit.accepted <= handoff.accepted,
                     f"{label}: left its entry in cycle {commit.accepted - offer:+d} while the restart was offered "
                     f"or waiting (left in {handoff.accepted - offer:+d})")
        if not start:
            wanted = handoff.accepted + 1 if offer <= offered <= handoff.accepted else offered
            bench.expect(commit.accepted == wanted, f"{label}: left in {commit.accepted - offer:+d}, expected "
                                                    f"{wanted - offer:+d}")
        else:
            eligible = offered + 1
            free = handoff.accepted + 1 if offer <= eligible <= handoff.accepted else eligible
            bench.errors += lane.restart_take_errors(bench.model, slots[name], [(label, free, commit.accepted)],
                                                     block_of, VISIT_HOLD_SLACK)
    dut._log.info(f"(kind, offset, restart left, commit left) from the restart's offer: "
                  f"{[(n, o, r.accepted - c, t.accepted - c) for n, _, o, c, r, t in trials]}")
    bench.report()


async def restart_parity_run(dut, pair):
    """A pending restart whose entry fails parity, then an update of the old generation and a new restart."""
    bench = await start_bench(dut, 150000)
    bench.check_notices = True
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second, third = epoch_samples(start, 127, rate, 3)
    slot = 12 if pair else 9
    config = gold_single(rng, lane.ROLE_MASTER if pair else lane.ROLE_SINGLE)
    if pair:
        bench.commit(slot, config, stimulus.random_slave(rng, config), pair=True, start=True, apply_index=start)
    else:
        bench.commit(slot, config, start=True, apply_index=start)
    await bench.until_index(first + 20)
    dump = dumps_of(bench, slot)[-1]
    generation = dump["generation"]
    bench.expect(dump["index"] == first, f"slot {slot} first dumped at {dump['index']}, not {first}")

    # Restart parked well ahead; an update of the dump's generation now finds the slot one ahead
    park = first + 2000
    restart = bench.restart(slot, park, lane.wrap32(rng.randrange(-2**27, 2**27)), rate)
    # Beside the single, an idle slot whose first start is parked too: it has no dumps to set back to
    idle = None if pair else 5
    if idle is not None:
        bench.commit(idle, gold_single(rng), start=True, apply_index=park)
    await bench.until_idle()
    await bench.cycles(4)
    pending = await bench.read_status(slot)
    pending_cycle = bench.cycle
    stale = lane.Update(slot=slot, generation=generation, apply_index=first + 256,
                        carr_freq=lane.wrap32(dump["carr_freq"] + 555), code_rate=dump["code_rate"])
    discards = bench.read_counters()["discard"]
    bench.update(stale)
    await bench.until_idle()
    await bench.cycles(4)
    discarded = bench.read_counters()["discard"] - discards

    # Flip the entry; the slot's next visit finds it
    checked = bench.index_now() + 4
    bench.flip(lane.TABLE_RESTART, slot, flip_cycle(bench, slot, checked))
    if idle is not None:
        bench.flip(lane.TABLE_RESTART, idle, flip_cycle(bench, idle, checked))
    await bench.until_index(checked + 2)
    after = await bench.read_status(slot)
    after_cycle = bench.cycle
    idle_after = await bench.read_status(idle) if idle is not None else None
    idle_cycle = bench.cycle

    # The old generation is current again, so the update of the degraded dump applies
    await bench.until_index(second + 20)
    degraded = dumps_of(bench, slot)[-1]
    fresh = lane.Update(slot=slot, generation=degraded["generation"], apply_index=second + 256,
                        carr_freq=lane.wrap32(degraded["carr_freq"] + 777), code_rate=degraded["code_rate"])
    bench.update(fresh)
    await bench.until_idle()

    # A new restart steps the generation again and runs
    await bench.until_index(third + 20)
    again = third + 400
    second_restart = bench.restart(slot, again, lane.wrap32(rng.randrange(-2**27, 2**27)), rate)
    await bench.until_idle()
    await bench.until_index(again + 1200)
    await bench.finish()

    step = (generation + 1) & lane.GEN_MASK
    bench.expect(pending["generation"] == step and pending["restart_pending"] == 1,
                 f"status after the restart write {pending}, generation {step} and a pending restart expected")
    bench.expect(pending["generation"] == bench.model.generation_at(slot, pending_cycle),
                 f"slot {slot} generation {pending['generation']}, model "
                 f"{bench.model.generation_at(slot, pending_cycle)}")
    bench.expect(discarded == 1, f"{discarded} updates of generation {generation} discarded while the restart "
                                 f"was pending, 1 expected")
    bench.expect(after["generation"] == generation and after["restart_pending"] == 0,
                 f"status after the parity error {after}, generation {generation} and no pending restart expected")
    bench.expect(after == bench.model.status(slot, after_cycle), f"slot {slot} status {after}, model "
                                                                  f"{bench.model.status(slot, after_cycle)}")
    reported = [(entry[2], entry[3]) for entry in bench.state_errors]
    flipped = [slot] if idle is None else sorted([slot, idle])
    bench.expect(sorted(reported) == [(number, lane.TABLE_RESTART) for number in flipped],
                 f"state errors (slot, table) {reported}")
    parity = sorted(event for event in bench.seen_events if event[0] == lane.EV_STATE_PARITY)
    bench.expect(parity == [(lane.EV_STATE_PARITY, number, 0, checked) for number in flipped],
                 f"STATE_PARITY events {parity}, one for each of slots {flipped} at sample {checked} expected")
    if idle is not None:
        bench.expect(idle_after == bench.model.status(idle, idle_cycle)
                     and idle_after["generation"] == 1 and idle_after["restart_pending"] == 0,
                     f"idle slot {idle} status {idle_after}: it keeps the stepped generation 1 with nothing "
                     f"pending (model {bench.model.status(idle, idle_cycle)})")
        bench.expect(not dumps_of(bench, idle), f"idle slot {idle} dumped although its start was dropped")
    bench.expect(degraded["index"] == second and degraded["degraded"] == 1 and degraded["generation"] == generation,
                 f"the dump after the error: sample {degraded['index']}, degraded {degraded['degraded']}, "
                 f"generation {degraded['generation']}")
    if pair:
        bench.expect(degraded["slave_restarted"] == 0, "the dropped restart initialized the slave")
    dumps = dumps_of(bench, slot)
    bench.expect(all(d["carr_freq"] != restart.item.carr_freq for d in dumps), "the slot ran the failed restart")
    applied = [d for d in dumps if d["index"] == third]
    bench.expect(applied and applied[0]["carr_freq"] == fresh.carr_freq and applied[0]["degraded"] == 0,
                 f"the dump at {third} does not run on the update of generation {generation}: {applied}")
    late = [d for d in dumps if lane.index_diff(d["index"], again) >= 0]
    bench.expect(late and all(d["generation"] == step for d in late)
                 and late[0]["carr_freq"] == second_restart.item.carr_freq,
                 f"dumps after the second restart: {[(d['index'], d['generation']) for d in late][:4]}")
    steps = [(notice[1], notice[3]) for notice in bench.notices if notice[1] == slot]
    bench.expect(steps == [(slot, generation), (slot, step), (slot, step)],
                 f"restart notices (slot, generation) {steps}: the start, the dropped restart and the new one")
    lane_number = lane_of(slot)
    checked_read = read_cycle(bench, slot, checked)
    bench.expect(bench.setbacks == [(checked_read + 7, lane_number, slot, generation)],
                 f"set-back notices (cycle, lane, slot, generation) {bench.setbacks}, one in cycle "
                 f"{checked_read + 7} expected")
    bench.report()


@cocotb.test()
async def corr_restart_parity(dut):
    """A single's pending restart entry fails parity: dropped, generation set back and announced, and the
    updates of the old generation applied again."""
    await restart_parity_run(dut, pair=False)


@cocotb.test()
async def corr_restart_parity_pair(dut):
    """The same on a pair's master, whose slave is not initialized by the dropped restart."""
    await restart_parity_run(dut, pair=True)


@cocotb.test()
async def corr_state_generation_parity(dut):
    """A generation bit flipped in the state word of running singles and masters, with and without a
    restart pending: the generation is rebuilt, and the slots' updates and restarts go on as before."""
    bench = await start_bench(dut, 120000)
    bench.check_notices = True
    rng = bench.rng
    now = bench.index_now()
    start = now + 60
    rate = stimulus.rate_for(127, 520)
    first, second, third = epoch_samples(start, 127, rate, 3)

    # Singles 9 and 38, masters 60 and 90 with their slaves; 38 and 90 get a restart parked past the flip
    singles, masters = (9, 38), (60, 90)
    parked = (38, 90)
    for slot in singles:
        bench.commit(slot, gold_single(rng), start=True, apply_index=start)
    for slot in masters:
        config = gold_single(rng, lane.ROLE_MASTER)
        bench.commit(slot, config, stimulus.random_slave(rng, config), pair=True, start=True, apply_index=start)
    slots = singles + masters
    await bench.until_index(first + 20)
    generations = {slot: dumps_of(bench, slot)[-1]["generation"] for slot in slots}

    park = second + 200
    restarts = {slot: bench.restart(slot, park, lane.wrap32(rng.randrange(-2**27, 2**27)), rate)
                for slot in parked}
    await bench.until_idle()

    # One generation bit of each state word, found at the visit of sample `checked`
    checked = bench.index_now() + 40
    bits = {}
    for slot in slots:
        bits[slot] = rng.choice(bench.tables.generation_bits(slot))
        bench.flip(lane.TABLE_STATE, slot, flip_cycle(bench, slot, checked), bits[slot], "generation")
    await bench.until_index(checked + 2)
    statuses = {}
    for slot in slots:
        status = await bench.read_status(slot)
        statuses[slot] = (status, bench.model.status(slot, bench.cycle))

    # Updates of the dump after the flip: kept where nothing is pending, dropped where the restart is
    await bench.until_index(second + 20)
    discards = bench.read_counters()["discard"]
    fresh = {}
    for slot in slots:
        dump = [d for d in dumps_of(bench, slot) if d["index"] == second]
        source = dump[0] if dump else dumps_of(bench, slot)[-1]
        fresh[slot] = lane.Update(slot=slot, generation=source["generation"], apply_index=second + lane.UPDATE_DELAY,
                                  carr_freq=lane.wrap32(source["carr_freq"] + 777), code_rate=source["code_rate"])
        bench.update(fresh[slot])
    await bench.until_idle()
    await bench.cycles(FRAME_CYCLES)
    discarded = bench.read_counters()["discard"] - discards

    # A second flip between the parked restart and its first dump, which then loses the restart mark
    after_park = epoch_samples(park, 127, rate, 3)
    rechecked = park + 100
    for slot in parked:
        bench.flip(lane.TABLE_STATE, slot, flip_cycle(bench, slot, rechecked),
                   rng.choice(bench.tables.generation_bits(slot)), "generation")

    # An update of the restart's generation applies
    await bench.until_index(after_park[0] + 20)
    later = {}
    for slot in parked:
        dump = dumps_of(bench, slot)[-1]
        later[slot] = lane.Update(slot=slot, generation=dump["generation"],
                                  apply_index=after_park[0] + lane.UPDATE_DELAY,
                                  carr_freq=lane.wrap32(dump["carr_freq"] + 999), code_rate=dump["code_rate"])
        bench.update(later[slot])
    await bench.until_idle()
    await bench.until_index(after_park[2] + 20)
    await bench.finish()

    dut._log.info(f"generation bits flipped by slot {bits}, generations before the flip {generations}")
    reported = sorted((entry[2], entry[3]) for entry in bench.state_errors)
    bench.expect(reported == sorted([(slot, lane.TABLE_STATE) for slot in slots + parked]),
                 f"state errors (slot, table) {reported}, table 0 once for each of {slots} and again for "
                 f"{parked} expected")
    parity = sorted(event for event in bench.seen_events if event[0] == lane.EV_STATE_PARITY)
    wanted = sorted([(lane.EV_STATE_PARITY, slot, 0, checked) for slot in slots]
                    + [(lane.EV_STATE_PARITY, slot, 0, rechecked) for slot in parked])
    bench.expect(parity == wanted, f"STATE_PARITY events {parity}, {wanted} expected")
    bench.expect(bench.setbacks == [], f"set-back notices {bench.setbacks} without a dropped restart")
    bench.expect(discarded == len(parked), f"{discarded} of the updates after the flip discarded, "
                                           f"{len(parked)} expected (those of the slots with a restart pending)")

    for slot in slots:
        generation = generations[slot]
        pending = slot in parked
        status, model_status = statuses[slot]
        current = (generation + pending) & lane.GEN_MASK
        bench.expect(status == model_status and status["generation"] == current
                     and status["restart_pending"] == pending,
                     f"slot {slot} status after the flip {status}, model {model_status}, generation {current} "
                     f"and restart pending {int(pending)} expected")
        made = [d for d in dumps_of(bench, slot) if d["index"] == second]
        model_dump = [d for d in bench.model.dumps if d.slot == slot and d.index == second]
        shown = {name: made[0][name] for name in ("generation", "degraded", "restarted")} if made else None
        bench.expect(made and model_dump and made[0]["generation"] == model_dump[0].generation == generation
                     and made[0]["degraded"] == 1 and made[0]["restarted"] == 0,
                     f"slot {slot} dump at sample {second}: {shown}, generation {generation} after bit "
                     f"{bits[slot]} of the state word flipped, degraded 1 and restarted 0 expected")
        applied = [d for d in dumps_of(bench, slot) if d["index"] == third]
        if not pending:
            bench.expect(applied and applied[0]["carr_freq"] == fresh[slot].carr_freq
                         and applied[0]["generation"] == generation and applied[0]["degraded"] == 0,
                         f"slot {slot} dump at {third} does not run on the update of generation {generation}")
            continue
        runs = [d for d in dumps_of(bench, slot) if lane.index_diff(d["index"], park) >= 0]
        step = (generation + 1) & lane.GEN_MASK
        bench.expect(len(runs) >= 3 and all(d["generation"] == step for d in runs)
                     and runs[0]["carr_freq"] == restarts[slot].item.carr_freq,
                     f"slot {slot} dumps after its parked restart {[(d['index'], d['generation']) for d in runs]}, "
                     f"generation {step} from the restart expected")
        bench.expect(runs and runs[0]["index"] == after_park[0] and runs[0]["restarted"] == 0
                     and runs[0]["degraded"] == 1,
                     f"slot {slot} first dump after the restart and the second flip "
                     f"{runs[:1]}, at {after_park[0]} with restarted 0 and degraded 1 expected")
        if slot in masters:
            bench.expect(runs and runs[0]["slave_restarted"] == 1,
                         f"pair {slot} lost its slave's restart mark with the master's: {runs[:1]}")
        bench.expect(len(runs) >= 3 and runs[1]["carr_freq"] == later[slot].carr_freq,
                     f"slot {slot} dump at {after_park[1]} does not run on the update of generation {step}")
    bench.report()


def reference_dumps(epochs, start, periods, updates):
    """(epoch number, periods) of each dump of a single under the integration rule of the tracking
    specification, with updates given as (apply index, epoch adjust, full_periods), all applied on time."""
    done = integrated = full = 0
    first = start
    made = []
    pending = sorted(updates)
    for number, epoch in enumerate(epochs, 1):
        while pending and pending[0][0] <= epoch:
            _, adjust, full = pending.pop(0)
            target = periods if full else 1
            total = done + adjust
            done = min(total - target if total >= target else total, 31)
        target = periods if full else 1
        if done + 1 >= target and epoch - first + 1 >= lane.MIN_DUMP_SAMPLES:
            made.append((number, min(integrated + 1, 31)))
            done = integrated = 0
            first = epoch + 1
        else:
            done = min(done + 1, 31)
            integrated = min(integrated + 1, 31)
    return made


@cocotb.test()
async def corr_epoch_adjust_periods(dut):
    """Epoch adjusts of long integrations: the dump falls early, or late when the adjust wraps, and its
    periods are those it integrated, up to the saturation at 31."""
    bench = await start_bench(dut, 900_000)
    rng = bench.rng
    now = bench.index_now()
    start = now + 80

    # slot: (configured periods, samples per period, planned updates) with each update as (epoch
    # whose dump sends it, apply epoch or None for 256 samples after that dump, samples after the
    # apply epoch, epoch adjust)
    plans = {
        # The reported case: 4-period bits, sync one period after an edge
        5: (4, 540, [(3, None, 0, 1), (6, None, 0, 0), (10, None, 0, 0), (14, None, 0, 0)]),
        # The specification's example: 20 periods, sync 7 periods after an edge
        34: (20, 520, [(2, None, 0, 7), (15, None, 0, 0)]),
        # An adjust that wraps in the middle of a long integration makes it longer
        63: (4, 540, [(2, None, 0, 0), (6, None, 0, 0), (10, 12, 100, 3), (15, None, 0, 0)]),
        # A wrap after 15 periods of a 20-period integration holds 35 periods
        92: (20, 180, [(3, None, 0, 0), (23, 38, 50, 5)]),
    }
    epochs = {}
    for slot, (periods, samples, _) in plans.items():
        config = replace(gold_single(rng), code_rate=stimulus.rate_for(127, samples), periods=periods)
        bench.commit(slot, config, start=True, apply_index=start)
        epochs[slot] = epoch_samples(start, 127, config.code_rate, 120)

    sent = {slot: [] for slot in plans}

    def send(cycle, dump):
        slot = dump["slot"]
        if slot not in plans or dump["index"] not in epochs[slot]:
            return
        number = epochs[slot].index(dump["index"]) + 1
        for after, apply_epoch, offset, adjust in plans[slot][2]:
            if after != number:
                continue
            apply_index = dump["index"] + lane.UPDATE_DELAY if apply_epoch is None else \
                epochs[slot][apply_epoch - 1] + offset
            update = lane.Update(slot=slot, generation=dump["generation"], apply_index=apply_index,
                                 carr_freq=dump["carr_freq"], code_rate=dump["code_rate"],
                                 epoch_adjust=adjust, full_periods=1)
            sent[slot].append((apply_index, adjust, 1))
            bench.update(update, not_before=cycle)

    bench.dump_listeners.append(send)
    last = max(epochs[slot][35] for slot in plans)
    await bench.until_index(last + 100)
    await bench.finish()

    for slot, (periods, _, planned) in plans.items():
        updates = [(epochs[slot][after - 1] + lane.UPDATE_DELAY if apply_epoch is None else
                    epochs[slot][apply_epoch - 1] + offset, adjust, 1)
                   for after, apply_epoch, offset, adjust in planned]
        expected = [made for made in reference_dumps(epochs[slot], start, periods, updates)
                    if epochs[slot][made[0] - 1] <= last]
        seen = [(epochs[slot].index(d["index"]) + 1 if d["index"] in epochs[slot] else d["index"], d["periods"])
                for d in dumps_of(bench, slot)]
        bench.expect(seen == expected, f"slot {slot} dumps (epoch, periods) {seen}, {expected} expected")
        bench.expect(sorted(sent[slot]) == sorted(updates),
                     f"slot {slot} sent updates {sent[slot]}, the plan has {updates}")

    # The plans must reach the cases they are written for
    example = reference_dumps(epochs[34], start, 20, [(epochs[34][1] + lane.UPDATE_DELAY, 7, 1)])
    bench.expect(example[2] == (15, 13), f"the 20-period example dumps {example[:3]}")
    bench.expect(any(made[1] == 31 for made in reference_dumps(
        epochs[92], start, 20, [(epochs[92][2] + lane.UPDATE_DELAY, 0, 1), (epochs[92][37] + 50, 5, 1)])),
        "no dump of slot 92 saturates")
    bench.report()
