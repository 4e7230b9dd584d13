# Table loader and code tables unit tests

import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import loader_model as lm
from loader_env import (
    WAIT_LIMIT,
    Burst,
    LoaderEnv,
    all_entries,
    random_entry,
    random_gen,
    random_list,
    wait_event,
    wait_high,
)


def make_env(dut):
    max_qubits = int(os.environ.get("LOADER_MAX_QUBITS", "64"))
    max_gens = int(os.environ.get("LOADER_MAX_GENS", "32"))
    engines = int(os.environ.get("LOADER_ENGINES", "4"))
    has_bp = int(os.environ.get("LOADER_HAS_BP", "0")) != 0
    has_readout = int(os.environ.get("LOADER_HAS_READOUT", "0")) != 0
    max_logicals = int(os.environ.get("LOADER_MAX_LOGICALS", "256"))
    return LoaderEnv(dut, max_qubits, max_gens, engines, cocotb.RANDOM_SEED, has_bp, has_readout, max_logicals)


async def beats_seen(env, count, limit=WAIT_LIMIT):
    """Wait until the monitor has seen a number of write beats."""
    for _ in range(limit):
        if env.monitor.beats >= count:
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{env.monitor.beats} write beats seen after {limit} cycles, waited for {count}")


def default_geometry(env):
    # Unequal counts so that a swapped lane shows up
    return (env.max_qubits * 3 // 4, env.max_gens * 3 // 4, env.max_gens // 2)


def default_logicals(env):
    # Not a multiple of 64, so that one mask word is partly used
    return env.max_logicals * 3 // 4 - 5


async def fresh_load(env, geometry=None, logicals=None):
    await env.clear()
    env.set_geometry(*(geometry or default_geometry(env)),
                     default_logicals(env) if logicals is None else logicals)


def good_gen(env, lane, weight=4, count=3):
    geometry = env.model.geometry
    checks = geometry.checks(lane)
    qubits = [(7 * i + 1) % geometry.num_qubits for i in range(8)]
    first = max(0, min(2, checks - count))
    adj_checks = [first + k for k in range(16)]
    masks = [1 << (k % weight) for k in range(16)]
    return lm.GenEntry(weight, count, qubits, adj_checks, masks)


async def load_code(env, label, order=None, skip=()):
    """Write every entry below the geometry with random contents."""
    entries = list(all_entries(env.model.geometry))
    if order == "shuffle":
        env.rng.shuffle(entries)
    if env.has_bp or env.has_readout:
        entries += [(lane, lm.EXTENDED, index) for lane in range(2) for index in range(4)]
        env.rng.shuffle(entries)
    written = 0
    for lane, table, index in entries:
        if (lane, table, index) in skip:
            continue
        if table == lm.EXTENDED:
            sub, slot, word = random_ext(env, lane)
            assert await env.write_ext(lane, sub, slot, [word]) == lm.OKAY
            continue
        entry = random_entry(env.rng, env.model.geometry, lane, table)
        await write_split(env, lane, table, index, entry.words(env.rng.getrandbits(64)))
        written += 1
        if written % 200 == 0:
            env.log.info(f"{label}: {written} of {len(entries)} entries written")
    env.log.info(f"{label}: {written} entries written")


def random_mask_word(env):
    """A logical mask word that breaks no arrival rule, and its entry."""
    geometry = env.model.geometry
    qubit = env.rng.randrange(geometry.num_qubits)
    word = env.rng.randrange(env.max_logicals // 64)
    live = max(0, min(64, geometry.num_logicals - 64 * word))
    return lm.mask_entry(qubit, word), env.rng.getrandbits(64) & ((1 << live) - 1)


def random_ext(env, lane):
    """An extended table word that breaks no arrival rule, with junk in ignored bits."""
    geometry = env.model.geometry
    rows = env.max_qubits // 128
    if env.has_readout and (not env.has_bp or env.rng.random() < 0.3):
        index, word = random_mask_word(env)
        return lm.LOGICAL_SUB, index, word
    if env.rng.random() < 0.5:
        word = env.rng.getrandbits(64) & ~0x87FF | (1 << 15) | env.rng.randrange(geometry.num_qubits)
        return lm.PLACEMENT_SUB, env.rng.randrange(env.max_qubits), word
    word = env.rng.getrandbits(64) & ~(0x3FF << 48)
    word |= env.rng.randrange(geometry.checks(lane)) << 48
    for port in range(4):
        word = word & ~(0xF << (12 * port + 5)) | (env.rng.randrange(rows) << (12 * port + 5))
    return lm.SCHEDULE_SUB, env.rng.randrange(lm.SCHEDULE_ENTRIES), word


async def write_split(env, lane, table, index, words):
    """Write an entry in one to four bursts of random length."""
    cuts = sorted(env.rng.sample(range(1, len(words)), env.rng.randint(0, min(3, len(words) - 1))))
    start = 0
    for end in cuts + [len(words)]:
        resp = await env.write_words(lane, table, index, words[start:end], first_word=start)
        assert resp == lm.OKAY, f"entry ({lane}, {table}, {index}) words {start}..{end - 1} got {resp}"
        start = end


@cocotb.test()
async def test_violation_kinds(dut):
    """Each rule broken alone is refused with its lane, table, entry and kind."""
    env = make_env(dut)
    await env.start()
    num_qubits, x_gens, z_gens = default_geometry(env)

    def gen_case(lane, **changes):
        def build():
            entry = good_gen(env, lane)
            for name, value in changes.items():
                setattr(entry, name, value)
            return entry.words()

        return build

    def qubit_list(count, items):
        return lambda: lm.ListEntry(lm.QUBIT, count, items + [0] * (8 - len(items))).words()

    def check_list(count, items):
        return lambda: lm.ListEntry(lm.CHECK, count, items + [0] * (16 - len(items))).words()

    base_qubits = [(7 * i + 1) % num_qubits for i in range(8)]
    cases = [
        ("weight zero", 0, lm.GEN, 3, gen_case(0, weight=0, count=0), lm.WEIGHT),
        ("weight nine", 1, lm.GEN, 4, gen_case(1, weight=9, count=0), lm.WEIGHT),
        ("seventeen checks", 0, lm.GEN, 5, gen_case(0, count=17), lm.ADJ_COUNT),
        ("qubit index n", 1, lm.GEN, 6, gen_case(1, qubits=base_qubits[:2] + [num_qubits] + base_qubits[3:]),
         lm.QUBIT_INDEX),
        # Lane X checks are the Z generators, so z_gens is already out of range there
        ("X check index", 0, lm.GEN, 7, gen_case(0, checks=[1, z_gens] + [0] * 14), lm.CHECK_INDEX),
        ("Z check index", 1, lm.GEN, 8, gen_case(1, checks=[1, 2, x_gens] + [0] * 13), lm.CHECK_INDEX),
        ("zero mask", 0, lm.GEN, 9, gen_case(0, masks=[1, 0, 1] + [0] * 13), lm.MASK),
        ("mask above weight", 1, lm.GEN, 10, gen_case(1, masks=[1, 2, 0x10] + [0] * 13), lm.MASK),
        ("qubit degree nine", 0, lm.GEN, 11, gen_case(0, weight=2, count=9, masks=[1] * 9 + [2] * 7),
         lm.QUBIT_DEGREE),
        ("generator list of 17", 1, lm.CHECK, 2, check_list(17, [0] * 16), lm.GENS_COUNT),
        ("Z generator index", 1, lm.CHECK, 3, check_list(2, [0, z_gens]), lm.GEN_INDEX),
        ("X generator index", 0, lm.CHECK, 4, check_list(3, [0, 1, x_gens]), lm.GEN_INDEX),
        ("qubit check index", 0, lm.QUBIT, 5, qubit_list(2, [1, z_gens]), lm.CHECK_INDEX),
        ("qubit of nine checks", 1, lm.QUBIT, 6, qubit_list(9, [0] * 8), lm.CHECKS_COUNT),
        ("generator entry range", 0, lm.GEN, x_gens, gen_case(0), lm.ENTRY_RANGE),
        ("Z generator entry range", 1, lm.GEN, z_gens, gen_case(1), lm.ENTRY_RANGE),
        ("check entry range", 0, lm.CHECK, z_gens, check_list(1, [0]), lm.ENTRY_RANGE),
        ("qubit entry range", 1, lm.QUBIT, num_qubits, qubit_list(1, [0]), lm.ENTRY_RANGE),
    ]
    for label, lane, table, index, build, kind in cases:
        await fresh_load(env)
        resp = await env.write_words(lane, table, index, build())
        assert resp == lm.OKAY, f"{label}: response {resp}, want OKAY"
        await env.expect_violation(label, lane, table, kind, index)
        assert env.monitor.writes_seen == 0, f"{label}: a refused entry was written"
        ram = {lm.GEN: "g2q", lm.CHECK: "c2g", lm.QUBIT: "q2c"}[table]
        row = await env.read_ram(lane, ram, index)
        assert row == 0, f"{label}: refused entry reached the table ({row:#x})"
        violation, _, accepted = await env.commit()
        assert violation == 1 and not accepted, f"{label}: commit not refused for the violation"

    # Entries at every limit are good
    await fresh_load(env)
    x_count = min(16, z_gens)
    limit_cases = [
        (0, lm.GEN, x_gens - 1, lm.GenEntry(8, x_count, [num_qubits - 1] * 8,
                                            list(range(z_gens - x_count, z_gens)) + [0] * (16 - x_count),
                                            [0x80, 0x7F] + [0x01, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40] * 2)),
        (1, lm.GEN, z_gens - 1, lm.GenEntry(1, 8, [0] + [2047] * 7, list(range(x_gens - 8, x_gens)) + [0] * 8,
                                            [1] * 8 + [0xFF] * 8)),
        (0, lm.CHECK, z_gens - 1, lm.ListEntry(lm.CHECK, 16, [x_gens - 1] * 16)),
        (1, lm.QUBIT, num_qubits - 1, lm.ListEntry(lm.QUBIT, 8, [x_gens - 1] * 8)),
    ]
    for lane, table, index, entry in limit_cases:
        resp = await env.write_entry(lane, table, index, entry)
        assert resp == lm.OKAY
    await env.settle()
    valid, value = await env.violation()
    assert valid == 0, f"entries at the limits were refused: {value:#010x}"
    assert env.monitor.writes_seen == len(limit_cases), f"{env.monitor.writes_seen} table writes, want 4"
    env.check()


@cocotb.test()
async def test_kind_priority(dut):
    """An entry that breaks several rules reports the lowest kind, and only the first violation is kept."""
    env = make_env(dut)
    await env.start()
    num_qubits, x_gens, z_gens = default_geometry(env)
    directed = [
        ("weight over count and range", 0, lm.GEN, x_gens,
         lm.GenEntry(0, 20, [0] * 8, [0] * 16, [0] * 16), lm.WEIGHT),
        ("count over qubit index", 1, lm.GEN, 1,
         lm.GenEntry(3, 17, [num_qubits] * 8, [x_gens] * 16, [1] * 16), lm.ADJ_COUNT),
        ("qubit index over check index and mask", 0, lm.GEN, 2,
         lm.GenEntry(3, 2, [0, num_qubits, 0] + [0] * 5, [z_gens] * 16, [0] * 16), lm.QUBIT_INDEX),
        ("check index over mask and degree", 1, lm.GEN, 3,
         lm.GenEntry(2, 12, [0] * 8, [0] * 11 + [x_gens] + [0] * 4, [1] * 11 + [0] + [0] * 4), lm.CHECK_INDEX),
        ("mask over degree", 0, lm.GEN, 4,
         lm.GenEntry(2, 12, [0] * 8, [0] * 16, [1] * 10 + [4] + [1] * 5), lm.MASK),
        ("degree over range", 0, lm.GEN, x_gens,
         lm.GenEntry(1, 9, [0] * 8, [0] * 16, [1] * 16), lm.QUBIT_DEGREE),
        ("generator count over index and range", 1, lm.CHECK, x_gens,
         lm.ListEntry(lm.CHECK, 18, [z_gens] * 16), lm.GENS_COUNT),
        ("generator index over range", 0, lm.CHECK, z_gens,
         lm.ListEntry(lm.CHECK, 16, [0] * 15 + [x_gens]), lm.GEN_INDEX),
        ("qubit check index over check count", 0, lm.QUBIT, 7,
         lm.ListEntry(lm.QUBIT, 12, [0] * 7 + [z_gens]), lm.CHECK_INDEX),
        ("check count over range", 1, lm.QUBIT, num_qubits,
         lm.ListEntry(lm.QUBIT, 15, [0] * 8), lm.CHECKS_COUNT),
    ]
    for label, lane, table, index, entry, kind in directed:
        await fresh_load(env)
        words = entry.words()
        assert min(lm.entry_kinds(env.model.geometry, lane, table, index, words)) == kind
        await env.write_words(lane, table, index, words)
        await env.expect_violation(label, lane, table, kind, index)

    # Keep the first violation only
    await fresh_load(env)
    await env.write_entry(1, lm.QUBIT, 2, lm.ListEntry(lm.QUBIT, 9, [0] * 8))
    await env.write_entry(0, lm.GEN, 1, lm.GenEntry(0, 0, [0] * 8, [0] * 16, [0] * 16))
    await env.write_words(0, lm.GEN, 5, [0x1], first_word=4)
    await env.expect_violation("first kept", 1, lm.QUBIT, lm.CHECKS_COUNT, 2)

    # Random entries with random faults against the model
    kinds_seen = set()
    for trial in range(40):
        await fresh_load(env)
        geometry = env.model.geometry
        lane = env.rng.randrange(2)
        table = env.rng.choice((lm.GEN, lm.CHECK, lm.QUBIT))
        limit = geometry.entries(lane, table)
        build_max = env.max_qubits if table == lm.QUBIT else env.max_gens
        index = env.rng.randrange(limit)
        if limit < build_max and env.rng.random() < 0.3:
            index = env.rng.randrange(limit, build_max)
        words = random_entry(env.rng, geometry, lane, table).words()
        for _ in range(env.rng.randint(1, 3)):
            word = env.rng.randrange(len(words))
            words[word] ^= 1 << env.rng.randrange(64)
            if env.rng.random() < 0.3:
                words[word] |= 0x7FF << (16 * env.rng.randrange(4))
        await env.write_words(lane, table, index, words)
        await env.settle()
        valid, value = await env.violation()
        assert value == env.model.violation_word(), (
            f"trial {trial}: VIOLATION {value:#010x}, model {env.model.violation_word():#010x}"
        )
        if valid:
            kinds_seen.add((value >> 24) & 0xF)
    env.log.info(f"random faults produced kinds {sorted(kinds_seen)}")
    env.check()


@cocotb.test()
async def test_slverr_cases(dut):
    """Every listed case answers SLVERR and drops its beats."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env, (env.max_qubits, env.max_gens, env.max_gens))
    entry = good_gen(env, 0)
    words = entry.words()

    async def expect(label, resp_want, burst):
        before = env.monitor.writes_seen
        resp = await env.master.write(burst)
        await env.settle()
        assert burst.bid == burst.awid, f"{label}: bid {burst.bid}, want {burst.awid}"
        assert resp == resp_want, f"{label}: response {resp}, want {resp_want}"
        env.log.info(f"{label}: response {resp} with {env.monitor.writes_seen - before} table writes")
        return env.monitor.writes_seen - before

    gen_addr = lm.address(0, lm.GEN, 1)
    assert await expect("good entry", lm.OKAY, Burst(gen_addr, words, awid=3)) == 1

    # Outside load mode
    dut.load_mode.value = 0
    assert await expect("outside load mode", lm.SLVERR, Burst(lm.address(0, lm.GEN, 2), words, awid=4)) == 0
    dut.load_mode.value = 1

    # Burst type, size and alignment
    assert await expect("FIXED burst", lm.SLVERR,
                        Burst(lm.address(1, lm.GEN, 2), words, kind=lm.BURST_FIXED, awid=5)) == 0
    assert await expect("WRAP burst", lm.SLVERR,
                        Burst(lm.address(1, lm.QUBIT, 2), [3, 0, 0, 0], kind=lm.BURST_WRAP, awid=6)) == 0
    assert await expect("size 4", lm.SLVERR, Burst(lm.address(1, lm.GEN, 3), words, size=2, awid=7)) == 0
    assert await expect("unaligned", lm.SLVERR, Burst(lm.address(1, lm.GEN, 4) + 4, words, awid=8)) == 0

    # Partial strobe on a lone word 0 leaves nothing behind
    assert await expect("partial strobe", lm.SLVERR,
                        Burst(lm.address(0, lm.GEN, 5), words[:1], strobes=[0x7F], awid=9)) == 0
    assert await expect("zero strobe", lm.SLVERR,
                        Burst(lm.address(0, lm.GEN, 5), words[:1], strobes=[0x00], awid=9)) == 0

    # Reserved table and indices past the build maximum
    reserved = lm.ext_address(0, lm.RESERVED_SUB, 0)
    assert await expect("reserved table", lm.SLVERR, Burst(reserved, words, awid=10)) == 0
    assert await expect("generator past build max", lm.SLVERR,
                        Burst(lm.address(0, lm.GEN, env.max_gens), words, awid=11)) == 0
    assert await expect("check past build max", lm.SLVERR,
                        Burst(lm.address(1, lm.CHECK, env.max_gens), [1, 0, 0, 0, 0], awid=12)) == 0
    assert await expect("qubit past build max", lm.SLVERR,
                        Burst(lm.address(0, lm.QUBIT, env.max_qubits), [1, 0, 0], awid=13)) == 0

    # Words past the last word
    for table, last, stride in ((lm.GEN, 10, 16), (lm.CHECK, 4, 8), (lm.QUBIT, 2, 4)):
        for word in range(last + 1, stride):
            got = await expect(f"table {table} word {word}", lm.SLVERR,
                               Burst(lm.address(1, table, 6, word), [0xFFFF_FFFF_FFFF_FFFF], awid=14))
            assert got == 0

    # A burst over a whole stride writes the entry and still answers SLVERR
    pad = [0xDEAD_BEEF_0000_0000 | word for word in range(11, 16)]
    assert await expect("whole generator stride", lm.SLVERR,
                        Burst(lm.address(1, lm.GEN, 7), good_gen(env, 1).words() + pad, awid=15)) == 1

    # A long burst of 256 beats over sixteen strides
    long_words = []
    for index in range(16):
        long_words += good_gen(env, 0, weight=1 + index % 8, count=index % 17).words() + pad
    first = min(8, env.max_gens - 16)
    assert await expect("256 beats", lm.SLVERR, Burst(lm.address(0, lm.GEN, first), long_words, awid=1)) == 16

    # A partial strobe inside an entry breaks the word order
    broken = Burst(lm.address(0, lm.GEN, 3), words, strobes=[0xFF] * 5 + [0xFE] + [0xFF] * 5, awid=2)
    assert await expect("partial strobe in an entry", lm.SLVERR, broken) == 0
    await env.expect_violation("word after a dropped word", 0, lm.GEN, lm.WORD_ORDER, 3)
    env.check()


@cocotb.test()
async def test_word_order(dut):
    """Words out of order are dropped with WORD_ORDER and the entry is discarded."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    words = good_gen(env, 0).words()

    # Word 1 with nothing staged
    await env.write_words(0, lm.GEN, 2, words[1:2], first_word=1)
    await env.expect_violation("lone word 1", 0, lm.GEN, lm.WORD_ORDER, 2)

    # Skipped word
    await fresh_load(env)
    await env.write_words(1, lm.GEN, 3, words[0:2])
    await env.write_words(1, lm.GEN, 3, words[3:11], first_word=3)
    await env.expect_violation("skipped word", 1, lm.GEN, lm.WORD_ORDER, 3)
    assert env.monitor.writes_seen == 0

    # Another table in between
    await fresh_load(env)
    await env.write_words(0, lm.GEN, 4, words[0:5])
    await env.write_words(0, lm.QUBIT, 9, [1])
    await env.write_words(0, lm.GEN, 4, words[5:11], first_word=5)
    await env.expect_violation("other table in between", 0, lm.GEN, lm.WORD_ORDER, 4)

    # Other lane continuing the entry
    await fresh_load(env)
    await env.write_words(0, lm.CHECK, 4, [2, 0])
    await env.write_words(1, lm.CHECK, 4, [0], first_word=2)
    await env.expect_violation("other lane", 1, lm.CHECK, lm.WORD_ORDER, 4)

    # Other entry continuing the entry
    await fresh_load(env)
    await env.write_words(1, lm.QUBIT, 4, [2, 0])
    await env.write_words(1, lm.QUBIT, 5, [0], first_word=2)
    await env.expect_violation("other entry", 1, lm.QUBIT, lm.WORD_ORDER, 5)

    # Repeated word
    await fresh_load(env)
    before = env.monitor.writes_seen
    await env.write_words(0, lm.QUBIT, 6, [1, 0, 0], first_word=0)
    await env.write_words(0, lm.QUBIT, 7, [1, 0])
    await env.write_words(0, lm.QUBIT, 7, [0], first_word=1)
    await env.expect_violation("repeated word", 0, lm.QUBIT, lm.WORD_ORDER, 7)
    assert env.monitor.writes_seen == before + 1

    # Word 0 restarts without a violation
    await fresh_load(env)
    before = env.monitor.writes_seen
    await env.write_words(1, lm.GEN, 5, words[0:6])
    await env.write_words(1, lm.GEN, 6, words[0:3])
    second = good_gen(env, 1, weight=2, count=5)
    await env.write_entry(1, lm.GEN, 5, second)
    await env.settle()
    valid, value = await env.violation()
    assert valid == 0, f"restart recorded {value:#010x}"
    assert env.monitor.writes_seen == before + 1
    assert await env.read_ram(1, "g2q", 5) == env.model.ram_row(1, "g2q", 5) != 0
    assert await env.read_ram(1, "g2q", 6) == 0
    env.check()


@cocotb.test()
async def test_entry_two_bursts(dut):
    """An entry spread over several bursts is assembled like one burst."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    env.master.w_gap = 0.4
    env.master.b_gap = 0.4
    geometry = env.model.geometry
    gen = random_gen(env.rng, geometry, 1)
    words = gen.words()
    await env.write_words(1, lm.GEN, 2, words[:6])
    await env.write_words(1, lm.GEN, 2, words[6:], first_word=6)
    qubit = random_list(env.rng, geometry, 0, lm.QUBIT)
    for word, value in enumerate(qubit.words()):
        await env.write_words(0, lm.QUBIT, 3, [value], first_word=word)
    check = random_list(env.rng, geometry, 1, lm.CHECK)
    check_words = check.words()
    await env.write_words(1, lm.CHECK, 4, check_words[:1])
    await env.write_words(1, lm.CHECK, 4, check_words[1:], first_word=1)
    await env.settle()
    assert env.monitor.writes_seen == 3, f"{env.monitor.writes_seen} entries written, want 3"
    assert await env.read_ram(1, "g2q", 2) == env.model.ram_row(1, "g2q", 2)
    group = await env.read_adj_group(1, 2 - 2 % env.engines)
    assert group[2] == env.model.ram_row(1, "adj", 2)
    assert await env.read_ram(0, "q2c", 3) == env.model.ram_row(0, "q2c", 3)
    assert await env.read_ram(1, "c2g", 4) == env.model.ram_row(1, "c2g", 4)
    env.log.info("entries split over bursts read back")
    env.check()


@cocotb.test()
async def test_rewrite_entry(dut):
    """A second write replaces the entry and zeroes its unused slots."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    geometry = env.model.geometry
    count = min(16, geometry.checks(0))
    first = lm.GenEntry(8, count, [geometry.num_qubits - 1] * 8, list(range(16)), [1 << (k % 8) for k in range(16)])
    second = lm.GenEntry(2, 3, [4, 5] + [0x7FF] * 6, [3, 4, 5] + [0x3FF] * 13, [1, 2, 3] + [0xFF] * 13)
    await env.write_entry(0, lm.GEN, 9, first)
    await env.write_entry(0, lm.GEN, 9, second)
    await env.write_entry(1, lm.QUBIT, 9, lm.ListEntry(lm.QUBIT, 8, [1] * 8))
    await env.write_entry(1, lm.QUBIT, 9, lm.ListEntry(lm.QUBIT, 1, [2] + [0x3FF] * 7))
    await env.write_entry(0, lm.CHECK, 9, lm.ListEntry(lm.CHECK, 16, [3] * 16))
    await env.write_entry(0, lm.CHECK, 9, lm.ListEntry(lm.CHECK, 0, [0x3FF] * 16))
    await env.settle()
    g2q = await env.read_ram(0, "g2q", 9)
    assert g2q == 2 | (4 << 4) | (5 << 15), f"g2q after rewrite {g2q:#x}"
    adj = (await env.read_adj_group(0, 9 - 9 % env.engines))[9]
    want_adj = 2 | (3 << 4) | ((3 | 1 << 10) << 9) | ((4 | 2 << 10) << 27) | ((5 | 3 << 10) << 45)
    assert adj == want_adj == env.model.ram_row(0, "adj", 9), f"adjacency after rewrite {adj:#x}"
    assert await env.read_ram(1, "q2c", 9) == 1 | (2 << 4)
    assert await env.read_ram(0, "c2g", 9) == 0
    env.log.info("rewritten entries hold the second contents with unused slots zero")
    env.check()


@cocotb.test()
async def test_unwritten_commit(dut):
    """A commit with an unwritten entry is refused, and writing it lets the commit pass."""
    env = make_env(dut)
    await env.start()
    for geometry in ((6, 5, 3), (env.max_qubits, env.max_gens, env.max_gens)):
        await fresh_load(env, geometry)
        missing = [(1, lm.GEN, geometry[2] - 1), (0, lm.CHECK, 0), (1, lm.QUBIT, geometry[0] - 1)]
        await load_code(env, f"geometry {geometry}", skip=missing)
        for lane, table, index in missing:
            violation, unwritten, accepted = await env.commit()
            assert (violation, unwritten, accepted) == (0, 1, False), (
                f"commit with ({lane}, {table}, {index}) missing gave {violation} {unwritten}"
            )
            entry = random_entry(env.rng, env.model.geometry, lane, table)
            await env.write_entry(lane, table, index, entry)
            env.log.info(f"geometry {geometry}: refused while ({lane}, {table}, {index}) was unwritten")
        accepted = await env.expect_commit(f"geometry {geometry}")
        assert accepted, "complete code refused"
        env.log.info(f"geometry {geometry}: commit accepted")
    await env.check_rams("after commit")
    env.check()


@cocotb.test()
async def test_tables_touched(dut):
    """tables_touched rises with the first table word after a clear."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    await env.settle()
    assert dut.tables_touched.value == 0
    dut.load_mode.value = 0
    await env.write_words(0, lm.QUBIT, 0, [1])
    await env.settle()
    assert dut.tables_touched.value == 0, "word outside load mode touched the tables"
    dut.load_mode.value = 1
    await env.write_words(0, lm.QUBIT, 0, [1], strobes=[0x0F])
    await env.settle()
    assert dut.tables_touched.value == 1, "first word in load mode did not touch the tables"
    await env.clear()
    await ReadOnly()
    assert dut.tables_touched.value == 0, "clear left tables_touched set"
    await RisingEdge(dut.clk)
    env.log.info("tables_touched follows the first word and the clear")
    env.check()


@cocotb.test()
async def test_clear_then_load(dut):
    """A smaller code loaded after a larger one leaves no stale entry."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env, (env.max_qubits, env.max_gens, env.max_gens - 1))
    await load_code(env, "large code", order="shuffle")
    assert await env.expect_commit("large code")
    await env.check_rams("large code")
    cycles = await env.clear()
    env.log.info(f"clear ran {cycles} cycles")
    env.set_geometry(env.max_qubits // 4, env.max_gens // 4, env.max_gens // 8)
    await load_code(env, "small code")
    assert await env.expect_commit("small code")
    await env.check_rams("small code")
    env.check()


@cocotb.test()
async def test_first_cycle_after_clear(dut):
    """A burst offered while the clear runs is taken in the first cycle awready rises."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env, (env.max_qubits // 4, env.max_gens // 4, env.max_gens // 4))
    await load_code(env, "old code")
    assert await env.expect_commit("old code")

    # Offer the bursts before the clear ends
    env.master.w_early = 1.0
    bursts = []
    geometry = (env.max_qubits // 2, env.max_gens // 2, env.max_gens // 2)
    new_entries = [(0, lm.GEN, 1), (1, lm.CHECK, 2), (1, lm.QUBIT, 3)]
    words = {}
    clear_task = cocotb.start_soon(env.clear())
    await RisingEdge(dut.clk)
    env.set_geometry(*geometry)
    for lane, table, index in new_entries:
        words[(lane, table, index)] = random_entry(env.rng, env.model.geometry, lane, table).words()
        bursts.append(env.master.submit(Burst(lm.address(lane, table, index), words[(lane, table, index)],
                                              awid=lane + 2 * table)))

    # Watch for the first ready cycle
    first_ready = None
    accepted_at = None
    cycle = 0
    while accepted_at is None:
        assert cycle < WAIT_LIMIT, f"no burst taken within {WAIT_LIMIT} cycles of the clear"
        await ReadOnly()
        if first_ready is None and dut.s_axi_awready.value == 1:
            first_ready = cycle
        if dut.s_axi_awready.value == 1 and dut.s_axi_awvalid.value == 1:
            accepted_at = cycle
            load_mode = int(dut.load_mode.value)
        await RisingEdge(dut.clk)
        cycle += 1
    assert accepted_at == first_ready, f"burst taken {accepted_at - first_ready} cycles after awready rose"
    assert load_mode == 1, "address accepted before load mode"
    await clear_task
    for burst in bursts:
        await wait_event(burst.done, f"write response to burst {burst.awid}")
        assert burst.bresp == lm.OKAY, f"burst {burst.awid} answered {burst.bresp}"
    env.log.info(f"burst taken in the first ready cycle ({first_ready} cycles after the clear started)")
    await env.check_rams("entries written right after the clear")
    env.check()


@cocotb.test()
async def test_random_traffic(dut):
    """Random burst splits and random valid and ready gaps load random codes."""
    env = make_env(dut)
    await env.start()
    rounds = int(os.environ.get("LOADER_RANDOM_ROUNDS", "3"))
    for trial in range(rounds):
        env.master.aw_gap = env.rng.choice((0.0, 0.3, 0.6))
        env.master.w_gap = env.rng.choice((0.0, 0.3, 0.6))
        env.master.b_gap = env.rng.choice((0.0, 0.5, 0.8))
        env.master.w_early = env.rng.choice((0.0, 0.5, 1.0))
        geometry = (
            env.rng.randint(1, env.max_qubits),
            env.rng.randint(1, env.max_gens),
            env.rng.randint(1, env.max_gens),
        )
        if trial == 0:
            geometry = (env.max_qubits, env.max_gens, env.max_gens)
        await fresh_load(env, geometry)
        env.log.info(
            f"trial {trial}: geometry {geometry}, gaps aw {env.master.aw_gap} w {env.master.w_gap} "
            f"b {env.master.b_gap}, early W {env.master.w_early}"
        )
        await load_code(env, f"trial {trial}", order="shuffle")
        assert await env.expect_commit(f"trial {trial}")
        await env.check_rams(f"trial {trial}")
    env.log.info(f"{env.monitor.beats} beats checked")
    env.check()


@cocotb.test()
async def test_reset_mid_burst(dut):
    """Reset in mid-burst drops the burst, and a burst in the first cycle after reset is taken."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    env.master.w_gap = 0.3
    entry = good_gen(env, 1)
    env.master.submit(Burst(lm.address(1, lm.GEN, 4), entry.words(), awid=6))
    await beats_seen(env, 5)

    # Hold reset for a few cycles
    env.master.stop()
    dut.rst_n.value = 0
    dut.load_mode.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.s_axi_awready.value == 0 and dut.s_axi_wready.value == 0 and dut.s_axi_bvalid.value == 0
    await RisingEdge(dut.clk)

    # Offer a burst in the first cycle after reset
    dut.rst_n.value = 1
    dut.s_axi_awid.value = 9
    dut.s_axi_awaddr.value = lm.address(0, lm.QUBIT, 1)
    dut.s_axi_awlen.value = 2
    dut.s_axi_awsize.value = 3
    dut.s_axi_awburst.value = lm.BURST_INCR
    dut.s_axi_awvalid.value = 1
    await ReadOnly()
    assert dut.s_axi_awready.value == 1, "awready low in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axi_awvalid.value = 0
    for beat, value in enumerate((1, 0, 0)):
        dut.s_axi_wdata.value = value
        dut.s_axi_wstrb.value = 0xFF
        dut.s_axi_wlast.value = int(beat == 2)
        dut.s_axi_wvalid.value = 1
        await wait_high(dut, dut.s_axi_wready, f"beat {beat} after reset")
        await RisingEdge(dut.clk)
    dut.s_axi_wvalid.value = 0
    dut.s_axi_bready.value = 1
    await wait_high(dut, dut.s_axi_bvalid, "response to the burst after reset")
    bid = int(dut.s_axi_bid.value)
    bresp = int(dut.s_axi_bresp.value)
    await RisingEdge(dut.clk)
    dut.s_axi_bready.value = 0
    assert (bid, bresp) == (9, lm.SLVERR), f"burst after reset answered id {bid} resp {bresp}"
    env.log.info("burst in the first cycle after reset answered SLVERR outside load mode")

    # Continue the aborted entry after a new clear
    env.master.start()
    await fresh_load(env)
    await env.write_words(1, lm.GEN, 4, entry.words()[5:], first_word=5)
    await env.expect_violation("aborted entry", 1, lm.GEN, lm.WORD_ORDER, 4)
    await fresh_load(env, (6, 4, 4))
    await load_code(env, "after reset")
    assert await env.expect_commit("after reset")
    await env.check_rams("after reset")
    env.check()


@cocotb.test()
async def test_read_ports(dut):
    """Adjacency ports return their own bank's row, and read data holds until the next read."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env, (env.max_qubits // 2, env.max_gens // 2, env.max_gens // 2))
    await load_code(env, "port code")
    assert await env.expect_commit("port code")
    await env.settle()

    # Random port subsets with distinct banks
    def bank(gen):
        return (gen & 7) ^ ((gen >> 3) & 7) ^ ((gen >> 6) & 7) ^ ((gen >> 9) & 1)

    mismatches = 0
    for trial in range(200):
        ports = {}
        used_banks = set()
        for port in range(env.engines):
            if env.rng.random() < 0.6:
                continue
            for _ in range(8):
                gen = env.rng.randrange(env.model.geometry.x_gens)
                if bank(gen) not in used_banks:
                    used_banks.add(bank(gen))
                    ports[port] = gen
                    break
        if not ports:
            continue
        lane = env.rng.randrange(2)
        dut.rd_lane.value = lane
        dut.adj_rd_en.value = sum(1 << port for port in ports)
        dut.adj_rd_index.value = sum(gen << (10 * port) for port, gen in ports.items())
        await RisingEdge(dut.clk)
        dut.adj_rd_en.value = 0
        await ReadOnly()
        data = int(dut.adj_rd_data.value)
        await RisingEdge(dut.clk)
        for port, gen in ports.items():
            got = (data >> (lm.ADJ_W * port)) & ((1 << lm.ADJ_W) - 1)
            if got != env.model.ram_row(lane, "adj", gen):
                mismatches += 1
                env.log.error(f"trial {trial}: port {port} generator {gen} lane {lane} read {got:#x}")
    assert mismatches == 0, f"{mismatches} adjacency port reads differ"
    env.log.info("random adjacency port subsets read back")

    # Hold read data across idle cycles and a table write
    await env.clear()
    env.set_geometry(env.max_qubits, env.max_gens, env.max_gens)
    first = random_list(env.rng, env.model.geometry, 0, lm.QUBIT)
    await env.write_entry(0, lm.QUBIT, 1, first)
    await env.settle()
    want = await env.read_ram(0, "q2c", 1)
    assert want == env.model.ram_row(0, "q2c", 1)
    await env.write_entry(0, lm.QUBIT, 2, random_list(env.rng, env.model.geometry, 0, lm.QUBIT))
    await env.settle()
    await ReadOnly()
    held = int(dut.q2c_rd_data.value)
    await RisingEdge(dut.clk)
    assert held == want, f"q2c read data changed from {want:#x} to {held:#x} without a read"
    env.log.info("read data held across idle cycles and a write")
    env.check()


@cocotb.test()
async def test_commit_during_burst(dut):
    """A commit requested in mid-burst waits for the accepted words and holds wready low."""
    env = make_env(dut)
    await env.start()
    geometry = (3, 2, 2)
    await fresh_load(env, geometry)
    late = [(1, lm.GEN, 1), (0, lm.GEN, 0)]
    await load_code(env, "all but two", skip=late)

    # Commit in the middle of a burst with gaps
    env.master.w_gap = 0.3
    lane, table, index = late[0]
    burst = env.master.submit(Burst(lm.address(lane, table, index),
                                    random_gen(env.rng, env.model.geometry, lane).words(), awid=5))
    await beats_seen(env, env.monitor.beats + 4)
    violation, unwritten, accepted = await env.commit()
    assert (violation, unwritten, accepted) == (0, 1, False), "commit in mid-burst not refused as unwritten"
    await wait_event(burst.done, "write response to the burst in mid-commit")
    assert burst.bresp == lm.OKAY
    env.log.info("commit in mid-burst refused and the burst completed")

    # Request the commit in the cycle the last word is accepted
    env.master.stop()
    lane, table, index = late[1]
    words = random_gen(env.rng, env.model.geometry, lane).words()
    dut.s_axi_awid.value = 7
    dut.s_axi_awaddr.value = lm.address(lane, table, index)
    dut.s_axi_awlen.value = len(words) - 1
    dut.s_axi_awsize.value = 3
    dut.s_axi_awburst.value = lm.BURST_INCR
    dut.s_axi_awvalid.value = 1
    await wait_high(dut, dut.s_axi_awready, "address of the last entry")
    await RisingEdge(dut.clk)
    dut.s_axi_awvalid.value = 0
    for beat, word in enumerate(words):
        last = beat == len(words) - 1
        dut.s_axi_wdata.value = word
        dut.s_axi_wstrb.value = 0xFF
        dut.s_axi_wlast.value = int(last)
        dut.s_axi_wvalid.value = 1
        if last:
            dut.commit_request.value = 1
        await ReadOnly()
        assert dut.s_axi_wready.value == 1, "wready low inside a burst with no commit running"
        await RisingEdge(dut.clk)
    dut.s_axi_wvalid.value = 0
    dut.s_axi_wlast.value = 0
    dut.s_axi_bready.value = 1
    dut.commit_request.value = 0
    done_seen = False
    for _ in range(8 * env.max_qubits):
        await ReadOnly()
        if dut.commit_done.value == 1:
            done_seen = True
            result = (int(dut.commit_violation.value), int(dut.commit_unwritten.value))
            break
        await RisingEdge(dut.clk)
    assert done_seen, "commit_done never came"
    assert result == (0, 0), f"commit with the last word in flight gave {result}"
    await RisingEdge(dut.clk)
    dut.s_axi_bready.value = 0
    env.log.info("commit requested with the last word accepted counts that entry")
    env.master.start()
    await env.settle()
    env.check()


@cocotb.test()
async def test_adjacency_order(dut):
    """Adjacent checks below the count must be strictly ascending, else ADJ_ORDER."""
    env = make_env(dut)
    await env.start()
    num_qubits, x_gens, z_gens = default_geometry(env)

    def entry(count, checks, weight=2):
        masks = [1 << (k % weight) for k in range(16)]
        return lm.GenEntry(weight, count, list(range(8)), checks + [0] * (16 - len(checks)), masks)

    cases = [
        ("equal pair", 0, 2, entry(3, [1, 4, 4]), lm.ADJ_ORDER),
        ("descending pair", 1, 3, entry(2, [5, 2]), lm.ADJ_ORDER),
        ("last slot of sixteen", 1, 4, entry(16, list(range(15)) + [3], weight=8), lm.ADJ_ORDER),
        ("check index before order", 1, 5, entry(3, [x_gens, 1, 0]), lm.CHECK_INDEX),
        ("entry range before order", 0, x_gens, entry(2, [3, 1]), lm.ENTRY_RANGE),
    ]
    for label, lane, index, gen, kind in cases:
        await fresh_load(env)
        assert min(lm.entry_kinds(env.model.geometry, lane, lm.GEN, index, gen.words())) == kind
        await env.write_entry(lane, lm.GEN, index, gen)
        await env.expect_violation(label, lane, lm.GEN, kind, index)
        assert env.monitor.writes_seen == 0, f"{label}: refused entry written"
        violation, _, accepted = await env.commit()
        assert violation == 1 and not accepted, f"{label}: commit not refused"

    # Order past the count is not checked, and one check has no order
    await fresh_load(env)
    checks = env.model.geometry.checks(0)
    good = [
        entry(2, [0, 1, 0, 0]),
        entry(1, [5]),
        entry(0, [9, 3]),
        entry(min(16, checks), list(range(checks - min(16, checks), checks)), weight=8),
    ]
    for index, gen in enumerate(good):
        assert await env.write_entry(0, lm.GEN, index, gen) == lm.OKAY
    await env.settle()
    valid, value = await env.violation()
    assert valid == 0, f"ascending entries refused: {value:#010x}"
    assert env.monitor.writes_seen == len(good)
    env.log.info("ascending checks and unchecked slots accepted")
    env.check()


@cocotb.test()
async def test_extended_table_access(dut):
    """Extended table words: SLVERR cases, the write bus and stored bits."""
    env = make_env(dut)
    await env.start()
    await fresh_load(env)
    place = (1 << 15) | 5 | (0xF << 11) | (0xABCD << 16)
    sched = lm.SCHED_KEEP ^ ((0xF << 5) | (0xF << 17) | (0xF << 29) | (0xF << 41)) | (0x3 << 9) | (1 << 63)

    async def expect(label, resp_want, addr, words, written, strobes=None):
        before = env.monitor.ext_writes_seen
        resp = await env.master.write(Burst(addr, words, strobes=strobes, awid=env.new_id()))
        await env.settle()
        assert resp == resp_want, f"{label}: response {resp}, want {resp_want}"
        got = env.monitor.ext_writes_seen - before
        assert got == written, f"{label}: {got} extended writes, want {written}"
        env.log.info(f"{label}: response {resp} with {got} extended writes")

    if not env.has_bp:
        for sub in range(4):
            resp = lm.SLVERR if env.model.ext_outside(sub, 1) else lm.OKAY
            await expect(f"sub-table {sub} without BP", resp, lm.ext_address(sub % 2, sub, 1), [place & 0xFF],
                         int(resp == lm.OKAY))
        assert env.model.violation is None
        env.check()
        return

    # Good words of both sub-tables and lanes, at the ends of their ranges
    await expect("placement slot 0", lm.OKAY, lm.ext_address(0, lm.PLACEMENT_SUB, 0), [place], 1)
    await expect("last placement slot", lm.OKAY, lm.ext_address(1, lm.PLACEMENT_SUB, env.max_qubits - 1),
                 [place], 1)
    rows = env.max_qubits // 128
    sched_good = sched & ~(0xF << 5) | ((rows - 1) << 5)
    sched_good &= ~(0x3FF << 48)
    await expect("schedule word", lm.OKAY, lm.ext_address(0, lm.SCHEDULE_SUB, 7 * 256 + 3), [sched_good], 1)
    await expect("last schedule word", lm.OKAY, lm.ext_address(1, lm.SCHEDULE_SUB, lm.SCHEDULE_ENTRIES - 1),
                 [sched_good], 1)
    await expect("burst of schedule words", lm.OKAY, lm.ext_address(1, lm.SCHEDULE_SUB, 31 * 256),
                 [sched_good ^ (1 << 11 + 12 * (k % 4)) for k in range(16)], 16)

    # Refused addresses
    if not env.has_readout:
        await expect("logical mask sub-table", lm.SLVERR, lm.ext_address(0, lm.LOGICAL_SUB, 0), [place], 0)
    await expect("reserved sub-table", lm.SLVERR, lm.ext_address(1, lm.RESERVED_SUB, 9), [place], 0)
    await expect("placement past the build", lm.SLVERR, lm.ext_address(0, lm.PLACEMENT_SUB, env.max_qubits),
                 [place], 0)
    await expect("burst across the placement end", lm.SLVERR,
                 lm.ext_address(1, lm.PLACEMENT_SUB, env.max_qubits - 2), [place] * 4, 2)
    await expect("partial strobe", lm.SLVERR, lm.ext_address(0, lm.SCHEDULE_SUB, 2), [sched_good], 0,
                 strobes=[0xEF])

    # An extended word inside a generator entry breaks the entry
    words = good_gen(env, 0).words()
    await env.write_words(0, lm.GEN, 6, words[:4])
    await env.write_ext(0, lm.PLACEMENT_SUB, 3, [place])
    await env.write_words(0, lm.GEN, 6, words[4:], first_word=4)
    await env.expect_violation("extended word inside an entry", 0, lm.GEN, lm.WORD_ORDER, 6)
    env.check()


@cocotb.test()
async def test_extended_arrival_checks(dut):
    """Placement and schedule words are checked as they arrive."""
    env = make_env(dut)
    await env.start()
    if not env.has_bp:
        env.log.info("no extended table in a build without BP")
        return
    num_qubits, x_gens, z_gens = default_geometry(env)
    rows = env.max_qubits // 128

    def sched_word(check=0, first=True, rows_used=(0, 0, 0, 0), valid=0xF):
        word = (check << 48) | (int(first) << 60) | (1 << 61)
        for port in range(4):
            word |= ((valid >> port & 1) << 11 | rows_used[port] << 5 | port) << (12 * port)
        return word

    cases = [
        ("placement qubit n", 0, lm.PLACEMENT_SUB, 12, (1 << 15) | num_qubits, lm.QUBIT_INDEX, 0),
        ("placement qubit 2047", 1, lm.PLACEMENT_SUB, env.max_qubits - 1, (1 << 15) | 0x7FF, lm.QUBIT_INDEX, 0),
        ("X schedule check index", 0, lm.SCHEDULE_SUB, 300, sched_word(z_gens), lm.CHECK_INDEX, 0),
        ("Z schedule check index", 1, lm.SCHEDULE_SUB, 8191, sched_word(x_gens), lm.CHECK_INDEX, 0),
        ("port row past the rows", 0, lm.SCHEDULE_SUB, 2, sched_word(rows_used=(0, 0, rows, 0)),
         lm.SCHEDULE, lm.ROW_DETAIL),
        ("row 15", 1, lm.SCHEDULE_SUB, 4 * 256 + 9, sched_word(first=False, rows_used=(15, 0, 0, 0)),
         lm.SCHEDULE, lm.ROW_DETAIL),
        ("check index before row", 0, lm.SCHEDULE_SUB, 5, sched_word(1023, rows_used=(rows,) * 4),
         lm.CHECK_INDEX, 0),
    ]
    for label, lane, sub, index, word, kind, detail in cases:
        await fresh_load(env)
        assert min(lm.ext_kinds(env.model.geometry, lane, sub, word, rows)) == (kind, detail)
        assert await env.write_ext(lane, sub, index, [word]) == lm.OKAY
        await env.expect_violation(label, lane, lm.EXTENDED, kind, index, detail, sub)
        assert env.monitor.ext_writes_seen == 0, f"{label}: refused word written"
        violation, _, accepted = await env.commit()
        assert violation == 1 and not accepted, f"{label}: commit not refused"

    # Fields that are not checked
    await fresh_load(env)
    unchecked = [
        (0, lm.PLACEMENT_SUB, 1, num_qubits),
        (0, lm.PLACEMENT_SUB, 2, 0x7FF | (0xFFFF << 16)),
        (1, lm.SCHEDULE_SUB, 3, sched_word(1023, first=False)),
        (1, lm.SCHEDULE_SUB, 4, sched_word(x_gens - 1, rows_used=(15, rows - 1, 15, 15), valid=0x2)),
        (0, lm.SCHEDULE_SUB, 5, sched_word(z_gens - 1, rows_used=(rows - 1,) * 4)),
    ]
    for lane, sub, index, word in unchecked:
        assert await env.write_ext(lane, sub, index, [word]) == lm.OKAY
    await env.settle()
    valid, value = await env.violation()
    assert valid == 0, f"unchecked fields refused: {value:#010x}"
    assert env.monitor.ext_writes_seen == len(unchecked)
    env.log.info("invalid slots, check index off the first beat and invalid ports are not checked")
    env.check()


@cocotb.test()
async def test_commit_lane_checks(dut):
    """LOAD_COMMIT runs both lanes' BP checks and records the first violation, X lane first."""
    env = make_env(dut)
    await env.start()
    geometry = (5, 3, 2)
    place = (lm.PLACEMENT, 1, 4)
    sched = (lm.SCHEDULE, 4, 31 * 256 + 255)
    cases = [
        ("no violation", [None, None], [2, 2], True),
        ("X lane placement", [place, None], [5, 1], False),
        ("Z lane schedule", [None, sched], [0, 9], False),
        ("both lanes, Z first", [place, sched], [20, 1], False),
        ("both lanes in one cycle", [sched, place], [4, 4], False),
        ("slow lanes", [None, None], [60, 45], True),
    ]
    for label, results, delays, accept in cases:
        await fresh_load(env, geometry)
        await load_code(env, label)
        env.check_results = results
        env.check_delays = delays
        accepted = await env.expect_commit(label)
        if not env.has_bp:
            assert accepted, f"{label}: commit refused without BP"
            env.log.info(f"{label}: no lane check in a build without BP")
            continue
        assert accepted == accept, f"{label}: accepted {accepted}"
        valid, value = await env.violation()
        assert value == env.model.violation_word(), (
            f"{label}: VIOLATION {value:#010x}, model {env.model.violation_word():#010x}")
        env.log.info(f"{label}: VIOLATION {value:#010x}")

    # An arrival violation stays ahead of a lane check violation
    await fresh_load(env, geometry)
    await load_code(env, "arrival first")
    await env.write_entry(1, lm.QUBIT, 1, lm.ListEntry(lm.QUBIT, 9, [0] * 8))
    env.check_results = [place, sched]
    env.check_delays = [1, 1]
    await env.expect_violation("arrival violation", 1, lm.QUBIT, lm.CHECKS_COUNT, 1)
    assert not await env.expect_commit("arrival first")
    await env.expect_violation("after the lane checks", 1, lm.QUBIT, lm.CHECKS_COUNT, 1)

    # A lane check violation is kept by a later commit
    if env.has_bp:
        await fresh_load(env, geometry)
        await load_code(env, "kept")
        env.check_results = [None, sched]
        assert not await env.expect_commit("kept")
        env.check_results = [None, None]
        assert not await env.expect_commit("kept again")
        await env.expect_violation("kept", 1, lm.EXTENDED, lm.SCHEDULE, sched[2], sched[1], lm.SCHEDULE_SUB)
    env.check()


@cocotb.test()
async def test_logical_masks(dut):
    """Logical mask words: SLVERR outside the build, arrival checks, and the write bus."""
    env = make_env(dut)
    await env.start()
    num_qubits, x_gens, z_gens = default_geometry(env)
    logicals = default_logicals(env)
    words = env.max_logicals // 64
    await fresh_load(env)

    async def expect(label, resp_want, lane, entries, data, written):
        before = env.monitor.ext_writes_seen
        resp = await env.write_ext(lane, lm.LOGICAL_SUB, entries, data)
        await env.settle()
        assert resp == resp_want, f"{label}: response {resp}, want {resp_want}"
        got = env.monitor.ext_writes_seen - before
        assert got == written, f"{label}: {got} mask writes, want {written}"
        env.log.info(f"{label}: response {resp} with {got} mask writes")

    if not env.has_readout:
        for qubit, word in ((0, 0), (num_qubits - 1, 3), (env.max_qubits - 1, 1)):
            await expect(f"mask word {word} of qubit {qubit} without readout", lm.SLVERR, qubit % 2,
                         lm.mask_entry(qubit, word), [1], 0)
        await expect("burst of mask words without readout", lm.SLVERR, 1, 0, [0] * 8, 0)
        assert env.model.violation is None
        env.check()
        return

    # A good mask row of every word the build holds, in one burst
    row = [env.rng.getrandbits(64) & ((1 << max(0, min(64, logicals - 64 * word))) - 1) for word in range(words)]
    await expect("mask row of qubit 3", lm.OKAY, 0, lm.mask_entry(3, 0), row, words)
    top = [(1 << min(64, logicals - 64 * word)) - 1 if logicals > 64 * word else 0 for word in range(words)]
    await expect("full mask row of the last qubit", lm.OKAY, 1, lm.mask_entry(num_qubits - 1, 0), top, words)
    last_word = (logicals - 1) // 64
    await expect("highest operator alone", lm.OKAY, 0, lm.mask_entry(0, last_word),
                 [1 << ((logicals - 1) % 64)], 1)
    await expect("empty word above the count", lm.OKAY, 1, lm.mask_entry(5, words - 1), [0], 1)
    valid, value = await env.violation()
    assert valid == 0, f"good mask words refused: {value:#010x}"

    # SLVERR outside the build: words past MAX_LOGICALS / 64 and qubits past MAX_QUBITS
    if words < 4:
        await expect("word past the build", lm.SLVERR, 0, lm.mask_entry(2, words), [1], 0)
        await expect("burst across the word limit", lm.SLVERR, 1, lm.mask_entry(4, 0), [1] * 4, words)
    await expect("qubit past the build", lm.SLVERR, 0, lm.mask_entry(env.max_qubits, 0), [0], 0)
    await expect("last entry of the sub-table", lm.SLVERR, 1, 8191, [0], 0)
    assert env.model.violation is None, "a refused address recorded a violation"

    # Each arrival rule alone is recorded and refused
    cases = [
        ("qubit n", 0, lm.mask_entry(num_qubits, 0), 1, lm.ENTRY_RANGE),
        ("last qubit of the build", 1, lm.mask_entry(env.max_qubits - 1, words - 1), 0, lm.ENTRY_RANGE),
        ("operator k", 1, lm.mask_entry(7, logicals // 64), 1 << (logicals % 64), lm.LOGICAL),
        ("top bit of the last word", 0, lm.mask_entry(2, words - 1), 1 << 63, lm.LOGICAL),
        ("qubit n and operator k", 0, lm.mask_entry(num_qubits + 1, words - 1), 1 << 63, lm.ENTRY_RANGE),
    ]
    for label, lane, index, data, kind in cases:
        await fresh_load(env)
        want = min(lm.ext_kinds(env.model.geometry, lane, lm.LOGICAL_SUB, data, 0, index))
        assert want == (kind, 0), f"{label}: model gives {want}"
        await expect(label, lm.OKAY, lane, index, [data], 0)
        await env.expect_violation(label, lane, lm.EXTENDED, kind, index, 0, lm.LOGICAL_SUB)
        violation, _, accepted = await env.commit()
        assert violation == 1 and not accepted, f"{label}: commit not refused"

    # No operators: only zero words pass
    await fresh_load(env, logicals=0)
    await expect("zero word with no operators", lm.OKAY, 1, lm.mask_entry(1, 0), [0], 1)
    await expect("operator 0 with no operators", lm.OKAY, 1, lm.mask_entry(1, 0), [1], 0)
    await env.expect_violation("operator 0 with no operators", 1, lm.EXTENDED, lm.LOGICAL, lm.mask_entry(1, 0), 0,
                               lm.LOGICAL_SUB)

    # Every operator count at the word boundaries
    for count in sorted({1, 63, 64, 65, env.max_logicals - 1, env.max_logicals}):
        await fresh_load(env, logicals=count)
        for word in range(words):
            live = max(0, min(64, count - 64 * word))
            await expect(f"k {count} word {word} full", lm.OKAY, word % 2, lm.mask_entry(word, word),
                         [(1 << live) - 1], 1)
        valid, value = await env.violation()
        assert valid == 0, f"k {count}: good words refused: {value:#010x}"
        if count < 64 * words:
            index = lm.mask_entry(9, count // 64)
            await expect(f"k {count} one above", lm.OKAY, 0, index, [1 << (count % 64)], 0)
            await env.expect_violation(f"k {count} one above", 0, lm.EXTENDED, lm.LOGICAL, index, 0, lm.LOGICAL_SUB)

    # Random words against the model
    for trial in range(60):
        if trial % 20 == 0:
            await fresh_load(env, logicals=env.rng.randrange(env.max_logicals + 1))
        geometry = env.model.geometry
        qubit = env.rng.randrange(geometry.num_qubits + 3)
        word = env.rng.randrange(words)
        live = max(0, min(64, geometry.num_logicals - 64 * word))
        data = env.rng.getrandbits(64) & ((1 << live) - 1)
        if env.rng.random() < 0.2:
            data |= 1 << env.rng.randrange(64)
        await env.write_ext(env.rng.randrange(2), lm.LOGICAL_SUB, lm.mask_entry(qubit, word), [data])
        await env.settle()
        valid, value = await env.violation()
        assert value == env.model.violation_word(), (
            f"trial {trial}: VIOLATION {value:#010x}, model {env.model.violation_word():#010x}")

    # A mask word inside a generator entry breaks the entry
    await fresh_load(env)
    gen_words = good_gen(env, 1).words()
    await env.write_words(1, lm.GEN, 4, gen_words[:2])
    await env.write_ext(1, lm.LOGICAL_SUB, lm.mask_entry(0, 0), [1])
    await env.write_words(1, lm.GEN, 4, gen_words[2:], first_word=2)
    await env.expect_violation("mask word inside an entry", 1, lm.GEN, lm.WORD_ORDER, 4)
    env.check()
