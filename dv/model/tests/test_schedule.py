import numpy as np

from bnc_model import schedule
from bnc_model.host import DeficitRoundRobin

WEIGHTS = {1: 15, 4: 10, 6: 5, 9: 1}


def synthetic_log(rng, weights=WEIGHTS, codewords=8, max_passes=15, grants=200, skew=None, hold=0):
    """Events of a scheduler that follows the rules exactly, with random decode times.

    skew, when given, is (grant number, user) and replaces that grant's user by another
    eligible one, which the replay must reject.
    """
    events = []
    descriptors = {}
    cycle = 0
    tracks = {}
    for slot, (user, weight) in enumerate(sorted(weights.items())):
        base = slot * codewords
        descriptors[(user, 7)] = (0x100 + slot, weight, max_passes)
        events.append(schedule.Event(cycle, "J", [slot, 1, user, 7, base, codewords, 0, 0]))
        for index in range(codewords):
            tracks[base + index] = dict(user=user, slot=slot, passes=0, published=0, busy=False)
    # first passes
    finish = []
    for cw, track in tracks.items():
        cycle += 1
        events.append(schedule.Event(cycle, "D", [cw, track["slot"], track["user"], 0, 0, 1]))
        track["busy"] = True
        finish.append((cycle + int(rng.integers(5, 40)), cw))
    drr = DeficitRoundRobin({user: weights.get(user, 0) for user in range(16)})
    made = 0
    # like the design, a decision samples the state of its cycle and raises its request
    # SAMPLE_DELAY cycles later, and the next decision waits until the pass is taken
    delay = schedule.SAMPLE_DELAY
    next_decision = 0
    while made < grants:
        cycle += 1
        assert cycle < 100000, "synthetic scheduler ran out of eligible codewords"
        for done in sorted(item for item in finish if item[0] <= cycle):
            finish.remove(done)
            cw = done[1]
            track = tracks[cw]
            track["busy"] = False
            track["passes"] += 1
            events.append(schedule.Event(cycle, "R", [0, cw, track["slot"], 0, 0, 1, 1]))
            track["published"] = track["passes"]
            events.append(schedule.Event(cycle, "P", [cw, track["slot"], track["passes"] & 1, 1]))
        if len(finish) >= 2 or cycle < next_decision:
            continue
        eligible = {}
        for cw, track in tracks.items():
            if not track["busy"] and track["published"] == track["passes"] and track["passes"] < max_passes:
                eligible[track["user"]] = True
        user = drr.grant(eligible)
        if user is None:
            continue
        if skew is not None and made == skew[0]:
            user = skew[1]
        cw = min(cw for cw, track in tracks.items() if track["user"] == user and not track["busy"]
                 and track["passes"] < max_passes)
        track = tracks[cw]
        # the detector takes the pass some time after the decision
        events.append(schedule.Event(cycle + delay, "V", [cw, track["slot"], track["passes"]]))
        events.append(schedule.Event(cycle + delay + hold, "G", [cw, track["slot"], track["passes"]]))
        events.append(schedule.Event(cycle + delay + hold + 2, "D", [cw, track["slot"], user, 0, track["passes"], 1]))
        track["busy"] = True
        finish.append((cycle + delay + hold + int(rng.integers(10, 60)), cw))
        next_decision = cycle + delay + hold + 1
        made += 1
    events.sort(key=lambda event: event.cycle)
    return events, descriptors


def test_replay_accepts_a_scheduler_that_follows_the_rules(rng):
    events, descriptors = synthetic_log(rng)
    result = schedule.replay(events, descriptors)
    assert result.errors == []
    assert result.grants == 200
    assert sum(result.extra_by_user.values()) == 200


def test_replay_uses_the_decision_cycle_when_the_handshake_is_late(rng):
    events, descriptors = synthetic_log(rng, hold=1)
    result = schedule.replay(events, descriptors)
    assert result.errors == []
    assert set(result.lags) == {0}


def test_replay_samples_eligibility_before_the_request():
    """Users 9 to 12 of weights 15, 10, 5 and 8 with two codewords each. User 12's first pass is
    published after the first decision's sample and before its request, so that decision visits
    user 12 as ineligible and clears its deficit. The third decision then goes to user 9, where a
    replay from the state at the request would have kept user 12's deficit and granted user 12."""
    weights = {9: 15, 10: 10, 11: 5, 12: 8}
    delay = schedule.SAMPLE_DELAY
    descriptors = {}
    events = []
    for slot, (user, weight) in enumerate(sorted(weights.items())):
        descriptors[(user, 7)] = (0x100 + slot, weight, 15)
        events.append(schedule.Event(0, "J", [slot, 1, user, 7, 2 * slot, 2, 0, 0]))
    for cw in range(8):
        events.append(schedule.Event(1 + cw, "D", [cw, cw // 2, 9 + cw // 2, 0, 0, 1]))
        events.append(schedule.Event(20, "R", [0, cw, cw // 2, 0, 0, 1, 1]))
    samples = [28, 38, 48]
    published_late = 31
    for cw in range(8):
        events.append(schedule.Event(20 if cw < 6 else published_late, "P", [cw, cw // 2, 1, 1]))

    # the grants of the specification's rule, with each decision's eligible users at its sample
    drr = DeficitRoundRobin({user: weights.get(user, 0) for user in range(16)})
    granted = []
    oldest = {9: [0, 1], 10: [2, 3], 11: [4, 5], 12: [6, 7]}
    for sample in samples:
        eligible = {user: bool(oldest[user]) and (user != 12 or sample >= published_late) for user in weights}
        user = drr.grant(eligible)
        cw = oldest[user].pop(0)
        granted.append(user)
        request = sample + delay
        events += [schedule.Event(request, "V", [cw, cw // 2, 1]), schedule.Event(request, "G", [cw, cw // 2, 1]),
                   schedule.Event(request + 2, "D", [cw, cw // 2, user, 0, 1, 1])]
    assert granted == [9, 10, 9]
    assert samples[0] < published_late <= samples[0] + delay
    events.sort(key=lambda event: event.cycle)

    result = schedule.replay(events, descriptors, lag=0)
    assert result.errors == []
    assert [user for _, user, _ in result.decisions] == granted


def test_replay_rejects_a_grant_out_of_turn(rng):
    events, descriptors = synthetic_log(rng, skew=(50, 9))
    result = schedule.replay(events, descriptors, lag=0)
    assert result.errors
    assert "round robin grants user" in result.errors[0]


def test_replay_rejects_a_flip_after_release(rng):
    events, descriptors = synthetic_log(rng, grants=20)
    last = events[-1].cycle
    events.append(schedule.Event(last + 1, "J", [0, 1, 1, 7, 0, 3, 0, 1]))
    events.append(schedule.Event(last + 2, "P", [0, 0, 1, 1]))
    result = schedule.replay(events, descriptors)
    assert any("due for release" in text for text in result.errors)


def test_replay_rejects_a_second_pass_in_flight(rng):
    events, descriptors = synthetic_log(rng, weights={3: 8}, codewords=1, grants=5)
    grant = next(event for event in events if event.kind == "G")
    events.append(schedule.Event(grant.cycle, "G", list(grant.fields)))
    events.sort(key=lambda event: event.cycle)
    result = schedule.replay(events, descriptors)
    assert result.errors


def test_shares_stay_within_one_pass(rng):
    total = 620
    counts = schedule.simulate_shares(WEIGHTS, total, {user: True for user in WEIGHTS})
    weight_sum = sum(WEIGHTS.values())
    for user, weight in WEIGHTS.items():
        assert abs(counts[user] - total * weight / weight_sum) <= 1.0
    assert sum(counts.values()) == total


def test_weight_zero_takes_no_pass():
    counts = schedule.simulate_shares({2: 0, 5: 3}, 30, {2: True, 5: True})
    assert counts == {2: 0, 5: 30}


def test_a_job_closes_when_its_passes_no_longer_fit_before_the_slot_reuse():
    state = schedule.PassState()
    state.admit(schedule.JobTrack(0, 4, 7, 0, 1, 8, 15, columns=96))
    track = state.codewords[0]
    track.passes = track.published = 1
    for symbol in (1, 2):
        state.symbol_done(7, symbol)
    # eleven slots of later frames leave d = 3, which a bound of 3712 cycles still fits
    for index in range(11):
        state.symbol_done(8 + index // 2, 1 + index % 2)
    assert state.eligible(track)
    state.symbol_done(13, 2)
    assert not state.eligible(track)
    assert state.jobs[0].closed


def test_replay_rejects_a_grant_while_room_settles(rng):
    events, descriptors = synthetic_log(rng, grants=40)
    request = [event for event in events if event.kind == "V"][20]
    user = next(user for (user, frame_id), value in descriptors.items() if value[0] == 0x100 + request.fields[1])
    descriptors[(user, 8)] = (0x200, 4, 15, 2, 96)
    for admitted in (request.cycle - 2, request.cycle - 5):
        trial = events + [schedule.Event(admitted, "I", [0x200, user, 8, 0])]
        trial.sort(key=lambda event: event.cycle)
        errors = schedule.replay(trial, descriptors).errors
        settling = [text for text in errors if "after the admission" in text]
        assert bool(settling) == (admitted == request.cycle - 2)


def test_replay_rejects_a_grant_beyond_the_catch_up_charge():
    descriptors = {(2, 7): (0x100, 8, 4, 1, 96)}
    frames = {7: (1600, 13), 8: (1600, 13)}
    events = [schedule.Event(0, "J", [0, 1, 2, 7, 0, 1, 0, 0])]
    cycle = 10
    # frame 7 takes slots 0 to 12, frame 8 its pilot, so three slots remain, the least a 96-column pass needs
    for symbol in range(1, 14):
        events.append(schedule.Event(cycle, "F", [schedule.EVENT_SYMBOL_DONE, 7, symbol]))
        events.append(schedule.Event(cycle + 1, "S", [7, symbol, symbol - 1]))
        cycle += 100
    events += [schedule.Event(cycle, "D", [0, 0, 2, 0, 0, 1]), schedule.Event(cycle + 10, "R", [0, 0, 0, 0, 0, 1, 1]),
               schedule.Event(cycle + 10, "P", [0, 0, 1, 1])]
    grant = cycle + 100
    fitting = events + [schedule.Event(grant, "V", [0, 0, 1]), schedule.Event(grant, "G", [0, 0, 1])]
    assert schedule.replay(fitting, descriptors, frames=frames).errors == []
    # two unswept symbols of frame 7 charge ceil(1600 / 512) = 4 slots
    backlog = [event for event in events if event.kind != "S" or event.fields[1] < 12]
    charged = backlog + [schedule.Event(grant, "V", [0, 0, 1]), schedule.Event(grant, "G", [0, 0, 1])]
    result = schedule.replay(charged, descriptors, frames=frames)
    assert any("catch-up charge 4" in text for text in result.errors)
    # a grant in the four cycles after a data symbol
    late = events + [schedule.Event(grant - 2, "F", [schedule.EVENT_SYMBOL_DONE, 8, 1]),
                     schedule.Event(grant, "V", [0, 0, 1]), schedule.Event(grant, "G", [0, 0, 1])]
    late.sort(key=lambda event: event.cycle)
    result = schedule.replay(late, descriptors, frames={7: (1600, 13)})
    assert any("after a data symbol" in text for text in result.errors)
