"""Register description of Saalfeld-RAIM: the single source for the C header and the register tables."""

# Each register: (name, offset, access, description, fields)
# Each field: (name, lsb, width, reset, description)
# Access: RW, RO (read only), W1C (write one to clear), W1S (write one to start, reads zero), WO (write only, reads zero)

TIMING_FIELDS = [
    ("RCD", 6, "ACT to RD or WR, same bank"),
    ("RP", 7, "PRE to ACT, same bank"),
    ("RAS", 13, "ACT to PRE, same bank"),
    ("RC", 20, "ACT to ACT, same bank"),
    ("RRD_S", 1, "ACT to ACT, other bank group, same rank"),
    ("RRD_L", 2, "ACT to ACT, same bank group"),
    ("FAW", 4, "window holding at most four ACTs per rank"),
    ("CCD_S", 1, "RD to RD or WR to WR, other bank group, same rank"),
    ("CCD_L", 2, "RD to RD, same bank group"),
    ("CCD_L_WR", 8, "WR to WR, same bank group"),
    ("WTR_S", 9, "WR to RD, other bank group, same rank"),
    ("WTR_L", 12, "WR to RD, same bank group"),
    ("RTW", 2, "RD to WR, any bank of the subchannel"),
    ("RTR", 2, "column to column, other rank"),
    ("WR", 20, "WR to PRE, same bank"),
    ("RTP", 4, "RD to PRE, same bank"),
    ("PPD", 1, "PRE to PRE, same rank"),
    ("REFSBRD", 12, "REFsb to REFsb or ACT of another bank, same rank"),
    ("XP", 3, "PDX to any command to the rank"),
    ("CPDED", 1, "PDE or SRE to PDX or SRX"),
    ("MRD", 7, "MRW to any non-mode-register command"),
    ("MRW", 2, "MRW to MRW or MRR"),
    ("MRR", 2, "MRR to MRR or MRW"),
    ("RFC1", 118, "REFab to any command to the rank"),
    ("RFCSB", 52, "REFsb to ACT of a refreshed bank"),
    ("RFM", 118, "RFMab to any command to the rank"),
    ("RFMSB", 52, "RFMsb to ACT of a targeted bank"),
    ("XS", 122, "SRX to any command to the rank"),
    ("REFI", 1560, "average refresh interval"),
]
TIMING_WIDTH = {"RFC1": 10, "RFCSB": 10, "RFM": 10, "RFMSB": 10, "XS": 10, "REFI": 16}

# Reset address map: group 0, bank group 1-3, column 4-10, bank 11-12, row 13-30, rank 31-32
MAP_ORDER = (["GROUP"] + [f"RANK{i}" for i in range(2)] + [f"BG{i}" for i in range(3)]
             + [f"BANK{i}" for i in range(2)] + [f"ROW{i}" for i in range(18)] + [f"COL{i}" for i in range(7)])
MAP_RESET = {"GROUP": 0, "RANK0": 31, "RANK1": 32, "BG0": 1, "BG1": 2, "BG2": 3, "BANK0": 11, "BANK1": 12}
MAP_RESET.update({f"COL{i}": 4 + i for i in range(7)})
MAP_RESET.update({f"ROW{i}": 13 + i for i in range(18)})


def _map_regs():
    regs = []
    for word in range((len(MAP_ORDER) + 3) // 4):
        fields = []
        for slot in range(4):
            index = word * 4 + slot
            if index < len(MAP_ORDER):
                sel = MAP_ORDER[index]
                fields.append((sel, 8 * slot, 6, MAP_RESET[sel], f"line address bit that drives {sel.lower()}"))
        regs.append((f"MAP_SEL{word}", 0x020 + 4 * word, "RW", "Address map bit selects", fields))
    for i in range(3):
        regs.append((f"MAP_BG_XOR{i}", 0x050 + 4 * i, "RW", f"Row bits XORed into bank group bit {i}",
                     [("MASK", 0, 18, 0, "row bit mask")]))
    for i in range(2):
        regs.append((f"MAP_BANK_XOR{i}", 0x05C + 4 * i, "RW", f"Row bits XORed into bank bit {i}",
                     [("MASK", 0, 18, 0, "row bit mask")]))
    return regs


def _timing_regs(base, name, access, description):
    regs = []
    for i, (field, reset, text) in enumerate(TIMING_FIELDS):
        width = TIMING_WIDTH.get(field, 8)
        regs.append((f"{name}_{field}", base + 4 * i, access, f"{description}: {text}",
                     [("CYCLES", 0, width, reset, "controller cycles")]))
    return regs


# LOG_INFO.TYPE values (err_type_e)
LOG_TYPES = [
    ("ERR_CE", 0), ("ERR_UE", 1), ("ERR_MISMATCH", 2), ("ERR_ORPHAN_DATA", 3),
    ("ERR_ALERT", 4), ("ERR_CHAN_KILL", 5), ("ERR_MARK", 6), ("ERR_REBUILD", 7),
]

# Named values of a field, written to the header as SF_<register>_<field>_<name>
FIELD_VALUES = {
    ("LOG_INFO", "TYPE"): LOG_TYPES,
}

REGISTERS = [
    ("CTRL", 0x000, "RW", "Global control", [
        ("ENABLE", 0, 1, 0, "host ports accept requests and refresh runs"),
        ("INIT_START", 1, 1, 0, "write 1 to start the init-list player; reads 0"),
        ("COMMIT", 2, 1, 0, "write 1 to make the shadow timing set active; reads 0"),
        ("REBUILD_START", 3, 1, 0, "write 1 to start a rebuild of REBUILD_CTRL.CHAN; reads 0"),
    ]),
    ("STATUS", 0x004, "RO", "Global status", [
        ("INIT_BUSY", 0, 1, 0, "init-list player running"),
        ("INIT_DONE", 1, 1, 0, "init list completed since reset or last start"),
        ("COMMIT_PENDING", 2, 1, 0, "timing commit waiting for quiesce"),
        ("REBUILD_BUSY", 3, 1, 0, "rebuild running"),
        ("REBUILD_DONE", 4, 1, 0, "last rebuild completed"),
        ("GROUP_IDLE", 5, 2, 3, "per group: no request queued or in flight"),
    ]),
    ("ID", 0x008, "RO", "Block identification", [
        ("VALUE", 0, 32, 0x5F520100, "constant"),
    ]),
    ("POP", 0x010, "RW", "DIMM population per channel and geometry", [
        ("TWO_DIMMS", 0, 1, 0, "two DIMMs per channel"),
        ("TWO_RANKS", 1, 1, 0, "two ranks per DIMM"),
        ("BG_LOG2", 2, 2, 3, "log2 of bank groups, 1 to 3"),
        ("BANK_LOG2", 4, 2, 2, "log2 of banks per bank group, 0 to 2"),
        ("ROW_BITS", 6, 5, 16, "row address bits, 14 to 18"),
    ]),
] + _map_regs() + _timing_regs(0x100, "TIMING", "RO", "Active timing") + _timing_regs(0x200, "SHADOW", "RW", "Shadow timing") + [
    ("REF_CTRL", 0x300, "RW", "Refresh control", [
        ("SAME_BANK", 0, 1, 1, "refresh with REFsb instead of REFab"),
        ("POSTPONE_MAX", 4, 4, 4, "refreshes that may be owed"),
        ("PULLIN_MAX", 8, 4, 4, "refreshes that may be sent early"),
    ]),
    ("RAA", 0x304, "RW", "Rolling activation thresholds", [
        ("IMT", 0, 10, 64, "RAA count that requests an RFM"),
        ("MMT", 16, 10, 192, "RAA count that blocks ACTs to the bank"),
    ]),
    ("RAA_DEC", 0x308, "RW", "RAA reduction per refresh", [
        ("VALUE", 0, 10, 64, "subtracted from a bank's RAA count by a REF covering it"),
    ]),
    ("HOT_ROW", 0x30C, "RW", "Hot-row tracker", [
        ("THRESHOLD", 0, 16, 512, "tracked row count that forces an RFM"),
    ]),
    ("REF_WINDOW", 0x310, "RW", "Refresh window", [
        ("REFS", 0, 13, 8191, "refreshes per refresh window (a REFab or a whole REFsb set); clears the trackers"),
    ]),
    ("SCHED_WM", 0x400, "RW", "Write drain", [
        ("HIGH", 0, 7, 48, "write queue level that starts a drain"),
        ("LOW", 8, 7, 16, "write queue level that ends a drain"),
        ("MIN_BATCH", 16, 6, 8, "writes per drain at least"),
    ]),
    ("SCHED_CTRL", 0x404, "RW", "Scheduler policy", [
        ("AGE_CAP", 0, 12, 512, "cycles after which an entry wins the pick"),
        ("PAGE_POLICY", 16, 2, 2, "0 open, 1 closed, 2 adaptive"),
    ]),
    ("SCHED_PD", 0x408, "RW", "Power-down", [
        ("IDLE", 0, 12, 0, "idle cycles before power-down entry; 0 disables"),
    ]),
    ("SCHED_SR", 0x40C, "RW", "Self-refresh request", [
        ("RANKS", 0, 4, 0, "per rank: enter and stay in self-refresh"),
    ]),
    ("HOST_FLOOR", 0x410, "RW", "Read return slots reserved per port and group", [
        ("PORT0", 0, 8, 16, "port 0"),
        ("PORT1", 8, 8, 16, "port 1"),
        ("PORT2", 16, 8, 16, "port 2"),
        ("PORT3", 24, 8, 16, "port 3"),
    ]),
    ("HOST_CAP", 0x414, "RW", "Read return slots per port and group at most", [
        ("PORT0", 0, 8, 80, "port 0"),
        ("PORT1", 8, 8, 80, "port 1"),
        ("PORT2", 16, 8, 80, "port 2"),
        ("PORT3", 24, 8, 80, "port 3"),
    ]),
    ("PHY_LAT", 0x500, "RW", "PHY latencies", [
        ("WRDATA_LAT", 0, 5, 8, "WR to write data, controller cycles, 3 or more"),
        ("RD_LAT_MAX", 8, 6, 24, "RD to the read data deadline"),
        ("ALERT_WINDOW", 16, 6, 24, "command to the last possible alert"),
        ("RETRY_LIMIT", 24, 4, 4, "retries in a row before a channel with a stuck alert is killed"),
    ]),
    ("PHY_CA", 0x504, "RW", "CA-parity alert window", [
        ("CA_WINDOW", 0, 6, 12, "command other than WR to its retirement, at least the longest CA-parity alert latency"),
    ]),
    ("RAS_DEV", 0x600, "RW", "Device leaky bucket", [
        ("THRESHOLD", 0, 16, 16, "count that takes a mark"),
        ("LEAK", 16, 16, 4096, "cycles per leak of one count"),
    ]),
    ("RAS_CHAN", 0x604, "RW", "Channel leaky bucket", [
        ("THRESHOLD", 0, 16, 64, "count that kills the channel"),
        ("LEAK", 16, 16, 4096, "cycles per leak of one count"),
    ]),
    ("RAS_CTRL", 0x608, "RW", "RAS policy", [
        ("AUTO_MARK", 0, 1, 0, "buckets take marks"),
        ("AUTO_KILL", 1, 1, 0, "channel buckets kill channels"),
        ("PATROL", 2, 1, 0, "patrol scrub enabled"),
        ("DEMAND", 3, 1, 0, "demand scrub enabled"),
        ("DEMAND_CAP", 8, 8, 16, "demand scrubs per 1024 cycles at most"),
    ]),
    ("RAS_PATROL", 0x60C, "RW", "Patrol scrub", [
        ("INTERVAL", 0, 16, 4096, "cycles between patrol steps per group"),
    ]),
    ("REBUILD_CTRL", 0x700, "RW", "Rebuild", [
        ("CHAN", 0, 3, 0, "channel to rebuild"),
        ("SHARE", 8, 7, 32, "share of data-bus cycles in 1/128, at most 64"),
    ]),
    ("INIT_LEN", 0x704, "RW", "Init list", [
        ("ENTRIES", 0, 9, 0, "entries the player walks, from entry 0"),
    ]),
    ("MRR_G0_LO", 0x710, "RO", "MRR results group 0", [
        ("CH0", 0, 8, 0, "channel 0"), ("CH1", 8, 8, 0, "channel 1"),
        ("CH2", 16, 8, 0, "channel 2"), ("CH3", 24, 8, 0, "channel 3"),
    ]),
    ("MRR_G0_HI", 0x714, "RO", "MRR results group 0", [("CH4", 0, 8, 0, "channel 4")]),
    ("MRR_G1_LO", 0x718, "RO", "MRR results group 1", [
        ("CH0", 0, 8, 0, "channel 0"), ("CH1", 8, 8, 0, "channel 1"),
        ("CH2", 16, 8, 0, "channel 2"), ("CH3", 24, 8, 0, "channel 3"),
    ]),
    ("MRR_G1_HI", 0x71C, "RO", "MRR results group 1", [("CH4", 0, 8, 0, "channel 4")]),
    ("WALK_POS0", 0x720, "RO", "Rebuild watermark group 0", [("POS", 0, 32, 0, "walk position")]),
    ("WALK_POS1", 0x724, "RO", "Rebuild watermark group 1", [("POS", 0, 32, 0, "walk position")]),
]

# RAS window at 0x1000, owned by the RAS unit
RAS_BASE = 0x1000
RAS_REGISTERS = [
    ("CHAN_STATE", 0x000, "RO", "Channel states, two bits per channel: 0 healthy, 1 killed, 2 isolated, 3 rebuilding", [
        (f"CH{c}", 2 * c, 2, 0, f"channel {c}") for c in range(5)
    ]),
    ("CHAN_CMD", 0x004, "WO", "Set a channel state", [
        ("CHAN", 0, 3, 0, "channel"),
        ("STATE", 4, 2, 0, "new state"),
    ]),
    ("PATROL_CMD", 0x008, "WO", "Patrol pass", [
        ("START", 0, 1, 0, "write 1 to run one full patrol pass of both groups from their first line"),
    ]),
    ("PATROL_STATUS", 0x00C, "RO", "Patrol pass status", [
        ("BUSY", 0, 1, 0, "a full pass started by PATROL_CMD is running"),
        ("DONE", 1, 1, 0, "the last full pass has visited every populated line of both groups"),
    ]),
    ("IRQ_STATUS", 0x010, "W1C", "Interrupt causes", [
        ("UE", 0, 1, 0, "uncorrectable line"),
        ("CE", 1, 1, 0, "corrected line"),
        ("UNBLAMED", 2, 1, 0, "parity mismatch with no channel to blame"),
        ("CHAN_KILL", 3, 1, 0, "a channel was killed"),
        ("LOG_OVERFLOW", 4, 1, 0, "error log overflowed"),
        ("ALERT", 5, 1, 0, "alert retry"),
        ("ORPHAN", 6, 1, 0, "read data with no expected read"),
        ("MARK", 7, 1, 0, "a mark was set by a bucket"),
        ("SECOND_CHAN", 8, 1, 0, "a second channel crossed its threshold while one is killed"),
        ("REBUILD", 9, 1, 0, "a rebuild ended, completed or stopped"),
    ]),
    ("IRQ_ENABLE", 0x014, "RW", "Interrupt enables", [
        ("MASK", 0, 10, 0, "one bit per IRQ_STATUS cause"),
    ]),
    ("LOG_STATUS", 0x020, "RO", "Error log", [
        ("COUNT", 0, 6, 0, "entries held"),
        ("OVERFLOW", 16, 16, 0, "entries lost since reset"),
    ]),
    ("LOG_POP", 0x024, "WO", "Write any value to drop the head entry", [("POP", 0, 1, 0, "pop")]),
    ("LOG_ADDR", 0x028, "RO", "Head entry DRAM address {rank, bg, bank, row, col}", [("ADDR", 0, 32, 0, "address")]),
    ("LOG_INFO", 0x02C, "RO", "Head entry details", [
        ("GROUP", 0, 1, 0, "group"),
        ("CHAN", 1, 3, 0, "channel"),
        ("DEV", 4, 4, 0, "device"),
        ("TYPE", 8, 3, 0, "err_type_e: " + ", ".join(f"{value} {name}" for name, value in LOG_TYPES)),
        ("SOURCE", 12, 2, 0, "0 host, 1 patrol scrub, 2 demand scrub, 3 rebuild"),
        ("VALID", 31, 1, 0, "the log holds an entry"),
    ]),
] + [
    (f"CHAN_CE{c}", 0x040 + 4 * c, "RO", f"Lines corrected in channel {c}", [("COUNT", 0, 32, 0, "saturating")]) for c in range(5)
] + [
    (f"CHAN_UE{c}", 0x060 + 4 * c, "RO", f"Lines with channel {c} uncorrectable or erased as suspect", [("COUNT", 0, 32, 0, "saturating")]) for c in range(5)
] + [
    ("LINE_CE", 0x080, "RO", "Lines returned corrected", [("COUNT", 0, 32, 0, "saturating")]),
    ("LINE_UE", 0x084, "RO", "Lines returned uncorrectable", [("COUNT", 0, 32, 0, "saturating")]),
    ("MISMATCH", 0x088, "RO", "Parity mismatches with no channel to blame", [("COUNT", 0, 32, 0, "saturating")]),
    ("ORPHAN", 0x08C, "RO", "Read bursts with no expected read", [("COUNT", 0, 32, 0, "saturating")]),
    ("PATROL_STEPS", 0x090, "RO", "Patrol steps completed", [("COUNT", 0, 32, 0, "saturating")]),
    ("PATROL_MISMATCH", 0x094, "RO", "Lines of the current or last full pass whose parity check failed", [("COUNT", 0, 32, 0, "saturating, cleared by PATROL_CMD.START")]),
    ("DEMAND_QUEUED", 0x098, "RO", "Demand scrubs queued", [("COUNT", 0, 32, 0, "saturating")]),
    ("DEMAND_DROPPED", 0x09C, "RO", "Demand scrubs dropped by the recent-line filter or the cap", [("COUNT", 0, 32, 0, "saturating")]),
    ("SCRUB_WRITES", 0x0A0, "RO", "Scrub write-backs that retired", [("COUNT", 0, 32, 0, "saturating")]),
]

# Arrays in the RAS window: marks and per-device counts
RAS_ARRAYS = [
    ("MARK", 0x100, 40, "Marks of (group g, rank r, channel c) at index g*20 + r*5 + c", [
        ("DEV0", 0, 4, 0, "first marked device"), ("VALID0", 4, 1, 0, "first mark set"),
        ("DEV1", 8, 4, 0, "second marked device"), ("VALID1", 12, 1, 0, "second mark set"),
    ], "RW"),
    ("DEV_CE", 0x200, 400, "Corrections of device d in (group g, rank r, channel c) at index ((g*4 + r)*5 + c)*10 + d", [
        ("COUNT", 0, 16, 0, "saturating"),
    ], "RO"),
]

INIT_BASE = 0x2000
INIT_DEPTH = 256
INIT_STRIDE = 8

# Index of an array element from its coordinates, as argument names and a C expression
ARRAY_INDEX = {
    "MARK": (("g", "r", "c"), "(g) * 20 + (r) * 5 + (c)"),
    "DEV_CE": (("g", "r", "c", "d"), "(((g) * 4 + (r)) * 5 + (c)) * 10 + (d)"),
}

# Init-list entry, 64 bits: (name, lsb, width, description)
INIT_FIELDS = [
    ("OPCODE", 0, 5, "0 to 12 a row-slot command, 16 plus the column operation for the column slot"),
    ("CHAN_MASK", 5, 5, "channels that receive the command"),
    ("SUB_MASK", 10, 2, "subchannels, bit g for group g"),
    ("RANK_MASK", 12, 4, "one command per set rank, one per cycle"),
    ("BG", 16, 3, "bank group"),
    ("BANK", 19, 2, "bank"),
    ("ROW", 21, 18, "row of a row-slot command"),
    ("COL", 21, 7, "burst index of RD or WR"),
    ("MR_ADDR", 21, 8, "mode register of MRW or MRR"),
    ("MR_DATA", 29, 8, "mode register value of MRW"),
    ("AP", 39, 1, "auto-precharge of RD or WR"),
    ("WAIT", 48, 16, "idle cycles after the entry's last command"),
]

# Init-list opcodes: row slot 0 to 12, column slot 16 plus col_op_e
INIT_OPCODES = [
    ("NOP", 0), ("ACT", 1), ("PRE", 2), ("PRESB", 3), ("PREAB", 4), ("REFAB", 5), ("REFSB", 6),
    ("RFMAB", 7), ("RFMSB", 8), ("PDE", 9), ("PDX", 10), ("SRE", 11), ("SRX", 12),
    ("COL_NOP", 16), ("RD", 17), ("WR", 18), ("MRR", 19), ("MRW", 20),
]
