"""Value and basis PE unit tests against the bit-exact model."""

import collections
import math
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from um_model import fp, pe  # noqa: E402

L_PE = 30
QUAD_STAGE = 2
ROT_STAGE = 4
LOCK_LAG = 1
NUM_VPE = 16
NUM_BPE = 16
ITERS = 20
DIR_W = 21
ROT_MASK = (1 << ITERS) - 1
WORD_MASK = (1 << 27) - 1

OP_CODE = {'NOP': 0, 'CVEC': 1, 'CROT': 2, 'CROTA': 3, 'HLOG': 4, 'HGM': 5,
           'HEXP': 6, 'PRE': 7, 'COPY': 8, 'SCALE3': 9, 'SCALE5': 10, 'SCALE7': 11,
           'CROTZ': 12}
SCALE_ORDER = {'SCALE3': 3, 'SCALE5': 5, 'SCALE7': 7}
ROTATIONS = ('CROT', 'CROTZ')
DSRC_LOCK = 0
DSRC_STORE = 1

VIN_W = 114
VOUT_W = 103
BIN_W = 83
BOUT_W = 55

# Ops whose directions the model gives and lockstep rotations may follow
SOURCE_OPS = ('CVEC', 'CROTA')


def is_source(op):
    """A direction source: vectoring, rotation by angle or stored replay."""
    return op is not None and (op.op in SOURCE_OPS or (op.op in ROTATIONS and not op.lock))


def is_follower(op):
    """A lockstep rotation of a value PE."""
    return op is not None and op.op in ROTATIONS and op.lock


@dataclass
class VOp:
    op: str
    x: int = 0
    y: int = 0
    z: int = 0
    dir: int = 0
    lock: bool = False
    src: int = 0
    mirror: bool = False
    half: bool = False


@dataclass
class BOp:
    x: int = 0
    y: int = 0
    dir: int = 0
    lock: bool = False
    src: int = 0
    mirror: bool = False
    zpass: bool = False


def pack_vop(op):
    dsrc = DSRC_LOCK if is_follower(op) else DSRC_STORE
    value = 1 << 113
    value |= OP_CODE[op.op] << 109
    value |= dsrc << 108
    value |= (op.src & 0xF) << 104
    value |= int(op.mirror) << 103
    value |= int(op.half) << 102
    value |= (op.x & WORD_MASK) << 75
    value |= (op.y & WORD_MASK) << 48
    value |= (op.z & WORD_MASK) << 21
    value |= op.dir & ((1 << DIR_W) - 1)
    return value


def pack_bop(op):
    dsrc = DSRC_LOCK if op.lock else DSRC_STORE
    value = 1 << 82
    value |= dsrc << 81
    value |= (op.src & 0xF) << 77
    value |= int(op.mirror) << 76
    value |= int(op.zpass) << 75
    value |= (op.x & WORD_MASK) << 48
    value |= (op.y & WORD_MASK) << 21
    value |= op.dir & ((1 << DIR_W) - 1)
    return value


class Bits:
    """A sampled bus whose fields may hold X or Z where nothing is valid."""

    def __init__(self, handle):
        self.text = str(handle.value)
        self.width = len(self.text)

    def get(self, lsb, width):
        """Field value, or None when any bit of it is not 0 or 1."""
        part = self.text[self.width - lsb - width:self.width - lsb]
        if any(c not in '01' for c in part):
            return None
        return int(part, 2)


def hexes(values):
    return tuple("X" if v is None else hex(v) for v in values)


def mirrored(word, mirror):
    return word ^ ROT_MASK if mirror else word


# Operand generators

def word(rng, exp_lo=117, exp_hi=137, sign=None):
    if sign is None:
        sign = rng.getrandbits(1)
    return fp.pack(sign, rng.randint(exp_lo, exp_hi), rng.getrandbits(18))


def operand(rng):
    """A general operand: mostly near one, sometimes zero or far off."""
    pick = rng.random()
    if pick < 0.06:
        return 0
    if pick < 0.12:
        return word(rng, 1, 255)
    return word(rng)


def pair(rng):
    """Two operands with exponent gaps up to and past the alignment width."""
    x = operand(rng)
    y = operand(rng)
    if rng.random() < 0.25 and x and y:
        gap = rng.randint(0, 30)
        sign, exponent, fraction = fp.unpack(x)
        if exponent - gap >= 1:
            y = fp.pack(fp.unpack(y)[0], exponent - gap, fp.unpack(y)[2])
    if rng.random() < 0.5:
        x, y = y, x
    return x, y


def quadrant_pair(rng, quadrant):
    """x, y with signs of the given quadrant (0 to 3)."""
    x = word(rng, 120, 130, sign=1 if quadrant in (1, 2) else 0)
    y = word(rng, 120, 130, sign=1 if quadrant in (2, 3) else 0)
    return x, y


def angle_word(rng):
    pick = rng.random()
    if pick < 0.7:
        return fp.from_float(rng.uniform(-4.8, 4.8))
    if pick < 0.8:
        edge = rng.choice([math.pi / 2, -math.pi / 2, math.pi, -math.pi])
        return fp.from_float(edge * (1 + rng.uniform(-1e-5, 1e-5)))
    if pick < 0.85:
        # Wrapped magnitudes of exactly 2^25 and neighbours
        return fp.pack(rng.getrandbits(1), rng.randint(130, 133), rng.choice([0, 1, 0x3FFFF]))
    if pick < 0.9:
        return word(rng, 130, 140)
    return word(rng, 1, 255)


def log_operand(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return word(rng, 1, 255, sign=1)
    if pick < 0.4:
        return word(rng, 1, 255, sign=0)
    return word(rng, 110, 144, sign=0)


def mean_operands(rng):
    pick = rng.random()
    if pick < 0.1:
        return operand(rng), operand(rng)
    if pick < 0.3:
        return word(rng, 1, 255, sign=0), word(rng, 1, 255, sign=0)
    return word(rng, 100, 150, sign=0), word(rng, 100, 150, sign=0)


def exp_operand(rng):
    pick = rng.random()
    if pick < 0.5:
        return fp.from_float(rng.uniform(-90.0, 90.0))
    if pick < 0.6:
        return fp.from_float(rng.uniform(-0.07, 0.07))
    if pick < 0.7:
        return fp.from_float(rng.choice([-1, 1]) * rng.uniform(87.0, 89.5))
    if pick < 0.75:
        return 0
    if pick < 0.85:
        # Saturation and exact-conversion boundaries
        return fp.pack(rng.getrandbits(1), rng.choice([122, 123, 135, 136, 137]),
                       rng.choice([0, 1, 0x3FFFF, rng.getrandbits(18)]))
    return word(rng, 1, 255)


def copy_operand(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        # Zero exponent with other bits set, copied as it is
        return rng.getrandbits(27) & ~(0xFF << 18)
    return word(rng, 1, 255)


def zero_pair(rng):
    """Two zero operands, some with a sign or fraction bits set."""
    def zero():
        return rng.choice([0, 1 << 26, rng.getrandbits(27) & ~(0xFF << 18)])
    return zero(), zero()


def stored_word(rng):
    """A stored direction word, often the zero word or one bit from it."""
    pick = rng.random()
    if pick < 0.3:
        return pe.DIR_MASK
    if pick < 0.4:
        return 0
    if pick < 0.5:
        return pe.DIR_MASK ^ (1 << rng.randrange(DIR_W))
    return rng.getrandbits(DIR_W)


def scale_pair(rng):
    """SCALE operands: general pairs, zeros, opposite values and exponent ends."""
    pick = rng.random()
    if pick < 0.4:
        return pair(rng)
    if pick < 0.5:
        return zero_pair(rng)
    if pick < 0.65:
        # Equal magnitudes of opposite sign, or nearly so
        x = word(rng, 1, 255)
        sign, exponent, fraction = fp.unpack(x)
        if rng.random() < 0.5:
            fraction = (fraction + rng.choice([-1, 1])) & fp.FRAC_MASK
        return x, fp.pack(sign ^ 1, exponent, fraction)
    if pick < 0.85:
        ends = (1, 2, 3, 253, 254, 255)
        return (fp.pack(rng.getrandbits(1), rng.choice(ends), rng.choice([0, fp.FRAC_MASK])),
                fp.pack(rng.getrandbits(1), rng.choice(ends), rng.getrandbits(18)))
    # One operand next to zero or shifted out
    x = word(rng, 20, 255)
    exponent = fp.unpack(x)[1] - rng.choice([0, 1, 22, 23, 24, 25, 40])
    y = fp.pack(rng.getrandbits(1), max(exponent, 0), rng.getrandbits(18)) if exponent > 0 else 0
    return (x, y) if rng.random() < 0.5 else (y, x)


# Model of one issue cycle

class Step:
    """Operations of one cycle and the values the model expects for them."""

    def __init__(self, vops, bops):
        self.vops = vops
        self.bops = bops
        self.v_expect = [None] * NUM_VPE
        self.b_expect = [None] * NUM_BPE
        self.applied = [None] * NUM_VPE
        self._evaluate()

    def _evaluate(self):
        # Direction sources first, then lockstep rotations
        for p, op in enumerate(self.vops):
            if op is None or is_follower(op):
                continue
            if op.op == 'NOP':
                result = pe.ZERO_RESULT
                self.applied[p] = 0
            elif op.op == 'CROT':
                result = pe.vpe('CROT', op.x, op.y, dir_word=op.dir, mirror=op.mirror)
                self.applied[p] = mirrored(op.dir, op.mirror)
            elif op.op == 'CROTZ':
                result = pe.crotz(op.x, op.y, op.dir, op.mirror)
                self.applied[p] = mirrored(op.dir, op.mirror)
            elif op.op in SCALE_ORDER:
                result = pe.scale(op.x, op.y, SCALE_ORDER[op.op])
                self.applied[p] = 0
            else:
                result = pe.vpe(op.op, op.x, op.y, z=op.z, half=op.half)
                if op.op in SOURCE_OPS:
                    self.applied[p] = result.dir
                elif op.op in ('PRE', 'COPY', 'NOP'):
                    self.applied[p] = 0
            self.v_expect[p] = result
        for p, op in enumerate(self.vops):
            if not is_follower(op):
                continue
            source = self.applied[op.src]
            if op.op == 'CROTZ':
                self.v_expect[p] = pe.crotz(op.x, op.y, source, op.mirror)
            else:
                self.v_expect[p] = pe.vpe('CROT', op.x, op.y, dir_word=source, mirror=op.mirror)
            self.applied[p] = mirrored(source, op.mirror)
        for p, op in enumerate(self.bops):
            if op is None:
                continue
            if op.lock:
                assert is_source(self.vops[op.src]), "basis follower without a source"
            source = self.applied[op.src] if op.lock else op.dir
            if op.zpass:
                result = pe.crotz(op.x, op.y, source, op.mirror)
                self.b_expect[p] = (result.x, result.y)
            else:
                self.b_expect[p] = pe.bpe(op.x, op.y, source, op.mirror)

    def source_word(self, op):
        """Direction word that a rotation compares with the zero word, or None."""
        if isinstance(op, BOp) or op.op in ROTATIONS:
            return self.applied[op.src] if op.lock else op.dir
        return None


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.cycle = 0
        self.pending = collections.defaultdict(list)
        self.dir_expect = collections.defaultdict(dict)
        self.zero_expect = collections.defaultdict(dict)
        self.passed = collections.Counter()
        self.failed = collections.Counter()
        self.events = collections.Counter()
        self.failures = []
        self.issued = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        self.dut.vpe_in_i.value = 0
        self.dut.bpe_in_i.value = 0
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 3)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await ClockCycles(self.dut.clk_i, 2)

    def _record(self, key, ok, text):
        if ok:
            self.passed[key] += 1
        else:
            self.failed[key] += 1
            if len(self.failures) < 40:
                self.failures.append(text)
                self.dut._log.error(text)

    def _check_outputs(self):
        vout = Bits(self.dut.vpe_out_o)
        bout = Bits(self.dut.bpe_out_o)
        expected = self.pending.pop(self.cycle, [])
        v_valid = {p for p in range(NUM_VPE) if vout.get(p * VOUT_W + 102, 1) != 0}
        b_valid = {p for p in range(NUM_BPE) if bout.get(p * BOUT_W + 54, 1) != 0}
        v_expected = set()
        b_expected = set()
        for kind, p, op, result in expected:
            self._count_events(kind, op, result)
            if kind == 'v':
                v_expected.add(p)
                base = p * VOUT_W
                seen = (vout.get(base + 75, 27), vout.get(base + 48, 27),
                        vout.get(base + 21, 27), vout.get(base, 21))
                want = (result.x, result.y, result.z, result.dir)
                key = op.op + ('-lock' if is_follower(op) else '')
                self._record(key, seen == want,
                             f"cycle {self.cycle} VPE {p} {op}: expected "
                             f"{hexes(want)} seen {hexes(seen)}")
            else:
                b_expected.add(p)
                base = p * BOUT_W
                seen = (bout.get(base + 27, 27), bout.get(base, 27))
                key = ('BPE-lock' if op.lock else 'BPE-store') + ('-z' if op.zpass else '')
                self._record(key, seen == tuple(result),
                             f"cycle {self.cycle} BPE {p} {op}: expected "
                             f"{hexes(result)} seen {hexes(seen)}")
        self._record('valid', v_valid == v_expected and b_valid == b_expected,
                     f"cycle {self.cycle}: valid VPE {sorted(v_valid)} BPE {sorted(b_valid)}, "
                     f"expected {sorted(v_expected)} and {sorted(b_expected)}")

    def _count_events(self, kind, op, result):
        """Tally the corner cases a run reached, for the log."""
        outputs = (result.x, result.y, result.z) if kind == 'v' else tuple(result)
        for value in outputs:
            if fp.unpack(value)[1] == 255 and fp.unpack(value)[2] == fp.FRAC_MASK:
                self.events['saturated result'] += 1
        if kind == 'b':
            return
        name = op.op
        if name in ('CVEC', 'CROTA') and result.dir >> 20:
            self.events[f'{name} quadrant step'] += 1
        if name == 'CVEC' and fp.unpack(op.x)[1] == 0 and fp.unpack(op.y)[1] == 0:
            self.events['CVEC both zero'] += 1
        if name == 'CROTA' and fp.unpack(op.z)[1] >= 130:
            self.events['CROTA wrapped angle'] += 1
        if name == 'HEXP':
            exponent = fp.unpack(op.x)[1]
            if exponent >= 136:
                self.events['HEXP saturated argument'] += 1
            elif exponent >= 123:
                self.events['HEXP exact argument'] += 1
            if result.x == 0:
                self.events['HEXP flushed'] += 1
        if name == 'HGM' and result.x and (fp.unpack(op.x)[1] + fp.unpack(op.y)[1]) % 2:
            self.events['HGM odd exponent sum'] += 1
        if name in ('HGM', 'HLOG') and result.x == 0 and result.z == 0:
            self.events[f'{name} not positive'] += 1
        if name == 'PRE' and op.half:
            self.events['PRE halved'] += 1
        if name == 'COPY' and fp.unpack(op.x)[1] == 0 and op.x:
            self.events['COPY raw zero exponent'] += 1
        if name in SCALE_ORDER:
            exp_x, exp_y = fp.unpack(op.x)[1], fp.unpack(op.y)[1]
            if exp_x == 0 and exp_y == 0:
                self.events[f'{name} zero pair'] += 1
            elif result.x == 0:
                self.events[f'{name} cancelled'] += 1
            elif abs(exp_x - exp_y) >= 24:
                self.events[f'{name} operand shifted out'] += 1
            if fp.unpack(result.x)[1] in (1, 255) or max(exp_x, exp_y) in (1, 255):
                self.events[f'{name} exponent end'] += 1

    def _check_directions(self):
        zero_bus = Bits(self.dut.vpe_zero_o)
        zero_expected = self.zero_expect.pop(self.cycle, {})
        for p in range(NUM_VPE):
            want = zero_expected.get(p, 0)
            if want is None:
                continue
            seen = zero_bus.get(p, 1)
            self._record('zero-bus', seen == want,
                         f"cycle {self.cycle} zero_o[{p}]: expected {want} seen {seen}")
        bus = Bits(self.dut.vpe_dir_o)
        expected = self.dir_expect.pop(self.cycle, {})
        for p in range(NUM_VPE):
            want, mask = expected.get(p, (0, (1 << DIR_W) - 1))
            seen = bus.get(p * DIR_W, DIR_W)
            ok = seen is not None and (seen & mask) == (want & mask)
            shown = "X" if seen is None else f"{seen & mask:06x}"
            self._record('dir-bus', ok,
                         f"cycle {self.cycle} dir_o[{p}]: expected {want & mask:06x} "
                         f"mask {mask:06x} seen {shown}")

    def _expect_directions(self, step):
        """Expect each source's bits on the bus one lag after its stage."""
        quad_cycle = self.cycle + QUAD_STAGE + LOCK_LAG
        for p, op in enumerate(step.vops):
            if op is None:
                continue
            word = step.applied[p]
            if is_follower(op):
                # Followers publish bits the bus does not define
                word = None
            self.zero_expect[quad_cycle][p] = None if word is None else int(word == pe.DIR_MASK)
            full = (1 << DIR_W) - 1
            quad = self.dir_expect[quad_cycle].setdefault(p, (0, full))
            if word is None:
                self.dir_expect[quad_cycle][p] = (quad[0], quad[1] & ~(1 << ITERS))
            else:
                self.dir_expect[quad_cycle][p] = (quad[0] | (word & (1 << ITERS)), quad[1])
            for i in range(ITERS):
                at = self.cycle + ROT_STAGE + LOCK_LAG + i
                entry = self.dir_expect[at].setdefault(p, (0, full))
                if word is None:
                    self.dir_expect[at][p] = (entry[0], entry[1] & ~(1 << i))
                else:
                    self.dir_expect[at][p] = (entry[0] | (word & (1 << i)), entry[1])

    def _count_lockstep(self, step):
        """Tally followers by kind, mirror and the source's quadrant bit, and zero passes."""
        followers = [('value', op) for op in step.vops if is_follower(op)]
        followers += [('basis', op) for op in step.bops if op is not None and op.lock]
        for kind, op in followers:
            quad = 'quadrant' if step.applied[op.src] >> ITERS else 'no quadrant'
            mirror = 'mirrored' if op.mirror else 'plain'
            self.events[f'{kind} follower, {quad}, {mirror}'] += 1
        rotations = [('value', op) for op in step.vops if op is not None and op.op == 'CROTZ']
        rotations += [('basis', op) for op in step.bops if op is not None and op.zpass]
        for kind, op in rotations:
            word = step.source_word(op)
            passed = 'pass' if word == pe.DIR_MASK else 'rotate'
            mirror = 'mirrored' if op.mirror else 'plain'
            if not op.lock:
                self.events[f'{kind} CROTZ stored, {passed}, {mirror}'] += 1
                continue
            source = step.vops[op.src]
            if source.op == 'CVEC':
                both_zero = fp.unpack(source.x)[1] == 0 and fp.unpack(source.y)[1] == 0
                origin = 'zero CVEC' if both_zero else 'CVEC'
            else:
                origin = 'stored word' if source.op in ROTATIONS else source.op
            self.events[f'{kind} CROTZ follower of {origin}, {passed}'] += 1

    async def run(self, steps, idle_after=L_PE + 2):
        """Issue one step a cycle (None for an idle cycle) and check every cycle."""
        queue = list(steps) + [None] * idle_after
        for index, step in enumerate(queue):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self._check_outputs()
            self._check_directions()
            vin = 0
            bin_ = 0
            if step is not None:
                for p, op in enumerate(step.vops):
                    if op is not None:
                        vin |= pack_vop(op) << (p * VIN_W)
                        self.pending[self.cycle + L_PE].append(('v', p, op, step.v_expect[p]))
                for p, op in enumerate(step.bops):
                    if op is not None:
                        bin_ |= pack_bop(op) << (p * BIN_W)
                        self.pending[self.cycle + L_PE].append(('b', p, op, step.b_expect[p]))
                self._expect_directions(step)
                self._count_lockstep(step)
                self.issued += 1
            self.dut.vpe_in_i.value = vin
            self.dut.bpe_in_i.value = bin_
            if index and index % 200 == 0:
                self.dut._log.info(f"{self.name}: {index} of {len(queue)} cycles, "
                                   f"{sum(self.failed.values())} mismatches")

    def finish(self):
        keys = sorted(set(self.passed) | set(self.failed))
        for key in keys:
            self.dut._log.info(f"{self.name}: {key:10s} {self.passed[key]:6d} passed "
                               f"{self.failed[key]:4d} failed")
        for key in sorted(self.events):
            self.dut._log.info(f"{self.name}: reached {key}: {self.events[key]}")
        total = sum(self.failed.values())
        assert total == 0, f"{total} mismatches, first: {self.failures[:3]}"


# Step builders

def lock_group(rng, vops, bops, source, free_v, free_b):
    """Lockstep rotations on free PEs that follow a direction source."""
    for p in free_v:
        x, y = pair(rng)
        vops[p] = VOp('CROT', x, y, lock=True, src=source, mirror=rng.random() < 0.5)
    for p in free_b:
        x, y = pair(rng)
        bops[p] = BOp(x, y, lock=True, src=source, mirror=rng.random() < 0.5)


def single_op_step(rng, op_name, make):
    vops = [None] * NUM_VPE
    for p in range(NUM_VPE):
        vops[p] = make(rng, p)
    return Step(vops, [None] * NUM_BPE)


def random_step(rng):
    """Any mix of value and basis work, with lockstep groups."""
    vops = [None] * NUM_VPE
    bops = [None] * NUM_BPE
    order = list(range(NUM_VPE))
    rng.shuffle(order)
    for p in order:
        if rng.random() < 0.1:
            continue
        name = rng.choice(['CVEC', 'CVEC', 'CROTA', 'CROT', 'CROT', 'CROTZ', 'HLOG', 'HGM',
                           'HEXP', 'PRE', 'COPY', 'NOP', 'SCALE3', 'SCALE5', 'SCALE7'])
        vops[p] = make_vop(rng, name)
    # Choose the lockstep rotations first, then their sources among the rest
    locked = [p for p, op in enumerate(vops)
              if op is not None and op.op in ROTATIONS and rng.random() < 0.5]
    sources = [p for p, op in enumerate(vops)
               if op is not None and p not in locked
               and (op.op in SOURCE_OPS or op.op in ROTATIONS)]
    if sources:
        for p in locked:
            vops[p].lock = True
            vops[p].src = rng.choice(sources)
    followable = [p for p, op in enumerate(vops) if is_source(op)]
    for p in range(NUM_BPE):
        if rng.random() < 0.15:
            continue
        x, y = pair(rng)
        if followable and rng.random() < 0.7:
            bops[p] = BOp(x, y, lock=True, src=rng.choice(followable), mirror=rng.random() < 0.5,
                          zpass=rng.random() < 0.3)
        else:
            bops[p] = BOp(x, y, dir=stored_word(rng), mirror=rng.random() < 0.5,
                          zpass=rng.random() < 0.3)
    return Step(vops, bops)


def make_vop(rng, name):
    if name == 'CVEC':
        if rng.random() < 0.05:
            return VOp('CVEC', *zero_pair(rng))
        x, y = pair(rng) if rng.random() < 0.5 else quadrant_pair(rng, rng.randrange(4))
        return VOp('CVEC', x, y)
    if name == 'CROT':
        x, y = pair(rng)
        return VOp('CROT', x, y, dir=rng.getrandbits(DIR_W), mirror=rng.random() < 0.5)
    if name == 'CROTZ':
        x, y = pair(rng)
        return VOp('CROTZ', x, y, dir=stored_word(rng), mirror=rng.random() < 0.5)
    if name in SCALE_ORDER:
        x, y = scale_pair(rng)
        return VOp(name, x, y, half=rng.random() < 0.5)
    if name == 'CROTA':
        x, y = pair(rng)
        return VOp('CROTA', x, y, z=angle_word(rng))
    if name == 'HLOG':
        return VOp('HLOG', log_operand(rng), operand(rng))
    if name == 'HGM':
        x, y = mean_operands(rng)
        return VOp('HGM', x, y)
    if name == 'HEXP':
        return VOp('HEXP', exp_operand(rng), operand(rng))
    if name == 'PRE':
        x, y = pair(rng)
        return VOp('PRE', x, y, half=rng.random() < 0.5)
    if name == 'COPY':
        return VOp('COPY', copy_operand(rng), copy_operand(rng))
    return VOp('NOP', operand(rng), operand(rng))


async def run_steps(dut, name, steps):
    bench = Bench(dut, name)
    await bench.start()
    dut._log.info(f"{name}: {len(steps)} steps")
    await bench.run(steps)
    bench.finish()


# Tests

@cocotb.test()
async def test_cvec_quadrants(dut):
    """Vectoring in all four quadrants, every cycle, with lockstep rotations."""
    rng = random.Random(101)
    steps = []
    for n in range(160):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        quadrant = n % 4
        x, y = quadrant_pair(rng, quadrant)
        vops[0] = VOp('CVEC', x, y)
        for p in range(1, NUM_VPE):
            vops[p] = VOp('CVEC', *quadrant_pair(rng, rng.randrange(4)))
        lock_group(rng, vops, bops, 0, range(8, NUM_VPE), range(NUM_BPE))
        steps.append(Step(vops, bops))
    await run_steps(dut, "cvec_quadrants", steps)


@cocotb.test()
async def test_cvec_edges(dut):
    """Vectoring on zeros, equal operands and wide exponent gaps."""
    rng = random.Random(102)
    specials = [0, fp.ONE, fp.ONE | (1 << 26), fp.pack(0, 255, 0x3FFFF), fp.pack(1, 1, 0),
                fp.pack(0, 1, 0x3FFFF), fp.pack(1, 140, 0)]
    steps = []
    for _ in range(60):
        vops = [None] * NUM_VPE
        for p in range(NUM_VPE):
            if rng.random() < 0.5:
                x, y = rng.choice(specials), rng.choice(specials)
            else:
                x, y = pair(rng)
            vops[p] = VOp('CVEC', x, y)
        steps.append(Step(vops, [None] * NUM_BPE))
    await run_steps(dut, "cvec_edges", steps)


@cocotb.test()
async def test_lockstep_chains(dut):
    """Several sources a step, value and basis followers, mirrored and not."""
    rng = random.Random(103)
    steps = []
    for _ in range(200):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        sources = rng.sample(range(NUM_VPE), rng.randint(1, 4))
        for s in sources:
            if rng.random() < 0.7:
                vops[s] = VOp('CVEC', *pair(rng))
            else:
                vops[s] = VOp('CROTA', *pair(rng), z=angle_word(rng))
        free = [p for p in range(NUM_VPE) if p not in sources]
        for p in free:
            vops[p] = VOp('CROT', *pair(rng), lock=True, src=rng.choice(sources),
                          mirror=rng.random() < 0.5)
        for p in range(NUM_BPE):
            bops[p] = BOp(*pair(rng), lock=True, src=rng.choice(sources),
                          mirror=rng.random() < 0.5)
        steps.append(Step(vops, bops))
    await run_steps(dut, "lockstep_chains", steps)


@cocotb.test()
async def test_lockstep_lag(dut):
    """Followers at the lag, quadrant flips, and PEs that swap roles every cycle."""
    rng = random.Random(111)
    steps = []
    for n in range(240):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        # Make every fourth PE a source, shifted by one PE each cycle, so a PE
        # runs a lagging rotation right before or after a source op
        sources = [p for p in range(NUM_VPE) if (p + n) % 4 == 0]
        for s in sources:
            pick = rng.random()
            if pick < 0.45:
                vops[s] = VOp('CVEC', *quadrant_pair(rng, rng.randrange(4)))
            elif pick < 0.8:
                # Angles past pi/2 set the quadrant bit
                angle = rng.choice([-1, 1]) * rng.uniform(1.2, 4.6)
                vops[s] = VOp('CROTA', *pair(rng), z=fp.from_float(angle))
            else:
                vops[s] = VOp('CROT', *pair(rng), dir=rng.getrandbits(DIR_W),
                              mirror=rng.random() < 0.5)
        for p in range(NUM_VPE):
            if vops[p] is not None:
                continue
            if rng.random() < 0.2:
                name = rng.choice(['HLOG', 'HGM', 'HEXP', 'PRE'])
                vops[p] = make_vop(rng, name)
            else:
                vops[p] = VOp('CROT', *pair(rng), lock=True, src=rng.choice(sources),
                              mirror=rng.random() < 0.5)
        for p in range(NUM_BPE):
            if rng.random() < 0.15:
                bops[p] = BOp(*pair(rng), dir=rng.getrandbits(DIR_W), mirror=rng.random() < 0.5)
            else:
                bops[p] = BOp(*pair(rng), lock=True, src=rng.choice(sources),
                              mirror=rng.random() < 0.5)
        steps.append(Step(vops, bops))
    bench = Bench(dut, "lockstep_lag")
    await bench.start()
    dut._log.info(f"lockstep_lag: {len(steps)} steps")
    await bench.run(steps)
    bench.finish()
    for kind in ('value', 'basis'):
        for quad in ('quadrant', 'no quadrant'):
            for mirror in ('mirrored', 'plain'):
                key = f'{kind} follower, {quad}, {mirror}'
                assert bench.events[key] > 0, f"lockstep_lag never reached {key}"


@cocotb.test()
async def test_stored_replay(dut):
    """Replay of stored words on value and basis PEs, and stored words as sources."""
    rng = random.Random(104)
    steps = []
    for _ in range(200):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        for p in range(NUM_VPE):
            vops[p] = VOp('CROT', *pair(rng), dir=rng.getrandbits(DIR_W),
                          mirror=rng.random() < 0.5)
        for p in range(NUM_VPE // 2, NUM_VPE):
            if rng.random() < 0.5:
                vops[p] = VOp('CROT', *pair(rng), lock=True, src=rng.randrange(NUM_VPE // 2),
                              mirror=rng.random() < 0.5)
        for p in range(NUM_BPE):
            if rng.random() < 0.5:
                bops[p] = BOp(*pair(rng), dir=rng.getrandbits(DIR_W), mirror=rng.random() < 0.5)
            else:
                stored = [s for s in range(NUM_VPE) if is_source(vops[s])]
                bops[p] = BOp(*pair(rng), lock=True, src=rng.choice(stored),
                              mirror=rng.random() < 0.5)
        steps.append(Step(vops, bops))
    await run_steps(dut, "stored_replay", steps)


@cocotb.test()
async def test_crota(dut):
    """Rotation by angle, reduced angles, wrapped angles, as a direction source."""
    rng = random.Random(105)
    steps = []
    for _ in range(200):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        for p in range(8):
            vops[p] = VOp('CROTA', *pair(rng), z=angle_word(rng))
        for p in range(8, NUM_VPE):
            vops[p] = VOp('CROT', *pair(rng), lock=True, src=rng.randrange(8),
                          mirror=rng.random() < 0.5)
        for p in range(NUM_BPE):
            bops[p] = BOp(*pair(rng), lock=True, src=rng.randrange(8), mirror=rng.random() < 0.5)
        steps.append(Step(vops, bops))
    await run_steps(dut, "crota", steps)


@cocotb.test()
async def test_hyperbolic(dut):
    """HLOG, HGM and HEXP over their ranges and exponent extremes."""
    rng = random.Random(106)
    steps = []
    for n in range(240):
        name = ('HLOG', 'HGM', 'HEXP')[n % 3]
        steps.append(single_op_step(rng, name, lambda r, p, name=name: make_vop(r, name)))
    await run_steps(dut, "hyperbolic", steps)


@cocotb.test()
async def test_pre_copy_nop(dut):
    """Pre-add with and without halving, copy and idle operations."""
    rng = random.Random(107)
    steps = []
    for n in range(200):
        name = ('PRE', 'PRE', 'COPY', 'NOP')[n % 4]
        steps.append(single_op_step(rng, name, lambda r, p, name=name: make_vop(r, name)))
    await run_steps(dut, "pre_copy_nop", steps)


@cocotb.test()
async def test_scale(dut):
    """SCALE with each constant on general, zero, opposite and extreme operands."""
    rng = random.Random(112)
    names = list(SCALE_ORDER)
    steps = []
    for _ in range(240):
        vops = [None] * NUM_VPE
        for p in range(NUM_VPE):
            # Set the halving bit at random, which SCALE ignores
            vops[p] = VOp(rng.choice(names), *scale_pair(rng), half=rng.random() < 0.5)
        steps.append(Step(vops, [None] * NUM_BPE))
    bench = Bench(dut, "scale")
    await bench.start()
    dut._log.info(f"scale: {len(steps)} steps")
    await bench.run(steps)
    bench.finish()
    for name in names:
        for case in ('zero pair', 'cancelled', 'operand shifted out', 'exponent end'):
            key = f'{name} {case}'
            assert bench.events[key] > 0, f"scale never reached {key}"


@cocotb.test()
async def test_crotz(dut):
    """CROTZ on value and basis PEs, leading and following, after zero and other sources."""
    rng = random.Random(113)
    steps = []
    for _ in range(240):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE

        # Place four sources: a CVEC of two zeros, another CVEC, a stored word
        # and a rotation by angle
        order = rng.sample(range(NUM_VPE), NUM_VPE)
        sources = order[:4]
        vops[sources[0]] = VOp('CVEC', *zero_pair(rng))
        vops[sources[1]] = make_vop(rng, 'CVEC')
        pick = rng.random()
        if pick < 0.5:
            # Zero word before or after the source's own mirror
            mirror = rng.random() < 0.5
            word = 0 if mirror else pe.DIR_MASK
        else:
            mirror, word = rng.random() < 0.5, stored_word(rng)
        vops[sources[2]] = VOp(rng.choice(ROTATIONS), *pair(rng), dir=word, mirror=mirror)
        vops[sources[3]] = make_vop(rng, 'CROTA')

        # Follow them with CROTZ and CROT, and replay stored words
        for p in order[4:]:
            pick = rng.random()
            if pick < 0.6:
                name = 'CROTZ' if pick < 0.45 else 'CROT'
                x, y = pair(rng) if rng.random() < 0.8 else zero_pair(rng)
                vops[p] = VOp(name, x, y, lock=True, src=rng.choice(sources + sources[:1]),
                              mirror=rng.random() < 0.5)
            else:
                vops[p] = VOp('CROTZ', *pair(rng), dir=stored_word(rng),
                              mirror=rng.random() < 0.5)
        followable = [p for p, op in enumerate(vops) if is_source(op)]
        for p in range(NUM_BPE):
            x, y = pair(rng) if rng.random() < 0.8 else zero_pair(rng)
            if rng.random() < 0.6:
                src = sources[0] if rng.random() < 0.4 else rng.choice(followable)
                bops[p] = BOp(x, y, lock=True, src=src, mirror=rng.random() < 0.5,
                              zpass=rng.random() < 0.8)
            else:
                bops[p] = BOp(x, y, dir=stored_word(rng), mirror=rng.random() < 0.5,
                              zpass=rng.random() < 0.8)
        steps.append(Step(vops, bops))
    bench = Bench(dut, "crotz")
    await bench.start()
    dut._log.info(f"crotz: {len(steps)} steps")
    await bench.run(steps)
    bench.finish()
    for kind in ('value', 'basis'):
        for key in (f'{kind} CROTZ follower of zero CVEC, pass',
                    f'{kind} CROTZ follower of CVEC, rotate',
                    f'{kind} CROTZ follower of stored word, pass',
                    f'{kind} CROTZ follower of stored word, rotate',
                    f'{kind} CROTZ follower of CROTA, rotate',
                    f'{kind} CROTZ stored, pass, mirrored',
                    f'{kind} CROTZ stored, pass, plain',
                    f'{kind} CROTZ stored, rotate, mirrored',
                    f'{kind} CROTZ stored, rotate, plain'):
            assert bench.events[key] > 0, f"crotz never reached {key}"


@cocotb.test()
async def test_exponent_extremes(dut):
    """Operands at the ends of the exponent range, for flush and saturation."""
    rng = random.Random(109)
    ends = (1, 2, 3, 126, 127, 128, 253, 254, 255)

    def extreme(r):
        return fp.pack(r.getrandbits(1), r.choice(ends), r.choice([0, 0x3FFFF, r.getrandbits(18)]))

    steps = []
    for _ in range(150):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        names = ['CVEC', 'CROT', 'CROTA', 'PRE', 'PRE', 'HGM', 'HLOG', 'HEXP', 'COPY',
                 'SCALE3', 'SCALE5', 'SCALE7', 'CROTZ']
        for p in range(NUM_VPE):
            name = names[p % len(names)]
            vops[p] = make_vop(rng, name)
            vops[p].x, vops[p].y = extreme(rng), extreme(rng)
            if name in ('HGM', 'HLOG') and rng.random() < 0.7:
                vops[p].x &= ~(1 << 26)
                vops[p].y &= ~(1 << 26)
        for p in range(NUM_BPE):
            bops[p] = BOp(extreme(rng), extreme(rng), lock=rng.random() < 0.5, src=0,
                          dir=stored_word(rng), mirror=rng.random() < 0.5,
                          zpass=rng.random() < 0.3)
        steps.append(Step(vops, bops))
    await run_steps(dut, "exponent_extremes", steps)


@cocotb.test()
async def test_rounding_edges(dut):
    """Results whose rounding carries into the exponent at both ends of its range."""
    rng = random.Random(111)
    names = ['CVEC', 'PRE', 'PRE', 'SCALE3', 'SCALE5', 'SCALE7', 'CROT', 'CROTZ', 'COPY']

    # Build operands with fractions at or next to all ones
    def near_full(r, exponent):
        fraction = fp.FRAC_MASK - r.choice([0, 0, 1, 2, 3, 15, 255])
        return fp.pack(r.getrandbits(1), exponent, fraction)

    def edge_pair(r):
        exponent = r.choice([1, 2, 3, 253, 254, 255])
        x = near_full(r, exponent)
        if r.random() < 0.5:
            y = near_full(r, max(1, min(255, exponent + r.choice([-1, 0, 1]))))
        else:
            y = fp.pack(r.getrandbits(1), max(1, exponent - r.randrange(17, 26)), r.getrandbits(18))
        return (x, y) if r.random() < 0.5 else (y, x)

    steps = []
    for _ in range(150):
        vops = [None] * NUM_VPE
        bops = [None] * NUM_BPE
        for p in range(NUM_VPE):
            vops[p] = make_vop(rng, names[p % len(names)])
            vops[p].x, vops[p].y = edge_pair(rng)
        for p in range(NUM_BPE):
            x, y = edge_pair(rng)
            bops[p] = BOp(x, y, lock=rng.random() < 0.5, src=0, dir=stored_word(rng),
                          mirror=rng.random() < 0.5, zpass=rng.random() < 0.3)
        steps.append(Step(vops, bops))

    # Check that the set reaches both ends
    words = []
    for step in steps:
        for result in step.v_expect:
            words += [result.x, result.y]
        for result in step.b_expect:
            words += list(result)
    saturated = sum(1 for w in words if fp.unpack(w)[1:] == (255, fp.FRAC_MASK))
    lowest = sum(1 for w in words if fp.unpack(w)[1] == 1)
    dut._log.info(f"rounding_edges: {saturated} saturated and {lowest} lowest-exponent results")
    assert saturated > 0 and lowest > 0, "rounding_edges: the operands miss an end of the range"
    await run_steps(dut, "rounding_edges", steps)


@cocotb.test()
async def test_reset_in_flight(dut):
    """A reset drops every operation in flight, and work resumes right after it."""
    rng = random.Random(110)
    bench = Bench(dut, "reset_in_flight")
    await bench.start()
    for round_ in range(3):
        await bench.run([random_step(rng) for _ in range(10 + 7 * round_)], idle_after=0)

        # Assert reset with operations in every stage
        dut._log.info(f"reset_in_flight: reset {round_} with {len(bench.pending)} cycles pending")
        bench.pending.clear()
        bench.dir_expect.clear()
        bench.zero_expect.clear()
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
        dut.rst_ni.value = 0
        dut.vpe_in_i.value = 0
        dut.bpe_in_i.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            bench._check_outputs()
            bench._check_directions()
        dut.rst_ni.value = 1
    await bench.run([random_step(rng) for _ in range(40)])
    bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Every operation mixed in every cycle, back to back, with idle gaps."""
    rng = random.Random(108)
    steps = []
    for _ in range(1200):
        steps.append(None if rng.random() < 0.05 else random_step(rng))
    await run_steps(dut, "random_mix", steps)
