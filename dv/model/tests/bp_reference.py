# Scalar BP reference, one check at a time in plain integers


def _sat(value):
    return max(-127, min(127, value))


def decode_checks(words, beats):
    # (first beat, processor, check, slots) of every check, edges in beat then port order
    found = []
    for proc in range(len(words)):
        current = None
        for beat in range(beats):
            word = int(words[proc][beat])
            if word >> 60 & 1:
                current = [beat, proc, word >> 48 & 0x3FF, []]
            for port in range(4):
                field = word >> (12 * port) & 0xFFF
                if field >> 11 & 1:
                    bank = 32 * port + (field & 0x1F)
                    row = field >> 5 & 0xF
                    current[3].append(row * 128 + bank)
            if word >> 61 & 1:
                found.append(tuple(current))
                current = None
    return sorted(found)


def running_minima(magnitudes, start):
    # Both minima start at the check's limit, the index at none
    first_min, second_min, first_index = start, start, None
    for e, value in enumerate(magnitudes):
        if value < first_min:
            first_min, second_min, first_index = value, first_min, e
        elif value < second_min:
            second_min = value
    return first_min, second_min, first_index


def reference_bp(words, beats, slots, live, iterations, scale, prior, limits=None):
    # limits: a starting value of both running minima per check, or None for hard BP
    checks = decode_checks(words, beats)
    posterior = [prior] * slots
    state = {key[:2]: (0, 0, 0, 0, [0] * 8) for key in checks}
    run = 0
    converged = False
    for _ in range(iterations):
        run += 1
        satisfied = True
        changed = False
        for first, proc, check, edges in checks:
            m1, m2, idx, par, sgn = state[first, proc]
            y = int(live[check])
            extrinsic = []
            for e, slot in enumerate(edges):
                magnitude = m2 if e == idx else m1
                old = -magnitude if par ^ sgn[e] else magnitude
                extrinsic.append(_sat(posterior[slot] - old))
            magnitudes = [abs(value) for value in extrinsic]
            negative = [1 if value < 0 else 0 for value in extrinsic]
            if limits is None:
                first_min = min(magnitudes)
                first_index = magnitudes.index(first_min)
                rest = [value for e, value in enumerate(magnitudes) if e != first_index]
                second_min = min(rest) if rest else 127
            else:
                first_min, second_min, first_index = running_minima(magnitudes, int(limits[check]))
            parity = y
            for bit in negative:
                parity ^= bit
            new_m1 = min(31, scale * first_min >> 4)
            new_m2 = min(31, scale * second_min >> 4)
            hard = 0
            for e, slot in enumerate(edges):
                read = posterior[slot]
                hard ^= 1 if read < 0 else 0
                magnitude = new_m2 if e == first_index else new_m1
                message = -magnitude if parity ^ negative[e] else magnitude
                posterior[slot] = _sat(extrinsic[e] + message)
                if (posterior[slot] < 0) != (read < 0):
                    changed = True
            if hard != y:
                satisfied = False
            state[first, proc] = (new_m1, new_m2, first_index, parity, negative + [0] * (8 - len(negative)))
        if satisfied and not changed:
            converged = True
            break
    return run, converged, posterior
