"""The chain on the model alone, for runs without the testbench."""

from bk_model import integ as im
from bk_model import loop as lm


class ModelBackend:
    def __init__(self, slots=112):
        self.model = im.IntegModel(slots=slots)
        self.loop = lm.LoopModel(slots)
        self.coef = [[0] * lm.COEF_WORDS for _ in range(lm.NUM_SETS)]
        self.generation = [0] * slots
        self.events = []

    async def configure(self, thresholds, coef, band_ratio):
        self.model.set_thresholds(thresholds)
        self.coef = coef
        self.model.band_ratio = band_ratio

    async def partners(self, partners):
        for p, q in partners.items():
            self.model.partner_enable[p] = 1
            self.model.partner_pair[p] = q

    async def commit(self, commit):
        self.model.commit(commit)
        if commit["start"]:
            self.generation[commit["slot"]] = (self.generation[commit["slot"]] + 1) & 0xF

    async def round(self, dumps):
        updates = []
        for dump in dumps:
            head = self.model.head(dump)
            out = self.loop.job(dump, head.mode, head.rel_mode, head.pull_in_set, head.track_set,
                                self.coef)
            outcome = self.model.finish(head, out, self.generation[dump["slot"]])
            self.loop.writeback(dump["slot"], outcome.accepted)
            self.events += outcome.events
            update = outcome.update
            if update is not None:
                update = self.model.writer(update, self.generation[dump["slot"]])
            updates.append(update)
        return updates

    async def take_events(self):
        events, self.events = self.events, []
        return events

    async def epoch(self, epoch, phases):
        self.model.epoch_taken(epoch)
        for slot, phase in phases:
            self.model.band_phase(slot, phase)
        return self.model.band_end()
