"""Channels of the random bit-exact test: a pair channel behind a stand-in for its lane."""

from bk_model import integ as im
from bk_model import slips
from integ_env import commit_fields, slot_config

NH10 = (0, 0, 0, 0, 1, 1, 0, 1, 0, 1)


class Lane:
    """One single or pair: dumps from a pair channel, with the lane's counters as the updates
    leave them. The long-integration switch and the adjusts are followed only as far as the
    dump fields need; the alignment of the integration itself is not modelled."""

    def __init__(self, slot, pair, band, cn0, seed, periods=1, sec_index=None, sets=(0, 1),
                 symbol_periods=20):
        self.slot = slot
        self.pair = pair
        self.band = band
        self.periods = periods
        self.sec_index = sec_index
        self.sets = sets
        name = "L5" if band == 0 else "L1"
        self.channel = slips.satellite(name, cn0, seed, data=sec_index is None,
                                       start=seed % 5000)
        self.channel.truth.symbol_periods = symbol_periods
        if sec_index is not None:
            self.channel.truth.secondary = NH10
        self.generation = 0
        self.dump_generation = 0
        self.switch_after = 0
        self.full = 0
        self.sec_sync = 0
        self.sec_count = 0
        self.lost_rounds = 0

    @property
    def role(self):
        return im.ROLE_MASTER if self.pair else im.ROLE_SINGLE

    def config(self, sets=None):
        first = slot_config(self.role, self.band, self.periods, *(sets or self.sets),
                            sec_enable=int(self.sec_index is not None),
                            sec_index=self.sec_index or 0)
        second = slot_config(im.ROLE_SLAVE, self.band) if self.pair else None
        return first, second

    def start(self, bench, sets=None, restart=True):
        first, second = self.config(sets)
        bench.commit(commit_fields(self.slot, first, second, start=int(restart)))
        if restart:
            self.generation = (self.generation + 1) & 0xF
            # The dump after the commit still ends an integration of the old generation
            self.switch_after = 1 if self.dump_generation else 0
            if not self.dump_generation:
                self._restart()

    def _restart(self):
        self.dump_generation = self.generation
        self.full = self.sec_sync = self.sec_count = 0
        self.channel.rel_phase = 0

    def make(self, rng, degraded=0.02):
        if self.dump_generation != self.generation:
            if self.switch_after:
                self.switch_after -= 1
            else:
                self._restart()
        periods = self.periods if self.full else 1
        dump = self.channel.next_dump(periods)
        length = len(NH10)
        self.sec_count = (self.sec_count + periods) % length
        dump.update(slot=self.slot, role=self.role, generation=self.dump_generation,
                    degraded=int(rng.random() < degraded), sec_count=self.sec_count,
                    sec_sync=self.sec_sync, full_periods=self.full)
        if not self.pair:
            dump["slave_i"] = dump["slave_q"] = 0
            dump["rel_freq"] = 0
        return dump

    def apply(self, update):
        if update is None:
            return
        self.channel.update(update)
        self.full = update["full_periods"]
        self.sec_sync = update["sec_sync"]
        self.sec_count = (self.sec_count + update["sec_adjust"]) % len(NH10)
