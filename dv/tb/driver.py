# Host driver for the Bollard-SSF register and table ports

import random
import sys
from pathlib import Path

import numpy as np

from bfm import RESP_OKAY

# Make the model package importable from dv/
DV_DIR = Path(__file__).resolve().parent.parent
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model import gf2  # noqa: E402

# Register map (name: address, access)
REGISTERS = {
    "ID": (0x00, "RO"),
    "FEATURES": (0x04, "RO"),
    "SIZE": (0x08, "RO"),
    "CONTROL": (0x10, "WO"),
    "STATUS": (0x14, "RO"),
    "VIOLATION": (0x18, "RO"),
    "FLIP_CAP": (0x20, "RW"),
    "DEADLINE": (0x24, "RW"),
    "BP_ITERATIONS": (0x28, "RW"),
    "BP_SCALE": (0x2C, "RW"),
    "BP_PRIOR": (0x30, "RW"),
    "BP_RESERVE": (0x34, "RW"),
    "READOUT_LIMIT": (0x38, "RW"),
    "NUM_LOGICALS": (0x3C, "RW"),
    "NUM_QUBITS": (0x40, "RW"),
    "X_GENERATORS": (0x44, "RW"),
    "Z_GENERATORS": (0x48, "RW"),
    "BP_BEATS": (0x4C, "RW"),
    "ROUNDS": (0x50, "RO"),
    "OVERRUNS": (0x54, "RO"),
    "DEADLINE_STOPS": (0x58, "RO"),
    "FRAMING_ERRORS": (0x5C, "RO"),
    "NO_CODE_ROUNDS": (0x60, "RO"),
    "READOUTS": (0x64, "RO"),
    "READOUT_LIMIT_STOPS": (0x68, "RO"),
    "ERRORS": (0x70, "RW1C"),
    "IRQ_ENABLE": (0x74, "RW"),
    "WINDOW": (0x78, "RW"),
    "SOFT": (0x7C, "RW"),
    "LLR_SHADOW0": (0x80, "RW"),
    "LLR_SHADOW1": (0x84, "RW"),
    "LLR_SHADOW2": (0x88, "RW"),
    "LLR_SHADOW3": (0x8C, "RW"),
    "LLR_TABLE0": (0x90, "RO"),
    "LLR_TABLE1": (0x94, "RO"),
    "LLR_TABLE2": (0x98, "RO"),
    "LLR_TABLE3": (0x9C, "RO"),
}

RESET_VALUES = {
    "ID": 0x424F4C01,
    "CONTROL": 0,
    "STATUS": 0,
    "VIOLATION": 0,
    "FLIP_CAP": 1024,
    "DEADLINE": 1000,
    "BP_ITERATIONS": 8,
    "BP_SCALE": 12,
    "BP_PRIOR": 16,
    "BP_RESERVE": 300,
    "READOUT_LIMIT": 8000,
    "NUM_LOGICALS": 0,
    "NUM_QUBITS": 0,
    "X_GENERATORS": 0,
    "Z_GENERATORS": 0,
    "BP_BEATS": 0,
    "ROUNDS": 0,
    "OVERRUNS": 0,
    "DEADLINE_STOPS": 0,
    "FRAMING_ERRORS": 0,
    "NO_CODE_ROUNDS": 0,
    "READOUTS": 0,
    "READOUT_LIMIT_STOPS": 0,
    "ERRORS": 0,
    "IRQ_ENABLE": 0,
    "WINDOW": 1 | 1 << 16,
    "SOFT": 0,
    "LLR_SHADOW0": 0x7F7F7F7F,
    "LLR_SHADOW1": 0x7F7F7F7F,
    "LLR_SHADOW2": 0x7F7F7F7F,
    "LLR_SHADOW3": 0x7F7F7F7F,
    "LLR_TABLE0": 0x7F7F7F7F,
    "LLR_TABLE1": 0x7F7F7F7F,
    "LLR_TABLE2": 0x7F7F7F7F,
    "LLR_TABLE3": 0x7F7F7F7F,
}

CONTROL_BITS = {
    "LOAD_REQUEST": 0,
    "LOAD_COMMIT": 1,
    "FRAME_CLEAR": 2,
    "COUNTER_CLEAR": 3,
    "LLR_APPLY": 4,
}

STATUS_BITS = {
    "LOAD_PENDING": 0,
    "CLEAR_BUSY": 1,
    "LOAD_MODE": 2,
    "CODE_VALID": 3,
    "FRAME_CLEAR_BUSY": 4,
    "COMMIT_REFUSED": 5,
    "IDLE": 6,
    "UNWRITTEN": 7,
    "BAD_GEOMETRY": 8,
    "VIOLATION": 9,
}

ERROR_BITS = {
    "OVERRUN": 0,
    "FRAMING": 1,
    "VIOLATION": 2,
    "COMMIT_REFUSED": 3,
    "DEADLINE": 4,
    "NO_CODE": 5,
    "BP_FAULT": 6,
    "READOUT_DONE": 7,
    "READOUT_LIMIT": 8,
}

# WINDOW fields: the pending value in bits 1:0, the effective W in 17:16
WINDOW_PENDING_SHIFT = 0
WINDOW_EFFECTIVE_SHIFT = 16
WINDOW_FIELD_MASK = 3
WINDOW_VALUES = (1, 2)
FEATURES_WINDOW_BIT = 2
FEATURES_SOFT_BIT = 3

# LLR table: 16 entries of 7 bits, four to a register, entry 4r+j in bits
# 8j+6:8j of register r
LLR_CLASSES = 16
LLR_ENTRY_BITS = 7
LLR_ENTRY_MASK = (1 << LLR_ENTRY_BITS) - 1
LLR_RESET = 127
LLR_ENTRIES_PER_REGISTER = 4
LLR_REGISTERS = LLR_CLASSES // LLR_ENTRIES_PER_REGISTER

# Per-round parameters and their register fields (name: register, width)
ROUND_PARAMETERS = {
    "flip_cap": ("FLIP_CAP", 11),
    "deadline": ("DEADLINE", 16),
    "bp_iterations": ("BP_ITERATIONS", 5),
    "bp_scale": ("BP_SCALE", 4),
    "bp_prior": ("BP_PRIOR", 7),
    "bp_reserve": ("BP_RESERVE", 16),
    "readout_limit": ("READOUT_LIMIT", 16),
}

TABLE_WORDS = {0: 11, 1: 5, 2: 3}

# BP schedule lengths, X lane in bits 8:0 and Z lane in bits 24:16. Kept out
# of REGISTERS while the register tests still list the address as unmapped.
BP_BEATS_ADDRESS = 0x4C
EXTENDED_TABLE = 3
EXTENDED_SUBS = {0: "BP placement", 1: "BP schedule", 2: "logical masks", 3: "reserved"}

SUB_LOGICAL = 2
LOGICAL_WORD_BITS = 64
LOGICAL_WORDS = 4
MASK_RUN_WORDS = 64


def default_parameters():
    return {
        "flip_cap": RESET_VALUES["FLIP_CAP"],
        "deadline": RESET_VALUES["DEADLINE"],
        "bp_iterations": RESET_VALUES["BP_ITERATIONS"],
        "bp_scale": RESET_VALUES["BP_SCALE"],
        "bp_prior": RESET_VALUES["BP_PRIOR"],
        "bp_reserve": RESET_VALUES["BP_RESERVE"],
        "readout_limit": RESET_VALUES["READOUT_LIMIT"],
    }


def reset_llr_table():
    return [LLR_RESET] * LLR_CLASSES


def pack_llr_words(table):
    if len(table) != LLR_CLASSES:
        raise ValueError(f"LLR table of {len(table)} entries, expected {LLR_CLASSES}")
    return [sum((int(table[4 * register + j]) & 0xFF) << 8 * j for j in range(LLR_ENTRIES_PER_REGISTER))
            for register in range(LLR_REGISTERS)]


def unpack_llr_words(words):
    return [(int(words[entry // 4]) >> 8 * (entry % 4)) & LLR_ENTRY_MASK for entry in range(LLR_CLASSES)]


def table_address(lane, table, entry, word=0):
    shift = {0: 7, 1: 6, 2: 5}[table]
    return (lane << 20) | (table << 18) | (entry << shift) | (word << 3)


def extended_address(lane, sub, entry):
    return (lane << 20) | (EXTENDED_TABLE << 18) | (sub << 16) | (entry << 3)


def split_table_address(address):
    # The extended table returns its sub-table in place of the word
    lane = (address >> 20) & 1
    table = (address >> 18) & 3
    if table == EXTENDED_TABLE:
        return lane, table, (address & 0xFFFF) >> 3, (address >> 16) & 3
    shift = {0: 7, 1: 6, 2: 5}[table]
    entry = (address & 0x3FFFF) >> shift
    word = (address >> 3) & ((1 << (shift - 3)) - 1)
    return lane, table, entry, word


def logical_mask_address(lane, qubit, word):
    return extended_address(lane, SUB_LOGICAL, qubit * LOGICAL_WORDS + word)


def logical_operators(code):
    # Each lane's parities are those of the operators of the other type:
    # the X lane reports the Z logical operators, a basis of ker(HX) modulo
    # rowspace(HZ), and the Z lane the X logical operators
    return gf2.logical_operators(code)


def mask_words(operators):
    # Word w of qubit q holds operators 64w to 64w+63 that contain q
    operators = np.asarray(operators, dtype=np.uint8) & 1
    count, n = operators.shape
    words = -(-count // LOGICAL_WORD_BITS)
    padded = np.zeros((words * LOGICAL_WORD_BITS, n), dtype=np.uint8)
    padded[:count] = operators
    packed = np.packbits(padded.T.reshape(n, words, LOGICAL_WORD_BITS), axis=2, bitorder="little")
    return [[int.from_bytes(packed[q, w].tobytes(), "little") for w in range(words)] for q in range(n)]


def logical_mask_writes(operators, lane, skip_zero=False):
    # Runs of consecutive entries, one word per entry. With skip_zero the
    # zero words are left to the load clear.
    entries = []
    for qubit, words in enumerate(mask_words(operators)):
        for word, value in enumerate(words):
            if value or not skip_zero:
                entries.append((logical_mask_address(lane, qubit, word), value))
    writes = []
    for address, value in entries:
        if writes and address == writes[-1][0] + 8 * len(writes[-1][1]) and len(writes[-1][1]) < MASK_RUN_WORDS:
            writes[-1][1].append(value)
        else:
            writes.append((address, [value]))
    return writes


class DriverError(AssertionError):
    pass


class HostDriver:
    def __init__(self, dut, clock, lite, tables_port, log, seed=5):
        self.dut = dut
        self.clock = clock
        self.lite = lite
        self.tables_port = tables_port
        self.log = log
        self.rng = random.Random(seed)
        self.parameters = default_parameters()
        self.features = None
        self.size = None
        self.llr_shadow = reset_llr_table()

    # Reset

    async def reset(self, cycles=10):
        self.lite.idle()
        self.tables_port.idle()
        self.dut.rst_n.value = 0
        await self.clock.wait(cycles)
        self.dut.rst_n.value = 1
        self.parameters = default_parameters()
        self.llr_shadow = reset_llr_table()

    # Register access by name

    @staticmethod
    def address_of(name):
        return REGISTERS[name][0]

    async def read(self, name, expect_response=RESP_OKAY):
        address = self.address_of(name)
        data, response = await self.lite.read(address)
        if expect_response is not None and response != expect_response:
            raise DriverError(f"read {name} answered {response}, expected {expect_response}")
        return data

    async def write(self, name, value, strobe=0xF, expect_response=RESP_OKAY):
        address = self.address_of(name)
        response = await self.lite.write(address, value, strobe)
        if expect_response is not None and response != expect_response:
            raise DriverError(f"write {name} answered {response}, expected {expect_response}")
        return response

    async def command(self, *names):
        value = 0
        for name in names:
            value |= 1 << CONTROL_BITS[name]
        await self.write("CONTROL", value)

    async def status(self):
        value = await self.read("STATUS")
        return {name: (value >> bit) & 1 for name, bit in STATUS_BITS.items()}

    async def wait_status(self, name, level=1, timeout_cycles=20000):
        start = self.clock.cycle()
        while True:
            value = await self.read("STATUS")
            if (value >> STATUS_BITS[name]) & 1 == level:
                return value
            if self.clock.cycle() - start > timeout_cycles:
                raise DriverError(
                    f"STATUS.{name} not {level} after {timeout_cycles} cycles (STATUS 0x{value:03x})"
                )
            await self.clock.wait(4)

    async def read_build(self):
        features = await self.read("FEATURES")
        size = await self.read("SIZE")
        self.features = {
            "bp": features & 1,
            "readout": (features >> 1) & 1,
            "window": (features >> FEATURES_WINDOW_BIT) & 1,
            "soft": (features >> FEATURES_SOFT_BIT) & 1,
            "engines": (features >> 4) & 7,
            "guard": (features >> 8) & 0xFF,
            "max_logicals": (features >> 16) & 0x1FF,
        }
        self.size = {"max_qubits": size & 0xFFF, "max_gens": (size >> 16) & 0xFFF}
        return self.features, self.size

    # Window register

    @staticmethod
    def window_fields(value):
        return {
            "pending": (value >> WINDOW_PENDING_SHIFT) & WINDOW_FIELD_MASK,
            "effective": (value >> WINDOW_EFFECTIVE_SHIFT) & WINDOW_FIELD_MASK,
        }

    async def read_window(self):
        value = await self.read("WINDOW")
        fields = self.window_fields(value)
        if value & ~(WINDOW_FIELD_MASK << WINDOW_PENDING_SHIFT | WINDOW_FIELD_MASK << WINDOW_EFFECTIVE_SHIFT):
            raise DriverError(f"WINDOW reads 0x{value:08x}, with bits set outside its two fields")
        return fields

    # Per-round parameters

    async def set_parameters(self, **values):
        for key, value in values.items():
            register, width = ROUND_PARAMETERS[key]
            await self.write(register, value)
            stored = value & ((1 << width) - 1)
            if key == "bp_iterations":
                stored = min(stored, 16)
            self.parameters[key] = stored

    def snapshot_parameters(self):
        return dict(self.parameters)

    # Soft mode and the LLR table. Frames take SOFT and the active table
    # as round parameters, "soft" and "llr_table" in the parameter dict.

    async def set_soft(self, value, strobe=0xF, expect_response=RESP_OKAY):
        response = await self.write("SOFT", value, strobe, expect_response)
        if strobe & 1 and response == RESP_OKAY:
            self.parameters["soft"] = value & 1
        return response

    async def write_llr_shadow(self, table, strobes=None):
        # strobes gives one byte strobe per register, default all four bytes
        words = pack_llr_words(table)
        for register, word in enumerate(words):
            strobe = 0xF if strobes is None else strobes[register]
            await self.write(f"LLR_SHADOW{register}", word, strobe)
            for j in range(LLR_ENTRIES_PER_REGISTER):
                if strobe >> j & 1:
                    self.llr_shadow[4 * register + j] = int(table[4 * register + j]) & LLR_ENTRY_MASK

    async def apply_llr(self, *names):
        # Copy the shadow into the active table, with any other CONTROL bits
        await self.command("LLR_APPLY", *names)
        self.parameters["llr_table"] = list(self.llr_shadow)

    async def set_llr_table(self, table):
        await self.write_llr_shadow(table)
        await self.apply_llr()

    async def read_llr(self, prefix="LLR_TABLE"):
        return unpack_llr_words([await self.read(f"{prefix}{register}") for register in range(LLR_REGISTERS)])

    # Code load

    def shuffled_entries(self, writes):
        entries = list(writes)
        self.rng.shuffle(entries)
        return entries

    def entry_bursts(self, address, words, max_burst):
        # Split an entry into bursts of random length, sent back to back so
        # that no other word lands between them
        bursts = []
        offset = 0
        while offset < len(words):
            length = min(self.rng.randint(1, max_burst), len(words) - offset)
            bursts.append((address + 8 * offset, words[offset : offset + length]))
            offset += length
        return bursts

    async def write_entries(self, entries, max_burst=16, progress_every=0):
        # Hand the bursts of up to 256 entries to the port in one call
        group = 256
        for first in range(0, len(entries), group):
            bursts = []
            for address, words in entries[first : first + group]:
                bursts.extend(self.entry_bursts(address, words, max_burst))
            results = await self.tables_port.write_bursts(bursts)
            for (address, _), result in zip(bursts, results):
                if result.response != RESP_OKAY:
                    lane, table, entry, word = split_table_address(address)
                    raise DriverError(
                        f"table write lane {lane} table {table} entry {entry} word {word}"
                        f" answered {result.response}"
                    )
            done = min(first + group, len(entries))
            if progress_every and done // progress_every > first // progress_every:
                self.log.info("table load: %d of %d entries", done, len(entries))

    async def write_entry(self, address, words, max_burst):
        await self.write_entries([(address, words)], max_burst)

    async def request_load(self, timeout_cycles=200000):
        await self.command("LOAD_REQUEST")
        await self.wait_status("LOAD_MODE", 1, timeout_cycles)

    async def write_geometry(self, num_qubits, x_generators, z_generators, bp_beats=None, num_logicals=None):
        await self.write("NUM_QUBITS", num_qubits)
        await self.write("X_GENERATORS", x_generators)
        await self.write("Z_GENERATORS", z_generators)
        if num_logicals is not None:
            await self.write("NUM_LOGICALS", num_logicals)
        if bp_beats is not None:
            response = await self.lite.write(BP_BEATS_ADDRESS, int(bp_beats[0]) | int(bp_beats[1]) << 16, 0xF)
            if response != RESP_OKAY:
                raise DriverError(f"write BP_BEATS answered {response}")

    async def commit_load(self, expect_valid=True):
        await self.command("LOAD_COMMIT")
        for _ in range(1000):
            status = await self.status()
            if status["CODE_VALID"] or status["COMMIT_REFUSED"]:
                break
            await self.clock.wait(2)
        else:
            raise DriverError("LOAD_COMMIT neither accepted nor refused")
        if expect_valid and not status["CODE_VALID"]:
            violation = await self.read("VIOLATION")
            raise DriverError(f"code commit refused: STATUS {status}, VIOLATION 0x{violation:08x}")
        if expect_valid and status["LOAD_MODE"]:
            raise DriverError("LOAD_MODE still set after an accepted commit")
        return status

    async def load_code(self, num_qubits, x_generators, z_generators, writes, max_burst=16, bp_beats=None,
                        num_logicals=None):
        start = self.clock.cycle()
        await self.request_load()
        await self.write_geometry(num_qubits, x_generators, z_generators, bp_beats, num_logicals)
        entries = self.shuffled_entries(writes)
        await self.write_entries(entries, max_burst, progress_every=2000)
        status = await self.commit_load()
        violation = await self.read("VIOLATION")
        if violation != 0:
            raise DriverError(f"VIOLATION 0x{violation:08x} after a clean load")
        self.log.info(
            "code loaded: n=%d mX=%d mZ=%d, BP beats %s, %s logical operators, %d entries in %d cycles",
            num_qubits,
            x_generators,
            z_generators,
            "none" if bp_beats is None else f"X {bp_beats[0]} Z {bp_beats[1]}",
            "no" if num_logicals is None else num_logicals,
            len(entries),
            self.clock.cycle() - start,
        )
        return status
