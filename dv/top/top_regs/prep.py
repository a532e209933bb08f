import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from lmfmodel import bench as b  # noqa: E402

LANES = 16
PAGES = 256
MASK = 0xFFFFFFFF

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=3)

# FIRST CYCLE AFTER RESET
bench.line(f"reset 8 {b.STATUS:x} 0 {b.STATUS_INIT_DONE | b.STATUS_FATAL:x}")
bench.read(b.ID, 0x4C4D4601)
bench.line(f"initdone {PAGES + 100}")

# RESET VALUES
bench.note("reset values")
bench.read(b.STATUS, 0, b.STATUS_FATAL)
for address in (b.IRQ_STATUS, b.IRQ_MASK, b.IRQ_CTRL, b.HALT, b.TW_INVAL, b.ERRLOG_STATUS,
                b.ERRLOG_ENTRY, b.ERRLOG_INFO, b.ERRLOG_TIME, b.ERRLOG_POP):
    bench.read(address, 0)
for source in range(13):
    bench.read(b.FAULT_COUNT + 4 * source, 0)
for address in (0x0018, 0x00FC, 0x0174, 0x01FC, 0x0204, 0x0300, 0x0FFC, 0x2000, 0x7FFC):
    bench.read(address, 0)
reset_values = dict(RING_SIZE=4, CPL_SIZE=4, CPL_INDEX=0x10000)
for ctx in range(16):
    for name in b.CTX_REGS:
        bench.read(b.ctx_reg(ctx, name), reset_values.get(name, 0))
    bench.read(0x1000 + 0x100 * ctx + 0x60, 0)
    bench.read(0x1000 + 0x100 * ctx + 0xFC, 0)
for entry in range(64):
    bench.read(b.SEQ_WINDOW + 4 * entry, 0)

bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)

# FIELDS OF THE GLOBAL REGISTERS
bench.note("global fields")
for address, mask in ((b.IRQ_MASK, MASK), (b.IRQ_CTRL, 1), (b.HALT, 0xFFFF)):
    bench.write(address, MASK)
    bench.read(address, mask)
    bench.write(address, 0)
    bench.read(address, 0)
bench.write(b.IRQ_STATUS, MASK)
bench.read(b.IRQ_STATUS, 0)
bench.write(b.TW_INVAL, 1)
bench.read(b.TW_INVAL, 0)
bench.write(b.ID, 0)
bench.read(b.ID, 0x4C4D4601)
bench.write(b.STATUS, MASK)
bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
for source in (0, 5, 12):
    bench.write(b.FAULT_COUNT + 4 * source, MASK)
    bench.read(b.FAULT_COUNT + 4 * source, 0)
bench.write(0x0018, MASK)
bench.read(0x0018, 0)

# FIELDS OF EVERY CONTEXT BLOCK
# The tail stays at zero, so no context fetches from the patterns written here.
bench.note("context fields")
fields = dict(RING_BASE_LO=0xFFFFFC00, RING_BASE_HI=0xFFFF, CPL_BASE_LO=0xFFFFFFC0, CPL_BASE_HI=0xFFFF,
              QUOTA=0xFFF, WDOG_BUDGET=MASK, RD_WIN_BASE_LO=0xFFFFFFC0, RD_WIN_BASE_HI=0xFFFF,
              RD_WIN_LIMIT_LO=0xFFFFFFC0, RD_WIN_LIMIT_HI=0xFFFF, WR_WIN_BASE_LO=0xFFFFFFC0,
              WR_WIN_BASE_HI=0xFFFF, WR_WIN_LIMIT_LO=0xFFFFFFC0, WR_WIN_LIMIT_HI=0xFFFF)
for ctx in range(16):
    reg = lambda name: b.ctx_reg(ctx, name)  # noqa: E731
    pattern = 0x5A5A5A5A ^ (ctx * 0x01010101)
    for name, mask in fields.items():
        bench.write(reg(name), MASK)
        bench.read(reg(name), mask)
        bench.write(reg(name), pattern)
        bench.read(reg(name), pattern & mask)
    for size_name, index_name in (("RING_SIZE", "RING_HEAD"), ("CPL_SIZE", "CPL_INDEX")):
        bench.write(reg(size_name), 3)
        bench.read(reg(size_name), 4)
        bench.write(reg(size_name), 17)
        bench.read(reg(size_name), 4)
        bench.write(reg(size_name), 4 + ctx % 13)
        bench.read(reg(size_name), 4 + ctx % 13)
    bench.read(reg("RING_HEAD"), 0)
    bench.read(reg("RING_TAIL"), 0)
    bench.read(reg("CPL_INDEX"), 0x10000)
    bench.write(reg("CPL_HEAD"), MASK)
    bench.read(reg("CPL_HEAD"), (1 << (4 + ctx % 13)) - 1)
    bench.write(reg("CPL_HEAD"), 0)
    bench.write(reg("RING_HEAD"), 7)
    bench.read(reg("RING_HEAD"), 0)
    bench.write(reg("CTX_STATUS"), MASK)
    bench.read(reg("CTX_STATUS"), 0)
    bench.write(reg("JOB_NUMBER"), MASK)
    bench.read(reg("JOB_NUMBER"), 0)
    bench.write(reg("FAULT_CLEAR"), 1)
    bench.read(reg("FAULT_CLEAR"), 0)
    bench.read(reg("CTX_STATUS"), 0)
    for name in fields:
        bench.write(reg(name), 0)
    bench.write(reg("RING_SIZE"), 4)
    bench.write(reg("CPL_SIZE"), 4)

# SEQUENCE STORE WINDOW
bench.note("sequence store")
bench.write(b.SEQ_WINDOW + 4 * 5, MASK)
bench.read(b.SEQ_WINDOW + 4 * 5, 0x80FF03FF)
bench.write(b.SEQ_WINDOW + 4 * 5, 0)
bench.read(b.SEQ_WINDOW + 4 * 5, 0)
for word in (64, 65, 71, 1000, 4096, 8191):
    value = int(bench.rng.integers(0, 1 << 32))
    bench.write(b.SEQ_WINDOW + 4 * word, value)
    bench.read(b.SEQ_WINDOW + 4 * word, value)

bench.read(b.IRQ_STATUS, 0)
bench.line("irq 0")
bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
bench.save()
