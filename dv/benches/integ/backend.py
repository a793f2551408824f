"""The chain on the testbench, for the statistical runs."""


class BenchBackend:
    def __init__(self, bench):
        self.bench = bench
        self.taken = 0

    async def configure(self, thresholds, coef, band_ratio):
        self.bench.set_thresholds(thresholds)
        self.bench.set_coefficients(coef)
        self.bench.set_band_ratio(band_ratio)

    async def partners(self, partners):
        for p, q in partners.items():
            self.bench.set_partner(p, q)

    async def commit(self, commit):
        self.bench.commit(commit)
        await self.bench.drain(extra=2)

    async def round(self, dumps):
        jobs = [self.bench.submit(dump) for dump in dumps]
        await self.bench.drain(extra=4)
        self.bench.check("statistical run")
        return [job.update if job.expect_update else None for job in jobs]

    async def take_events(self):
        events = [ev for _, ev in self.bench.popped[self.taken:]]
        self.taken = len(self.bench.popped)
        return events

    async def epoch(self, epoch, phases):
        bench = self.bench
        count = len(bench.verdicts)
        bench.epoch(epoch)
        bench.band(phases)
        await bench.drain(extra=4)
        if len(bench.verdicts) != count + 1:
            raise AssertionError("the between-band check gave no verdict")
        return bench.verdicts[-1]
