# Lane pulses for the collector figures

import bisect

import cocotb
from cocotb.triggers import RisingEdge

# Each lane block holds its decode lane as u_lane behind the border registers
LANE_INSTANCES = ("u_x_lane", "u_z_lane")
LANE_CORE = "u_lane"
LANE_NAMES = ("X", "Z")
PROBES = ("commit_start", "epoch_start", "collector_overflow")
HISTOGRAM_BIN = 10


class ProbeMissing(AssertionError):
    pass


def find_probe(dut, lane, name):
    path = f"bol_top.{LANE_INSTANCES[lane]}.{LANE_CORE}.{name}"
    try:
        handle = getattr(getattr(getattr(dut, LANE_INSTANCES[lane]), LANE_CORE), name)
    except AttributeError:
        raise ProbeMissing(f"probe {path} not found, so the collector figures cannot be measured") from None
    if len(handle) != 1:
        raise ProbeMissing(f"probe {path} is {len(handle)} bits wide, expected a one-bit pulse")
    return handle


class LanePulses:
    """Cycles of every commit start, epoch start and overflow pulse, per lane."""

    def __init__(self, tb):
        self.tb = tb
        self.handles = [[find_probe(tb.dut, lane, name) for name in PROBES] for lane in (0, 1)]
        self.cycles = [{name: [] for name in PROBES} for _ in (0, 1)]
        self.problems = []
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        clock = self.tb.clock
        last_high = [None, None]
        while self.running:
            await RisingEdge(self.tb.dut.clk)
            cycle = clock.cycle()
            for lane in (0, 1):
                for name, handle in zip(PROBES, self.handles[lane]):
                    if int(handle.value):
                        self.cycles[lane][name].append(cycle)
                overflow = self.cycles[lane]["collector_overflow"]
                if overflow and overflow[-1] == cycle:
                    if last_high[lane] == cycle - 1 and len(self.problems) < 8:
                        self.problems.append(f"{LANE_NAMES[lane]} lane collector_overflow high for two cycles at {cycle}")
                    last_high[lane] = cycle

    def stop(self):
        self.running = False

    def between(self, lane, name, first, last):
        values = self.cycles[lane][name]
        return values[bisect.bisect_left(values, first) : bisect.bisect_left(values, last)]

    def round_epochs(self, lane, first, last):
        """Epochs of one round in [first, last): start cycles, commit starts and overflows per epoch."""
        starts = self.between(lane, "epoch_start", first, last)
        bounds = starts + [last]
        epochs = []
        for index, start in enumerate(starts):
            epochs.append(
                {
                    "start": start,
                    "commits": self.between(lane, "commit_start", start, bounds[index + 1]),
                    "overflows": self.between(lane, "collector_overflow", start, bounds[index + 1]),
                }
            )
        early = self.between(lane, "collector_overflow", first, starts[0] if starts else last)
        return epochs, early


def round_windows(results):
    """Each round's cycles, from its last syndrome beat to the next round's."""
    windows = []
    for index, result in enumerate(results):
        first = result.frame.record.last_cycle
        if index + 1 < len(results):
            last = results[index + 1].frame.record.last_cycle
        else:
            last = max(cycle for cycle in result.status_presented if cycle is not None) + 1
        windows.append((first, last))
    return windows


def histogram_line(values, width=HISTOGRAM_BIN):
    if not values:
        return "none"
    counts = {}
    for value in values:
        counts[value // width] = counts.get(value // width, 0) + 1
    return ", ".join(f"{key * width}-{key * width + width - 1}: {counts[key]}" for key in sorted(counts))


def collector_figures(pulses, results):
    """Per lane: commit-to-commit cycles, first-epoch cycles and the overflow counts."""
    figures = []
    for lane in (0, 1):
        intervals = []
        first_epochs = []
        epochs_after_commit = 0
        first_overflows = 0
        commit_overflows = 0
        stray = 0
        for first, last in round_windows(results):
            epochs, early = pulses.round_epochs(lane, first, last)
            stray += len(early)
            commits = pulses.between(lane, "commit_start", first, last)
            intervals += [later - earlier for earlier, later in zip(commits, commits[1:])]
            if epochs and commits:
                first_epochs.append(commits[0] - epochs[0]["start"])
            if epochs:
                first_overflows += len(epochs[0]["overflows"])
                epochs_after_commit += len(epochs) - 1
                commit_overflows += sum(len(epoch["overflows"]) for epoch in epochs[1:])
        figures.append(
            {
                "intervals": intervals,
                "first_epochs": first_epochs,
                "epochs_after_commit": epochs_after_commit,
                "first_overflows": first_overflows,
                "commit_overflows": commit_overflows,
                "stray_overflows": stray,
            }
        )
    return figures


def log_collector_figures(log, label, figures):
    for lane, figure in enumerate(figures):
        name = LANE_NAMES[lane]
        intervals = sorted(figure["intervals"])
        if intervals:
            log.info(
                "%s %s lane, cycles from one commit start to the next: %d intervals, mean %.1f, p99 %d, max %d",
                label, name, len(intervals), sum(intervals) / len(intervals),
                intervals[max(0, -(-99 * len(intervals) // 100) - 1)], intervals[-1],
            )
        log.info("%s %s lane, commit-to-commit histogram: %s", label, name, histogram_line(intervals))
        first_epochs = sorted(figure["first_epochs"])
        if first_epochs:
            log.info(
                "%s %s lane, first epoch start to first commit start: mean %.1f, max %d cycles",
                label, name, sum(first_epochs) / len(first_epochs), first_epochs[-1],
            )
        log.info(
            "%s %s lane: %d of %d epochs after a commit fell back to a sweep, %d first epochs filled the set, "
            "%d overflow pulses outside an epoch",
            label, name, figure["commit_overflows"], figure["epochs_after_commit"], figure["first_overflows"],
            figure["stray_overflows"],
        )
