"""The pair test's setup and its check of u_corr traffic against the lane model, live or from a trace file."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "corr"))

from bk_model import code as codes  # noqa: E402
from bk_model import lane  # noqa: E402
from bk_model import signal as signals  # noqa: E402
from packing import Package  # noqa: E402

SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
CORE_PS = 2000
FE_PS = CORE_PS * FRAME_CYCLES
SAMPLES = 3500

PACKAGE = Package()

# Trace records, one a line as "cycle kind [hex ...]". The check reads the port kinds, and the gate-level
# replay also compares the AXI4-Lite handshake kinds with those of its recorded stimulus.
PORT_KINDS = ("frame", "commit", "restart", "update", "code", "ready_low", "dump", "tables", "end")
HANDSHAKE_KINDS = ("aw", "w", "b", "ar", "r")

# Gold code and loop settings of the pair
GOLD_LENGTH = 127
GOLD_DEGREE = 7
GOLD_INIT1 = 0x7F
GOLD_INIT2 = 0x2D
IF_CYCLES = 0.0173
CODE_PERIOD = 640


def gold_entry():
    taps1, taps2 = signals.GOLD_PAIRS[GOLD_DEGREE]
    return codes.TapEntry(GOLD_DEGREE, taps1, taps2, 0)


def code_rate():
    return int(GOLD_LENGTH / CODE_PERIOD * 2**32)


def pair_configs():
    master = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=0, code_src=lane.CODE_SRC_GOLD, code_index=1,
                             code_length=GOLD_LENGTH, lfsr1_init=GOLD_INIT1, lfsr2_init=GOLD_INIT2, periods=1,
                             spacing=16, pull_in_set=0, track_set=1, carr_freq=int(round(IF_CYCLES * 2**32)),
                             code_rate=code_rate())
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=0)
    return master, slave


def slot_config(fields):
    return lane.SlotConfig(**{name: fields[name] for name in lane.SlotConfig().as_dict()})


def read_trace(path):
    """Records of a trace file. A field with an unknown bit does not parse, so it fails the check."""
    records = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if len(fields) < 2 or fields[1] not in PORT_KINDS + HANDSHAKE_KINDS:
            raise AssertionError(f"{path}:{number}: not a trace record: {line!r}")
        try:
            records.append((int(fields[0]), fields[1], *(int(value, 16) for value in fields[2:])))
        except ValueError as error:
            raise AssertionError(f"{path}:{number}: unknown or bad value in {line!r}") from error
    return records


def check_records(records, start, samples=SAMPLES):
    """Feeds the lane model with what u_corr took and compares every dump it gave. Returns a summary line."""
    model = lane.Correlator(SLOTS_PER_LANE, FRAME_CYCLES)
    frames = {}
    commits = []
    dumps = []
    ready_low = set()
    end_cycle = None
    last_index = None
    tables_seen = False

    for cycle, kind, *values in records:
        if kind == "tables":
            tap_struct = PACKAGE["bk_tap_entry_t"]
            sec_struct = PACKAGE["bk_sec_entry_t"]
            taps, secs = values
            for entry in range(16):
                value = tap_struct.unpack(taps >> (entry * tap_struct.width))
                model.tap_table[entry] = codes.TapEntry(value["length"], value["taps1"], value["taps2"],
                                                        value["reset_count"])
            for entry in range(8):
                value = sec_struct.unpack(secs >> (entry * sec_struct.width))
                model.sec_table[entry] = codes.SecEntry(value["length"], value["chips"])
            assert model.tap_table[1] == gold_entry(), f"tap entry 1 reached the correlator as {model.tap_table[1]}"
            tables_seen = True
        elif kind == "frame":
            frame = PACKAGE["bk_frame_t"].unpack(values[0])
            index = frame["index"]
            streams = tuple((s["i"], s["q"]) for s in frame["stream"])
            frames[index] = lane.Frame(index, cycle, streams, frame["blank"], frame["blanked"])
            if index - 1 in frames:
                model.frame(frames.pop(index - 1))
            last_index = index
        elif kind == "commit":
            commit = PACKAGE["bk_commit_t"].unpack(values[0])
            commits.append(commit)
            model.commit(cycle, commit["slot"], commit["pair"], commit["start"], commit["apply_index"],
                         slot_config(commit["first"]), slot_config(commit["second"]))
        elif kind == "restart":
            restart = PACKAGE["bk_restart_t"].unpack(values[0])
            model.restart(cycle, restart["slot"], restart["apply_index"], restart["carr_freq"], restart["code_rate"])
        elif kind == "update":
            value = PACKAGE["bk_update_t"].unpack(values[0])
            value.pop("seq")
            model.update(cycle, lane.Update(**value))
        elif kind == "code":
            request = PACKAGE["bk_code_req_t"].unpack(values[0])
            if request["write"] and request["addr"] < codes.WORDS_PER_LANE:
                model.code_ram[request["lane"]].write(request["addr"], request["wdata"])
        elif kind == "ready_low":
            ready_low.add(cycle)
        elif kind == "dump":
            dumps.append((cycle, PACKAGE["bk_dump_t"].unpack(values[0])))
        elif kind == "end":
            end_cycle = cycle

    assert tables_seen, "the trace holds no tap and secondary tables"
    assert end_cycle is not None, "the trace ends before the run did"
    assert last_index is not None and last_index >= start + samples, \
        f"the correlator reached sample {last_index}, short of {start + samples}"
    assert commits, "the commit never reached the correlator"
    commit = commits[0]
    master, _ = pair_configs()
    assert commit["slot"] == 2 and commit["pair"] == 1 and commit["start"] == 1
    assert commit["apply_index"] == start, f"commit applies at {commit['apply_index']}, written {start}"
    assert slot_config(commit["first"]) == master and slot_config(commit["second"]).role == lane.ROLE_SLAVE

    # The output register holds a few frames of dumps, so the last three frames are left out
    last_cycle = end_cycle - 3 * FRAME_CYCLES
    output = lane.DumpOutput(SLOTS_PER_LANE)
    delivered, dropped = output.run(model.dumps, lambda cycle: cycle not in ready_low, last_cycle)
    seen = [(cycle, dump) for cycle, dump in dumps if cycle <= last_cycle]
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
    for dump in pair_dumps[1:]:
        prompt = dump["prompt_i"] ** 2 + dump["prompt_q"] ** 2
        assert prompt > 2 * (dump["early_i"] ** 2 + dump["early_q"] ** 2), "no prompt peak on the pair's signal"
    return f"start {start}, {len(pair_dumps)} pair dumps, all {len(seen)} dumps match the model"
