import itertools
from dataclasses import dataclass, field

from .host import DeficitRoundRobin, edf_order

NUM_USERS = 16
NUM_CW = 512
DATA_SLOTS = 16
EVENT_SYMBOL_DONE = 2

# A round robin decision samples the codeword table nine cycles before its request is raised on
# o_pass, so it sees the events of that cycle and earlier. The commit step can wait a few cycles
# more (settling after an admission or a data symbol), which GRANT_LAG allows for.
SAMPLE_DELAY = 9
GRANT_LAG = 8

# a full-band symbol of sweep work is in the fixed bound, more is charged in 512-subcarrier slots
SWEEP_ALLOWANCE = 1600
CATCH_UP_STEP = 512
# cycles after an admission in which its user has no quota room, after a data symbol in which no
# pass is granted, and before a grant in which a sweep report does not yet lower the charge
ADMISSION_SETTLE = 3
SYMBOL_SETTLE = 4
SWEEP_SETTLE = 4


@dataclass
class CodewordTrack:
    cw: int
    job: int
    user: int
    age: int
    passes: int = 0
    published: int = 0
    in_flight: bool = False
    crc_pass: bool = False
    dropped: bool = False
    granted: list = field(default_factory=list)
    # pages the block counts against the user's quota for this codeword
    holding: int = 0


@dataclass
class JobTrack:
    slot: int
    user: int
    frame_id: int
    cw_base: int
    num_cw: int
    weight: int
    max_passes: int
    tag: int = 0
    pages: int = 0
    stopped: bool = False
    release_due: bool = False
    released: bool = False
    admitted: int = 0
    columns: int = 0
    # closed for extra passes because they no longer fit before the frame's first slot is rewritten
    closed: bool = False

    def slots_needed(self):
        """Slots that must remain before the first slot is rewritten: ceil(B / 2048) + 1 with
        the detection bound B = 4 C + 3328."""
        return -(-(4 * self.columns + 3328) // 2048) + 1


class PassState:
    """Codeword and job state that decides which codewords may take an extra pass."""

    def __init__(self, quotas=None):
        self.jobs = {}
        self.codewords = {}
        self.age = 0
        self.quotas = quotas or {}
        self.sweeping = {}
        self.first_slots = {}
        self.next_slot = 0
        # frame_id: [K, data symbols, received, swept]
        self.backlog = {}

    def admit(self, job):
        self.jobs[job.slot] = job
        for index in range(job.num_cw):
            cw = (job.cw_base + index) % NUM_CW
            self.codewords[cw] = CodewordTrack(cw, job.slot, job.user, self.age)
            self.age += 1
        self.close_unfit()

    def symbol_done(self, frame_id, symbol):
        """A data symbol took the next ring slot. Slots are counted from reset, so a log with a cut
        or dropped frame whose symbols were not stored would need the slot itself."""
        slot = self.next_slot
        self.first_slots.setdefault(frame_id, (slot - symbol + 1) % DATA_SLOTS)
        self.next_slot = (slot + 1) % DATA_SLOTS
        self.close_unfit()

    def held(self):
        pages = {}
        for track in self.codewords.values():
            pages[track.user] = pages.get(track.user, 0) + track.holding
        return pages

    def close_unfit(self):
        for job in self.jobs.values():
            first = self.first_slots.get(job.frame_id)
            if first is not None and (first - self.next_slot) % DATA_SLOTS < job.slots_needed():
                job.closed = True

    def retire(self, slot):
        job = self.jobs.pop(slot, None)
        if job is None:
            return
        for index in range(job.num_cw):
            cw = (job.cw_base + index) % NUM_CW
            if cw in self.codewords and self.codewords[cw].job == slot:
                del self.codewords[cw]

    def eligible(self, track):
        job = self.jobs.get(track.job)
        if job is None or job.stopped or job.release_due or job.closed or job.weight == 0:
            return False
        return (track.passes >= 1 and track.published >= track.passes and not track.in_flight
                and not track.crc_pass and not track.dropped and track.passes < job.max_passes)

    def eligible_by_user(self):
        users = {}
        for track in self.codewords.values():
            if self.eligible(track):
                users.setdefault(track.user, []).append(track)
        return users

    def weights(self):
        # a user's weight is that of its most recently admitted job
        weights = {user: 0 for user in range(NUM_USERS)}
        for job in sorted(self.jobs.values(), key=lambda job: job.admitted):
            weights[job.user] = job.weight
        return weights

    def room(self, user):
        """True or False when the user's quota room is certain, None when it depends on whether one
        of its frames is still being swept, which the log tells only roughly."""
        quota = self.quotas.get(user)
        if quota is None:
            return True
        jobs = [job for job in self.jobs.values() if job.user == user and not job.released]
        if not jobs:
            return True
        largest = max(job.pages for job in jobs)
        held = sum(track.holding for track in self.codewords.values() if track.user == user)
        if held + 3 * largest <= quota:
            return True
        if held + largest > quota:
            return False
        return None

    def oldest(self, user):
        candidates = self.eligible_by_user().get(user, [])
        return min(candidates, key=lambda track: track.age) if candidates else None


# monitor log

@dataclass
class Event:
    cycle: int
    kind: str
    fields: list


def read_log(path):
    events = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            events.append(Event(int(parts[1]), parts[0], [int(value, 0) for value in parts[2:]]))
    return events


@dataclass
class Replay:
    grants: int = 0
    errors: list = field(default_factory=list)
    extra_by_user: dict = field(default_factory=dict)
    lags: dict = field(default_factory=dict)
    timeline: list = field(default_factory=list)
    # (cycle, user granted, users eligible with quota room in the state the decision was matched to)
    decisions: list = field(default_factory=list)
    released_in_flight: int = 0
    # (grant cycle, frame_id, slot distance, fixed bound, catch-up charge, codeword) of every pass granted
    slot_margins: list = field(default_factory=list)


def replay(events, descriptors, lag=GRANT_LAG, quotas=None, frames=None):
    """Check every extra-pass grant of a monitor log against eligibility and deficit round robin.

    descriptors maps (user, frame_id) to (tag, weight, max_passes, pages, columns) of the job pushed
    for it, the last two optional, quotas maps a user to its QUOTA and frames maps a frame_id to
    (K, data symbols). A user whose quota room is uncertain is tried both ways.
    Each grant is checked against the eligible users as they stood SAMPLE_DELAY cycles before its
    request, or up to `lag` cycles earlier for a commit step that waited, and the deficits move as
    the first matching state says. The state of the request cycle itself is never used, because a
    user whose codeword becomes eligible after the sample is still visited as ineligible.
    Every grant and retry is also checked against the settled-state rules: no grant of a user in
    the three cycles after one of its jobs is admitted or with a page count that leaves no room for
    the largest codeword of its jobs admitted before the grant, and none in the four cycles after a
    data symbol or at a slot distance below the fixed bound plus the catch-up charge.
    """
    state = PassState(quotas)
    for frame_id, (k, symbols) in (frames or {}).items():
        state.backlog[int(frame_id)] = [k, symbols, 0, 0]
    admissions = []
    symbol_cycles = []
    # (cycle, next slot) after the events of that cycle, and (cycle, frame_id, received or swept)
    slot_history = [(-1, 0)]
    backlog_events = []
    held_history = [(-1, {})]
    drr = DeficitRoundRobin({user: 0 for user in range(NUM_USERS)})
    result = Replay()
    history = []
    room_history = []

    def snapshot():
        eligible = {user: bool(tracks) for user, tracks in state.eligible_by_user().items()}
        rooms = {user: state.room(user) for user in eligible}
        firm = {user: flag and rooms[user] is True for user, flag in eligible.items()}
        unsure = sorted(user for user, flag in eligible.items() if flag and rooms[user] is None)[:4]
        return firm, unsure, state.weights()

    def error(cycle, text):
        result.errors.append(f"cycle {cycle}: {text}")

    pending = {}
    for event in events:
        cycle, values = event.cycle, event.fields
        # keep the eligibility of the lag window before every decision still waiting for its handshake
        oldest_needed = min([cycle] + list(pending.values())) - lag - 1 - SAMPLE_DELAY
        while len(history) > 1 and history[1][0] <= oldest_needed:
            history.pop(0)

        if event.kind == "J":
            slot, valid, user, frame_id, cw_base, num_cw, stopped, release_due = values
            job = state.jobs.get(slot)
            if valid and (job is None or job.frame_id != frame_id or job.user != user or job.cw_base != cw_base):
                if job is not None:
                    state.retire(slot)
                tag, weight, max_passes, *rest = descriptors.get((user, frame_id), (0, 0, 1))
                state.admit(JobTrack(slot, user, frame_id, cw_base, num_cw, weight, max_passes, tag,
                                     pages=rest[0] if rest else 0, admitted=cycle,
                                     columns=rest[1] if len(rest) > 1 else 0))
            elif not valid and job is not None:
                state.retire(slot)
            job = state.jobs.get(slot)
            if job is not None:
                if release_due and not job.release_due:
                    result.released_in_flight += sum(
                        1 for track in state.codewords.values() if track.job == slot and track.in_flight)
                job.stopped = bool(stopped)
                job.release_due = bool(release_due)
                if job.stopped:
                    # a job whose completion is formed holds no pages, whatever its stop notice left
                    for track in state.codewords.values():
                        if track.job == slot:
                            track.holding = 0
        elif event.kind == "F":
            kind, frame_id, symbol = values[:3]
            if kind == EVENT_SYMBOL_DONE:
                state.symbol_done(frame_id, symbol)
                symbol_cycles.append(cycle)
                backlog_events.append((cycle, frame_id, 2))
                slot_history.append((cycle, state.next_slot))
        elif event.kind == "S":
            backlog_events.append((cycle, values[0], 3))
        elif event.kind == "I":
            tag, user, frame_id, rejected = values
            if not rejected:
                _, _, _, *rest = descriptors.get((user, frame_id), (0, 0, 1))
                admissions.append((cycle, user, frame_id, rest[0] if rest else 0))
        elif event.kind == "K":
            cw, job, extra, dropped, partial, *_ = values
            track = state.codewords.get(cw)
            if track is not None and dropped:
                track.dropped = True
                track.holding = 0
            elif track is not None and extra:
                track.dropped = False
            elif track is not None:
                track.holding = state.jobs[track.job].pages
        elif event.kind == "D":
            cw, job, user, engine, pass_number, publish = values
            track = state.codewords.get(cw)
            if track is None:
                error(cycle, f"decode of codeword {cw} that no job owns")
                continue
            if pass_number != track.passes:
                error(cycle, f"codeword {cw} decoded as pass {pass_number} after {track.passes} passes")
            # pages stay counted until the result, because rate recovery frees them only after the decode
            track.in_flight = True
            track.dropped = False
        elif event.kind == "R":
            engine, cw, job, crc_ok, dropped, harq_written, extrinsic_sent = values
            track = state.codewords.get(cw)
            if track is None:
                error(cycle, f"result of codeword {cw} that no job owns")
                continue
            track.in_flight = False
            track.holding = 0
            if not dropped:
                track.passes += 1
                track.crc_pass = track.crc_pass or bool(crc_ok)
        elif event.kind == "P":
            cw, job, version, flipped = values
            track = state.codewords.get(cw)
            if track is None:
                error(cycle, f"publish of codeword {cw} that no job owns")
                continue
            owner = state.jobs.get(track.job)
            if flipped and owner is not None and owner.release_due:
                error(cycle, f"codeword {cw} flipped its version after its frame was due for release")
            if flipped:
                # counted rather than copied, so a report that overtakes its pass's result still counts
                track.published += 1
        elif event.kind == "V":
            # decision of an extra pass, with its request raised in this cycle
            cw, job, pass_number = values
            pending[cw] = cycle
            track = state.codewords.get(cw)
            if track is not None and track.job in state.jobs:
                settled_errors(state, track, cycle - 1, admissions, symbol_cycles, slot_history, backlog_events,
                               held_history, result, error)
        elif event.kind == "G":
            cw, job, pass_number = values
            decided = pending.pop(cw, cycle)
            track = state.codewords.get(cw)
            if track is None:
                error(cycle, f"extra pass of codeword {cw} that no job owns")
                continue
            if pass_number == 0:
                # a quota retry is a first pass and takes no part in the round robin, but needs room
                window = [rooms for when, rooms in room_history if decided - lag <= when <= decided]
                window.append({track.user: state.room(track.user)})
                if all(rooms.get(track.user) is False for rooms in window):
                    error(cycle, f"retry of codeword {cw} (user {track.user}) without quota room")
                track.holding = state.jobs[track.job].pages if track.job in state.jobs else 0
                track.in_flight = True
                continue
            track.holding = state.jobs[track.job].pages if track.job in state.jobs else 0
            if track.in_flight:
                error(cycle, f"codeword {cw} granted while a pass of it is in flight")
            result.grants += 1
            result.extra_by_user[track.user] = result.extra_by_user.get(track.user, 0) + 1
            # the state in force at the sample, then at earlier samples for a commit step that waited
            candidates = []
            for sample in range(decided - SAMPLE_DELAY, decided - SAMPLE_DELAY - lag - 1, -1):
                if history and history[0][0] <= sample:
                    entry = (sample,) + before(history, sample + 1)[1:]
                    if not candidates or candidates[-1][1:] != entry[1:]:
                        candidates.append(entry)
            if not candidates:
                candidates.append((cycle, snapshot(), oldest_map(state)))
            chosen = None
            for when, (firm, unsure, weights), oldest in candidates:
                for choice in itertools.product((False, True), repeat=len(unsure)):
                    eligible = dict(firm)
                    eligible.update(zip(unsure, choice))
                    trial = DeficitRoundRobin(dict(weights), dict(drr.deficit), drr.position)
                    found = found_codewords(history, when, decided, track.user, oldest)
                    if trial.grant(eligible) == track.user and (None in found or cw in found):
                        chosen = (when, trial, eligible)
                        break
                if chosen is not None:
                    break
            if chosen is None:
                firm, unsure, weights = candidates[0][1]
                eligible = dict(firm)
                eligible.update({user: True for user in unsure})
                trial = DeficitRoundRobin(dict(weights), dict(drr.deficit), drr.position)
                expected = trial.grant(eligible)
                error(cycle, f"grant of codeword {cw} (user {track.user}, pass {pass_number}); the round robin "
                             f"grants user {expected} from the eligible users "
                             f"{sorted(user for user, flag in eligible.items() if flag)}")
                # follow the design so that one error does not cascade
                drr.position = (track.user + 1) % NUM_USERS
                drr.deficit = {user: 0 for user in range(NUM_USERS)}
            else:
                when, trial, eligible = chosen
                drr.deficit, drr.position = trial.deficit, trial.position
                waited = decided - SAMPLE_DELAY - when
                result.lags[waited] = result.lags.get(waited, 0) + 1
            result.decisions.append((cycle, track.user, frozenset(user for user, flag in eligible.items() if flag)))
            if pass_number != track.passes:
                error(cycle, f"codeword {cw} granted pass {pass_number} after {track.passes} passes")
            if not state.eligible(track) and chosen is None:
                error(cycle, f"codeword {cw} granted while not eligible")
            track.in_flight = True
            track.granted.append(cycle)
            result.timeline.append((cycle, track.user, cw, pass_number))
        history.append((cycle, snapshot(), oldest_map(state)))
        held_history.append((cycle, state.held()))
        while len(held_history) > 1 and held_history[1][0] < oldest_needed - 4:
            held_history.pop(0)
        room_history.append((cycle, {user: state.room(user) for user in range(NUM_USERS)}))
        while room_history and room_history[0][0] < oldest_needed:
            room_history.pop(0)
    return result


def found_codewords(history, sample, decided, user, oldest):
    """Codewords that the search can take for a user chosen from the sample in cycle `sample`.

    The round robin chooses the user from its sample, and the search for the user's oldest waiting
    codeword reads the flags in the cycles after it, so a codeword that became eligible between the
    sample and the request can be the one found.
    """
    found = {oldest.get(user)}
    for when, _, later in history:
        if sample < when <= decided:
            found.add(later.get(user))
    return found


def before(history, cycle):
    """The last entry of a (cycle, ...) history that is older than cycle."""
    chosen = history[0]
    for entry in history:
        if entry[0] >= cycle:
            break
        chosen = entry
    return chosen


def charge_at(state, backlog_events, grant):
    """X of a grant in cycle `grant`: symbols received before it (none may come in the cycles just
    before a grant) and sweep reports made before grant - SWEEP_SETTLE."""
    counts = {frame_id: list(entry) for frame_id, entry in state.backlog.items()}
    for frame_id in counts:
        counts[frame_id][2] = counts[frame_id][3] = 0
    for cycle, frame_id, field in backlog_events:
        limit = grant if field == 2 else grant - SWEEP_SETTLE
        if cycle < limit and frame_id in counts:
            counts[frame_id][field] += 1
    backlog = sum(k * max(min(received, symbols) - swept, 0) for k, symbols, received, swept in counts.values())
    excess = backlog - SWEEP_ALLOWANCE
    return -(-excess // CATCH_UP_STEP) if excess > 0 else 0


def settled_errors(state, track, grant, admissions, symbol_cycles, slot_history, backlog_events, held_history, result,
                   error):
    """Rules of a grant made in cycle `grant` (offered to the detector in the next cycle) that the
    design must judge on settled state."""
    job = state.jobs[track.job]
    user = track.user
    for admitted, other, _, _ in admissions:
        if other == user and admitted < grant <= admitted + ADMISSION_SETTLE:
            error(grant, f"pass of codeword {track.cw} (user {user}) granted {grant - admitted} cycles after the "
                         f"admission of a job of its user")
    quota = state.quotas.get(user)
    if quota is not None:
        pages = [other.pages for other in state.jobs.values() if other.user == user and not other.released]
        # a job shows in the job table a cycle or two after its admission
        pages += [count for admitted, other, _, count in admissions
                  if other == user and grant - 16 <= admitted < grant]
        largest = max(pages) if pages else 0
        held = before(held_history, grant - 1)[1].get(user, 0)
        if held + largest > quota:
            error(grant, f"pass of codeword {track.cw} (user {user}) granted with {held} pages held and codewords of "
                         f"{largest} pages against QUOTA {quota}")
    for received in symbol_cycles[-SYMBOL_SETTLE - 1:]:
        if received < grant <= received + SYMBOL_SETTLE:
            error(grant, f"pass of codeword {track.cw} granted {grant - received} cycles after a data symbol")
    _, next_slot = before(slot_history, grant)
    charge = charge_at(state, backlog_events, grant)
    first = state.first_slots.get(job.frame_id)
    if first is None or not job.columns:
        return
    distance = (first - next_slot) % DATA_SLOTS
    needed = job.slots_needed()
    result.slot_margins.append((grant, job.frame_id, distance, needed, charge, track.cw))
    if distance < needed + charge:
        error(grant, f"pass of codeword {track.cw} (frame {job.frame_id}) granted at slot distance {distance}, "
                     f"below {needed} plus the catch-up charge {charge}")


def oldest_map(state):
    return {user: min(tracks, key=lambda track: track.age).cw
            for user, tracks in state.eligible_by_user().items() if tracks}


# a behavioural scheduler, for expected shares

def simulate_shares(weights, passes, backlog):
    """Extra passes per user when `passes` grants are made and every user in backlog stays eligible.

    backlog maps user to True while it has an eligible codeword.
    """
    drr = DeficitRoundRobin({user: weights.get(user, 0) for user in range(NUM_USERS)})
    counts = {user: 0 for user in weights}
    for _ in range(passes):
        user = drr.grant(backlog)
        if user is None:
            break
        counts[user] += 1
    return counts


def first_pass_order(jobs):
    return edf_order(jobs)
