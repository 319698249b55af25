"""Register port tests"""

import cocotb
import numpy as np

from mdp import (Bench, BenchError, CNT_CLEAR, CNT_INDEX_ERROR, CNT_REFUSED, CNT_STATUS,
                 CNT_REC_ERROR, COAL_COUNT,
                 COAL_TIMER, CQ_BASE_HI, CQ_BASE_LO, CQ_CONS, CQ_PROD, CQ_SIZE, CTRL, CTRL_ABORT,
                 CTRL_ENABLE, ERR_INDEX, GSTATUS, ID, INT_ABORT_DONE, INT_CPL, INT_ENABLE,
                 INT_STATUS, NUM_RINGS, QUOTA, QUOTA_SUM, SLVERR, SQ_BASE_HI, SQ_BASE_LO, SQ_CONS,
                 SQ_PROD, SQ_SIZE, STATUS, STATUS_ABORTING, STATUS_BUSY, STATUS_ENABLED,
                 STATUS_REFUSED, TOL, WEIGHT, WIN_BASE_HI, WIN_BASE_LO, WIN_LIMIT_HI, WIN_LIMIT_LO,
                 gaussian, job, ring_reg)

GLOBAL_RESET = {ID: 0x554D0100, GSTATUS: 0x1, TOL: 12 | 18 << 8 | 13 << 16, QUOTA_SUM: 0,
                CNT_CLEAR: 0, CNT_REC_ERROR: 0, CNT_REFUSED: 0, CNT_INDEX_ERROR: 0}
GLOBAL_RESET.update({CNT_STATUS(k): 0 for k in range(1, 13)})

RING_RESET = {SQ_BASE_LO: 0, SQ_BASE_HI: 0, SQ_SIZE: 1, SQ_PROD: 0, SQ_CONS: 0, CQ_BASE_LO: 0,
              CQ_BASE_HI: 0, CQ_SIZE: 1, CQ_PROD: 0, CQ_CONS: 0, WIN_BASE_LO: 0, WIN_BASE_HI: 0,
              WIN_LIMIT_LO: 0, WIN_LIMIT_HI: 0, WEIGHT: 1, QUOTA: 0, CTRL: 0, STATUS: 0,
              ERR_INDEX: 0, INT_STATUS: 0, INT_ENABLE: 0, COAL_COUNT: 1, COAL_TIMER: 0}

# Plain read-write fields, without QUOTA, whose sum is checked, and CQ_CONS, whose writes
# are checked against CQ_PROD
RING_RW = {SQ_BASE_LO: 0xFFFFFFE0, SQ_BASE_HI: 0xFF, SQ_SIZE: 0xF, SQ_PROD: 0xFFFF,
           CQ_BASE_LO: 0xFFFFFFE0, CQ_BASE_HI: 0xFF, CQ_SIZE: 0xF,
           WIN_BASE_LO: 0xFFFFFFFF, WIN_BASE_HI: 0xFF, WIN_LIMIT_LO: 0xFFFFFFFF,
           WIN_LIMIT_HI: 0xFF, WEIGHT: 0xF, INT_ENABLE: 0x7, COAL_COUNT: 0xFF,
           COAL_TIMER: 0xFFFFFF}
RING_RO = (SQ_CONS, CQ_PROD, ERR_INDEX)
GLOBAL_RO = (ID, GSTATUS, QUOTA_SUM, CNT_REC_ERROR, CNT_REFUSED, CNT_INDEX_ERROR) + \
    tuple(CNT_STATUS(k) for k in range(1, 13))
PATTERNS = (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0x00000000, 0x12345678)
UNMAPPED = (0x010, 0x03C, 0x044, 0x07C, 0x0C0, 0x0FC, 0x15C, 0x17C, 0x1DC, 0x25C, 0x2FC,
            0x300, 0x7F0, 0xFFC)


async def read_expect(bench, address, expected, what):
    value = await bench.read(address)
    if value != expected:
        raise BenchError(f"{what} at 0x{address:03x}: read 0x{value:08x}, "
                         f"expected 0x{expected:08x}")


async def refused_count(bench):
    return await bench.read(CNT_REFUSED)


@cocotb.test()
async def test_reset_values(dut):
    bench = Bench(dut, watchdog=50_000)
    await bench.start()

    # Check the global registers
    for address, value in GLOBAL_RESET.items():
        await read_expect(bench, address, value, "reset value")
    bench.log.info("global reset values match")

    # Check every ring register
    for r in range(NUM_RINGS):
        for offset, value in RING_RESET.items():
            await read_expect(bench, ring_reg(r, offset), value, f"ring {r} reset value")
    bench.log.info("ring reset values match")
    if int(dut.irq_o.value) != 0:
        raise BenchError(f"irq_o is 0x{int(dut.irq_o.value):x} after reset")


@cocotb.test()
async def test_read_write(dut):
    bench = Bench(dut, watchdog=200_000)
    await bench.start()

    # Write patterns into every plain field of every ring
    for r in range(NUM_RINGS):
        for offset, mask in RING_RW.items():
            for pattern in PATTERNS:
                if offset in (SQ_SIZE, CQ_SIZE) and pattern & mask == 0:
                    continue
                await bench.rwrite(r, offset, pattern)
                await read_expect(bench, ring_reg(r, offset), pattern & mask, f"ring {r} RW")
            restore = 1 if offset in (SQ_SIZE, CQ_SIZE, WEIGHT, COAL_COUNT) else 0
            await bench.rwrite(r, offset, restore)
        bench.log.info("ring %d: %d fields written and read back", r, len(RING_RW))

    # Refuse every CQ_CONS write but that of its own value while no record is published
    index_errors = await bench.read(CNT_INDEX_ERROR)
    for r in range(NUM_RINGS):
        for pattern in PATTERNS:
            await bench.rwrite(r, CQ_CONS, pattern)
            await read_expect(bench, ring_reg(r, CQ_CONS), 0, f"ring {r} CQ_CONS")
            if pattern & 0xFFFF:
                index_errors += 1
            await read_expect(bench, CNT_INDEX_ERROR, index_errors, f"ring {r} CQ_CONS count")
    bench.log.info("CQ_CONS writes beyond CQ_PROD refused and counted on every ring")

    # Write the tolerance register
    for pattern in PATTERNS:
        await bench.write(TOL, pattern)
        await read_expect(bench, TOL, pattern & 0x003F3F3F, "TOL")
    await bench.write(TOL, GLOBAL_RESET[TOL])

    # Honour byte strobes on an aligned address
    address = ring_reg(2, COAL_TIMER)
    await bench.write(address, 0x00112233)
    resp = await bench.write_strobed(address, 0x00ABCDEF, 0b0010)
    if resp != 0:
        raise BenchError(f"strobed write answered {resp}")
    await read_expect(bench, address, 0x0011CD33, "strobed write")
    resp = await bench.write_strobed(address, 0xFFFFFFFF, 0b0000)
    await read_expect(bench, address, 0x0011CD33, "write with no strobe")
    bench.log.info("byte strobes honoured")

    # Count none of these writes as refused
    if await refused_count(bench) != 0:
        raise BenchError("a plain register write was counted as refused")


@cocotb.test()
async def test_read_only_and_unmapped(dut):
    bench = Bench(dut, watchdog=100_000)
    await bench.start()

    # Ignore writes to read-only registers with OKAY
    for address in GLOBAL_RO:
        before = await bench.read(address)
        await bench.write(address, 0xFFFFFFFF)
        await read_expect(bench, address, before, "read-only register after a write")
    for r in range(NUM_RINGS):
        for offset in RING_RO:
            await bench.rwrite(r, offset, 0xFFFF)
            await read_expect(bench, ring_reg(r, offset), 0, f"ring {r} read-only register")
        await bench.rwrite(r, STATUS, 0xF)
        await read_expect(bench, ring_reg(r, STATUS), 0, f"ring {r} STATUS after a write")
    bench.log.info("read-only registers ignore writes")

    # Answer unmapped offsets with SLVERR
    for address in UNMAPPED:
        value = await bench.read(address, expect=SLVERR)
        if value != 0:
            raise BenchError(f"unmapped read 0x{address:03x} returned 0x{value:x}")
        await bench.write(address, 0xFFFFFFFF, expect=SLVERR)
    bench.log.info("%d unmapped offsets answer SLVERR", len(UNMAPPED))

    # Answer unaligned addresses with SLVERR and ignore the write
    await bench.rwrite(0, COAL_TIMER, 0x123456)
    response = await bench.env.regs.write(ring_reg(0, COAL_TIMER) + 1, b"\x11\x22\x33")
    if int(response.resp) != SLVERR:
        raise BenchError(f"unaligned write answered {int(response.resp)}")
    await read_expect(bench, ring_reg(0, COAL_TIMER), 0x123456, "register after an unaligned write")
    response = await bench.env.regs.read(ring_reg(0, COAL_TIMER) + 2, 2)
    if int(response.resp) != SLVERR or int.from_bytes(response.data, "little") != 0:
        raise BenchError(f"unaligned read answered {int(response.resp)} with {response.data.hex()}")
    bench.log.info("unaligned accesses answer SLVERR")


@cocotb.test()
async def test_w1c_and_counters(dut):
    bench = Bench(dut, watchdog=100_000)
    await bench.start()

    # Set STATUS.REFUSED with a size of 0
    await bench.rwrite(1, SQ_SIZE, 0)
    await read_expect(bench, ring_reg(1, SQ_SIZE), 1, "SQ_SIZE after a refused 0")
    await read_expect(bench, ring_reg(1, STATUS), STATUS_REFUSED, "STATUS after a refusal")
    await bench.rwrite(1, CQ_SIZE, 0)
    await read_expect(bench, CNT_REFUSED, 2, "CNT_REFUSED")
    for r in (0, 2, 3):
        await read_expect(bench, ring_reg(r, STATUS), 0, f"ring {r} STATUS")

    # Clear it only with a one in a written byte
    await bench.rwrite(1, STATUS, 0)
    await read_expect(bench, ring_reg(1, STATUS), STATUS_REFUSED, "STATUS after writing 0")
    await bench.write_strobed(ring_reg(1, STATUS), STATUS_REFUSED, 0b1110)
    await read_expect(bench, ring_reg(1, STATUS), STATUS_REFUSED, "STATUS after a masked W1C")
    await bench.rwrite(1, STATUS, STATUS_REFUSED)
    await read_expect(bench, ring_reg(1, STATUS), 0, "STATUS after W1C")

    # Raise ABORT_DONE with an abort of an idle ring
    await bench.rwrite(3, INT_ENABLE, INT_ABORT_DONE)
    await bench.rwrite(3, CTRL, CTRL_ABORT)
    await bench.clocks(20)
    await read_expect(bench, ring_reg(3, INT_STATUS), INT_ABORT_DONE,
                      "INT_STATUS after an idle abort")
    await read_expect(bench, ring_reg(3, CTRL), 0, "CTRL after an abort")
    if not bench.env.irq(3) or int(dut.irq_o.value) != 0b1000:
        raise BenchError(f"irq_o 0x{int(dut.irq_o.value):x} after ABORT_DONE on ring 3")
    gstatus = await bench.read(GSTATUS)
    if (gstatus >> 8) & 0xF != 0b1000:
        raise BenchError(f"GSTATUS.IRQ is 0x{(gstatus >> 8) & 0xF:x}")

    # Mask and clear the cause
    await bench.rwrite(3, INT_ENABLE, 0)
    await bench.clocks(2)
    if bench.env.irq(3):
        raise BenchError("irq_o[3] stays high with INT_ENABLE 0")
    await bench.rwrite(3, INT_ENABLE, INT_ABORT_DONE)
    await bench.clocks(2)
    await bench.rwrite(3, INT_STATUS, INT_CPL)
    await read_expect(bench, ring_reg(3, INT_STATUS), INT_ABORT_DONE,
                      "INT_STATUS after clearing CPL")
    await bench.rwrite(3, INT_STATUS, INT_ABORT_DONE)
    await read_expect(bench, ring_reg(3, INT_STATUS), 0, "INT_STATUS after W1C")
    await bench.clocks(2)
    if bench.env.irq(3):
        raise BenchError("irq_o[3] high after its cause was cleared")
    bench.log.info("W1C bits and irq_o behave")

    # Clear one counter with CNT_CLEAR
    await bench.write(CNT_CLEAR, 1 << 14)
    await read_expect(bench, CNT_REFUSED, 0, "CNT_REFUSED after CNT_CLEAR")
    await read_expect(bench, CNT_CLEAR, 0, "CNT_CLEAR")


@cocotb.test()
async def test_quota(dut):
    bench = Bench(dut, watchdog=100_000)
    await bench.start()

    # Fill the table with reservations
    await bench.rwrite(0, QUOTA, 64)
    await bench.rwrite(1, QUOTA, 60)
    await bench.rwrite(2, QUOTA, 4)
    await read_expect(bench, QUOTA_SUM, 128, "QUOTA_SUM")
    await read_expect(bench, CNT_REFUSED, 0, "CNT_REFUSED")

    # Refuse a quota that takes the sum past 128
    await bench.rwrite(3, QUOTA, 1)
    await read_expect(bench, ring_reg(3, QUOTA), 0, "refused QUOTA")
    await read_expect(bench, ring_reg(3, STATUS), STATUS_REFUSED, "STATUS after a refused quota")
    await read_expect(bench, CNT_REFUSED, 1, "CNT_REFUSED")
    await bench.rwrite(2, QUOTA, 5)
    await read_expect(bench, ring_reg(2, QUOTA), 4, "refused QUOTA raise")
    await read_expect(bench, CNT_REFUSED, 2, "CNT_REFUSED")
    await bench.rwrite(0, QUOTA, 255)
    await read_expect(bench, ring_reg(0, QUOTA), 64, "QUOTA of 255")
    await read_expect(bench, QUOTA_SUM, 128, "QUOTA_SUM after refusals")
    bench.log.info("quota writes past 128 refused and counted")

    # Keep the refusal sticky until cleared
    await bench.rwrite(3, QUOTA, 0)
    await read_expect(bench, ring_reg(3, STATUS), STATUS_REFUSED, "sticky REFUSED")
    await bench.rwrite(3, STATUS, STATUS_REFUSED)

    # Move reservations between rings
    await bench.rwrite(1, QUOTA, 0)
    await bench.rwrite(3, QUOTA, 60)
    await read_expect(bench, ring_reg(3, QUOTA), 60, "QUOTA after space was freed")
    await bench.rwrite(0, QUOTA, 0)
    await bench.rwrite(2, QUOTA, 0)
    await bench.rwrite(3, QUOTA, 128)
    await read_expect(bench, ring_reg(3, QUOTA), 128, "QUOTA of the whole table")
    await read_expect(bench, QUOTA_SUM, 128, "QUOTA_SUM")
    await read_expect(bench, CNT_REFUSED, 3, "CNT_REFUSED")


@cocotb.test()
async def test_locked_and_enable(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=400_000)
    await bench.start()
    state = await bench.setup_ring(0, cq_log2=5)

    # Refuse writes to locked registers while enabled
    refused = await refused_count(bench)
    for offset in (SQ_BASE_LO, SQ_BASE_HI, SQ_SIZE, CQ_BASE_LO, CQ_BASE_HI, CQ_SIZE, WIN_BASE_LO,
                   WIN_BASE_HI, WIN_LIMIT_LO, WIN_LIMIT_HI):
        before = await bench.rread(0, offset)
        await bench.rwrite(0, offset, before ^ (1 if offset in (SQ_SIZE, CQ_SIZE) else 0x20))
        await read_expect(bench, ring_reg(0, offset), before, "locked register")
        refused += 1
    await read_expect(bench, CNT_REFUSED, refused, "CNT_REFUSED after locked writes")
    await bench.rwrite(0, STATUS, STATUS_REFUSED)
    bench.log.info("locked registers refuse writes while enabled")

    # Run jobs so that the ring is busy
    rng = np.random.default_rng(11)
    for _ in range(24):
        bench.add_job(0, gaussian(rng, 8))
    await bench.push(0)
    await bench.wait_until(lambda: state.model.sq_cons > 0, 5_000, "first descriptor burst")

    # Refuse an enable while busy
    await bench.disable(0)
    status = await bench.rread(0, STATUS)
    if not status & STATUS_BUSY:
        raise BenchError(f"ring 0 not busy with jobs in flight (STATUS 0x{status:x})")
    await bench.enable(0, expect_accepted=False)
    status = await bench.rread(0, STATUS)
    if not status & STATUS_REFUSED:
        raise BenchError(f"refused enable did not set REFUSED (STATUS 0x{status:x})")
    refused += 1
    await read_expect(bench, CNT_REFUSED, refused, "CNT_REFUSED after a refused enable")
    await bench.rwrite(0, SQ_BASE_LO, 0x40)
    refused += 1
    await read_expect(bench, CNT_REFUSED, refused, "CNT_REFUSED after a write while busy")
    bench.log.info("enable refused while busy")

    # Complete what was fetched and enable again once idle
    await bench.drain([0], cycles=300_000)
    await bench.wait_status(0, STATUS_BUSY, 0, what="BUSY clear")
    fetched = len(state.model.jobs)
    await read_expect(bench, ring_reg(0, CQ_PROD), fetched, "CQ_PROD after the disable")
    await bench.finish(counters=False)
    await bench.enable(0)
    for offset in (SQ_PROD, SQ_CONS, CQ_PROD, CQ_CONS, ERR_INDEX):
        await read_expect(bench, ring_reg(0, offset), 0, "index after an accepted enable")
    await read_expect(bench, ring_reg(0, STATUS), STATUS_ENABLED | STATUS_REFUSED,
                      "STATUS after the enable")
    bench.log.info("enable accepted once idle, %d jobs fetched before the disable", fetched)

    # Run a pass and check that a second enable has no effect
    for _ in range(6):
        bench.add_job(0, gaussian(rng, 4))
    await bench.drain([0])
    await bench.rwrite(0, CTRL, CTRL_ENABLE)
    await read_expect(bench, ring_reg(0, CQ_PROD), 6, "CQ_PROD after enabling an enabled ring")
    await read_expect(bench, ring_reg(0, SQ_PROD), 6, "SQ_PROD after enabling an enabled ring")
    await bench.finish()


@cocotb.test()
async def test_coalescing(dut):
    bench = Bench(dut, read_latency=30, write_latency=30, watchdog=300_000)
    await bench.start()
    state = await bench.setup_ring(1)
    rng = np.random.default_rng(12)

    # Raise CPL after four records
    await bench.rwrite(1, COAL_COUNT, 4)
    await bench.rwrite(1, INT_ENABLE, INT_CPL)
    for _ in range(3):
        bench.add_job(1, gaussian(rng, 2))
    await bench.drain([1], consume=False)
    await bench.clocks(100)
    if bench.env.irq(1) or await bench.rread(1, INT_STATUS):
        raise BenchError("CPL raised after 3 records with COAL_COUNT 4")
    bench.add_job(1, gaussian(rng, 2))
    await bench.drain([1], consume=False)
    await bench.clocks(4)
    if not bench.env.irq(1):
        raise BenchError("CPL not raised 4 cycles after the fourth record")
    await bench.rwrite(1, INT_STATUS, INT_CPL)
    bench.log.info("count path raised CPL at the fourth record")

    # Raise CPL from the timer alone
    await bench.rwrite(1, COAL_COUNT, 0)
    await bench.rwrite(1, COAL_TIMER, 400)
    bench.add_job(1, gaussian(rng, 2))
    await bench.drain([1], consume=False)
    published = state.record_bursts[-1].b_cycle
    await bench.wait_until(lambda: bench.env.irq(1), 1_000, "CPL from the timer")
    delay = bench.cycle - published
    bench.log.info("timer path raised CPL %d cycles after the record", delay)
    if not 400 <= delay <= 420:
        raise BenchError(f"timer CPL {delay} cycles after the record, expected about 402")
    await bench.rwrite(1, INT_STATUS, INT_CPL)

    # Lower the count below pending to raise CPL at once
    await bench.rwrite(1, COAL_TIMER, 0)
    await bench.rwrite(1, COAL_COUNT, 8)
    for _ in range(2):
        bench.add_job(1, gaussian(rng, 2))
    await bench.drain([1], consume=False)
    await bench.clocks(20)
    if bench.env.irq(1):
        raise BenchError("CPL raised with 2 pending and COAL_COUNT 8")
    await bench.rwrite(1, COAL_COUNT, 2)
    await bench.clocks(4)
    if not bench.env.irq(1):
        raise BenchError("CPL not raised after COAL_COUNT was lowered to pending")
    await bench.drain([1])
    await bench.finish()
