# Correction stream scoreboard

import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.triggers import Event, First, Timer

# Make the model package importable from dv/
DV_DIR = Path(__file__).resolve().parent.parent
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model.block import reserve_cut_allowed  # noqa: E402

KIND_CORRECTION = 0
KIND_STATUS = 1
KIND_READOUT = 2

STOP_ZERO = 0
STOP_CONVERGED = 1
STOP_FLIP_CAP = 2
STOP_DEADLINE = 3
STOP_FRAMING = 4
STOP_NO_CODE = 5
STOP_BP_FAULT = 6
STOP_READOUT_LIMIT = 7

STOP_NAMES = {
    STOP_ZERO: "ZERO",
    STOP_CONVERGED: "CONVERGED",
    STOP_FLIP_CAP: "FLIP_CAP",
    STOP_DEADLINE: "DEADLINE",
    STOP_FRAMING: "FRAMING",
    STOP_NO_CODE: "NO_CODE",
    STOP_BP_FAULT: "BP_FAULT",
    STOP_READOUT_LIMIT: "READOUT_LIMIT",
}

LANE_NAMES = ("X", "Z")
ZERO_ANSWER_LIMIT = 40

# A decoded readout clears the frame and loads the pending W in the cycle
# after its last beat is handed to the output. A WINDOW write whose
# response falls within CLEAR_MARGIN cycles of that beat cannot be placed
# on either side of the clear from the ports.
CLEAR_MARGIN = 2

# Readout timing: the lanes start ceil(n/8) + 11 cycles after the readout
# leaves its buffer (P_WALK of the specification, with the border), and with an unstalled output the last parity beat is
# handed over within READOUT_LIMIT + 16 cycles of the readout's last beat,
# when the lanes start before READOUT_LIMIT - G. TAKE_MARGIN bounds the
# cycles from the later of the readout's last beat and the previous round's
# last beat to the take.
READOUT_BANKS = 8
READOUT_WALK_PIPELINE = 11
READOUT_TAIL = 16
TAKE_MARGIN = 8


def stop_name(code):
    return STOP_NAMES.get(code, f"stop {code}")


def beat_kind(user):
    return user & 3


def beat_lane(user):
    return (user >> 2) & 1


@dataclass
class StatusFields:
    round_number: int
    flips: int
    bp_iterations: int
    seeded: int
    cycles: int
    stop: int

    @classmethod
    def from_beat(cls, data):
        return cls(
            data & 0xFFFF,
            (data >> 16) & 0x7FF,
            (data >> 27) & 0x1F,
            (data >> 32) & 0xFFF,
            (data >> 44) & 0xFFFF,
            (data >> 60) & 0xF,
        )

    def describe(self):
        return (
            f"round {self.round_number} {stop_name(self.stop)} flips {self.flips}"
            f" seeded {self.seeded} bp {self.bp_iterations} cycles {self.cycles}"
        )


@dataclass
class SentFrame:
    beats: list
    tuser: int
    parameters: dict
    record: object = None
    label: str = ""


@dataclass
class RoundResult:
    index: int
    frame: SentFrame
    kind: str = ""
    status: list = field(default_factory=lambda: [None, None])
    lane_beats: list = field(default_factory=lambda: [[], []])
    status_cycles: list = field(default_factory=lambda: [None, None])
    status_presented: list = field(default_factory=lambda: [None, None])
    latency: int = None
    stall_cycles: int = 0
    errors: list = field(default_factory=list)
    parity: list = field(default_factory=lambda: [[], []])
    end_presented: int = None
    end_latency: int = None
    uncut_equal: bool = None
    uncut_difference: str = None
    bp_caps: list = None


class ScoreboardError(AssertionError):
    pass


class Scoreboard:
    def __init__(self, model, clock, sink, guard, log, shadow=None, report_limit=8):
        self.model = model
        self.shadow = shadow
        self.clock = clock
        self.sink = sink
        self.guard = guard
        self.log = log
        self.report_limit = report_limit
        self.pending = deque()
        self.current = []
        self.results = []
        self.errors = []
        self.deadline_stops = [0, 0]
        self.readout_limit_stops = [0, 0]
        self.readouts = 0
        self.readout_tail = READOUT_TAIL
        self.round_event = Event()
        self.last_round_end = -1
        self.last_window_start = 0
        self.check_zero_answer = True
        self.window_writes = []
        self.last_readout_end = None
        sink.add_listener(self.on_beat)

    # Expected frames

    def expect(self, frame):
        self.pending.append(frame)
        return frame

    @property
    def rounds_checked(self):
        return len(self.results)

    @property
    def mismatches(self):
        return len(self.errors)

    def error(self, result, message):
        text = f"round #{result.index} ({result.frame.label or 'frame'}): {message}"
        result.errors.append(text)
        self.errors.append(text)
        if len(self.errors) <= self.report_limit:
            self.log.error("scoreboard: %s", text)

    def problem(self, message):
        self.errors.append(message)
        if len(self.errors) <= self.report_limit:
            self.log.error("scoreboard: %s", message)

    # Window writes

    def readout_outstanding(self):
        return any(frame.tuser for frame in self.pending)

    def record_window_write(self, value, first, last):
        # Hand a WINDOW write that answered OKAY in cycles first to last to
        # the model, or keep it until the outstanding readout is checked
        if self.readout_outstanding():
            self.window_writes.append((value, first, last))
            return
        if self.last_readout_end is not None:
            presented, accepted = self.last_readout_end
            if first <= accepted + CLEAR_MARGIN:
                self.problem(f"WINDOW write of {value} in cycles {first} to {last} meets the clear of the readout"
                             f" whose last beat left in cycles {presented} to {accepted}")
        self.model.write_window(value)

    def settle_window_writes(self, prediction, beats):
        # Writes that ended before a decoded readout's last beat was
        # presented load at its clear, so the model takes them first
        if prediction is not None and prediction.kind == "readout":
            presented, accepted = beats[-1].presented, beats[-1].cycle
            for value, first, last in self.window_writes:
                if last >= presented - CLEAR_MARGIN:
                    self.problem(f"WINDOW write of {value} in cycles {first} to {last} meets the clear of the"
                                 f" readout whose last beat left in cycles {presented} to {accepted}")
                self.model.write_window(value)
            self.window_writes = []
            self.last_readout_end = (presented, accepted)
        elif not self.readout_outstanding():
            for value, _, _ in self.window_writes:
                self.model.write_window(value)
            self.window_writes = []

    # Output beats

    def on_beat(self, beat):
        self.current.append(beat)
        if beat.last:
            beats = self.current
            self.current = []
            self.check_round(beats)
            self.round_event.set()

    async def wait_rounds(self, count, timeout_cycles):
        deadline = self.clock.cycle() + timeout_cycles
        while self.rounds_checked < count:
            remaining = deadline - self.clock.cycle()
            if remaining <= 0:
                raise ScoreboardError(
                    f"only {self.rounds_checked} of {count} rounds answered within"
                    f" {timeout_cycles} cycles ({len(self.current)} beats of a partial round)"
                )
            self.round_event.clear()
            await First(self.round_event.wait(), Timer(remaining * self.clock.period_ps, "ps"))

    # Round checks

    def check_order(self, result, beats, parity_count=0):
        # A readout ends with parity_count parity beats of the X lane, then
        # as many of the Z lane, after the two status beats
        kinds = [beat_kind(beat.user) for beat in beats]
        allowed = (KIND_CORRECTION, KIND_STATUS, KIND_READOUT) if parity_count else (KIND_CORRECTION, KIND_STATUS)
        for position, beat in enumerate(beats):
            if kinds[position] not in allowed:
                self.error(result, f"beat {position} has kind {kinds[position]} (tuser {beat.user})")
            if beat.user >> 3:
                self.error(result, f"beat {position} has tuser 0x{beat.user:x} above bit 2")
        tail = 2 * parity_count
        end = len(beats) - tail
        parity_positions = [index for index, kind in enumerate(kinds) if kind == KIND_READOUT]
        if parity_count and parity_positions != list(range(max(end, 0), len(beats))):
            self.error(
                result,
                f"parity beats at {parity_positions} of {len(beats)} beats, expected {parity_count} per lane"
                " after the status beats",
            )
        elif parity_count:
            lanes = [beat_lane(beat.user) for beat in beats[end:]]
            if lanes != [0] * parity_count + [1] * parity_count:
                self.error(result, f"parity beats of lanes {lanes}, expected the X lane's then the Z lane's")
        status_positions = [index for index, kind in enumerate(kinds) if kind == KIND_STATUS]
        if end < 2 or status_positions != [end - 2, end - 1]:
            self.error(
                result,
                f"status beats at {status_positions} of {len(beats)} beats,"
                f" expected the X status then the Z status{' before the parity beats' if tail else ' at the end'}",
            )
        else:
            if beat_lane(beats[end - 2].user) != 0 or beat_lane(beats[end - 1].user) != 1:
                self.error(result, "status beats not in X then Z order")

        # Split by lane, status beat last
        for beat in beats:
            lane = beat_lane(beat.user)
            kind = beat_kind(beat.user)
            if kind == KIND_STATUS:
                if result.status[lane] is not None:
                    self.error(result, f"second {LANE_NAMES[lane]} status beat")
                    continue
                result.status[lane] = StatusFields.from_beat(beat.data)
                result.status_cycles[lane] = beat.cycle
                result.status_presented[lane] = beat.presented
            elif kind == KIND_CORRECTION:
                if result.status[lane] is not None:
                    self.error(result, f"{LANE_NAMES[lane]} correction beat after its status")
                result.lane_beats[lane].append(beat.data)
            elif kind == KIND_READOUT:
                result.parity[lane].append(beat.data)

    def check_slots(self, result, lane, beats):
        for position, data in enumerate(beats):
            slots = [(data >> (16 * slot)) & 0xFFFF for slot in range(4)]
            valid = [(slot >> 15) & 1 for slot in slots]
            if valid[0] == 0:
                self.error(result, f"{LANE_NAMES[lane]} correction beat {position} has no qubit")
            seen_empty = False
            for slot, flag in zip(slots, valid):
                if not flag:
                    seen_empty = True
                    if slot != 0:
                        self.error(result, f"{LANE_NAMES[lane]} empty slot not zero: 0x{data:016x}")
                elif seen_empty:
                    self.error(result, f"{LANE_NAMES[lane]} valid slot after an empty one: 0x{data:016x}")

    def check_round(self, beats):
        result = RoundResult(len(self.results), None)
        if not self.pending:
            result.frame = SentFrame([], 0, {}, label="unexpected")
            self.results.append(result)
            self.error(result, f"output round of {len(beats)} beats with no frame sent")
            return
        frame = self.pending.popleft()
        result.frame = frame
        self.results.append(result)
        readout = self.model.frame_kind(frame.beats, frame.tuser) == "readout"
        parity_count = -(-self.model.num_logicals // 64) if readout else 0
        self.check_order(result, beats, parity_count)
        result.end_presented = beats[-1].presented
        if None in result.status:
            self.apply_without_prediction(result, beats)
            return

        # Stall window reaches back over a round whose output overlapped this frame
        record = frame.record
        window_start = record.first_offer_cycle if record and record.first_offer_cycle is not None else 0
        if self.last_round_end >= window_start:
            window_start = min(window_start, self.last_window_start)
        window_end = beats[-1].cycle
        result.stall_cycles = self.sink.ready_low_count(window_start, window_end)
        idle_before = self.last_round_end < window_start and len(self.pending) == 0
        previous_end = self.last_round_end
        self.last_round_end = window_end
        self.last_window_start = window_start
        if record is not None and record.last_cycle is not None:
            result.latency = result.status_presented[1] - record.last_cycle
            result.end_latency = result.end_presented - record.last_cycle

        prediction = self.model.predict(frame.beats, frame.tuser, frame.parameters)
        prediction = self.replay_reserve_cuts(result, prediction, idle_before)
        result.kind = prediction.kind
        flips = [0, 0]
        seeded = [0, 0]
        for lane in (0, 1):
            flips[lane], seeded[lane] = self.check_lane(result, prediction, lane)
        self.check_timing(result, idle_before, previous_end)
        if prediction.readout:
            self.readouts += 1
        self.settle_window_writes(prediction, beats)
        self.model.apply(prediction, flips=tuple(flips), seeded=tuple(seeded))
        self.settle_window_writes(None, beats)
        if self.shadow is not None:
            self.advance_shadow(frame, result)

    def replay_reserve_cuts(self, result, prediction, idle_before):
        # Fewer BP iterations than the model runs is a reserve cut. Check
        # that the next iteration could not have started, then predict the
        # round again with BP capped there.
        if prediction.kind not in ("decode", "readout"):
            return prediction
        caps = [None, None]
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            reported = result.status[lane].bp_iterations
            if lane_prediction.bp_result is None or reported >= lane_prediction.bp_iterations:
                continue
            if result.status[lane].stop == STOP_BP_FAULT:
                continue
            parameters = prediction.bp_parameters
            beats = self.model.bp_tables[lane].beats
            start_max = self.guard if idle_before else prediction.deadline
            if prediction.readout:
                # BP of a readout starts after the walk
                start_max = self.walk_bound() + self.guard if idle_before else prediction.deadline
            if not reserve_cut_allowed(reported, beats, prediction.deadline, parameters["reserve"], start_max):
                self.error(
                    result,
                    f"{LANE_NAMES[lane]} BP ran {reported} iterations, model {lane_prediction.bp_iterations},"
                    f" and the reserve allows no cut there (L {beats}, D {prediction.deadline},"
                    f" reserve {parameters['reserve']})",
                )
            caps[lane] = reported
        if caps == [None, None]:
            return prediction
        result.bp_caps = caps
        return self.model.predict(result.frame.beats, result.frame.tuser, result.frame.parameters, bp_caps=caps)

    def check_lane(self, result, prediction, lane):
        name = LANE_NAMES[lane]
        status = result.status[lane]
        beats = result.lane_beats[lane]
        expected_round = prediction.number & 0xFFFF
        if status.round_number != expected_round:
            self.error(result, f"{name} status round {status.round_number}, expected {expected_round}")

        # Rounds that are not decoded
        if prediction.kind not in ("decode", "readout"):
            expected_stop = STOP_FRAMING if prediction.kind == "framing" else STOP_NO_CODE
            if status.stop != expected_stop or status.flips != 0 or status.seeded or status.bp_iterations or beats:
                self.error(
                    result,
                    f"{name} {status.describe()} with {len(beats)} beats,"
                    f" expected {stop_name(expected_stop)} and no flips or BP work",
                )
            return 0, 0

        # BP iterations, after any reserve replay
        lane_prediction = prediction.lanes[lane]
        if status.bp_iterations != lane_prediction.bp_iterations:
            self.error(
                result,
                f"{name} {status.describe()}, model ran {lane_prediction.bp_iterations} BP iterations",
            )

        # Decoded rounds
        plan = lane_prediction.plan
        planned = len(plan.commits) if plan is not None else 0
        model_seed = len(lane_prediction.seed)
        model_stop = lane_prediction.stop
        deadline = prediction.deadline
        cut_stop = prediction.cut_stop
        cut_name = stop_name(cut_stop)
        if status.stop == cut_stop:
            if prediction.readout:
                self.readout_limit_stops[lane] += 1
            else:
                self.deadline_stops[lane] += 1
            taken = status.flips
            seeded = status.seeded
            if taken > planned or seeded > model_seed:
                self.error(
                    result,
                    f"{name} {cut_name} after {seeded} seeded and {taken} flips, model plans only"
                    f" {model_seed} and {planned} ({stop_name(model_stop)})",
                )
                taken = min(taken, planned)
                seeded = min(seeded, model_seed)
            elif not prediction.cut(lane, taken, seeded):
                self.error(
                    result,
                    f"{name} {cut_name} after {seeded} seeded and {taken} flips where the model"
                    f" ({stop_name(model_stop)} after {model_seed} seeded and {planned} flips) allows no cut",
                )
                if seeded < model_seed:
                    taken = 0
            expected_beats = lane_prediction.correction_beats(taken, seeded)
            self.compare_beats(result, lane, beats, expected_beats)
            slack = result.stall_cycles
            low = deadline - self.guard
            high = deadline
            if prediction.readout:
                # A limit that ends inside the walk stops the lanes as soon as they start
                high = max(deadline, self.walk_bound() + self.guard)
            if not (low <= status.cycles <= high + slack):
                self.error(
                    result,
                    f"{name} {cut_name} cut at {status.cycles} cycles, allowed {low} to"
                    f" {high + slack} (limit {deadline}, G {self.guard}, stalled {slack})",
                )
            if prediction.readout:
                self.compare_parity(result, lane, prediction.parity_beats(lane, taken, seeded))
            return taken, seeded

        if status.stop != model_stop or status.flips != planned or status.seeded != model_seed:
            self.error(
                result,
                f"{name} {status.describe()}, expected {stop_name(model_stop)} flips {planned}"
                f" seeded {model_seed}",
            )
        taken = min(status.flips, planned)
        seeded = min(status.seeded, model_seed)
        if status.stop == STOP_BP_FAULT:
            taken = seeded = 0
        expected_beats = lane_prediction.correction_beats(planned)
        self.compare_beats(result, lane, beats, expected_beats)
        if prediction.readout:
            self.compare_parity(result, lane, prediction.parity_beats(lane, taken, seeded))
        return taken, seeded

    def walk_bound(self):
        return -(-self.model.code.n // READOUT_BANKS) + READOUT_WALK_PIPELINE

    def compare_parity(self, result, lane, expected):
        seen = result.parity[lane]
        expected = [int(value) for value in expected]
        if seen == expected:
            return
        name = LANE_NAMES[lane]
        for position in range(max(len(seen), len(expected))):
            got = seen[position] if position < len(seen) else None
            wanted = expected[position] if position < len(expected) else None
            if got != wanted:
                got_text = "none" if got is None else f"0x{got:016x}"
                wanted_text = "none" if wanted is None else f"0x{wanted:016x}"
                self.error(
                    result,
                    f"{name} parity beat {position} of {len(seen)} is {got_text}, expected {wanted_text}"
                    f" (model {len(expected)} beats)",
                )
                return

    def compare_beats(self, result, lane, beats, expected):
        self.check_slots(result, lane, beats)
        expected = [int(value) for value in expected]
        if beats == expected:
            return
        name = LANE_NAMES[lane]
        for position in range(max(len(beats), len(expected))):
            seen = beats[position] if position < len(beats) else None
            wanted = expected[position] if position < len(expected) else None
            if seen != wanted:
                seen_text = "none" if seen is None else f"0x{seen:016x}"
                wanted_text = "none" if wanted is None else f"0x{wanted:016x}"
                self.error(
                    result,
                    f"{name} correction beat {position} of {len(beats)} is {seen_text},"
                    f" expected {wanted_text} (model {len(expected)} beats)",
                )
                return

    def check_timing(self, result, idle_before, previous_end=-1):
        if result.kind == "readout":
            # The tail bound holds when the lanes start before the limit less the guard
            record = result.frame.record
            if result.end_latency is None or result.stall_cycles or record is None:
                return
            limit = result.frame.parameters.get("readout_limit", 8000)
            wait = max(0, previous_end - record.last_cycle)
            if wait + TAKE_MARGIN + self.walk_bound() >= limit - self.guard:
                return
            if result.end_latency > limit + self.readout_tail:
                self.error(
                    result,
                    f"last readout beat presented {result.end_latency} cycles after the last input beat,"
                    f" limit {limit} + {self.readout_tail}",
                )
            return
        if result.kind != "decode" or result.latency is None or result.stall_cycles:
            return
        deadline = result.frame.parameters.get("deadline", 1000)
        if deadline >= self.guard and result.latency > deadline:
            self.error(result, f"Z status presented {result.latency} cycles after the last beat, D {deadline}")
        both_zero = all(status.stop == STOP_ZERO for status in result.status)
        if both_zero and idle_before and self.check_zero_answer and result.latency > ZERO_ANSWER_LIMIT:
            self.error(result, f"zero syndrome answered after {result.latency} cycles")

    def apply_without_prediction(self, result, beats):
        # Keep the model's round count in step after a broken round
        prediction = self.model.predict(result.frame.beats, result.frame.tuser, result.frame.parameters)
        self.settle_window_writes(prediction, beats)
        self.model.apply(prediction, flips=(0, 0))
        self.settle_window_writes(None, beats)
        if self.shadow is not None:
            self.advance_shadow(result.frame, result)

    def advance_shadow(self, frame, result):
        prediction = self.shadow.predict(frame.beats, frame.tuser, frame.parameters)
        result.uncut_difference = self.uncut_difference(result, prediction)
        result.uncut_equal = result.uncut_difference is None
        flips = []
        for lane in (0, 1):
            plan = prediction.lanes[lane].plan if prediction.kind == "decode" else None
            flips.append(len(plan.commits) if plan is not None else 0)
        self.shadow.apply(prediction, flips=tuple(flips))

    def uncut_difference(self, result, prediction):
        # The first field or beat of the round that differs from the
        # shadow's decode, whose BP no reserve cuts and whose SSF no deadline
        # cuts, or None
        if result.errors:
            return "scoreboard error"
        if None in result.status:
            return "status beat missing"
        if result.kind != prediction.kind:
            return f"{result.kind} round, uncut {prediction.kind}"
        for lane in (0, 1):
            name = LANE_NAMES[lane]
            expected = prediction.lanes[lane]
            fields = expected.status_fields()
            status = result.status[lane]
            seen = (status.round_number, status.flips, status.bp_iterations, status.seeded, status.stop)
            wanted = (fields["round"] & 0xFFFF, fields["flips"], fields["bp_iterations"], fields["seeded"],
                      fields["stop"])
            if seen != wanted:
                return (f"{name} {status.describe()}, uncut {stop_name(fields['stop'])} flips {fields['flips']}"
                        f" seeded {fields['seeded']} bp {fields['bp_iterations']}")
            if result.lane_beats[lane] != [int(value) for value in expected.correction_beats()]:
                return f"{name} correction beats differ from the uncut decode's"
            if prediction.readout and result.parity[lane] != [int(value) for value in prediction.parity_beats(lane)]:
                return f"{name} parity beats differ from the uncut decode's"
        return None

    # End of test

    def frame_differences(self):
        if self.shadow is None:
            return None
        return [
            int(np.count_nonzero(np.asarray(self.model.frame[lane]) != np.asarray(self.shadow.frame[lane])))
            for lane in (0, 1)
        ]

    def finish(self):
        problems = list(self.errors)
        if self.current:
            problems.append(f"{len(self.current)} beats of an unfinished output round")
        if self.pending:
            problems.append(f"{len(self.pending)} frames sent but never answered")
        if self.window_writes:
            problems.append(f"{len(self.window_writes)} WINDOW writes wait for a readout that was never answered")
        self.log.info(
            "scoreboard: %d rounds checked (%d readouts), %d mismatches, deadline stops X %d Z %d,"
            " readout limit stops X %d Z %d",
            self.rounds_checked,
            self.readouts,
            len(self.errors),
            self.deadline_stops[0],
            self.deadline_stops[1],
            self.readout_limit_stops[0],
            self.readout_limit_stops[1],
        )
        if problems:
            raise ScoreboardError(
                f"{len(problems)} scoreboard problems, first: {problems[0]}"
            )
